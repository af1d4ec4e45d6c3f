Interface specification
=======================

Ukiah-UFD takes stabilizer rounds on an AXI4-Stream input, decodes them as described in :doc:`decoding`, and returns one record per committed round and the two Pauli frames at the end of each experiment on an AXI4-Stream output. Software configures and watches the block over APB4. Everything runs on one clock with one synchronous reset.

Ports
-----

=================  =====  =====  ====================================================
Port               Dir    Width  Function
=================  =====  =====  ====================================================
clk                in     1      64 MHz clock
rst_n              in     1      synchronous reset, active low
s_axis_tdata       in     32     stabilizer outcomes, four beats per round
s_axis_tvalid      in     1
s_axis_tready      out    1
s_axis_tlast       in     1      last beat of a round
s_axis_tuser       in     2      bit 0 first round, bit 1 final round
m_axis_tdata       out    32     round records and trailer
m_axis_tvalid      out    1
m_axis_tready      in     1
m_axis_tlast       out    1      last beat of an experiment's trailer
m_axis_tuser       out    1      0 for a round record, 1 for a trailer beat
psel               in     1      APB4 slave
penable            in     1
pwrite             in     1
paddr              in     8      byte address, bits 1:0 ignored
pwdata             in     32
pstrb              in     4
pprot              in     3      ignored
prdata             out    32
pready             out    1
pslverr            out    1
irq                out    1      level interrupt
=================  =====  =====  ====================================================

Both streams follow the AXI4-Stream handshake: a beat moves in a cycle where TVALID and TREADY are both high, and a source holds TDATA, TLAST and TUSER stable while TVALID is high and TREADY is low.

Input stream
------------

A round is four beats, with TLAST on the fourth.

====  ===========  ========================================
Beat  Bits         Contents
====  ===========  ========================================
0     31:0         X detectors 0 to 31 (bit ``s`` is detector ``s``)
1     27:0         X detectors 32 to 59 (bit ``s - 32``)
2     31:0         Z detectors 0 to 31
3     27:0         Z detectors 32 to 59
====  ===========  ========================================

Bits 31:28 of beats 1 and 3 are ignored. The values are the stabilizer outcomes ``S(r)``. The block forms the detection events itself.

TUSER bit 0 marks the first round of an experiment and bit 1 its final round (the perfect round computed from the data-qubit readout). The marks of a round are the OR of TUSER over its beats, so a source may drive them on every beat or on one. A round may carry both marks, which makes a one-round experiment.

``s_axis_tready`` is high whenever the window store has room. When the store is full (64 rounds held, or 8 windows waiting to be decoded), ingest still takes one more round and holds it, so ``s_axis_tready`` goes low after that round's last beat. That round is stored and counted once the store has room. Otherwise ``s_axis_tready`` is low only while ingest writes a round that it creates itself (below) and during reset. At the rate of one round per microsecond with the default weights, the store does not fill.

Experiments
~~~~~~~~~~~

Ingest keeps an experiment open from a round with the first mark to a round with the final mark. Rounds of an open experiment are numbered from 0 and stored.

============================================  ===============================================
Event                                         Behavior
============================================  ===============================================
Round with the first mark, no experiment      opens an experiment; the round is round 0
open
Round without marks, experiment open          stored as the next round
Round with the final mark, experiment open    stored as the final round; the experiment closes
Round without the first mark, no experiment   dropped, sequence flag
open
Round with the first mark, experiment open    sequence flag; the open experiment is closed with
                                              a made-up final round, then the round opens a new
                                              experiment as round 0
============================================  ===============================================

A made-up final round repeats the previous outcomes (its detection events are all 0), takes the next round number and ends the experiment's last window. Its experiment's trailer is marked (lost final round, plus the flag that caused it).

Framing errors
~~~~~~~~~~~~~~

A round is well formed when TLAST is low on its first three beats and high on its fourth.

* TLAST on beat 0, 1 or 2: the beats so far are dropped and the next beat starts a new round.
* No TLAST on beat 3: the round is dropped, and every beat up to and including the next beat with TLAST is discarded. The beat after that starts a new round.

Each case sets the framing flag and marks the open experiment, if any, as framing-damaged. Ingest still acts on the marks of dropped rounds and discarded beats, so that a lost TLAST never merges two experiments:

* a final mark closes the open experiment with a made-up final round;
* a first mark closes the open experiment the same way, then opens a new experiment marked as framing-damaged, whose next stored round is its round 0 with ``S(-1) = 0``.

