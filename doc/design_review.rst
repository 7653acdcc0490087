Design review

The architecture was reviewed before design work by reviewers who had no part in it and read only the requirements and the plan. A second reading of the plan added six cases, and the exact linear chaining rule that replaced the range narrowing was reviewed the same way (CR rows). Each row gives the failing case, its severity, the fix taken into the specification and the test or run that covers it. The last column names the tests of ``dv/tests.list`` that cover the case today and the top-level test of ``doc/test_plan.rst`` that will cover it in the whole block. Top-level tests that are not yet in the suite are listed in ``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Job B changes the buffer split. B's next tile loads anchors into banks that job A's executing tile still uses as its IR half, and a same-image reuse points B at banks that never held the image.
     - high
     - A split change is a full barrier for load, prefetch and reuse until the previous job's last writeback ends. Reuse needs the same image, generation and split.
     - ``seq_small_s1`` (split barrier), ``top_split_change``
   * - DR-2
     - Short job A, large bin for job B. The swap fires before B's prefetch has finished, so B searches a half-loaded adjacency. A later prefetch error cannot fail B, and a partly loaded image is reused.
     - high
     - Each topology half has a tag that becomes valid only when every prefetch beat returned OKAY and the image's magic matched, and is cleared by an error, reset, or an abort during its prefetch. A job's first Execute, and every tile result of the job, waits for its valid half.
     - ``seq_small_s1`` (tags, prefetch error, bad magic with tiles that end without running), ``top_prefetch`` (error on the last prefetch beat while the current job computes, abort during a prefetch), ``top_bin_format`` (bad magic)
   * - DR-3
     - The arc cache, keyed by bin-local vertex IDs, returns bin X's adjacency after the swap to bin Y.
     - high
     - The arc cache is invalidated at every swap and kept only on same-image reuse.
     - ``gpf_swap_invalidate``, ``top_bins_same_ids``
   * - DR-4
     - Traceback placed after Execute. A long read fills every row's scratchpad ring, rows stall, alignment never ends and traceback never starts.
     - high
     - Traceback runs alongside alignment from the first item and frees words item by item. Execute ends after the last item's traceback.
     - ``tbk_s1`` (traceback beside alignment), ``top_many_items``
   * - DR-5
     - Abort or IR_OVERFLOW ends a tile during alignment, its items stay allocated, and the next job's rows stall behind them.
     - high
     - hsl_tbk releases an ended tile's remaining items without output before the next tile's edit-distance or alignment work starts. hsl_flt is released first, stops its items and drops the runs still coming, and hsl_seq waits until its scheduler holds no item of the tile before it releases hsl_tbk.
     - ``tbk_s1`` (RELEASE), ``flt_s1`` (RELEASE during ALIGN), ``top_abort``
   * - DR-6
     - A record crossing 4 KB has its header (status OK) issued before the body's B responses, and a late body error leaves an OK record with a stale tail. A failed tile descriptor read leaves an untrusted record address.
     - high
     - The header is written last with the final status after every body B response. A failed tile descriptor gets no record, and the completion names it.
     - ``flt_s1`` (header last, body error), ``top_record_errors``
   * - DR-7
     - At a job boundary three jobs are live, but only two contexts exist, so a tile in writeback reads the next job's penalties.
     - medium
     - Every tile carries its context through all phases and hsl_cmd holds three job slots.
     - ``top_three_jobs``
   * - DR-8
     - Abort by tag misses a job still in the ring, and a held tag could hit a later job with the same tag.
     - medium
     - Abort names a ring index, is held until that entry is fetched, and has no effect after the completion is issued.
     - ``cmd_s1`` (abort outcomes), ``top_abort``, ``top_abort_late`` (abort between the last result and the completion)
   * - DR-9
     - One extend unit per row serializes 12 diagonals, and the M region needs three reads and one write per pass from single-port macros.
     - high
     - Three 16-base extend lanes per row and a fixed 4-slot bank schedule per pass, with traceback reads taking priority.
     - ``pea_row_s1`` (cycles per pass), ``make synth``
   * - DR-10
     - One feeder port serving 16 rows caps utilization near 52%.
     - high
     - Two feeder ports (query and path), vertex offsets and lengths carried in path records, the query gap multicast to a bubble's rows.
     - ``perf_rows``
   * - DR-11
     - The path finder delivers far fewer paths per cycle than edit-distance mode consumes, so rows starve in the middle of the mode.
     - high
     - Edit-distance mode starts only when every search of the tile is done, and the wait is counted as a stall beside the utilization figure.
     - ``perf_rows`` (wait reported), ``seq_small_s1`` and every top-level test (assertion in ``hsl_seq_order_chk`` that EDIT is issued only with no path finder command unanswered)
   * - DR-12
     - The packed query is outside equation 5, and counting it in the anchor term would rewrite the target.
     - medium
     - The equation's symbols are pinned to the formats. The test reports the query bytes separately and gives the excess against the equation as written and with the query counted.
     - ``perf_traffic``
   * - DR-13
     - The 3-cycle mode switch was measured from empty pipelines, leaving out the drain.
     - medium
     - Every operation carries its mode, and the switch is 3 cycles from the last old-mode issue to the first new-mode issue. A data dependency is a separate stall.
     - ``seq_small_s1`` (mode switch assertion), ``perf_mode``
   * - DR-14
     - The segment tree needs one update and a two-node query per level per cycle from memories, and the distance table was missing from the memory budget.
     - medium
     - Upper tree levels in flops, chain state in a separate table, the distance table and path-node store budgeted in hsl_gpf.
     - ``rmq_small``, ``gpf_heap``, ``make synth``
   * - DR-15
     - A record whose path and CIGAR exceed the result capacity had no defined outcome.
     - medium
     - Written up to the capacity with status TRUNCATED, and the header gives the full counts. A capacity below the 64 B header is refused before Load and nothing is written.
     - ``flt_s1`` (truncation), ``seq_small_s1`` (capacities 0 and 1), ``top_truncated``, ``top_tile_checks`` (capacity 1 on a tile that would fail BAD_TILE), ``seq_small_refused`` and ``top_refused_between`` (refused tiles between running tiles, with the sequence half of the tile before still held)
   * - SR-1
     - A chain over 1,000 bases with 30 mismatches is aligned as one item. Its wavefront overflows the row's slice and the item falls back to one insertion plus one deletion.
     - high
     - Every anchor's predecessor is kept in the IR half, and alignment items are the stretches between consecutive anchors of a chain, plus the bridges between chains.
     - ``model_record``, ``top_item_stretches``
   * - SR-2
     - The host rewrites a bin image at the same address and submits a job with the same address, size and split. The tag matches and the job maps on the old graph.
     - high
     - The job descriptor carries a bin generation that is part of the tag. The host must change it whenever it rewrites an image.
     - ``seq_small_s1`` (generation in the tag), ``top_same_address``
   * - SR-3
     - A bubble has 17 short alleles and the read carries the tenth shortest. Only the k shortest (k at most 4) are verified and the bridge is wrong without any flag.
     - high
     - A pair whose chains sit on a listed bubble's entry and exit takes every listed alternative path of the bubble from the bin image, verified in waves of R rows. Other pairs use the k-shortest search.
     - ``gpf_bubble_paths``, ``top_bubble_k``, ``top_bubble_wide``
   * - SR-4
     - A repeat puts many invalid predecessors with equal scores in the RMQ range, the tree returns an invalid one and the valid older predecessor is never scored.
     - high
     - The range maximum is only a bound. Every anchor's score is the maximum of equation 1 over the whole lookback, and when the bound could beat the window's result the far range is rescanned row by row in a lane of 16 scoring slots. The model scores the lookback exhaustively.
     - ``rmq_small``, ``rmq_large``, ``pea_chain_small``, ``pea_chain_large`` (repeat tiles), ``model_lc`` (hidden predecessor), ``top_rmq_hidden``
   * - SR-5
     - Job A runs on image X, job B names the same image and split, and the host aborts A. The abort clears the half's tag, B's load was skipped, and B waits forever.
     - high
     - An abort clears a half's tag only while that half's prefetch is incomplete, and the tag match is checked again when a job becomes current, loading the image if it fails.
     - ``seq_small_s1`` (abort, then the same image), ``top_abort`` (an abort in each phase, each followed by a job naming the same image)
   * - SR-6
     - One traceback unit walking items in order cannot keep up with 16 rows at 75% utilization.
     - high
     - The specification sets a traceback rate budget: one walker per four rows and an in-order merger taking two CIGAR runs per cycle.
     - ``tbk_large_s1`` (four walkers, two runs per transfer), ``perf_rows``

PE array
--------

