Readout implementation notes
============================

The readout block is synthesized on its own with ``make readout_synth``, from ``syn/readout/config.mk`` and ``syn/readout/constraint.sdc``, in the OpenROAD flow on IHP SG13G2. The netlist is timed at the slow corner with ideal clocks and no wires by ``syn/timing.tcl``, and ``syn/synth_report.py`` checks the figures against the block's limits. No layout of the block has been run yet.

Synthesis settings
------------------

The hierarchy is kept (``SYNTH_HIERARCHICAL = 1``). Flattened, ABC's area script buffered nearly every net of this block and gave 81,246 cells against 42,932 with the units kept apart, with the same flops and macros. The discriminator's sixteen 16 x 12 products are mapped as radix-4 Booth multipliers (``SYNTH_OPERATIONS_ARGS = -booth``), which took each lane from 6,487 cells to 4,754. The RAM wrapper picks two 64x64 macros for each calibration bank and one 256x16 macro for each of the shot log's I, Q and state memories.

Constraints
-----------

``clk`` is 15.625 ns (64 MHz) and ``fe_clk`` 8.0 ns (125 MHz), with the decoder's uncertainty and clock-tree estimate. Ports are timed against virtual copies of their own clock (``clk_io``, ``fe_clk_io``) with the decoder's source latency range. Core ports take 4.0 ns of external delay at most and front-end ports 2.0 ns, a quarter of their cycle, with 0.15 ns (inputs) and 0.1 ns (outputs) at least.

The two clocks are asynchronous groups with ``-allow_paths``, and every path between them is bounded by ``set_max_delay`` of one front-end period (8.0 ns, ``-ignore_clock_latency``). Only the crossing FIFO's Gray pointers and flush flags cross, each into a synchronizer, plus the storage read, which is loaded into a core register only from a slot whose pointer has already crossed. The bound keeps the bits of a Gray pointer within one front-end cycle of each other and lets an entry settle before its pointer is seen.

Results
-------

Measured on the RTL of this document's commit.

=============================================  =================  ======================  ======================
Figure                                         Target             Measured                Make target
=============================================  =================  ======================  ======================
Standard cells (hierarchical run)              under 25,000       43,020 (5,457 flops)    ``make readout_synth``
SRAM macro bits                                under 49,152       45,056 (eleven macros)  ``make readout_synth``
Setup slack, slow corner, ideal clocks         0 ns or more       +3.640 ns               ``make readout_synth``
Input-to-output paths, ports without both      0 each             0, 0, 0                 ``make readout_synth``
delays, unconstrained endpoints
Cycles with ``result_axis_tready`` low         0                  0                       ``make readout_rate``
under a beat, 10,000 readouts
Worst feedback latency                         12 ``clk`` cycles  9                       ``make readout_rate``
Worst round latency                            20 ``clk`` cycles  13                      ``make readout_rate``
=============================================  =================  ======================  ======================

The rate run sends a measure readout every 64 ``clk`` cycles at full rate (one beat per ``fe_clk`` cycle at 125 MHz) with the data readout right after the last measure readout of each experiment, ten rounds an experiment, over 10,000 readouts, seed 212. Every feedback beat, round and logical result is checked against the model in that run.

Cells per unit in the hierarchical run:

========================  ======  =====
Unit                      Cells   Flops
========================  ======  =====
four discriminator lanes  18,941  1,268
crossing FIFO              7,078  1,335
round assembler            6,097    822
receiver                   2,855    506
register block             2,829    463
logical unit               2,192    390
discriminator control      2,141    624
shot log                     460     20
feedback                     340     27
========================  ======  =====

The cell target is missed by about 18,000 cells. The multipliers take 19,000 cells, and the rest of the block holds about 5,400 flops, of which the crossing FIFO's eight entries of 142 bits, the receiver's queue of three and the round assembler's outcome, stabilizer and round registers are most. Storage without reset, and a narrower FIFO entry, are the next steps.