Marks of dropped rounds and discarded beats set no sequence flag, and a final mark with no experiment open does nothing. The marks of a dropped round act when it is dropped, and the marks of discarded beats act at the TLAST that ends the discard. When both marks are seen, the first mark is handled before the final mark.

Output stream
-------------

Each decoded window sends one record per committed round in round order, 11 for a normal window and every round of the last window. After the last window of an experiment come nine trailer beats.

Round record (``m_axis_tuser = 0``, ``m_axis_tlast = 0``):

=======  ===================================================================
Bits     Field
=======  ===================================================================
15:0     round number within the experiment (modulo 65536)
16       X flip: the X-basis corrections of this round flip the logical outcome
17       Z flip
18       error: a basis of this window was aborted (its flips are 0)
31:19    0
=======  ===================================================================

Trailer (``m_axis_tuser = 1``):

=====  =================================================================================
Beat   Contents
=====  =================================================================================
0-3    X frame, qubits 0 to 31, 32 to 63, 64 to 95 and 96 to 120 (bits 31:25 of beat 3 are 0)
4-7    Z frame, in the same layout
8      bits 15:0 rounds in the experiment (modulo 65536), bit 16 capacity abort, bit 17 framing,
       bit 18 sequence, bit 19 lost final round, bits 31:20 0; ``m_axis_tlast = 1``
=====  =================================================================================

The frames are the XOR of every committed correction of the experiment, by qubit. A qubit's bit is 1 when the decoder applied a correction to it an odd number of times. The logical flip of an experiment is the XOR of its records' flip bits, which equals the frame's parity on the logical support.

When ``m_axis_tready`` is low, records wait, then finished windows wait in a two-window buffer, then decoding stops, and the rounds that keep arriving fill the window store until ``s_axis_tready`` drops. No record is lost or reordered. The window being sent holds its place in the buffer until its last beat (its last record, or the last trailer beat) is presented with TVALID high.

Registers
---------

All registers are 32 bits. Reads of unused bits return 0. An address outside the map answers with PSLVERR, reads 0 and changes nothing. A write updates only the byte lanes whose PSTRB bit is set.

``prdata``, ``pready`` and ``pslverr`` are driven from flops. The block captures the response of a transfer in its setup phase and presents it in the access phase, with PREADY high, so each access takes the two APB cycles with no wait state. Outside the access phase PREADY and PSLVERR are low and PRDATA is 0, and PRDATA is also 0 in the access phase of a write. The one exception is a setup phase in a cycle where the block is still in reset (see Reset below). For a setup phase in the first cycle with ``rst_n`` high, the access phase starts with PREADY low, the response is captured in that cycle, and the transfer completes in the next one, with one wait state. A setup phase earlier in reset waits with PREADY low and completes in the same cycle as one in the first cycle with ``rst_n`` high.

A read returns the value that the register holds in the setup cycle of the transfer. A register takes an event at the clock edge that ends the cycle of the event, so the read includes every event up to the cycle before the setup phase. An event in the setup cycle or in the access cycle (a flag set, a counter step, a new high-water mark or a new LATENCY_LAST) is not seen by this read but by the next one. STATUS returns busy, backlog and windows waiting as they are in the setup cycle. A write takes effect at the end of its access phase, so a read that directly follows a write sees the written value.

For example, take a read of ROUNDS with its setup phase in cycle ``s``. Rounds stored in cycles ``s - 1`` and earlier are counted in the value returned in cycle ``s + 1``. A round stored in cycle ``s`` or ``s + 1`` is not, and a read with its setup phase in cycle ``s + 2`` counts both.

======  =============  ====  ========================================================
Offset  Name           Type  Fields
======  =============  ====  ========================================================
0x00    ID             RO    0x5546_0B01
0x04    CTRL           RW    1:0 W_SPACE (reset 2), 3:2 W_TIME (reset 2),
                             5:4 W_BOUND (reset 2), 8 PRED_EN (reset 1)
0x08    STATUS         RO    0 busy, 1 experiment open, 14:8 backlog in rounds
                             (rounds held in the store, stored and not yet
                             released), 19:16 windows waiting
