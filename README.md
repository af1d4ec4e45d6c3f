# Ukiah-UFD

Ukiah-UFD is a streaming Union-Find decoder for one distance-11 rotated surface-code logical qubit, written in SystemVerilog for IHP SG13G2 at 64 MHz. It takes 120 stabilizer outcomes per 1 µs round on an AXI4-Stream input, decodes the X and Z bases over a 22-round sliding window that commits 11 rounds at a time, and returns a logical-flip record per committed round and the two 121-bit Pauli frames at the end of each experiment.

```
                 +-----------+    +--------------+    +-------------------------+
 s_axis -------> |  ingest   |--->| window store |--->| defect extractor        |
 (4 beats/round) | D = S^S'  |    | 64-round ring|    | carry, predecoder, seeds|
                 +-----------+    +--------------+    +-----------+-------------+
                       |                                          |
                       v                                          v
                 +-----------+   phase control     +-------------------------+
                 | scheduler |-------------------->| growth <-> forest       |
                 +-----------+                     | fusion queue            |
                       |                           +-----------+-------------+
                       v                                       v
 m_axis <------- +-----------+    +--------+    +-------------------------+
 (records,       | frame out |<---| commit |<---| peel (tree table)       |
  frames)        +-----------+    +--------+    +-------------------------+
 APB4 <--------> regs (configuration, status, errors, irq)
```

## Features

- Detection events formed on chip from raw stabilizer outcomes, with experiment framing by TUSER marks, TLAST checking and recovery that never merges two experiments.
- A 22-round window committing 11 rounds, carry of the defects left by chains that cross the commit boundary, and a last window of 1 to 22 rounds that ends on the final perfect round.
- A local predecoder that matches isolated pairs and lone defects beside the boundary and enters them as finished clusters, so later clusters can still reach them.
- Half-edge cluster growth with 2-bit growth steps per edge class, a union-find forest with path splitting and union by rank, and incremental peeling into frame, flip and carry updates.
- One datapath shared by the two bases, every table in a single-port SRAM macro, and window state cleared by valid tags instead of sweeps.
- Per-basis capacity aborts that keep the rest of the stream intact, output backpressure that stalls decoding and then the input without losing data, and an APB4 register block with status, high-water marks, error flags, counters and an interrupt.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, streams, registers, errors, reset |
| doc/decoding.rst | the decoding rules that the RTL and the reference model share |
| doc/architecture.rst | units, memories, phase sequence, internal interfaces |
| doc/design_review.rst | faults found in reviews of the plan and of later changes, their fixes and the tests that cover them |
| doc/test_plan.rst | testbenches, tests, cover points and mutants |
| doc/implementation.rst | synthesis and layout settings, floorplan, constraints and layout results |
| sw/ufd_regs.h | register map for software |
| doc/readout/ | the readout block's interface, architecture, design review, test plan and implementation notes |

## Using it

The RTL file list is `rtl/ufd.f` (top module `ufd_top`), and `rtl/ufd_sva.f` adds the bound checker modules for simulation. The RAM wrapper `ufd_sram_sp` instantiates the SG13G2 SRAM macros when `SYNTHESIS` is defined and a behavioral model otherwise.

| Command | What it does |
| --- | --- |
| `make test` | builds every testbench of both blocks and runs every test listed in `dv/**/tests.list` (the test command of CI) |
| `make lint` | Verilator `-Wall` and slang `-Weverything -Werror` on each block, with and without the checkers; waivers and their reasons are in the Makefile and `rtl/ufd_rdo.vlt` |
| `make elab` | Yosys elaboration of each block that fails on latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of six decoder units and the readout block's crossing FIFO |
| `make coverage` | line, branch and cover-point coverage of the decoder over its tests, against 90 % and every cover point of the test plan |
| `make mutants` | deliberate test bugs from `dv/mutants/mutants.tsv` (decoder) and `dv/mutants/readout.tsv` (readout block), each applied to a copy of the tree and run against its tests |
| `make latency` | window latency at p = q = 0.3 % over 100,000 rounds |
| `make accuracy` | logical failure rate at p = q = 1 % over 10,000 experiments of 33 rounds, against the global decoder (the Union-Find decoder of the Decoding specification over all rounds of the experiment as one window with a closed top, without the predecoder, the queue limit or the step limit) |
| `make synth` | synthesis in the OpenROAD flow on IHP SG13G2 and slow-corner timing of the netlist; `SYNTH_HIERARCHICAL=1` keeps the hierarchy to give figures per unit |
| `make readout_synth` | the same for the readout block, with its two clocks, hierarchical |
| `make readout_rate` | the readout block's rate and latency run over 10,000 readouts |
| `make gls` | the netlist of `make synth` in Icarus, from X, against the reference model |
| `make gls_pnr` | the same test on the routed netlist of `make pnr` |
| `make gls_rdo` | the readout block's netlist of `make readout_synth` in Icarus, from X, in four reset release orders, against the reference model |
| `make pnr` | layout of the whole block in the OpenROAD flow, then the checks of `syn/pnr_report.py` |

