Synthesis and timing
====================

Every unit is synthesized alone at the sizes of both builds, and each build is also synthesized whole from ``hsl_top_small`` and ``hsl_top_large``. All runs target the 575 MHz clock (1.739 ns) at the ASAP7 slow corner, and the clock is never relaxed to make a unit pass. The tool, its version and its options are described in ``tools/README.rst``.

Setup
-----

We use the same library set and constraints for every run.

- Standard cells are the RVT libraries of the slow corner (SS, 0.63 V, 100 C): AO, INVBUF, OA, SEQ and SIMPLE. These are the libraries that the layout uses for its WC corner.
- The cells that the layout does not place are left out: the ``x1p`` and ``xp`` sizes, scan flops (``SDF*``) and integrated clock gates (``ICG*``).
- SRAM and register-file macros stay black boxes. Their timing comes from the fakeram and fakeregfile Liberty files, so a path into or out of a macro is timed against its own setup and clock-to-output figures.
- Constraints come from ``syn/hsl_top.sdc``. The clock has 50 ps of uncertainty, and every data port has a 500 ps input or output budget, so a path from an input straight to an output has about 690 ps.
- Unit ports are constrained as if they were block ports. A path that crosses two units at the top level is therefore checked in two halves of 500 ps.

The runs are listed in ``syn/units.list``, one line each, with the top module, its parameters and its file lists. ``make synth`` runs them all and fails if any run fails or its reports cannot be read. ``make synth SYNTH_ONLY="pea_small flt_large"`` runs a subset. Netlists and reports go to ``build/synth/<run>/``, and ``build/synth/summary.rst`` collects the figures.

Reading the figures
-------------------

The slack in the tables is the one that synthesis optimizes against. It includes an estimate of the placed wires, the clock tree and the port buffers. Synthesis trades any spare time for area, so a path that meets the clock normally ends within a few tens of picoseconds of zero. A slack close to zero is not a warning sign. A negative slack means that synthesis could not close the path.

Depth is the number of logic cells on the latest path, without the launching flop or macro. At this corner a cell costs 30 to 60 ps, so a register-to-register path of more than about 35 cells is close to the limit.

Each run also times the netlist with ideal clocks and unbuffered fan-out. That figure is pessimistic on nets with a high fan-out, which the layout buffers, and it is kept in ``summary.rst`` only as a cross-check.

Results per unit
----------------

The figures below are from one ``make synth`` run of all unit lines in ``syn/units.list``. Area includes the macros. Each row is measured again by ``make synth SYNTH_ONLY=<run>``.

==========  ========================  =========  =========  ======  ==========  ==========  =====
Run         Parameters                Cells      Registers  Macros  Area (um2)  Slack (ps)  Depth
==========  ========================  =========  =========  ======  ==========  ==========  =====
dma_small   GLB_ROW_W=8               19,860     5,360      4       4,040       14          34
dma_large   GLB_ROW_W=10              20,102     5,424      4       4,076       76          16
cmd_small   ROWS=4, GLB_ROW_W=8       11,995     3,362      0       1,746       8           31
cmd_large   ROWS=16, GLB_ROW_W=10     11,975     3,362      0       1,745       3           31
glb_small   GLB_ROW_W=8               79,833     746        32      97,626      5           14
glb_large   GLB_ROW_W=10              87,577     778        128     363,338     1           12
seq_small   ROWS=4, GLB_ROW_W=8       49,795     11,204     0       7,247       3           37
seq_large   ROWS=16, GLB_ROW_W=10     64,927     14,856     0       9,448       10          34
rmq_small   WINDOW=48                 26,732     6,908      136     18,229      21          20
rmq_large   WINDOW=192                26,662     6,908      136     18,231      15          20
pea_small   ROWS=4                    709,261    125,751    8       100,602     -225        49
pea_large   ROWS=16                   2,658,537  460,505    20      370,125     -416        51
spad_small  ROWS=4                    8,661      135        40      61,775      60          25
spad_large  ROWS=16                   34,212     533        160     247,158     8           24
gpf_small   ROWS=4                    80,425     20,786     4       22,867      16          35
gpf_large   ROWS=16                   79,824     20,791     7       31,102      8           28
tbk_small   ROWS=4                    24,489     6,171      0       3,625       42          28
tbk_large   ROWS=16                   36,210     9,375      0       5,398       6           29
flt_small   ROWS=4, GLB_ROW_W=8       36,412     9,151      0       5,894       22          33
flt_large   ROWS=16, GLB_ROW_W=10     36,368     9,151      0       5,885       7           28
prf_small   ROWS=4                    8,851      1,946      0       1,400       6           34
prf_large   ROWS=16                   12,638     2,738      0       1,978       15          36
==========  ========================  =========  =========  ======  ==========  ==========  =====

