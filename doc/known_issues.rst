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
   * - ``top_first_error_large``, ``top_first_error_small``
     - the completion names tile 1 as the first failed tile but carries error code TRUNCATED (class RECORD), where the model gives tile 1's CAPACITY (class COMPUTE). Tile 2 of the job has a result capacity of one unit and is refused before Load. The completion keeps the code of the lowest failed index, so the result reported for tile 1 itself is the suspect. Not yet diagnosed.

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
     - 0.216 (large), 0.218 (small)
     - slowest of three 2,000-anchor generator tiles, counter 36 over counter 37 (``make test``, ``perf_lc_large`` and ``perf_lc_small``). The anchor stream waits for the path finder, which takes the next chain only when the pairs of the one before are answered, because ``hsl_flt_lc`` keeps the query ends of the last 16 chains only. A 256-entry chain queue in the path finder raised the small build to 0.259 but overran that window and broke the best graph chain, so it was taken out. Counter 37 also counts the graph chaining pass, so the figure is a lower bound of the rate of the rule. The same tiles run at 1.000 in the chaining unit test, which has no path finder.
   * - chaining rate on tandem-repeat tiles
     - 0.9 anchors per cycle
     - 0.872 (large), 0.021 (small) on the repeat tile of ``perf_lc``, and 0.660 (large) and 0.081 (small) on the period-11 tile of ``pea_chain_large`` and ``pea_chain_small``
     - most anchors of a repeat have valid far predecessors that the bound cannot exclude, so they stall for a rescan of 14 + n cycles (``make test``). In the large build the best predecessor of the ``perf_lc`` repeat lies in the window. Chain scores stay exact.
   * - PE-row utilization on bubble-dense tiles, large build
     - 75%
     - 55.9% (alignment mode 54.1%, edit-distance mode 55.9%)
     - two 4,000-base reads on a bin of 40 listed bubbles (``make test``, ``perf_rows_large``). Edit-distance mode takes 98% of the mode cycles. Each bubble path must run on a row of its bubble's block, so for most of the mode a path waits for its busy row while other rows have nothing to take. Rows hold an end that traceback does not take for 30,584 row-cycles. The small build reaches 76.7% (alignment 90.3%, edit distance 76.1%, ``perf_rows_small``). The split by mode comes from counters sampled every 200 cycles, so it is close but not exact.
   * - AXI bytes against equation 5 as written
     - within 5%
     - 22.1% above at β = 10, 30.9% above at β = 50
     - the packed query (11 to 17% of the bytes) is outside equation 5 (review finding DR-12). With the query counted the excess is 7.2% and 8.1%, made of the 32 B tile descriptor per read, the job descriptor and completion, and anchor arrays padded to 32 B (``make test``, ``perf_traffic_large``, reads of 200 to 400 bases).
   * - extract-min rate of the path finder during a search
     - one per 3 cycles at 192 or more entries
     - one per 9 cycles
     - every measured interval is 2 cycles (inserts) or 3 (extract-mins) once the request waits, but the search takes one pop at a time between extract and admission, so the heap is busy for 5,040 of 9,240 cycles on the dense bin (``make test``, ``gpf_rates``).
   * - cycles between wavefront passes of one score
     - 4
     - 5.60
     - the rows still fetch in rounds of three slots with three extension lanes, so the last M read of a pass returns after its extension has ended. The four-slot round and the four lanes of the microarchitecture specification (PE array, Pass schedule) are not built (``make test``, ``pea_row_s1``).
   * - memory read rate at 120-cycle latency
     - 1 beat per cycle
     - 0.992
     - 16 IDs each busy for 129 cycles carry 128 beats per 129 cycles (``make test``, ``dma_all_s1``)
   * - 575 MHz for ``hsl_pea``
     - 0 ps slack
     - -132 ps (small), -213 ps (large)
     - two attempts made (a copy of the bank owner in every PE, and query bounds tested against the diagonal). The wavefront compute of a PE misses by 53 ps (small) and 20 ps (large). The extension loop through the 2,048-position read mux of the flop sequence buffer misses by 331 ps and 643 ps with ideal clocks (``make synth``, runs ``pea_small`` and ``pea_large``).
   * - 575 MHz for the whole builds
     - 0 ps slack
     - -100 ps (``top_small``), -150 ps (``top_large``)
     - every latest register-to-register path of the estimate is in ``hsl_pea``: a row's query length into the PE lanes, the graph chaining fold and the extension loop (``make synth SYNTH_ONLY=top_small`` and ``SYNTH_ONLY=top_large``, with ``SYNTH_MEMORY_LIMIT=8192``, see below). Paths at the top outside ``hsl_pea`` were changed in the RTL (synthesis specification, Whole builds).

Features not yet built
----------------------

- The sequence buffer of every row is still four 4,096-bit flop arrays (``rtl/pea/hsl_pea_row_sbuf.v``) read by three lanes through 2,048-position muxes, not the single-port RAM with per-lane two-chunk windows of the microarchitecture specification (PE array, Sequence buffer). It holds 65,536 of the 124,898 flops of ``pea_small`` and 262,144 of the 451,181 of ``pea_large`` (``make synth``).
- The four-slot pass round, the four extension lanes and the registered scratchpad requests of the microarchitecture specification (PE array, Pass schedule) are not built. ``pea_spad_req``, ``pea_spad_en``, ``pea_spad_addr`` and ``pea_spad_we`` are still formed from the fetch state in the cycle of the request.
- The far-range rescan of linear chaining runs in its own lane of 16 PEs (``hsl_pea_pe`` in chaining mode) beside the array, so the chaining arithmetic is duplicated there. The group bank and load port of the array's PEs are built and checked against equation 1 (``pea_group``), but the chaining control drives them idle, because a group operation would advance the PE stages that still hold the window scores of the anchors waiting behind the stalled one.
- The path finder takes chains one at a time (see the chaining rate above). Decoupling it from linear chaining needs a deeper pair-gap window in ``hsl_flt_lc``.
- The coverage, formal, pnr and model make targets are not built.

