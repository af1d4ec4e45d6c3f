Design review
=============

The plan was reviewed before any RTL was written by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. A second reading of the plan and the requirements added two more cases. Each row gives the failing case, its severity, the fix now in the design, and the test or run that covers it. Tests are named as ``bench/test`` entries of the ``tests.list`` files and run by ``make test``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Round 32 of a 33-round experiment is both the trigger of window 1 and the final round. One reading decodes a normal window above a perfect round and never commits rounds 22 to 32, another commits rounds 11 to 21 twice.
     - high
     - A final round never triggers a normal window. The last window runs from round 11n to the final round with a closed top and commits every layer.
     - ``top/case_experiment_lengths`` (1 to 44 rounds against the model), ``unit/scheduler/lengths_rtl``, ``unit/model/windows``
   * - Freeing only 11 rounds per window leaves the tail of every experiment allocated, and the store fills after a few experiments.
     - high
     - Each window releases exactly the rounds it commits, the final round included.
     - ``top/back_to_back`` (200 experiments of mixed lengths, backlog read after each and zero at the end)
   * - B's vertex word is never written, so a find of B reads stale contents or a pointer left by the previous basis.
     - high
     - B's word is written at the start of every basis decode, and walks stop at B by its address.
     - ``top/case_boundary_both_bases`` (from random memory contents), ``unit/forest/boundary_rewrite``
   * - A vertex attached earlier in the same scan is visited and grows, so its fusions come ahead of the seed that should have made them.
     - high
     - The growing set is fixed at the start of the scan; growth keeps a joined-this-step mask for rows t and t+1 and skips those vertices.
     - ``top/case_commit_seeds``, ``unit/growth/late_attach``, and the per-step model replay of ``top/random_33_p1``
   * - Matching the outer end of a two-error chain beside the boundary strands the inner end, which grows for six steps and misses the cycle budget.
     - high
     - The boundary match needs no other defect within distance two, and the scan drops fusions whose ends already share a root.
     - ``top/case_boundary_chain``; the latency run prints the shape of its worst window
   * - A fusion-queue overflow in basis X left basis Z unextracted, the window's rounds allocated, and a stray carry in the next window.
     - high
     - The abort is per basis. Toggles go to delta registers that are applied when a basis finishes and discarded on an abort, the carry stays zero, and the other basis and the release of rounds go on.
     - ``top/capacity_abort`` (dense window, then clean windows checked against the model)
   * - A carry from before a reset is XORed into the next experiment, and frames start from power-up values.
     - medium
     - Frames and carries are cleared on reset and when an experiment's first window starts.
     - ``top/reset_carry``, ``top/reset_first_cycle``
   * - A walk and an attach want the tree table's port in the same cycle; if the attach waits, a later walk reads a stale direction.
     - medium
     - Seeds and attaches own the tree table's port in the cycle they fire, and walks take the cycles left, so no write ever waits.
     - ``top/case_alternating_steps``, ``unit/peel/tight_timing``, the peel checker's assertions that a seed or attach is written in the cycle it fires and that no walk read overtakes a pending walk write, and the ``peel`` formal proof
   * - With fusions (b, a), (c, b), (d, c) from four adjacent defects, the second fusion's finds returned a root that the first union was about to rewrite, and a defect was left unmatched.
     - medium
     - The drain applies one fusion at a time, and a fusion's finds start after the previous union's writes have entered the port pipeline, so they see them through forwarding.
     - ``top/case_column_of_four``, ``unit/forest/column``, and the forest checker's assertion that a union writes roots

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the predecoder erasing its matches, five data errors from a defect beside the left boundary to a defect five edges away leave the far defect to reach the right boundary, which completes a logical error in a distance-11 code.
     - high
     - Matches are not erased. A matched defect is entered as a finished cluster with a radius set by its match (Decoding specification, section Predecoder), its match is applied as a fusion before the first growth step, and a vertex on its first visit examines every edge already long enough, so growing clusters still reach it.
     - ``top/case_five_error_chain`` (no logical flip, checked against the injected errors), ``unit/model/five_chain``
   * - A missing TLAST on an experiment's final round drops its final mark, and resynchronization discards the next experiment's first round, so the two experiments merge under one trailer.
     - high
     - Ingest acts on marks in dropped rounds and discarded beats. A final mark closes the open experiment with a made-up final round, and a first mark closes it the same way and opens the next experiment marked as damaged.
     - ``top/framing_final_missing`` (two trailers, both marked), ``unit/ingest/framing_s31``, ``unit/model/lost_final``

