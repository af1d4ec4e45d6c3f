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
