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
| `make test` | builds every testbench and runs every test listed in `dv/**/tests.list` |
| `make lint` | Verilator `-Wall` and slang on the design, with and without the checkers |
| `make elab` | Yosys elaboration that fails on latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis in the OpenROAD flow on IHP SG13G2 and slow-corner timing |

CI runs `bash .ci/run`, which installs what it needs and calls `make lint`, `make elab` and `make test`.

## Results

Results are filled in from the make targets that measure them.
