Known issues
============

Each entry is one line with its reason. A test listed in ``dv/known_failures.list`` with the targets it misses is reported by ``make test`` (or ``make test-long``) as a known failure and does not fail the target, as long as those misses are its only failure (``doc/test_plan.rst``, Known failures). Figures name the make target that measured them. The measurements behind each cause are in the specification section named.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - reason
   * - ``gpf_rates_s1701``, ``gpf_rates_s501``
     - search pace of 9.18 and 9.07 cycles per extract-min on the dense bins of seeds 1701 and 501 against 9 (missed target), at the buffer's read latency of five cycles (9.04 on seed 1701 at four). Traced on that bin, a settled pop with one kept insert takes 8 cycles from its extract to the next (vertex entry, edge word, admission, insert, then the heap's 3-cycle rule after the insert), each further insert 2 more, and a discarded pop 5. This bin discards 36 of 467 pops, fewer than the others, so its pace is set by the settled pops (path finder specification, Search). The 20 sweep seeds of ``gpf_rates`` gave 8.41 to 9.18 at five cycles of latency (``make test-seeds``), and 8.33 to 9.04 at four. The pair results equal the model.
   * - ``perf_lc_repeat_small``
     - chaining rate on the tandem-repeat tile below 0.9 anchors per cycle (missed targets). The record equals the model.
   * - ``perf_rows_large``
     - PE-row utilization of the large build below 75% in alignment mode (missed targets). Every record equals the model.
   * - ``perf_rows_read1700_large``, ``perf_rows_read1700_large_s2``, ``perf_rows_read1700_large_s3``
     - PE-row utilization in alignment mode of 0.307, 0.348 and 0.331 on one read of about 1,700 bases (missed targets). Every record equals the model.
   * - ``perf_rows_read1300_small``, ``perf_rows_read1300_small_s3``
     - PE-row utilization in alignment mode of 0.736 (seed 1), and 0.545 whole and 0.535 in edit-distance mode (seed 3), on one read of about 1,300 bases (missed targets). Every record equals the model.
   * - ``perf_rows_sweep_large_s1`` to ``perf_rows_sweep_large_s12``
     - PE-row utilization below 75% in alignment mode on all twelve tiles, and overall and in edit-distance mode on seeds 1, 6, 7, 8, 10 and 12 (missed targets). Every record equals the model. The rows run in ``make test-long``.
   * - ``perf_traffic_small_b10``, ``perf_traffic_small_b50``, ``perf_traffic_large_b10``, ``perf_traffic_large_b50``
     - AXI bytes above equation 5 as written, because the packed query is outside it (missed targets). Every record equals the model. The large rows run in ``make test-long``.

Failures on further seeds
~~~~~~~~~~~~~~~~~~~~~~~~~

The seed sweep of ``make test-seeds`` has run on unit rows only, never on the top-level rows. A first sweep of 20 seeds covered the simulator rows from ``rst_sync_2`` to ``tbk_s2`` on the RTL before the item supply and the bank groups. It failed ``cmd_s1``, ``cmd_s2``, ``cmd_small_s3``, ``dma_all_s1``, ``flt_s2``, ``flt_small_s6`` and ``flt_stress_s4`` on some seeds, each a fault of the testbench that was corrected (seed 401 of ``cmd_s1`` and seed 701 of ``dma_all_s1`` have rows of their own), and ``glb_s1``, ``glb_small_s2``, ``flt_edit_port_s3`` and ``flt_edit_port_small_s5``, whose units were then rewritten. On the final RTL, ``make test-seeds TEST_FILTER='^(glb_s1|glb_small_s2|flt_edit_port_s3|flt_edit_port_small_s5|flt_s1|flt_s2|flt_stress_s4|flt_small_s6|flt_align_rate|flt_edit_rate|gpf_rates|dma_all_s1)$'`` passed 238 of 240 runs. The two failures are ``gpf_rates`` on seeds 1701 and 501, listed above. A sweep of ``pea_sbuf_s1`` and ``pea_sbuf_s2`` failed seed 1601 on a fault of the design, a lane window that stepped in the cycle of a load kept the previous item's upper chunk and ended an extension early, which is fixed with the row ``pea_sbuf_s1601``, and seed 1101 on a reset case drawn with no word, a fault of the testbench that is fixed with the row ``pea_sbuf_s1101``. Both rows then passed their 20 seeds. The other ``tbk_*``, ``*_rs`` and Verilator unit rows have not been swept, and no top-level test was found that reaches the window fault.