CI runs `bash .ci/run`, which checks its tools, installs missing Debian build packages and runs `make lint`, `make elab`, `make formal`, `make test`, `make coverage` and `make mutants` as timed stages, and fails when any stage fails. `make latency`, `make accuracy`, `make synth`, `make readout_synth`, `make readout_rate`, `make gls`, `make gls_pnr`, `make gls_rdo` and `make pnr` run outside CI. The testbench is plain SystemVerilog under Verilator 5.052 with the C reference model in `dv/model` linked over DPI-C. Every run starts from random flop and memory contents.

## Results

This tree is release 1.0 with its predecoder's pair rule mended (Decoding specification, section Predecoder). `make pnr` passed on it: every net routed, no router DRC or antenna violation, no negative setup or hold slack and no transition violation at the slow and fast corners, with a minimum and a maximum delay on every port. Every figure below was measured on this tree with the make target in its row. Not run on it: the seed sweeps outside CI that the test plan describes, and the netlist-equivalence and signoff DRC and LVS checks of the PDK, which are no part of `make pnr`.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Window latency, 99.9th percentile, p = q = 0.3 %, one round per 64 cycles | 704 cycles at most | 662 cycles (median 254, maximum 797, 100,000 rounds, seed 55) | `make latency` |
| Cycles with `s_axis_tready` low in that run | 0 | 0 | `make latency` |
| Logical failure rate against the global decoder (see `make accuracy` above), p = q = 1 %, 10,000 experiments of 33 rounds | ratio 1.15 at most | 25 against 27 failures on seed 56, ratio 0.926 (95 % interval 0.832 to 1.030). On seeds 1 to 5: 25 against 24, 25 against 25, 26 against 26, 19 against 18 and 27 against 31, ratios 1.042, 1.000, 1.000, 1.056 and 0.871 | `make accuracy`, and `make accuracy ACCURACY_SEED=1` to `5` |
| Standard cells, flat | under 35,000 | 34,776 (3,592 flip-flops) | `make synth` |
| SRAM macro bits | under 65,536 | 61,440 (ten macros) | `make synth` |
| Setup slack at the slow corner, 64 MHz, ideal clock, before placement | 0 ns or more | +5.81 ns between flops, +7.21 ns from inputs to flops, +8.77 ns from flops to outputs | `make synth` |
| Ports without a minimum and a maximum delay, unconstrained endpoints, paths from an input to an output | 0 each | 0, 0 and 0 | `make synth` |
| Formal proofs | all pass | 6 of 6, unbounded | `make formal` |
| Line and branch coverage of the RTL | 90 % each, every cover point | 98.3 % lines, 97.2 % branches, 58 of 58 cover points hit | `make coverage` |
| Mutants | 30 killed, at most two waived | 28 of 30 killed, 2 waived with their reason | `make mutants` |
| Tests | all pass | 203 of 204 pass; the other is the listed known failure below | `make test` |
| Layout at 64 MHz, both corners | every net routed, no DRC or antenna violation, no negative slack | passed in 73 minutes: setup +0.416 ns slow and +8.409 ns fast, hold +0.303 ns slow and +0.032 ns fast, no transition violation against the 1.0 ns limit, clock insertion 0.916 to 1.137 ns slow and 0.442 to 0.569 ns fast (inside the 0.35 to 1.20 ns range of `clk_io`), 0 DRC and 0 antenna violations. The layout holds 40,031 cells, 4,461 of them hold cells and 5,112 tie cells. | `make pnr` |
| Gate-level test | passes, control outputs known after reset | passes on the netlist of the cell row: one experiment of 6 rounds matches the model beat for beat, every control output is known from the first cycle on, the APB reads take the wait states of the specification, and all 1,188 flops that reset sets hold their values | `make gls` |
| Gate-level test of the routed netlist | passes | passes on the netlist of the run in the layout row (39,924 cells without its antenna diodes): the same experiment matches beat for beat, and all 1,188 flops that reset sets hold their values | `make gls_pnr` |

The latency and accuracy figures were measured on the top-level testbench, which also checks every record and frame against the reference model. `make test` runs both measurements at a smaller size (5,000 rounds and 1,000 experiments).

Cells and flip-flops per unit, from a hierarchical run of the same tree (`make synth SYNTH_HIERARCHICAL=1`, 29,346 cells in all). Without the hierarchy, ABC buffers across unit boundaries, which is most of the difference to the flat total.

