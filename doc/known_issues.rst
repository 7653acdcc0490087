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
   * - ``perf_rows_large``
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
     - not measured after retiming
     - ``pea_small`` meets with +24 ps, but ``pea_large``, ``top_small`` and ``top_large`` have not been synthesized again (``make synth``)
   * - chaining rate with a 120-cycle memory
     - 0.9 anchors per cycle
     - 0.192 (large), 0.193 (small)
     - slowest of three 2,000-anchor generator tiles, counter 36 over counter 37 (``make test``, ``perf_lc_large`` and ``perf_lc_small``). A tile on one tandem-repeat vertex reaches 0.901 and 0.942, so the loss grows with the number of chains. Counter 37 also counts the graph chaining pass, so the rate of the rule is not read exactly.
   * - PE-row utilization on bubble-dense tiles, large build
     - 75%
     - 47.6% (76.3% in the small build, which meets it)
     - ``make test``, ``perf_rows_large`` and ``perf_rows_small``. Edit-distance mode takes 98% of the mode cycles. Each bubble path must run on a row of its bubble's block, and the random first rows of the bin load some rows far more than others, so for most of the mode a path waits for its busy row while other rows have nothing to take. Four paths per row in the row queues instead of two gave 49.2%.
   * - AXI traffic against equation 5
     - 5%
     - not measured
     - the measurement test ``perf_traffic`` of the test plan is not written yet

Features not yet built
----------------------

- The coverage, formal, pnr and model make targets are not built.
- Top-level tests of the test plan not yet written: the abort, capacity, truncation, split-change, prefetch, same-address, three-jobs, record-error and fatal cases, and the ``perf_traffic`` and ``perf_mode`` measurements.

Known weaknesses
----------------

- The feeder's two lanes share the one sequence-buffer write port of the array, so the rows take at most one word per cycle even though each lane reads one word per cycle. A lane keeps one item in its reads while the words of earlier items wait in its output queue of eight words.
- Traceback's end-queue wait (rows holding an end that traceback does not take) has no counter in hsl_prf, so the utilization test does not report it. The unit test measures it (``make test``, ``tbk_large_s1``: 0 row-cycles with four walkers).
- Synthesis of ``top_small`` with the single walker gave -450 ps with ideal clocks from the walker's address logic to the scratchpad banks (``make synth``). The walkers now register their requests, but they have not been synthesized since.
- Edit-distance items leave hsl_flt_edit at most one per three cycles, because each needs a read of its path record through the filter's shared buffer port.
- The filter's alignment items are formed from its walk registers with a subtraction and a saturation in the cycle they are offered, and go straight into the scheduler's input skid. Synthesis of ``top_small`` gave -279 ps on this path with ideal clocks (``make synth``).
- hsl_tbk_walk.v holds about 600 lines of logic, at the limit of the house rule.

- The range query narrows far predecessors by raw score, so a repeat can hide a valid older predecessor behind an invalid one with a higher score. The model scores the whole lookback, so such tiles fail (``top_rmq_hidden``).
- The model predicts a run-time IR_OVERFLOW from the anchor links, the chain table, the pair list and the path records, but not from the record area that ``hsl_flt`` assembles in the lower half after graph chaining.
- The row placement of bubble paths and sequential items, and the waves of a bubble wider than R, are not visible at the ports, so ``top_three_path`` and ``top_bubble_wide`` check records only.
- The chaining and wavefront datapaths are separate sub-blocks of hsl_pea under one mode register, not one PE with shared arithmetic.
- The path finder's search takes one pop at a time between extract and admission, and reads the vertex entry and then the adjacency word through an arc cache that serves one request at a time. The heap takes every waiting request at its 2- or 3-cycle interval, but on the dense bin of ``gpf_rates`` (``make test``) the search offers an extract-min only every 13 cycles with 192 or more entries held, and the heap is busy for 5,040 of 13,102 cycles, because most reads miss the 64-line cache.
- The global buffer returns read data through a 32-to-1 mux after the SRAM output, and a request passes hsl_flt's 11-way arbiter and the bank arbiter in one cycle. Synthesis met timing on hsl_glb alone, but these paths were not timed at the top level.
- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes 32 small register-file macros per copy.
- The anchor half is read twice, by the chaining datapath and by hsl_flt's read-ahead.
- Port widths of several units are literal numbers rather than the named widths of ``rtl/include``.
- hsl_pea_chain.v is over 600 lines of logic and should be split.
- The mutant rows of hsl_gpf and hsl_pea are not yet in CI, although their units' own tests pass. In hsl_gpf, m019 changes the reset value of a data register that is loaded before it is read; a bounded check of 40 cycles found no difference, an unbounded proof did not finish, and the two waivers allowed are taken by m001 and m018. In hsl_pea, m028 survives the row test (the remaining path length of an extend lane).
