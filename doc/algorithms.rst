Algorithms
==========

The block maps one tile (the anchors of one read on one graph bin) to a result record in three steps. Linear chaining (LC) links the anchors of each vertex into one local chain per vertex. Graph chaining (GC) joins local chains across vertices using shortest-k path searches in the bin, verifies bubble alleles by edit distance and picks the best graph chain. Alignment (AL) aligns the read against the path of the best graph chain piece by piece and returns a CIGAR. This note defines every step as integer arithmetic, so that the reference model (``hsl_model_pkg``) and the RTL compute the same bits. Field positions of the memory formats are in the interface specification and in ``rtl/include/hsl_formats.vh``. The chaining score, the traffic equation and the capacity bound follow the reference paper "Locus: A Variation-Aware Accelerator for Sequence-to-Graph Mapping on Pangenome Graphs" (Sections II-B and III-A).

Number formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - quantity
     - format
     - notes
   * - chain score (f, g, S)
     - signed 24 bits, 4 fraction bits
     - saturates at ±(2^23 − 1) raw, so the code −2^23 is never produced
   * - gamma
     - unsigned 16 bits, 12 fraction bits (UQ4.12)
     - per job
   * - maximum gap G
     - unsigned 16 bits
     - per job, in bases
   * - penalties x, o1, e1, o2, e2
     - unsigned 8 bits
     - per job, match costs 0, x, e1 and e2 must be at least 1
   * - threshold factor
     - unsigned 8 bits, 4 fraction bits (UQ4.4)
     - per job, 2.0 is ``0x20``
   * - threshold slack
     - unsigned 16 bits
     - per job, in bases
   * - minimum chain score
     - signed 32 bits, 4 fraction bits
     - per job
   * - compaction ratios ρc, ρp
     - unsigned 8 bits, 8 fraction bits (UQ0.8)
     - per job
   * - graph distance
     - unsigned 20 bits
     - bases
   * - mapping quality
     - unsigned 8 bits
     - 0 to 60

``sat(v)`` clamps an exact integer ``v`` to ``[-(2^23-1), 2^23-1]``. Every sum that is saturated is first formed exactly, so the order of additions never matters. ``>>`` is a logical shift of a non-negative value.

Anchors and tiles
-----------------

An anchor is an exact seed match of ``span`` bases between the query and one vertex. ``r_end`` and ``q_end`` are exclusive end positions on the vertex and on the query, so the match covers query ``[q_end-span, q_end)`` and vertex ``[r_end-span, r_end)``. A well-formed anchor has ``1 <= span``, ``span <= r_end <= len(vertex)`` and ``span <= q_end <= query length``. The anchors of a tile are sorted by vertex, then ``r_end``, then ``q_end``, and anchor ``i`` has index ``i`` (0 to T−1, T at most 4,096). ``first(v)`` is the lowest index of an anchor on vertex ``v``. Because of the sort order the anchors of a vertex are contiguous.

Linear chaining
---------------

Transition score
~~~~~~~~~~~~~~~~

Equation 1 of the reference paper (Section II-B) scores a transition from predecessor ``j`` to anchor ``i``::

    s(j->i) = min(span_i, min(dr, dq)) - gamma*d - 0.5*log2(d+1)
    dr = r_end_i - r_end_j,  dq = q_end_i - q_end_j,  d = |dr - dq|

Predecessor ``j`` is valid only if it lies on the same vertex as ``i``, ``dr > 0``, ``dq > 0``, ``dr <= G`` and ``dq <= G``. An invalid predecessor is ignored. For a valid one, ``d <= 65534`` fits 16 bits and the score is evaluated as follows.

1. ``x = d + 1``, ``e = floor(log2 x)`` (0 to 16) and ``m`` is the six bits after the leading one of ``x``, zero-filled below it: ``m = (x << 6 >> e) & 63``. ``m`` is exact for ``e <= 6`` and truncated for ``e >= 7``.
2. ``L = 16*e + F(e, m)``, where ``F`` is a 5-bit table value. ``L`` is log2 x with 4 fraction bits.

   * For ``e <= 6``: ``F = round(16 * log2(1 + m/64))``.
   * For ``e >= 7``: ``F = round(16 * log2(1 + (m + 0.5)/64))``, the midpoint of the truncated range.
   * ``round(v) = floor(v + 0.5)``. No table value falls on a tie.