| Unit | Cells | Flip-flops |
| --- | --- | --- |
| growth, with its issue unit | 10,649 | 1,317 |
| predecoder | 4,235 | 247 |
| forest, with its edge decoder | 3,442 | 386 |
| output unit | 1,971 | 333 |
| commit | 1,823 | 311 |
| register block | 1,695 | 266 |
| peel unit, with its edge decoder | 1,361 | 156 |
| ingest | 1,323 | 272 |
| defect extractor without the predecoder | 1,190 | 145 |
| scheduler | 959 | 130 |
| fusion queue | 475 | 48 |
| window store | 227 | 15 |

## Readout block

The repository's second block, `ufd_rdo_top` (file list `rtl/ufd_rdo.f`, checkers `rtl/ufd_rdo_sva.f`), is the readout discriminator and feedback sequencer of one distance-11 qubit. It takes the integrated I and Q results of every qubit readout on a 64-bit AXI4-Stream at `fe_clk` (125 MHz), crosses them to `clk` (64 MHz) through a FIFO with Gray pointers and a reset handshake, gives each result its state with two exact linear discriminants per qubit (calibration table in four single-port SRAM banks, four lanes a cycle), sends feedback codewords per group of four results, builds one stabilizer round per readout in the decoder's input format (both reset modes, imputation of missing results, the final round and raw parity of a data readout), and pairs the decoder's records with each experiment to give the corrected logical outcome. It also runs without a decoder and then reports the raw parity. It drives the decoder's reset (`dec_rst_n`) and has its own APB4 registers (`sw/ufd_rdo_regs.h`).

```
 result_axis --> rx --> cdc_fifo ==|==> disc --+--> feedback --> feedback port
   (fe_clk)                        |           +--> round -----> round_axis --> decoder
                                   |           |      ^ admit
                                   |           |    logical <--- decoder_axis <-- decoder
                                   |           +--> shot log      +--> logical port
 APB4 <--> regs                    |
```

Its documents are in `doc/readout/`: `interface.rst` (ports, streams, registers, errors and the reset of each domain), `architecture.rst`, `design_review.rst`, `test_plan.rst` and `implementation.rst`. This block has no release yet. Measured so far:

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Readout tests | all pass | all 183 top-level tests, 44 FIFO, 13 discriminator and 17 model tests pass | `make test` |
| System test with the released decoder | all pass | 15 of 15 pass. Logical failures against the prepared logical value: 0 of 380 experiments at p = q = 0.3 % and 1 %, 5 of 100 at 2 % | `make test` |
| Cycles with `result_axis_tready` low under a beat, 10,000 readouts at full rate | 0 | 0 | `make readout_rate` |
| Feedback latency, worst case | 12 `clk` cycles | 9 | `make readout_rate` |
| Round latency, worst case | 20 `clk` cycles | 13 | `make readout_rate` |
| Standard cells, hierarchical run | under 25,000 | 43,020 (missed) | `make readout_synth` |
| SRAM macro bits | under 49,152 | 45,056 (eleven macros) | `make readout_synth` |
| Setup slack at the slow corner, both clocks, ideal clock | 0 ns or more | +3.640 ns | `make readout_synth` |
| Crossing FIFO proofs | pass | bounded, with synchronizers that may resolve a changing bit late: 26 steps of free clocks of any ratio with resets of either side at any time, one side at most reset again during its own flush; 40 steps from any state through a power-up with one edge of each clock, one flush on each side ending within 28 cycles of the slower clock | `make formal` |
| Gate-level test | passes, control outputs known after reset | passes on the netlist of the cell row from X in four reset release orders, one edge of each clock among them: every control output is known after the flush, FLAGS and FRAMING_ERRS read 0, and three experiments match the model beat for beat | `make gls_rdo` |
| Mutants | 30 killed, at most two waived | 22 of 29 killed, the other 7 listed below; R31 to R33 replace the crossing FIFO's rows R11, R12 and R14, whose lines the new flush handshake removed, and are killed; the 13 rows of the 5 units whose rows are all killed run in `make mutants` | `make mutants` |

Not run yet on this block: coverage and a layout.

## Known issues