0x0C    ERR_FLAGS      W1C   0 overflow, 1 framing, 2 sequence, 3 capacity
0x10    ERR_ENABLE     RW    one interrupt enable per ERR_FLAGS bit (reset 0)
0x14    BACKLOG_HWM    RC    6:0 highest backlog in rounds
0x18    LATENCY_HWM    RC    15:0 longest window latency in cycles
0x1C    LATENCY_LAST   RO    15:0 latency of the most recent window
0x20    ROUNDS         RC    rounds stored, made-up final rounds included
0x24    WINDOWS        RC    windows handed to the output
0x28    OVERFLOWS      RC    cycles with a beat waiting and the store full
0x2C    FRAMING_ERRS   RC    framing errors
0x30    SEQUENCE_ERRS  RC    sequence errors
0x34    CAPACITY_ERRS  RC    aborted basis decodes
======  =============  ====  ========================================================

RC registers are cleared by a write of any value (PSTRB is ignored for them). A high-water mark is cleared to the current value of its source (the backlog, or LATENCY_LAST). Counters are 32 bits and wrap. BACKLOG_HWM takes the backlog one cycle after STATUS shows it, so a read can return a mark one round below the STATUS backlog of the same cycle.

The CTRL fields are sampled when a window starts and hold for both of its bases, so a write during a decode takes effect at the next window. The reference model follows the same rule.

Busy is high while a window is decoding or waiting. Windows waiting counts a window from the round that makes it ready until its hand-off, so it includes the window being decoded and a decoded window that waits for room in the output buffer. Window latency runs from the cycle the round that makes a window ready is stored to the cycle the window is handed to the output buffer. LATENCY_LAST shows it from the cycle after the hand-off, and LATENCY_HWM and WINDOWS take the window one cycle later. A latency of 65,535 cycles or more reads as 65,535. The cycle stamps behind it wrap at 2^20 cycles, so a window that waits 2^20 cycles (16.4 ms) or longer reports its latency modulo 2^20, saturated in the same way.

The overflow and framing flags and their counters see an event one cycle after the beat that causes it, so OVERFLOWS counts a waiting beat in the next cycle.

``irq`` is high while any ERR_FLAGS bit and its ERR_ENABLE bit are both set. It follows the registers one cycle later.

A C header for the map is ``sw/ufd_regs.h``.

Errors
------

==================================  ===========================================================
Case                                Behavior
==================================  ===========================================================
Window store full                   ``s_axis_tready`` low once ingest holds a round, no beat
                                    lost, overflow flag
TLAST early or missing              round dropped, framing flag, experiment marked (see above)
Round outside an experiment, or a   sequence flag (see above)
first mark inside one
Fusion queue full, step 63 without  capacity flag; that basis is aborted as in :doc:`decoding`,
the end of growth, tree walk over   the window's records carry the error bit, the trailer its
2047 reads                          capacity bit
Output stalled                      decoding waits behind the output buffer, then the input
                                    stalls
==================================  ===========================================================

A flag set by an event and cleared by a write in the same cycle stays set. A counter written in the cycle of an event reads 1 afterwards. For the overflow and framing events that cycle is the one after the beat.

Ordering
--------

* Windows are decoded and their records sent strictly in order. Each committed round appears once per experiment, in order.
* A new experiment's first window waits until the previous experiment's trailer has been sent, because the frames are cleared when it starts. Frames and carries are also cleared by reset.
* The input and output streams and the APB port are independent. An APB access never stalls a stream.

Reset
-----

The block registers ``rst_n`` once before any unit sees it, so that no input reaches an output through logic alone. Reset therefore acts one cycle after ``rst_n``. Let edge ``R`` be the first rising edge of ``clk`` at which ``rst_n`` is sampled low. From edge ``R`` on, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` are low and ``prdata`` is 0. A transfer that completes at edge ``R`` is still taken as normal, and the units are reset at the edges from ``R + 1`` on, for as long as ``rst_n`` was low one edge earlier.

Reset returns every unit to idle, empties the window store, closes any open experiment without a trailer, drops any records not yet sent, clears the frames, carries and error flags, and sets every register to its reset value. Memories are not cleared, and no result depends on their contents.

Let edge ``H`` be the first rising edge at which ``rst_n`` is sampled high again. The last reset edge is ``H``, and each port accepts a transfer from the cycle that follows edge ``H`` on. That is the second cycle in which ``rst_n`` is high. An APB setup phase in the first cycle with ``rst_n`` high meets the wait state described under Registers, and a setup phase in the second cycle completes with none. One low sample of ``rst_n`` is a complete reset.