On the final RTL the simulator's top-level rows were swept on further seeds. ``make test-seeds SEEDS=3 SEEDS_LARGE=1 TEST_FILTER='^top_.*_small$'`` ran the 51 small-build rows on seeds 101, 201 and 301 (102, 202 and 302 for ``top_kpaths_small``) and passed 152 of 153 runs. ``make test-seeds SEEDS=3 SEEDS_LARGE=1 TEST_FILTER='^top_.*_large$'`` ran the 47 large-build rows of ``dv/tests_long.list`` on seed 101 and passed all 47. The one failure, ``top_many_items_small`` on seed 101, was the test's own check of its stimulus: the drawn read gave 2.8 ring turns per row against the three that the test asks for, and the record equalled the model. The test now draws such a read again, and ``top_many_items_small`` then passed seeds 101 to 1001. The ``perf_*`` and Verilator top-level rows have not been swept.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 26 12 24 38

   * - target
     - required
     - best measured
     - reason and make target
   * - chaining rate on tandem-repeat tiles
     - 0.9 anchors per cycle
     - 0.021 (small, ``perf_lc_repeat_small``), and 0.688 and 0.082 on the period-11 tile (``pea_chain_large``, ``pea_chain_small``)
     - repeat anchors have valid far predecessors that the range bound cannot exclude, so each stalls for a rescan of up to 68 (large) or 77 (small) cycles (microarchitecture specification, Linear chaining and the range query). ``make test``.
   * - PE-row utilization on bubble-dense tiles, large build
     - 75% in each mode
     - 87.1% whole, alignment mode 63.5%, edit-distance mode 87.7% (alignment mode takes 3,425 cycles, 7,678 before the walked-run store)
     - measured on two reads of 3,671 and 3,644 bases, each the whole haplotype of its bin. The filter supplies one alignment item per cycle (``flt_align_rate``), and the items enter at 4.3 and 5.3 cycles per item as rows free. Each tile's alignment mode (1,624 and 1,807 cycles) ends in a drain of about 680 cycles behind its longest items (353 and 720 cycles of computing), and rows sit idle for 13,431 row-cycles while alignment items wait in the second slot of busy rows, which they never leave (review finding RP-7). Two attempts were made: the item supply at one item per cycle (from 37.1%), and eight traceback walkers instead of four, which shortened alignment mode on the short-bubble tiles by 11% but did not raise the figure and was not kept (microarchitecture specification, Rows and items, Alignment items). ``make test`` (``perf_rows_large``).
   * - PE-row utilization on bubble-dense tiles with one shorter read
     - 75% in each mode
     - large, one read of 1,699 to 1,703 bases: whole 0.773, 0.889 and 0.904, alignment mode 0.307, 0.348 and 0.331, edit-distance mode 0.800, 0.918 and 0.943 (seeds 1 to 3). Small, one read of 1,298 to 1,304 bases: whole 0.847, 0.990 and 0.545, alignment mode 0.736, 0.762 and 0.750, edit-distance mode 0.914, 0.996 and 0.535
     - edit-distance mode is 95% of the cycles or more, and its rows idle while nothing waits in the scheduler, behind the mode's last long items. On seed 1 of the large build that is 42,823 of the 44,106 idle row-cycles, against 235 idle while items waited, 196 waiting for a feed command and 601 with a feed in flight. A tile ends badly in two ways. Items of 3,000 to 7,000 cycles (6,125 at most on that seed) from searched pairs of the last passes start late, because the passes order the items by query gap, which says little of their run time. Or one item runs for most of the mode, such as a pair of query gap 597 to 654 bases with paths of 81 to 149, whose wavefront takes about 60,000 cycles, which no order of the items can hide (32,922 cycles on seed 3 of the small build, which bounds its mode at 0.565). Alignment mode has about 100 items here, six per row in the large build, and ends in a drain of about 480 of its 780 cycles. ``make test`` (``perf_rows_read1700_large*``, ``perf_rows_read1300_small*``).
   * - PE-row utilization on the sweep of bubble-dense tiles, large build
     - 75% in each mode
     - overall 0.635 to 0.866 with 6 of 12 tiles below 75%, edit-distance mode 0.638 to 0.875 with the same 6 below (seed 1 at 0.74999), alignment mode 0.398 to 0.494 with all 12 below. The lowest tile (seed 8) has a read of 1,686 bases on a bin of 185 vertices, 12,088 bases and 45 listed bubbles.
     - one tile per seed of the kind that the test plan gives for ``perf_rows_sweep``, reads of 1,642 to 1,779 bases on bins of 41 to 52 listed bubbles with alleles of 50 to 160 bases. Edit-distance mode takes 97% to 99% of the cycles of the two modes. Its miss comes from the order of the items, not their run times. On every tile the any-order bound that ``perf_rows`` prints is 0.997 or more, and a list schedule of the measured items in their take order comes within 0.002 of the measured figure. Taken longest first by their measured run times, the same items would reach 0.905 to 0.999, but a run time is known only when the item ends. Of the orders by keys known before an item runs, the longer of query and path first gives 0.695 to 0.939 (5 of 12 below 75%), and the squared difference of the two lengths plus three times the longer gives 0.797 to 0.967 (none below). Both figures sort single items, which passes of whole pairs only approximate. Such a key needs the path lengths of a pair when its pass is set, which the path finder's pair result does not carry (review finding ES-3), and that change to the plan was not made. Alignment mode holds 121 to 174 items, 8 to 11 per row, and ends in a drain of 474 to 876 cycles after its last item enters, as on the shorter reads above. ``make test-long`` (``perf_rows_sweep_large_s1`` to ``_s12``).
   * - AXI bytes against equation 5 as written
     - within 5%
     - 23.0% and 28.2% (small, β = 10 and 50), 22.1% and 28.0% (large)
     - the packed query is outside equation 5 (review finding DR-12). With it counted the excess is 0.85% and 3.2% (small) and 0.4% and 1.7% (large), all of it 32 B alignment. ``make test``, ``make test-long``.
   * - cycles between wavefront passes of one score
     - 4
     - 5.80 (5.55 without the cycles taken by traceback reads)
     - long runs stretch extension past three cycles and the sequence buffer's lane windows miss on random items (microarchitecture specification, Sequence buffer). ``make test`` (``pea_row_s1``).
   * - memory read rate at 120-cycle latency
     - 1 beat per cycle
     - 0.992
     - 16 IDs each busy for 129 cycles carry 128 beats per 129 cycles. ``make test`` (``dma_all_s1``).
   * - layout of ``hsl_glb``
     - every net routed, no negative slack at WC and BC
     - global routing failed on congestion in both builds, with the bank groups stacked as lines around a port band: ``glb_small`` with 366,200 tracks of overflow and -0.2 ps of setup at WC after clock tree synthesis, ``glb_large`` with 539,837 and -1.7 ps
     - the flat pipelined buffer stopped in global placement with the worst 1% of the die at 2.84 times its tracks, and the single-cycle buffer before it missed by 1,481 ps. The buffer is now built as four bank groups with their macros placed by group in the corners of the core. Both runs on that RTL failed where the port side meets the crossing words of the four groups in the middle of the core, and a port side spread between the groups is an RTL change. ``make pnr-runs PNR_ONLY="glb_large glb_small"`` (synthesis specification, Layout).
   * - layout of ``hsl_spad`` with its 16 slices in the large build
     - every net routed, no negative slack at WC and BC
     - stopped in clock tree repair at -1,961 ps setup
     - with the slices as blocks and the unit's ports on the edge of a 1,236 um die, the paths from the edge to the slices dominate, which the build does not have, because each slice sits beside its row. ``spad_slice_large`` and ``spad_net_large`` pass and sign off the unit, and the whole-unit run is no longer in ``make pnr`` (synthesis specification, Layout).
   * - layout of the whole small build
     - routed, with no negative slack at WC and BC
     - not run
     - two flat runs on older RTL stopped in clock tree synthesis and global placement. The hierarchical run (``make pnr-blocks PNR_ONLY=top_blocks_small``) was not made, because it places ``glb_small`` as a block, whose layout fails, and the flat run was not made again, because it needs the whole machine for hours (review finding LR-5). Every other block of the hierarchical run passes on the final RTL (synthesis specification, Layout).
   * - layout of the array's glue (``hsl_pea`` around its chaining control and rows)
     - routed, with no negative slack at WC and BC
     - global routing failed after timing repair: at 35% utilization, -3,420 ps of setup and -708 ps of hold after clock tree synthesis by the repair's estimate, and 6% of the die over capacity after 154,365 repair buffers
     - ``pea_glue_small`` places ``pea_chain_small`` and ``pea_pes_small`` as blocks with the four row controllers flat around them. At 50% its wires over the blocks overflowed M6 and M7 (32% of the die). At 35% the clock tree reached about 2,100 ps at the array block, and the worst paths run from a row controller's ``state_q`` to the array block (-1,993 ps) and to the output ``pea_spad_wdata`` (-3,420 ps). Whether the floorplan or the RTL must change has not been found. The large build's chaining control does not elaborate at one row, and its row controllers differ by a ``ROW_INDEX`` parameter, so they cannot share one block. ``make pnr-runs PNR_ONLY=pea_glue_small`` (synthesis specification, Layout).

