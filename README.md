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
- APB4 registers with one wait state on every access, counters (per-lane corrected bytes, block
  errors and rejected flits), interrupt causes and a C header (`sw/um_link_regs.h`).
- Single upsets: the framing state of both pipelines is rebuilt at every flit, so an upset in it
  costs a replay, and the receive state is cross-checked against the hold buffer every cycle.
  Control state that cannot be rebuilt (credit counters, window pointers, queue pointers, the
  packer's framing state, link state and commands, configuration, interrupt causes and the APB
  response) is held in three copies with a majority vote that scrubs every cycle. The retry, hold
  and receive message buffer RAMs keep SECDED check bits. On the transmit side every 16-bit group
  carries parity from the packer's ingress to the CRC input, and a replay carries the CRC of the
  first transmission. On the receive side the unpacker checks the CRC, sequence number and beat
  marks of every released flit again and lets no message of it leave before the check passes.
  From there its data carries parity per 16-bit group into the receive message buffer. The output
  FIFOs keep SECDED check bits, correct a row as it moves to the port, and offer it from a stage
  in three copies. The received link control is voted from the CRC
  check to the replay controller and credit manager. A detected upset that cannot be corrected
  ends in a fatal cause instead of a delivered error, and the released flits that a receive-side
  stop drops are counted in `RECEIVE_DISCARDED`. The upsets that are not yet covered are listed
  in the known issues.

This is version 0.9, and release 1.0 is not made. A release must pass `make pnr`, and at this
version's constraints ten of the eleven units pass every check. The unpacker's layout routes
with no DRC violation but misses setup by -1.078 ns and hold by -0.064 ns after two attempts
(see Measured results and the known issues). No single upset is now shown by a test to
lose messages without a count or to stop a class until `rst_n`, but the known issues list the
upsets that are still not covered, among them windows of a few nanoseconds before a clock edge
in which an upset can reach a message port, found by reading the RTL. The later work named for the block (x8
width, standby with a retained retry buffer, release before the CRC with poison marking and
independent message-port clocks) is not built into the block. For the message-port clocks the
plan is in the document Independent message-port clocks, and the crossings it describes are
built and tested as units in `rtl/lib` and `rtl/ports`, which `um_link` does not instantiate yet
(known issues, Features not built yet).

The design is specified in the Umangite-LL specification, the ports and registers in the
Umangite-LL interface, and the open items are in the Known issues, all in `doc/`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, `um_link.f` as the file list of the whole block, and in `ports/` the message-port crossings that the block does not use yet, with their own file lists |
| `dv/` | reference model, testbenches, bound assertion checkers, unit and top-level tests, mutants |
| `doc/` | specification, interface, design review, protocol model, test plan, known issues, port clocks plan |
| `model/` | Murphi models of the ACK/NAK and link-up protocol and of the port FIFO flush |
| `formal/` | SymbiYosys proofs of the replay controller, hold buffer, crossing FIFO and port flush, and the miter of mutant M001 |
| `syn/` | lint waivers, elaboration check, synthesis, layout and gate-level set-up |
| `sw/` | register header |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, rumur and the
OpenROAD flow with the IHP SG13G2 PDK in `/opt/pdk`. The Python packages are pinned in
`dv/requirements.txt`.

| Command | What it does |
|---|---|
| `make test` | unit and top-level tests (cocotb 2.1 on Verilator, assertions on), in parallel. With `UM_COVERAGE=1` they run on the coverage builds and leave their counts for `make coverage` |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys reads the whole design and rejects latches, loops, undriven and multiply driven nets |
| `make mutants` | runs every active row of `dv/mutants/mutants.csv` (a one-line fault on a copy of `rtl/` and the test that must catch it), several rows at a time |
| `make model` | runs the Murphi models (outside CI) |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line, branch and cover-point report, from the counts of the last `make test UM_COVERAGE=1` while its inputs are unchanged |
| `make synth`, `make pnr` | synthesis with timing, and layout unit by unit or, with `UM_PNR_UNITS=um_link`, the whole instance to global placement (outside CI) |
| `make perf` | the long bit error rate measurement, report in `build/perf/report.txt` (outside CI) |
| `make gate` | the loopback test on the synthesized netlist in Verilator (outside CI) |
| `make equiv` | the miter of mutant M001 against the packer arbiter (outside CI) |
| `make egress-timing`, `make port-timing` | synthesis-only timing of the egress crossing, and of the eight crossings of `um_port_crossings` with the audit of every path between two clocks (outside CI) |