The longest run was ``pea_large`` at 392 s. All runs together took 11 minutes on 8 threads.

Failing paths
-------------

Among the unit runs, only ``hsl_pea`` misses the clock. In the large build the miss is beyond what synthesis can recover, so it stops aiming at the clock on that unit. The worst paths are listed below.

=========  ==========  =====  ==================================================  ===============================================
Run        Slack (ps)  Depth  Start                                               End
=========  ==========  =====  ==================================================  ===============================================
pea_large  -416        51     ``g_row[7].u_row.ext_count_q[2]``                   ``g_row[7].u_row.lane_m_q[11]``
pea_large  -271        18     ``g_row[4].u_row.fetch_prologue_q``                 ``pea_spad_req[4]`` (output)
pea_large  -264        22     ``g_row[14].u_row.fetch_prologue_q``                ``pea_spad_addr[490]`` (output)
pea_large  -258        19     ``g_row[0].u_row.fetch_pass_q``                     ``pea_spad_req[0]`` (output)
pea_small  -225        35     ``u_chain.op_q[0]``                                 ``u_chain.g_pe[21].u_pe.dq1_q``
pea_small  -213        49     ``g_row[1].u_row.ext_count_q[1]``                   ``g_row[1].u_row.lane_m_q[1]``
pea_small  -173        17     ``g_row[0].u_row.fetch_pass_q``                     ``pea_spad_addr[7]`` (output)
=========  ==========  =====  ==================================================  ===============================================

The three groups have separate causes.

- Wavefront extension in ``rtl/pea/hsl_pea_row.v``. ``ext_count_q`` selects the PE through ``pe_index``, and ``lane_m_q`` is then updated at that index with the extension run. A variable-index read, an add and a variable-index write fall in one cycle. The index should be decoded one stage earlier, or the update should be split over two stages.
- Scratchpad requests in ``rtl/pea/hsl_pea_row.v``. ``pea_spad_req`` and ``pea_spad_addr`` are built combinationally from ``fetch_prologue_q`` and ``fetch_pass_q``, and 17 to 22 cells do not fit the 500 ps output budget. These outputs should be registered.
- Anchor broadcast in ``rtl/pea/hsl_pea_chain.v`` and ``rtl/pea/hsl_pea_chain_pe.v``. ``op_q[0]`` drives every PE of the array, and each PE subtracts query ends into ``dq1_q`` (33 bits) in the same cycle. An earlier run missed in the same way on ``gamma_q`` feeding the 16 by 16 multiply into ``product3_q``. A registered copy of the broadcast fields per row would take the fan-out off the arithmetic.

The size of ``hsl_pea`` also needs attention. At 2.66 million cells and 460,000 flops in the large build it holds about 87% of the cells of all large-build units together.

Close paths
-----------

These paths meet the clock but have little room to spare. Their slack is within 25 ps and the depth is 30 cells or more, so a small change can push them over.

