Readout test plan
=================

The readout block is verified against its C reference model (``dv/model/ufd_rdo_*.c``), written from the readout interface specification without reference to the RTL. The model holds a seeded signal generator (I and Q drawn around per-qubit state centres with Gaussian spread and a rare leaked state, and a calibration derived from the centres), the bit-exact discriminator, the feedback codewords, the round assembler with both reset modes and the imputation of missing results, the logical pairing, and the counters and flags. The crossing FIFO and the discriminator also have benches of their own, where the stimulus reaches corners that the block's ports rarely show.

Every bench runs with ``+verilator+rand+reset+2`` and a fixed seed, so flops and memories start at random values, with assertions on and the checkers of ``rtl/ufd_rdo_sva.f`` bound. A run passes when it exits with status 0, prints ``TEST PASSED`` and no assertion failed. ``make test`` runs every test below together with the decoder's.

Testbenches
-----------

=======================  ==========================  ============================================
Bench                    Design under test           Reference
=======================  ==========================  ============================================
``rdo_top``              ``ufd_rdo_top``             C model over DPI-C, decoder stand-in
``system``               ``ufd_rdo_top`` feeding     both C models: readout and decoder
                         the released ``ufd_top``
``unit/rdo_cdc_fifo``    crossing FIFO               scoreboard queue with flush bookkeeping
``unit/rdo_disc``        discriminator               its own copy of the table and a bit-exact
                                                     reference function written from the
                                                     specification
``unit/rdo_model``       C reference model           hand-worked cases from the specification
=======================  ==========================  ============================================

Top-level bench
---------------

The bench drives both clocks with periods and phase set per test (``+fe_ps``, ``+clk_ps``, ``+phase_ps``): ``fe_clk`` at 125 MHz against ``clk`` at 64 MHz, ``fe_clk`` slower than ``clk`` (21 ns), and within a few percent of it (15.2 ns and 16.1 ns). The results source takes its signals from the model's generator and writes the calibration from it over APB. It can cut a readout at a chosen beat, send stray beats and hold a beat across a reset. A round sink applies backpressure, and a decoder stand-in takes the rounds, tracks experiments by their marks as the decoder does (including the made-up final round of an experiment closed by a first mark) and answers after its own delays with one record per round and the nine-beat trailer, with error bits or a wrong round count when the test asks.

The scoreboard feeds the model in arrival order and compares every feedback beat, every round and every logical result, and the counters and flags at quiet points. Where the specification leaves an order free it resolves it from what the block sent and accepts nothing else: for a CTRL or CODEWORDS write during a readout it applies the fewest pending writes that reproduce the feedback beat, for a table write during a readout the codewords show which state each result used, and for a readout cut by a flush the feedback masks give the groups that reached the core. After a core reset whatever came out must be a prefix of the expectations. The bench measures the feedback latency (at most 12 ``clk`` cycles), the round latency (at most 20), the cycles with ``result_axis_tready`` low under a beat, and the reset timing bounds.

The port checker ``ufd_rdo_top_checker`` asserts the AXI4-Stream rules of the three streams, four beats per round with TLAST on the fourth and equal marks, the feedback rules (one-cycle beats, codewords only with their mask bits, groups in order within a readout), one-cycle logical results, quiet ports in reset and known outputs after it. The unit checkers add the FIFO's pointer and handshake rules (``ufd_rdo_cdc_fifo_checker``), one round per admitted readout in order and the admission rules (``ufd_rdo_round_checker``), the discriminator's slots and fixed latency, the receiver's entry rules, the feedback rules, the pairing FIFO and the APB response rules.

================================  ===============================================================
Tests                             What they cover
================================  ===============================================================
``random_*``, ``leak_value*``,    experiments of 1 to 40 rounds, both bases and reset modes per
``feedback_*``,                   experiment, three clock ratios, input gaps, leakage with either
``random_saturated``              leak value, random feedback enables, feedback off, full-scale I/Q
``backpressure*``                 rounds out held low while readouts keep coming; TREADY drops and
                                  recovers and no result is lost
``rate``                          a measure readout every 64 cycles at full rate with the data
                                  readout right after, 300 readouts; TREADY never low, latencies
                                  within bound (``make readout_rate`` runs 10,000)
``framing_*``                     TLAST early at chosen beats, TLAST missing, a start bit inside a
                                  readout, stray beats
