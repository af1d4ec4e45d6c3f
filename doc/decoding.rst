Decoding specification
======================

Ukiah-UFD decodes each basis of a distance-11 rotated surface code with a windowed Union-Find decoder. This page states the rules exactly, so that the RTL and the C reference model produce the same corrections bit for bit. Everything that is seen at the ports is in :doc:`interface`.

Lattice and numbering
---------------------

Data qubits sit on an 11 by 11 grid. Qubit ``(i, j)`` has row ``i`` (0 at the top) and column ``j`` (0 at the left), and its number is ``q = 11 i + j``.

Stabilizers sit on the corners between qubits. Corner ``(a, b)``, with ``a`` and ``b`` from 0 to 11, touches the qubits ``(a-1, b-1)``, ``(a-1, b)``, ``(a, b-1)`` and ``(a, b)`` that exist. A corner has X type when ``a + b`` is even and Z type when it is odd. The stabilizers are:

* every corner with ``1 <= a <= 10`` and ``1 <= b <= 10`` (weight 4, 50 of each type);
* X corners on the top and bottom rows (``a = 0`` or ``a = 11``, ``1 <= b <= 10``, weight 2);
* Z corners on the left and right columns (``b = 0`` or ``b = 11``, ``1 <= a <= 10``, weight 2).

Each basis has 60 stabilizers. Within a basis they are numbered 0 to 59 in row-major order of ``(a, b)``. We call this number the detector ``s``. X stabilizers detect Z errors and Z stabilizers detect X errors. The X and Z bases are decoded the same way on their own graphs.

Directions
~~~~~~~~~~

A vertex names each of its edges by a 3-bit direction code.

====  =========  ==========================================================
Code  Name       Edge
====  =========  ==========================================================
0     NONE       no edge (a tree root)
1     NW         through qubit ``(a-1, b-1)``
2     NE         through qubit ``(a-1, b)``
3     SW         through qubit ``(a, b-1)``
4     SE         through qubit ``(a, b)``
5     DOWN       timelike, to the same detector one layer lower
6     UP         timelike, to the same detector one layer higher
====  =========  ==========================================================

A spatial direction exists when its qubit exists. It leads to the stabilizer of the same type diagonally across the qubit, at corner ``(a-1, b-1)`` for NW, ``(a-1, b+1)`` for NE, ``(a+1, b-1)`` for SW and ``(a+1, b+1)`` for SE. When that corner holds no stabilizer of the same type, the edge leads to the boundary vertex B. The opposite of NW is SE, of NE is SW, and of DOWN is UP.

Each basis has 99 spatial edges between two detectors and 22 to the boundary, one per data qubit. For the X basis the boundary edges are the qubits of columns 0 and 10, and for the Z basis those of rows 0 and 10.

Logical support
~~~~~~~~~~~~~~~

A correction edge on a qubit of the logical support flips the logical outcome of its round. The X-basis support is column 0 (qubits ``11 i``), and the Z-basis support is row 0 (qubits 0 to 10). A chain that joins the two boundaries of a basis crosses its support an odd number of times.

Edge classes
~~~~~~~~~~~~

=========  ===============================================  ================
Class      Edges                                            Weight field
=========  ===============================================  ================
spacelike  spatial edges between two detectors              ``W_SPACE``
timelike   DOWN and UP edges, future edges included          ``W_TIME``
boundary   spatial edges to B                               ``W_BOUND``
=========  ===============================================  ================

The weight ``W`` of a class is its 2-bit field, except that a field value of 0 acts as 1. An edge is grown once the radii at its two ends add up to ``W``.

Rounds and detection events
---------------------------

A round brings the 60 X and 60 Z stabilizer outcomes ``S(r)``. Rounds of an experiment are numbered from 0. The detection events are ``D(r) = S(r) xor S(r-1)`` with ``S(-1) = 0``. The last round of an experiment is the final round, which is computed from the data-qubit readout and has no measurement error.

Windows
-------

A window is a slice of rounds of one experiment that is decoded as a graph. Window ``k`` of an experiment starts at round ``c = 11 k``. Layer ``t`` of the window holds ``D(c + t)``, and vertex ``(t, s)`` is detector ``s`` of layer ``t``. For ordering we use the vertex number ``v = 60 t + s``. B is one extra vertex.

* A normal window has 22 layers (rounds ``c`` to ``c + 21``). It is ready when round ``c + 21`` is stored and that round is not a final round. Its top is open: each detector of layer 21 has an UP edge to B, called a future edge. It commits layers 0 to 10.
* The last window starts at ``c = 11 n``, where ``n`` is the number of normal windows of the experiment, and ends at the final round. It has 1 to 22 layers, its top is closed (layer ``L - 1`` has no UP edges), and it commits every layer. It is ready when the final round is stored.

