Known issues
============

This list holds every test that fails, every missed target, every feature not yet built and every known weakness, a line and a reason each. A failing test listed in ``dv/known_failures.list`` is reported by ``make test`` as a known failure and does not fail the target. Figures name the make target and test that measured them.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - reason
   * - ``top_rmq_hidden_large``, ``top_rmq_hidden_small``
     - on the repeat tile the range query returns an invalid far anchor and the design never scores the valid predecessor one copy back, so every anchor takes its start score (score 480 against 9,120 large and 14,400 small). The random repeat tiles match.
   * - ``perf_lc_large``, ``perf_lc_small``
     - missed chaining rate (below). The small build also fails the record of its tandem-repeat tile for the reason of ``top_rmq_hidden``.
   * - ``pea_mode_small``, ``pea_mode_large``
     - the test bench of the array leaves the scratchpad ports of the traceback walkers undriven, so the ring checker fires and the watchdog ends the run.
   * - ``perf_rows_large``, ``perf_rows_small``
     - missed PE-row utilization (below).

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 14 16 40

   * - target
     - required
     - best measured
     - cause and make target
   * - memory read rate at 120-cycle latency
     - 1 beat per cycle
     - 0.992
     - 16 IDs each busy for 129 cycles carry 128 beats per 129 cycles (``make test``, ``dma_all_s1``)
   * - cycles between wavefront passes of one score
     - 4
     - 5.60 at 575 MHz (4.61 in a version that missed the clock by 377 ps)
     - the extension loop takes two stages to meet the clock, and the last M read of a pass returns after the pass's extension has ended (``make test``, ``pea_row_s1``)
   * - 575 MHz in the large build and the whole tops
     - 0 ps slack
     - -80 ps (``top_small``)
     - the graph chaining fold of ``hsl_pea_chain`` (``make synth SYNTH_ONLY=top_small``). ``pea_large`` and ``top_large`` have not been synthesized again.
   * - traceback rate
     - one walker per four rows, two runs per cycle
     - one walker, one run per cycle
     - only one walker is built, so the large build cannot keep 16 rows busy
   * - chaining rate with a 120-cycle memory
     - 0.9 anchors per cycle
     - 0.192 (large), 0.205 (small)
     - slowest of three 2,000-anchor generator tiles, counter 36 over counter 37 (``make test``, ``perf_lc_large`` and ``perf_lc_small``). A tile on one tandem-repeat vertex reaches 0.901 (large) and 0.640 (small). The small figures were measured after the array was made to return to idle mode between tiles, and the large ones before. Counter 37 also counts the graph chaining pass, so the rate of the rule is not read exactly.
   * - PE-row utilization on bubble-dense tiles
     - 75%
     - 36.8% (large), 67.9% (small)
     - edit-distance mode takes 97% of the mode cycles (``make test``, ``perf_rows_large`` and ``perf_rows_small``). The counters do not split busy cycles by mode. The small figure was measured after the array was made to return to idle mode between tiles, which takes idle cycles out of the mode counters, and the large one before.
   * - AXI traffic against equation 5
     - 5%
     - not measured
     - the measurement test ``perf_traffic`` of the test plan is not written yet

Features not yet built
----------------------

- Abort or IR overflow during alignment: hsl_tbk releases the ended tile's items, but hsl_flt has no release and waits for the runs of every item, so an abort during alignment can hang the next tile (review finding DR-5).
- The feeder serves one item per lane at a time and reads at most one word every two cycles, so it cannot keep 16 rows busy at 75% (review finding DR-10).
- The coverage, formal, pnr and model make targets are not built.
- Top-level tests of the test plan not yet written: the abort, capacity, truncation, split-change, prefetch, same-address, three-jobs, record-error and fatal cases, and the ``perf_traffic`` and ``perf_mode`` measurements.

Known weaknesses
----------------

- The range query narrows far predecessors by raw score, so a repeat can hide a valid older predecessor behind an invalid one with a higher score. The model scores the whole lookback, so such tiles fail (``top_rmq_hidden``).
- The model predicts a run-time IR_OVERFLOW from the anchor links, the chain table, the pair list and the path records, but not from the record area that ``hsl_flt`` assembles in the lower half after graph chaining.
- The row placement of bubble paths and sequential items, and the waves of a bubble wider than R, are not visible at the ports, so ``top_three_path`` and ``top_bubble_wide`` check records only.
- The chaining and wavefront datapaths are separate sub-blocks of hsl_pea under one mode register, not one PE with shared arithmetic.
- hsl_flt finds the second-best score by reading the whole chain table, which is a loop over a RAM.
- The path finder's search takes one pop at a time between extract and admission, and reads the vertex entry and then the adjacency word through an arc cache that serves one request at a time. The heap takes every waiting request at its 2- or 3-cycle interval, but on the dense bin of ``gpf_rates`` (``make test``) the search offers an extract-min only every 13 cycles with 192 or more entries held, and the heap is busy for 5,040 of 13,102 cycles, because most reads miss the 64-line cache.
- In ``top_small`` the layout estimate names only paths inside hsl_pea, so the other paths are known only to be no worse than -78 ps. Under ideal clocks these endpoints miss by more than 150 ps and must be checked after layout: hsl_spad's region bank addresses from the traceback walker's issue register (-310 ps), the scheduler's input skid from the filter's item walk (-255 ps), hsl_dma's burst queue from the head slot that a freed slot is taken again through (-173 ps) and the filter's graph chaining queue from the path finder's record state (-167 ps) (``make synth SYNTH_ONLY=top_small``, ``unit_*.rpt``).
- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes 32 small register-file macros per copy.
- The row scheduler blocks sequential items behind a bubble item that waits for its own row, and computes a rank modulo the block size with a small restoring divider.
- The anchor half is read twice, by the chaining datapath and by hsl_flt's read-ahead.
- Port widths of hsl_gpf, hsl_pea, hsl_rmq, hsl_tbk, the sequencer's feeder and scheduler, and the filter files other than ``hsl_flt_port.v`` and ``hsl_flt_wb.v`` are still literal numbers rather than the named widths of ``rtl/include``.
- hsl_flt_align.v and hsl_pea_chain.v are over 600 lines of logic and should be split.
- The mutant rows of hsl_gpf, hsl_pea and hsl_tbk are not yet in CI, although their units' own tests pass. In hsl_gpf, m019 changes the reset value of a data register that is loaded before it is read; a bounded check of 40 cycles found no difference, an unbounded proof did not finish, and the two waivers allowed are taken by m001 and m018. In hsl_pea, m028 survives the row test (the remaining path length of an extend lane). In hsl_tbk, m029 and m030 survive and their equivalence proofs had not finished.