3. ``P = gamma*d + (L << 7)``. The product of the 16-bit gamma and the 16-bit ``d`` has 12 fraction bits, and ``L << 7`` is half of ``L`` moved to 12 fraction bits. ``P + 128`` fits 32 bits unsigned for every ``d`` up to 65,535.
4. ``P4 = (P + 128) >> 8``, which rounds once to 4 fraction bits (half up). ``P4`` fits 24 bits unsigned.
5. ``s = (min(span_i, dr, dq) << 4) - P4``, an exact signed value that needs 25 bits.

The two tables, indexed by ``m`` from 0 to 63:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - m
     - F for e <= 6
     - F for e >= 7
   * - 0 to 15
     - 0 0 1 1 1 2 2 2 3 3 3 4 4 4 5 5
     - 0 1 1 1 2 2 2 3 3 3 4 4 4 4 5 5
   * - 16 to 31
     - 5 5 6 6 6 7 7 7 7 8 8 8 8 9 9 9
     - 5 6 6 6 6 7 7 7 7 8 8 8 9 9 9 9
   * - 32 to 47
     - 9 10 10 10 10 11 11 11 11 11 12 12 12 12 13 13
     - 9 10 10 10 10 11 11 11 11 12 12 12 12 12 13 13
   * - 48 to 63
     - 13 13 13 14 14 14 14 14 15 15 15 15 15 15 16 16
     - 13 13 13 14 14 14 14 14 15 15 15 15 15 16 16 16

Error bound. Let ``s_double`` be equation 1 in double precision with the exact value of the gamma code. ``gamma*d`` is exact in ``P``, so the error comes from three places:

* the final rounding of ``P`` to ``P4``, at most 1/32,
* the rounding of ``F``, at most 1/32 of log2 x, which is 1/64 after halving,
* the midpoint for ``e >= 7``, at most ``log2(1 + 1/128)`` of log2 x, which is 0.005614 after halving.

So ``|s_hw - s_double| <= 0.03125 + 0.015625 + 0.005614 = 0.052489``, below one table step of 1/16 (0.0625). The testbench checks every transition of every chain against this bound.

Recurrence
~~~~~~~~~~

::

    f(i) = max( span_i << 4,  max over valid j in [lo_i, i-1] of sat(f(j) + s(j->i)) )
    lo_i = max(first(v_i), i - 1024)

Every anchor of the lookback ``[lo_i, i-1]`` is a predecessor, and each valid one is scored with equation 1. Nothing narrows the set, so the highest ``f`` among valid predecessors is not always the winner: the transition term depends on the gap, and an older predecessor with a lower ``f`` can win. Ties are broken in this order:

* the start score ``span_i << 4`` wins against every predecessor,
* among predecessors the larger index wins, so ``i-1`` before ``i-2``.

Because the start score is never negative, ``f`` is never negative, and a candidate whose saturated sum is negative can never win. The hardware may therefore clamp ``s`` to 24 bits without changing any result.

Window and far range. The hardware splits the lookback into the window (indices ``i-1`` down to ``i-W``, ``W = 12R``, which is 192 in the large build and 48 in the small) and the far range ``[lo_i, hi_i]`` with ``hi_i = i - W - 1``, which is empty when ``hi_i < lo_i``. The window is scored in full for every anchor. The far range is skipped when a bound shows that none of its anchors can change ``f(i)``, and rescanned otherwise.

Bound. ``P4`` is never negative, so ``s(j->i) <= min(span_i, dr, dq) << 4``. Each anchor ``j`` therefore carries three keys:

* ``a_j = f(j)``,
* ``b_j = f(j) - (r_end_j << 4)``, exact in 25 bits signed,
* ``c_j = max(f(j) - (q_end_j << 4), -2^24)``, clamped to 25 bits signed.

``hsl_rmq`` returns the maxima ``A_i``, ``Bm_i`` and ``C_i`` of the three keys over the far range, and

::

    B_i = min( sat(A_i + (span_i << 4)),  sat(Bm_i + (r_end_i << 4)),  sat(C_i + (q_end_i << 4)) )