``sequence_*``                    every row of the specification's experiment table
``pairing_*``,                    a trailer with another round count, a trailer with no entry,
``decoder_*``                     record and trailer error bits
``reg_*``, ``irq``,               reset values, byte strobes, W1C and RC rules, PSLVERR, the
``cal_*``, ``shot_log_*``         interrupt, calibration read-back and table writes under traffic,
                                  the shot log up to full, register writes in every phase
``next_exp_phases``               NEXT_EXP written in every phase of an experiment
``reset_*``, ``fe_reset_*``       resets of each domain alone as one-cycle and long pulses in
                                  mid-readout at clock ratios on both sides of 1, both resets
                                  together, and the source holding its beat across ``fe_rst_n``
``cut_*``                         readouts cut at beats 0, 1, 20 and 59 (measure) and 0, 30 and 60
                                  (data) by TLAST and by a flush, in both reset modes
``back_to_back*``                 experiments of alternating basis and reset mode with the
                                  decoder's output delayed by 100 to 900 cycles
``reset_owed``                    a core reset with trailers owed
``first_access_*``                each reset alone in mid-traffic, then a transfer on every port
                                  in the first cycle after it ends
``power_up_*``                    both resets low from time 0 for 1 to 6 edges of the slower
                                  clock, released together, rst_n first or fe_rst_n first, at
                                  three clock ratios and over 83 power-up states. Exactly one
                                  flush follows, seen on TREADY and STATUS bit 20 within its
                                  bound, FLAGS and every counter read 0, and readouts then match
                                  the model. Calibration words read before any write must differ,
                                  so a run that did not start from a random state fails.
``flush_fe_pulse*``               fe_rst_n pulses of 1 to 40 edges with the core running: one
                                  run of STATUS bit 20, TREADY back within the bound and then
                                  steady, exactly one framing error
``flush_core*_then_fe*``          a core reset of 1, 6 or 12 cycles, then an fe_rst_n pulse swept
                                  from inside the reset to past the flush bound. A pulse that
                                  reaches the core during its flush counts none, one after it
                                  counts one, and one near the end may do either.
``flush_fe_twice*``               two fe_rst_n pulses 0 to 16 edges apart: one or two framing
                                  errors, two whenever STATUS shows two flushes
``reset_fe_then_core*``,          fe_rst_n pulses of 1 to 3 cycles, idle and with a readout in
``reset_fe_alone*``               flight, each followed 0 to 12 cycles after it ends by a core
                                  reset of 1 to 4 cycles. FLAGS and FRAMING_ERRS read 0 once both
                                  have ended. The pulse alone counts exactly one framing error.
``no_decoder``                    operation with DECODER_EN clear and no decoder
``reset_short_readouts*``         one-cycle core resets while single-beat readouts wait for
                                  admission, then whole experiments
``reset_cal_*``                   CAL_DATA writes and reads waiting behind lookups when a core
                                  reset of one to four cycles begins two to four cycles after
                                  their setup phase, at both clock ratios. Each completes within
                                  the wait bound counted from edge H + 1 on the word addressed in
                                  its setup cycle, and every other word keeps its value.
``reset_shot_*``                  SHOT_IQ and SHOT_STATE reads waiting behind log writes when a
                                  core reset begins. Each returns the entry at the SHOT_ADDR of
                                  its setup cycle as it was logged before the reset.
``reset_cal_out_of_range*``,      core resets 0 to 3 cycles after the setup phase of CAL_DATA
``reset_register_read*``,         accesses outside the table and of CAL_ADDR, SHOT_ADDR, CTRL
``reset_shot_in_flight*``         and counter transfers. Only a reset at the setup edge holds
                                  a transfer without wait states. A held table access answers
                                  with PSLVERR and read data 0 and changes no word, a held read
                                  returns its register as the reset left it, and a held write
                                  lands on it. Core resets from 2 cycles before to 13 after a
                                  logged qubit's result, each with a twin run at the same clock
                                  phase and no reset, whose SHOT_STATUS shows whether the log
                                  took the result by edge R. No entry changes except by a
                                  result logged by then.
================================  ===============================================================

Unit benches
------------

