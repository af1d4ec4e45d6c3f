Architecture
============

Ukiah-UFD is sequential and memory-based. One datapath decodes the X and Z bases in turn, and every large table sits in a single-port SRAM macro of the IHP SG13G2 kit behind the wrapper ``ufd_sram_sp``. One clock runs at 64 MHz, so a round lasts 64 cycles and the 11 rounds of a commit period give 704 cycles to decode both bases of a window.

.. code-block:: text

   s_axis --> ingest --> window store --> defect extractor --> growth <--> forest --> peel --> commit --> frame out --> m_axis
                 |            ^            (predecoder)          |          ^   |                          ^
                 |            |                                  +-> fusion queue                          |
                 +------> scheduler ------------------------------ phase control -------------------------+
   APB4 <--> regs (configuration, status, errors, irq)

Units
-----

=====================  ==============================================================
Module                 Work
=====================  ==============================================================
ufd_ingest             four beats per round, TLAST and TUSER checks, experiment state,
                       XOR with the previous round, round numbers
ufd_window_store       64-round ring per basis in two 64x64 macros, fill level, release,
                       layer reads
ufd_scheduler          window triggers and queue, basis order, phase sequencing,
                       aborts, hand-off, latency
ufd_defect_extractor   reads a window's layers, applies the carry, runs the predecoder,
                       writes initial status rows, emits seeds and match fusions
ufd_predecoder         pair and boundary matches of a whole layer at once, built once
                       for the X graph and used for both bases
ufd_growth             status rows (three 64x64 macros), growth scan, edge tests,
                       attaches, same-root filtering of fusions
ufd_fusion_queue       256-entry FIFO in a 256x16 macro
ufd_forest             vertex table (1024x16 and 512x16 macros): seeds, attaches,
                       finds with path splitting, serialized union drain, active count
ufd_peel               tree table (1024x8 macro): union FIFO, re-rooting and path
                       toggles for each applied fusion
ufd_commit             correction edges into the frame delta and the flips and carries
                       of both bases
ufd_frame_out          X and Z frames, two-window record buffer, output stream
ufd_regs               APB4 registers, error flags, counters, interrupt
ufd_sram_sp            single-port RAM wrapper (macro for synthesis, model otherwise)
=====================  ==============================================================

Addressing
----------

Inside the block a vertex is the pair ``{layer, detector}`` packed as 11 bits (``ufd_pkg::vertex_t``), and B is ``{22, 0}``. The vertex and tree tables are addressed by this value directly, which wastes four detectors per layer and needs no multiplier. Ascending ``{layer, detector}`` is the same order as the vertex number ``60 t + s`` of the decoding specification.

An edge is named by one of its ends and a direction (``edge_ref_t``). The package gives each direction's far end, class and existence for a window of a given layer count and top.

Memories
--------

==============  ===========================  ===================================  ================
Table           Macros                       Word                                 Owner
==============  ===========================  ===================================  ================
Window store    2 x 64x64                    60 detection bits of one round       window store
Status rows     3 x 64x64 side by side       180 status bits of one layer         growth
Vertex table    1024x16 and 512x16           root flag and rank, parity,          forest
                                             boundary, or the parent
Tree table      1024x8                       two 3-bit tree directions            peel
Fusion queue    256x16                       vertex and direction                 fusion queue
Window queue    64x64                        one ready window                     scheduler
==============  ===========================  ===================================  ================

The total is 61,440 bits against 65,536. A macro's read data arrives in the cycle after the address, 5 to 9 ns into that cycle at the slow corner, so every unit registers it before using it. A read therefore costs two cycles from address to usable data, and units pipeline around that.

No table is cleared. The status rows have a valid tag per row in flops, cleared together at the start of each basis decode, and an invalid row reads as all fresh. A vertex table word is written when its vertex becomes a seed or is attached, and a tree table entry likewise, and no entry of a vertex outside a cluster is read. B's vertex word is written at the start of every basis decode, because the previous basis may have left it pointing elsewhere, and tree walks stop at B by its address.

Basis decode sequence
---------------------