bounds ``sat(f(j) + s(j->i))`` for every far ``j``, valid or not (the clamp only raises ``C_i``). Let ``w_i`` be the best result over the start score and the window. A far candidate can change ``f(i)`` only by exceeding ``w_i``, since it loses every tie to the start score and to the nearer window. When ``B_i <= w_i`` the far range is therefore skipped, and ``f(i) = w_i`` is exact.

Rescan. Otherwise the far range is rescanned. The lookback positions ``p = j mod 1024`` are grouped in 64 rows of 16 (row ``p >> 4``, lane ``p mod 16``). Each row keeps the maxima of the three keys and the least and largest ``r_end`` and ``q_end`` over the anchors written to it since its lane 0 was last written. A row is scanned when it holds an index of the far range, the three sums formed from its maxima, as for ``B_i``, all exceed ``w_i``, and its extent admits a valid predecessor (least ``r_end`` below ``r_end_i``, largest ``r_end`` at least ``r_end_i - G``, and the same for ``q_end``). The row of position ``i mod 1024`` is an exception when ``i mod 16`` is not 0: its upper lanes can still hold far anchors that were written before its lane 0, outside its maxima, so it is scanned whenever it holds a far index. Every valid predecessor of the far range in a scanned row is scored with equation 1, and ``f(i)`` is the best of ``w_i`` and those candidates under the tie rules above. A row that is not scanned holds no candidate above ``w_i``, so the result equals the exhaustive maximum.

The decision to stall is taken one stage before ``w_i`` is complete, against ``w'_i``, the best of the start score, the far window and the window predecessors except ``i-1``. A rescan is started when the far range is not empty, ``B_i > w'_i`` and the newest far anchor (``hi_i``, the largest ``r_end`` of the far range because anchors are sorted) lies on the vertex of ``i`` with ``r_end_i - r_end_hi <= G``. Otherwise no far anchor can be valid or beat ``w_i``. Because ``w'_i <= w_i`` a rescan starts at least whenever it is needed, and the row test then uses the exact ``w_i``.

Cost. A rescan stops the anchor stream. It costs 3 cycles when no row passes the row test and ``15 + n`` cycles when ``n`` rows are scanned, one row per cycle. ``n`` is at most ``(1024 - W)/16 + 1``, the rows that a far range of at most ``1024 - W`` anchors can touch, which is 53 in the large build and 62 in the small, so a rescan costs at most 68 and 77 cycles. An anchor is rescanned at most once, so 68 cycles (large) and 77 cycles (small) is the most that one anchor can stall the anchor stream for a rescan. The chaining unit test asserts this bound on every rescan (``a_rescan_stall_max`` in ``hsl_pea_chain_chk``, run by ``pea_chain_small`` and ``pea_chain_large``). A tile whose anchors lie on short vertices never has a far range and never pays it. On a colinear chain the ``r_end`` and ``q_end`` terms make ``B_i`` equal to the score the chain would give, so the chain rescans only where a far anchor could really tie or beat the window. Anchors whose start score wins while older anchors on the same vertex lie before them on the query within the gap, as in a tandem repeat, start a rescan that scans the rows of those anchors.

Per-anchor state
~~~~~~~~~~~~~~~~

Each anchor records ``f(i)``, its predecessor ``pred(i)`` (none when the start score wins) and the state of its chain, carried forward so that no pointer chase is needed:

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - field
     - when pred(i) is none
     - when pred(i) = j
   * - chain start index
     - i
     - chain start of j
   * - anchor count
     - 1
     - count of j + 1
   * - q_start
     - q_end_i − span_i
     - q_start of j
   * - r_start
     - r_end_i − span_i
     - r_start of j

The predecessor links are kept by the filter, and the IR half reserves 8 B per anchor for them. They are needed later, because alignment items are anchor-to-anchor stretches.

Local chains
~~~~~~~~~~~~

Each vertex with anchors gives one local chain, ending at the anchor with the largest ``f`` on that vertex (the lowest index on a tie). Its record (``HSL_CHAIN_*``, 32 B) holds:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - value for end anchor e
   * - vertex
     - vertex of e
   * - score
     - f(e)
   * - q_start, r_start
     - carried q_start and r_start of e
   * - q_end, r_end
     - q_end and r_end of e
   * - anchor count
     - carried count of e
   * - end anchor
     - e

