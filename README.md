# Umangite-LL

Umangite-LL is a flit-mode link layer for a four-lane, 20.48 Gb/s chip-to-chip link, written in
SystemVerilog for IHP SG13G2 at 80 MHz. Messages of four classes enter on AXI4-Stream ports, are
packed into 256-byte flits with a 64-bit CRC and three interleaved Reed-Solomon codewords, and are
striped over one, two or four 64-bit SerDes lanes. Lost flits are replayed selectively from a
64-flit retry buffer and put back in order in a 32-flit hold buffer. Credits, lane training,
retrain and width degrade are handled in the block, and registers sit on an APB4 port.

```
            s_axis0..3                                                  m_axis0..3
                |                                                            ^
        +-------v--------+   +-------------+   +-------------+     +--------+-------+
        | message packer |-->|  sequencer  |-->| FEC encoder |     |    message     |
        |  (credits in)  |   |  and CRC    |   | lane distr. |     |   unpacker,    |
        +----------------+   +------^------+   +------+------+     | credit manager |
                                    |                 |            +--------^-------+
                             +------+------+          | phy_tx             |
                             | retry buffer|          v                    |
                             |  and replay |      4 lanes          +-------+-------+
                             +------^------+          ^            |  hold buffer  |
                                    | ACK/NAK         | phy_rx     +-------^-------+
        +----------------+   +------+------+   +------+------+            |
        |  link manager  |   |   receive   |<--| FEC decoder |<--+  good flits
        |  (training,    |   |   checker   |---+-------------+   |
        |  retrain,      |   +-------------+         ^           |
        |  degrade)      |                           |    +------+------+
        +----------------+   +-------------+         +----| lane aligner|
                             |  registers  |<-- APB4      +-------------+
                             |  and stats  |--> irq
                             +-------------+
```

## Features

- 256-byte flits: 2 header bytes, 4 link-control bytes, 236 payload bytes, CRC-64/XZ and six FEC
  bytes. Messages of 8 to 512 bytes span flits and are framed by one-byte records.
- Three interleaved RS codewords over GF(2^8) correct one byte each, so any 17-bit burst on one
  lane is corrected at every width.
- Selective NAK and go-back replay from a 64-flit retry buffer in single-port SRAM macros, and a
  32-flit hold buffer in two-port SRAM macros.
- Credit flow control per class (128 rows of 32 bytes at the receiver).
- Lane training with alignment blocks, deskew of up to 16 cycles, lane reversal, parameter
  exchange, session handling across resets, retrain and degrade to x2 or x1.
- APB4 registers, counters (per-lane corrected bytes, block errors and rejected flits),
  interrupt causes and a C header (`sw/um_link_regs.h`).

