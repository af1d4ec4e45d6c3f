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

The FIFO keeps its eight entries in flops. Each side keeps a Gray pointer with one wrap bit, and each pointer crosses to the other side through ``ufd_sync``, so full and empty come from synchronized pointers. The head entry is loaded into a register on the read side only from a slot whose write pointer has already crossed, so the storage read is stable when it is sampled.

A reset of either side flushes the FIFO through a four-phase handshake. Each side steps through run, request, clear and done, and its phase crosses to the other side as a two-bit Gray code through ``ufd_sync``. A reset puts its side into request. A side that sees the other in request or clear joins the flush and stops writing or reading. A side clears its pointer only after it has seen the other side stop, so a pointer never changes in several bits while the other side still uses it, and it goes back to run only once the other side's pointer reads back as zero. The handshake completes for a one-cycle pulse of either reset because the request is held in the phase register, not in the reset. A reset that arrives during a flush joins it, and one that arrives in done starts another flush after it.

``rd_cut`` tells the core of a flush requested by the front end, in the cycle after its last read, so the discriminator can end the readout in progress in order.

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

Register accesses follow the decoder's discipline: the response is captured in the setup phase and presented from flops in the access phase. CAL_DATA, SHOT_IQ and SHOT_STATE raise their request from the setup phase on and hold PREADY low until the table or the shot log answers.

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