A chain whose score is below the job's minimum chain score is dropped. The remaining chains, in vertex order, are numbered c_0 to c_(n−1), and this chain index is used from here on.

Graph chaining
--------------

Candidate pairs
~~~~~~~~~~~~~~~

For chain ``b`` the candidate predecessors are the chains ``a`` with ``max(0, b - K_gc) <= a < b`` that satisfy ``q_end(a) <= q_start(b)`` and ``q_start(b) - q_end(a) <= G``. The window of K_gc (1 to 8) previous chains is fixed so that the pair distances map onto fixed PE slots, and chains beyond it are never considered. Because chains are in vertex order, ``v_a < v_b`` for every pair. Each pair gets its paths either from the bubble table or from a shortest-k search.

Graph distance
~~~~~~~~~~~~~~

For a path ``v_a = u_0, u_1, ..., u_n = v_b`` the distance is::

    (len(v_a) - r_end(a)) + len(u_1) + ... + len(u_(n-1)) + r_start(b)

This equals the number of path bases between the end of chain ``a`` and the start of chain ``b``. Seen as edge weights, the weight of an edge into ``w`` is ``len(w)`` when ``w != v_b`` and ``r_start(b)`` when ``w = v_b``.

The estimate of the pair is ``E = q_start(b) - q_end(a)`` and its threshold is::

    T = min( ((factor * E) >> 4) + slack,  2^20 - 1 )

Shortest-k search
~~~~~~~~~~~~~~~~~

The search runs over vertices with ID in ``(v_a, v_b]``. Vertex IDs are topological, so an edge always goes to a higher ID, and edges to IDs outside that range are pruned. A heap entry is the 48-bit key ``{dist[19:0], vertex[15:0], parent[11:0]}``, where ``parent`` is the index of the path node that inserted it, and the heap is ordered min-first on the whole key. Path nodes are ``(vertex, parent node)`` pairs in a store of 4,096 nodes. Each vertex has a settlement count.

1. Node 0 is ``(v_a, none)`` with distance ``D0 = len(v_a) - r_end(a)``. Its out-edges are expanded as in step 4.
2. Pop the minimum entry ``{dist, w, p}``. If ``w`` has been settled k times already, the pop is discarded and the search goes to the next pop.
3. Otherwise ``w`` is settled once more and a node ``n = (w, p)`` is allocated, nodes being numbered in pop order. If ``w = v_b`` the node ends a path: its rank is the number of paths found before it, and the search stops when the count reaches k.
4. If ``w != v_b``, the out-edges of ``w`` are expanded in adjacency order. For an edge to ``x`` in range, the new distance ``dist + weight(x)`` is formed exactly and the entry ``{dist + weight(x), x, n}`` is inserted only if that distance is at most T.
5. The search stops when k paths are found, when the heap is empty, or when a node must be allocated and the store already holds 4,096 nodes. The last case sets the pair's truncation flag.

An insert into a full heap (256 entries) is dropped and sets the truncation flag, and the search goes on. The pop of step 2 leaves the heap before the inserts of step 4, and the inserts are made one by one in adjacency order, so the entries that are dropped are exactly defined. The heap's count here is the count in this one-at-a-time order. Hardware that overlaps a pop with the inserts of the pop before it must return exactly this result. A path is read back from its target node through the parent links. A path of more than 256 vertices (``HSL_PATH_MAX_VERTICES``, both ends counted) is not stored: it still counts toward k, but it is left out of the pair's list and the truncation flag is set.

Order of paths. Without truncation the search returns the first k paths from ``v_a`` to ``v_b`` with distance at most T in the order below, and this is what an exhaustive enumerator checks on small graphs.

* smaller distance first,
* for equal distance, the vertex lists are compared backward from the target, and the path with the smaller vertex ID at the first difference comes first.

