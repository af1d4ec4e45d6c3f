Readout design review
=====================

The plan of the readout block was reviewed before any RTL was written by a reviewer who had only the requirements, the plan and the decoder's stream and lattice specification. The reviewer worked concrete cases through ordinary operation, limits, errors, resets and the budgets, and reported only faults that could be shown. Each row gives the failing case, its severity, the fix now in the design, and the test or run that covers it. Tests are named as ``bench/test`` entries of the ``tests.list`` files and run by ``make test``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The core waits at read = write = 12 (Gray 1010) in mid-readout. ``fe_rst_n`` clears the write pointer to 0000, two bits change, the core samples 1000 and reads stale slot 4, so group 4 gets a second feedback beat. With ``fe_clk`` slower than ``clk``, a one-cycle ``rst_n`` falls between two ``fe_clk`` edges, and the core clears its read pointer alone and reads twelve stale entries.
     - high
     - Each reset crosses as a request and acknowledge handshake that completes for a one-cycle pulse. The side in reset holds its pointer, the other side stops, and both pointers clear together once both have acknowledged.
     - ``rdo_top/reset_fe_pulse_fast``, ``rdo_top/reset_fe_long_slow``, ``rdo_top/reset_core_pulse_slow``, ``rdo_top/reset_core_long_fast``, ``rdo_top/reset_both``, the reset tests of ``unit/rdo_cdc_fifo``, and the proof ``formal/rdo_cdc_fifo``
   * - ``fe_rst_n`` is pulsed while beat 20 of a measure readout waits. The reset receiver takes beat 20 as a first beat, numbers it qubit 0 and meets TLAST on its 40th beat, so qubits 40 to 119 use the calibration of qubits 0 to 79 and the decoder gets a second round for one readout.
     - high
     - The first beat of every readout carries a start bit in TUSER. After a reset, a flush or a framing error the receiver drops beats up to the next start beat.
     - ``rdo_top/fe_reset_hold_resume``, ``rdo_top/fe_reset_hold_long_slow``, ``rdo_top/framing_start_inside``
   * - Without reset, a stabilizer with S = 1 reads 1, 0, 1, 0, 1. If readout 2 loses the qubit and repeats ``o(1) = 0``, then S(2) = 0 and S(4) = 1, so the decoder sees two false events. A data readout that loses qubits 100 to 120 puts the previous experiment's values into the raw parity and the perfect round, and the result goes out valid.
     - high
     - A missing measure qubit repeats its stabilizer, ``S(r) = S(r-1)``, and without reset its stored outcome becomes ``o(r-1) xor S(r-1)``. In a damaged data readout each B stabilizer on a missing qubit repeats its last S, and the pairing entry has no parity, so the result is not trusted.
     - ``rdo_top/cut_tlast_mode0``, ``rdo_top/cut_tlast_mode1``, ``rdo_top/cut_tlast_data``, ``rdo_top/cut_flush_mode0``, ``rdo_top/cut_flush_mode1``, ``rdo_top/cut_flush_data``, ``unit/rdo_model/missing_measure``, ``unit/rdo_model/damaged_data``
   * - Experiment E1 (33 rounds, measured in Z) is followed by E2 (2 rounds, in X), so software writes B = X between the two data readouts. E1's records arrive up to 704 cycles later and are combined with the X flips, and a wrong result goes out valid.
     - high
     - B and the reset mode are sampled per experiment at its first readout from a next-experiment register. B travels in the pairing entry, and the logical unit keeps both flip parities and picks one at the trailer.
     - ``rdo_top/back_to_back``, ``rdo_top/back_to_back_slow_fe`` (alternating basis and mode, decoder output delayed by 100 to 900 cycles), ``rdo_top/next_exp_phases``
   * - If the decoder is reset alone after E1's data readout, it never sends E1's trailer, E2's trailer pairs with E1's parity, and every later result is shifted with valid high. A reset of the readout block alone while a trailer is owed fails the same way in reverse.
     - high
     - The block drives the decoder's reset (``dec_rst_n``, from a flop, low while its core is in reset), so the two reset together. Each pairing entry carries its round count, and a trailer with another count is a pairing error with the result not trusted.
     - ``rdo_top/reset_owed``, ``rdo_top/pairing_count``, ``rdo_top/pairing_no_entry``, and the resets of ``system/`` with the decoder

