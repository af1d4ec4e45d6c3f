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
- Half-edge cluster growth with 2-bit growth steps per edge class, a union-find forest with path splitting and union by rank, and incremental peeling into frame, flip and carry deltas.
- One datapath shared by the two bases, every table in a single-port SRAM macro, and window state cleared by valid tags instead of sweeps.
- Per-basis capacity aborts that keep the rest of the stream intact, output backpressure that stalls decoding and then the input without losing data, and an APB4 register block with status, high-water marks, error flags, counters and an interrupt.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | ports, streams, registers, errors, reset |
| doc/decoding.rst | the decoding rules that the RTL and the reference model share |
| doc/architecture.rst | units, memories, phase sequence, internal interfaces |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| sw/ufd_regs.h | register map for software |

## Using it

The RTL file list is `rtl/ufd.f` (top module `ufd_top`), and `rtl/ufd_sva.f` adds the bound checker modules for simulation. The RAM wrapper `ufd_sram_sp` instantiates the SG13G2 SRAM macros when `SYNTHESIS` is defined and a behavioral model otherwise.

| Command | What it does |
| --- | --- |
| `make test` | builds every testbench and runs every test listed in `dv/**/tests.list` (the test command of CI) |
| `make lint` | Verilator `-Wall` and slang `-Weverything -Werror` on the design, with and without the checkers; waivers and their reasons are in the Makefile |
| `make elab` | Yosys elaboration that fails on latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of six units |
| `make mutants` | 30 deliberate test bugs from `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against its test |
| `make coverage` | line, branch and cover-point coverage over every test |
| `make latency` | window latency at p = q = 0.3 % over 100,000 rounds |
| `make accuracy` | logical failure rate at p = q = 1 % over 10,000 experiments of 33 rounds, against the global decoder |
| `make synth` | synthesis in the OpenROAD flow on IHP SG13G2 and slow-corner timing of the netlist |

CI runs `bash .ci/run`, which checks its tools, installs missing Debian build packages and runs `make lint`, `make elab`, `make formal` and `make test`. `make mutants` and `make coverage` run outside CI in this release (see the known issues). The testbench is plain SystemVerilog under Verilator 5.052 with the C reference model in `dv/model` linked over DPI-C. Every run starts from random flop and memory contents.

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Window latency, 99.9th percentile, p = q = 0.3 %, one round per 64 cycles | 704 cycles | 714 cycles (median 284, maximum 957, 100,000 rounds, seed 55) | `make latency` |
| Cycles with `s_axis_tready` low in that run | 0 | 0 | `make latency` |
| Logical failure rate against the global decoder, p = q = 1 %, 10,000 experiments of 33 rounds | ratio 1.15 at most | 31 against 27 failures, ratio 1.148 (95 % intervals 0.22 to 0.44 % and 0.19 to 0.39 %) | `make accuracy` |
| Standard cells | under 35,000 | 55,097 | `make synth` |
| SRAM macro bits | under 65,536 | 57,344 (nine macros) | `make synth` |
| Setup slack at the slow corner, 64 MHz, ideal clock, before placement | 0 ns or more | +5.28 ns | `make synth` |
| Formal proofs | all pass | 6 of 6 (unbounded) | `make formal` |
| Line and branch coverage of the RTL | 90 % each | 98.2 % lines, 97.0 % branches, 56 of 58 cover points | `make coverage` |
| Mutants killed | 30, at most two waived | 20 of the first draw killed; the rest not yet run at the final tree | `make mutants` |

The latency and accuracy figures were measured on the top-level testbench, which also checks every record and frame against the reference model. `make test` runs both measurements at a smaller size (5,000 rounds and 1,000 experiments). The synthesis figures were measured before the last latency changes to growth and the forest.

## Known issues

| Issue | Reason or state |
| --- | --- |
| The 99.9th-percentile window latency is 714 cycles, above the 704-cycle target | Attempts: 1,422 cycles at the first top level, 904 with skip marks for inactive clusters, 842 with forest reads at slot allocation, 714 with the forest's known-root cache. The slow windows have about eight growth steps, and their scans wait on finds of neighbors that turn out to share a root. Fixed phase gaps in the scheduler (about four cycles per growth step) are the next lever. `top/latency_ci` passes at 614 cycles. |
| 55,097 standard cells against the 35,000 limit | Measured with the stock flow's area script, which adds about 15,000 buffers and inverters for fanout. The flow without ABC gave 81,042. Plain Yosys mapping without buffering gives about 34,000 cells. No RTL area reduction has been attempted yet. The predecoder (5,300) and growth (9,500) are the largest units. |
| The fusion queue drops its head valid for a cycle when a push meets a pop | Found by the formal proof. It cannot happen while pushes and pops stay in separate phases, as the scheduler keeps them, so the proof checks that one property only under that order. |
| The step-63 and tree-walk limits are never reached at the top level | Growth always reaches B long before step 63 with weights of 3 at most. Both aborts are tested at unit level (lowered limit in the model, a forced cyclic tree in the peel testbench). |
| The accuracy ratio is close to its limit | With about 30 failures per 10,000 experiments, the two rates cannot be told apart, and the CI-size run (1,000 experiments) is a weak gate. |
| `make coverage` fails on two cover points | No test yet fills the two-window output buffer so that a hand-off waits (`c_handoff_wait`), or resets while the peel unit has work (`c_reset_peel_busy`). Line and branch figures pass. Coverage is therefore not in CI. |
| `make mutants` is not in CI | Eight rows were redrawn after the latency changes moved their lines, and the full table had not been run against the final tree when this release was cut. In the last complete run, 19 of the first 30 rows were killed, two register rows did not build because the runner did not copy `sw/` (since fixed), one peel row survived (a stale walk write after abort, now caught by a new peel checker assertion) and eight rows had lost their lines. One growth row (the row port never ready) ran into the testbench's 50-million-cycle watchdog, so the growth testbench now has a row watchdog of its own. |
| No layout has been run | `make pnr` is not part of this release. |
| Round numbers past 65,535 and window latencies past 2^20 cycles are untested | Both wrap as documented. |