CI runs `bash .ci/run`. It installs whichever of make, coreutils, rumur and ccache are missing with
apt, and the pinned Python packages with pip, and then runs `make ci`. That runs lint, then the
test suite once on the coverage builds (`make test UM_COVERAGE=1`), then elab and formal, then
coverage, which reports the counts that the test step left, and last mutants. The suite is
therefore not run a second time for coverage. Every testbench build goes through ccache when it is
installed, and the coverage builds split Verilator's generated functions so that no single file
takes long to compile. `make test` starts one pytest worker per core, but at most one per 2.4 GB of
memory (`JOBS`), and `make mutants` runs as many rows at a time as the cores and 1 GB per row allow
(`MUTANT_JOBS`). On the 8-core, 24 GB machine both come to 8. Set `JOBS=2` or `MUTANT_JOBS=2` on a
machine that is shared.

CI is meant to finish within half an hour. CI's own run of the commit that landed before this
version (be8ebdb) passed in 2,901 s. The latest `.ci/run` here, on commit 61dfbb1, whose design
and test files are this version's but for the version constant (1.0 there), passed in 8,097 s on
a clean clone with an empty `HOME`, with `JOBS=4` and `MUTANT_JOBS=3` at lowered priority beside
three layouts, so it is not a quiet-machine figure. Its test step took 7,199 s (844 passed and 11
expected failures), formal 361 s (four bounded tasks of the port flush among them) and mutants
325 s (28 killed, 2 waived), and coverage gave 809 of 813 lines, 1047 of 1068 branches and 49 of
49 cover points. Its longest tests took 695 to 1,284 s (`pair_ber_1e4` at seeds 1 and 1005,
`flits_sent_across_retrains` and `bringup_far_lanes_narrower`). Against the run on commit d836954
(639 items), this version adds 216 items, most of them the unit tests of the message-port
crossings. The test step takes most of a run and ends in a tail of long top-level tests (known
issues). The table below is of two earlier runs on commit 4dc2bd1, one
after the other, each on a clean clone with an empty `HOME` and every other job on the machine
paused, which passed in 27 min 21 s and 24 min 31 s. Each step's time runs from its start to the
start of the next.

| Step | First run | Second run |
|---|---|---|
| apt and pip set-up (nothing to install) | 3 s | 3 s |
| `make lint` | 33 s | 32 s |
| `make test UM_COVERAGE=1` | 1,090 s | 980 s |
| `make elab` | 104 s | 79 s |
| `make formal` | 232 s | 192 s |
| `make coverage` | 45 s | 54 s |
| `make mutants` | 134 s | 131 s |
| whole `.ci/run` | 1,641 s | 1,471 s |

## Measured results

The figures of `make test` come from its default short length, at x4 on two instances joined by
the lane channel model with 40 cycles of latency. `make perf` runs the bit error rate case until
each direction has had at least 200 uncorrectable flits. Each figure names the test or target
that printed it.

| Figure | Requirement | Measured |
|---|---|---|
| Error-free delivered message bytes, all four classes, 64 / 68 / 100 / 132 / 196 / 228 / 260 / 512-byte messages (`pair_throughput`) | at least 90% of raw lane bandwidth | 90.6 / 90.5 / 90.5 / 90.4 / 90.4 / 90.6 / 90.3 / 91.5% |
| One class alone, 64-byte messages (`pair_throughput`) | stated as about 84%, not a target | 69.9% (see known issues) |
| Throughput at a random bit error rate of 1e-4 per lane, traffic both ways (`make perf`) | at least 90% of the error-free figure | 99.1% and 98.9% by direction (89.83% of raw against 90.64%, 89.61% against 90.64%) |
| Share of replays that are selective at 1e-4 (`make perf`) | at least 95% | 299 of 301 and 304 of 311 by direction (99.3% and 97.7%), after 226 and 201 uncorrectable flits |
| Hold buffer occupancy at 1e-4 (`make perf`) | about 20 of 32 flits in the plan, not a target | mean 17.04 and 16.15, largest 32 flits in both directions |
| Replay release latency at 1e-4 (`make perf`) | reported as a distribution | median 145 and 137, 99th percentile 409 in both directions, largest 428 and 410 cycles. 3 of 297 and 9 of 298 flits above 160 cycles (see known issues) |
| Replay release latency, one uncorrectable flit in steady traffic, failed flit's last lane word to the replayed flit's first beat leaving the hold buffer (`pair_uncorrectable_flit`) | 160 cycles | 145 cycles |
| The same for two flits failed by one burst (`events_boundary_burst`) | 160 cycles | 145 and 145 cycles |