The specification is in `doc/specification.rst`, the ports and registers in
`doc/interface.rst`, and the open items in `doc/known_issues.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, `um_link.f` as the file list of the whole block |
| `dv/` | reference model, testbenches, bound assertion checkers, unit and top-level tests, mutants |
| `doc/` | specification, interface, design review, protocol model, test plan, known issues |
| `model/` | Murphi models of the ACK/NAK and link-up protocol |
| `formal/` | SymbiYosys proofs of the replay controller and hold buffer, and the miter of mutant M001 |
| `syn/` | lint waivers, elaboration check, synthesis, layout and gate-level set-up |
| `sw/` | register header |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, rumur and the
OpenROAD flow with the IHP SG13G2 PDK in `/opt/pdk`. The Python packages are pinned in
`dv/requirements.txt`.

| Command | What it does |
|---|---|
| `make test` | unit and top-level tests (cocotb 2.1 on Verilator, assertions on) |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys reads the whole design and rejects latches, loops, undriven and multiply driven nets |
| `make mutants` | runs every active row of `dv/mutants/mutants.csv` (deliberate test bugs on a copy of `rtl/`) |
| `make model` | runs the Murphi models (outside CI) |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line, branch and cover-point coverage |
| `make synth`, `make pnr` | synthesis with timing, and layout unit by unit (outside CI) |
| `make perf` | the long bit error rate measurement, report in `build/perf/report.txt` (outside CI) |
| `make gate` | the loopback test on the synthesized netlist in Verilator (outside CI) |
| `make equiv` | the miter of mutant M001 against the packer arbiter (outside CI) |

CI runs `bash .ci/run`, which installs the packages and runs lint, test, elab, formal, coverage
and mutants.

## Measured results

The figures of `make test` come from its default short length, at x4 on two instances joined by
the lane channel model with 40 cycles of latency. `make perf` runs the bit error rate case until
each direction has had at least 200 uncorrectable flits. Each figure names the test or target
that printed it.

| Figure | Requirement | Measured |
|---|---|---|
| Error-free delivered message bytes, all four classes, 64 / 68 / 100 / 132 / 196 / 228 / 260 / 512-byte messages (`pair_throughput`) | at least 90% of raw lane bandwidth | 90.5 / 90.5 / 90.5 / 90.6 / 90.6 / 90.3 / 90.7 / 90.9% |
| One class alone, 64-byte messages (`pair_throughput`) | stated as about 84%, not a target | 68.2% (see known issues) |
| Throughput at a random bit error rate of 1e-4 per lane, traffic both ways (`make perf`) | at least 90% of the error-free figure | 99.2% and 99.1% by direction (89.94% of raw against 90.64%, 89.81% against 90.66%) |
| Share of replays that are selective at 1e-4 (`make perf`) | at least 95% | 305 of 306 and 294 of 298 by direction (99.7% and 98.7%), after 230 and 200 uncorrectable flits |
| Hold buffer occupancy at 1e-4 (`make perf`) | about 20 of 32 flits in the plan, not a target | mean 15.8, largest 32 flits in both directions |
| Replay release latency at 1e-4 (`make perf`) | reported as a distribution | median 137, 99th percentile 139 and 393, largest 409 and 394 cycles by direction |
| Replay release latency, one uncorrectable flit in steady traffic, failed flit's last lane word to the replayed flit's first beat leaving the hold buffer (`pair_uncorrectable_flit`) | 160 cycles | 137 cycles |
| The same for two flits failed by one burst (`events_boundary_burst`) | 160 cycles | 137 and 137 cycles |

The short CI version of the bit error rate case (`pair_ber_1e4`) gave 99.5% and 98.2% of the
error-free figure and 59 of 61 replays selective, and fails below 40 replays. The `make perf`
run took 69 minutes on a loaded 8-core machine.

Other checks, each from its own target:

| Target | Result |
|---|---|
| `make test` | 197 pytest items passed: 87 unit test items covering all eleven units, 45 top-level simulations and 65 reference model checks |
| `make lint`, `make elab` | clean on the simulation and synthesis builds. Yosys elaborates the whole design with its 33 SRAM macros and finds no latch, loop, undriven or multiply driven net |
| `make coverage` | 99.3% of RTL lines (679 of 684) and 97.4% of branches (874 of 897) after the listed exclusions, all 49 cover points hit |
| `make formal` | replay controller, retry buffer and hold buffer at 4-bit numbers and 4-flit buffers: the safety properties proved unbounded, the go-back start bound to depth 20, each with a simulation twin |
| `make mutants` | 30 one-line faults across the units: 28 killed by their tests, 2 waived as equivalent with the reason in the table |
| `make equiv` | the miter for mutant M001 ended undecided at its time limit, see known issues |
| `make model` | the Murphi models pass (replay run 4.5 million states, session run, pipeline run) |
| `make synth` | run to its end on the design before this version's packer and unpacker changes: 398,160 cells (162,572 of them synthesis buffers), 46,016 flops and 9.13 mm² with 32 macros, worst setup slack +0.363 ns at the slow corner without wire delay and no failing endpoint, gate-level reset check passed. A run on this version has not finished, see known issues |
| `make pnr` | unit by unit, because the design is far past 40,000 cells. Two units pass every check, the others are not routed to the end yet (table below and known issues) |
| `make gate` | built but not run to an answer, see known issues |

Layout by unit (`make pnr`, slow / fast corner, slack in ns):

| Unit | Instances | Die (um) | Utilization | Setup slack | Hold slack | DRC | State |
|---|---|---|---|---|---|---|---|
| `um_sequencer` | 64,987 | 928 x 928 | 47% | +0.197 / +1.576 | +0.393 / +0.191 | 0 | routed, checks pass |
| `um_link_manager` | | | | positive | positive | 0 | routed in an earlier run, checks passed, figures not kept |
| `um_hold_buffer` | | 1460 x 1720 | | -0.020 after global route | | | detailed routing not finished |
| `um_replay` | | 1600 x 1760 | | | | | global route overflow not cleared |
| other seven units | | | | | | | not laid out |

The sequencer and hold buffer rows come from the netlist before this version's area changes.