Review of the interface specification
-------------------------------------

The interface specification changed the plan in several places (a framing entry for stray beats, admission by two free pairing entries, the shot log in three 256 x 16 macros, per-group sampling, the reset timing). It was reviewed in the same way before the tests closed, by a reviewer who had only the requirements, the plan, the plan's review and the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With no decoder connected, every data readout pushes a pairing entry that only a trailer removes. After 15 experiments admission waits forever, the FIFO fills, TREADY stays low and feedback stops, and no raw parity is ever reported.
     - high
     - CTRL.DECODER_EN (reset 1). While it is clear, rounds are dropped, each pairing entry gives its result at once with the raw parity, and decoder beats are ignored.
     - ``rdo_top/no_decoder``, ``unit/rdo_model/no_decoder``, ``unit/rdo_model/no_decoder_owed``
   * - Reset registered once left the handshakes live in the cycle after the edge that samples reset low, so a trailer or a result beat completed into logic that was reset at the next edge. The unit reset edges were stated one edge too long.
     - medium
     - The top gates every handshake output with the reset register, so ports are quiet from that edge. The units reset at edges R + 1 through H, and ports accept from the cycle after H + 1.
     - ``rdo_top/first_access_core``, ``rdo_top/first_access_fe``, the reset tests, and the port checker's reset assertions
   * - Entries of a readout not yet admitted were dropped by a flush without a trace, and which groups of a readout in flight reach the core depends on the crossing.
     - medium
     - Every flush that ``fe_rst_n`` requests with the core out of reset counts one framing error. The specification states that the groups which reached the core are used and that the feedback port shows them.
     - ``rdo_top/cut_flush_*``, ``rdo_top/reset_fe_*``, ``system/fe_cut*``
   * - The latency bounds were stated without their conditions (a readout waiting for admission, a group closed by a later start beat, a source faster than the core).
     - medium
     - The bounds hold for a readout admitted without waiting, at most 64 groups per microsecond, no table access during the readout, and count from the beat that ends the group.
     - ``rdo_top/rate``, ``make readout_rate``
   * - Back-to-back table accesses during a readout each hold a lookup and can push feedback past 12 cycles.
     - medium
     - Stated as a condition of the bound. The access takes a free cycle of its own bank, which a readout leaves most of the time.
     - ``rdo_top/cal_traffic``, ``unit/rdo_disc/full_rate_*``
   * - A counter cleared in the cycle of an event of four results was said to read 1.
     - low
     - It reads that cycle's count.
     - the register checker's counter-clear assertion
   * - Per-group sampling of CTRL and CODEWORDS had no window.
     - low
     - Sampled after the group's later beat and no later than its feedback beat, monotone over a readout.
     - ``rdo_top/feedback_toggle_mid``, ``rdo_top/reg_phases``
   * - The errors table called stray beats a damaged readout, and the crossing listed no entry that carries their error.
     - low
     - A framing entry is written for the first stray beat of a run. It needs no admission.
     - ``rdo_top/framing_stray``
   * - A start beat that closes a readout on a single beat and carries TLAST gives two entries in one cycle.
     - low
     - A three-entry queue in front of the FIFO. TREADY drops only under backpressure.
     - ``rdo_top/framing_start_inside``, ``rdo_top/rate``

The reviewer also found that an experiment reopened by a sequence error after a core reset, in reset mode 1, takes ``o(-1) = 0`` and could report a trusted result. Experiments opened by a sequence error now carry no raw parity (``rdo_top/sequence_outside``, ``rdo_top/sequence_data_outside``).

Faults found in the implemented block
-------------------------------------