The scheduler keeps a queue of up to eight ready windows in a 64x64 RAM behind ``ufd_sram_sp``. An entry holds only what cannot be recomputed, which is the layer count, whether the window is the last of its experiment, the experiment flags and the cycle stamp for the latency. The base slot and the first round number follow from the order of the windows. A window starts where the previous one released its rounds, and 11 rounds after it, or at round zero when the previous window was the last of its experiment.

Every phase starts in the cycle the previous one reports done. One basis runs as follows:

#. ``basis_start`` and ``extract_start`` together: growth clears its row tags, the forest writes B's word and zeroes its active count, the queue empties, commit clears its frame delta and the basis's flips, and the extractor starts reading layers and runs them through the predecoder from the next cycle. It sends one status row per layer to growth, one seed per defect to the forest and peel, and the predecoder's matches to the queue, and pulses ``extract_done`` when everything it sent has been accepted. Its first row, seed or match leaves several cycles later, after these clears.
#. ``drain_start`` on ``extract_done``: the forest applies the queued matches.
#. On ``drain_done`` the scheduler reads ``active_clusters``, which already holds the count after the drain. While it is nonzero, ``scan_start`` goes out in the same cycle, and ``drain_start`` again on ``scan_done``. After the drain of step 63 with clusters still active, the basis is aborted.
#. With no active cluster left, ``basis_finish`` goes out in the first cycle with ``peel_idle`` high, which can be the ``drain_done`` cycle itself. Commit passes its frame delta to the output unit.

For example, a basis with one growth step pulses ``drain_start`` in the ``extract_done`` cycle, ``scan_start`` in the first ``drain_done`` cycle, ``drain_start`` in the ``scan_done`` cycle and ``basis_finish`` in the second ``drain_done`` cycle when the peel unit is idle by then.

Basis Z starts in the cycle after basis X ends, because commit sends the frame delta of X from its delta registers in that cycle. The hand-off to the output unit is offered in the cycle after basis Z ends, when commit's flip registers hold both bases. In the cycle the output unit takes the window, the scheduler releases its committed rounds in the store (11, or every round of a last window) and loads the next window, whose basis X starts in the following cycle. The configuration is sampled when a window loads.

The entry of the next window is read while the decoder is idle, while the hand-off waits and in the cycle basis Z ends, so the RAM's read latency is hidden. A window being queued takes the RAM port first, which can delay such a load by one cycle. A window that reaches an empty queue while the decoder is idle loads straight from the round that completes it.

The first window of an experiment waits until the previous trailer has left. It pulses ``experiment_start`` as it loads, one cycle before its ``basis_start``, and this pulse clears the frames and carries. Because ``trailer_busy`` rises only in the cycle after a last window's hand-off, a window that follows a last window never loads in the hand-off cycle.

A queue overflow or a walk overflow at any time aborts the basis instead. ``basis_abort`` goes out in the cycle after the overflow is seen and returns every datapath unit to idle at once (pending reads are ignored, pointers reset, deltas discarded), and the scheduler goes on to the next basis or the hand-off.

Interfaces
----------

Every link is a SystemVerilog interface in ``rtl/``. Valid/ready links transfer in a cycle where both are high, and a source holds its payload while valid is high and ready is low. The rules below are what each side may rely on.

================  =====================  ========================================================
Interface         Between                Rules
================  =====================  ========================================================
ufd_round_if      ingest to store,       one round (both rows) per transfer; the store gives the
                  scheduler watches      slot it writes, so the scheduler can place windows
ufd_layer_if      extractor to store     in-order responses, one per accepted request, at least
                                         one cycle later
ufd_store_ctl_if  scheduler to store     ``free_valid`` releases ``free_count`` rounds from the tail
ufd_ctrl_if       scheduler to units     pulses of one cycle; ``ctx`` is stable from
                                         ``basis_start`` to finish or abort;
                                         ``cluster_revived`` pulses from the forest to
                                         growth for each union that makes an even
                                         cluster active again
ufd_row_if        extractor to growth    one row per layer, layers 0 to ``L-1`` in order
ufd_seed_if       extractor to forest    ``fire`` needs both sinks ready; seeds ascend
                  and peel
ufd_fusion_if     extractor and growth   pushes in specification order; the queue's ready is low
                  to queue, queue to     when full (a push waiting on it is an overflow), in a
                  forest                 cycle that pops one of more than two entries, and on one
                                         push port while the other pushes; on the pop side valid
                                         is low exactly when the queue is empty
