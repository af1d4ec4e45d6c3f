Readout architecture
====================

The readout block has two clock domains. The receiver runs on ``fe_clk`` at the rate of the results port, and everything else runs on ``clk``, the decoder's 64 MHz clock. Only the crossing FIFO's pointers and its flush handshake cross between them. The core handles one group of four results a cycle, which is a little more than the two results a cycle that the front end can deliver at 125 MHz, so the core never throttles the front end and its pipeline never stalls once a group has entered it.

.. code-block:: text

   result_axis --> rx --> cdc_fifo ==|==> disc --+--> feedback ------> feedback port
    (fe_clk)              (8 x 142)  |   (4 lanes,|--> round ----------> round_axis
                                     |  4 banks)  |     |   ^ admit
                                     |            |     v
                                     |            |   logical <-------- decoder_axis
                                     |            |     +-------------> logical port
                                     |            +--> shot log
                                     |   APB4 <--> regs (cfg, table and shot log access, flags, counters)

Units
-----

=================  =====================================================================
Module             Work
=================  =====================================================================
ufd_rdo_rx         start-beat search, beat count against the kind, TLAST check, two beats
                   packed into one entry of four results, a three-entry queue, TREADY
ufd_rdo_cdc_fifo   eight entries in flops, Gray pointers with a wrap bit, flush handshake
ufd_sync           two-flop synchronizer, the only cell that a crossing signal enters
ufd_rdo_disc       admission, four calibration banks, table access slots, the pipeline
                   from pop to state beat
ufd_rdo_disc_lane  the two discriminants of one result and its state
ufd_rdo_feedback   codewords of a group, one registered beat
ufd_rdo_round      experiment state, outcomes and stabilizers, final round, raw parity,
                   two-round buffer, admission grant, pairing pushes
ufd_rdo_logical    16-entry pairing FIFO, flip parities, trailer pairing, logical results
ufd_rdo_shot_log   I, Q and state of one qubit in three 256 x 16 memories
ufd_rdo_regs       APB4 slave, configuration, flags, counters, interrupt
=================  =====================================================================

The units talk through interfaces with modports: ``ufd_rdo_entry_if`` (receiver to FIFO and FIFO to discriminator), ``ufd_rdo_state_if`` (discriminated groups to the feedback unit, the round assembler and the shot log), ``ufd_rdo_admit_if``, ``ufd_rdo_pair_if``, ``ufd_rdo_table_if``, ``ufd_rdo_shot_if`` and ``ufd_rdo_event_if`` (events and status for the register block). The entry, calibration, configuration, pairing and result formats are packed structs in ``ufd_rdo_pkg``.

Receiver
--------

The receiver classifies each beat against its framing state as it is accepted. A flop marks the expected last beat one beat ahead, so no beat-count compare sits behind the inputs. One beat can produce two entries, the close of the readout it interrupts and its own (a start beat that also carries TLAST, for example), so entries wait in a three-entry queue in front of the FIFO. TREADY is a flop. It is set only when the queue can take whatever the next beat could add, assuming the FIFO takes nothing in that cycle, so it drops only under backpressure and never at full rate while the FIFO has room.

Crossing
--------

The crossing FIFO (``ufd_rdo_cdc_fifo``) holds eight entries in flops written on ``fe_clk``. Each side keeps a Gray pointer with one wrap bit, and each pointer crosses to the other side through a ``ufd_sync`` pair. The write side is full when its pointer equals the synchronized read pointer with the two top bits inverted, and the read side is empty when its pointer equals the synchronized write pointer. ``wr_ready`` and ``rd_valid`` are registered from the next pointer value, so one write per ``fe_clk`` cycle and one read per ``clk`` cycle are possible. The head entry is registered into ``rd_data`` on ``clk``, loaded only from a slot whose write pointer has already crossed. That slot cannot change while it is read, so the storage read is the one path that crosses without a synchronizer.

A reset of either side flushes the FIFO. Each side steps through four phases, and the phase itself crosses to the other side as a two-bit Gray code through its own ``ufd_sync``. Each side also sends an up flag through a one-bit ``ufd_sync``. The flag drops at the first edge that samples the side's reset and rises two edges after the reset ends, one edge after any phase change that the reset made.

=======  ====  =====================================================================
Phase    Code  The side
=======  ====  =====================================================================
run      00    moves entries, and leaves on its own reset or when the other side is
               in request or clear
request  01    has stopped and holds its pointer, until it sees the other side in
               request or clear
clear    11    has cleared its pointer (on entry), and leaves once its own reset has
               ended, the other side is up and in clear or done, and the other
               side's pointer reads zero
done     10    waits until the other side is up and no longer in clear, then returns
               to run
=======  ====  =====================================================================