Weaknesses
----------

Design:

- The first anchor of linear chaining issues ``HSL_GLB_RD_LAT`` + 2 cycles after the LC command is taken, because the anchor stream starts its reads then (review finding PB-9). The 3-cycle mode switch is measured to the command.
- Each path lane keeps its own word store, so a bubble whose paths go to both lanes reads its shared words twice (review finding PF2-2).
- The edit-distance pass order keys on the query gap, not the run time of the items, so a short gap with a long allele can run last (review finding ES-3). The tiles of ``perf_rows_sweep`` have such pairs, and the order costs them the target on half of the twelve seeds (Missed targets).
- A long edit-distance item can wait in a busy row's second slot behind another long item while the filter still supplies items (microarchitecture specification, Rows and items).
- An alignment item placed in a busy row's second slot is never taken over, because traceback needs every row's ends in item order (review finding RP-7).
- Before the first alignment item, the back-pointer walk of the best graph chain and the record path read one chain word at a time, about 27 cycles per chain of the best graph chain (1,077 cycles for 40 chains, ``flt_align_rate``), while the rows wait in chaining mode (review finding SG-5).
- A chain is walked into the anchor list only once its end anchor has arrived, so a tile whose only chain holds 4,096 anchors waits about 4,100 cycles from the ALIGN command to its first item (``flt_align_rate``).
- The filter's link and list RAMs are sized for the anchor limit in both builds and add 64 macros and about 13,900 um2 to ``hsl_flt`` (``make synth``, synthesis specification).
- A tile's Execute starts only after the Execute of the tile before has ended, so chaining of one tile does not overlap graph chaining of the one before.
- The feeder's three lanes share the array's one sequence-buffer write port, so the rows take at most one word per cycle.
- The scheduler feeds the lowest row that needs a feed, not the oldest item, so the item that traceback merges next can wait behind later feeds. Not measured apart.
- Traceback's end-queue wait has no counter in ``hsl_prf``. ``perf_rows`` counts it with a probe.