ufd_find_if       growth to forest       responses in request order, never stalled; growth keeps
                                         at most 8 finds outstanding
ufd_attach_if     growth to forest and   ``fire`` needs both sinks ready; ``root`` is the root of
                  peel                   the attaching cluster, ``tree_dir`` points from the new
                                         vertex to the one that attached it
ufd_union_if      forest to peel         one per applied fusion in drain order, with both
                                         sides' parity and boundary before the union
ufd_toggle_if     peel to commit         one correction edge per cycle at most, always accepted
ufd_handoff_if    scheduler and commit   window records into the output buffer; frame deltas
                  to output              when a basis finishes; a normal window commits 11
                                         rounds and starts where the previous window of its
                                         experiment ended; while ``trailer_busy`` is high no
                                         window, frame update or flip change arrives, and the
                                         last window's length and flags stay on the port
================  =====================  ========================================================

Window store and extraction
---------------------------

The window store writes both rows of a round in one cycle, at the ring's head slot of each basis's macro. Its fill level is the distance from the tail slot to the head slot, and a flag tells a full ring from an empty one, since head and tail meet in both. A layer read uses one macro and waits while a round is being written. The row leaves the store in the cycle after the request, straight from the macro through the basis select, and the extractor registers it before any other use. A read therefore still costs two cycles from address to usable data.

The extractor starts reading a window's layers at ``basis_start``. The scheduler sends ``extract_start`` in the same cycle, so the predecoder's first steps wait for the first rows to come from the store. The buffer holds two rows. A request goes out while fewer than two rows are held or on their way, and a row that the predecoder takes in the same cycle counts as gone, which keeps the predecoder supplied with one row per cycle. The oldest row always sits in the head register and the second one in the next register, which moves up when the head is taken, so the predecoder reads its row without a select. The carry is XORed into layer 0 as it leaves the buffer.

The predecoder holds layers ``t-1`` to ``t+1`` in registers and reads layer ``t+2`` from the row leaving the buffer, so the result of layer ``t`` is ready in the step that takes row ``t+2``. Of layer ``t-2`` the rules need only to know, for each vertex of layer ``t-1``, whether it has a defect neighbor other than the vertex above it. One bit per vertex holds this, and it is formed in the previous step, when layer ``t-1`` was the middle row. The first status row is therefore offered a few cycles after ``extract_start``, later when a round write delays the reads. The row registers are not cleared. Zero rows are shifted in during the ``basis_start`` cycle and the one after it, before layer 0 can arrive, and the first two steps pass these zeros on to the lower registers, so everything below layer 0 reads as zero. Rows past the top are zero because no row is taken after the last layer.

The rules look at the spatial neighbors of all 60 vertices at once, and we build them only for the X graph. A quarter turn of the lattice maps corner ``(a, b)`` to ``(b, 11 - a)``, which takes every X stabilizer onto a Z stabilizer and its NW, NE, SE and SW edges onto NE, SE, SW and NW. X detector 0 at corner ``(0, 2)``, for example, turns into Z detector 11 at ``(2, 11)``, and its SW and SE neighbors 5 and 6 turn into Z detectors 5 and 17, the NW and SW neighbors of detector 11. A Z row is turned as it enters the predecoder and the status row is turned back as it leaves. Ten detectors are their own image, and their bits need no select.

The status row, the seeds and the match fusions of a layer leave directly from the predecoder's result. Seeds and matches sweep the layer's defects together in ascending order: the lowest defect not yet passed is offered as a seed, and also as a match when the predecoder names one from it, and it is passed once both have been accepted. The lowest remaining defect is found in groups of eight: passed groups drop out whole, only the group holding the last passed detector is masked bit by bit, and one search over the eight bits of the first group with a defect left gives the offset. The offered vertex goes to the predecoder as a one-hot group and a one-hot offset within the group, and each X vertex checks the two against its own number in the basis's order. The predecoder keeps no name per vertex. It works out the name of the offered vertex from its match class (space, time or boundary), where its partner lies and its boundary edge. Because a pair end has exactly one partner, a partner to the SW and one below are looked up with one select. The rows shift in the cycle the status row and the last vertex of the layer are accepted, so a layer takes one cycle, or one cycle per defect when it has more than one.