The `make perf` figures come from one run on commit 7ae2511 of main, 334,000 cycles at 1e-4 after
40,000 error-free ones (41 minutes, 5 of them for the testbench build, beside layouts). The share
counts replays as the lane monitor saw them on that commit. B's own counters give 296 selective
replays and 7 go-backs for B->A, the same 97.7%. A's give 299 and 3 for A->B (99.0%), one go-back
more than the monitor saw, because the monitor then missed a go-back that started while another
ran. It now counts go-backs as the transmitter does, and the B->A difference is open (see known
issues). The other figures above were measured on commit 7ae2511 as well, twice with identical
results, except the one-class figure, which comes from commit 3748755, where the figures on all
four classes were the same as on 7ae2511. The release latency went from 137 to 145 cycles when
the retry RAM took its check bits and their read stage. It stayed at 145 when the sequencer
began to register the link control one cycle before beat 0, and in `pair_uncorrectable_flit` the
replayed copy still reaches B's PHY inputs 136 cycles (17 flit times) after the lost one. The
short CI version of the bit error rate case (`pair_ber_1e4`), which fails below 40 replays or
under the targets, passes at its own seed with 75 selective replays of 77 over both directions
(97.4%), although B->A alone has 34 of 36 (94.4%).
Of eleven other seeds, 1005 gave 51 selective replays of 54 (94.4%), and that run is kept as an
expected failure (see known issues). With go-backs counted as the transmitter counts them it has
51 of 55 (92.7%).

Other checks, each from its own target:

| Target | Result |
|---|---|
| `make test` | on commit d836954, in the latest `.ci/run` above, 634 pytest items pass and 5 are kept as expected failures, each mark strict and accepting only its own listed failure (known issues). The suite holds unit tests of all eleven units and the library with their upset cases, the top-level simulations (the pair started from random reset-tree state on 20 seeds among them, the pause time-out rule, the trace run, bursts at every width, the register and control meets of the interface and single upsets of the receive side) and the reference model checks. The suite runs once, on the coverage builds. In that run it had 5 workers beside a layout and its longest tests took 378 to 719 s (above), and in the two quiet runs on commit 4dc2bd1 it had 8 workers and its longest tests were top-level cases of 220 to 494 s (`param_single_forged_block`, `bringup_late_far_lock`, `test_pause`, `pair_ber_1e4` and its kept seed 1005). After the timing changes of this version in the packer, sequencer and hold buffer, the outputs of the `test_trace.py` run were identical to those before them over its 12,546 cycles, and so they were after the unpacker's read stage moved ahead of the decode, where `pair_throughput` also gave the same figures |
| `make lint`, `make elab` | clean on the simulation and synthesis builds. Yosys elaborates the whole design with its 37 SRAM macros and finds no latch, loop, undriven or multiply driven net |
| `make coverage` | in the latest `.ci/run` on commit d836954: 99.5% of RTL lines (809 of 813) and 98.0% of branches (1047 of 1068) after the listed exclusions, all 49 cover points hit, 339 unit runs and 185 top-level runs merged |
| `make formal` | replay controller, retry buffer and hold buffer at 4-bit numbers and 4-flit buffers: the safety properties, the go-back start bound (3 cycles) and the replayed data (every bit) proved unbounded by k-induction with lemmas, each with a simulation twin except the hold buffer's lemmas. The crossing FIFO's pointer rules and data order are proved the same way at depth 4, for the ingress and egress shapes, with covers and a simulation twin for each property. In the latest `.ci/run` on commit d836954 it took 230 s (178 s of proofs with two jobs, then the twins), and on commit 12cfbb6, before the crossing FIFO, 109 s, and in the two `.ci/run` runs on commit 4dc2bd1, with two jobs, 232 s and 192 s. Its tasks took 99 and 95 s (whole-unit data proof, limit 330 s), 91 s in both (retry buffer data), 52 and 36 s (hold buffer bounded run), 28 and 18 s (replay covers), 25 and 19 s (hold buffer proof), 20 and 13 s (hold buffer covers), 12 and 8 s (go-back start bound) and 11 and 7 s (replay control). The twins then passed in 17 replay and 10 hold unit tests |
| `make mutants` | in the latest `.ci/run` on commit d836954: 30 one-line faults across the units, 28 killed by their tests and 2 waived as equivalent (M001 and M005) with the reason in the table, 5 rows at a time, in 254 s, peak 2.3 GB over all rows |
| `make equiv` | the miter for mutant M001 has not decided, see known issues |
| `make model` | on commit 5911073, whose models are this version's, beside layouts with a load of 18 to 26 on 8 cores, every run passed and the target took 16 min 26 s. The replay run found 4,513,718 states in 303 s, the session run 183,989 in 7 s and the pipeline run 747,040 in 86 s. The training runs found 1,044,628, 1,553,429 and 1,348,333 states in 24, 37 and 25 s (the last two with ends whose `CTRL.LANES` differ), and the port flush runs 945,779, 2,601,879, 2,546,864 and 6,381,260 states in 27, 80, 68 and 193 s. Every run's limit is 1800 s, because on one core beside layouts the replay run took up to 770 s (known issues) |
| `make synth` | on commit 7e70346, whose design files are this version's but for the version constant (1.0 there, read only by the registers): 497,178 cells (214,387 of them synthesis buffers), 51,000 flops and 10.58 mm² with 37 macros, worst setup slack +3.792 ns at the slow corner without wire delay and with the ideal-clock uncertainty (the packer's TKEEP port register into its drop count), no failing endpoint, worst unit-to-unit path +4.638 ns (the retry buffer through the sequencer into the packer), reset check from X in Icarus passed, 54 min 45 s beside three layouts and tests. The unpacker's worst path, +5.341 ns, runs from `m_axis2_tready` into its output FIFO's state |
| `make gate` | `loop_bringup_traffic` (loopback bring-up at x4 with messages on every class and the scoreboard) passed on the netlist of the `make synth` run above (commit 7e70346), flattened by Yosys and simulated in Verilator: 6,851 cycles, 21 min 16 s beside layouts and tests |
| `make pnr` | unit by unit, because the design is far past 40,000 cells, each unit synthesized alone from its sources. At this version's constraints ten of the eleven units pass every check, and the unpacker fails on setup and hold after two attempts (rows below and known issues) |
| `make pnr UM_PNR_UNITS=um_link` | on the netlist of the `make synth` run above (commit 7e70346), the whole instance with its 37 macros through global placement: die 5200 x 3800 um, 385,934 cells, 49.8% utilization, 1 h 1 min beside layouts (`PLACE FAIL`). With the ideal clock and placement parasitics, setup fails at the slow corner by up to -1.168 ns at 24 endpoints (total -12.95 ns), all in the unpacker: the three copies of two bits of its control vote (-1.17 and -0.97 ns), behind a weak `o21ai_1` from class 2's output FIFO state that takes 1.9 ns to drive its load before any sizing, and the three copies of six bits of that state (-0.16 to -0.59 ns). The router's staging rows, which failed in the placement of commit bf00b02, pass. Hold fails at 619 endpoints at the slow corner and 37,651 at the fast corner (up to -0.657 ns), since the flow repairs hold only after the clock tree (known issues). The failing endpoints were listed with OpenSTA on the placed database |