Review of the latency and area changes
--------------------------------------

The phase sequence without gap cycles, the window queue in RAM, the extraction that starts with the basis, the turned predecoder and the area rework of every unit were reviewed in the same way, from the specification and the architecture description only. The cases were worked through on paper and with small scripts, and a suspected fault was reported wherever the documents allowed a wrong outcome. A top-level test was then written for each, from the specification and the reference model. None of them failed on the design as built, and they stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The predecoder works on the X graph with basis Z turned onto it. If it chose between two boundary edges in the turned numbering, a lone Z defect at detectors 1 to 5 or 54 to 58 would be matched on the wrong one of its two boundary edges, and the Z-basis frame would differ from the specification (the flip record would not).
     - high
     - None needed. Every lone boundary defect is matched on the edge with the lower direction code in its own basis, and seeds and matches leave in ascending order of the basis's own numbering.
     - ``top/boundary_tie`` (each detector with two boundary edges in both bases, an error on either edge, frames exact)
   * - A one-round experiment whose round is stored in the cycle the previous experiment's last window is handed off could start before that experiment's trailer has read the frames, which the start clears.
     - high
     - None needed. A first window loads only after the previous trailer's last beat.
     - ``top/trailer_race_held``, ``top/trailer_race_ready`` (the round swept from 8 cycles before to 8 after the hand-off, output held and always ready)
   * - A push meeting a pop when the fusion queue holds two entries could leave the next head a cycle late.
     - medium
     - None needed. The push waits for a cycle only when a pop needs the RAM port.
     - ``unit/forest/queue_push_pop`` (reference FIFO every cycle), the ``fusion_queue`` formal proof
   * - The first drain costs five to six cycles per predecoder match, although both ends of a match are fresh singletons or B and the union's outcome is known without a find.
     - medium
     - Not changed. The 99.9th-percentile latency is within its target (see the README), so the match unions still run through the drain.
     - ``make latency``
   * - The architecture text said the first rows are already buffered when the extraction starts, which no longer holds with both starts in one cycle.
     - low
     - Text corrected.
     - the text only; no test measures the cycle of the first status row
   * - Two windows queued in consecutive cycles around the end of basis Z could delay the queue RAM's read of the next entry by more than the one cycle the load allows.
     - low
     - None needed. The test below passes with every window checked against the model.
     - ``top/made_up_race`` (made-up final round swept around the end of basis Z, next experiment one cycle later), ``unit/scheduler/handoff_load_*``
   * - ``basis_finish`` in the ``drain_done`` cycle could come while the last union's toggles are still on their way to commit.
     - medium
     - None needed. The test below passes, so every toggle of the last union reaches commit before the basis finishes.
     - ``top/last_union`` (every two-edge chain in both bases, with the finish in the ``drain_done`` cycle seen 106 times)
   * - The last predecoder match of a basis could be missed by the drain if it were accepted in the cycle extraction ends.
     - medium
     - None needed. The test below passes.
     - ``top/top_layer_match`` (a lone top-layer match at every detector of both bases). The exact cycle never occurred, because the last match is accepted a cycle before ``extract_done``.
   * - An abort in extraction or in a scan must leave the other basis, the next window's carry and the following experiments intact.
     - medium
     - None needed. The testbench's window monitor was corrected to expect no status rows for the layers an aborted extraction never sent.
     - ``top/abort_extraction``, ``top/abort_scan``
   * - A window whose correction has no edge across the commit boundary must leave a zero carry.
     - low
     - None needed.
     - ``top/carry_zero``

Review of the registered reset and response
-------------------------------------------

The registered reset, the registered APB response, the candidate head register of the growth issue unit and the new write-hit compare of the forest were reviewed in the same way, this time from the interface specification and the RTL. We worked through a reset in the middle of a transfer, a setup phase in the last reset cycle, a visit and a fill of the head in the same cycle, a root that returns while the candidate table is empty, and a write to an RC register followed at once by a read, each in a small simulation of the block or of the unit. Two faults showed, and both are fixed.