Growth and the forest
---------------------

Growth keeps each vertex's status in three bits, a 180-bit row per layer in the status RAM. The eight codes are fresh, in a cluster with radius 0 to 3, and marked with radius 0 to 2 (a vertex with radius 3 never needs a mark). A scan streams the rows that hold or border a growing vertex through three row registers for layers ``t-1``, ``t`` and ``t+1``, prefetches ``t+2`` into the RAM read data and writes back ``t-1`` when the window moves on. The registers hold the stored code, so a mark costs no extra bit.

A candidate is a vertex in a cluster with radius below 3 and no mark, as its row was when it was loaded, so vertices attached during the scan are not visited until the next step. Finds go out for rows ``t``, ``t+1`` and ``t+2`` in that order. The issue register holds the candidates still to find of the first of these rows that has any left, as a 60-bit mask. One priority encoder picks its lowest candidate, growth asks the forest for its root, and the candidate leaves the mask as its lowest set bit. A row behind it keeps its whole mask until its turn: row ``t+1`` in the wait register, which takes the mask of row ``t+2`` as the window shifts, and row ``t+2`` in the RAM read data, from which the mask is formed again when needed. In the cycle a row issues its last find, the mask of the next row with candidates moves into the issue register, so the finds run on without a gap. For example, while row ``t`` still has finds to issue, ``t+1`` waits in the wait register, and when the last find of ``t`` goes out the mask of ``t+1`` moves over, or that of ``t+2`` if ``t+1`` has no candidates. Finds can run ahead of the scan, because no root changes during a scan. The issue unit keeps each candidate's detector in an 8-entry table from its find to its visit, and the root joins it there when the find returns. Visits therefore follow the order of the finds, which is ascending. The find of a row's last candidate carries a flag, and its visit tells the window that row ``t`` is done.

The scan visits a candidate from a head register rather than from the table, so the visit logic starts from flops and the table select stays off the long path to the row registers. The table has four pointers: the request and response pointers, the fill pointer, which counts entries moved into the head, and the read pointer, which counts visits. The head keeps its table entry until it is visited, so the read pointer trails the fill pointer by one while the head is full, and the request pointer less the read pointer still counts every candidate between find and visit. The head is loaded whenever it is empty or being visited and a root is available. An entry whose root is already in the table goes first. When no such entry waits, a root arriving from the forest goes into the head straight from the find response, so the head adds no cycle. For example, with the head empty, a root returned in cycle ``c`` is visited in cycle ``c + 1``, as it would be from the table. If the head is visited in cycle ``c`` while an older root waits in the table, that entry moves up and the new root is written to the table behind it.

A visit of a vertex whose cluster is active increments its radius and tests its six edges. The spatial neighbors are found by rule rather than by table: detectors are numbered row by row, so a neighbor lies 4 to 7 detectors before (NW, NE) or after (SW, SE) its vertex, and the distance depends on the basis, the corner and whether the row is odd. ``ufd_growth_pkg`` holds the rule, and the growth checker compares it with every entry of the generated tables. The visit reads the 15 entries of row ``t`` around its detector through one shifter and the same detector of rows ``t-1`` and ``t+1``. A fresh neighbor is attached at once, which sets its membership bit, and attaches in row ``t`` are placed back through a second shifter. A neighbor in a cluster gets a find of its own, its root is compared with the visit's root as it returns, and the fusion is queued only when the two differ. An edge to B is queued directly. Pushes leave in order from a four-entry FIFO whose head drives the queue port.

Many candidates belong to inactive clusters (even, or holding B). A candidate whose find returns an inactive cluster is marked, and predecoder matches arrive marked. Marked vertices get no find and no visit, and a row that holds only marked vertices is not loaded. A boundary cluster never becomes active again, and an even cluster only through a union with an odd cluster that does not hold B. The forest pulses ``cluster_revived`` for every such union, and growth then treats every mark of the basis as stale. A revival also makes every row that holds marks count as growing, so all of them load in the next scan, and growth only needs one flag to load every row of that scan with stale marks. A row whose marks are stale counts its marked vertices as candidates when it loads, and their visits rewrite them, so the row goes back to the RAM with valid marks only. Whether a row has candidates for the next step and whether it holds marks are gathered from the visits while it is in the window.

