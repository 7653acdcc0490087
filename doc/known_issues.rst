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
   * - ``top_ir_overflow_small``
     - on the line of 20 chains that fits its IR half (K_gc 6, G = 0), the best graph chain holds chains 4 to 19 only (score 7,680 against 9,600 from the model's 20 chains) and chains 0 to 3 become the second-best chain. The tiles that overflow still end with IR_OVERFLOW as expected. The path finder queues incoming chains while the filter keeps the query ends of only the last 16 chains for the pair gaps. The test passes when the path finder takes chains one at a time.
   * - ``perf_lc_large``, ``perf_lc_small``
     - missed chaining rate (below). While the path finder queues incoming chains, the records of the generator tiles also break the best graph chain, as in ``top_ir_overflow_small`` (20 chains against 92 in the model).
   * - ``perf_rows_large``, ``perf_rows_small``
     - missed utilization in the large build (below). While the path finder queues incoming chains, the records of both builds break the best graph chain as in ``top_ir_overflow_small`` (16 chains against 57), and the small build passes once it takes chains one at a time.
   * - ``pea_mode_small``, ``pea_mode_large``
     - the test bench of the array leaves the scratchpad ports of the traceback walkers undriven, so the ring checker fires and the watchdog ends the run.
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
     - -80 ps (``top_small``)
     - the graph chaining fold of ``hsl_pea_chain`` (``make synth SYNTH_ONLY=top_small``). ``pea_large`` and ``top_large`` have not been synthesized again.
   * - traceback rate
     - one walker per four rows, two runs per cycle
     - one walker, one run per cycle
     - only one walker is built, so the large build cannot keep 16 rows busy
   * - chaining rate with a 120-cycle memory
     - 0.9 anchors per cycle
     - 0.216 (large), 0.218 (small)
     - slowest of three 2,000-anchor generator tiles, counter 36 over counter 37 (``make test``, ``perf_lc_large`` and ``perf_lc_small``). The anchor stream waits for the path finder, which takes the next chain only after every search of the previous one, so the loss grows with the number of chains. Counter 37 also counts the graph chaining pass, so the rate of the rule is not read exactly.
   * - chaining rate on tandem-repeat tiles
     - 0.9 anchors per cycle
     - 0.872 (large), 0.021 (small) on the 2,000-anchor repeat tile of ``perf_lc``, and 0.660 (large) and 0.081 (small) on the period-11 tile of ``pea_chain_large`` and ``pea_chain_small``
     - most anchors of a repeat have valid far predecessors that the bound cannot exclude, so they stall for a rescan of 14 + n cycles (``make test``). In the large build the best predecessor of the ``perf_lc`` repeat lies in the window. Tiles of the chaining unit test's noisy diagonals and a dense colinear chain run at 1.000.
   * - PE-row utilization on bubble-dense tiles, large build
     - 75%
     - 55.9% (alignment mode 54.1%, edit-distance mode 55.9%)
     - two 4,000-base reads of a bin of 40 listed bubbles (``make test``, ``perf_rows_large``). Edit-distance mode takes 98% of the mode cycles. Rows hold an end that traceback does not take for 30,584 row-cycles, and counter 41 stays at 0. The small build reaches 76.7% (alignment 90.3%, edit distance 76.1%). The split by mode comes from counters sampled every 200 cycles, so it is close but not exact. These figures were taken with the path finder taking chains one at a time, which the records need.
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

- The far range rescan runs in its own lane of 16 scoring slots beside the PE array, with a far store of 16 lane memories, a 1,024-entry state table and 64 row summaries in flops, instead of passing the far anchors through the array's slots. The array's slots are not loaded from the far store.
- The rescan lane, the far store, the bound lane and the stall gate on the entry slot have not been synthesized, so their timing at 575 MHz is not measured (``make synth`` not run).
- ``top_abort`` and ``top_reset_phases`` find a tile's compute phase by polling the counters through the register port, one read every 5 to 10 cycles, so a phase shorter than that can be missed. The test then fails with "phase not seen" rather than passing without the case.
- The row busy, heap and stall counters are checked at the end of ``top_random_volume`` only against bounds (at most the cycle counter, a heap maximum of at most 256, heap-full cycles only with a full heap, row counters of absent rows at 0), because the testbench sees no row, heap or stall event at the ports. The byte, tile, job and anchor counters are compared exactly.
- The bytes of a record whose header write failed are expected from the model's record size, because the header that would give the design's counts never lands. A design that picks another optimal alignment with a different run count would differ there.
- ``perf_mode`` measures the mode switch with a probe bound inside hsl_seq to the array command and item handshakes and the stall outputs, not at the block's ports.
- Tests that are not about the IR half run on the small build with eight IR banks per half, so that random tiles do not overflow it. IR overflow itself is covered by the path finder's tests and ``top_tiles_small``.
- The far range rescan runs in its own lane of 16 PEs (the unified PE in chaining mode) beside the PE array, so the chaining arithmetic is duplicated there, with a far store of 16 lane memories, a 1,024-entry state table and 64 row summaries in flops. The array's group banks are not used, because a group operation would advance the PE stages that still hold the window scores of the anchors waiting behind the stalled one.
- The chaining datapath with its rescan lane meets 575 MHz only by the layout estimate, with +5 ps (``chain_small``) and +4 ps (``chain_large``) on the row test from the window result to the rescan stall (``make synth``). With ideal clocks the same runs miss by 1,456 and 1,640 ps, because the unbuffered row address fans out to the 64 register-file macros of the far store and the store's key write to the 64 row summaries. The whole pea and top runs were not synthesized again.
- The model predicts a run-time IR_OVERFLOW from the anchor links, the chain table, the pair list and the path records, but not from the record area that ``hsl_flt`` assembles in the lower half after graph chaining.
- The row placement of bubble paths and sequential items, and the waves of a bubble wider than R, are not visible at the ports, so ``top_three_path`` and ``top_bubble_wide`` check records only.
- The chaining and wavefront datapaths are separate sub-blocks of hsl_pea under one mode register, not one PE with shared arithmetic.
- hsl_flt finds the second-best score by reading the whole chain table, which is a loop over a RAM.
- The path finder's search takes one pop at a time between extract and admission, and reads the vertex entry and then the adjacency word through an arc cache that serves one request at a time. The heap takes every waiting request at its 2- or 3-cycle interval, but on the dense bin of ``gpf_rates`` (``make test``) the search offers an extract-min only every 9 cycles with 192 or more entries held, not every 3, and the heap is busy for 5,040 of 9,240 cycles.
- With ideal clocks the path finder misses by about 300 ps in both builds on the write pointer of its chain queue (``hsl_fifo`` in RAM), and by up to 212 ps on the heap's compare from the level 3 node to the level 4 key, although the layout estimate meets by 37 ps and 29 ps (``make synth``, runs ``gpf_small`` and ``gpf_large``).
- In ``top_small`` the layout estimate names only paths inside hsl_pea, so the other paths are known only to be no worse than -78 ps. Under ideal clocks these endpoints miss by more than 150 ps and must be checked after layout: hsl_spad's region bank addresses from the traceback walker's issue register (-310 ps), the scheduler's input skid from the filter's item walk (-255 ps), hsl_dma's burst queue from the head slot that a freed slot is taken again through (-173 ps) and the filter's graph chaining queue from the path finder's record state (-167 ps) (``make synth SYNTH_ONLY=top_small``, ``unit_*.rpt``).
- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes 32 small register-file macros per copy.
- The row scheduler blocks sequential items behind a bubble item that waits for its own row, and computes a rank modulo the block size with a small restoring divider.
- Port widths of hsl_gpf, hsl_pea, hsl_rmq, hsl_tbk, the sequencer's feeder and scheduler, and the filter files other than ``hsl_flt_port.v`` and ``hsl_flt_wb.v`` are still literal numbers rather than the named widths of ``rtl/include``.
- hsl_flt_align.v is over 600 lines of logic and should be split.
- After a chain-table or pair-list overflow in hsl_flt, the chain stream to the path finder is closed with LAST at the end of linear chaining (review finding PF-1), but no directed test overflows the chain table, so this closing entry is covered only by the tile without chains.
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
- Port widths of hsl_gpf, hsl_pea, hsl_rmq, hsl_tbk, the sequencer's feeder and scheduler, and the filter files other than ``hsl_flt_port.v`` and ``hsl_flt_wb.v`` are still literal numbers rather than the named widths of ``rtl/include``.
- hsl_flt_align.v and hsl_pea_chain.v are over 600 lines of logic and should be split.
- The mutant rows of hsl_gpf, hsl_pea and hsl_tbk are not yet in CI, although their units' own tests pass. In hsl_gpf, m019 changes the reset value of a data register that is loaded before it is read; a bounded check of 40 cycles found no difference, an unbounded proof did not finish, and the two waivers allowed are taken by m001 and m018. In hsl_pea, m028 survives the row test (the remaining path length of an extend lane). In hsl_tbk, m029 and m030 survive and their equivalence proofs had not finished.