Timing and layout:

- ``glb_large``, ``glb_small``, ``top_small`` and ``top_blocks_small`` have no layout on the final RTL and the present constraints. The buffer's lines are a listed miss (Missed targets), ``top_blocks_small`` places ``glb_small`` as a block, and the flat whole small build needs the whole machine for hours (synthesis specification, Layout).
- The budget of the large build's reset distribution between the synchronizer and the units is argued, not measured, because no run lays out the top's reset net.
- The buffer's layout still fails global routing on congestion in both builds with its bank groups stacked as lines around a central port band (``syn/layout/glb_macros.tcl``, ``glb_pins.tcl``): ``glb_small`` with 366,200 tracks of overflow against 1,230,096 for the corner layout, ``glb_large`` with 539,837, both now in the channels of the two lines beside the band, where placement puts the groups' read muxes (synthesis specification, Layout). No routed figure, hold figure or equivalence result exists for either build.
- The narrowest routed margins are +4.5 ps of setup at WC in ``pea_row_large``, from the input ``pe_lane_query`` into the sequence buffer macro's address, and +4.6 ps of hold at BC in ``pea_chain_large``, into a rescan state macro (``make pnr-runs``). A small change to either unit may need its layout settings changed again.
- ``make synth`` on the final RTL meets on both whole builds (``top_large`` +14 ps, ``top_small`` +38 ps, commit e8499d7). The unit lines of ``flt``, ``glb`` and ``gpf`` met on the RTL before the last changes to ``hsl_cmd`` and ``hsl_dma``, which they do not read. The other unit lines were last run on earlier RTL of their units (synthesis specification, Results per unit).
- With ideal clocks ``flt_large`` misses by 979 ps on the read address of the filter's link RAM, whose 32 macros the layout estimate buffers (``make synth``, synthesis specification, Results per unit). Routed, ``flt_large`` and ``flt_small`` meet with +118.7 and +102.9 ps at WC (``make pnr-runs``).
- With ideal clocks the whole builds miss by 877 ps (small) and 1,538 ps (large) on macro fan-outs that the layout buffers (the link RAM's read address in the filter, the rescan store's read address, the range tree's level write data), so the routed timing decides them (``make synth``, synthesis specification, Whole builds).
- Several ideal-clock endpoints of ``tbk``, ``rmq``, ``gpf``, ``dma`` and ``seq`` spend their time in unbuffered fan-out and were left to routed timing (synthesis specification, Closure of the unit paths).
- Only one of the 16 rows of PEs and row controllers is laid out, because the large build's PE array is laid out by its parts.
- Unit ports are timed against a port clock with the mean insertion delay of the unit's own tree, which no whole-build layout has confirmed.
- ``pea_glue_small`` has not been laid out again since the clock tree report was mended and the blocks' clock pins were left out of the port reference, so no port path of a parent with the small build's blocks has been read after clock tree synthesis. In its last run ``syn/layout/port_latency.tcl`` moved 28,746 port delays to a register clock pin, yet the worst output path after clock tree synthesis was timed against the ideal port clock. The only path report that run left after clock tree synthesis was the stage's own, which the flow writes before that script runs. A small parent with two blocks times its ports against ``clk`` at a register of its own at both corners in every stage from clock tree synthesis to the final report (synthesis specification, Layout, Setup and Hardened blocks).
- The gate-level run of ``top_smoke`` has no bound checkers, because they reach into RTL modules that the flat netlist no longer has.

Verification:

- Nothing in the design checks that an anchor is well-formed (algorithm specification, Anchors and tiles), which software must ensure. An anchor past the end of its query reaches the filter, and the record's trailing soft clip is then the query length less the anchor's ``q_end`` modulo 2^28, with status OK. A query of 2 bases with an anchor at ``q_end`` 4 gave a clip of 268,435,454 in the filter's unit test. The filter's unit testbenches draw only well-formed tiles and fail any other tile when it is loaded.
- Item sides over 4,095 bases run at the top level only in ``top_long_bridge``, and no test runs a bridge path longer than 65,535 bases, which the 20-bit graph distance allows (review finding AW-3).
- Round lengths are held to the specification only on the directed items of ``pea_row_round``, not on rounds with traceback reads or sequence-buffer misses.
- Counter 44 is checked only against the sum of the mode switch gaps, counter 45 is exact only while the completion ring never fills, and counters 37 to 39 are held only to the cycle counter, because none of them is visible at a unit port.
- ``top_random_errors`` checks the row busy, heap and stall counters against bounds only.
- The ``hsl_dma`` unit testbench kills job slots and halts the write engine only in its ``dma_kill_*`` and ``dma_halt_*`` rows. The ``dma_all_*`` rows keep ``rd_kill`` low and draw no completion write error. Its kill driver imitates how ``hsl_cmd`` holds and releases ``rd_kill``, so the timing of a real abort against the read engine is checked at the top level alone (``top_abort_reads``, ``top_fatal_halt``).
- The item cycles that ``perf_rows`` prints pair each end with the last take on its row, so they are printed as medians and not checked.
- ``perf_mode`` measures the mode switch with a probe inside ``hsl_seq``, not at the block's ports.
- The bytes of a record whose header write failed are expected from the model's record size, so a design that picks another optimal alignment would differ there.
- The model decides a record area overflow from its own CIGAR runs, so ``top_record_area`` builds its edge tiles from items with a unique alignment.
- Tests that are not about the IR half run the small build with eight IR banks per half, so that random tiles do not overflow it.
- ``seq_large_s1`` does not require a sequential item to be placed while a bubble path waits, because with 16 rows an idle row takes the path over at once.
- No test builds review finding ST-3 (two feeder writes to one row between two takes). ``hsl_pea_row_sbuf_chk`` asserts the bound in every top-level test.
- ``top_kpaths`` sees the pair results only through the record's path, and ``top_chain_overflow`` cannot show alone which table overflowed, because both are inside the IR half.
- BAD_ANCHORS over IR_OVERFLOW is checked at the top level only for a record area overflow.
- ``top_long_items`` cannot see whether a lane refills its window at a chunk edge, so it checks records only.
- Path record writes of ``top_ir_one_bank`` wait for their bank only in the large build (8 or 9 of about 3,000), and no feeder read of a path record comes within 16 cycles of its write, so that hand-over is exercised less closely than the record header's.
- The large build's top-level testbench does not run under Verilator, so coverage takes its points from its translation alone. They are exactly the small build's points.
- The Verilator top-level rows run the small build only, with random knobs from Verilator's seed, so they see other tiles than the simulator rows of the same name.
- The whole global buffer (``glb_*``), ``pea_mode`` and ``pea_group`` testbenches have no Verilator row.
- The test plan's cover points on anchor candidates, the log2 table, bridges, graph chaining and topology have no covergroup, and the covergroups sample the model's view of a tile.
- Five covergroup bins are reached by no Verilator row and are excluded with reasons in ``dv/coverage_exclusions``.
- Modules of instances and assignments only (``hsl_cmd``, ``hsl_dma``, ``hsl_seq``, ``hsl_pea_array``, ``hsl_top`` and the build tops) have no line point, because Verilator counts procedural blocks. No toggle coverage was run.
- The large build's top-level rows other than ``perf_rows_large``, ``perf_lc_large``, ``perf_lc_repeat_large`` and ``top_long_overflow_large`` run only in ``make test-long``, outside CI (test plan, Test runs). Their small-build rows run in CI.
- CI runs every row on one seed. The further seeds of ``make test-seeds`` run outside CI, and their failures are listed above.

Formal:

- Mutant m037 is waived. Its miter ``flt_fold_rank`` passes to a depth of 10 cycles only, because abc pdr did not finish in 20 minutes.
- ``tbk_store_progress`` is bounded at 28 cycles, at 3 rows and 2 walkers with the walkers replaced by a stand-in.
- ``dma_rd_order``, ``dma_rd_kill`` and ``tbk_merge_order`` are bounded at 12, 13 and 16 cycles, which reach a few bursts, not a full reorder buffer.
- The proofs check safety only, so a fault that stops delivery is left to the tests' cycle watchdogs.
- ``dma_rd_order`` covers the two data clients. The fill port, the dones and the response codes are proved by ``dma_rd_kill`` alone, within its 13 cycles.
- ``dma_rd_kill`` proves the read engine's side of an abort with the kill left free. ``cmd_complete_order`` ties the ABORT register write low and leaves the read kill open, so the raising of the kill by the ABORT's B handshake and its release when the job's result is taken are checked in simulation only (``top_abort_reads``). So are the tile descriptor queue and the load dropping the zero beats of a killed job.
- The properties of ``dma_rd_kill`` have no concurrent assertion in ``hsl_dma_chk``, which does not see ``rd_kill``, so they do not run in simulation.
- ``fifo_order`` proves the flop form of ``hsl_fifo``. The RAM form is checked in simulation only.
- ``heap_count`` sees only the heap's ports, so its subtree counts are asserted in simulation only.
- ``glb_grant`` does not prove the bounded wait, which follows from ``arb_age_wait``.
- ``glb_visible`` is bounded at 9 cycles, which holds reads granted in the first three cycles after reset, with a write one cycle before in any group. It checks bit 0 of each word, and ``hsl_glb_chk`` compares whole words in simulation.
- ``spad_ring_owner`` proves one row's ring, not the separation of rows.
- No proof covers the owner of the PE array between the chaining control and the rows, because ``hsl_pea`` is too large for the engines.

Code:

- The RAM wrapper picks macros by bit area only, so the range tree's bottom level becomes small register-file macros.
- The proof harnesses of ``dv/formal`` repeat the reference queues of ``hsl_fifo_chk``, ``hsl_skid_chk`` and ``hsl_dma_chk``, because the proofs take only immediate assertions.