The other cases held. A transfer with its setup phase in the first cycle with ``rst_n`` high takes one wait state and returns the register as it is in its access cycle, and one a cycle later takes none (``unit/regs/first_access``, ``top/reset_read_first``, ``top/reset_read_second``). A read straight after the clear of a counter returns 0, or 1 when an event falls in the access cycle of the clear (``unit/regs/back_to_back``). A sequence error swept over twelve positions around such a clear and read of SEQUENCE_ERRS gave the value of the specification in each. The head register and the write-hit compare change no cycle. In every growth and forest unit test, the ports of the issue unit and the forest's write-hit register carried the same values in every cycle as in the RTL before the change. In the four growth tests where we counted them, a visit met a root from the find response in the same cycle 13,173 to 46,128 times, and a root went straight into an empty head 5,990 to 29,244 times. The growth checker also asserts in every unit and top-level test that the head is full exactly when the response pointer is ahead of the read pointer, and that the fill pointer is the read pointer plus the head's valid bit.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A read of ID has its setup phase in the cycle in which ``rst_n`` first goes low. In the next cycle, the first one of reset, PREADY is high, PRDATA holds 0x5546_0B01 and ``irq`` is still high, because the response and interrupt flops are cleared only at the following edge. The interface specification requires them low from the edge that first samples ``rst_n`` low. A write in the same place completes on the bus although reset discards it.
     - medium
     - PREADY, PSLVERR, PRDATA and ``irq`` are gated by the registered reset, which is a flop, so no input reaches them through logic. A transfer caught in its access phase by reset completes after reset with one wait state.
     - the register checker's assertion that all four are low in every reset cycle, ``unit/regs/random_a`` and ``random_b`` (resets in access phases, every cycle against the register model), ``top/reset_read_at_edge``
   * - Every unit sees reset through the reset register, so the gate-level reset check, which tied ``rst_n`` low and listed the flops with a constant next state, would have found only the reset register and compared one flop after reset. Reduced that way after a generic Yosys synthesis of the RTL, 1 of 3,592 flops had a constant next state, against 1,149 of 3,533 before the change.
     - medium
     - The reset list is found in three reductions, the last with the reset register's output tied low (Implementation, section Gate-level simulation). The script stops when it finds no reset register or a flop that takes a constant from ``rst_n`` directly.
     - ``make gls``, which also checks the reset register after the last edge with ``rst_n`` low and after the last reset edge

Faults found after release 1.0
------------------------------

Two faults were found after the release. Accuracy runs on more seeds than the one of ``make accuracy``, and random single-round errors of weight 4 and 5, showed logical errors that the decoder without its predecoder does not make. One-cycle resets placed throughout a decode fired a checker. The new rule for pair matches changes the predecoder only, and it was worked through for every weight from 1 to 3 against the growth rule of the Decoding specification before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Both ends of a pair match started at radius ``W`` of their edge's class. Once a later cluster fused with the pair, each end was first visited with ``r_old = W``, so none of its edges to fresh vertices or to B was examined, and the merged cluster grew across the patch instead of to the boundary beside the pair. Z errors on qubits 67, 99, 101 and 102, or X errors on qubits 20, 30, 50 and 60, were corrected to a logical error.
     - high
     - Both ends of a pair start at radius ``W_min - 1``, below the weight of every edge, so the first visit of each end examines its edges as an unmatched defect's would. A boundary match keeps the weight of its edge, because its cluster holds B and never grows again.
     - ``top/case_pair_revival_x``, ``top/case_pair_revival_z`` (no logical error, checked against the injected errors), ``unit/model/pair_revival``, the status rows of ``unit/extractor/*``, ``unit/growth/matched_pair``, ``make accuracy`` and the same run on seeds 1 to 5
   * - The commit carry checker was bound with the top-level ``rst_n``, while the units see the reset register one edge later. With ``rst_n`` low at exactly one edge during a commit, the checker cleared its state at that edge, the commit unit still sent a toggle in the next cycle, and the checker reported a toggle before extraction. The cover checker was bound the same way, so its counts ran one cycle ahead of the units around a reset.
     - low
     - Both checkers are bound with the reset register, as the top checker already was. The design is unchanged.
     - ``top/reset_pulse`` (one-cycle resets through window 0, at the end of each basis and at correction toggles, each followed by reset values and a clean experiment)
