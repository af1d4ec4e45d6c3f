Test plan
=========

Ukiah-UFD is verified against the C reference model in ``dv/model``, which decodes exactly as :doc:`decoding` describes. We check each unit on its own bench, where the stimulus can reach corners that the whole block rarely shows, and then the whole block through its ports, where every basis decode of every window is compared with the model's trace and every output beat with the model's records and trailers. Expected values always come from the model or from an independent cycle model written in the testbench, never from the RTL.

Every bench runs with ``+verilator+rand+reset+2`` and a fixed seed, so flops and memories start at random values and a failure can be replayed. A run passes when it exits with status 0 and prints ``TEST PASSED``. Each bench has a cycle watchdog.

``make test`` builds and runs every test of every ``tests.list``. ``make coverage`` does the same with coverage counters, merges the results and checks the figures and cover points below.

Testbenches
-----------

====================  ===========================  ==============================================
Bench                 Design under test            Reference
====================  ===========================  ==============================================
``top``               ``ufd_top``                  model trace per basis decode, model records
                                                   and trailers, register expectations
``unit/ingest``       ingest and window store      experiment rules in ``ingest_ref_pkg``
``unit/scheduler``    scheduler and output unit    cycle models of the store, datapath and output
``unit/extractor``    defect extractor and         model defects, seeds, status rows and matches
                      predecoder
``unit/growth``       growth                       model trace of every step, behavioral forest
                                                   and queue
``unit/forest``       forest and fusion queue      reference union-find in
                                                   ``forest_reference_pkg``
``unit/peel``         peel and commit              model corrections, flips and carries
``unit/regs``         register block               cycle model of the register table
``unit/formal_sva``   queue, store, scheduler,     the formal properties, bound and run on random
                      peel, registers              stimulus
``unit/model``        C reference model            its own self-tests over DPI
====================  ===========================  ==============================================

The unit benches bind the checkers of ``rtl/sva`` for the units they contain (``formal_sva`` binds the formal properties instead), and a failed assertion fails the run. On the whole block the top checker rebuilds the clusters from the links and checks that every committed correction explains the detection events of its layers.

Top-level tests
---------------

The random tests draw phenomenological noise from the model's generator, send it through the input stream and compare everything that comes out. The output stalls at random (``+stall`` per cycle, ``+stall_window`` for long holds), and the input has random gaps (``+gap``). Besides the comparison with the model, the sink checks on its own that the records of each experiment are numbered 0, 1, 2 and so on, modulo 65536.