Known weaknesses
----------------

Timing not yet closed or not measured:

- The chaining datapath with its rescan lane meets 575 MHz only by the layout estimate (+5 ps ``chain_small``, +4 ps ``chain_large``). With ideal clocks the same runs miss by 1,456 and 1,640 ps, because the unbuffered row address fans out to the 64 register-file macros of the far store (``make synth``).
- ``gpf_small`` misses by 4 ps by the layout estimate on the record header into ``glb_wdata``, and with ideal clocks the path finder misses by up to 64 ps (heap level 3 write) in the small build and 18 ps in the large (``make synth``, runs ``gpf_small`` and ``gpf_large``).
- Synthesis of either whole build, and of ``rmq_small`` and ``rmq_large``, stops in ``hsl_rmq``: level 4 of the range tree is a 64 by 74-bit flop memory (4,736 bits), over the 4,096-bit limit of a flop memory. The whole-build figures were measured with ``SYNTH_MEMORY_LIMIT=8192``.
- Under ideal clocks these endpoints outside ``hsl_pea`` miss in ``top_small`` after the top-level fixes and must be checked after layout (``make synth SYNTH_ONLY=top_small``, ``unit_*.rpt``):

  - ``hsl_dma``'s AR skid from the ``m_axi_rid`` input (-242 ps), because a freed slot is taken again in the same cycle. The estimate gives that input +498 ps. In ``top_large`` the same path ends in the burst queue from ``head_slot_q`` (-418 ps).
  - the traceback walker's pick of the M candidate (-179 ps, two attempts made), its registered scratchpad address (-141 ps) and, in ``top_large``, the push of a run onto its stack (-268 ps).
  - ``hsl_flt_lc``'s ``window_q_end_q`` from the tile context (-362 ps), the heap's level 7 read (-227 ps), the upper half of a 48-bit counter (-224 ps) and ``hsl_seq_jobs``'s ``fetch_addr_q`` (-147 ps).
  - in ``top_large`` before the fixes, the filter's port registers from a grant of the buffer (-172 ps), through the grant's fan-out to their 272 enables.

Throughput limits:

- The feeder's two lanes share the one sequence-buffer write port of the array, so the rows take at most one word per cycle even though each lane reads one word per cycle.
- Edit-distance items leave ``hsl_flt_edit`` at most one per three cycles, because each needs a read of its path record through the filter's shared buffer port.
- Traceback's end-queue wait has no counter in ``hsl_prf``. ``perf_rows`` counts it with a probe bound to ``hsl_tbk``.

Verification limits:

- ``top_abort`` and ``top_reset_phases`` find a tile's compute phase by polling the counters through the register port, one read every 5 to 10 cycles, so a shorter phase can be missed. The test then fails with "phase not seen" rather than passing without the case.
- The row busy, heap and stall counters are checked at the end of ``top_random_volume`` only against bounds (at most the cycle counter, a heap maximum of at most 256, heap-full cycles only with a full heap, counters of absent rows at 0), because the testbench sees no row, heap or stall event at the ports. The byte, tile, job and anchor counters are compared exactly.
- ``perf_mode`` measures the mode switch with a probe bound inside hsl_seq to the array command and item handshakes, not at the block's ports.
- The bytes of a record whose header write failed are expected from the model's record size. A design that picks another optimal alignment with a different run count would differ there.
- Tests that are not about the IR half run on the small build with eight IR banks per half, so that random tiles do not overflow it. IR overflow is covered by the path finder's tests, ``top_tiles_small`` and ``top_ir_overflow_small``.
- The model predicts IR_OVERFLOW from the anchor links, the chain table, the pair list and the path records, but not from the record area that ``hsl_flt`` assembles in the lower half after graph chaining, because the specification does not say what happens when it fills.
- The row placement of bubble paths and sequential items, and the waves of a bubble wider than R, are not visible at the ports, so ``top_three_path`` and ``top_bubble_wide`` check records only.
- ``top_kpaths`` reaches the design's pair results only through the record's path, because the path records in the IR half are not visible at the ports.
- After a chain-table or pair-list overflow in hsl_flt, the chain stream to the path finder is closed with LAST at the end of linear chaining (review finding PF-1), but no directed test overflows the chain table.
- The top-level tests run under the simulator only. Only the unit tests also run under Verilator.
- ``make test`` now holds 176 rows, and the whole CI run (lint, test, elab and the 30 mutants) took 23 minutes on eight cores, against the ten minutes that CI aims at. A machine with two cores will take several times as long.

Code:

- hsl_pea_row.v holds about 700 lines of logic, over the 600 of the house rule.
- Port widths of hsl_gpf, hsl_pea, hsl_rmq, the sequencer's feeder, and the filter files other than ``hsl_flt_port.v``, ``hsl_flt_wb.v``, ``hsl_flt_gc.v`` and ``hsl_flt_align_items.v`` are still literal numbers rather than the named widths of ``rtl/include``.
- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes small register-file macros.