These faults were found after the block was built, by tests, by power-up sweeps in simulation, by the proofs of the crossing FIFO and by a review of the rebuilt flush handshake with an exhaustive model of it. The same review notes that the FIFO's pointers have no reset, which the Crossing section of the architecture explains.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - CAL_ADDR is 0x2B2 and a CAL_DATA write waits behind lookups. Two to four cycles after its setup phase, ``rst_n`` is low for one to four cycles, and the master holds the transfer. After the reset the write lands on entry 0 word 0, because the register block addressed the table from the live CAL_ADDR, which the reset had cleared. Held reads return entry 0 word 0, held shot log reads entry 0 of the log, and an out-of-range CAL_DATA held at the reset edge writes entry 0 word 0 without PSLVERR.
     - high
     - The register block copies CAL_ADDR, its range check and SHOT_ADDR in every setup cycle into flops without reset and addresses the memories from the copy for the rest of the transfer. The shot log takes no result after edge ``R``. The Reset section gives the outcome.
     - ``rdo_top/reset_cal_*``, ``rdo_top/reset_shot_*``, ``rdo_top/reset_cal_out_of_range*``, ``rdo_top/reset_register_read*``, ``rdo_top/reset_shot_in_flight*``, and the register checker's assertions that every request carries the address of its setup cycle
   * - Every flop starts at a random value, both resets are low for six core cycles and released together, and no beat is offered. From a few power-up states (the write side in done with its pending flag, the read side in clear) a second flush starts after the core has left reset and counts a framing error, so FLAGS reads 1. The handshake's phase and pending flops had no reset, and a gate netlist started from X kept them unknown.
     - medium
     - The flush handshake was rebuilt as one unit per side (``ufd_rdo_cdc_flush``) with hold, request and acknowledge flags that cross as single bits. Every handshake flop but the request is reset, the request is known from the first settled edge, and a side ignores its view of the other side for three edges after its reset. One edge of each clock with both resets low is a complete power-up.
     - ``unit/rdo_cdc_fifo/power_up_*`` (random values in every control and synchronizer flop, 300 power-ups per test), the proof ``formal/rdo_cdc_power_up`` (any state, one edge of each clock), all ``rdo_top/power_up_*`` runs, ``rdo_top/reg_reset_seed855``, ``make gls_rdo``
   * - In the first version of the rebuilt handshake, a side is reset again after it has withdrawn its request, while the other side still acknowledges. Its new request goes up at once, the old acknowledge is taken as its answer, and the two sides leave the flush out of step, so the core reads an entry that the flush dropped (``unit/rdo_cdc_fifo/join_fe_fast``, seed 41).
     - high
     - A reset leaves the request as it is and raises the hold flag instead. A new request goes up only into a low acknowledge, and an acknowledge is raised only for a request whose hold is down.
     - ``unit/rdo_cdc_fifo/join_*``, ``formal/rdo_cdc_fifo``
   * - In the first version of the rebuilt handshake, a side is reset while it acknowledges. Its acknowledge drops after one cycle, the other side takes that pulse as its answer, and once settled the first side acknowledges the withdrawn request again from an old view of it. The other side clears its pointer again after it has resumed, and an entry accepted in between is lost (an exhaustive model of that version with synchronizers that resolve a changing bit late).
     - medium
     - The side that was reset keeps the other side stopped with its hold and its own request until its view of the other side is current, and it acknowledges only a request whose hold is down.
     - ``formal/rdo_cdc_fifo`` (late capture, each side reset at any time)
   * - Both sides are reset again while their own flushes are under way, for example at power-up and then each a few cycles later. A side reset while it acknowledges forgets its answer and, from an old view of the other side's request, answers it again. The other side takes that as the answer to its own new request, and the core reads a stale entry (``formal/rdo_cdc_fifo/rdo_cdc_fifo_both_again.sby``, step 21).
     - medium
     - None in the design, because keeping the acknowledge through a reset would leave a gate netlist started from X unknown. The Reset section leaves the outcome open for this case and asks a system that pulses both resets to let one side's flush complete before it resets that side again.
     - ``formal/rdo_cdc_fifo`` with one side at most reset again, ``rdo_cdc_fifo_both_again.sby`` (fails, outside ``make formal``)
   * - The flush bound of 24 cycles of the slower clock counted two edges for each crossing. A synchronizer that takes a changing bit one edge late in every crossing makes a power-up flush last longer, and a bound of 26 fails.
     - low
     - The bound is 28 cycles of the slower clock.
     - ``formal/rdo_cdc_power_up`` with late capture, and the bound checks of ``unit/rdo_cdc_fifo`` and ``rdo_top``
