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
   * - ``perf_traffic_large``
     - the traffic target is missed (below). Every record of the test matches the model.
   * - ``top_first_error_large``, ``top_first_error_small``
     - the completion names tile 1 as the first failed tile but gives the error of tile 2 (TRUNCATED, class RECORD), which failed earlier in time because its capacity of one unit is refused before loading, instead of tile 1's CAPACITY error.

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
   * - chaining rate with a 120-cycle memory
     - 0.9 anchors per cycle
     - 0.192 (large), 0.193 (small)
     - slowest of three 2,000-anchor generator tiles, counter 36 over counter 37 (``make test``, ``perf_lc_large`` and ``perf_lc_small``). A tile on one tandem-repeat vertex reaches 0.901 and 0.942, so the loss grows with the number of chains. Counter 37 also counts the graph chaining pass, so the rate of the rule is not read exactly.
   * - PE-row utilization on bubble-dense tiles
     - 75%
     - 36.8% (large), 51.4% (small)
     - edit-distance mode takes 97% of the mode cycles (``make test``, ``perf_rows_large`` and ``perf_rows_small``). The counters do not split busy cycles by mode.
   * - AXI bytes against equation 5 as written
     - within 5%
     - 22.1% above at β = 10, 31.2% above at β = 50
     - the packed query (11 to 17% of the bytes) is outside equation 5 (review finding DR-12). With the query counted the excess is 7.2% and 7.8%, made of the 32 B tile descriptor per read, the job descriptor and completion, and anchor arrays padded to 32 B (``make test``, ``perf_traffic_large``, reads of 200 to 400 bases)

Features not yet built
----------------------

- Abort or IR overflow during alignment: hsl_tbk releases the ended tile's items, but hsl_flt has no release and waits for the runs of every item, so an abort during alignment can hang the next tile (review finding DR-5). ``top_abort`` aborts a job while its first tile is in alignment and then runs a job on the same image, and it passes on both builds.
- The feeder serves one item per lane at a time and reads at most one word every two cycles, so it cannot keep 16 rows busy at 75% (review finding DR-10).
- The coverage, formal, pnr and model make targets are not built.

Known weaknesses
----------------

- ``top_abort`` and ``top_reset_phases`` find a tile's compute phase by polling the counters through the register port, one read every 5 to 10 cycles, so a phase shorter than that can be missed. The test then fails with "phase not seen" rather than passing without the case.
- The row busy, heap and stall counters are checked at the end of ``top_random_volume`` only against bounds (at most the cycle counter, a heap maximum of at most 256, heap-full cycles only with a full heap, row counters of absent rows at 0), because the testbench sees no row, heap or stall event at the ports. The byte, tile, job and anchor counters are compared exactly.
- The bytes of a record whose header write failed are expected from the model's record size, because the header that would give the design's counts never lands. A design that picks another optimal alignment with a different run count would differ there.
- ``perf_mode`` measures the mode switch with a probe bound inside hsl_seq to the array command and item handshakes and the stall outputs, not at the block's ports.
- Tests that are not about the IR half run on the small build with eight IR banks per half, so that random tiles do not overflow it. IR overflow itself is covered by the path finder's tests and ``top_tiles_small``.

- The range query narrows far predecessors by raw score, so a repeat can hide a valid older predecessor behind an invalid one with a higher score. The model scores the whole lookback, so such tiles fail (``top_rmq_hidden``).
- The model predicts a run-time IR_OVERFLOW from the anchor links, the chain table, the pair list and the path records, but not from the record area that ``hsl_flt`` assembles in the lower half after graph chaining.
- The row placement of bubble paths and sequential items, and the waves of a bubble wider than R, are not visible at the ports, so ``top_three_path`` and ``top_bubble_wide`` check records only.
- The chaining and wavefront datapaths are separate sub-blocks of hsl_pea under one mode register, not one PE with shared arithmetic.
- hsl_flt finds the second-best score by reading the whole chain table, which is a loop over a RAM.
- The path finder's search takes one pop at a time between extract and admission, and reads the vertex entry and then the adjacency word through an arc cache that serves one request at a time. The heap takes every waiting request at its 2- or 3-cycle interval, but on the dense bin of ``gpf_rates`` (``make test``) the search offers an extract-min only every 13 cycles with 192 or more entries held, and the heap is busy for 5,040 of 13,102 cycles, because most reads miss the 64-line cache.
- The global buffer returns read data through a 32-to-1 mux after the SRAM output, and a request passes hsl_flt's 11-way arbiter and the bank arbiter in one cycle. Synthesis met timing on hsl_glb alone, but these paths were not timed at the top level.
- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes 32 small register-file macros per copy.
- The row scheduler blocks sequential items behind a bubble item that waits for its own row, and computes a rank modulo the block size with a small restoring divider.
- The anchor half is read twice, by the chaining datapath and by hsl_flt's read-ahead.
- Port widths of several units are literal numbers rather than the named widths of ``rtl/include``.
- hsl_flt_align.v and hsl_pea_chain.v are over 600 lines of logic and should be split.
- The mutant rows of hsl_gpf, hsl_pea and hsl_tbk are not yet in CI, although their units' own tests pass. In hsl_gpf, m019 changes the reset value of a data register that is loaded before it is read; a bounded check of 40 cycles found no difference, an unbounded proof did not finish, and the two waivers allowed are taken by m001 and m018. In hsl_pea, m028 survives the row test (the remaining path length of an extend lane). In hsl_tbk, m029 and m030 survive and their equivalence proofs had not finished.