A round with the final mark never makes a normal window ready. In a 33-round experiment, for example, window 0 covers rounds 0 to 21 and the last window covers rounds 11 to 32. In a 22-round experiment there is no normal window, and the last window covers rounds 0 to 21.

The bottom of every window is closed: layer 0 has no DOWN edges. Windows are decoded strictly in order, and within a window basis X is decoded before basis Z. Each window releases the rounds it commits once both bases have read them.

Carry
~~~~~

Each basis has a 60-bit carry. When a window that is not the first of its experiment is decoded, its layer 0 is XORed with the carry of its basis before anything else. The carry is then replaced by the carry that this window produces. The first window of an experiment ignores and clears the carry.

Decoding one basis of a window
------------------------------

The steps below run in order for one basis. ``L`` is the layer count.

1. Defects
~~~~~~~~~~

The defects are the vertices whose detection event is 1, after the carry is applied.

2. Predecoder
~~~~~~~~~~~~~

The predecoder runs when it is enabled (``PRED_EN``). Distances here count edges between two detectors of the window (spacelike and timelike, no edge to B and no path through B). ``N(u)`` is the set of defects at distance 1 from defect ``u``.

* Pair match: defects ``u`` and ``w`` with ``N(u) = {w}`` and ``N(w) = {u}`` are matched on their common edge.
* Boundary match: a defect with no other defect at distance 1 or 2 that has at least one boundary edge or future edge is matched to B on the lowest-coded such edge.

Both rules read the defect set as it was before any match, so their results do not depend on each other.

A matched defect is not removed. It is entered as a finished cluster that does not grow, which later clusters can still reach, and each match is queued as a fusion before the first growth step (step 4).

Without this, a matched defect near the boundary would be erased and a chain of five errors could be completed to a logical error by the decoder. For example, with ``W = 2`` everywhere, five errors joining a defect beside the left boundary with a defect five edges to its right would leave the right defect to reach the right boundary at step 10, while the erased left defect cannot be reached at all. As a cluster of its own, the left defect is reached at step 9, and the chain is corrected.

Matched vertices start with a radius above 0 where the weights allow it, so that other clusters reach them sooner:

* Both ends of a pair match start with radius ``W_min - 1``, where ``W_min`` is the lowest of the three class weights. With every weight at 2 this is radius 1 at each end, as if the two defects had grown one step toward each other.
* The vertex of a boundary match starts with radius ``W`` of its match edge's class (``W_BOUND``, or ``W_TIME`` for a future edge).

A pair's radius is below the weight of every edge, so none of its edges counts as grown before the vertex is visited. When a later cluster fuses with the pair, the merged cluster is active again, and the first visit of each pair end examines its edges as an unmatched defect's would (step 5). A larger radius would leave edges that count as grown but were never examined, and the pair could then never reach the boundary beside it. A boundary match holds B and never grows again, so its radius only shortens the way of other clusters to it.

3. Seeds and clusters
~~~~~~~~~~~~~~~~~~~~~

Every defect, matched or not, becomes a cluster of its own with parity 1. A vertex outside every cluster is fresh. Each vertex has a radius ``r`` from 0 to 3: fresh vertices and unmatched defects start at 0, matched defects as above. B is a cluster of its own with parity 0 that holds the boundary, and its radius is always 0.

A cluster is active when its parity is 1 and it does not hold B. The union-find forest gives each cluster a root, and two vertices are in one cluster exactly when their roots are equal.

4. Fusion queue and drains
~~~~~~~~~~~~~~~~~~~~~~~~~~

A fusion names an edge by one end ``v`` and a direction ``d``. The queue is first in, first out and holds 256 entries.

Before the first growth step the predecoder's matches are queued in ascending vertex number of the end that names them: the lower-numbered vertex of a pair, with the direction toward the other, and the matched vertex of a boundary match. They are then drained.

A drain applies the queued fusions in queue order. For fusion ``(v, d)`` with far end ``w`` (B for a boundary or future edge), when ``v`` and ``w`` are in different clusters the two clusters are united: the parity of the union is the XOR of the two parities and it holds B when either did. The edge ``(v, w)`` joins the spanning forest. When they are already in one cluster the fusion is dropped. The queue is empty after a drain.

5. Growth steps
~~~~~~~~~~~~~~~

Growth runs while any cluster is active. A growth step has a scan and a drain.

At the start of the scan, the growing set ``G`` is every vertex that is in a cluster, has ``r < 3`` and whose cluster is active. Clusters do not unite during a scan, so ``G`` does not change while the scan runs. Vertices that join a cluster during the scan are never in ``G``.

The scan visits the vertices of ``G`` in ascending vertex number (layers upward, detectors ascending within a layer). For each vertex ``v`` it visits:

* Let ``r_old = r(v)``. Set ``r(v) = r_old + 1``.
* For each direction ``d`` from 1 to 6 whose edge exists, let ``w`` be the far end, ``W`` the weight of the edge's class and ``r_w`` the current radius of ``w`` (0 for B and for a fresh vertex). The edge is examined when ``r(v) + r_w >= W`` and either ``r_old = 0`` or ``r_old + r_w < W``.
* An examined edge to a fresh vertex attaches it: ``w`` joins the cluster of ``v`` with ``r(w) = 0``, and the edge ``(v, w)`` joins the spanning forest at once.
* An examined edge to B queues the fusion ``(v, d)``.
* An examined edge to a vertex already in a cluster queues the fusion ``(v, d)`` when the two vertices are in different clusters at that moment, and is ignored otherwise. Because clusters only grow by attaches during a scan, this is the same test that the drain would make, except that it keeps the queue short.

``r_w`` is read when the edge is examined, so a neighbor that was visited earlier in the same scan counts with its new radius.

The condition ``r_old = 0`` lets a vertex on its first visit examine an edge that was already long enough before it joined. This happens beside a matched defect, whose radius was set without growing.

When the scan ends, the queue is drained (step 4). This ends the growth step. Growth ends after the drain of a step that leaves no active cluster. If the clusters are still not all inactive after the drain of step 63, the basis is aborted.

Queuing a fusion into a full queue also aborts the basis.

6. Spanning forest and correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The attach edges and the applied fusion edges form a spanning forest over the cluster vertices and B. When growth ends every tree without B holds an even number of defects.

The correction is the set of forest edges ``e`` for which the part of the tree cut off by ``e`` on the side away from B holds an odd number of defects. For a tree without B either side can be taken, because the total is even. This is what leaf peeling gives: repeatedly remove a leaf that is not B, and when the leaf is a defect, take its edge into the correction and toggle the defect state of its neighbor. The set does not depend on the order in which leaves are removed.

The RTL computes the same set incrementally. Each tree hangs from one of its vertices (B when the tree holds B, otherwise an odd cluster's remaining defect). When a fusion on edge ``(v, w)`` is applied, the side that holds B keeps its hanging point. Otherwise, when exactly one side is odd that side keeps it, and in every other case the side of ``v`` does. The other side is re-rooted at its end of the edge and hung from the other end. When the two sides are both odd, or one is odd and the other holds B, every edge on the tree path from one hanging point through ``(v, w)`` to the other is toggled. These toggles add up to the correction.

7. Commit
~~~~~~~~~

Each edge of the correction is applied as follows. Commit layers are 0 to 10 of a normal window and every layer of the last window.

============================================  ==========================================
Edge                                          Effect
============================================  ==========================================
spacelike or boundary edge in a commit layer  toggles the frame bit of its qubit, and the
                                              flip bit of that round when the qubit is on
                                              the logical support
timelike edge between layers 10 and 11 of a   toggles the outgoing carry bit of its
normal window                                 detector
any other edge (timelike within the commit    dropped
layers, any edge above layer 10, future
edges)
============================================  ==========================================

Committed corrections plus the outgoing carry reproduce every detection event in the committed layers.

Capacity abort
~~~~~~~~~~~~~~

A basis is aborted when a fusion is queued into a full queue, when growth has not ended after step 63, or when a tree walk in the RTL exceeds 2047 reads (which a correct forest cannot reach). An aborted basis commits nothing: its frame is unchanged, its flip bits in this window are 0, and its outgoing carry is 0. The other basis is decoded normally, the window's rounds are released as usual, and the window's records and its experiment's trailer carry the error mark.

Union-find details
------------------

The RTL uses path splitting and union by rank. The root with the higher rank becomes the parent; on equal ranks the root of the far end ``w`` becomes the parent and its rank is incremented. B is written as a root with rank 0, parity 0 and the boundary bit at the start of every basis decode. With union by rank over 1321 elements a root has rank 10 at most. An attach hangs a vertex directly from its root without changing the rank, so a vertex can sit one level deeper than rank alone allows, and a find reaches a root within 12 reads. For example, a leaf attached to a rank-0 root that then sinks under a chain of equal-rank unions to rank 10 is 11 edges from the final root. The choice of parent changes neither the clusters nor the correction, so the reference model may use any union-find.

Phenomenological noise
----------------------

The testbench's noise generator draws one experiment of ``n`` rounds per basis as follows. Before each round, each data qubit gets an error with probability ``p``. Every round but the final one then has each stabilizer outcome flipped with probability ``q``. The final round is measured without error. X errors are seen by the Z basis and Z errors by the X basis, and the two are drawn independently. The experiment has a logical error in a basis when the XOR of the final frame and all data errors of that basis has odd weight on its logical support.
