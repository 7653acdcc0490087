Graph path finder
=================

``hsl_gpf`` takes the kept chains of a tile from the chain table in the IR half, where ``hsl_flt`` writes them while linear chaining runs, pairs each chain b with the K_gc chains before it and finds the paths of every pair that passes the gap rule. A pair whose ends are the entry and exit of a listed bubble takes the bubble's listed alleles. Every other pair runs a shortest-k search over the active topology half. The paths go to the upper half of the tile's IR half as path records, and one pair result per pair goes back to ``hsl_flt``. The search rules are those of the algorithm specification (sections "Graph distance" and "Shortest-k search").

Blocks
------

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``hsl_gpf``
     - command and done, chain intake from the chain table, chain history, record placement, pair results
   * - ``hsl_gpf_limit``
     - gap rule and distance threshold of a pair, pipelined
   * - ``hsl_gpf_port``
     - arc cache requests of the four requesters, adjacency prefetch, buffer port 3 shared by record writes, fills, prefetch fills and chain table reads, and the owner of every read in flight
   * - ``hsl_gpf_bubble``
     - bubble lookup through the bin image's bubble index, listed alleles into the path buffer
   * - ``hsl_gpf_search``
     - one search: source expansion, pop issue, settlement check, node allocation, adjacency reads, stop
   * - ``hsl_gpf_relax``
     - relaxation of one adjacency word, admission against the search count, insert queue and the root compare
   * - ``hsl_gpf_walk``
     - walk from a target node back to node 0 into the path buffer
   * - ``hsl_gpf_heap``
     - pipelined 256-entry min-heap of ``{dist, vertex, parent}``
   * - ``hsl_gpf_dist``
     - settlement count per vertex, tagged with a search epoch
   * - ``hsl_gpf_cache``
     - arc cache, direct-mapped over topology half words, with prefetch probes beside the demand requests
   * - ``hsl_gpf_rec``
     - path buffer and record writer

Normal operation
----------------

The unit answers every ``seq_xcmd`` it is given. An LC command starts a tile: the job's k, K_gc, maximum gap, threshold factor and slack are latched from the job slot of the tile context, and the two words of the bin header are read through the arc cache. Any other command is answered at once.