Every test also checks the ports in every cycle against the Reset and Registers sections of the interface specification. The block registers ``rst_n``, so the first edge that samples it low is still a normal edge. A transfer at that edge counts for the source, the sink and the model, and the model is reset with the units one edge later. From that edge on, as long as ``rst_n`` was low one edge earlier, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` must be low and ``prdata`` 0. The APB master expects PREADY, PSLVERR and PRDATA low outside the access phase and PRDATA 0 in the access phase of a write. Every access must complete without a wait state, except one whose setup phase falls in reset: a setup phase in the first cycle with ``rst_n`` high takes exactly one wait state, and an earlier one completes in the same cycle as that one. At the first edge after power-up the units have not yet seen their own reset, so the bound checkers are switched off for that edge alone.

=========================  =====================================================================
Test                       What it shows
=========================  =====================================================================
random_short_p1            80 experiments of 1 to 22 rounds at p = 1 %, so every window is a last
                           window, of every length
random_33_p03              33-round experiments at p = 0.3 %: one normal window, a last window
                           that starts at round 11, and the carry between them
random_33_p1               the same at p = 1 % with long output stalls
random_33_p1_nopred        the same with ``PRED_EN`` low, so growth sees every defect
random_weights             new random CTRL fields before each experiment, weights 0 to 3
random_weights_313         ``W_SPACE`` 3, ``W_TIME`` 1, ``W_BOUND`` 3 on 33 to 45 rounds
random_long                experiments of 100 to 220 rounds, so the store ring wraps
back_to_back               200 experiments without gaps, with STATUS, ROUNDS, WINDOWS and the
                           latency registers checked against the testbench's own counts
back_to_back_aborts        the same at p = 3 % with weights 1, 1, 0, where bases abort on a
                           full fusion queue and ERR_FLAGS and CAPACITY_ERRS must show it
backpressure_rounds        output held until the store is full (64 rounds) and the input stalls
backpressure_windows       the same with one-round experiments, so eight waiting windows hold
                           the input first
handoff_wait               output held through three decoded windows of a 55-round experiment,
                           so two are handed off, the third waits for room in the output buffer
                           and the fourth does not start, then everything drains
final_inflight             a final round and a new experiment arriving while a window decodes
framing_early0 to _early2  TLAST on beat 0, 1 or 2 inside an experiment
framing_missing            no TLAST on beat 3, so beats are discarded up to the next TLAST
framing_final_missing      a missing TLAST on a final round, then the next experiment
sequence_outside           unmarked and final-only rounds with no experiment open
sequence_first_inside      a first mark inside an open experiment
capacity_abort             dense noise (p = 12 %) overflows the fusion queue, then clean
                           experiments must carry no capacity mark
capacity_mixed             p = 6 %, so some bases abort and others finish in the same window
reset_idle                 reset between experiments with non-default CTRL and ERR_ENABLE
reset_extract              reset during an extraction, then clean experiments
reset_scan, _drain, _peel  the same during a scan, a drain or after the last drain of a basis
reset_peel_union           reset in the cycle of a union while the peel unit is busy, then two
                           experiments whose trailers, ROUNDS and WINDOWS must show a clean start
reset_peel_seed            the same in the cycle of a seed during an extraction
reset_carry                reset while window 0 has left a carry for window 1
reset_stalled              reset with the output stalled and two windows decoded
reset_first_cycle          every port offers a transfer from the first cycle with ``rst_n``
                           high, the input beat is taken in the second and the APB read
                           completes after one wait state
reset_read_first, _second  the first access after each of eight resets of one to four low
                           samples, with its setup phase in the first cycle with ``rst_n`` high
                           (one wait state) or the second (none), for reset values, PSLVERR and
                           a write to CTRL
reset_beat_first, _second  an input beat offered in the first cycle with ``rst_n`` high waits
                           for the second, and one first offered in the second is taken at once
reset_read_at_edge         a read whose access phase ends at the first edge that samples
                           ``rst_n`` low returns CTRL as written
reset_pulse                one-cycle resets every 7 cycles from the start of window 0 until
                           after its hand-off, at the end of each basis and after every third
                           correction toggle, each followed by reset values and a clean
                           experiment
regs_map                   ID at every byte offset, writes to read-only registers, CTRL byte
                           lanes, PSLVERR outside the map, CTRL values reaching the decoder
regs_status                STATUS while an experiment is open and windows wait, and the
                           read-clear registers
regs_irq                   each flag with and without its enable, W1C with and without its
                           byte lane, and the overflow flag reaching irq
regs_ctrl_midwindow        a CTRL write during a decode takes effect at the next window
regs_same_cycle            a flag cleared and a counter written in the cycle of their event
regs_back_to_back          reads and writes back to back, PSEL held high from each access phase
                           into the next setup phase
regs_sample_rounds         ROUNDS and STATUS over 44-round experiments with input gaps
regs_sample_backlog        BACKLOG_HWM while the first window's rounds are stored
regs_sample_windows        WINDOWS, LATENCY_LAST and LATENCY_HWM over three hand-offs
regs_sample_overflow       OVERFLOWS and the overflow flag, output held until the input stalls
regs_sample_framing        FRAMING_ERRS and the framing flag, TLAST early on each beat and
                           missing
regs_sample_sequence       SEQUENCE_ERRS and the sequence flag, unmarked and final-only rounds
                           with no experiment open
regs_sample_capacity       CAPACITY_ERRS and the capacity flag, aborts at p = 12 %
case_*                     the directed cases in ``dv/tests/cases``, each named after its file
case_pair_revival_x, _z    an odd cluster that grows into a predecoder pair beside the
                           boundary, whose ends must still reach B, one round in each basis
boundary_tie               lone defects at detectors with two boundary edges, lower code taken
trailer_race_held, _ready  a one-round experiment within 8 cycles of a last window's hand-off
made_up_race               a made-up final round within 8 cycles of a window's end, LATENCY_LAST
last_union                 every pair two edges apart, which unites in the basis's last drain
top_layer_match            a lone defect in window 0's top layer, the extraction's last push
abort_extraction, _scan    a capacity abort in window 0 during extraction or a scan, no carry
carry_zero                 a carry that cancels window 1's only defect, and no carry after it
round_wrap                 one experiment of 65,600 rounds at one round per 64 cycles, so record
                           numbers and windows go past round 65,535, then a 33-round experiment
latency_wrap               input ahead of the decoder for 2^20 + 2^16 cycles, so a window is in
                           flight in every cycle, with LATENCY_LAST and LATENCY_HWM read after
                           every hand-off and the mark cleared now and then
latency_ci                 one round per 64 cycles, the latency percentiles at CI length
accuracy_ci                1000 experiments at p = 1 %, logical errors of the block against the
                           true errors and the model's global decoder (see Measurements)
=========================  =====================================================================

The directed cases cover the faults found when the design was reviewed: a two-defect pair at distance two, four defects in a column whose unions chain, seeds and chains straddling the commit boundary, an odd cluster meeting one that already holds B, two clusters reaching one fresh vertex in the same step, rounds with only measurement errors, boundary fusions in both bases straight after reset, steps that alternate between attaches and fusions, a carry used once, experiments of 1, 11, 21, 22, 23, 32, 33 and 44 rounds, and the five-error chain that an erasing predecoder would turn into a logical error.

The ``regs_sample`` tests read one register back to back while traffic changes its source, with one or two idle cycles now and then to shift the phase of the reads. Each run starts from reset, and every read must return the value that the register holds in its setup cycle, counted from the events that the testbench records. BACKLOG_HWM takes a new backlog one cycle after STATUS shows it, as the interface specification states. The runs go on until, for every source, some read had a change in its setup cycle and another in its access cycle, and the test fails if 16 runs per register do not get there.

The overflow and framing events are placed from the input port alone, one cycle after the beat that causes them, with the framing rules followed beat by beat. The ports do not show when a round is stored, a window is handed off, ingest drops a round outside an experiment or a basis aborts, so the testbench takes these events from the round link, the hand-off link, ingest's sequence event and the scheduler's abort. These are the points that the latency measurement uses. WINDOWS and LATENCY_HWM then take a hand-off one cycle after LATENCY_LAST. The release of rounds by the store can be placed neither from the ports nor from those links, so the backlog is compared only until eight cycles after the first window's trigger round, when no window can have been decoded yet. After that, the STATUS reads leave the backlog field out.

The window latency in ``latency_wrap`` is the testbench's own count from the cycle the trigger round crosses the round link to the hand-off. Every window of the run is checked, and the run fails if any cycle between the first trigger and the last hand-off lies outside every window, or if that span is not longer than 2^20 cycles. A cycle counter of 20 bits or fewer therefore wraps at least once inside a checked window, whatever its value at reset. The interface specification gives no rule for a latency above 65,535 cycles, so no top-level test holds a window that long (``scheduler/latency_saturation*`` covers it at unit level).

Under ``make test``, ``round_wrap`` takes about two minutes and ``latency_wrap`` about half a minute.

Measurements
------------

``make latency`` and ``make accuracy`` run the full-size measurements on one build of the top-level testbench in ``$(BUILD)/measure``, made by ``make measure_bench`` and remade only when a source is newer, so both can run at the same time. Each passes only when its run prints ``TEST PASSED``.

``make latency`` sends 100,000 rounds at one round per 64 cycles with p = q = 0.3 %. It prints the latency histogram in 32-cycle bins, the median, the 99.9th percentile and the maximum, the worst window with its phase split (extraction, scans, drains, peel), its defect, match, step and fusion counts and the position of every defect, and the number of cycles with ``s_axis_tready`` low. It fails when the 99.9th percentile is above 704 cycles, when ``s_axis_tready`` is low in any cycle, or when LATENCY_HWM differs from the longest latency measured.

``make accuracy`` decodes 10,000 experiments of 33 rounds at p = q = 1 %. The global decoder is the Union-Find decoder of the Decoding specification over all rounds of the experiment as one window with a closed top, without the predecoder, the queue limit or the step limit. It prints the logical failures of the block and of the global decoder per basis and for either basis, with 95 % Wilson intervals, the experiments that only one of the two fails, and the ratio of the two failure rates with a 95 % interval. Because both decoders see the same experiments, the interval comes from the delta method on the log of paired rates, which depends only on the experiments where they disagree. It fails when the ratio is above 1.15.

Seed sweeps
-----------

Before the release, the top-level tests were run outside CI with new seeds and settings, about 2,700 runs in all, from random flop and memory contents. Every output beat of every run matched the model, no assertion fired and no run ended on the cycle watchdog. The runs that failed did so on a premise of the test and not on the block's behaviour.

==========================================  =====  ======  =======================================================
Tests                                       Runs   Failed  Cause of the failures
==========================================  =====  ======  =======================================================
``random``, ``back_to_back``, p and q       387    3       ``back_to_back`` did not expect the capacity flag after
from 0.1 % to 3 %, 1 to 120 rounds, fixed                  a capacity abort. The check now expects it, and
and random weights, gaps and stalls                        ``back_to_back_aborts`` keeps the first failing seed.
reset, framing, sequence, in-flight and     1,998  17      The race tests calibrate their offsets without input
race tests, every reset event with                         gaps, so with ``+gap`` they miss distances of their
``reset_nth`` from 1 to 75 and up to 900                   sweep. ``reset_phase`` waits for an event that its
for unions                                                 traffic produces fewer times than ``reset_nth`` asks.
``capacity`` from p = 3 % to 15 %,          322    12      Below p = 7 % the two dense experiments of
``abort_window``, registers, wraps,                        ``capacity`` need not fill the fusion queue, and the
``boundary_tie``, ``last_union``,                          test requires an abort.
``top_layer_match``, ``carry_zero``,
``random`` at p up to 5 %
==========================================  =====  ======  =======================================================

The random runs at p of 2 % to 5 % and with random weights aborted 1,214 basis decodes on a full fusion queue in mid-stream, and every record and trailer around them matched the model. The race tests, ``reset_phase`` and ``capacity`` are run in CI only with settings that meet their premise.

Unit tests
----------

Ingest and window store
~~~~~~~~~~~~~~~~~~~~~~~

============  ==========================================================================
Test          What it shows
============  ==========================================================================
random_s*     random experiments with input gaps, store holds and releases
stress_s*     longer runs with framing and sequence errors mixed in and more reads
stream_s21    four beats every four cycles, then one round per 64 cycles, without a stall
framing_s*    TLAST early on every beat, TLAST missing, and a missing TLAST on a final round
sequence_s41  rounds outside an experiment, a first mark inside one, one-round experiments
full_s*       the store fills without releases, the window queue holds the store, and a
              made-up final round waits for room
reset_s*      reset while beats are discarded and while layer reads are in flight
============  ==========================================================================

Scheduler and output unit
~~~~~~~~~~~~~~~~~~~~~~~~~

Tests ending in ``_model`` use a behavioral output side, those ending in ``_rtl`` the real ``ufd_frame_out`` behind an AXI4-Stream sink.

=========================  ================================================================
Test                       What it shows
=========================  ================================================================
lengths_*                  experiments of every length class, each window decoded, released
                           and reported once
fast_rtl                   no gaps and short operations, so phases follow each other at once
aborts_*                   queue and walk overflows injected at random points of a decode
step_limit                 growth that is still active after step 63, and decodes that end
                           exactly at step 63
queue_full_*               eight windows waiting, so the store is held
trailer_wait_*             a first window that waits for the previous trailer
handoff_load_*             a queued window starts basis X in the cycle after the hand-off
latency_saturation*        a window held longer than the 16-bit latency field counts
resets_*                   40 resets at random times, at least one with a window in flight
=========================  ================================================================

Defect extractor and predecoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case is one basis decode with a random layer count, top, carry, base slot and weights, checked against the model's defects, status rows and matches.

================  ==============================================================
Test              What it shows
================  ==============================================================
mixed             empty, sparse, dense and motif windows mixed
predecoder_off    ``PRED_EN`` low, so no match and no radius is set
motifs            pairs, lone boundary defects and crowded defects, every match
                  kind required to appear
motifs_closed     the same with closed tops only
sparse            defect densities from 0.5 % to 40 %
dense             defect densities from 50 % to 100 %
empty             no defects
normal_windows    22 layers with an open top
short_windows     one to three layers
single_layer      one-layer windows
throughput*       no stalls, so one cycle per layer or per seed plus a fixed slack
backpressure      slow store and stalling sinks
aborts            aborts at random cycles, with store responses still in flight
================  ==============================================================

Growth, forest and peel
~~~~~~~~~~~~~~~~~~~~~~~

================================  ===========================================================
Test                              What it shows
================================  ===========================================================
growth/noise_*                    windows cut from noise at p = 0.5 % to 2 %, both bases,
                                  normal and last windows, every scan and drain checked
                                  against the model trace
growth/random_*                   independent defects at 0.5 % to 90 % per vertex, 1 to 22
                                  layers, open and closed tops, up to a queue overflow
growth/slow_sinks                 links of the forest and queue ready 30 % of the time
growth/long_latency               finds answered up to 12 cycles late
growth/fast_sinks                 every link ready at once and finds answered in one cycle
growth/abort_random               aborts at random points of a scan, then clean bases
growth/late_attach                seeds in layers 10 and 11 at weight 1
growth/shared_vertex              two seeds that reach one fresh vertex in the same step
growth/odd_meets_boundary         a defect matched to B and an interior defect 3 to 4 edges in
growth/matched_pair               a matched pair and a growing defect two edges from one end
forest/random_*                   random seeds, attaches, finds and drains, every sixth basis
                                  aborted, some runs with slow union and peel links
forest/column                     four defects in a column fused and drained together
forest/boundary_rewrite           B hangs below a root in basis X and must be a clean root in Z
forest/attach_then_find           a find right after the attach of its vertex
forest/chain*                     a deep binomial tree whose finds need eleven reads, with a
                                  leaf attached below it or eight finds in flight
forest/queue_full                 256 entries, the overflow flag on the next push, then abort
forest/queue_solo                 queue order, capacity and one pop per cycle
forest/queue_push_pop             a push meeting a pop at 0 to 5 and 254 to 256 entries
forest/queue_overlap              pushes and pops in the same cycles from near empty to deep, head
                                  presented whenever the reference holds an entry
forest/seed_attach                seeds of new clusters arriving while attaches wait, then every
                                  member found
forest/abort_drain, abort_scan    aborts in the middle of a drain or a scan
forest/throughput                 finds and drains at full rate
peel/random_*                     model decodes of noise at p = 0.3 % to 3 %
peel/tight_timing                 back-to-back unions with attaches overlapping walks
peel/slow_forest                  unions arriving slowly with long gaps
peel/abort_mid_walk               aborts while a walk is in progress, then a clean basis
peel/walk_overflow                two tree entries that point at each other, so a walk loops
                                  past 2047 reads
peel/dense_stress                 noise up to p = 8 %, with long walks and model aborts
================================  ===========================================================

Registers, formal properties and model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register tests (``reset_values``, ``first_cycle``, ``rw_strobes``, ``w1c``, ``rc_counters``, ``slverr``, ``irq``, ``header``, ``read_timing``, ``first_access``, ``back_to_back`` and two random runs of 30,000 transfers) compare every read with the cycle model, and ``header`` checks ``sw/ufd_regs.h`` against the RTL. The model captures the response in the setup phase, so ``read_timing`` changes the source of each status register in the setup cycle and, separately, in the access cycle of a read. ``first_access`` puts the setup phase of the first transfer in the last reset cycle (one wait state) and in the first cycle out of reset (none), and ``back_to_back`` clears each RC register and reads it in the next transfer with no idle cycle. The random runs also place resets in setup and access phases. The ``formal_sva`` runs drive the queue, store, scheduler, peel unit and registers with random stimulus under the same properties that the formal flow proves. The ``model`` tests are the C model's self-tests: lattice geometry, step and queue limits, the small decoding cases of the specification, random windows against the trace rules, window triggers, the global decoder and the accuracy of the block model.

Code coverage
-------------

``make coverage`` builds every bench again with ``--coverage-line --coverage-user`` into ``$(BUILD)/cov``, runs every test with its own data file, merges the data of the passing runs with ``verilator_coverage`` and reports line and branch coverage for the files of ``rtl/ufd.f``. Checkers, testbenches and the model are instrumented too, but they are left out of the figures. A source line counts when a line or branch point of Verilator spans it, and it is hit when any such point was reached in any instance of any bench. A branch is one arm of an ``if``, ``case`` or ``?:``, counted once per source location over all instances. The merged data, the lcov file ``merged.info``, annotated sources and the list of uncovered lines and arms are left in ``$(BUILD)/cov``.

The target prints a table per file, the exclusions and the cover points with their hit counts, and it fails unless all of the following hold:

* Every run passes or is listed in ``dv/known_failures.list``. The data of a failing run is left out.
* Line coverage and branch coverage are each at least 90 %.
* Every cover point below is reached at least once, and the cover checker has no point that this plan does not list.
* Every exclusion in ``dv/coverage/exclusions.list`` names exactly one source line, gives a reason, matches at least one point and is never reached.
* No RTL file changed during the run, because the data would be merged and reported against the wrong lines.

Exclusions are only for code that cannot run by design. They are:

====================================  ============================================================
Code                                  Reason
====================================  ============================================================
predecoder, ``neighbor_mask``         evaluated only for localparams, so never run in simulation
predecoder, ``lowest_boundary_dir``   evaluated only for localparams, so never run in simulation
growth, ``default`` arm of the scan   the one-bit scan state has an arm for both of its codes
====================================  ============================================================

Note that the functions of ``ufd_pkg`` are shared by the RTL, the checkers and the testbenches, so their points count calls from all of them. Also, Verilator 5.052 does not count a ``case`` or ``if`` arm whose body is a ``return`` statement. In ``opposite_dir``, for example, the function body counts close to a million calls while none of its arms counts any, although one of them runs on every call. Most arms in ``ufd_pkg`` are of that form, so the package shows far lower coverage than it has. We keep it in the totals anyway, which only makes them more conservative.

Known gaps
----------

Apart from the ``return`` arms of ``ufd_pkg``, every line and arm of the RTL and every cover point is reached by the current test list.

Cover points
------------

The cover properties are in ``rtl/sva/ufd_cover_checker.sv``, bound to ``ufd_top``. ``make coverage`` compiles the checker into every bench that builds the whole block, unless ``rtl/ufd_sva.f`` already lists it, so only the ``top`` bench counts them. Each one must be reached at least once over the whole test list.

Some events cannot happen in the whole block and are left to the unit benches. A seed or an attach never waits, because the forest only refuses them during a basis start or a union write, and the peel unit writes them to its table in the cycle they fire. Seeds come only during extraction, when the peel unit has no walk to do, so a reset at a seed never finds the peel unit busy and ``reset_peel_seed`` fails on its own trigger (a listed known failure). A walk overflow needs a corrupt tree (``peel/walk_overflow``). Growth still active after step 63 (``scheduler/step_limit``) is not expected either: an active cluster takes in every neighbor of a growing vertex within three steps, and no detector is more than six edges from B.

Input, store and scheduling
~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================  ==================================================  =======================
Cover point                       Event                                               Reached by
================================  ==================================================  =======================
``c_one_round_experiment``        a stored round carries both the first and the       backpressure_windows
                                  final mark
``c_made_up_final``               ingest stores a made-up final round                 sequence_first_inside
``c_made_up_final_framing``       a made-up final round that closes a                 framing_final_missing
                                  framing-damaged experiment
``c_framing_round``               a stored round carries the framing mark             framing_*
``c_sequence_round``              a stored round carries the sequence mark            sequence_first_inside
``c_round_stall``                 ingest holds a round that the store cannot take     random_*, back_to_back
``c_input_overflow``              a beat waits while the store is full                random_*, back_to_back
``c_store_full``                  the store holds 64 rounds                           backpressure_rounds
``c_window_queue_full``           eight windows wait and the store is held            backpressure_windows
``c_ring_wrap``                   a round is written to slot 63                       random_*, back_to_back
``c_release_last_window``         a last window releases more than 11 rounds          random_*
``c_layer_read_blocked``          a layer read waits behind a round write             random_*
``c_experiment_waits_trailer``    a first window starts right after the previous      random_*, back_to_back
                                  trailer left
``c_one_layer_window``            a window of one layer                               backpressure_windows
``c_full_last_window``            a last window of 22 layers                          random_33_*
``c_last_window_with_carry``      a last window that applies a carry                  random_33_*
``c_final_at_trigger``            a 22-layer last window with a carry, so its final   random_33_*
                                  round would otherwise have made a normal window
``c_carry_nonzero``               an extraction applies a nonzero carry               random_33_p1
``c_carry_toggle``                a timelike correction between layers 10 and 11 of   case_carry_once
                                  a normal window
``c_predecoder_off``              a basis decodes with ``PRED_EN`` low                random_33_p1_nopred
``c_weight_zero``                 a weight field of 0, which grows like 1             random_weights
``c_weight_three``                a weight field of 3                                 random_weights_313
================================  ==================================================  =======================

Extraction, growth and forest
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================  ==================================================  =======================
Cover point                       Event                                               Reached by
================================  ==================================================  =======================
``c_pair_spatial``                a pair match on a spatial edge is queued            random_*
``c_pair_timelike``               a pair match on a timelike edge is queued           case_measurement_only
``c_boundary_match``              a boundary match is queued                          case_five_error_chain
``c_future_match``                a match on a future edge is queued                  random_33_*
``c_matched_row``                 a status row with a matched defect (nonzero         random_*
                                  radius) enters growth
``c_seed_back_to_back``           seeds leave the extractor in consecutive cycles     random_*
``c_find_stall``                  a find waits because all eight forest slots are     capacity_*
                                  busy
``c_finds_at_limit``              growth has eight finds outstanding                  random_*
``c_attach_timelike``             an attach across a timelike edge                    random_*
``c_scan_push_boundary``          a scan queues a fusion to B over a boundary edge    random_*
``c_scan_push_future``            a scan queues a fusion over a future edge           random_*
``c_scan_push_stall``             a scan fusion waits for the queue                   capacity_*
``c_walk_during_scan``            a peel walk toggles edges while the next scan runs  random_*
``c_queue_deep``                  the fusion queue holds 64 entries or more           random_weights, capacity_*
``c_queue_overflow``              a fusion is pushed into a full queue                capacity_*
``c_fusion_dropped``              a drain pops a fusion whose ends already share a    random_*
                                  root
``c_union_odd_odd``               a union of two odd clusters                         random_*
``c_union_odd_boundary``          a union of an odd cluster with the one holding B    case_odd_meets_boundary
``c_union_no_toggle``             a union that toggles no path                        random_*
``c_union_chain``                 a union that shares a vertex with the previous      case_column_of_four
                                  union of the same drain
``c_union_stall``                 a union waits for the peel unit                     random_short_p1
================================  ==================================================  =======================

Aborts, output and reset
~~~~~~~~~~~~~~~~~~~~~~~~

================================  ==================================================  =======================
Cover point                       Event                                               Reached by
================================  ==================================================  =======================
``c_abort_x_then_z_done``         basis X aborts and basis Z of the same window       capacity_mixed
                                  finishes
``c_abort_z``                     basis Z aborts                                      capacity_*
``c_both_bases_aborted``          a window is handed off with both bases aborted      capacity_*
``c_handoff_wait``                a finished window waits for room in the output      handoff_wait
                                  buffer
``c_output_stall``                a beat waits on ``m_axis_tready``                   random_*, back_to_back
``c_record_flip``                 a record with a flip bit set                        random_*
``c_record_error``                a record with the error bit set                     capacity_*
``c_trailer_capacity``            a trailer with the capacity bit                     capacity_*
``c_trailer_framing``             a trailer with the framing bit                      framing_*
``c_trailer_sequence``            a trailer with the sequence bit                     sequence_first_inside
``c_trailer_lost_final``          a trailer with the lost final round bit             framing_final_missing
``c_reset_while_decoding``        reset during a basis decode                         reset_extract to _peel
``c_reset_peel_busy``             reset while the peel unit is busy                   reset_peel_union
``c_reset_output_stalled``        reset with a beat waiting on the output             reset_stalled
``c_reset_experiment_open``       reset with an experiment open                       reset_*
================================  ==================================================  =======================

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs. Each is a one-line fault on an RTL line that ``dv/mutants/draw_mutants.py`` drew with shuf, with the fault taken from a fixed list of operators, and each row names the testbench and tests that should catch it. ``make mutants`` applies every row to its own copy of the tree and runs its tests. A row is killed when a test fails, by a check or by the testbench's cycle watchdog. A build error or a wall-clock time-out is no kill.

The table keeps its rows. A row leaves only when its line is gone or when it does not build, and the script then draws a new row for the same unit, so that the table stays near half control logic. A row whose line only moved keeps its fault and follows the line. A survivor needs a test that kills it or a reason why no test can, and ``dv/mutants/waivers.tsv`` holds at most two such reasons.