The change to one PE array for the three modes was reviewed in the same way, from the requirements and the changed microarchitecture specification (PE array and Row bank port), looking for faults between the array and ``hsl_seq``, ``hsl_spad``, ``hsl_tbk``, ``hsl_rmq`` and ``hsl_flt``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AR-1
     - With ``e2 = 1`` the last pass of score 25 waits in the write bank while the prologue of score 26 reads I2 at score 25, and gets the old ring contents. Edit-distance items meet the same case at every score. At the end of an item the last pass could stay unwritten, or be overwritten by chaining.
     - high
     - No read is issued while the write bank holds a pass of the score it reads. The last pass of a score is written before the next score's lookup, and the last pass of an item before its trailer and its end.
     - ``pea_row_s1`` (job slot 0 has ``e2 = 1``, edit-distance items of small distance), ``pea_row_path_end``, assertion in ``hsl_pea_chk``
   * - AR-2
     - A parallel load of older predecessors into a row overwrites twelve window entries and drops the one shifted in. The loaded values then travel through the later rows, so anchors lose window predecessors and an older anchor can win in a window lane.
     - high
     - The array is never loaded. Older predecessors are scored by the rescan lane's own 16 PEs, which take them from their direct ports.
     - ``pea_chain_small``, ``pea_chain_large`` (every anchor against the model), ``pea_group`` (the lane's direct PEs against equation 1).
   * - AR-3
     - The rows take the array back two cycles after the last anchor, while the chaining control may still need the PEs after the range answer.
     - medium
     - The chaining control marks the last operation of its command that enters the PEs (``chain_pe_last``), and the switch counts from it.
     - ``pea_mode_small``, ``pea_mode_large``
   * - AR-4
     - Stage 1 lists ``dr`` and the low half of ``dq`` only, so a query distance of 65,541 on one vertex would pass the gap test with ``dq = 5``.
     - low
     - The vertex compare, the upper-half test of the query ends with the borrow and the sign tests are listed as private chaining operators, and the stage 1 fields are given.
     - ``pea_chain_small``, ``pea_chain_large``
   * - AR-5
     - With every penalty set to 1 a gap of length L costs L + 1, so query ACGT against path ACT gives 2 instead of the Levenshtein distance 1.
     - low
     - Edit-distance mode uses ``x = 1``, ``o1 = 0``, ``e1 = 1`` and no second gap pair.
     - ``pea_row_s1``, ``pea_mode_small`` (edit-distance items against the Levenshtein distance)
   * - AR-6
     - The chaining interlock held the first compute of a row but not the source-bank load before it. A held chaining operation in stage 0 would then read alignment data as its predecessor.
     - low
     - A row holds its first write of any PE bank until no stage of its PEs holds a chaining operation.
     - ``pea_mode_small``, ``pea_mode_large``, assertion in ``hsl_pea_chk``

Path finder search
------------------

The pipelined search of the path finder, the bubble index of the bin image and the IR overflow of path records were reviewed from the requirements and the changed specification (path finder, algorithms and interface), looking for faults where the heap, the distance table, the arc cache and the record writer meet on one vertex, and at a full heap, k reached and a swap in the middle of a search.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PF-1
     - The chain table overflows at chain 300 of 600 during LC. hsl_flt passes no further chain, the path finder never sees LAST, never raises its done, and the tile hangs.
     - high
     - hsl_flt keeps no chain after an overflow but still closes the chain stream with a LAST entry at the end of linear chaining, as for a tile without chains. The path finder answers the pairs it has and finishes.
     - ``gpf_limits`` (``region_search``: chains after a path-record overflow and the closing entry), ``top_chain_overflow`` (the lower IR half fills within the first half of 160 or 600 chains, with the path finder idle and with a search per pair, and a clean tile follows)
   * - PF-2
     - A search stops on an empty heap while the walk of its 200-vertex path is still reading parent links. The next pair's search allocates nodes 0, 1, 2 and the record gets that search's vertices.
     - medium
     - Every stop (k paths, empty heap, full node store) waits for the walk and the record of a path found before it, and only then is the search done.
     - ``gpf_paths``, ``gpf_limits`` (records checked against the reference) and the assertion that a search is never done while its walk is busy
   * - PF-3
     - A search stops one cycle after an insert was accepted, and the next search clears the heap while that insert still descends. Its key could land below the cleared root.
     - medium
     - The heap is cleared at every stop and again at the next start, and a clear cancels every operation in flight (stage valids, level writes and subtree counts), which the specification now states.
     - ``gpf_heap`` (clear with operations in flight), ``gpf_paths`` (searches stopped on k with inserts in flight, against the reference)
   * - PF-4
     - At a search start the heap is empty and the registered root is a key of the previous search. The search offers an extract the heap refuses and holds back the inserts, so it deadlocks.
     - low
     - An empty heap counts as larger than every key, so the insert queue drains first and no extract is offered on an empty heap.
     - ``gpf_paths`` (every search start), assertion that no extract is offered on an empty heap
   * - PF-5
     - A vertex with 255 out-edges would need a queue of up to 256 entries and 256 comparators to check the root against every queued key.
     - low
     - Batches are admitted one adjacency word (8 entries) at a time, the queue holds one batch, and the next word waits for an empty queue. The queue and the batch are in the memory table.
     - ``gpf_limits`` (a source with 200 out-edges in the heap overflow case)
   * - PF-6
     - The pair result table lists a full record region as a cause of TRUNC, while a record overflow now answers the pair with every field zero.
     - low
     - The cause is removed from the TRUNC row.
     - ``gpf_limits`` (region cases check TRUNC, REC_ADDR, DIST and FIRST_ROW zero after the overflow)

Cases worked and judged not to be faults: the overlap of a pop with the inserts of the pop before it returns the one-at-a-time result (one pop between extract and admission, unique keys, root below every queued key), a stale registered root after an insert is conservative, the distance table and node store need no bypass because the next pop follows the previous settlement, the record writer gets the cache while a second target pop waits, and a swap comes only at the end of a tile.

Exact chaining
--------------

The change of linear chaining to the exact maximum over the lookback, with the range tree as a bound and a rescan of the far range, was reviewed in the same way, from the requirements and the changed algorithm and microarchitecture specifications, looking for a predecessor that could win and is never scored, for the chaining rate, and for hazards between the tree's updates and queries and the rescan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-1
     - The row of position ``i mod 1024`` holds the window anchors ``i-m`` to ``i-1`` in its low lanes and far anchors from 1,024 places back in its upper lanes. Its row maximum restarted at the lane 0 write, so a winning far anchor in the upper lanes was never read.
     - high
     - That row is scanned whenever it holds a far index.
     - ``pea_chain_large`` and ``pea_chain_small`` (tiles of more than 1,024 anchors on one vertex), ``model_lc``
   * - CR-2
     - A colinear chain of long dense anchors (one per base, span 63, small build) passed the span bound at every anchor and rescanned one or two rows each time, about 0.05 anchors per cycle.
     - medium
     - The tree and the row maxima also keep ``f - (r_end << 4)`` and ``f - (q_end << 4)``, and the bound is the least of the three sums, which equals the chain's own score on a colinear chain.
     - ``pea_chain_small`` and ``pea_chain_large`` (dense colinear tile, rate), ``rmq_small``, ``rmq_large``
   * - CR-3
     - The chaining rate rule had been narrowed to generator tiles, with tandem-repeat tiles reported beside the target.
     - medium
     - The rule is the requirement's again: every 2,000-anchor tile. A tile that misses it is listed as a missed target with its figure.
     - ``perf_lc_repeat`` (repeat tile held to the target in a row of its own), ``pea_chain_small`` and ``pea_chain_large`` (repeat tiles, rate reported)
   * - CR-4
     - The specification named anchor result fields for the vertex, ``r_end`` and ``q_end`` that the include files did not define, and still described an anchor state table in ``hsl_rmq``.
     - low
     - The fields are defined in ``rtl/include/hsl_if.vh`` and the state table is part of the far store.
     - ``flt_s1``, ``flt_s2``, ``pea_chain_small``, ``pea_chain_large``

Pass round
----------

The round of four bank slots of a PE row and its registered scratchpad requests were reviewed in the same way, from the requirements and the proposed text of the microarchitecture specification (PE array, Pass schedule), tracing steady and stretched rounds, traceback reads in each slot, the last passes of a score, edit-distance rounds and the end of an item. The reviewers traced the text only. The rules that came out of it are the list in Pass schedule.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - The text wrote a pass only in the write slot of a round, so the second-to-last pass of a score, which moves with the compute of the last pass, had no slot left and was lost or hung the row.
     - high
     - A pass in the write bank is written in the first cycle after its move that no read of a round begun by then uses, within 3 cycles plus the traceback reads from the move on. The RTL already wrote it ahead of any later round.
     - ``pea_row_s1``, ``pea_row_s2``, ``pea_row_steal`` (each fails unless a second-to-last pass of a score of two or three passes runs past the shortest extension, 160 times at seed 1), ``pea_mode_small``, assertion ``a_write_bound`` in ``hsl_pea_chk``, ``pea_row_round`` (directed scores of one, two and three passes with a long run on the second-to-last pass, both modes, every round held to its length)
   * - RR-2
     - The move into the write bank had no condition, so with traceback reads in cycles 3 and 4 a pass could move over the pass still waiting for its write.
     - high
     - A finished pass moves only into an empty write bank, and no pass is computed before the one ahead of it has moved.
     - ``pea_row_steal`` (bursts of up to three traceback reads started in each cycle of the round), assertions ``a_wbuf_free`` and ``a_lane_free``
   * - RR-3
     - The edge at which a run lands was open, so the last diagonals of a pass could miss their runs in the write bank, or the lane bank could have two writers.
     - medium
     - The run is written at the end of the cycle after its compare. In the move cycle the write bank takes the lane bank with the runs of that cycle, and the lane bank takes only the compute.
     - ``pea_row_s1``, ``pea_row_path_end``, assertions ``a_runs_move`` and ``a_move_run`` (the moved M offset of every PE equals the lane value plus its landing run)
   * - RR-4
     - With passed-over slots a word could land in the window of the slot the fixed table gives its cycle, a null shift could come a word late for the load, and absent gap sources could take read data.
     - high
     - Each read carries a registered tag of the windows it fills. Null shifts of a passed-over slot land with the next slot and are read through by the load. An issued slot enables only regions with a word. No landing is steered by the slot counter.
     - ``pea_row_s1``, ``pea_row_steal``, ``pea_mode_small``, assertions ``a_window_shifts`` (once per pass, three times per prologue), ``a_read_lands`` and ``a_load_settled``. A trial fault applied to a copy, in which every window of a slot takes the read data, hangs ``pea_row_s1``. It is not a row of the mutant table.
   * - RR-5
     - The hazard paragraph still wrote the last pass in the cycle after its extension, and the assertion guarded prologue reads on the write bank alone.
     - medium
     - The paragraph is reworded, and the assertions cover the source, lane and write banks for prologue reads, the lookup and the end of an item.
     - assertions ``a_prologue_read``, ``a_look_empty`` and ``a_end_empty``, ``pea_row_s1`` (edit-distance scores of one pass). A trial fault applied to a copy, which starts the lookup while the last pass still waits for its write, fails ``pea_row_s1`` on its scores. It is not a row of the mutant table.
   * - RR-6
     - The start of a round had no cycle that an assertion could check.
     - low
     - The first slot of a round is issued in the cycle after the source bank load, later only by a write that goes first or by traceback reads, and the first prologue round two cycles after the directory write.
     - ``pea_row_s1``, ``pea_row_steal``, assertion ``a_round_follows_load`` of ``hsl_pea_chk``
   * - RR-7
     - The deferred load of the source bank had no cycle, and the s−x rule would be stated twice.
     - low
     - A deferred load takes place in the cycle after the compute of the held pass, with the M word from its window. The rule is stated once, under Loads.
     - ``pea_row_s1``, ``pea_row_steal``, assertion ``a_source_bank_free``, cover points ``c_load_landing`` and ``c_load_deferred``
   * - RR-8
     - Nothing said what the end of an item or an abort does with a pending write, a loaded source bank, queued rounds or runs in flight.
     - medium
     - The write that ends an item clears the banks and the queued round, and a row has no abort of its own. A source bank loaded in that cycle once survived into the next item in the RTL and wrote a stale pass. It was found while building the round and fixed before the round was committed.
     - ``pea_row_s1`` (pass count against the three-slot rows), assertions ``a_write_pending`` and ``a_extend_owned``, ``top_abort_small``
   * - RR-9
     - The rate figures came from a copy with the flop sequence buffer, and the round formula was stated as exact.
     - medium
     - The figures in ``doc/known_issues.rst`` are measured on the committed design, with three extension lanes of four diagonals and the flop sequence buffer. The round length with refills belongs to the change of the sequence buffer and is stated there.
     - ``pea_row_s1``, ``perf_rows_small``. The figures with the RAM sequence buffer and four lanes are not measured yet (``doc/known_issues.rst``).

Sequence buffer
---------------

The change of the row's sequence buffer to one single-port RAM read through two-chunk lane windows, with four extension lanes of three diagonals, was reviewed in the same way, from the requirements and the changed Sequence buffer and Pass schedule subsections of the microarchitecture specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SB-1
     - The word-0 loads of a new item rank below the feeder, which can write a whole item into the freed slot from the take, so the first compares could use the previous item's bases.
     - high
     - Every window side becomes invalid at the take and valid with its load, and a compare waits for both sides of its lane (at most 34 cycles). ``hsl_pea_row_sbuf_chk`` asserts that no compare is served from a side that is not valid.
     - ``pea_sbuf_s1``, ``pea_sbuf_s2``, ``pea_sbuf_vl`` (two 100-base items, then a 2,048-base item written in one burst from the take, with the first pass started at once)
   * - SB-2
     - Compares at the end of a side were not defined. A run that matched up to the end issued one more compare at the side's length, a step with no read was listed that cannot occur, and the cycles of a run could not be predicted.
     - high
     - A run ends with the compare that reaches either side's end, and a diagonal with a null or past-the-end start spends one cycle with no compare or request. The compare cycles of a run are given, the chunk index is 5 bits, and the case of a step with no read is dropped.
     - ``pea_sbuf_s1``, ``pea_sbuf_s2``, ``pea_sbuf_vl`` (identical sides of 0, 1, 16, 63, 64, 112, 113, 127, 128, 129 and 2,048 bases and of 2,048 and 1, exact cycles of every pass without a miss, reads of every pass at most the rule)
   * - SB-3
     - The order of the read port was given twice and incompletely, so no bound on a side's wait could be stated or checked.
     - medium
     - One order: feeder write, item loads, then side requests in round-robin order from lane 0 query, a new miss with no precedence, each read of a jump a request of its own. A request is granted within 39 cycles. ``hsl_pea_row_sbuf_chk`` asserts the grant order and the bound.
     - ``pea_sbuf_s1``, ``pea_sbuf_s2``, ``pea_sbuf_vl`` (feeder bursts during passes)
   * - SB-4
     - The 4-cycle claim left out long runs and traceback reads, and the lane mapping was not given.
     - medium
     - The round length is given as ``max(4, 1 + L) + T`` with the condition for 4 cycles, and lane j takes PEs 3j to 3j + 2 in order.
     - ``pea_sbuf_s1`` (exact lane cycles of every pass without a miss). The row test does not yet check the round formula (``doc/known_issues.rst``).
   * - SB-5
     - The four lanes usually miss together and read the same words, up to four times per boundary crossing, so long items run well below the budget.
     - medium
     - A returning word serves every side of its kind that asks for it, and those sides drop their requests. A downward step and reading ahead are not built, and the remaining stretch is listed in ``doc/known_issues.rst``.
     - ``pea_sbuf_s1``, ``pea_sbuf_s2``, ``pea_sbuf_vl`` (no pass makes more reads than its lanes alone, merged reads counted), ``pea_row_s1`` (cycles between passes)
   * - SB-6
     - A pending side request of an item that ended early could be granted after the next item's loads and put old bases into a new window, and reset values were not given.
     - high
     - At a take every pending request is dropped, and a word granted before it is discarded because the load overwrites every window. Reset leaves no valid window, no request and the pointer at lane 0 query.
     - ``pea_sbuf_s1``, ``pea_sbuf_s2``, ``pea_sbuf_vl`` (a pass dropped in its second cycle before the next take, and a reset while a lane waits for a read, with a take and a feeder write in the first cycle after it)
   * - SB-7
     - An empty side loads a word that was never written, which is unknown in simulation after reset.
     - low
     - Bases at or past a side's end are masked before the run is formed. ``hsl_pea_row_ext_chk`` asserts that no extended offset is unknown.
     - ``pea_sbuf_s1`` and ``pea_sbuf_s2`` (first item after reset with an empty path side, then one with an empty query side, in the four-state simulator)

Row placement and traceback dispatch
------------------------------------

The change that lets a bubble path run off its block, hands a row's alignment end to any free walker and reads the path records of edit-distance items ahead was reviewed in the same way, from the requirements and the changed specification (microarchitecture: Rows and items, Edit-distance items, Traceback; algorithms: Bubble table, Traceback rate, Three-path bubble; interface: Bubble entry). The review looked for faults where a path placed off its block, the feeder's multicast, the traceback dispatch and the merger's item order meet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RP-1
     - The multicast group was not defined. Paths reach their rows a few cycles apart, so a row that joined a query feed already under way would keep the previous item's bases in the words written before it joined, and its edit distance would be wrong with no flag.
     - high
     - The group is fixed when the feeder issues the query feed: every row with an item placed and not yet fed with the same query range, job slot, parity and fill slot. A row placed later gets its own full feed. The scheduler already latched the group this way, so the RTL is unchanged.
     - ``seq_small_s1``, ``seq_small_s2``, ``seq_large_s1`` (every base of both sides of every item is compared with host memory in the slot the row reads when it takes the item, and the test fails without a multicast write)
   * - RP-2
     - An item placed in the second slot of a busy row waits for that row even when other rows turn idle: the second wave of a 32-path bubble behind one long allele, or sequential items behind S1 and S2 in the small build's three-path case.
     - medium
     - An idle row with no path queued takes over an item waiting in the second slot of a busy row when no feed of that item is in flight, after the shared queue and the waiting paths. The row table entry moves and the new row gets its own feed.
     - ``seq_small_s1``, ``seq_large_s1`` (count of paths run off their block row, and the slot contents of every taken item), ``perf_rows_large``, ``perf_rows_small``
   * - RP-3
     - The three-path walkthrough said that S1 and S2 finish first and that the sequential items go to rows 0 and 1. The read follows S3, so S3 has the smallest edit distance and finishes first, and idle rows take the sequential items.
     - medium
     - The walkthrough checks that the paths start on rows 0 to 2 and derives the rows of the sequential items from the placement rules and the build.
     - ``top_three_path_large``, ``top_three_path_small`` (records against the model; the row probes belong to the walkthrough checks of the testbench)
   * - RP-4
     - On tiles dense in SNP bubbles the read-ahead cannot keep R rows busy, because the record chase takes at least three cycles per record on port 6 and a short edit-distance item runs only 30 to 40 cycles.
     - medium
     - The request for the next record leaves in the cycle its predecessor's data returns, so a record takes two cycles. Reading the record chains of several pairs at once was not built, because items must leave in rank order for the block rows. The remaining limit is measured, not fixed.
     - ``flt_s1``, ``flt_stress_s4`` (items and bridges against the model), ``perf_rows_large`` (edit-distance mode utilization reported alone)
   * - RP-5
     - A first row of R or more (an image laid out for the large build run on the small one) named a row that does not exist under the incremental rule, and EDIT would wait for ever.
     - medium
     - The first row is taken modulo R, its low log2 R bits, in the interface and microarchitecture specifications. The scheduler already kept only those bits of the sum.
     - ``seq_small_s1``, ``seq_small_s2`` (bubble first rows drawn from 0 to 15 on four rows)
   * - RP-6
     - The text said the filter picks the bridge from the ID, pair field and rank alone, which hold no path distance, so the bridge rule could not be applied.
     - low
     - The filter reads the path distance from the record that the pair field names. The RTL already did.
     - ``flt_s1``, ``top_three_path_large``
   * - RP-7
     - Found by ``perf_rows_small`` on the first RTL, not by the review. An idle row took over alignment item 7 from the second slot of a busy row after it had ended item 9, so its ends reached traceback as 9 then 7. With one walker the merger waited for item 7 behind item 9 in that row's end queue, and the tile hung.
     - high
     - Only edit-distance items are taken over from a second slot. Alignment items keep their row, so every row's ends stay in item order, which the dispatch rule and its deadlock argument need.
     - ``perf_rows_small``, ``top_many_items_small``, ``top_mode_mix_small``

Cases worked and judged not to be faults: any-walker dispatch with three walkers holding later items while the expected item still runs (the fourth walker is kept for it), two walkers on one row (a row is held from dispatch through the cycle of its free, so the next walker finds the updated tail), two rows ending in one cycle, an abort or RELEASE while paths run off their block (edit-distance items are never traced and an EDIT runs to its end), a zero-length allele, a wave wider than R, result arrival in any order (the bridge order ends on the unique rank), and two results of one pair back to back (the result updates are serialized). The 16-to-1 select of the read words of every walker is a timing risk that needs synthesis to show.

Chain intake
------------

The change that lets the path finder take its chains from the chain table at its own pace, and the rule for a full record area, were reviewed in the same way, from the requirements and the changed specifications (microarchitecture: Path finder and IR half layout, path finder: Normal operation and Path records, interface: IR half overflow, algorithms: Recurrence). The reviewer looked for faults where the chain table, the pair list, the path finder's reads and the IR overflow rules meet: a full lower half while the path finder lags, an abort or IR overflow with chains not yet taken, the last chain and a tile with no kept chain.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CQ-1
     - An unmapped tile whose links fill its lower half (large build, I = 1, T = 4,096, no chain above the minimum score). If its record were assembled from the end of the chain table, the two header words would land in the next logical bank, over another tile's links or query bases.
     - high
     - A record with no body (an unmapped tile and every header-only record) is assembled at ``IR_BASE``, as the design already did. The specification now says so.
     - ``flt_s1``, ``flt_s2`` (``unmapped_full``: an unmapped tile whose links reach past the top of the lower half, and a testbench check that every port 6 write stays in the IR half of its tile)
   * - CQ-2
     - The interface table gave IR_OVERFLOW for a tile that keeps no chain but whose links alone pass the lower half, while the microarchitecture gave an UNMAPPED record with status OK.
     - medium
     - A tile that keeps no chain makes no room test and is unmapped whatever its anchor count. Both specifications state it, and both overflow rows of the interface table apply only to a tile that keeps a chain.
     - ``flt_s1``, ``flt_s2`` (``unmapped_full``, UNMAPPED record with status OK)
   * - CQ-3
     - The path finder answers LC once its last pair result is handed over, before that pair's word is written, so EDIT could read a pair word that is still queued.
     - medium
     - ``hsl_flt`` starts its EDIT reads only once every pair result taken has its word write granted and none is on offer, as the design already did. The specification states it, and ``hsl_flt_chk`` asserts it (``a_edit_after_pair_writes``).
     - ``flt_s1``, ``flt_s2``, ``flt_stress_s4``, ``flt_small_s6`` and the top-level tests (assertion), ``flt_s1`` (a path finder model that starts only after the filter's LC done and hands over its last pair result after it)
   * - CQ-4
     - The capacity bound admits tiles whose links alone pass the lower half, which then run all of LC and end with IR_OVERFLOW at the first kept chain.
     - low
     - None. The capacity bound is equation 6 of the reference paper as pinned in the algorithm specification, and the outcome of such a tile is defined (IR_OVERFLOW with a kept chain, UNMAPPED without).
     - ``top_ir_overflow_small`` (tiles that end IR_OVERFLOW at run time)
   * - CQ-5
     - A chain kept and a pair word written in one cycle pass the room test with the same counts and land on one word, so the path finder could read a pair word as a chain.
     - low
     - A chain kept in a cycle counts against a pair result taken in the same cycle, which then finds no room. ``hsl_flt_chk`` asserts that the chain table and the pair list never name one word (``a_tables_apart``). The fault was also present before the change.
     - ``flt_s1``, ``flt_s2``, ``flt_stress_s4``, ``flt_small_s6`` and the top-level tests (assertion), ``flt_s1`` and ``top_chain_overflow`` (overflow of the lower half). No test places a chain and a pair result in the same cycle at one word short of full on purpose.

Cases worked and judged not to be faults: a tile overflows exactly when its links, chains and pairs pass the lower half, whatever the path finder's lag, and only which table finds no room first changes. With a full lower half and a lagging path finder, a later pair fails and the path finder reads each counted chain and answers its pairs at once, so LC ends. An abort with chains not yet taken waits for their searches, as LC did before the change, and each search is bounded by its node store. A last chain whose closing comes after its pairs waits with the count unchanged, and closed never precedes the last count. A tile with no kept chain closes with a count of 0 and ends with no chain read. A chain is read no earlier than the cycle after its write grant, when the bank holds it. The rescan bound of 68 and 77 cycles follows from at most 53 and 62 rows.

Alignment item walk
-------------------

The change of the alignment item walk to an anchor stack with an item buffer was reviewed in the same way, from the requirements and the changed specification (microarchitecture: Execute operations, Rows and items, Alignment items, IR half layout), looking for faults at a release in the middle of ALIGN, in chains longer than the stack, in links that share a word and in the order of the walk's accesses on port 6.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AW-1
     - A tile is aborted while items are in the walk's pipeline and buffer. If the filter answered RELEASE before those items left it, ``hsl_seq`` could find its scheduler empty in a gap, release ``hsl_tbk`` early, and a late item of the tile would be merged as an item of the next tile. The Overflow and release steps still described a two-entry buffer.
     - high
     - A released tile makes no further item, and ``hsl_flt`` answers ALIGN and then RELEASE only once its item pipeline and four-entry buffer have handed every item to the scheduler, as the design does. ``hsl_tbk`` answers ALIGN as it takes it, so it never waits for an item that is not made. Step 1 of Overflow and release now says the same.
     - ``top_abort_large``, ``top_abort_small``, ``top_reset_phases_large``, ``top_reset_phases_small`` (aborts in every phase of a tile, later records against the model), ``hsl_flt_align_items_chk`` (``a_release_stops``). No test fills the buffer and holds the scheduler back at the abort on purpose.
   * - AW-2
     - A chain of more than 64 anchors whose links share a word. If the reversal took a link from a kept or stale copy of a word it had just written, a link would be reversed twice and the forward walk would turn back.
     - medium
     - The reversal takes no link from the kept word, which is dropped before it. It reads each link word afresh and asks for the next read only after the write before it is granted, and port 6 serves the walk's accesses in order. The specification now says so.
     - ``top_align_stack_large``, ``top_align_stack_small`` (chains of 64, 65, 63, 3 and 123 anchors on the best graph chain, records against the model). That test is not yet in this branch. It passed once on this branch's RTL, with two chains taken by the reversal and the stack full once.
   * - AW-3
     - An item longer than 4,095 bases on a side (a bridge over a 5,000-base allele) has its lengths saturated to the 12-bit item fields, so the I or D run of the overflowed item and its penalty are short.
     - medium
     - The item and alignment end carry both sides in 20 bits, as long as a graph distance, without saturation. A row keeps the low 12 bits for its own logic, which never computes an item with a side over 2,048 bases, and passes the whole lengths in its end. The traceback runs of an overflowed item keep their full length, and the item penalty field has 32 bits, so ``gap(q_len) + gap(p_len)`` is never cut.
     - ``top_long_bridge_large``, ``top_long_bridge_small`` (bridges of 4,095, 4,096 and 5,400 bases, records against the model), ``tbk_*`` (overflowed items with query sides of up to 70,000 bases). No test runs a path side over 65,535 bases.
   * - AW-4
     - The kept link word survives into the next ALIGN. A later tile of the same IR half, whose LC rewrote that word, would take its links from the old tile's copy.
     - medium
     - The kept word lives only within one ALIGN. It is dropped when ALIGN starts and before a reversal, as the design does. The specification now says so.
     - ``perf_rows_large``, ``perf_rows_small``, ``top_many_items_small`` (several tiles in both IR halves, records against the model). No test puts a tile's first end anchor in the word of an earlier tile's last link read on purpose.
   * - AW-5
     - A tile with no kept chain has no item, so no TILE_END run comes and ALIGN would wait for the run collector for ever.
     - medium
     - A tile with no kept chain has no item and ``hsl_flt`` answers its ALIGN at once, as the design already did. The specification now says so.
     - ``flt_s1``, ``flt_s2`` (unmapped tiles), ``top_smoke_large``, ``top_smoke_small``
   * - AW-6
     - The text gave at most six items in the pipeline and the buffer, while the entry rule allows at most four.
     - low
     - The text now gives four. ``hsl_flt_align_items_chk`` asserts the bound (``a_buffer_bound``) and that the buffer never refuses an item (``a_buffer_room``).
     - every test with the filter (assertions)
   * - AW-7
     - The walk reads a chain word whose successor and on-best write is still queued, and follows a stale successor slot.
     - low
     - The walk uses the same port 6 client as the back-pointer walk and starts after it, and port 6 serves one client's accesses in order, so every such write is done before the walk's read. The specification now says so.
     - ``flt_s1``, ``flt_s2``, ``flt_stress_s4`` (records of several chains against the model)

Cases worked and judged not to be faults: chains of 1, 63 and 64 anchors fit the stack, and a 65-anchor chain falls back before any of its items is made, so IDs stay in order. One item per cycle is sustained through the two stages and the buffer, and the buffer cannot overflow. Items leave in ID order, each chain's items, then its bridge, then the next chain's. Links left reversed after a fallback are not read again in the tile, and a reversal cut short by a release or reset is harmless because the tile gets no record and its IR half is rewritten by the next LC. The fallback reads up to 64 links before it starts, which is slow but correct.

Edit-distance item supply
-------------------------

The change that reads edit-distance pairs in passes by query gap class and folds their results in a pair table inside the filter was reviewed in the same way, from the requirements and the changed specification (microarchitecture: Edit-distance items, IR half layout). The reviewer looked for faults in the reader's rate against short items, the use of the filter's port, the order of the passes, a tile that ends with IR_OVERFLOW, the bridge order and results that arrive out of order.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - ES-1
     - The reader cannot feed 16 rows on items of 30 cycles. A record takes three cycles and a taken pair word three, so a pair of two paths costs nine cycles for two items (6.7 rows busy at most), and every pass reads every pair word again.
     - high
     - Not fixed. The specification now gives these costs. On the two tiles measured the reader was not the limit: on ``perf_rows_large`` the loss was a tail of long items taken last, which the passes removed, and on the short-bubble tile the scheduler refused an offered item in 5,627 of 9,520 edit-distance cycles. Links between the pair words of one class were built, walked from the last pair of a class to the first, and taken out again: they changed the order of the 23 long items of ``perf_rows_large``, seven of which again waited in second slots behind long items, and edit-distance utilization fell from 94.3% to 73.3%. Item fields handed over by the path finder as it writes each record are listed in the known issues.
     - ``flt_edit_rate`` (the reader's rate with an always-ready scheduler against these costs), ``perf_rows_large`` (edit-distance utilization and the filter's item stream printed)
   * - ES-7
     - Found by ``top_three_path`` on the first RTL, not by the review. With passes by gap class alone, the walkthrough's bubble (query gap 50, class 3) was read after searched pairs of class 2, so its block rows were busy when its paths arrived and S1 and S2 ran on rows 14 and 15.
     - medium
     - Seven passes: every pair of class 0, then listed bubbles of classes 1 to 3, then searched pairs of classes 1 to 3. Edit-distance mode on ``perf_rows_large`` fell from 94.3% to 87.3%, still above the target.
     - ``top_three_path_large``, ``top_three_path_small``, ``perf_rows_large``, ``flt_s1`` (item order of the seven passes against the testbench's own order)
   * - ES-2
     - The port cannot carry 0.40 items per cycle: each item costs a record read by the reader and another by the fold, and each pair a pair word read per pass and two accesses of the pair writer.
     - high
     - Partly fixed. The fold keeps the path distance and record address of every item in flight in a path table of 64 entries, and the item's pair field names its entry, so a result needs no port access. An item now costs one record read and a pair a pair word read per pass and two accesses of the pair writer. The port held an access in 3% of the edit-distance cycles of ``perf_rows_large`` before this fix and in 20% of those of the short-bubble tile, so it was not the limit there.
     - ``flt_edit_port_s3`` and ``flt_edit_rate`` (accesses per item and per pair counted at the filter's buffer port), ``perf_rows_large`` (accesses and held cycles of clients 5 and 11 printed), ``flt_s1``, ``flt_stress_s4`` (bridges against the model), ``hsl_flt_edit_fold_chk`` (``a_result_path``)
   * - ES-3
     - The gap class is not the run time. An indel bubble with a 20-base query gap and a 108-base allele runs at least 2,820 cycles, is read in the last pass and leaves 15 rows idle at the end of the step.
     - medium
     - Not fixed. The specification says that the gap is a proxy, and the known issues list the case. Keying the class on the longest path distance of the pair as well needs that distance in the path finder's pair result.
     - ``perf_rows_sweep_large_s1`` to ``_s12`` (``make test-long``), which print the figure that any order and orders by other keys would reach on each tile. The miss is listed in the known issues.
   * - ES-4
     - The text said that a tile ending with IR_OVERFLOW has an empty mask, but pair words of several paths written before the overflow set their class bits.
     - medium
     - ``hsl_flt`` hands the reader an empty mask for such a tile whatever was written, as the RTL already gated it. The specification says so, and ``hsl_flt_overflow_chk`` asserts that no edit-distance item is offered while the tile's overflow is set.
     - ``top_overflow_after_bubbles_small`` and ``top_overflow_after_bubbles_large`` (bubbles before a pair list and before a path record overflow, no edit-distance item taken), ``flt_edit_port_s3`` (no EDIT access), ``flt_s1``, ``flt_s2``, ``flt_stress_s4``, ``top_ir_overflow_small`` (assertion)
   * - ES-5
     - The restated bridge order compared the edit distances of two overflowed results, which the algorithm specification does not.
     - low
     - The specification cites the algorithm's order and says that two overflowed results compare by path distance and rank. The fold already did.
     - ``flt_s1``, ``flt_stress_s4`` (overflowed results carry a random distance of 0 to 3, and every bridge is checked against the model)
   * - ES-6
     - The clients of the filter's port and its arbitration were not stated, so the best-case costs had no bound.
     - low
     - The specification lists the EDIT clients (5 and 11), one request per client at a time, and the least recently served arbiter, which bounds a wait to one access of each other client.
     - ``flt_port_s1`` and ``flt_port_three_s2`` (grant order against a least-recently-served reference), ``hsl_flt_chk`` (grant and hold assertions) in every filter and top-level test, ``make formal`` (``arb_age_wait``)

The path table of ES-2 and the seven passes of ES-7 came after the review and were not reviewed again.

Cases worked and judged not to be faults: a bubble of 32 paths takes one entry, more than 16 pairs in flight stop the reader while results free entries, a pair with one path gets no entry, a zero-length allele is an item with an empty path side, gaps of exactly 64, 256 and 1,024 fall in classes 2, 1 and 0, a tile of one class takes one pass, IR overflow cannot start during EDIT, an abort lets EDIT run to its end, results in any order give the same bridge, no item can name a pair without an entry, and the pair writer and the reader may meet on one pair word because the reader uses no bridge field.

Take-over priority
------------------

A proposed change that let a waiting edit-distance item take an idle row ahead of the shared queue, with a second feed for an item taken over after its feeds, was reviewed in the same way, from the requirements and the changed specification (microarchitecture: Rows and items). The change measured no better on the row figures and was withdrawn before the review ended (``doc/known_issues.rst``), so the placement rule is the one reviewed under Row placement and traceback dispatch. The findings that also apply to that rule are answered for it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - ST-1
     - An item in a second slot is presented to its row and taken over in the cycle in which the row takes it, so it runs on two rows and its pair completes without another path.
     - high
     - No change needed. A second-slot item is taken over only while its row shows not ready and has no registered offer, and the hand-over pick clears the placement in the same cycle, so a presented item is never taken over or withdrawn.
     - ``hsl_seq_sched_chk`` (``a_offer_hold``, ``a_one_offer``) and the record scoreboard in every top-level test, ``seq_large_s1``
   * - ST-2
     - A take-over frees the old row's second slot, and alternating fills would give the next placement the slot that the running item uses.
     - medium
     - No change needed. A row's fill slot changes only when the row takes an item, so a placement after a take-over gets the slot its moved item had, and the moved item gets the new row's fill slot. The specification now says so (Rows and items).
     - ``seq_large_s1`` and ``seq_small_s1`` (the testbench keeps every row's slot contents and checks both sides at each take, with 67 and 141 paths off their block row), ``perf_rows_large`` (69 second-slot take-overs, every record equal to the model)
   * - ST-3
     - A fed item is taken over and a new item is fed into the freed slot while the row runs one long item, so the feeder writes two items between two takes and the 39-cycle side grant bound of review finding SB-3 can be passed.
     - medium
     - Not fixed. The rule takes a fed item over only while the shared queue is empty, so the second feed needs a new item to arrive during the running item. The bound is asserted and was not passed in the runs, and the case is listed in ``doc/known_issues.rst``.
     - ``hsl_pea_row_sbuf_chk`` (side grant bound) in every top-level test, ``perf_rows_large`` (69 second-slot take-overs)
   * - ST-4
     - A second feed of a taken-over item costs both feeder lanes and can leave the old row idle for a feed time.
     - medium
     - Withdrawn with the change. Measured as 737 more path feeds in ``perf_rows_large``.
     - ``perf_rows_large``
   * - ST-5
     - The shared queue's placement in the cycle of a take-over was not defined against the other two rules.
     - low
     - Withdrawn with the change.
     - none
   * - ST-6
     - The reason given for the priority (waiting items are older than the shared queue's) is false, and the priority can leave a long shared item at the end of the step.
     - low
     - Withdrawn with the change. Measured in ``perf_rows_large`` as a longer second tile (41,428 to 46,641 edit-distance cycles).
     - ``perf_rows_large``
   * - ST-7
     - An item taken over between its query and path feeds leaves its path feed aimed at the old slot, which a new item then takes.
     - medium
     - No change needed. A feed is formed from the row table when it is issued, a take-over needs no feed of the item in flight or starting, and it clears the old row's feed requests. The specification now says so (Rows and items).
     - ``seq_large_s1`` and ``seq_small_s1`` (slot contents at each take), ``perf_rows_large`` (69 second-slot take-overs, every record equal to the model)

Pipelined buffer access and scratchpad slices
---------------------------------------------

The layout revisions were reviewed in two steps. The plan's own review gave findings LR-1 to LR-5 (listed with the changes they concern below and under Walked-run store and path feeds). The pipelined access to the global buffer and the per-row scratchpad slices with their registered traceback network were then reviewed by a reviewer who had not seen the RTL, from the requirements and the changed specification (microarchitecture: Global buffer addressing and Buffer access pipeline, Mode switch, Path finder, Traceback with Row bank port). The cases worked were a read after a write across the new registers, two ports on one bank, a walker read of a row that is writing, an abort or early tile end with reads in the pipeline, the mode switch with reads in flight, the path finder's dependent steps and a reset in mid-traffic.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LR-3
     - With queued buffer ports, a write accepted into one port's queue can be overtaken by another port's read of the same word (a record header read by the write-source port before the filter's header write reaches the bank), so stale data is written to memory.
     - data corruption
     - Request and grant are kept, and every port reaches every bank through the same four stages, so a write is seen by every read granted after it. Hand-overs wait for the grant of the last write (Buffer access pipeline, hand-over table).
     - ``glb_s1`` and ``glb_small_s2`` (24 hand-overs each way behind five ports on the same bank: a read granted in the cycle after the write's grant returns the new word, one granted in the cycle before returns the old), ``hsl_glb_chk`` (a shadow of every bank, every read checked against it at its grant) in every unit and top-level test, ``dma_all_s1`` (a fill's done after the grant of its last write), ``top_ir_one_bank_small`` and ``top_ir_one_bank_large`` (IR halves of one bank, filter writes and feeder path reads that waited for the bank, every record and completion against the model). Path record writes waited for their bank only in the large build (8 of 3,081), because the path finder writes them during LC, when only the filter shares the bank.
   * - LR-4
     - The path finder's settle is a dependent step, so each arc-cache miss and bubble-index read pays the whole new latency and the search slows below its pace of one extract-min per 9 cycles.
     - missed target
     - The path finder prefetches the lists of its next pops into the arc cache. A new vertex at the heap's root or level 1 is probed for its entry word, the entry is read back and its first two edge words are probed, and a pair's bubble index word is probed during its gap rule. Prefetch fills rank after demand fills, and a demand miss on a word being prefetched waits for it (path finder: Adjacency prefetch).
     - ``gpf_rates`` (8.41 cycles per extract-min, fails above 9), ``gpf_heap`` (2- and 3-cycle intervals), ``hsl_gpf_cache_chk`` (prefetch hold, return and array assertions) in every path finder test
   * - LR-5
     - The revision dropped the whole small build's layout, which the requirements ask for, and unit-by-unit runs see only SDC budgets for the new registered wires between units.
     - requirement missed
     - The small build stays laid out whole, and because a flat run of about 930,000 cells did not finish in the time a run may take, it is laid out hierarchically: ``make pnr-blocks PNR_ONLY=top_blocks_small`` hardens its ten units and the chaining control and PE rows of ``hsl_pea`` as blocks from the same config and SDC, then places and routes them at the top with the row controllers flat, so the registered wires between units are routed and timed (synthesis specification, Layout). The run has not been made, and the miss is listed in the known issues.
     - ``make pnr-blocks PNR_ONLY=top_blocks_small``, not yet run. The block flow itself was exercised by ``spad_large`` with its 16 slices as blocks.
   * - PB-1
     - The walker's step costs were stated for reads that return two cycles after the address is formed. With the new network a gap step takes 9 cycles and an M step 13 or 14 if its reads are not overlapped, and nothing shows that traceback still keeps R rows at 75% busy.
     - missed target
     - The walker issues the reads of a step in consecutive cycles and folds the M candidates into a running maximum as they return, so a step pays the latency once. The pick that ends a step starts the next one without a separate step cycle, and the end cell is read in the cycle the trailer returns. An M step takes 12 or 13 cycles, a gap step 8 and the start of an item 12, which ``a_step_cycles`` and ``a_start_cycles`` of ``hsl_tbk_walk_chk`` assert.
     - ``perf_rows_small``: whole 85.5%, alignment mode 90.5%, edit distance 85.1%, so the target holds on the small build, which has one walker for its four rows. Against the RTL before the change the alignment mode of its two tiles grew from 8,599 to 10,309 cycles and the traceback wait from 12,807 to 19,289 row-cycles. ``perf_rows_large``, a known failure, gave 61.0% in alignment mode (65.0% before) with a traceback wait of 73,288 row-cycles, on the RTL before the end cell read was moved and with the buffer, path finder and feeder changes of the same revision.
   * - PB-2
     - A filter client holds ``req`` during the cycle of its bank grant. If the filter's request register reloads on the grant and the arbiter picks the same client again, the client gets two grants, and a chain write counts one word too many.
     - data corruption
     - No change needed. The filter's arbiter masks the client whose request the register holds while the register's request is up, which includes the grant cycle (``hsl_flt_port``), so the register reloads on the grant with another client or nothing. The text of Buffer access pipeline was read against the RTL for this.
     - ``a_glb_grant_once`` of ``hsl_flt_chk`` in the ``flt_*`` rows and every top-level test. With the mask removed, ``flt_s1`` fails on it and on the chain table check., ``flt_port_s1`` and ``flt_port_three_s2`` (the register's client left out of the pick up to its grant, every grant against a least-recently-served reference)
   * - PB-3
     - If ``flt_gpf_chain_closed`` rose in the cycle of the last chain's grant, the path finder would see a count of 0 with closed high and take the tile as having no chain.
     - data corruption
     - No change needed. The count takes a word in the cycle after its grant, and closed rises a cycle later, once the write queue is empty (``hsl_flt_lc``).
     - ``a_chain_closed_after_count`` of ``hsl_flt_chk`` in the ``flt_*`` rows and every top-level test
   * - PB-4
     - Two ports that first request one bank in the same cycle have equal ages, and the text did not say which is granted, while the grant order decides whether a read sees a write.
     - unclear rule
     - The specification states that each bank arbiter keeps a total order of its ports by the time since each was last served, starting in port order at reset, so requests never tie (``hsl_arb_age``).
     - ``make formal`` (``arb_age_wait``, ``glb_grant``), ``glb_*`` unit rows with ``hsl_glb_chk``
   * - PB-5
     - A client that is aborted while its request waits for a busy bank has no granted read in flight, but its request is still granted and its word returns after the next tile's first read, which the client then takes for its own.
     - data corruption
     - The specification counts a read as in flight from its request, not its grant, because a port keeps ``req`` until ``gnt``. No client withdraws a request before its grant, and each port's clients tag every read with its owner at the grant (``hsl_flt_port``, ``hsl_gpf_port``, the feeder lanes, the write source of ``hsl_dma`` and the anchor queue), so a late word goes to the read that asked for it and is dropped there if its client has stopped.
     - ``top_abort_*``, ``top_abort_late_*`` and ``top_reset_phases_*`` (aborts and resets in every phase), ``flt_port_s1``, ``hsl_glb_chk`` and ``hsl_gpf_chk`` (every word returned to its read)
   * - PB-6
     - A walker with reads in flight at RELEASE is handed a queued end, reads its trailer for the word count, and takes a stale word first, so the ring tail moves by a wrong count.
     - data corruption
     - The specification states that a walker counts its reads in flight, is idle only when none are left, and drops the words of an abandoned walk before it reads the next trailer. The walker never abandons a walk. One that holds an item at RELEASE finishes it, every read of a step returns before the pick, and the trailer and end-cell reads are waited for, so the walker reaches idle with no read in flight.
     - ``tbk_*`` unit rows and ``top_abort_small`` (RELEASE during ALIGN), with ``a_idle_no_reads`` and ``a_data_taken`` of ``hsl_tbk_walk_chk``
   * - PB-7
     - A chain or pair result that finds no room raises overflow, but the text did not say whether the path finder then stops waiting for a count that will not grow.
     - hang
     - No change needed. Closed depends only on the end of the array's chain stream and on the grants of the kept chains, which an overflow does not stop, and after an overflow the path finder answers every later pair at once and is done once closed is high (microarchitecture specification, Path finder).
     - ``gpf_*`` unit rows (filter overflow in the middle of a search), ``top_chain_overflow``, ``top_ir_overflow_small``
   * - PB-8
     - A write granted just before reset may never reach its bank, the checker's copy then disagrees with the bank, and the text said nothing of the contents after reset.
     - unclear rule
     - The specification states that reset clears every stage's valid bit, that the contents are undefined after reset and nothing reads an area before writing it, and that the checker marks its copy unknown at reset.
     - ``glb_s1`` and ``glb_small_s2`` (a reset under traffic on all seven ports and traffic from the first cycle after each reset, checked by the testbench and by ``hsl_glb_chk``)
   * - PB-9
     - With four cycles of read latency, the first anchor of chaining mode can issue no earlier than seven cycles after the array's last row operation, so the 3-cycle mode switch is missed unless the anchor stream reads ahead.
     - missed target
     - Not fixed. The switch is measured from the array's last old-mode issue to the array's first new-mode command, as the specification states, and holds 3 cycles. The first anchor of the new LC issues ``HSL_GLB_RD_LAT`` + 2 cycles after the command is taken, because the anchor stream starts its reads only then. Reading the first anchor words ahead of the command would remove the wait and is listed in the known issues.
     - ``perf_mode_large`` and ``perf_mode_small`` (3 cycles at every switch), listed in ``doc/known_issues.rst``
   * - PB-10
     - The row's request that meets a traceback read was said to get no grant, but no signal or retry was named, and a row going ahead would lose its pass write.
     - unclear rule
     - The specification names ``spad_pea_gnt``, low in that cycle, and says that the row holds and repeats its request, so its round slips by one cycle as before.
     - ``spad_s1`` and ``spad_eight_s2`` (refused requests held and checked against the reference model), ``tbk_*`` unit rows (real rows against the walkers), with ``a_traceback_first`` and ``a_row_served`` of ``hsl_spad_chk``
   * - PB-11
     - The anchor stream's stall cause still spoke of a read not yet granted, and queue sizes left out the wait for a bank.
     - minor
     - Queues are sized for the latency plus at most six grants of waiting (Buffer access pipeline). The anchor queue holds ``HSL_GLB_RD_LAT`` + 7 words and the write source's prefetch ``HSL_GLB_RD_LAT`` + 10, and the pace of the anchor stream names the first word of a tile and a wait beyond the queue as its only buffer stalls (Path finder).
     - ``perf_lc_large`` and ``perf_lc_small`` (1.000 anchors per cycle on every generator tile), ``dma_all_s1`` (1.000 write beats per cycle)

Cases worked and judged not to be faults: a write granted in cycle t and a read of any port granted in t+1 or later, a read granted before a write of the same word, a hand-over signalled on the write's grant (a read of that bank cannot be granted in the same cycle), two ports on one bank in consecutive cycles and the six-grant bound, a walker's free against the row's next allocation, a walker read against a row's writes (the walker reads ended items only), the chain count on port 6, the path finder's signals after LC, the switch from chaining to alignment (no buffer read in the path), and an abort of a client whose reads are already granted.

Walked-run store and path feeds
-------------------------------

The path feed change (microarchitecture: Rows and items, Edit-distance items, Feeder, Feed rate) answers finding LR-1 of the plan's own review. Finding LR-2 of the plan's review of the layout revisions concerns the walked-run store of traceback (microarchitecture specification, Item order and Walked-run store).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LR-1
     - On the short-bubble tile of ``perf_rows_short_large`` edit-distance mode stays at 25.1%. The feeder's path lane takes 15.2 cycles per feed (record 2.0, entry 2.1, data 8.2, flush 2.0), while items of 63 cycles on 16 rows need a path feed every 5.3 cycles for 75%, and fewer on shorter items. One feed per path that chases its record in dependent reads cannot reach that, and at four cycles of read latency it would be slower still.
     - missed target
     - Each path lane fetches the first entry word of the next feed while it walks the current one, walks one buffer word per cycle, and keeps the last four topology words it read, so the shared words of a bubble's paths are read once per lane and every row's path is formed from them at its own offsets. The record header is no longer read, because the item's path length ends the walk. Two path lanes share port 5, so the buffer keeps seven requesters. The specification states the rate each build needs and the rate the feeder must reach (Feed rate), and what idle means for a bubble path (Rows and items).
     - ``seq_feed_rate`` (2.75 cycles per path feed against 3.0, every base checked), ``seq_feed_small``, ``seq_*``, ``top_bubble_wide_*`` (off-block check at the placement cycle), ``perf_rows_short_large`` (edit-distance mode from 18.2% to 38.2% at the same buffer latency, now held by the filter's item supply)
   * - LR-2
     - A full store hangs traceback unless two rules hold together. With only a store room kept back, every walker can hold a later item that waits for room while the merger's item ends with no walker free. With only a walker kept back, the merger's next item can sit in a walker that waits for room that only the merger frees.
     - hang
     - Both rules are in the specification and the RTL. One walker is kept for the lowest item not yet walked, and the merger takes its next item straight from the walker that holds it when the store holds none of it (microarchitecture specification, Item order and Walked-run store).
     - ``tbk_store_s1``, ``tbk_store_s2`` and ``tbk_store_vl`` (store full of items and of pages behind a held item, RELEASE with the store full), ``tbk_store_progress`` (bounded progress at 2 walkers and 3 rows), ``a_merge_progress`` (``hsl_tbk_store_chk``) in every test that instances ``hsl_tbk``

Review of the walked-run store and the path feeds
-------------------------------------------------

The walked-run store and the pipelined path lanes were reviewed by a reviewer who had not seen the RTL, from the requirements and the changed specification (microarchitecture: Rows and items, Edit-distance items, Feeder, Feed rate, Traceback with Item order, Walk, Walked-run store, Overflow and release). The cases worked were a full store behind the slowest item, an item that becomes the expected one while it is written, a release with items in the store and in walkers, the 128-item window, the tile's last item from the store, back-to-back short bubbles, a bubble wider than R, a zero-length allele, a path off its block, the word stores across a topology change, a release with feeds issued and the feed rate against the rows' need.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RS-1
     - RELEASE is taken while a walker is in the middle of a walk. Its stack is emptied, but if the walk goes on, pushes runs and offers entries to a store that takes no write until the next ALIGN, the walker never turns idle and RELEASE is never answered.
     - hang
     - No change needed. A walk that was dispatched before RELEASE runs to its end, which its item's length bounds, and frees its words. Under RELEASE the walker's stack and the store drain every entry they are offered instead of holding it (``discard``), so the walker turns idle and RELEASE is answered. The case was read in the RTL.
     - ``tbk_store_s1`` and ``tbk_store_s2`` (RELEASE with the store full and walkers busy), ``top_abort_*`` and ``top_reset_phases_*`` (aborts in alignment), the cycle watchdog of every test
   * - RS-2
     - A stored item of one entry frees its slot when that entry is read. A waiting walker takes the slot in the next cycle and writes its own penalty and last-item flag, and the merger then reads the item RAM for the first item and sends the wrong penalty or an early TILE_END.
     - data corruption
     - No change needed. The store reads an item's penalty and last flag from the item RAM together with its first entry and carries them through the output queue with the entries, so a slot freed at the item's last read can be taken at once. The specification now says so (Walked-run store, Reading).
     - ``tbk_store_s1``, ``tbk_store_s2`` and ``tbk_store_vl`` (items of one entry behind a full store, every penalty and TILE_END checked against the reference)
   * - RS-3
     - The walker's step times and the store's size were stated for reads that return two cycles after the address is formed. With four cycles a gap step takes at least 8 cycles and an M step 12 or 13.
     - missed target
     - The step times of Walk were restated for ``HSL_SPAD_TBK_LAT`` (8 cycles for a gap step, 12 or 13 for an M step, the reads of a step issued back to back). The store was sized from the pile-up that ``perf_rows_large`` measures with the store in place, and a trial with 128 slots did not shorten alignment mode, because item intake is then the limit (Walked-run store).
     - ``perf_rows_large`` (alignment-mode cycles and the store's peak from ``hsl_tbk_store_chk``), ``hsl_tbk_walk_chk`` (step cycles)
   * - RS-4
     - With one walker, as in the small build, only the lowest item not yet walked can be dispatched, so every walked item is already the merger's and the store is never written.
     - minor
     - Fixed. With one walker ``hsl_tbk`` builds no store and its merger takes the walker alone. The store's own assertions are bound to ``hsl_tbk_store``, so they run only where it exists. ``make synth SYNTH_ONLY=tbk_small`` gives 7,123 registers and no macro, against 13,280 and two macros before (synthesis specification, Results per unit).
     - ``tbk_s1``, ``tbk_s2``, ``tbk_store_small_s1`` and ``tbk_vl`` (one walker), ``top_smoke_small``
   * - PF2-1
     - The edit-distance reader follows each path record's next field, so with four cycles of read latency records are at least six cycles apart and the reader, not the feeder, caps the large build's edit-distance utilization on short items.
     - missed target
     - Fixed by a later change. The pair word now lists the length of each record, so the reader streams the records of a pair without waiting for a word (Item supply and bank groups, IS-2 and IS-3).
     - ``flt_edit_rate``, ``flt_edit_rate_small``, ``flt_edit_rate_shared``, ``perf_rows_short_large`` (edit-distance mode)
   * - PF2-2
     - The two path lanes keep private word stores. When the paths of one bubble go to both lanes, each lane reads the bubble's words again, so port 5 serves more reads per feed than the feed rate states.
     - missed target
     - Not fixed. Each lane keeps its own store, and Feed rate counts the reads per lane, so a bubble whose paths go to both lanes reads its shared words once in each. ``seq_feed_rate`` measures 2.75 cycles per feed, within the 3.0 the specification sets, with 130 reads of port 5 for 64 feeds. One store for both lanes was not built.
     - ``seq_feed_rate``, ``seq_feed_small``
   * - PF2-3
     - An abort during ALIGN leaves an item placed on a row but not yet taken, because its feed waits behind a long feed. If traceback answers RELEASE from the rows' own busy flags, the row then takes the old tile's item and its end reaches the next tile's queues.
     - data corruption
     - No change needed. The scheduler counts an item as held until its row takes it (``pend_q`` and its offer), so step 2 of a release waits until every placed item has been taken, whatever its feed waits on (``hsl_seq_sched``, read for this case).
     - ``top_abort_*``, ``top_abort_late_*`` and ``top_reset_phases_*`` (aborts in alignment), ``hsl_seq_sched_chk``
   * - PF2-4
     - A bubble path longer than the 2,048 bases of a sequence slot is walked to its full length, and its words overrun the slot that the row may be using.
     - data corruption
     - No change needed. Each lane clips a feed's length to the 2,048 bases of a slot (``HSL_ITEM_MAX_BASES``), and a row ends an item with a longer side at intake, so no feed writes past its slot.
     - ``top_long_bridge_small`` (bridges of 4,096 and 5,400 bases on both sides beside running items), ``hsl_pea_row_sbuf_chk``
   * - PF2-5
     - If the pipelined query lane takes a new command while its walk is busy, each path of a wave gets a query feed of its own and the multicast never forms.
     - minor
     - No change needed. The query lane takes a new command only when its walk is free, so a feed's group is fixed when the lane starts it and the paths placed meanwhile join one feed (Feeder).
     - ``seq_small_s1`` (multicast groups of the small build), ``top_three_path_*``

Item supply and bank groups
---------------------------

The three changes of the plan's revision for the item supply and the buffer's wiring were reviewed together by one fresh reviewer, from the requirements and the changed specification (microarchitecture: Global buffer addressing, Buffer access pipeline, Write visibility, Edit-distance items, Alignment items, IR half layout, path finder: Path records). The changes are the edit-distance reader with record lists in the pair word, reads on port 2 and a pass map, the alignment items read from chain lists that the filter builds in link and list RAMs during linear chaining, and the buffer built as four bank groups with a five-cycle read latency and ports of the directions they use. The reviewer read no RTL and ran nothing. The IS rows are the findings of the plan's own review that the changes answer, and the SG rows are the reviewer's.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - IS-1
     - A forward pointer table filled as LC results arrive gets the wrong successor when two anchors take one predecessor, and a single stack walks and issues in series.
     - data corruption
     - No forward pointer table. Every kept chain is walked back through the link RAM during linear chaining into the anchor list in forward order, and ALIGN reads the list at known addresses. Links are absolute anchor indices.
     - ``flt_s1`` and ``flt_align_rate`` (tile ``shared_pred``), ``top_shared_pred_small`` and ``top_shared_pred_large`` (a1 and a2 both after a0 on the best chain a0, a1, a3, and a 99-anchor chain with side anchors)
   * - IS-2
     - One read outstanding per path record and a port shared with traceback and the filter's writes keep the supply at one item per 6 to 7 cycles, where 12 busy rows need one per 3.0 to 5.3.
     - missed target
     - The reader reads on port 2, streams the records of a pair with credits from addresses it forms in a register, and reads the next pairs ahead. The pair writer's reads no longer wait for their words. At best one item per cycle, and n + 1 reads for a pair of n paths.
     - ``flt_edit_rate``, ``flt_edit_rate_small``, ``flt_edit_rate_shared``, ``perf_rows_large``, ``perf_rows_short_large``
   * - IS-3
     - Records at a fixed stride reserve IR space that the capacity check does not charge, and addresses without lengths still need each header first.
     - missed target
     - The pair word lists the length codes of records 0 to 3 and the address of the last record, whose header lists the codes of records 4 and later. Records keep their length and no word is added.
     - ``flt_edit_port_s3`` (bubbles of 5, 8, 17 and 32 alleles), ``gpf_paths``, ``gpf_bubble_paths`` (codes in the pair result and the headers), ``top_path_words_small`` and ``top_path_words_large`` (pairs of four paths whose records take 7 or 12 words, every path issued as an item)
   * - IS-4
     - A topology tag made valid on the last beat from memory lets the first search read words still queued in the reorder buffer or the group stages.
     - data corruption
     - No change needed. The tag turns valid on the prefetch's done, which ``hsl_dma`` raises in the cycle after the grant of the last fill write, in address order. The specification states it (Write visibility).
     - ``top_prefetch_late_small`` and ``top_prefetch_late_large`` (the burst of the first search's edge entry held back until last, checked to be not the image's last address), the DMA unit test's check of done against the last fill grant
   * - IS-5
     - Late returns of an ended step could become the next tile's first words.
     - data corruption
     - EDIT always runs to its end and is answered only with no read in flight. The checker keeps the step of every read and asserts that each returned word belongs to the step in work.
     - ``hsl_flt_edit_chk`` (``a_return_in_step``) in every filter and top-level test, ``top_early_end_small`` and ``top_early_end_large`` (abort in the middle of EDIT and of ALIGN, a record area that fills in the middle of ALIGN, each followed by a tile that must equal the model)
   * - SG-1
     - A searched pair whose second target pop is not stored has records of ranks 0, 2 and 3, and codes filed by rank put record 2 on an entry word.
     - data corruption
     - Records are numbered in the order they are written, which the path finder hands the record writer, and the codes follow that number.
     - ``flt_edit_port_s3`` (tile with ranks 0, 2 and 3, every record read checked to land on a header), ``gpf_paths`` (codes by record number). No path finder test stores records 0, 2 and 3 of one pair.
   * - SG-2
     - List reads run ahead into the next pass, so a word compared with the current pass is taken twice or dropped.
     - data corruption
     - Each list read carries its pass in its tag, and the pass map issues only words of the pass. The checker asserts that no pair is taken twice in one step and no pair word is dropped.
     - ``flt_edit_port_s3`` (two passes on a list shorter than the credits), ``hsl_flt_edit_chk`` (``a_taken_once``, ``a_no_list_drop``)
   * - SG-3
     - Every pass reads the whole pair list, 2.13 reads per item on ``perf_rows_large``, so the reader misses 2.5 cycles per item there.
     - missed target
     - A pass map of 4 bits per pair word, written by LC, is scanned 16 pairs per cycle, and only the pair words of the pass with several paths are read. The forward links suggested need 13 bits per pair and a dependent RAM read per pair.
     - ``perf_rows_large``, ``flt_edit_port_s3`` (one read per pair word of several paths)
   * - SG-4
     - A queue of four chains for the list walk stops the chain stream, and with it the anchor stream, while the walk works through a long chain. A 2,000-anchor tile with 400 anchors on its first vertex and 200 vertices of 8 anchors after it stalls about 360 cycles and runs at 0.84 anchors per cycle.
     - medium
     - The walk queue holds the end anchor of every kept chain in the chain list, which is idle during LC, and a kept chain is queued in the cycle LC takes it. The walk stops at the first link with a clear predecessor bit, so the queue needs no anchor count. The back-pointer walk of ALIGN, which writes the chain list, waits until the walk is idle.
     - ``flt_align_rate``, ``flt_align_rate_small`` (a 400-anchor chain ahead of 200 chains of 8, with no offered chain held back during LC while the chain table's write queue has room). ``perf_lc`` was not given such a tile.
   * - SG-5
     - The back-pointer walk of the best graph chain and the record path still read one chain word at a time, at least 8 cycles per chain before the first item, so rows wait about 320 cycles at the start of an ALIGN with 40 chains on its best graph chain.
     - low
     - None in this change. These cycles come before the first item, in chaining mode, and do not count in the alignment mode's utilization. They are listed in the known issues with the figure of ``flt_align_rate``.
     - ``flt_align_rate`` (1,077 cycles from the ALIGN command to the first item on a best graph chain of 40 chains, reported, not checked)
   * - SG-6
     - The merged specification gave port 2 to ``hsl_pea`` alone, kept EDIT's reads on port 6 in the port paragraph and the hand-over table, and said that every read of ALIGN has one read outstanding.
     - low
     - The port table gives each port its directions and port 2 to both ``hsl_pea`` and the edit-distance reader. The port 6 paragraph names the clients that read back to back and those with one read outstanding, and the reader's reads are on port 2.
     - review of the merged specification, ``hsl_top_chk`` (the two requesters of port 2 never request in one cycle)
   * - SG-7
     - The feed-rate test and the path finder text still assumed data four cycles after the grant, so the feed rate was not checked at the new latency.
     - low
     - The testbench buffer models of ``hsl_seq`` take ``HSL_GLB_RD_LAT``, and the path finder's miss cost is stated as the latency plus 3.
     - ``seq_feed_rate``, ``seq_feed_small``, ``gpf_rates``

Cases worked and judged not to be faults: the pair word's bit budget (a 256-vertex record has code 63, and a 32-path bubble's 27 codes fit its last record's header), pairs of 5, 8, 17 and 32 paths, the reader's credits against the loop at a latency of 5, the pair table, path table and item buffer never waiting on each other in a circle, the pair writer and the reader meeting on one pair word in either order, a tile ended by IR_OVERFLOW that reads nothing, chains of 1, 64, 65 and 4,096 anchors, two anchors on one predecessor with only one of them on the vertex's chain, a RELEASE with a chain read held in the filter's port, exactly five cycles through the stages, a write granted at t seen by any read granted at t + 1 in any group, a reset that loses only writes granted in the two cycles before it, reads of one port returning in grant order across groups, and a prefetch whose last-returning burst is not its last address.
