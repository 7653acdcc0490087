Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and read only the requirements and the plan. A second reading of the plan added six cases. Each row gives the failing case, its severity, the fix taken into the specification and the test or run that covers it. The last column names the tests of ``dv/tests.list`` that cover the case today and the top-level test of ``doc/test_plan.rst`` that will cover it in the whole block. Top-level tests that are not yet in the suite are listed in ``doc/known_issues.rst``.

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
     - Each topology half has a tag that becomes valid only when every prefetch beat returned OKAY, and is cleared by an error, reset, or an abort during its prefetch. A job's first Execute waits for its valid half.
     - ``seq_small_s1`` (tags, prefetch error), ``top_prefetch``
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
     - hsl_tbk releases an ended tile's remaining items without output before the next tile's edit-distance or alignment work starts.
     - ``tbk_s1`` (RELEASE), ``top_abort``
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
     - ``cmd_s1`` (abort outcomes), ``top_abort``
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
     - ``perf_rows``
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
     - Written up to the capacity with status TRUNCATED, and the header gives the full counts.
     - ``flt_s1`` (truncation), ``top_truncated``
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
     - ``seq_small_s1`` (abort, then the same image)
   * - SR-6
     - One traceback unit walking items in order cannot keep up with 16 rows at 75% utilization.
     - high
     - The specification sets a traceback rate budget: one walker per four rows and an in-order merger taking two CIGAR runs per cycle.
     - ``perf_rows``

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
     - Loads go to a group bank outside the shift chain, and a group operation scores it without shifting the window.
     - ``pea_chain_small``, ``pea_chain_large`` (every anchor against the model). The group bank is not used by the chaining control yet.
   * - AR-3
     - The rows take the array back two cycles after the last anchor, while the chaining control may still need the PEs for group operations after the range answer.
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