The argument runs as follows. Every vertex has length at least 1, so an inserted key is larger than the key of the pop that inserted it: its distance grows, or, for an edge into the target with ``r_start(b) = 0``, its distance stays and its vertex grows. Pops therefore come out in nondecreasing key order, and node indices follow key order. The weight into a vertex depends only on that vertex. Two nodes on the same vertex with the same distance therefore have parents with the same distance, and the heap orders them by parent vertex first and by parent index next. By induction back to node 0, two such nodes are ordered by the backward comparison of their vertex lists. The order is suffix-compatible (appending the same suffix to two prefixes keeps their order), so a path that uses a prefix ranked below k at some vertex is beaten by k paths that use the better prefixes. Hence settling each vertex at most k times loses none of the first k paths. A path with distance at most T has every prefix at most T, so the threshold only removes whole paths. Bins must not list an edge twice.

Heap rates
~~~~~~~~~~

The heap must take an insert 2 cycles and an extract-min 3 cycles after the request it accepted before, at any occupancy. The rates are measured on the heap's request port during a search. An accepted request is measured when it was already presented in the first cycle that the issue rule allowed it, which is 2 cycles after the previous accepted request for an insert and 3 for an extract-min:

* the interval is the number of cycles from the previous accepted request to this one,
* an insert's interval must be exactly 2 and an extract-min's exactly 3,
* the figures are the largest interval of each kind and the number of measured intervals of each kind, taken while the heap holds at least 192 entries.

A request that the search presents late is not measured. The share of accepted requests that were measured is reported beside the figures. A test that measures fewer than 64 intervals of either kind fails.

Bubble table
~~~~~~~~~~~~

The bin image lists bubbles by entry vertex, exit vertex, first PE row and alternative paths. An alternative path is the list of its interior vertices, and it may be empty (a zero-length allele, an edge from entry to exit). A bubble has 1 to 32 paths, at most 254 interior vertices each, and no two bubbles have the same entry and exit. For a pair whose ``v_a`` is the entry and ``v_b`` the exit of a listed bubble, the pair's paths are all of the bubble's listed paths in table order (rank = position in the list), instead of the k shortest. Their distances follow the graph distance above. No threshold is applied and no truncation flag is set. The paths are verified in waves of R rows. The bubble's first row is where its paths start: each path is offered to its row of the block first, and a path whose row is taken runs on the first row that turns idle (microarchitecture specification, Rows and items). The row a path runs on changes no result. Every other pair uses the shortest-k search.

Bridge selection
~~~~~~~~~~~~~~~~

A pair without paths has no bridge and takes no part in graph chaining. A pair with one path uses it. For a pair with several paths, each path's sequence is compared with the query gap ``[q_end(a), q_start(b))`` by edit distance (Levenshtein, unit costs). A path's sequence is the suffix of ``v_a`` from ``r_end(a)``, the interior vertices whole, and the prefix of ``v_b`` up to ``r_start(b)``, so its length is the path distance.

An edit-distance item overflows when either side is longer than 2,048 bases (``HSL_ITEM_MAX_BASES``) or its distance is 384 or more. The row keeps the wavefronts of the last two scores, the M region is the widest at ``2s+1`` diagonals, and ``ceil(769/12) + ceil(767/12) = 129`` words exceed the 128 of a region at score 384. The bridge is chosen in this order:

1. a path that did not overflow before one that did,
2. the smaller edit distance (among paths that did not overflow),
3. the smaller path distance,
4. the lower rank.

``dr`` of the pair is the bridge's path distance.

Graph chaining score
~~~~~~~~~~~~~~~~~~~~

::

    g(b) = max( S_b,  max over pairs (a, b) with a bridge of sat(g(a) + S_b - P4(d)) )

``S_b`` is the local chain score of ``b``, ``dq = E``, ``dr`` is the bridge distance and ``d = min(|dr - dq|, 65535)``. ``P4(d)`` is steps 1 to 4 of the transition score with this ``d`` (``e`` can reach 16 here). Ties are broken as in linear chaining: ``S_b`` wins, then the larger ``a``. ``gpred(b)`` is the winning ``a`` or none.

Best and second-best chains
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The best graph chain ends at the chain with the largest ``g``, the lowest index on a tie. Its chains are listed by following ``gpred`` back from there and reversing the list. The second-best score is the largest ``g`` among chains not on that list, or 0 with the NO_SECOND flag when every chain is on it. A tile with no chain after the score filter is unmapped: score, second-best score and mapping quality are 0, and the record has no path, no items and no CIGAR runs. An unmapped tile has the UNMAPPED flag alone.