Chains are taken one at a time from the chain table, chain n from word ``chain_base + n``, where ``chain_base = IR_BASE + ceil(T/4)`` is formed from the tile context (T is the tile's anchor count), as in ``hsl_flt``. The next chain is taken only when the pairs of the one before are answered. ``hsl_flt`` never waits for the path finder: it publishes how many chain words are written (``flt_gpf_chain_count``), whether that count is final (``flt_gpf_chain_closed``) and whether its part of the lower half overflowed (``flt_gpf_overflow``), as given in the microarchitecture specification (Path finder). The path finder reads chain n once ``n < flt_gpf_chain_count``. The read is a buffer read of port 3 that bypasses the arc cache, because the IR half is rewritten by every tile. It ranks after a record write and a cache fill and, like them, keeps the port until it is granted. In the state that takes a chain no other requester of port 3 is active, except a prefetch fill of the search before that is still offered, so a chain that is already written is granted in the cycle of its request, plus the bank's waits, and its word arrives ``HSL_GLB_RD_LAT`` cycles after the grant. The chain's index is n, and the path finder keeps the vertex, query and reference ends of chain b and the index, vertex, ``q_end`` and ``r_end`` of the K_gc chains before it. Chain n is the tile's last when ``flt_gpf_chain_count`` is n + 1 and ``flt_gpf_chain_closed`` is high. When the path finder has answered the pairs of chain n and the count is still n + 1 with closed low, it waits. For each pair the bubble index of the bin image gives, in one read, the bubble table word that holds the bubbles whose entry is ``v_a``. Its two entries are compared with ``v_b`` in one cycle, and a pair that matches neither runs a search. For chain b the pairs are worked in the order a = b-1, b-2, and so on, one pair result each, including pairs that fail the gap rule (they report no path). The pair result has no LAST bit, because the path finder may learn that a chain was the last only after its pairs are answered. A tile with one chain has no pair result. A tile with no kept chain closes with a count of 0, and the path finder is done without a chain read or a pair result. ``gpf_seq_done_valid`` rises once ``flt_gpf_chain_closed`` is high and the pairs of every counted chain are reported.

The path finder looks at ``flt_gpf_chain_count``, ``flt_gpf_chain_closed`` and ``flt_gpf_overflow`` only after its two bin header reads. ``hsl_flt`` clears them in the cycle after it accepts LC, which is the cycle in which the path finder accepts it too, so the path finder never sees the values of the tile before.

Pair result fields:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - PATHS
     - number of path records written for the pair
   * - TRUNC
     - heap overflow, full node store or a path over 256 vertices
   * - BUBBLE, FIRST_ROW
     - the pair took a listed bubble, and the first PE row of its block
   * - REC_ADDR
     - word address of the first record, records of a pair follow each other
   * - DIST
     - distance of the first record's path, 0 without a path
   * - Q_END_A, Q_START_B
     - query end of chain a and query start of chain b, from the path finder's copy of the chains, for the pair word (``hsl_flt`` keeps ``q_end(a)`` and the gap ``q_start(b) - q_end(a)``)
   * - WORDS
     - length codes of records 0 to 3 of the pair, record 0 lowest, 0 past PATHS
   * - LAST_ADDR
     - word address of the pair's last record when PATHS is over 4, otherwise 0

Search
------

The search is a pipeline around the heap. Its result is exactly the one the algorithm specification defines for one operation at a time (section "Shortest-k search"): the same pops in the same order, the same nodes, the same inserts in the same order and the same drops. The pipeline only overlaps steps whose order cannot change that result.

Stages of one pop:

1. Pop. An extract-min takes the root key ``{dist, w, p}``.
2. Check. The distance table reads the settlement count of ``w`` in the cycle of the extract, and the arc cache is asked for the vertex entry of ``w`` in the same cycle, before the check is known.
3. Settle. Below k settlements the count is written back, and node ``n`` is allocated in the node store. A pop of the target starts a walk. Any other settled pop reads its adjacency, which is one cache access per 32 B word that its out-edge list touches (one access for up to 8 edges that do not cross a word). A pop at k settlements is discarded and ends here.
4. Relax. Every edge entry carries the length of its destination, so all edges of a word are relaxed in parallel, with no read of the destination's vertex entry. Edges out of range and edges whose weight is above T minus the pop's distance are removed. The rest form the pop's batch, in adjacency order, and their distances are added as the batch enters the queue.
5. Admit. The batch of one adjacency word is admitted in one step against the search's own occupancy count, which is the heap's count in the one-at-a-time order. With ``room = 256 - count``, the first ``room`` entries of the batch are kept and the rest are dropped, which sets the truncation flag. The kept entries go to the insert queue and the count grows by their number. The queue holds one batch (8 entries), so the batch of the next word of the same list waits until the queue is empty.
6. Insert. The queue issues one insert every 2 cycles, in adjacency order.

Issue rule. The next extract-min may issue only when the previous pop is finished up to stage 5 (admitted, discarded or handed to the walk), the heap is not empty, and the heap root is smaller than every entry still in the insert queue. An empty heap counts as larger than every key, so the queue drains into it first. Because keys are unique (a parent node inserts a vertex once), the root then is the minimum of the heap and the queue together, so the pop is the one the one-at-a-time order takes, and the count used for drops is the one that order sees. The comparison is registered, and it is used only when neither the heap nor the queue changed in the cycle it was made in, which the heap's own 3-cycle rule leaves room for.

A pop's settlement is written to the distance table before the next pop is taken, and node numbers are given in pop order. Two pops in flight never meet on one vertex, one table word or one node, so these tables need no bypass. The cache serves one request at a time. The search asks for the vertex entry, then the adjacency words, and the record writer waits while a search request is pending, except that a record request already offered keeps the cache until it is taken. Record writes and cache fills share buffer port 3 in the same way, the write first. A request of a discarded pop or a stopped search that was already offered is still completed, and its data is dropped.

When a pop of the target is found, the walk reads the parent links from the node store into the path buffer, in cycles in which the search does not write a node, and the search goes on. The path buffer holds one path. A second target pop waits in stage 3 until the record writer has taken the first path, so paths reach the records in rank order.

The search stops when k paths are found, when its occupancy count is zero with nothing in flight, or when a node must be allocated in a full node store. At a stop, the insert queue and the stages behind the pop are emptied and the heap is cleared. A clear cancels every heap operation still in flight, so no key of one search reaches the next. Every stop waits for the walk and the record of a path found before it, and only then is the search done, so the next search never allocates a node that a walk still reads.

Rates. With every request of the search ready, the heap takes one extract-min 3 cycles and one insert 2 cycles after the request before it. A settled pop takes about 5 cycles from its extract to the admission of its batch when both cache reads hit (vertex entry, then adjacency word, beside the 3-cycle distance check), and a discarded pop about 4, so with two or more kept inserts per pop the heap sets the pace. A miss adds the grant, the buffer's read latency and a read-back to a read, ``HSL_GLB_RD_LAT`` + 3 cycles, and the adjacency prefetch (Arc cache) is there so that a pop rarely meets one. The rates are measured by the rule of the algorithm specification (section "Heap rates"). On the dense bin of ``gpf_rates`` (``make test``), every measured interval was exactly 2 (238 inserts) or 3 (654 extract-mins), and the search took 8.41 cycles per extract-min with 192 or more entries held, the heap being busy for 5,040 of 8,278 such cycles. Most inserts of that bin are dropped at a full heap, so most pops have fewer than two kept inserts, and the search, not the heap, sets the pace there.

Heap
----

Level 0 is a root with one child and levels 1 to 8 form a complete tree of 255 nodes. Each node keeps the key count of its subtree in flops, so an insert walks toward a child with room and an extract pulls the smaller child up into the hole. Every operation moves down one level per cycle and does one compare and swap there. Keys of levels 2 to 8 sit in two one-read-one-write memories per level (even and odd nodes), read one cycle before the operation reaches the level.

.. list-table:: Issue rules
   :header-rows: 1

   * - request
     - may issue
   * - insert
     - 2 cycles after the previous accepted request
   * - extract-min
     - 3 cycles after the previous accepted request, and never on an empty heap

The extract result is the root key in the cycle of the handshake. The 3-cycle rule keeps an extract's child read behind the level write of the operation before it. ``clear`` empties the heap in one cycle. A request is never taken while ``clear`` is high, and the clear cancels it. Any other request that is not taken is held, with its operation and key, until it is taken.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - size
     - realization
   * - heap keys, levels 2 to 8
     - 254 x 48 bits
     - RAM wrapper, flops at these sizes
   * - distance table
     - 1,024 x 256 bits (large build), 256 x 256 bits (small build)
     - RAM wrapper, four or one 256x256 macros
   * - path nodes
     - 4,096 x 39 bits
     - RAM wrapper, two 2048x39 macros
   * - arc cache data
     - 256 x 256 bits
     - RAM wrapper, one 256x256 macro
   * - path buffer
     - 256 x 16 bits
     - RAM wrapper, flops
   * - insert queue and batch
     - 8 x 48 bits each
     - flops

The distance table is sized for 65,536 vertices in the large build. The small build's topology half holds at most 13 banks of 8 KiB, which cannot hold 16,384 vertex entries, so its table covers 16,384 vertices. A word holds the counts of 64 vertices and the 16-bit epoch that wrote it (208 bits, padded to the macro width), and a word of another epoch reads as zero. The table is swept once after reset and whenever the epoch wraps (1,024 or 256 cycles), and a search waits for the sweep.

The path-node word is padded from 28 to 39 bits so that the store maps to two 2048x39 macros instead of 64 narrow ones.

Arc cache
---------

The cache holds 256 words of the topology half, indexed by the low eight bits of the buffer word address and tagged with the rest, so the vertex entries and edge words of a bin of about a thousand vertices stay in it through a search. Vertex entries, edge words, bubble entries and path lists all pass through it. A filled line is read back from the array before it is returned, which costs two cycles per miss and keeps buffer read data out of the requesters' logic. ``seq_gpf_swap`` clears every valid bit, and a fill that is in flight during the swap is not kept.

The cache serves its requesters one at a time, and every buffer read of port 3 has an owner (demand fill, prefetch fill or chain read) in a shift register of ``HSL_GLB_RD_LAT`` stages, so a returning word goes only to the read it belongs to. A word that has no owner, such as one granted before a reset, is dropped.

Adjacency prefetch
~~~~~~~~~~~~~~~~~~

A pop's settle is a dependent step, because its vertex entry names its edge words and its edge words give the inserts. With the buffer's read latency each of these reads that misses costs ``HSL_GLB_RD_LAT`` + 3 cycles, and on the dense bin of ``gpf_rates`` (``make test``) the search slowed from 9.39 to 10.2 cycles per extract-min before we added the prefetch. A probe bound to the cache for one run of that test counted 280 misses, almost all on the first use of a word, so a larger cache would not have helped. We fetch the lists of the next pops into the cache while the current pop runs.

- The heap's root and level 1 hold its two smallest keys, which are the next two pops unless a smaller key is inserted first. When either names a vertex other than the last two probed, the port probes the cache for that vertex's entry word.
- A probe compares its tag in the cycle it is held. A miss starts a prefetch fill on port 3, which ranks after record writes and demand fills and, like them, keeps the port until it is granted. The returning word is written into the array in its own cycle, and a demand access waits for the next one.
- A vertex probe wants its line. Once the line is in the array it is read in a cycle in which the array is free (a peek), and the entry's edge start and degree give the first edge word of the list and, when the list crosses a word, the next one. These edge probes go ahead of new vertex probes, because their pop comes first.
- The bubble index word of a pair is probed while the gap rule of the pair is worked out.
- A demand miss on a word whose prefetch fill is offered or in flight waits for that fill and reads the line again, and a probe that misses on a word that any fill already reads waits until the word is written, so the word is read once.

A prefetch only adds lines of the active topology half, so the demand side sees the same data as before and keeps its own order. A heap clear (start, stop or abort) and a swap drop the probes, peeks and edge probes that wait. A prefetch fill already offered or granted still completes, because the buffer has no ready on its return path. After a swap its word is written but its line stays invalid, and a peek whose line was replaced in the meantime is dropped. Since the probed lists belong to the next one or two pops, a prefetch seldom evicts a line that is about to be used. With the prefetch the same probe counted 50 demand misses on the dense bin.

Bubble lookup
-------------

A lookup takes two reads through the arc cache and no loop. The first read is the word of the bubble index that holds ``v_a`` (16 vertices per word). A zero entry means no bubble starts at ``v_a``. Otherwise the second read is the bubble table word that the entry names, and each of its two entries matches when its entry vertex is ``v_a``, its exit vertex is ``v_b`` and its path count is not zero.

Bin image requirements
----------------------

- Section offsets in the header are multiples of 32 B.
- At most two bubbles share an entry vertex, and the bubbles of one entry vertex lie in one 32 B word of the bubble table (a padding entry has a path count of 0).
- Every edge entry carries the length of its destination vertex.

Path records
------------

Records are placed from the middle of the tile's IR half (IR base plus half the IR words) upward, in the order the paths are found, and never past the end of the half. A record is one header word (``HSL_PREC_*``) and then four entries (``HSL_PENT_*``) per word, padded with zeros.

.. list-table:: Header word
   :header-rows: 1

   * - field
     - value
   * - DIST
     - path distance, the sum of the entries' sequence lengths
   * - VERTICES
     - vertex count, both chain vertices included
   * - RANK
     - rank in the bubble's list, or the number of target pops before this one
   * - B, A
     - chain indices of the pair
   * - TRUNC
     - the pair's truncation flag when the record was written
   * - NEXT
     - word address just past this record
   * - WORDS
     - in the pair's record n for n of 5 or more, the length codes of its records 4 to n - 1, 6 bits each from bit 82, record 4 lowest, otherwise 0

The first entry covers the suffix of v_a from r_end(a), the last entry the prefix of v_b up to r_start(b), and every other entry a whole vertex.

The length code of a record is its word count less 2, so ``ceil(V/4) - 1`` for V vertices, 0 to 63. A pair's records are numbered from 0 in the order they are written. The number is not the rank: a searched pair's ranks can skip values, because a path of more than 256 vertices is not stored but still counts as a target pop. ``hsl_gpf`` hands the record writer the number of records already stored for the pair with every record. The record writer keeps the codes of records 4 to 30 of the pair in work, clears them when record 0 starts and adds a record's code when its header is written. The last record of a pair of more than four paths therefore lists the codes of every record from record 4 up to the one before it, which is where the edit-distance reader finds them (microarchitecture specification, Edit-distance items). The codes of records 0 to 3 go into the pair result.

A record that does not fit the region ends the tile with IR_OVERFLOW at once. The record is not written and the search or allele list in work is stopped. That pair and every later pair of the tile are answered at once, without a bubble lookup or a search, with PATHS, TRUNC, BUBBLE, FIRST_ROW, REC_ADDR, DIST, WORDS and LAST_ADDR all zero (Q_END_A and Q_START_B keep their values). ``gpf_flt_overflow`` rises with the first of these pair results and stays high until the tile's done. ``hsl_flt`` then gives the tile no edit-distance item, no graph chaining and no alignment item, and writes a header-only record with status IR_OVERFLOW. A chain table or pair list that finds no room in ``hsl_flt`` ends the tile in the same way. ``hsl_flt`` keeps no further chain, so the count of written chains stops, and it raises ``flt_gpf_overflow``. The pair in work then finishes as usual, with its search or allele list and records, and from the next pair on the path finder acts as after its own record overflow: every later pair is answered at once as above. It still reads every counted chain to answer its pairs, and it is done once ``flt_gpf_chain_closed`` is high and the last counted chain's pairs are answered, without a search. The tile's later steps do nothing.

The path finder has no abort. An aborted tile's LC ends at the path finder's done, after the pairs of every counted chain, as for any tile.

Verification
------------

The tests are in ``dv/unit/gpf`` and the assertions in ``dv/checkers/hsl_gpf_chk.sv``.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``tb_hsl_gpf_heap``
     - heap order against a list model under random traffic, drops at full occupancy, clear (also while operations still descend), and the issue intervals with at least 192 entries held (64 inserts at 2 cycles, 64 extracts at 3 cycles)
   * - ``tb_hsl_gpf``
     - every pair result and path record on generated bins, against a shortest-k reference with the same heap and node limits, and against exhaustive enumeration of paths (distance order and the backward tie-break) where the search was not truncated
   * - ``tb_hsl_gpf`` (``SELECT=5``)
     - heap rates during a real search on a dense bin (vertices of out-degree 2 to 4, more than 192 heap entries held), by the rule of the algorithm specification, the search pace (at most 9 cycles per extract-min with 192 or more entries held) and the pair results against the reference

The testbench's buffer grants a request with a probability of 70% in each cycle and returns a read's word, as it stood at the grant, ``HSL_GLB_RD_LAT`` cycles after the grant. The testbench writes each tile's kept chains into its buffer model at the chain table and raises ``flt_gpf_chain_count`` and ``flt_gpf_chain_closed`` as a filter would, with random gaps, and in some tiles only after the path finder has waited for the next chain (chain intake at the path finder's pace, the count running ahead by the whole table or by none). ``tb_hsl_gpf`` runs these directed cases before the random tiles: the three-path bubble of the reference paper with its two diamonds, a bubble of 20 alleles, two bins with the same vertex IDs and other edges with swaps between them, tiles with no chain (closed with a count of 0, and closed only some cycles after the path finder waits) and one chain, a last chain whose closing comes after its pairs are answered, a filter overflow raised in the middle of a search with chains not yet taken (the search finishes, every later pair is answered at once with zero fields, done after the closing), heap overflow in the middle of a search, a search where a vertex popped after its k settlements would overflow the heap, a search that fills the node store, and resets in the middle of a tile followed at once by another tile, a record region that fills in the middle of a bubble's alleles and one that fills in the middle of a search (both end the tile with the overflow flag and no later record), and a bin with seven listed bubbles, two sharing an entry vertex and one padding entry. Every other random tile also gets a swap in 2% of its cycles, with the same bin loaded, so swaps meet demand and prefetch fills in flight. The parameter ``SELECT`` runs one group (1 bubbles, 2 swap, 3 limits, 4 random). ``SELECT=5`` runs the dense-bin rate case alone, which the other settings leave out.