- ``rtl/seq/hsl_seq_load.v``: ``ir_product_q`` (37 cells, 3 ps in the small build).
- ``rtl/seq/hsl_seq_jobs.v``: ``u_td_queue.count_q`` into ``fetch_addr_q`` (34 cells).
- ``rtl/cmd/hsl_cmd_jobs.v``: ``tile_q`` into ``g_slot[*].bytes_q`` (31 cells, 3 ps).
- ``rtl/prf/hsl_prf_counter.v``: ``carry_q`` into ``high_q``, the upper part of the 48-bit counters (34 to 36 cells).
- ``rtl/gpf/hsl_gpf.v``: ``u_cache`` read data into ``u_rec.distance_q`` (35 cells in the small build) and ``paths_offset_q`` into ``u_cache.addr_q``. After the search was pipelined, ``make synth SYNTH_ONLY=gpf_small`` and ``SYNTH_ONLY=gpf_large`` gave 92,886 and 92,942 cells with 37 ps and 29 ps of slack by the layout estimate. With ideal clocks both miss, by 300 ps and 308 ps, on the write pointer of the chain queue (``u_chains``, an ``hsl_fifo`` in RAM, from its own bit 0 through the increment), and earlier runs of the same unit missed by up to 212 ps on the heap's compare from the level 3 node to the level 4 key. The relaxation adds its distances as a batch enters the insert queue, because adding them on the cache read data left 5 ps in the large build, and the arc cache takes a line's tag and valid bit when it accepts a request, because the 256-line select was behind the hit compare.
- ``rtl/flt/hsl_flt_mapq.v``: ``times_q`` into the 15 by 16 multiply ``high_q``, which missed by 11 ps in an earlier run.
- ``rtl/flt/hsl_flt.v`` and ``rtl/flt/hsl_flt_align.v``: ``tctx_q`` into ``glb_wdata`` and ``glb_addr``, and ``link_q_end_q`` or ``link_r_end_q`` into ``flt_seq_item``. These are paths to outputs of 17 to 21 cells, and they missed by up to 33 ps in an earlier run.

Combinational paths from an input to an output were found in ``hsl_spad`` (``pea_spad_alloc_first`` to ``spad_pea_alloc_ready``, 15 cells). They are now one compare deep (Whole builds, below).

Whole builds
------------

``top_small`` was first run after ``rtl/top/hsl_top.v`` had been brought in line with the unit ports, and again after the top-level fixes below (``make synth SYNTH_ONLY=top_small``, 483 s on 4 threads).

=========  ===================  =========  =========  ======  ==========  ==========  =====
Run        RTL                  Cells      Registers  Macros  Area (um2)  Slack (ps)  Depth
=========  ===================  =========  =========  ======  ==========  ==========  =====
top_small  first run            1,020,892  188,748    224     319,590     -342        56
top_small  after the fixes      997,620    200,271    234     320,538     -80         28
=========  ===================  =========  =========  ======  ==========  ==========  =====

The four latest register-to-register paths of the estimate are all in the graph chaining fold of ``hsl_pea_chain`` (``u_pea.u_chain.u_fold.final_q`` into ``fold_q``, 28 cells, -78 to -80 ps). The estimate names only the latest paths of each kind, so every other register-to-register path is known to be no worse than -78 ps, but not known to meet. The latest path from an input (``m_axi_rid`` into ``u_dma.u_rd.arrived_q``) has +704 ps, and the latest path to an output (the synchronized reset into ``s_axil_wready``) has +308 ps. ``top_large`` was not run.