The scan keeps this state in flops:

======================  ==============  ==========================================================
State                   Bits            Use
======================  ==============  ==========================================================
Row registers           3 x 180         rows ``t-1``, ``t`` and ``t+1`` in the stored code
Candidate masks         2 x 60          candidates still to find: issue and wait registers
Candidate table         8 x 19          detector, last-of-row flag, root and activity of each
                                        candidate from its find to its visit
Candidate head          20              the next candidate to visit, in the same fields, and a
                                        valid bit
Action FIFO             4 x 34          vertex, root and a 2-bit action per edge of a visit
Push FIFO               4 x 15          fusions in specification order
Check FIFOs             4 x 11, 4 x 1   visit roots of neighbor finds, and whether they differ
Row tags                3 x 22          row written, growing, marked
Find kinds              8 x 1           neighbor or candidate find, per open find
======================  ==============  ==========================================================

The forest serves seeds, attaches, finds and the drain on one single-port table. Several finds are in flight during a scan, and a find's first read goes out in the cycle its slot is allocated when no older slot is waiting. A slot holds only the vertex it is about to read and, once it is done, the root's rank, parity and boundary. A word written while a read of the same word is in the pipeline is forwarded. The write-hit register that flags this compares the issued read with the address of each write source separately (the start-of-basis word, a seed, an attach, a split and the two union writes), and the port grant then only selects one of the results, so no compare sits behind the grant logic. When a step reads its parent straight away, the read carries the vertex it came from down the pipeline, and the next step queues a path-splitting write for it, which uses a free port cycle. A step that has to wait for the port (behind a seed, an attach or an urgent split) gives up that split, which only leaves a longer path. The forest also remembers the last two roots it found (cleared on every union), and a walk whose parent is one of them finishes without reading it.

The drain applies one fusion at a time and takes it from the head of the queue in the cycle its near find starts. Finds and the drain never overlap, so the near and far ends of a fusion always walk in the first two slots and the find pointers stand still meanwhile. The far end is worked out in the cycle after the near find starts, by a small unit that derives the spatial neighbor from the detector's position in its row instead of the package's neighbor tables. A fusion's finds start only after the previous union's writes have entered the port pipeline, so they see the new roots through forwarding. The forest counts active clusters, and growth ends when the count is zero.

Fusion queue
------------

The queue keeps its two oldest entries in a head buffer of two registers and the rest in the 256x16 macro, so the head is presented in every cycle that the queue holds an entry, whatever the order of pushes and pops. A push goes straight into the head buffer while the RAM part is empty and the buffer has room, and into the RAM otherwise. A pop that leaves entries in the RAM reads the next one in the same cycle into the register it frees. The data arrives at the end of the following cycle, when that register is second in line, so a pop in every cycle is sustained. Because the macro has one port, a push in the same cycle as such a refill is refused for that cycle. This never happens while the scheduler keeps pushes and pops in separate phases. The RAM part never holds more than 254 entries, so its two pointers give its fill level without a counter.

Incremental peeling
-------------------

A second pass over every cluster vertex would cost several cycles each on a single-port table, so the peel unit keeps the spanning forest rooted instead and toggles tree paths at each applied fusion, as the decoding specification describes. Seeds and attaches write the tree table in the cycle they fire, ahead of any walk access, so a walk never reads a tree direction that is still waiting to be written. The peel unit is always ready for a seed and holds an attach back only behind a seed, as the forest does. Unions wait in a four-entry FIFO exactly as they arrive. When one leaves it, its two sides are worked out from the parities and boundaries, and the far end of the fusion comes from the same far-end unit that gives each walk step its parent. Walks of one step's fusions may overlap the next step's scan, and the next basis starts only when the peel unit is idle.

Ingest
------

Ingest collects the four beats of a round in registers, and the experiment logic makes at most two store writes of each finished round. A write is offered straight from the collection registers, which stay put until the event is consumed because TREADY is low meanwhile. A second set of registers holds the raw outcomes of the experiment's last stored round, and the detection events are formed as the XOR of the two at the store's input. The first round of an experiment is written as it came, since ``S(-1) = 0``, and a made-up final round is written as zeros. The next round number follows from a register that holds the experiment's last stored round. The overflow and framing events are registered before they go to the register block, so the paths from the stream inputs end in ingest rather than in a 32-bit counter.