``unit/rdo_cdc_fifo`` runs the FIFO at ratios on both sides of 1 and near it, full with the reader stalled, at full rate on each side, and through one-cycle and long resets of each side, overlapping resets and a reset during a flush, 200 scenarios per test. Its scoreboard requires every entry read to be the next one written and no entry written before a flush to be read after it, and it checks the flush bounds of the specification in cycles. The power-up tests put random values into every flop of the flush units, the synchronizers, the pointers and the output flops, 300 times per test, hold both resets low for 1 to 6 edges (one edge of each clock in every fourth case) and release them in each order. Each side must flush exactly once, with no cut, within the bound, and traffic must then pass the scoreboard. ``join_*`` resets one side again while it still flushes, and its flushing output must fall only once. ``fe_into_core_flush_*`` sends a front-end reset into the flush of a core reset and expects no cut, and ``fe_cut_*`` expects exactly one cut, in the cycle after the last read, for a front-end reset while the core reads at full rate. The worst flush seen in these tests ended 15.7 cycles of the slower clock after the later reset, against the bound of 28, and ``wr_flushing`` rose at most 3.0 ``fe_clk`` cycles after edge R + 1 of a core reset.

``unit/rdo_disc`` writes the whole table through the table interface with extreme coefficients and offsets, streams entries at full rate with random counts, kinds, marks and grants, mixes in table accesses, and checks every state beat, the table slot and its wait bound, read-back, and that a table write is seen from the next lookup on. Each test must reach its own floors of forced slots, stalls, cuts and results exactly on a decision boundary.

System test
-----------

``system`` connects the readout block to the released decoder. Experiments are drawn from the decoder's phenomenological noise model and turned into readout signals by the readout model's generator, so readout noise adds measurement errors on top. Every round is checked against the readout model, every decoder record and trailer against the decoder's model, and every logical result against the readout model, and the logical failure rate against the true logical parity is printed. Tests run experiments of several lengths at p = q = 0.3 % and 1 % in both bases and reset modes, and a reset of each domain in mid-traffic.

Formal
------

In both proofs of the crossing FIFO every flop becomes a flop of the solver step that its clock enables, so each step holds an edge of either clock or of both, in any order. A stand-in for ``ufd_sync`` lets the first stage keep the old value of a bit that changed just before the edge, which models a synchronizer that resolves late.

``formal/rdo_cdc_fifo`` checks the FIFO two entries deep with free clocks of any ratio and phase, through resets of either side at any time, of which one side at most is reset again while its own flush is under way: no entry lost, duplicated or reordered, no read of an unwritten slot, no entry written before a flush read after it, a pointer cleared only while the other side has stopped, and the cut rules. It is bounded at 26 steps, by which it reaches a complete flush (step 19) and a tagged entry dropped by a flush with the next one read after it (step 24). ``rdo_cdc_fifo_both_again.sby`` allows both sides to be reset again and fails at step 21, which is the case that the Reset section leaves open. ``make formal`` does not run it.

``formal/rdo_cdc_power_up`` starts every flop of the FIFO and both reset registers of the top level at any value, holds both reset pins low until each clock has sampled its own once, and releases them in any order. It asserts no cut, both sides flushing while either reset is low, exactly one flush on each side, and the end of the flush within 28 cycles of the slower clock. It is bounded at 40 steps with clocks within a ratio of two, so the bound is checked where both clocks run at about one rate. A bound of 26 fails at step 35.

Mutants
-------

``dv/mutants/readout.tsv`` holds the block's 29 deliberate test bugs, drawn by ``dv/mutants/draw_mutants.py`` across its units and committed before any run. A row whose line is gone leaves the table and is replaced by a new draw from the same unit, as R31 to R33 replaced R11, R12 and R14 when the flush handshake moved into ``ufd_rdo_cdc_flush``. ``make mutants`` applies each to a copy of the tree and runs its tests. These are deliberate test bugs and never part of the product. A run of the whole table killed 22 of the 29. Six of the survivors (R01, R02, R07, R15, R18, R22) change only logic that nothing reads, and a Yosys equivalence run on the whole flattened top proved each of them equivalent, but no eqy proof is part of the flow yet. R05 selects past the top of a vector, which slang rejects and Verilator reads as zero. ``make mutants`` runs the rows of the units whose rows are all killed: the crossing FIFO, the discriminator, the logical unit, the shot log and the feedback unit (13 rows).

Gate-level test
---------------

``make gls_rdo`` runs the netlist of ``make readout_synth`` in Icarus from an unknown start, with the resets released together after one ``clk`` edge, ``rst_n`` first, ``fe_rst_n`` first, and together after eight ``clk`` cycles. In every case each control output must be known at every edge after the flush, STATUS, FLAGS and FRAMING_ERRS must read 0, and three experiments must match the reference model in every feedback beat, round beat and logical result.

Not run yet
-----------

Coverage of the readout RTL and a layout of the block have not been run.