So a side clears its pointer only after the other side has stopped using it, and runs again only after the other side has cleared its own pointer and left reset. Neither side can finish a flush while the other is in reset, so the flush always ends after the later reset. A reset that arrives in request or clear joins the flush under way. One that starts in done is remembered as a pending flush, which starts straight after this one because the other side may already be running again. While both resets stay low for three edges the pending flush is dropped, because the flush under way then covers both resets. The phase registers are not cleared by the side resets: a reset is an input to the handshake, which is what lets a one-cycle pulse complete. ``wr_flushing`` and ``rd_flushing`` are registered and stay high from the first edge that samples the reset (or the other side's request) until the side is back in run. ``rd_cut`` pulses for one ``clk`` cycle when the read side, running out of reset with no flush pending and ``rd_flushing`` low, enters request because of the write side. It comes in the cycle after the last possible read, and reads stay blocked until the flush ends.

At power-up the phases, pending flags, up flags and synchronizers hold arbitrary values. With both resets low together for five edges of each clock (five cycles of the slower clock, since the clock ratio is below two) every such state ends in exactly one flush, which completes after the later reset and reports no cut. Fewer edges are not enough, because each synchronizer must refill from the other side's reset before a side can tell a real request from a stale one. In a four-state simulation an unknown phase takes the done branch of the phase logic and stays in done until the other side is up, so the RTL leaves reset with known outputs. A gate-level netlist does not resolve this way: the phase logic holds an unknown phase, and resolving it in reset would need a phase to move backward, which a stale view of the other side can mistake for progress. The release check of the netlist therefore needs a known power-up value in the two phase registers.

For example, a one-cycle ``fe_rst_n`` pulse puts the write side in request at edge F + 1. The core sees it two or three ``clk`` edges later, raises ``rd_cut`` at the next edge and clears its pointer a cycle after that. With ``S`` the ``clk`` edge after which the read side first sees the request, ``rd_cut`` is high from edge ``S + 1`` and the framing error reaches FLAGS and FRAMING_ERRS at edge ``S + 7``. The write side clears its own pointer once it sees the core's request, and each remaining step costs one synchronizer delay on the receiving side. In the unit testbench the flush ended at most 10 cycles of the slower clock after a reset of one side alone, and at most 13 after the later of two overlapping resets, against the 24 of the specification. ``wr_flushing`` rose at most 3 ``fe_clk`` cycles after edge R + 1 of a core reset.

Every signal that crosses is a Gray pointer, a Gray-coded phase or an up flag, so it changes by one bit per edge of its own clock and the far side sees either the old or the new value. Phases only ever move forward, so a side's view of the other is never older than the phase it last acted on. The one multi-bit change, the pointer clear, happens only while the other side is in a phase that ignores that pointer. A pointer is cleared at the same edge as its phase moves to clear, so once a side sees the other in clear or done, each synchronized pointer bit only moves toward zero, and reading zero means the clear has fully arrived. The synchronizer flops are not reset, because a reset value would show the far side as idle and empty for two cycles, long enough for the handshake to act on it.

Discriminator
-------------

The calibration table sits in four banks, one per lane (qubit number modulo 4), each a ``ufd_sram_sp`` of 64 words of 128 bits (two 64x64 macros). A bank row is addressed by ``{kind, group}``, so the four results of a group are looked up in one cycle. The pipeline from the pop to the state beat is four cycles: the read is issued in the pop cycle, the row is registered because the macro's read data arrives late in the cycle, the four 16 x 12 products of each lane are registered, and the sums, compares and state go into the output flops. The discriminants are exact in 29 bits.

A start entry waits at the head until the round assembler grants admission. Table accesses from the register block take a cycle in which their bank has no lookup. After 16 cycles of waiting the discriminator holds one pop to make room, which bounds a CAL_DATA access at 18 wait states.

Feedback
--------

The feedback unit maps each lane's state to its kind's codeword when the calibration entry enables feedback for that state, and registers the beat once onto the ports.

Round assembler
---------------

The round assembler applies the experiment rules at the start group of each readout, so each readout knows its marks and its pairing entries before its results end. Outcomes are stored per group as they arrive, with a mask of the qubits that arrived. In the cycle after the finish (or the cut) the round is formed from them and from the experiment's previous outcomes and stabilizers, which covers both reset modes, the imputation of missing qubits and the final round of a data readout (the sixty stabilizers of the measured basis from their supports in the decoder's tables, and the raw parity over the logical support). A readout that opens an experiment reads the previous values as zero, so the next readout's start group can land in the same cycle without a clear.

Finished rounds wait in a two-slot buffer for ``round_axis``. The grant counts readouts admitted but not yet built, so a readout is admitted only when its round is sure to find a slot, and each admitted readout reserves the pairing entries it can push. The first beat of a round is presented two cycles after the finish beat reaches the assembler.

Logical unit
------------

Records fold their flip and error bits into the open experiment. The closing trailer beat is registered, and the oldest pairing entry is popped one cycle later, so a push in the trailer's own cycle lands first. The result goes out two cycles after the trailer's last beat.

Register block
--------------

Register accesses follow the decoder's discipline: the response is captured in the setup phase and presented from flops in the access phase. CAL_DATA, SHOT_IQ and SHOT_STATE raise their request from the setup phase on and hold PREADY low until the table or the shot log answers. The request is addressed by CAL_ADDR or SHOT_ADDR as it was in the setup cycle. We copy both registers in every setup cycle into flops without reset and address the memory from the copy for the rest of the transfer. A transfer that is waiting for its memory when the core is reset is held by the master and asks again after the reset, when the registers have been cleared, so it still reaches the word it was set up for.

Reset
-----

Each reset is registered once in its own domain, and ``dec_rst_n`` is the core's reset register. The top gates the handshake outputs with the reset registers, so every port is quiet from the edge that first samples its reset low, and no transfer completes into a unit that is about to be reset.

Memories
--------

==================  ==========================  ====================================
Memory              Macros                      Word
==================  ==========================  ====================================
Calibration banks   4 x 2 x 64x64               one calibration entry (128 bits)
Shot log            3 x 256x16                  I, Q, state of one logged result
==================  ==========================  ====================================

The eleven macros hold 45,056 bits.