Commit
------

The commit unit decodes each toggled edge into its class and layer in one registered stage and applies it in the next. The data qubit of a spatial edge is found as a lattice row and column from the plaquette of its detector, and the logical-operator bit follows from the column (basis X) or the row (basis Z). The checker compares both with the package tables on every toggle.

The unit holds a 121-bit frame delta for the basis in flight and, for each basis, 22 flip bits and 60 carry bits. The frame delta is cleared at ``basis_start``, goes to the output unit a cycle after ``basis_finish`` and is dropped on an abort. Flips and carries are updated in place, so ``basis_finish`` copies nothing. A basis clears its flips at ``basis_start`` and on an abort.

A carry row must keep the previous window's carry until the extractor has read it, so it is not cleared at ``basis_start``. The first toggle of the basis clears it instead, which is safe because toggles start only after extraction (``ufd_commit_carry_checker`` asserts this against ``extract_done``). A basis that finishes without a toggle leaves a zero row, and a last window makes no carry toggles, so its carry is zero. An abort or ``experiment_start`` also zeroes the row.

Output unit
-----------

The output unit keeps both Pauli frames and a two-window buffer. A frame update XORs the delta into the frame of its basis, and reset or ``frame_clear`` zeroes both frames. A buffer entry holds the flips of the first 11 rounds of a window and its error bit.

No window follows a last window until its trailer has been sent, so a last window is always the newest one in the buffer, and it is the head exactly when ``trailer_busy`` is high and it is alone. Its round count and flags are not copied. The scheduler holds them on the hand-off port until the trailer has left, and its records past the 11th take their flips straight from the commit unit, which leaves them alone until the next experiment starts. Record numbers count on from the previous record and restart after each trailer, because every window of an experiment starts where the previous one ended. The unit's checker asserts these hand-off rules, and the formal proof of the output stream assumes them.

The output register holds the record and status fields of a beat, and it keeps the last record's number through the frame beats so that the status beat can count on from it. Trailer frame words are not copied into it. The port takes them straight from the frames, selected by the beat the register holds, which is safe because the frames do not change while a trailer is pending.

Register block
--------------

The register block keeps the configuration, the error flags, the high-water marks and six 32-bit event counters. LATENCY_LAST is not copied. It reads the scheduler's latency register, which changes only when a window is handed off, through a flag that keeps it at zero until the first window after reset.

``prdata``, ``pready`` and ``pslverr`` come from flops, so the read select ends in a register instead of at the port. In the setup phase of a transfer the block selects the addressed register into the read data flops and sets the ready flop, and the error flop for an address outside the map. The access phase presents them, so an access still takes the two APB cycles. A read returns the register as it was in the setup cycle, and a write takes effect at the end of its access phase.

The flops capture in every cycle with PSEL high that does not complete an access. The first cycle with ``rst_n`` high is still the last cycle of reset, so a setup phase there loses its capture. Its first access cycle sees PREADY low and captures instead, and the transfer completes one cycle later. For example, a read of ID with its setup phase in the first cycle with ``rst_n`` high has one wait state, and a read with its setup phase one cycle later has none, and both complete at the same edge.

Reset
-----

``rst_n`` is synchronous, and the top registers it once (``reset_n_q``) before any unit sees it. Every unit takes the registered reset, so reset acts one cycle after ``rst_n`` (Interface specification, section Reset). We register it for two reasons. No input then reaches an output through logic alone, because every output that reset holds low is gated by a flop of ours, and a path from port to port would have to meet the whole latency range of ``clk_io`` at both ends (Implementation, section Constraints). The reset also fans out from one flop to every unit with a full cycle to do it in.

Ingest gates ``s_axis_tready``, the output unit ``m_axis_tvalid`` and the register block ``pready``, ``pslverr``, ``prdata`` and ``irq`` with the registered reset, so they are low from the first edge that samples ``rst_n`` low, one edge before the flops behind them are reset. A transfer that completes at that edge is still taken. The reset flop has no reset of its own and is unknown until the first clock edge. One low sample of ``rst_n`` gives one reset edge, which is a complete reset. Every control register is reset, and no unit relies on an initial value. RAM contents are not reset.
