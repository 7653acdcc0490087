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
   * - ``perf_lc_large``, ``perf_lc_small``
     - missed chaining rate (below). Every record of the test equals the model.
   * - ``perf_rows_large``
     - missed PE-row utilization in the large build (below). Every record of the test equals the model. ``perf_rows_small`` passes.
   * - ``perf_traffic_large``
     - missed traffic target (below). Every record of the test equals the model.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 14 16 40

   * - target
     - required
     - best measured
     - cause and make target
   * - chaining rate with a 120-cycle memory
     - 0.9 anchors per cycle
     - 0.232 (large), 0.208 (small)
     - slowest of three 2,000-anchor generator tiles, counter 36 over counter 37 (``make test``, ``perf_lc_large`` and ``perf_lc_small``). The anchor stream waits for the path finder, which takes the next chain only when the pairs of the one before are answered, because ``hsl_flt_lc`` keeps the query ends of the last 16 chains only. A 256-entry chain queue in the path finder raised the small build to 0.259 but overran that window and broke the best graph chain, so it was taken out. Counter 37 also counts the graph chaining pass, so the figure is a lower bound of the rate of the rule. The same tiles run at 1.000 in the chaining unit test, which has no path finder.
   * - chaining rate on tandem-repeat tiles
     - 0.9 anchors per cycle
     - 0.870 (large), 0.021 (small) on the repeat tile of ``perf_lc``, and 0.688 (large) and 0.082 (small) on the period-11 tile of ``pea_chain_large`` and ``pea_chain_small``
     - most anchors of a repeat have valid far predecessors that the bound cannot exclude, so they stall for a rescan of 15 + n cycles, or 3 cycles when no row of the far store passes (``make test``). In the large build the best predecessor of the ``perf_lc`` repeat lies in the window. Chain scores stay exact.
   * - PE-row utilization on bubble-dense tiles, large build
     - 75%
     - 56.7% (alignment mode 46.9%, edit-distance mode 56.9%)
     - two 4,000-base reads on a bin of 40 listed bubbles (``make test``, ``perf_rows_large``). Edit-distance mode takes 97% of the mode cycles. Each bubble path must run on a row of its bubble's block, so for most of the mode a path waits for its busy row while other rows have nothing to take. Rows hold an end that traceback does not take for 22,318 row-cycles. The small build reaches 77.4% (``perf_rows_small``). With the round of four slots alone (three lanes and the flop buffer) the large build reached 59.8%. The split by mode comes from counters sampled every 200 cycles, so it is close but not exact.
   * - AXI bytes against equation 5 as written
     - within 5%
     - 22.1% above at β = 10, 31.3% above at β = 50
     - the packed query (11 to 17% of the bytes) is outside equation 5 (review finding DR-12). With the query counted the excess is 7.2% and 7.9%, made of the 32 B tile descriptor per read, the job descriptor and completion, and anchor arrays padded to 32 B (``make test``, ``perf_traffic_large``, reads of 200 to 400 bases).
   * - extract-min rate of the path finder during a search
     - one per 3 cycles at 192 or more entries
     - one per 9 cycles
     - every measured interval is 2 cycles (inserts) or 3 (extract-mins) once the request waits, but the search takes one pop at a time between extract and admission, so the heap is busy for 5,040 of 9,240 cycles on the dense bin (``make test``, ``gpf_rates``).
   * - cycles between wavefront passes of one score
     - 4
     - 5.78 (5.55 without the cycles taken by traceback reads)
     - the four-slot round, the four extension lanes and the single-port sequence buffer with lane windows are built. On the random items of ``pea_row_s1`` (up to 700 bases, up to 12% substitutions and 6% indels) long runs stretch the extension beyond three cycles, and the lane windows miss often, because the first diagonal of a lane often lies in another chunk than the one the previous pass left in its window, and each miss stops the lane for its reads (``make test``, ``pea_row_s1``). With the flop buffer and three lanes of four diagonals the same test gave 5.60, and the round with three lanes and the flop buffer 4.99. On the tiles of ``perf_rows_small`` the mean was 4.97, read once by a probe bound to the rows that is not committed, because that test does not report it.
   * - memory read rate at 120-cycle latency
     - 1 beat per cycle
     - 0.992
     - 16 IDs each busy for 129 cycles carry 128 beats per 129 cycles (``make test``, ``dma_all_s1``)
   * - 575 MHz for ``hsl_pea``
     - 0 ps slack
     - +27 ps (small), -205 ps (large)
     - the small build meets the clock by the layout estimate. The latest path of ``pea_large`` runs from ``ext_first_q`` of a row's extension lanes to the address of its sequence buffer RAM. Behind it, the near fold of the chaining control misses by 113 ps from the newest final score in ``final_q``, and ``pea_rmq_upd_key`` misses its 500 ps output budget by 75 ps (``make synth``, runs ``pea_small`` and ``pea_large``). With ideal clocks the PEs' lane banks miss by up to 346 ps from the copies of the bank owner that select the operands of the shared subtractors and comparators. The wavefront compute of a PE has had its two attempts (raw compares of the candidates beside the bounds, and three copies of the bank owner).
   * - 575 MHz for the whole builds
     - 0 ps slack
     - +21 ps (``top_small``), -2 ps (``top_large``)
     - with the rebuilt PE rows merged, ``top_small`` meets by the layout estimate and ``top_large`` misses by 2 ps on a PE of the chaining rescan lane (``sub_chain_sel`` into ``wbuf_q``). Before that merge ``top_large`` missed by 150 ps, with every latest register-to-register path in ``hsl_pea``. ``top_small`` was repeated on the final RTL with the same figures. Both builds miss with ideal clocks, by 1,018 ps (the range tree's update key in the repeat of ``top_small``) and 1,085 ps (``make synth SYNTH_ONLY=top_small`` and ``SYNTH_ONLY=top_large``, synthesis specification, Whole builds).
   * - layout of ``hsl_dma`` in the large build
     - every net routed, no router DRC violation
     - 388 DRC violations
     - two attempts, at 50% core utilization (533 violations) and 35% (388), ``make pnr PNR_ONLY=dma_large``. The violations are spacing faults on M4 and M5 at the right edge of the core, where the unit's pins sit on every track. The final report stops on the shorts among them, so timing and equivalence of the routed unit were not measured.
   * - layout of the whole small build
     - routed, with no negative slack at WC and BC
     - not finished
     - the run of ``make pnr PNR_ONLY=top_small`` was stopped by its time limit of 6,600 s in clock tree synthesis, after 21.6 minutes of macro placement and 54 minutes of global placement on 4 cores of a shared machine. No routed figure, DRC count or equivalence check exists for it. After detailed placement, with ideal clocks, it missed setup at WC by 472 ps from ``u_glb.rbank_q`` into the write data of the path finder's arc cache macro (synthesis specification, Layout).

Features not yet built
----------------------

- The far-range rescan of linear chaining runs in its own lane of 16 PEs (``hsl_pea_pe`` in chaining mode) beside the array, so the chaining arithmetic is duplicated there. The group bank and load port of the array's PEs are built and checked against equation 1 (``pea_group``), but the chaining control drives them idle, because a group operation would advance the PE stages that still hold the window scores of the anchors waiting behind the stalled one.
- The path finder takes chains one at a time (see the chaining rate above). Decoupling it from linear chaining needs a deeper pair-gap window in ``hsl_flt_lc``.
- The coverage, formal and model make targets are not built.

Known weaknesses
----------------

Timing not yet closed or not measured:

- The layout of the large build's ``hsl_spad`` was stopped in global placement at 02:00 UTC, and ``hsl_flt``, ``hsl_tbk``, ``hsl_seq``, ``hsl_gpf``, ``hsl_glb`` and ``hsl_pea`` (1.68 million cells at synthesis) were not laid out, so their routed timing, DRC and equivalence are not known. ``make pnr`` runs them as listed in ``syn/layout/runs.list``.
- The netlist of ``top_small`` was synthesized with 50 ps of hold uncertainty, before the layout SDC gave hold 20 ps. Setup constraints were the same, and synthesis does not repair hold.
- The gate-level run of ``top_smoke`` on the netlist has no bound checkers or probes, because they reach into RTL modules that the flat netlist no longer has. It checks the records and completions of the test only.

- The chaining datapath with its rescan lane meets 575 MHz by the layout estimate (+5 ps ``chain_small``, 0 ps ``chain_large``). With ideal clocks the same runs miss by 257 and 253 ps (``make synth``, runs ``chain_small`` and ``chain_large``). All 200 worst endpoints of both runs are the leaf sums of the far window, reached from the unit input ``array_chain_score`` after its 500 ps input budget. Inside ``hsl_pea`` that input comes from the stage 5 registers of the PEs, so these paths are register to register there. The far store's macro addresses and the row summaries, which missed by up to 1,640 ps before they were driven from registered copies, are no longer among them.
- ``gpf_small`` misses by 4 ps by the layout estimate on the record header into ``glb_wdata``, and with ideal clocks the path finder misses by up to 64 ps (heap level 3 write) in the small build and 18 ps in the large (``make synth``, runs ``gpf_small`` and ``gpf_large``).
- Under ideal clocks these endpoints outside ``hsl_pea`` missed in ``top_small`` after the top-level fixes, before the merge of the rebuilt rows, and must be checked after layout (``make synth SYNTH_ONLY=top_small``, ``unit_*.rpt``). In the merged run the worst of ``hsl_dma`` is -366 ps (the burst queue from ``head_slot_q``), of ``hsl_tbk`` -153 ps (the walker's ``spad_addr_q``) and of the path finder -312 ps (the arc cache's tag lookup).

  - ``hsl_dma``'s AR skid from the ``m_axi_rid`` input (-242 ps), because a freed slot is taken again in the same cycle. The estimate gives that input +498 ps. In ``top_large`` the same path ends in the burst queue from ``head_slot_q`` (-418 ps).
  - the traceback walker's pick of the M candidate (-179 ps, two attempts made), its registered scratchpad address (-141 ps) and, in ``top_large``, the push of a run onto its stack (-268 ps).
  - ``hsl_flt_lc``'s ``window_q_end_q`` from the tile context (-362 ps), the heap's level 7 read (-227 ps), the upper half of a 48-bit counter (-224 ps) and ``hsl_seq_jobs``'s ``fetch_addr_q`` (-147 ps).
  - in ``top_large`` before the fixes, the filter's port registers from a grant of the buffer (-172 ps), through the grant's fan-out to their 272 enables.

Throughput limits:

- A lane window of the sequence buffer holds two chunks of each side, so a lane whose compare lies outside them stops for a refill, for one cycle per RAM read while the read port is free. On the random items of ``pea_row_s1`` a probe bound to the buffer for one run counted 68,713 misses in 27,898 passes, served by 52,426 reads. 55,215 of the misses were on the first compare of a pass, where a lane's first diagonal lies in other chunks than its previous pass left, and 10,485 on the first compare of the second or third diagonal. The first diagonal's positions reach the lanes only in the first extension cycle, so its refill cannot be started earlier. Asking early for the second and third diagonals into a second window per lane side was not built, because it would hide at most those 10,485 misses for 2,048 more flops per row. A move down a side is always a jump, and no chunk is read ahead (design review SB-5). On ``perf_rows_small`` the same probe counted 5,274 misses in 83,517 passes over the four rows. Items of at most 128 bases per side never miss.
- The feeder's two lanes share the one sequence-buffer write port of the array, so the rows take at most one word per cycle even though each lane reads one word per cycle.
- Edit-distance items leave ``hsl_flt_edit`` at most one per three cycles, because each needs a read of its path record through the filter's shared buffer port.
- Traceback's end-queue wait has no counter in ``hsl_prf``. ``perf_rows`` counts it with a probe bound to ``hsl_tbk``.

Verification limits:

- The row test reports the mean interval between passes but does not check each round against the length that the microarchitecture specification gives (PE array, Pass schedule). ``pea_sbuf`` checks the lane cycles of every pass without a miss exactly, on the extension lanes alone.
- ``top_abort`` and ``top_reset_phases`` find a tile's compute phase by polling the counters through the register port, one read every 5 to 10 cycles, so a shorter phase can be missed. The test then fails with "phase not seen" rather than passing without the case.
- Counter 44 (mode dependency stall) is checked only against the sum of the mode switch gaps, because no unit port shows which cycles of a switch wait on a dependency. Counter 45 is exact only while the completion ring never fills. In ``top_cq_full`` it is held between the 2,000 cycles the host keeps the ring full and the ring-full cycles plus one per CQ_HEAD write, because when an entry turns ready is decided inside ``hsl_cmd``. The other row busy, heap and stall counters are compared exactly with probes at unit ports (test plan, Counter checks).
- ``top_random_errors`` still checks the row busy, heap and stall counters against bounds only.
- Counters 37 to 39 (cycles per array mode) are held only to the cycle counter. The mode returns to idle once no tile is in Execute, which is decided inside ``hsl_seq``, and the only port that carries the mode is the sequencer's own mode output, so no independent count is made.
- ``perf_mode`` measures the mode switch with a probe bound inside hsl_seq to the array command and item handshakes, not at the block's ports.
- The bytes of a record whose header write failed are expected from the model's record size. A design that picks another optimal alignment with a different run count would differ there.
- Tests that are not about the IR half run on the small build with eight IR banks per half, so that random tiles do not overflow it. IR overflow is covered by the path finder's tests, ``top_tiles_small`` and ``top_ir_overflow_small``.
- The model predicts IR_OVERFLOW from the anchor links, the chain table, the pair list and the path records, but not from the record area that ``hsl_flt`` assembles in the lower half after graph chaining, because the specification does not say what happens when it fills.
- The pass round of a row is checked by random items with random traceback reads (``pea_row_s1``, ``pea_row_s2``) and with bursts of traceback reads placed in each cycle of the round (``pea_row_steal``), and by the assertions of ``hsl_pea_chk``. The review of the round asked for directed items with scores of one, two and three passes and a long run on the second-to-last pass in both modes (RR-1). They are not written. The random items reach the case, which the row test counts and requires, but the count does not tell the two modes apart.
- The row placement of bubble paths and sequential items, and the waves of a bubble wider than R, are not visible at the ports, so ``top_three_path`` and ``top_bubble_wide`` check records only.
- ``top_kpaths`` reaches the design's pair results only through the record's path, because the path records in the IR half are not visible at the ports.
- No top-level test gives a tile anchors out of order (status BAD_ANCHORS). The reference model predicts that status, but no directed test uses it yet. The filter's unit test covers it (``flt_s1``).
- ``top_chain_overflow`` fills the lower IR half with links, chains and pair results within the first half of the chain stream (review finding PF-1). Whether the first entry that finds no room is a chain or a pair result depends on the order in which ``hsl_flt`` writes them, which is not visible at the ports, so the test does not show on its own that the chain table rather than the pair list overflowed.
- ``top_long_items`` places edits at the 64-base chunk and 128-base word edges of its items, but whether a lane refills its window there is not visible at the ports, so the test checks the records only. The designed items all start at an anchor or a chain end, so their positions in the item are known. Where an indel may be placed at several equal-cost positions, the design can put it elsewhere.
- ``pea_row_s1`` reports the cycles between passes of one score but does not hold them to the 4-cycle budget of review finding DR-9, which is listed above as a missed target.
- Review findings DR-10, DR-11 (utilization), DR-12 and CR-3 name tests that run but miss their targets, as listed above.
- The Verilator build of the traceback testbench (``tbk_vl``) ran past the 600 s wall-clock limit of a test row in a CI run with eight jobs, during the C++ compile of its model, so the default limit (``TEST_TIMEOUT`` in ``scripts/run_one.sh``) is now 1,200 s. The testbench's own cycle watchdog is unchanged. Alone, ``tbk_vl`` built and passed in 185 s.
- The top-level tests run under the simulator only. Only the unit tests also run under Verilator.
- ``make test`` now holds 194 rows. They took 23 minutes with six jobs on this 8-core machine beside other runs, and the whole CI run (lint, test, elab and the mutants) took 23 minutes when it held 176 rows, against the ten minutes that CI aims at. A machine with two cores will take several times as long.

Code:

- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes small register-file macros.