| Issue | Reason or state |
| --- | --- |
| `top/reset_peel_seed` fails on its own trigger | The test resets the block at a seed that finds the peel unit busy. Seeds are written to the peel unit as they fire, during extraction, when it has no walk to do, so the event never comes and the test's watchdog ends it. It stays in the suite as a listed known failure. `top/reset_peel_union` covers a reset with the peel unit busy. |
| The worst setup paths of the layout start at the scheduler's context register | The slow-corner setup slack of the layout is +0.416 ns, on a path from the scheduler's context register (`u_scheduler.ctrl.ctx`) to a vertex-table pin of the forest. In the layout of the 1.0 RTL, all 30 endpoints below +1.0 ns had their worst path from the basis bit of that register, which is held for a whole basis but timed as a one-cycle path across the die. They ended at the forest's vertex-table pins, its path-splitting queue and write-data register, the window store's enables and the extractor's request register. The endpoints of the current layout were not counted again. Copies of the context next to each unit would shorten them, but synthesis merges flops with equal inputs, so the copies need a kept module of their own, which this release does not have (Implementation, section Layout runs). |
| The fast-corner hold slack of the layout is small | Hold is met at +0.032 ns at the fast corner. The global-route estimates that the last hold repair works against were 0.146 ns optimistic there (+0.178 ns at global route), which took three quarters of the 0.20 ns margin. |
| Some top-level tests hold only under their listed settings | Seed sweeps outside CI found three tests that fail on their own premise with other settings, while every output beat still matched the model. The race tests calibrate their offsets without input gaps and miss distances of their sweep with `+gap`. `reset_phase` waits for more events than its traffic makes when `reset_nth` is set high. `capacity` below p = 7 % need not abort a basis, which it requires. |
| The accuracy run is a weak gate | With about 25 failures per 10,000 experiments, one run tells the two rates apart only roughly (ratios of 0.87 to 1.06 over six seeds), and the CI-size run of 1,000 experiments gates even less. |
| The flat cell count moves by a few hundred cells with small RTL changes | ABC's mapping and buffering change with names and with unrelated units. The margin of this tree is 224 cells. |
| The step-63 and tree-walk limits are never reached at the top level | Growth always reaches B long before step 63 with weights of 3 at most. Both aborts are tested at unit level (lowered limit in the model, a forced cyclic tree in the peel testbench). |
| A window that waits 2^20 cycles or more reports its latency modulo 2^20 | The scheduler's cycle stamps are 20 bits wide. Below that the latency registers saturate at 65,535, as the interface specification states. Such a wait needs the output stalled for over 16 ms. |
| One hazard of the review cases was not reached | In `top/top_layer_match` the last predecoder match is always accepted a cycle before `extract_done`, so a match accepted in the `extract_done` cycle itself never occurred. |
| Some register sampling tests place their events from internal links | The `regs_sample` tests can place only overflow and framing events from the ports. Stores, hand-offs, sequence errors and aborts are taken from the round link, the hand-off link and two internal event signals, and the backlog is compared only until shortly after the first window's trigger round, because the release of rounds cannot be placed from the ports. |
| The top-level APB master drives the bus with blocking assignments one time unit after the edge | With nonblocking assignments at the edge, PSEL was seen low in the second setup phase of back-to-back transfers under Verilator. The cause was not found in small examples. The block's side was not affected, and the unit bench and the gate-level bench drive back-to-back transfers without it. |
| Two mutant rows are waived | Their fault reads one bit past a three-bit vector, which the simulator returns as the 0 that the original line shifts in (`dv/mutants/waivers.tsv`). The draw script labels a row as control logic by keywords, so a few rows on port grants and abort clears count as data. |
| Readout: the cell target is missed | `make readout_synth` gives 43,020 cells against 25,000. The sixteen Booth multipliers take about 19,000, and the crossing FIFO, the receiver's queue and the round assembler's registers most of the rest (Readout implementation notes, section Results). Flattened synthesis gave 81,246, because ABC buffered nearly every net. |
| Readout: both sides reset again during their own flushes | A side that is reset while it acknowledges the other side's flush request forgets its answer, and from an old view of that request it can answer it a second time. If the other side has meanwhile been reset again during its own flush, it can take that answer for its new request, and the core can read a stale entry. The proof `formal/rdo_cdc_fifo/rdo_cdc_fifo_both_again.sby` shows this at step 21; it is not part of `make formal`. The interface specification leaves this case open (Reset section), and `formal/rdo_cdc_fifo` passes with one side at most reset again. Keeping the acknowledge through a reset would close it, but a gate netlist started from X would then not leave reset with known outputs (Readout architecture, section Crossing). |
| Readout: seven mutants survive | R01, R02, R07, R15, R18 and R22 change an unused sink's parity, widen a part-select or a loop past what is read, or write a slot that the next statement overwrites. A Yosys equivalence run by hand (`equiv_make`, `equiv_simple -seq 2`, `equiv_induct -seq 2` on the whole flattened top, mutated against original) proved each of the six equivalent, but that is no eqy or mcy proof in the flow (eqy on the whole top did not finish in time). R05 selects past the top of a 120-bit vector, which slang and Yosys reject and Verilator reads as zero, so it survives its tests. The receiver, lane, round assembler and register block stay out of `make mutants` until these are settled; R04 is killed by the `reset_short_readouts` tests. |
| Readout: the crossing FIFO's proofs are bounded | 26 steps for the FIFO and 40 for the power-up, which reach a complete flush; k-induction lacked invariants for the synchronizer stages. The power-up proof checks the flush bound only where both clocks run at about one rate at that depth. Simulation treats each synchronizer as exactly two flops. |