A whole-build run also lists the ten worst endpoints of each unit under ideal clocks in ``build/synth/top_small/unit_*.rpt``. These figures are pessimistic on wide fan-out (the range tree's key register reads -1,073 ps there and meets in the estimate), so they are kept as a list of paths to watch after layout.

==========  ==========  ==================================================================================
Unit        Ideal (ps)  Worst endpoint and its start
==========  ==========  ==================================================================================
hsl_cmd     -87         ``u_jobs.g_slot[0].bytes_q`` from itself (the record byte sum)
hsl_dma     -173        ``u_rd.u_burst_fifo.out_data_q`` from ``u_rd.head_slot_q`` (a freed slot taken again)
hsl_flt     -167        ``u_gc.u_pending`` count from ``u_gpf.u_rec.state_q``
hsl_glb     +324        ``rbank_q`` from ``u_gpf.u_rec.state_q``
hsl_gpf     -21         ``u_search.u_relax.batch_key_q`` from ``u_search.target_q``
hsl_pea     -378        ``g_row[2].u_row.ext_v_q`` from ``ext_first_q``
hsl_prf     -109        ``high_q`` of a counter from itself (the 48-bit upper part)
hsl_rmq     -1,073      ``upd_key_q[2]`` from ``upd_key_q[1]`` (fan-out)
hsl_seq     -255        ``u_sched.u_in_skid`` from ``u_flt.u_align.u_items.state_q``
hsl_spad    -310        macro address of a region bank from ``u_tbk.g_walk[0].u_walk.wk_issue_q``
hsl_tbk     -57         ``g_walk[0].u_walk.cost_q`` from ``wk_q_len_q``
==========  ==========  ==================================================================================

Three paths were fixed in the RTL before the second run.

- ``hsl_dma``: an R beat that frees a reorder slot lets the next burst take it in the same cycle. The burst is now written into the burst table one cycle later, so the R channel no longer drives the write enables of the whole table. ``dma_large`` went from -118 to -10 ps under ideal clocks (+63 ps in the estimate), and the read rate stays at 0.992 beats per cycle (``make test``, ``dma_all_s1``).
- ``hsl_spad``: each ring keeps its free word count and the free words of the current item in registers, so an allocation request reaches ``spad_pea_alloc_ready`` through one compare each instead of two adds and two compares. In ``spad_small`` that path now takes 370 ps and has +280 ps of the input-to-output budget (``make synth SYNTH_ONLY=spad_small``, slack of the run +57 ps).
- ``hsl_flt_port``: the winner of the filter's port arbiter is registered before the bank arbiter, so the two arbiters no longer fall in one cycle. A filter client now sees its grant one cycle after its request at the earliest (microarchitecture specification, Global buffer addressing).

The global buffer's read mux after the macro output does not appear among the ten worst endpoints of any unit. The paths into ``hsl_spad``, ``hsl_seq`` and ``hsl_flt`` above start in traceback, the filter's item walk and the path finder, and are cut best at their source. The freed-slot path of ``hsl_dma`` could be cut only by allocating a freed slot one cycle later, which would lower the read rate at full occupancy.

Synthesis warnings
------------------

Synthesis reports reads that can go past the end of an array. There, simulation returns x while the netlist returns any value.

- ``rtl/pea/hsl_pea_row.v``: ``cmd_job_ctx``, ``delta_q``, ``src_entry_q``, ``src_ptr_q``, ``lane_m_q``, ``window_q`` and others.
- ``rtl/tbk/hsl_tbk.v``: ``cmd_job_ctx``, and ``tail_q`` in the small build, where a write index is also wider than ``tail_q`` needs.
- ``rtl/flt/hsl_flt.v``: ``cmd_job_ctx``.
- ``rtl/spad/hsl_spad.v``: ``row_tbk_rdata`` in the small build.

``rtl/pea/hsl_pea_pe.v`` also reads ``p_len`` and ``q_len`` inside a function instead of through its arguments. The full messages are in ``build/synth/<run>/synth.log``.

Retiming of the PE array
------------------------

The misses above were fixed in the RTL, not by relaxing the clock. Each figure below comes from ``make synth`` with the run named, on the RTL as committed after the change. The whole-unit tables above were not run again.

.. list-table::
   :header-rows: 1

   * - run
     - before
     - after
     - change
   * - ``chain_small`` (``hsl_pea_chain``, ROWS=4)
     - -391 ps
     - +15 ps
     - registered per-row copies of the broadcast anchor fields, gamma and the stall, a split multiply, a 17-bit query distance
   * - ``chain_large`` (``hsl_pea_chain``, ROWS=16)
     - not run
     - +18 ps
     - as above
   * - ``pea_small`` (``hsl_pea``, ROWS=4)
     - -377 ps
     - +24 ps
     - registered source picks of the rows and the extension loop split over two stages

The row change costs rate: passes of one score are 5.60 cycles apart instead of 4.61 (``make test``, ``pea_row_s1``). ``pea_large`` and the whole builds were not synthesized again.