Layout by unit (`make pnr`, slow / fast corner, slack in ns). This version's constraints take
every port delay from the clock's arrival at one of the unit's own registers once the clock tree
is built, and give a unit's `rst_n` a fifth of the period (`syn/README.rst`, Constraints). Units
laid out before that change were judged again at this version's constraints by the sign-off
check alone (`make pnr UM_PNR_CHECK_ONLY=1`, run from commit a1d1ec4, whose constraint files are
this version's), and their slacks below are from that check. Every routed row has 0 DRC
violations and no unrouted net.

| Unit | Instances | Die (um) | Setup slack | Hold slack | State |
|---|---|---|---|---|---|
| `um_tx_lanes` | 30,310 | 586 x 586 | +1.538 / +2.056 | +0.532 / +0.184 | passes. Laid out on commit c405984, whose lane files are those of this version (1 h 15 min) |
| `um_registers` | 41,007 | 703 x 703 | +2.358 / +4.330 | +0.519 / +0.179 | passes. Laid out on c405984 (1 h 5 min) |
| `um_hold_buffer` | 143,120 | 2000 x 1400 | +0.136 / +4.871 | +0.008 / +0.161 | passes. Laid out at this version's constraints on commit 39fe2d0, whose hold buffer files are those of this version (10,475 router violations after the first pass, 0 after the ninth, then rounds after antenna repair; 1 h 59 min wall beside other layouts and tests, peak 1.87 GB). Its layout on c405984 fails this version's check by -0.382 ns at 3 endpoints, on input paths into the check-bit macro |
| `um_rx_aligner` | 157,056 | 1367 x 1367 at 30% | +0.431 / +4.612 | +0.469 / +0.173 | passes. Laid out on 8d40415 (2 h 14 min) |
| `um_sequencer` | 67,928 | 944 x 944 | +0.560 / +1.651 | +0.556 / +0.193 | passes. Laid out at this version's constraints on commit 3f0809b, whose sequencer files are those of this version (17,872 violations after the first pass, 0 after the sixth, then rounds after antenna repair; 1 h 23 min wall beside other layouts and tests, peak 1.65 GB) |
| `um_rx_checker` | 152,724 | 1271 x 1271 at 30% | +0.712 / +2.159 | +0.454 / +0.166 | passes. Laid out at this version's constraints on commit ec07162, whose receive checker files are those of this version (19,290 violations after the first pass, 0 after the fifth; 59 min wall beside other layouts and tests, peak 2.47 GB) |
| `um_link_manager` | 11,134 | 389 x 389 | +2.387 / +2.394 | +0.513 / +0.178 | passes. Laid out at this version's constraints on commit 1319855, whose link manager files are those of this version (25 min, peak 0.68 GB) |
| `um_replay` | 181,221 | 2200 x 1500 | +0.243 / +4.673 | +0.090 / +0.059 | passes. Laid out at this version's constraints on commit 31f6dce, whose retry buffer files are those of this version (26,163 violations after the first pass, 0 after the twelfth, then rounds after antenna repair; 1 h 57 min wall beside other layouts and tests, peak 2.58 GB) |
| `um_msg_packer` | 437,738 | 2262 x 2262 at 30% with cell padding | +1.076 / +1.941 | +0.522 / +0.180 | passes. Laid out at this version's constraints on commit be8ebdb, whose packer files are those of this version (38,696 violations after the first pass, 0 after the fourth, then rounds after antenna repair; 5 h 4 min wall from synthesis beside other layouts and tests, peak 5.2 GB). Its slack after global route was +0.526 ns, short of the aim of +1.0 ns (known issues) |
| `um_fec_decoder` | 192,532 | 1492 x 1492 at 30% with cell padding | +0.677 / +1.937 | +0.509 / +0.179 | passes. Laid out at this version's constraints on commit 31f6dce, whose FEC decoder files are those of this version (20,571 violations after the first pass, 0 after the seventh, then rounds after antenna repair; 1 h 42 min wall beside other layouts and tests, peak 3.66 GB) |
| `um_msg_unpacker` | 482,668 | 2700 x 2700 with cell padding | -1.078 / +3.415 | -0.061 / -0.064 | fails, after two attempts at this version's files (known issues). Laid out on commit 57d2672, continued from the clock tree of the run on f5711ac, whose unpacker files are the same: 0 global-route overflow after 16 congestion iterations and +0.407 ns after its repair, 71,659 violations after the first detailed-routing pass, 0 after the fourth, then rounds after antenna repair; all 137,244 nets routed with 0 DRC violations. Setup fails at 48 endpoints in the output FIFO state of class 3 and hold at 6 and 15 endpoints from the write queue into the data macros (6 h 16 min wall from the clock tree beside other layouts and tests, peak 8.0 GB). The first attempt, on f5711ac, stopped on GRT-0232 after its global route left 12 overflows |
