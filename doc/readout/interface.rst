Readout interface specification
===============================

The readout block sits between the readout front end of one distance-11 logical qubit and the decoder instance of that qubit. It takes the integrated I and Q signal of every physical qubit readout, gives each result a state, sends feedback codewords for the qubits that need a conditional pulse, turns each readout into one stabilizer round on the decoder's input stream, and pairs the decoder's flip records with the data readout of each experiment to give the corrected logical outcome. Without a decoder it still discriminates, feeds back and reports the raw logical parity.

The lattice, the numbering of data qubits and detectors, the stabilizer supports and the logical supports are those of the decoder (Decoding specification, sections Lattice and numbering and Logical support). The RTL takes them from the decoder's graph package (``QUBIT_X``, ``QUBIT_Z``, ``LOGICAL_X``, ``LOGICAL_Z``). The decoder's streams are specified in the decoder's Interface specification, sections Input stream and Output stream.

Ports
-----

The block has two clock domains. The front end runs on ``fe_clk`` (125 MHz nominal) and the core on ``clk`` (64 MHz, the decoder's clock). The two clocks are asynchronous. Each domain has its own synchronous active-low reset.

=======================  =====  ======  =====  ===================================================
Port                     Dir    Width   Clock  Function
=======================  =====  ======  =====  ===================================================
fe_clk                   in     1              front-end clock
fe_rst_n                 in     1       fe     front-end reset
result_axis_tdata        in     64      fe     two results a beat
result_axis_tvalid       in     1       fe
result_axis_tready       out    1       fe
result_axis_tlast        in     1       fe     last beat of a readout
result_axis_tuser        in     3       fe     bit 0 start, bit 1 kind, bit 2 first mark
clk                      in     1              core clock
rst_n                    in     1       core   core reset
round_axis_tdata         out    32      core   rounds for the decoder's input
round_axis_tvalid        out    1       core
round_axis_tready        in     1       core
round_axis_tlast         out    1       core   fourth beat of a round
round_axis_tuser         out    2       core   bit 0 first round, bit 1 final round
decoder_axis_tdata       in     32      core   the decoder's output stream
decoder_axis_tvalid      in     1       core
decoder_axis_tready      out    1       core
decoder_axis_tlast       in     1       core
decoder_axis_tuser       in     1       core   0 record, 1 trailer beat
feedback_valid           out    1       core   one beat per group of four results
feedback_kind            out    1       core   0 measure readout, 1 data readout
feedback_group           out    5       core   group number ``g`` (qubits ``4g`` to ``4g+3``)
feedback_codewords       out    16      core   codeword of qubit ``4g+l`` in bits ``4l+3:4l``
feedback_mask            out    4       core   bit ``l`` set when qubit ``4g+l`` carries a codeword
logical_valid            out    1       core   one beat per experiment
logical_outcome          out    1       core   corrected logical outcome
logical_raw              out    1       core   raw parity of the data readout
logical_basis            out    1       core   0 X, 1 Z
logical_ok               out    1       core   the result can be trusted
logical_experiment       out    16      core   number of the result since reset
dec_rst_n                out    1       core   reset for the decoder
psel ... pslverr         (APB)          core   APB4 slave, as the decoder's (8-bit address)
irq                      out    1       core   level interrupt
=======================  =====  ======  =====  ===================================================

The three streams follow the AXI4-Stream handshake. A beat moves in a cycle where TVALID and TREADY are both high, and a source holds its payload while TVALID is high and TREADY is low. The feedback and logical result ports have no backpressure: a beat is presented for exactly one cycle with its valid high. Every output comes from a flop, and no input reaches an output through logic alone.

Results stream
--------------

A readout is the set of results of one measurement of a group of qubits. A measure readout carries the 120 measure qubits, in order, as 60 beats. A data readout carries the 121 data qubits as 61 beats, and its last beat holds one result. Qubit ``2k`` of a readout is in bits 31:0 of beat ``k`` and qubit ``2k+1`` in bits 63:32.

============  =========================================
Bits          Result field
============  =========================================
15:0          I, two's complement
31:16         Q, two's complement
============  =========================================

Measure qubit ``m`` is X detector ``m`` for ``m`` below 60 and Z detector ``m - 60`` otherwise. In a data readout, qubit ``q`` is data qubit ``q`` of the lattice.

The first beat of every readout has TUSER bit 0 (start) set, and the same beat carries the kind (bit 1, 0 for a measure and 1 for a data readout) and the first mark (bit 2), which opens an experiment. TUSER bits 1 and 2 are ignored on every other beat. TLAST is set on the last beat of a readout (beat 59 of a measure readout, beat 60 of a data readout).

The receiver takes a readout only from a start beat. Outside a readout it drops beats until a start beat arrives. Within a readout it counts beats against the kind.

===============================================  ============================================================
Event                                            Behavior
===============================================  ============================================================
Start beat outside a readout                     starts a readout; its results are qubits 0 and 1
Beat without start outside a readout             dropped; the first such beat after a readout that ended
                                                 well counts one framing error, the rest of the run none
TLAST on the expected last beat                  the readout ends well
TLAST on an earlier beat                         the readout is damaged and ends with this beat
No TLAST on the expected last beat               the readout is damaged and ends with this beat, then beats
                                                 up to the next start beat are dropped without further errors
Start beat inside a readout                      the readout is damaged and ends before this beat, which
                                                 starts a new readout
===============================================  ============================================================

A readout damaged in one of these ways counts one framing error. The results that arrived are used, and a result that did not arrive is missing (see Rounds below). After a reset of either domain, and after the fe side has taken part in a flush, the receiver drops beats up to the next start beat without counting errors.

The receiver accepts beats at the full rate of one a cycle, so two results a cycle reach the core, which takes four a cycle. ``result_axis_tready`` is low only while the crossing FIFO and the receiver's queue could not take the entries of the next beat, while the fe domain is in reset and during a flush (see Reset). While the FIFO has room it stays high.

Crossing
~~~~~~~~

The receiver packs two beats into one entry of four results (a group) and writes it into a crossing FIFO of eight entries. Group ``g`` holds qubits ``4g`` to ``4g + 3``. A readout ending on a single beat writes that beat alone. A readout ended by a start beat on an even beat count writes an entry with no results to close it. The first stray beat after a readout that ended well writes a framing entry, which carries no readout and needs no admission. Entries move through the FIFO in order, and none is lost, duplicated or reordered except by a flush. A beat can give two entries (the close of the readout it interrupts and its own), so a three-entry queue sits in front of the FIFO.

Discrimination
--------------

Each qubit has a calibration entry of four 32-bit words, 241 in all (kind measure, qubits 0 to 119, and kind data, qubits 0 to 120).

====  ======  ===========================================================
Word  Bits    Field
====  ======  ===========================================================
0     11:0    ``a0``, signed
0     27:16   ``b0``, signed
1     27:0    ``c0``, signed
2     11:0    ``a1``, signed
2     27:16   ``b1``, signed
3     27:0    ``c1``, signed
3     28      leakage detection enable
3     29      feedback enable for state 0
3     30      feedback enable for state 1
3     31      feedback enable for state 2
====  ======  ===========================================================

The other bits read as 0 and ignore writes. With the result's I and Q, the two discriminants are

``f0 = a0 * I + b0 * Q + c0`` and ``f1 = a1 * I + b1 * Q + c1``.

They are computed exactly as 29-bit two's complement integers, which hold every possible value, so there is no rounding and no saturation. The state is 2 (leaked) when leakage detection is enabled and ``f1 >= 0``, otherwise 1 when ``f0 >= 0``, and otherwise 0.

For example, a qubit whose state 0 centre is ``(-1000, 0)`` and state 1 centre is ``(1000, 0)`` can use ``a0 = 1``, ``b0 = 0`` and ``c0 = 0``. A result ``I = 5``, ``Q = -300`` has ``f0 = 5`` and reads as state 1.

The table lives in four banks of single-port SRAM, one per lane (qubit number modulo 4), so that the four results of a group are looked up in one cycle. A result uses its entry as it is in the cycle of its lookup. The lookup of a group takes place after its entry leaves the crossing FIFO, which is after its second beat is accepted, and before its feedback beat and round are presented. A table write that completes before the first beat of a readout is accepted is seen by every result of that readout. A write that completes after the readout's round is presented is seen by none. In between, each result uses the old or the new word, and the order is free. An entry is four words written by four transfers, so a result can see some words of an update and not the others. Software should update a qubit's entry while it is not being read out.

Feedback
--------

The CODEWORDS register holds one 4-bit codeword per kind and state. The codeword of a qubit is its kind's codeword for its state when CTRL.FEEDBACK_EN is set and the qubit's feedback enable for that state is set, and 0 otherwise. Codeword 0 means no action.

While CTRL.FEEDBACK_EN is set, every group that has at least one result gives one feedback beat, in group order, as soon as its states are known. ``feedback_mask`` bit ``l`` is set when qubit ``4g + l`` arrived and its codeword is not 0, and the codeword field of a qubit without its mask bit is 0. A damaged readout gives beats for the groups that arrived, and the codeword fields of the missing qubits in a partial last group are 0. While CTRL.FEEDBACK_EN is clear, no feedback beat is sent.

A feedback beat is presented at most 12 ``clk`` cycles after the ``fe_clk`` edge that accepts the later of the group's two beats, or the beat that ends the group (its only beat, or the start beat that closes a readout on a single beat). The bound holds for a readout admitted without waiting, with results arriving at no more than 64 groups per microsecond and no table access during the readout, and ``make readout_rate`` measures it. CTRL and CODEWORDS are sampled per group, after the group's later beat is accepted and no later than its feedback beat. A write during a readout takes effect from some group on for the rest of the readout, and which group that is depends on the crossing.

Rounds
------

Each readout becomes exactly one round on ``round_axis``, in readout order, in the decoder's input format: four beats, X detectors 0 to 31, X detectors 32 to 59 (bits 31:28 zero), Z detectors 0 to 31 and Z detectors 32 to 59 (bits 31:28 zero), TLAST on the fourth. The round's TUSER marks are driven on all four beats.

Outcomes and stabilizers
~~~~~~~~~~~~~~~~~~~~~~~~

The outcome ``o`` of a result is 1 for state 1, 0 for state 0, and CTRL.LEAK_VALUE for state 2. CTRL.LEAK_VALUE is sampled per group, as CTRL is for feedback, so a write during a readout takes effect from some group on. Each experiment has a reset mode. In reset mode 0 (measure qubits are reset after each readout) the stabilizer outcome of measure qubit ``m`` in readout ``r`` is ``S(r) = o(r)``. In reset mode 1 (no reset) it is ``S(r) = o(r) xor o(r-1)``. The first readout of an experiment takes ``o(-1) = 0`` and ``S(-1) = 0``.

A missing measure qubit (one that did not arrive in a damaged readout) repeats its stabilizer, ``S(r) = S(r-1)``. In reset mode 1 its stored outcome becomes ``o(r-1) xor S(r-1)``, so that later readouts stay right. In reset mode 0 the stored outcome is not used.

The data readout gives the final round. Let B be the basis of the experiment. Each B stabilizer takes the XOR of the data outcomes on its support. Each stabilizer of the other basis repeats its last outcome ``S(r-1)``, so that basis sees no detection events in the final round. The raw parity of the experiment is the XOR of the data outcomes on the logical support of B. In a damaged data readout each B stabilizer whose support holds a missing qubit repeats ``S(r-1)``, and the experiment has no raw parity.

For example, in basis X, X detector 5 has the support qubits 0, 1, 11 and 12 (``QUBIT_X[5]``, where 127 marks a corner without a qubit), so its final outcome is ``d0 xor d1 xor d11 xor d12``.

Experiments
~~~~~~~~~~~

An experiment is opened by its first readout and closed by its data readout. NEXT_EXP.BASIS and NEXT_EXP.MODE are sampled for an experiment when its first readout's first group reaches the round assembler. That happens after the first beat of the readout is accepted and no later than the cycle in which the readout's first feedback beat is presented (or would be, with feedback off). A write that completes before the first beat is accepted applies to that experiment, so software can write the next experiment's settings at any time during the current one.

The round of the readout that opens an experiment carries the first mark (TUSER bit 0), and the round of a data readout carries the final mark (bit 1).

===========================================  =============================================================
Readout                                      Behavior
===========================================  =============================================================
Measure, first mark, no experiment open      opens an experiment
Measure, no first mark, experiment open      next round of the experiment
Measure, no first mark, no experiment open   sequence error; opens an experiment as if it had the first mark,
                                             and the experiment has no raw parity
Measure, first mark, experiment open         sequence error; the open experiment gets a pairing entry without
                                             parity with its round count plus one (the decoder closes it with
                                             a made-up final round), then the readout opens a new experiment
Data, experiment open                        final round; the experiment closes with its pairing entry
Data, no experiment open                     a one-round experiment (first and final mark); a sequence error,
                                             without raw parity, unless the readout had the first mark
Data, first mark, experiment open            sequence error; the open experiment is closed as above, then the
                                             readout forms a one-round experiment
===========================================  =============================================================

A readout's sequence error is an event of the cycle that follows the one in which its first group reaches the round assembler and NEXT_EXP is sampled.

A pairing entry holds the experiment's basis, its raw parity or none, and its round count, which counts every round sent for it including the final round, modulo 65536. An experiment opened by a sequence error has no raw parity, because its first readout's previous outcomes are not known, so its result is not trusted.

When ``fe_rst_n`` requests a flush (see Reset), a readout that the core was receiving ends as damaged, its groups that reached the core are used, and the rest are missing. Entries that had not left the crossing FIFO are dropped, so a readout none of whose groups was admitted gives no round. Which groups of a readout in flight reach the core depends on the crossing, and the feedback port shows them.

Admission and backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~

The block holds two finished rounds for ``round_axis``. A new readout is admitted from the crossing FIFO only when the round buffer has a free slot for its round and, for a readout with the first mark or of kind data, the pairing FIFO (16 entries) has two free entries. Rounds and entries of readouts already admitted are counted as taken. A readout in progress is never stalled, so its feedback keeps its latency. While ``round_axis_tready`` is low, rounds wait, then admission stops, the crossing FIFO fills and ``result_axis_tready`` drops. No result is lost. Each cycle in which a readout waits for admission counts in STALL_CYCLES.

The last beat of a round is presented at most 20 ``clk`` cycles after the ``fe_clk`` edge that accepts the readout's last beat, under the conditions of the feedback bound and with ``round_axis_tready`` high from that edge until the round has gone (``make readout_rate`` measures it).

Logical results
---------------

``decoder_axis`` takes the decoder's output stream. Each record adds its X flip (bit 16) and Z flip (bit 17) to the open experiment's two flip parities, and an error bit (bit 18) marks the experiment. The ninth trailer beat (the beat with TUSER and TLAST high) closes it. ``decoder_axis_tready`` is high whenever the core is out of reset. The trailer's frame beats are not used.

At each trailer the logical unit takes the oldest pairing entry and sends one logical result, at most 3 cycles after the trailer's last beat.

======================  ==============================================================
Field                   Value
======================  ==============================================================
logical_raw             the entry's raw parity, 0 without one
logical_basis           the entry's basis
logical_outcome         raw parity xor the flip parity of the entry's basis
logical_ok              1 only when an entry was there, it had a raw parity, its round
                        count equals the trailer's, no record had its error bit and the
                        trailer's bits 19:16 are 0
logical_experiment      count of logical results sent since reset, from 0, wrapping
======================  ==============================================================

Without a decoder
~~~~~~~~~~~~~~~~~

The block can run alone. While CTRL.DECODER_EN is clear, rounds are dropped instead of sent (``round_axis_tvalid`` stays low), each pairing entry gives its logical result as soon as it is pushed (outcome equal to the raw parity, ``logical_ok`` set when the entry has one), and beats on ``decoder_axis`` are accepted and ignored. A raw result follows its push by two cycles, and logical results always come at least two cycles apart. Software changes DECODER_EN only while STATUS shows no experiment open and no pairing entry owed. Entries still owed when it is cleared are sent as raw results, rounds already buffered are still sent, and the order against a trailer in flight is free.

Pairing errors
~~~~~~~~~~~~~~

A trailer with no entry waiting, or with a round count that differs from its entry's, is a pairing error. Without an entry, basis and raw parity are 0, so the outcome is the X flip parity. A record's error bit (bit 18) or any of the trailer's bits 19:16 sets the decoder flag.

Registers
---------

The APB port follows the decoder's (Interface specification, section Registers): byte addresses with bits 1:0 ignored, ``pprot`` ignored, PSTRB per byte lane on RW registers, PSLVERR with read data 0 and no effect for an address outside the map. ``prdata``, ``pready`` and ``pslverr`` come from flops. The response of a register access is captured in its setup phase and presented in the access phase, with no wait state, and a read returns the value that the register holds in the setup cycle (Reset gives the one exception, a transfer that a core reset meets). A write takes effect at the end of its access phase. CAL_DATA, SHOT_IQ and SHOT_STATE are memory accesses with wait states (below).

======  ================  ====  =============================================================
Offset  Name              Type  Fields
======  ================  ====  =============================================================
0x00    ID                RO    0x5546_5201
0x04    CTRL              RW    0 FEEDBACK_EN (reset 0), 1 LEAK_VALUE (reset 0), 2 DECODER_EN
                                (reset 1)
0x08    NEXT_EXP          RW    0 BASIS (0 X, 1 Z), 1 MODE (0 reset, 1 no reset) (reset 0)
0x0C    CODEWORDS         RW    3:0 measure state 0, 7:4 measure state 1, 11:8 measure state 2,
                                15:12 data state 0, 19:16 data state 1, 23:20 data state 2
                                (reset 0)
0x10    STATUS            RO    0 experiment open, 1 its basis, 2 its reset mode, 3 receiving a
                                readout, 12:8 pairing entries owed, 17:16 rounds buffered,
                                20 flush in progress
0x14    FLAGS             W1C   0 framing, 1 sequence, 2 pairing, 3 decoder, 8 logical result
0x18    IRQ_ENABLE        RW    one enable per FLAGS bit (reset 0)
0x1C    LOGICAL           RO    the most recent logical result: 0 outcome, 1 raw, 2 basis, 3 ok,
                                31:16 experiment (0 after reset)
0x20    CAL_ADDR          RW    1:0 word, 8:2 qubit, 9 kind (reset 0)
0x24    CAL_DATA          RW    the calibration word at CAL_ADDR
0x28    SHOT_CTRL         RW    6:0 qubit, 7 kind, 8 ENABLE (reset 0)
0x2C    SHOT_STATUS       RO    8:0 entries logged (0 to 256)
0x30    SHOT_ADDR         RW    7:0 entry (reset 0)
0x34    SHOT_IQ           RO    15:0 I, 31:16 Q of the logged entry at SHOT_ADDR
0x38    SHOT_STATE        RO    1:0 state of the logged entry at SHOT_ADDR
0x40    READOUTS          RC    readouts admitted
0x44    RESULTS_0         RC    results discriminated as state 0
0x48    RESULTS_1         RC    results discriminated as state 1
0x4C    RESULTS_LEAKED    RC    results discriminated as state 2
0x50    CODEWORDS_SENT    RC    codewords sent (mask bits set on the feedback port)
0x54    FRAMING_ERRS      RC    framing errors
0x58    SEQUENCE_ERRS     RC    sequence errors
0x5C    PAIRING_ERRS      RC    pairing errors
0x60    STALL_CYCLES      RC    cycles with a readout waiting for admission
0x64    LOGICAL_RESULTS   RC    logical results sent
======  ================  ====  =============================================================

Counters are 32 bits and wrap. RC registers are cleared by a write of any value, with PSTRB ignored. A counter written in the cycle of an event reads that cycle's count afterwards (1, or up to 4 for the result and codeword counters), and a flag set by an event and cleared in the same cycle stays set. FLAGS takes its W1C write under PSTRB, so bit 8 is cleared only with byte lane 1. ``irq`` is high while any FLAGS bit and its IRQ_ENABLE bit are both set, one cycle after the registers.

Calibration access
~~~~~~~~~~~~~~~~~~

CAL_DATA reads or writes word CAL_ADDR.word of the entry of CAL_ADDR.kind and CAL_ADDR.qubit. A write stores the word under its PSTRB lanes and the word's writable bits. An entry outside the table (kind measure with qubit 120 or more, or kind data with qubit 121 or more) answers with PSLVERR and no wait state, reads 0 and changes nothing.

A lookup has priority on its bank. A table access waits with PREADY low until a cycle in which its bank has no lookup, and after 16 cycles of waiting the discriminator holds its next lookup for one cycle to let it through. A CAL_DATA access completes with 2 wait states when its bank is free in the setup cycle and with at most 18 in any case.

Shot log
~~~~~~~~

While SHOT_CTRL.ENABLE is set and fewer than 256 entries are logged, every result of qubit SHOT_CTRL.qubit in a readout of kind SHOT_CTRL.kind is logged with its I, Q and state, in order. A write of SHOT_CTRL with ENABLE set clears the log and starts it again with the written qubit and kind, and a write with ENABLE clear stops it. SHOT_IQ and SHOT_STATE read entry SHOT_ADDR with 1 wait state, plus one for each log write that takes the memories first. An entry keeps what was last logged in it through later logs and resets, and an entry in which nothing has been logged since power-up reads as an unspecified value. A result that meets a SHOT_CTRL write in the same cycle is logged under the old setting.

Errors
------

===========================================  ==========================================================
Case                                         Behavior
===========================================  ==========================================================
TLAST early or missing, start inside a       readout damaged (see Results stream), framing flag and
readout                                      counter
Stray beats outside a readout                dropped; the first of a run counts one framing error
Flush started by ``fe_rst_n``                framing flag and counter (see Reset); a readout in
                                             progress is damaged
Readout outside an experiment, or a first    sequence flag and counter (see Experiments)
mark inside one
Rounds output stalled                        admission stops, then ``result_axis_tready`` drops; no
                                             result is lost
Trailer without a pairing entry, or with     pairing flag and counter, ``logical_ok`` low
another round count
Record or trailer with an error bit          decoder flag, ``logical_ok`` low
Damaged data readout, or an experiment       ``logical_ok`` low
closed by a first mark
===========================================  ==========================================================

Requests that meet
------------------

=============================================  =============================================================
Requests                                       Outcome
=============================================  =============================================================
Lookup and table access on one bank            the lookup goes first; the access waits (Calibration access)
Table write and a lookup of the same entry     the order is free within a readout (Discrimination)
Shot log entry and a shot log read             the entry is written first; the read waits
Event and a clear of its flag or counter       the flag stays set; the counter reads 1
NEXT_EXP write and the sampling for an         the write lands at the end of its access phase; sampling in
experiment                                     that cycle takes the old value
Two pushes into the pairing FIFO in one        the older experiment's entry goes first
readout
Trailer and a pairing push in one cycle        the push lands first, so a trailer that arrives with its own
                                               experiment's entry pairs with it
=============================================  =============================================================

Reset
-----

Each reset is registered once in its own domain before any unit sees it. Let edge ``R`` be the first ``clk`` edge at which ``rst_n`` is sampled low and ``H`` the first at which it is sampled high again. The reset register is low from edge ``R`` to edge ``H``, and the core units are reset at edges ``R + 1`` through ``H``. The handshake outputs are gated by the reset register, so from edge ``R`` on ``round_axis_tvalid``, ``decoder_axis_tready``, ``feedback_valid``, ``logical_valid``, ``pready``, ``pslverr`` and ``irq`` are low and ``prdata`` is 0, and no transfer completes into logic that is being reset. They stay quiet up to edge ``H + 1``, and every core port accepts transfers again from the cycle after edge ``H + 1``. An APB transfer whose setup phase falls in reset waits with PREADY low and completes after the reset. A CAL_DATA, SHOT_IQ or SHOT_STATE transfer that the core reset meets before it completes also completes after the reset, within the wait states of Calibration access or Shot log counted from the cycle after edge ``H + 1``. It is carried out on the word that CAL_ADDR or SHOT_ADDR addressed in its setup cycle, although the reset has cleared that register by then, and a CAL_DATA address outside the table answers with PSLVERR as usual. A write that its bank took before the reset is then stored a second time with the same value. The shot log writes no result after edge ``R``. Any other register transfer that the core reset meets before it completes is carried out after the reset on the registers as the reset left them, so a read returns what its register holds after the reset. ``dec_rst_n`` is the reset register itself, so it falls at edge ``R`` and rises at edge ``H``. One low sample is a complete reset. The fe domain follows the same rule with ``fe_clk``, ``fe_rst_n``, edges ``F`` and ``G``, and ``result_axis_tready`` is low from edge ``F``.

The crossing FIFO is flushed after a reset of either side. The reset raises a request that crosses to the other side and completes even for a one-cycle pulse. The other side stops writing or reading, clears its pointer and acknowledges, and the side that was reset clears its own pointer once it has left reset and seen the acknowledge. Entries in the FIFO are dropped. Until the other side has stopped, the side in reset holds its pointer, so an entry is never read twice or after it was dropped. A reset on a side whose flush from its previous reset is still under way joins that flush. The other side may finish the flush before the new request reaches it, and a second flush then follows. This holds while only one of the two sides is reset again during its own flush. If both are, the FIFO can hand the core a stale entry after the flushes, so a system that pulses both resets must let the flush of one side complete (TREADY back for ``fe_rst_n``, STATUS bit 20 clear for ``rst_n``) before it resets that side again. ``fe_rst_n`` counts a framing error for a flush only when its request reaches the core side while that side runs, with ``rst_n`` high and no flush in progress. Flush in progress shows in STATUS bit 20.

=====================  ==================================================================================
Reset                  Effect
=====================  ==================================================================================
``fe_rst_n`` alone     The receiver resets and the readout in flight is cut. ``result_axis_tready`` is
                       low from edge ``F`` until the flush completes, at most 28 cycles of the slower
                       clock after edge ``G + 1``. The flush counts one framing error, and the readout it
                       cuts counts none of its own. The core ends the readout it was receiving as
                       damaged, and its round goes out. After the flush the receiver drops beats up to
                       the next start beat.
``rst_n`` alone        Every core unit resets, the open experiment closes with nothing sent, rounds and
                       pairing entries not yet sent are dropped, and ``dec_rst_n`` resets the decoder
                       with the core. In the fe domain ``result_axis_tready`` goes low within 5
                       ``fe_clk`` cycles of edge ``R + 1`` and stays low until the flush completes, at
                       most 28 cycles of the slower clock after edge ``H + 1``. Beats accepted from edge
                       ``R`` until the flush completes are dropped. The receiver then drops beats up to
                       the next start beat.
Both                   As both rows above; the last flush completes after the later reset ends. A flush
                       whose request from ``fe_rst_n`` reaches the core side while ``rst_n`` is low or
                       while a flush is in progress counts no framing error. At power-up both resets
                       must be low together until each has been sampled low by at least one edge of
                       its clock. From any power-up state, and with either reset released first, one
                       flush then runs and completes after the later reset ends, and FLAGS stay clear.
                       The framing error of a flush that ``fe_rst_n`` starts is counted at or before
                       edge ``R`` of a core reset that begins before the flush completes, or not at
                       all, so that core reset clears it and FLAGS and FRAMING_ERRS read 0 after it.
=====================  ==================================================================================

The calibration table and the shot log are memories and are not cleared by reset. Configuration registers return to their reset values on ``rst_n``.

A C header for the register map is ``sw/ufd_rdo_regs.h``.
