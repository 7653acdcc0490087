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
   * - ``top_tiles_small``
     - tile 0 fills the path record region of the small build's IR half, and the path finder drops the later paths with PATH_TRUNCATED where the specification ends the tile with IR_OVERFLOW. The model follows the specification, so 12 of 429 checks fail.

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
   * - traceback rate
     - one walker per four rows, two runs per cycle
     - one walker, one run per cycle
     - only one walker is built, so the large build cannot keep 16 rows busy
   * - chaining rate with memory latency, AXI traffic against equation 5, PE-row utilization
     - 0.9 anchors per cycle, 5%, 75%
     - not measured
     - the top-level measurement tests ``perf_lc``, ``perf_traffic`` and ``perf_rows`` of the test plan are not written yet

Features not yet built
----------------------

- Abort or IR overflow during alignment: hsl_tbk releases the ended tile's items, but hsl_flt has no release and waits for the runs of every item, so an abort during alignment can hang the next tile (review finding DR-5).
- The feeder serves one item per lane at a time and reads at most one word every two cycles, so it cannot keep 16 rows busy at 75% (review finding DR-10).
- The bin image magic is not checked, so error code BIN_FORMAT is never reported.
- A path record that does not fit the IR half drops the path and sets PATH_TRUNCATED instead of ending the tile with IR_OVERFLOW, and an IR overflow is reported only at writeback instead of ending the tile at once.
- A result capacity of 0 or 1 still writes the 64 B header past the host's buffer.
- The coverage, formal, pnr and model make targets are not built.
- Top-level tests of the test plan not yet written: the abort, capacity, truncation, split-change, prefetch, same-address, three-jobs, record-error, fatal and many-items cases, and the measurements.

Known weaknesses
----------------

- The range query narrows far predecessors by raw score, so a repeat can hide a valid older predecessor behind an invalid one with a higher score. The chain scores stay bit-exact with the model, which follows the same rule, but the chain can be shorter than equation 1 alone would give (second review case, ``model_lc``).
- The chaining and wavefront datapaths are separate sub-blocks of hsl_pea under one mode register, not one PE with shared arithmetic.
- hsl_gpf finds a pair's bubble with a binary search of the bubble table (up to 17 reads), and hsl_flt finds the second-best score by reading the whole chain table. Both are loops over a RAM.
- The path finder's search issues one cache access at a time, so the pipelined heap is far from its 2- and 3-cycle rates during a real search.
- The global buffer returns read data through a 32-to-1 mux after the SRAM output, and a request passes hsl_flt's 11-way arbiter and the bank arbiter in one cycle. Synthesis met timing on hsl_glb alone, but these paths were not timed at the top level.
- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes 32 small register-file macros per copy.
- The row scheduler blocks sequential items behind a bubble item that waits for its own row, and computes a rank modulo the block size with a small restoring divider.
- The anchor half is read twice, by the chaining datapath and by hsl_flt's read-ahead.
- Port widths of several units are literal numbers rather than the named widths of ``rtl/include``.
- hsl_flt_align.v, hsl_gpf.v and hsl_pea_chain.v are over 600 lines of logic and should be split.
- hsl_dma's read path from ``m_axi_rid`` to the burst allocation misses by 118 ps with ideal clocks (``make synth``, run ``dma_large``), although the estimate after layout meets.
- The mutant rows of hsl_gpf and hsl_tbk are not yet in CI, although their units' own tests pass. In hsl_gpf, m019 changes the reset value of a data register that is loaded before it is read; a bounded check of 40 cycles found no difference, an unbounded proof did not finish, and the two waivers allowed are taken by m001 and m018. In hsl_tbk, m029 and m030 survive and their equivalence proofs had not finished.
