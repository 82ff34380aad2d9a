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
- APB4 registers, counters, interrupt causes and a C header (`sw/um_link_regs.h`).

The specification is in `doc/specification.rst`, the ports and registers in
`doc/interface.rst`, and the open items in `doc/known_issues.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, `um_link.f` as the file list of the whole block |
| `dv/` | reference model, testbenches, bound assertion checkers, unit and top-level tests, mutants |
| `doc/` | specification, interface, design review, protocol model, test plan, known issues |
| `model/` | Murphi models of the ACK/NAK and link-up protocol |
| `formal/` | SymbiYosys proofs of the replay controller and hold buffer |
| `syn/` | lint waivers, elaboration check, synthesis and layout set-up |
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
| `make synth`, `make pnr` | synthesis with timing, and layout of one instance (outside CI) |

CI runs `bash .ci/run`, which installs the packages and runs lint, test, elab, formal, coverage
and mutants.

## Measured results

All figures below were measured by `make test` with the default short length (2,500 measured
cycles per point), at x4 on two instances joined by the lane channel model with 40 cycles of
latency. Each names the test that printed it.

| Figure | Requirement | Measured |
|---|---|---|
| Error-free delivered message bytes, all four classes, 64 / 68 / 100 / 132 / 196 / 228 / 260 / 512-byte messages (`pair_throughput`) | at least 90% of raw lane bandwidth | 90.5 / 90.5 / 90.5 / 90.6 / 90.6 / 90.3 / 90.3 / 90.9% |
| One class alone, 64-byte messages (`pair_throughput`) | stated as about 84%, not a target | 68.2% (see known issues) |
| Throughput at a random bit error rate of 1e-4 per lane (`pair_ber_1e4`) | at least 90% of the error-free figure | 99.1% (89.9% of raw against 90.7%) |
| Share of replays that are selective at 1e-4 (`pair_ber_1e4`) | at least 95% | 8 of 8, a short run with 9 bad flits |
| Replay release latency, one uncorrectable flit in steady traffic (`pair_uncorrectable_flit`) | 160 cycles | 137 cycles (128 lane to lane plus the 9-cycle receive pipeline) |
| The same for two flits failed by one burst (`events_boundary_burst`) | 160 cycles | within 160 for both, about 137 |

Other checks, each from its own target:

| Target | Result |
|---|---|
| `make test` | 176 tests passed: unit tests of all eleven units and 40 top-level tests |
| `make lint`, `make elab` | clean on the simulation and synthesis builds. Yosys elaborates the whole design with its 32 SRAM macros and finds no latch, loop, undriven or multiply driven net |
| `make coverage` | 99.1% of RTL lines and 97.5% of branches after the listed exclusions, all 49 cover points hit |
| `make formal` | replay controller, retry buffer and hold buffer at 4-bit numbers and 4-flit buffers: the safety properties proved unbounded, the go-back start bound to depth 20, each with a simulation twin |
| `make mutants` | 30 one-line faults across the units: 28 killed by their tests, 2 waived as equivalent with the reason in the table |
| `make model` | the Murphi models pass (replay run 4.5 million states, session run, pipeline run) |
| `make synth` | 401,561 cells, 9.15 mm² with the 32 SRAM macros. At the slow corner without wire delay the worst setup slack was -0.010 ns at one endpoint (a port path into the packer's drop counter), since registered. The run after that change did not finish in time, see known issues. The gate-level reset check passes |
| `make pnr` | unit by unit, because the design is far past 40,000 cells. The link manager is routed with no DRC violation and positive setup and hold slack at both corners. The other units are not laid out yet |

