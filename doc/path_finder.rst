Graph path finder
=================

``hsl_gpf`` takes the indexed chains of a tile from ``hsl_flt`` while linear chaining runs, pairs each chain b with the K_gc chains before it and finds the paths of every pair that passes the gap rule. A pair whose ends are the entry and exit of a listed bubble takes the bubble's listed alleles. Every other pair runs a shortest-k search over the active topology half. The paths go to the upper half of the tile's IR half as path records, and one pair result per pair goes back to ``hsl_flt``. The search rules are those of the algorithm specification (sections "Graph distance" and "Shortest-k search").

Blocks
------

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``hsl_gpf``
     - command and done, chain history, gap rule and threshold, bubble lookup and alleles, record placement, pair results, buffer port 3
   * - ``hsl_gpf_search``
     - one search: source expansion, pops, settlement checks, path nodes, walk from the target back to node 0
   * - ``hsl_gpf_heap``
     - pipelined 256-entry min-heap of ``{dist, vertex, parent}``
   * - ``hsl_gpf_dist``
     - settlement count per vertex, tagged with a search epoch
   * - ``hsl_gpf_cache``
     - arc cache, direct-mapped over topology half words
   * - ``hsl_gpf_rec``
     - path buffer and record writer

Normal operation
----------------

The unit answers every ``seq_xcmd`` it is given. An LC command starts a tile: the job's k, K_gc, maximum gap, threshold factor and slack are latched from the job slot of the tile context, and the bin header is read through the arc cache. Any other command is answered at once.

Chains are taken one at a time. For chain b the pairs are worked in the order a = b-1, b-2, and so on, one pair result each, including pairs that fail the gap rule (they report no path). The result of the last pair of the tile's last chain has the LAST bit. A tile with one chain has no pair result, and a tile with none sends a single closing entry: LAST set and an anchor count of zero in the chain field. ``gpf_seq_done_valid`` rises when the last chain's pairs are all reported.

Pair result fields:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - PATHS
     - number of path records written for the pair
   * - TRUNC
     - heap overflow, full node store, a path over 256 vertices or a full record region
   * - BUBBLE, FIRST_ROW
     - the pair took a listed bubble, and the first PE row of its block
   * - REC_ADDR
     - word address of the first record, records of a pair follow each other
   * - DIST
     - distance of the first record's path, 0 without a path

Search
------

A search works through the heap one operation at a time. Node 0 is the source and its out-edges are expanded at once. Each pop is checked against the distance table, which settles the vertex only below k settlements. A settled pop takes the next path node and either expands its out-edges in adjacency order or, at the target, walks the parent links into the path buffer and hands the path to the record writer. Inserts above the threshold are not made, and an insert into a full heap is dropped and sets the pair's truncation flag.

The search unit issues one cache access at a time, which gives about six cycles per edge on cache hits. The search rate is not a target of the block, because edit-distance mode starts only after the tile's searches are done.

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

The extract result is the root key in the cycle of the handshake. The 3-cycle rule keeps an extract's child read behind the level write of the operation before it. ``clear`` empties the heap in one cycle.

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
     - 64 x 256 bits
     - RAM wrapper, one 64x256 macro
   * - path buffer
     - 256 x 16 bits
     - RAM wrapper, flops

The distance table is sized for 65,536 vertices in the large build. The small build's topology half holds at most 13 banks of 8 KiB, which cannot hold 16,384 vertex entries, so its table covers 16,384 vertices. A word holds the counts of 64 vertices and the 16-bit epoch that wrote it (208 bits, padded to the macro width), and a word of another epoch reads as zero. The table is swept once after reset and whenever the epoch wraps (1,024 or 256 cycles), and a search waits for the sweep.

The path-node word is padded from 28 to 39 bits so that the store maps to two 2048x39 macros instead of 64 narrow ones.

Arc cache
---------

The cache holds 64 words of the topology half, indexed by the low six bits of the buffer word address and tagged with the rest. Vertex entries, edge words, bubble entries and path lists all pass through it. A filled line is read back from the array before it is returned, which costs two cycles per miss and keeps buffer read data out of the requesters' logic. ``seq_gpf_swap`` clears every valid bit, and a fill that is in flight during the swap is not kept.

Bin image requirements
----------------------

- Section offsets in the header are multiples of 32 B.
- The bubble table is sorted by entry vertex, then exit vertex. The lookup is a binary search of at most 17 probes.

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

The first entry covers the suffix of v_a from r_end(a), the last entry the prefix of v_b up to r_start(b), and every other entry a whole vertex. A record that does not fit the region is not written, and the pair's truncation flag is set. The record region is not reported as IR_OVERFLOW.

Verification
------------

The tests are in ``dv/unit/gpf`` and the assertions in ``dv/checkers/hsl_gpf_chk.sv``.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``tb_hsl_gpf_heap``
     - heap order against a list model under random traffic, drops at full occupancy, clear, and the issue intervals with at least 192 entries held (64 inserts at 2 cycles, 64 extracts at 3 cycles)
   * - ``tb_hsl_gpf``
     - every pair result and path record on generated bins, against a shortest-k reference with the same heap and node limits, and against exhaustive enumeration of paths (distance order and the backward tie-break) where the search was not truncated

``tb_hsl_gpf`` runs these directed cases before the random tiles: the three-path bubble of the reference paper with its two diamonds, a bubble of 20 alleles, two bins with the same vertex IDs and other edges with swaps between them, tiles with no chain and one chain, heap overflow in the middle of a search, a search where a vertex popped after its k settlements would overflow the heap, a search that fills the node store, and resets in the middle of a tile followed at once by another tile, a record region that fills in the middle of a bubble's alleles (later alleles that fit are still written), and a bin with seven listed bubbles sorted by entry and exit, two sharing an entry, so that the table search takes several probes. The parameter ``SELECT`` runs one group (1 bubbles, 2 swap, 3 limits, 4 random).
