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
ufd_rdo_cdc_fifo   eight entries in flops, Gray pointers with a wrap bit
ufd_rdo_cdc_flush  flush request and acknowledge of one side of the crossing FIFO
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

A reset of either side flushes the FIFO. Each side has a small handshake unit (``ufd_rdo_cdc_flush``) with three flags, hold, request and acknowledge, and each flag crosses to the other side through its own one-bit ``ufd_sync``. A reset raises the side's hold, which stops the other side within a synchronizer delay, and leaves the side owing a flush. Once out of reset and settled, the side raises its request as soon as it sees the other side's acknowledge down, and drops its hold one edge later. The other side answers a request whose hold is down by clearing its pointer and raising its acknowledge. The requester then clears its own pointer and withdraws its request, which settles what it owed. The acknowledge drops once the request is gone and the requester's pointer reads zero. Each side runs again after two edges in a row with no flag up on either side and nothing owed.

===========  ===============  ===========================================================
Flag         After a reset    Up while
===========  ===============  ===========================================================
hold         1                the side owes a flush, until the edge after its request is
                              up out of reset
request      unchanged        the side owes a flush, from the first settled edge at which
                              the other side's acknowledge is down, until that
                              acknowledge is seen
acknowledge  0                the other side's request is seen with its hold down, then
                              while that request stays up, and after it drops until the
                              other side's pointer reads zero
===========  ===============  ===========================================================

A reset leaves the request as it is, so a request is never cut short and an acknowledge answers a request that is still up. A reset that comes while the request is up joins the flush under way. A reset that comes after the side has withdrawn, while the other side still acknowledges, holds its new request back until that acknowledge has dropped, and the hold keeps the other side stopped in between. The other side never answers a request while the hold is up, which covers a request flop that holds a power-up value through a short reset.

One case is left open. A reset clears the acknowledge, so a side that is reset while it acknowledges forgets that it has answered. If its view of the other side's request is still old when it settles, it answers that request a second time. When the other side has meanwhile been reset again during its own flush, it can take this late acknowledge as the answer to its new request. The two sides then leave the flush out of step, and the core can read a stale entry. So the Reset section of the interface specification leaves the outcome open when both sides are reset again during their own flushes, and the proof ``formal/rdo_cdc_fifo`` assumes that one side at most does so. Keeping the acknowledge through a reset would close the case, but a gate netlist started from X could then not leave reset with known outputs, because the acknowledge and the request would both hold unknown values.

A side clears its pointer only in a cycle where it sees the other side's request or acknowledge, so only once the other side has stopped using that pointer. A side in reset holds its pointer, because the other side may still be reading it, so the pointers have no reset of their own, and the flush that every reset starts clears both. Every flop of the handshake except the request is reset by its own side's reset, and the request is known from the first settled edge on. What the handshake also needs is a view of the other side that is not stale, because the synchronizer flops are not reset and start with arbitrary values. For that, a side ignores the other side's flags for three edges after its own reset ends. At power-up the other side's first reset edge can fall just before our first edge out of reset, and the two synchronizer stages then show its reset values from the third edge on. So one edge of each clock with both resets low is enough for a power-up, in either release order, and every power-up state gives exactly one flush and no cut. A gate netlist started from X also leaves reset with every control output known (``make gls_rdo``).

A side waits for two quiet edges because flags that change at one edge of the other side reach it through separate synchronizers and can arrive one edge apart. When a side is reset while it acknowledges, for example, its acknowledge drops at the same edge as its hold rises, and the other side may see the drop first.

The flush ends after the later reset, because a side in reset still owes its flush and keeps its hold up. A reset on a side that is still flushing joins the flush on that side, and its hold keeps the other side in the flush too. The other side may already have finished and run for a few cycles before the new hold reaches it, and it then takes part in a second flush. ``wr_flushing`` and ``rd_flushing`` are registered. They are high from the first edge that samples the reset (or that sees a flag of the other side) until the side runs again. ``rd_cut`` pulses for one ``clk`` cycle when the read side was running and sees the write side's hold or request. It comes in the cycle after the last possible read, and reads stay blocked until the flush ends.

For example, a one-cycle ``fe_rst_n`` pulse raises the write side's hold at edge F + 1. The core sees it two or three ``clk`` edges later, and at the next edge it raises ``rd_cut`` and stops. With ``S`` the ``clk`` edge after which the read side first sees the hold, ``rd_cut`` is high from edge ``S + 1`` and the framing error reaches FLAGS and FRAMING_ERRS at edge ``S + 7``. Three edges after its reset the write side raises its request, the core clears its pointer and acknowledges, and the write side clears its own pointer and withdraws. Each of these steps costs one synchronizer delay on the receiving side. In the unit testbench a flush ended at most 15.7 cycles of the slower clock after the later reset, and with synchronizers that resolve late at every crossing the power-up proof bounds it at 28.

Every signal that crosses is a Gray pointer or a single flag, so it changes by one bit per edge of its own clock and the far side sees either the old or the new value. The one multi-bit change, the pointer clear, happens only while the other side has stopped. The requester clears its pointer at the edge where it drops its request, and the other side waits for that pointer to read zero before it drops its acknowledge. A sampled zero means every bit of the clear has arrived, because each bit of a cleared pointer only moves toward zero.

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