Mapping quality
---------------

The mapping quality approximates ``60 * (1 - s2/s1)`` without a divider. ``s1`` is the best score and ``s2`` the second-best, both raw 24-bit values.

1. If ``s1 <= 0`` the result is 0. A negative ``s2`` is taken as 0. If ``s2 >= s1`` the result is 0.
2. ``e = floor(log2 s1)`` (0 to 22) and ``m`` is the eight bits after the leading one: ``m = (s1 << 8 >> e) & 255``, zero-filled for ``e < 8``.
3. ``R[m] = ((2^24 / (256 + m)) + 1) >> 1``, a 16-bit table (32,768 at ``m = 0``, 16,416 at ``m = 255``). ``R[m] / 2^(e+15)`` approximates ``1/s1``.
4. ``u = 60 * s2 * R[m]``, at most 45 bits.
5. ``q = (u + 2^(e+14)) >> (e+15)``, then ``mapq = 60 - q`` clamped to 0..60.

Alignment
---------

Items
~~~~~

The best graph chain is aligned as a list of items. Both ends of every item are fixed (global alignment), so the CIGAR consumes exactly the query range of the record and the path sequence. The items, in order:

* for each chain of the best graph chain, the first anchor's own match (query ``[q_end-span, q_end)`` against vertex ``[r_end-span, r_end)``), then one item per consecutive anchor pair ``j -> i`` of the chain (query ``[q_end_j, q_end_i)`` against vertex ``[r_end_j, r_end_i)``),
* between consecutive chains ``a -> b``, one bridge item (query ``[q_end(a), q_start(b))`` against the bridge's path sequence).

The anchors of a chain are found by following ``pred`` back from its end anchor. A bridge item with both sides empty is left out of the list. The query before the first chain's ``q_start`` and after the last chain's ``q_end`` is soft-clipped and is not an item.

Dual gap-affine penalty
~~~~~~~~~~~~~~~~~~~~~~~

A match costs 0, a mismatch ``x`` and a gap of length ``L`` costs ``gap(L) = min(o1 + L*e1, o2 + L*e2)`` (``gap(0) = 0``). The penalty of an item is the minimum over its global alignments, which is what a Gotoh DP with two affine gap pairs computes, and the record's penalty is the sum of its item penalties. An overflowed item (below) counts ``gap(q_len) + gap(p_len)``. In edit-distance mode every operation costs 1.

Wavefront extent and overflow
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Alignment rows run the wavefront algorithm without reduction on five components (M, I1, D1, I2, D2). Diagonal ``k`` is the path position minus the query position, so an insertion moves to ``k-1`` and a deletion to ``k+1``. The extent ``[lo, hi]`` of a component at score ``s`` depends only on the penalties:

* M at score 0 is ``[0, 0]``. No component exists at a negative score.
* I1 at ``s`` exists if M at ``s-o1-e1`` or I1 at ``s-e1`` exists. Its ``lo`` is the smallest ``lo`` of the existing sources minus 1, and its ``hi`` the largest ``hi`` minus 1. D1 is the same plus 1. I2 and D2 use ``o2`` and ``e2``.
* M at ``s > 0`` exists if M at ``s-x`` or any gap component at ``s`` exists, and spans the union of their extents.

Extents are not clipped to the alignment matrix. A scratchpad word holds 12 offsets of 16 bits (one pass) of one component at one score, and the item's final score is its penalty. The item's word count in a region is the sum over scores 0 to final of ``ceil((hi - lo + 1)/12)`` for each score at which the component exists. Each row has a ring of 128 words per region (4 KiB, 20 KiB per row for the five regions).

An item overflows when its own word count in any region exceeds 128, or when either side is longer than 2,048 bases. An overflowed item is emitted as one I run of its query length followed by one D run of its path length (a zero-length run is left out), and the record gets the OVERFLOW flag.

CIGAR and path
~~~~~~~~~~~~~~

A CIGAR run is 4 B with the length in bits [31:4] and the operation in bits [3:0] (``=`` 7, ``X`` 8, ``I`` 1, ``D`` 2, ``S`` 4). The CIGAR is the leading soft clip (if any), the runs of the items in order, and the trailing soft clip (if any). Runs of the same operation are merged across item boundaries, and zero-length runs are never written.

The runs of an item may be any optimal alignment. The testbench checks the CIGAR, not the run list:

* the runs consume the whole query (soft clips included) and exactly the path sequence,
* ``=`` runs match and ``X`` runs mismatch base for base,
* the alignment passes through every item boundary (the cumulative query and path lengths of the items), and
* the penalty of each item's share of the runs equals the model's Gotoh penalty. A run that crosses an item boundary is split there before gaps are costed, so merging never lowers the penalty.

The record path is the best graph chain's vertices in path order, each chain's vertex followed by the interior vertices of the bridge to the next chain, 4 B per vertex. The path sequence starts at ``r_start`` of the first chain in the first vertex and ends at ``r_end`` of the last chain in the last vertex.

Record fields
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - expected value of a mapped tile
   * - score
     - g of the best chain
   * - second
     - second-best score
   * - mapq
     - mapping quality
   * - query_start, query_end
     - q_start of the first chain and q_end of the last chain of the best graph chain
   * - ref_start, ref_end
     - r_start of the first chain and r_end of the last chain
   * - path_count
     - number of path vertices
   * - chain_count
     - number of chains on the best graph chain
   * - item_count
     - number of alignment items
   * - penalty
     - sum of the item penalties
   * - flags
     - OVERFLOW if an item overflowed, PATH_TRUNCATED if any search of the tile was truncated, NO_SECOND, UNMAPPED
   * - cigar_count
     - checked by consumption and penalty, not compared

Capacity bound
--------------

Before a tile loads, ``hsl_seq`` evaluates equation 6 of the reference paper (Section III-A) per logical bank. ``B`` is the physical bank size (32,768 B in the large build, 8,192 B in the small) and ``A``, ``I``, ``S`` and ``Tp`` are the split's bank counts of one half of the anchor, IR, sequence and topology banks. The terms are pinned as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - symbol
     - value
     - meaning
   * - S_a
     - 16 B
     - anchor
   * - S_l
     - 8 B
     - per-anchor link record in the IR half
   * - S_c
     - 32 B
     - local chain record
   * - S_p
     - 64 B
     - path record, header word and one word of four vertex entries
   * - N_w S_w
     - R × 20,480 B
     - scratchpad of all rows

The tile is rejected with status CAPACITY unless all of these hold, evaluated in integers exactly as written (``T`` anchors, ``Q`` query bases, ``rc`` and ``rp`` the UQ0.8 codes of ρc and ρp):

::

    16*T                                           <= A*B
    32*ceil(Q/128)                                 <= S*B
    8*T + (((32*rc + 64*rp) * T + 255) >> 8)       <= I*B
    bin image size                                 <= Tp*B
    R*20480                                        <= scratchpad bytes

The last line holds by construction in both builds. Per-item overflow takes the place of a tile-level scratchpad check. A chain or path table that still overflows the IR half at run time ends the tile with IR_OVERFLOW.

Traffic and measurement rules
-----------------------------

Fused traffic. Equation 5 of the reference paper (Section III-A) is evaluated over a whole job of β tiles (one per read) with its symbols pinned to the formats:

* ``N_a S_a`` is 16 B times the anchors of each tile,
* ``α N_p S_τ`` is the bin image bytes loaded for the job (0 when the image is reused), divided over the β reads,
* ``N_g S_o`` is the result record bytes written, padded to 32 B.

``D_eq`` is the sum of the three terms over the job. The record term uses the model's own CIGAR (the runs of its DP traceback), because the design may pick another optimal alignment with a few runs more or less. An AXI monitor counts the bytes of every beat on the memory port per request class, descriptors and completions included, into ``M``. The query bytes ``Q`` are reported separately. The test reports ``M/D_eq - 1`` (the equation as written, target at most 5%) and ``M/(D_eq + Q) - 1`` (query counted as input), for β = 10 and β = 50.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - target
     - measurement rule
   * - LC 0.9 anchors per cycle
     - T divided by the cycles from the first anchor issue to the last anchor issue of the tile, both counted, on 2,000-anchor tiles with a 120-cycle memory latency. Every such tile must reach it.
   * - PE-row utilization 75%
     - busy row-cycles divided by R times the cycles spent in alignment and edit-distance modes, on bubble-dense tiles. A row is busy from the cycle after it takes an item (``seq_pea_item_valid[r]`` and ``pea_seq_item_ready[r]``) to the cycle in which it hands over the item's end, that cycle included, which is where ``pea_seq_row_busy[r]`` is high. The path-finder wait is the cycles of the path-finder stall of ``hsl_prf`` (after the array's LC done, until the path finder's done). It is reported beside the figure and is not in the denominator. The traceback wait is the row-cycles in which a row holds an end that traceback does not take (``pea_tbk_end_valid[r]`` without ``tbk_pea_end_ready[r]``) or waits for a free ring word. These cycles count as busy and are reported separately.
   * - heap rates
     - the rule of section "Heap rates", on the heap alone with at least 192 entries held throughout and back-to-back requests, and during a search on a dense bin.
   * - mode switch 3 cycles
     - cycles from the last issue in the old mode to the first issue in the new mode, less the cycles of data-dependency stalls, which are counted separately.

Traceback rate. Traceback must keep up with R rows at 75% utilization. It has one walker per four rows (four in the large build, one in the small), any free walker takes the end of any row, and an in-order merger takes at least two CIGAR runs per cycle.

Directed walkthrough cases
--------------------------

Eight-unit partition. The partition of Fig. 4 of the reference paper (Section III-B) is made on the host, so the directed case is its result: two bins of 35 bp each, all bubbles intact. The paper gives only the bubble spans, so we build each bubble from an entry vertex, two alleles and an exit vertex with the stated span.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - bin
     - vertices (ID: length) and edges
   * - 0
     - 0:5, 1:6, then B0 = 2:8 (entry), 3:8 and 4:8 (alleles), 5:8 (exit). Edges 0→1, 1→2, 2→3, 2→4, 3→5, 4→5. Bubble (2, 5) with paths [3] and [4].
   * - 1
     - 0:9 (unit u), 1:10, then B1 = 2:3, 3:3, 4:3, 5:3, then 6:3, then B2 = 7:1, 8:2, 9:1 with the zero-length allele. Edges 0→1, 1→2, 2→3, 2→4, 3→5, 4→5, 5→6, 6→7, 7→8, 7→9, 8→9. Bubbles (2, 5) with paths [3] and [4], and (7, 9) with paths [8] and [].

One read per bin is taken along the second allele of each bubble with one substitution in the first vertex. There is one anchor on every vertex of at least 3 bp, covering the part of the vertex that the read matches exactly. The test checks the record path against the haplotype and every record field against the model.

Three-path bubble. The bubble of Fig. 6 of the reference paper (Section IV-E) has entry S0, three alternative paths S1, S2 and S3 over interior vertices V1 to V8, and a sink. We number S0 as vertex 0, V1 to V8 as vertices 1 to 8 and the sink as vertex 9, and use these lengths: S0 40 bp, V1 and V2 25 bp, V3 to V5 20 bp, V6 to V8 60 bp, sink 40 bp. S1 is V1, V2, S2 is V3 to V5 and S3 is V6 to V8. The bubble's first row is 0 and every row is idle when its paths arrive, so S1, S2 and S3 start on rows 0, 1 and 2.

A sequential region follows the sink: vertices 10, 13 and 16 of 50 bp with two single-base diamonds between them (11 and 12, then 14 and 15), which the bubble table does not list. The read follows S1, the first diamond allele and the second, with a substitution every 5 bases inside V1 and V2 so that no anchor falls there. Anchors lie on S0, the sink and vertices 10, 13 and 16 only, and K_gc is 4. The pairs (10, 13) and (13, 16) then get two paths each from the shortest-k search, and their edit-distance items are sequential items.

The test checks that the three paths of the bubble start on rows 0, 1 and 2, that S1 and S2 end before S3, the longest allele, that S1 is the bridge of the pair (S0, sink), and that the record matches the model. The first sequential item goes to an idle row outside rows 0 to 2 (row 3 in the small build, one of rows 3 to 15 in the large build), and no sequential item starts on row 2 while it holds S3. Which rows take the other sequential items follows from the placement rules of the microarchitecture specification (Rows and items) and the run lengths, because in the small build they wait in the second slots of busy rows, from which a row that turns idle takes them over.
