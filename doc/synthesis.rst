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

The runs are listed in ``syn/units.list``, one line each, with the top module, its parameters and its file lists. ``make synth`` runs them all, unit lines and whole builds, and fails if any run fails, its reports cannot be read or it misses the clock by the layout estimate. Each run has a time limit of 900 s, raised to 3,600 s for ``pea_large`` and ``top_small`` and to 7,200 s for ``top_large`` (``tools/README.rst``). ``make synth SYNTH_ONLY="pea_small flt_large"`` runs a subset. Netlists and reports go to ``build/synth/<run>/``, and ``build/synth/summary.rst`` collects the figures.

Reading the figures
-------------------

The slack in the tables is the one that synthesis optimizes against. It includes an estimate of the placed wires, the clock tree and the port buffers. Synthesis trades any spare time for area, so a path that meets the clock normally ends within a few tens of picoseconds of zero. A slack close to zero is not a warning sign. A negative slack means that synthesis could not close the path.

Depth is the number of logic cells on the latest path, without the launching flop or macro. At this corner a cell costs 30 to 60 ps, so a register-to-register path of more than about 35 cells is close to the limit.

Each run also times the netlist with ideal clocks and unbuffered fan-out. That figure is pessimistic on nets with a high fan-out, which the layout buffers, and it is kept in ``summary.rst`` only as a cross-check.

Results per unit
----------------

The figures below are from ``make synth`` runs of the unit lines in ``syn/units.list``. Area includes the macros. Each row is measured again by ``make synth SYNTH_ONLY=<run>``.

===========  ========================  =========  =========  ======  ==========  ==========  =====
Run          Parameters                Cells      Registers  Macros  Area (um2)  Slack (ps)  Depth
===========  ========================  =========  =========  ======  ==========  ==========  =====
dma_small    GLB_ROW_W=8               19,863     5,399      4       4,060       71          32
dma_large    GLB_ROW_W=10              20,212     5,465      4       4,103       63          32
cmd_small    ROWS=4, GLB_ROW_W=8       12,141     3,362      0       1,760       33          38
cmd_large    ROWS=16, GLB_ROW_W=10     12,126     3,362      0       1,759       9           31
glb_small    GLB_ROW_W=8               82,269     12,814     32      99,383      14          14
glb_large    GLB_ROW_W=10              95,205     12,916     128     365,271     17          14
seq_small    ROWS=4, GLB_ROW_W=8       90,769     21,042     0       13,301      9           34
seq_large    ROWS=16, GLB_ROW_W=10     125,368    29,568     0       18,549      61          25
rmq_small    WINDOW=48                 38,035     9,464      248     25,968      12          23
rmq_large    WINDOW=192                37,995     9,464      248     25,966      12          23
pea_small    ROWS=4                    555,900    90,792     140     93,876      10          30
pea_large    ROWS=16                   1,759,097  254,188    164     275,959     37          28
spad_small   ROWS=4                    13,119     1,511      40      62,444      11          26
spad_large   ROWS=16                   58,092     6,049      160     250,692     25          25
spad_slice   -                         2,939      311        10      15,565      34          22
spad_net     ROWS=16                   10,310     1,088      0       1,581       301         7
gpf_small    ROWS=4                    96,783     23,595     4       26,384      39          35
gpf_large    ROWS=16                   97,057     23,600     7       34,695      46          34
tbk_small    ROWS=4                    28,512     7,123      0       4,237       12          29
tbk_large    ROWS=16                   134,899    33,143     2       20,407      20          36
flt_small    ROWS=4, GLB_ROW_W=8       93,619     24,883     75      29,915      47          28
flt_large    ROWS=16, GLB_ROW_W=10     97,483     26,496     78      31,512      51          34
prf_small    ROWS=4                    8,851      1,946      0       1,400       6           34
prf_large    ROWS=16                   12,638     2,738      0       1,978       15          36
chain_small  ROWS=4                    180,351    45,450     132     37,976      15          32
chain_large  ROWS=16                   288,679    78,179     132     55,580      29          27
array_small  ROWS=4                    168,877    15,568     0       21,143      23          31
===========  ========================  =========  =========  ======  ==========  ==========  =====

The rows of ``hsl_seq``, ``hsl_pea``, ``hsl_gpf``, ``hsl_tbk``, ``hsl_flt``, ``hsl_pea_chain`` and ``hsl_pea_array`` were measured on the final RTL in one run of ``make synth SYNTH_ONLY="pea_large pea_small chain_small chain_large flt_small flt_large seq_small seq_large gpf_small gpf_large tbk_small tbk_large array_small"`` on 2 threads of a shared machine (``pea_large`` took 510 s), and the ``hsl_cmd`` rows in ``make synth SYNTH_ONLY="cmd_small cmd_large top_small"``. The ``hsl_dma``, ``hsl_rmq``, ``hsl_spad`` and ``hsl_prf`` rows come from earlier runs on the same RTL of those units. The ``hsl_seq`` rows were measured again with the pipelined path lanes of the feeder, by ``make synth SYNTH_ONLY="seq_small seq_large"`` on 2 threads. The lanes added about 8,200 registers in either build (57,198 cells and 8,300 um2 before in ``seq_small``, 88,374 cells and 13,268 um2 in ``seq_large``), mostly in the output queues, the word stores and the entry word queues of the two path lanes. Each row gives the slack by the layout estimate. The worst endpoint with ideal clocks of each run is in ``build/synth/summary.rst``. ``array_small`` synthesizes the R by 12 PEs of ``hsl_pea_array`` alone, with every control and operand of the array at a unit port. The large build's array run was stopped by the 15-minute limit of one run on 2 threads and is not in ``syn/units.list``. The rows of ``chain_large`` and ``array_small`` come from later runs, ``make synth SYNTH_ONLY=chain_large`` and ``make synth SYNTH_ONLY=array_small`` on 2 threads, on the RTL with the far window's second leaf stage and without the PE group bank (Far window leaf sums, below). The rows of ``pea_small`` and ``pea_large`` were not run again on that RTL.

The ``hsl_spad`` and ``hsl_tbk`` rows were measured again after the scratchpad was split into slices behind a registered traceback network (microarchitecture specification, Row bank port), with ``make synth SYNTH_ONLY=<run>`` on 2 threads of a shared machine. ``spad_slice`` is the slice of one row and ``spad_net`` the network of the large build, which are the units that the layout takes for the scratchpad of the large build. The worst ideal endpoints of the scratchpad runs are in the ring, from ``pea_spad_alloc_words`` into ``head_q`` and ``free_q`` (-330 ps in ``spad_large``, -175 ps in ``spad_slice``), through logic that the split did not change. Those of the traceback runs are in the overflow penalty multiplies of ``hsl_tbk_ovf`` (-54 ps in ``tbk_small``, -90 ps in ``tbk_large``), which the change did not touch either.

The ``tbk_small`` row was measured again once the one-walker build had lost its walked-run store (microarchitecture specification, Walked-run store), with ``make synth SYNTH_ONLY="tbk_small"`` on 2 threads of a shared machine, before and after the change. Before, the run gave 52,617 cells, 13,280 registers, two macros and 8,303 um2 at +45 ps. The change saved 6,157 registers, both RAM macros and 4,066 um2. Its worst ideal endpoint (-36 ps) is still in the overflow penalty multiplies of ``hsl_tbk_ovf``.

The rows of ``seq_large``, ``spad_large``, ``gpf_large`` and ``tbk_large`` come from one ``make synth SYNTH_ONLY="flt_large glb_large gpf_large tbk_large seq_large spad_large"`` on 2 threads, on the RTL of commit f5938ad of branch synth. That RTL holds the pipelined buffer access, the scratchpad slices, the walked-run store, the multicast path feeds, the path finder's prefetch and the carry-select of the filter's query gap. Each of these runs took 62 to 112 s. Their latest paths are these:

- ``seq_large``: the input ``pea_seq_item_ready`` into the scheduler's ``fill_slot_q``.
- ``spad_large``: the input ``pea_spad_alloc_words`` to the output ``spad_pea_alloc_ready`` (13 cells).
- ``gpf_large``: the search's ``target_q`` into the arc cache's ``look_tag_q``.
- ``tbk_large``: ``low_q`` into a walker's ``wk_state_q`` (36 cells).

The filter's alignment item walk now holds its links and lists in RAMs sized for the anchor limit: the link RAM of 4,096 words of 61 bits (32 register files of 128 by 64) and the anchor and chain lists of 4,096 words of 12 bits (16 macros of 512 by 8 each). In ``make synth SYNTH_ONLY="flt_large flt_small"`` on 2 threads, with the link and list RAMs and the chain reader, ``flt_small`` has 73,027 cells, 18,967 registers, 74 macros and 26,393 um2 and meets by 45 ps, and ``flt_large`` has 79,195 cells, 20,507 registers, 74 macros and 27,263 um2 and meets by 13 ps, both by the layout estimate. The run before, on the anchor-stack walk, gave 10 macros and 12,543 and 13,332 um2, so the RAMs add about 13,900 um2 in either build. The latest paths are the query end into the write-back state (``flt_small``) and the anchor count of ``tctx_q`` through the chain table address into the chain write queue of ``hsl_flt_lc`` (``flt_large``), neither in the walk. The walk's own latest path is the bridge length into ``p4_q_len_q`` (+59 ps, ``flt_small``). The list walk's step from the link RAM's output to its next read address is not among the 13 latest paths of the estimate, which reach +107 ps in ``flt_large``. With ideal clocks that step misses by 979 ps, from the row register of the RAM's read mux through the walk's address select into the 32 macros, almost all of it the unbuffered fan-out to the macros, which the layout estimate buffers. The table above keeps the earlier rows.

The rows of ``flt_small`` and ``flt_large`` come from ``make synth SYNTH_ONLY="flt_large flt_small"`` on 2 threads, on commit d43080d, which adds the split penalty sum and trailing clip (Whole builds, below). Their latest paths are the pair skid register into the pair FIFO through the query gap (``flt_small``) and the query length of ``tctx_q`` through the trailing clip into ``trail_clip_q`` (``flt_large``). After the split that path is still 36 cells deep, with a ripple chain of full adders in each half. On f5938ad ``flt_large`` met by 48 ps, with the input ``tbk_flt_pen_valid`` through the penalty sum as its latest path. On d2a2e22, with the penalty sum split, it met by 10 ps on ``u_items.s1_bridge_q`` into the item length register ``s2_q_len_q``, and the penalty sum was at +83 ps. The small rows of the other five units were not run again on this RTL.


The rows of ``flt_small``, ``flt_large``, ``gpf_small`` and ``gpf_large`` were measured again with the streamed edit-distance reader and its pass map (microarchitecture specification, Edit-distance items), by ``make synth SYNTH_ONLY="flt_large flt_small gpf_large gpf_small"`` on 2 threads. The filter gained about 6,200 registers, mostly the reader's tag, taken and record queues and the pair writer's queue of returned words, and the pass map's register files (one ``fakeregfile_128x64`` in the small build, four in the large). The path finder gained the record writer's 162 bits of length codes and the pair result's codes. No path of the reader or the fold is among the four latest paths of either run.

The ``hsl_glb`` rows are measured on the buffer built as four bank groups (microarchitecture specification, Buffer access pipeline) with ``make synth SYNTH_ONLY="glb_large glb_small" SYNTH_THREADS=2``. Both meet the clock by the layout estimate and with ideal clocks. Their latest paths run from an input ``addr`` through the bank decode to the output ``glb_prf_conflict`` (+17 ps and +14 ps, 14 cells), a path from port to port within its 690 ps, and the latest paths into registers are at least 40 ps longer. The per-bank request registers and bank read registers of the flat buffer are gone, so the large build holds 12,916 registers against 19,461 and 95,205 cells against 123,397. The payload of a port's request register loads in every cycle, so the grant drives no enable of its write data. A group's input registers load only on a request for one of its own banks, and a first version that loaded them in every cycle let synthesis merge the four groups' copies into one (10,279 registers in ``glb_large``).

Failing paths
-------------

No run of the table above misses the clock by the layout estimate. The large build misses when it is synthesized whole (Whole builds, below).

Close paths
-----------

These latest paths of the final runs meet the clock by 10 ps or less by the layout estimate. Synthesis results move by a few tens of picoseconds between runs of nearly the same RTL, so they are the first to watch after layout.

- ``rtl/pea/hsl_pea_pe.v``: a PE's lane bank ``lane_q`` from its own ``src_q`` (+4 ps, 36 cells, ``top_large`` on commit f5938ad).
- ``rtl/gpf/hsl_gpf_bubble.v``: ``allele_area_q`` from the arc cache's macro row select (+3 ps, 28 cells, ``gpf_large``).
- ``rtl/tbk/hsl_tbk_ovf.v``: the overflow penalty multiply ``high_q`` from the walker's copy of the extension penalty (+5 ps, 29 cells, ``tbk_small``).
- ``rtl/flt/hsl_flt_align_items.v``: the item length register ``s2_q_len_q`` from the fold select of the walk (+6 ps, 32 cells, ``top_small``), and from ``s1_bridge_q`` (+10 ps, 34 cells, ``flt_large`` on commit d2a2e22).
- ``rtl/pea/hsl_pea_chain_far.v``: the far window's leaf sums from the history registers (+8 ps, 29 cells, ``top_large``).
- ``rtl/seq/hsl_seq_load.v``: ``ir_product_q`` from ``ratio_sum_q`` (+9 ps, 27 cells, ``seq_small``).
- ``rtl/cmd/hsl_cmd_jobs.v``: a job's record byte sum ``bytes_q``, which missed by 24 ps in ``top_small`` as one 32-bit add built as a ripple chain. Its upper half is now summed for both carries beside the lower half and picked by the lower carry (+9 ps in ``cmd_large``, +30 ps with ideal clocks in ``top_small``).

Combinational paths from an input to an output were found in ``hsl_spad`` (``pea_spad_alloc_first`` to ``spad_pea_alloc_ready``, 15 cells). They are now one compare deep (Whole builds, below).

Closure of the listed paths
---------------------------

The paths below were changed in the RTL, with the clock and the constraints as they were. Every figure comes from ``make synth SYNTH_ONLY=<run>`` on 3 threads of a shared machine, on the RTL as committed with the change. Estimate is the slack by the layout estimate, and Ideal the worst endpoint with ideal clocks. No change alters a rate or a cycle count that a test checks.

.. list-table::
   :header-rows: 1

   * - run
     - before (estimate, ideal)
     - after (estimate, ideal)
     - change
   * - ``gpf_small``
     - -4 ps, -64 ps
     - superseded (Closure of the unit paths)
     - the next-record sum of the record header is registered a cycle after the request. The failing endpoints with ideal clocks fell from over 200 (total -7,211 ps, the worst on the heap's level 3 write) to 8 (total -175 ps, the arc cache's tag lookup from the bubble walker's state). ``gpf_large`` gives +8 ps and +42 ps. A first attempt also compared both read words of a heap level before the node's side picked one. It gave 0 ps and -74 ps in ``gpf_small``, and -111 ps with ideal clocks in ``gpf_large`` on the level 8 write, so it was taken back.
   * - ``prf_small``
     - +22 ps, -56 ps
     - +67 ps, +278 ps
     - the upper 48 bits of a counter are incremented in two halves, with the carry between them from a register that tells whether the lower half is all ones. ``prf_large`` gives +65 ps and +261 ps.
   * - ``rmq_small``
     - +5 ps, -1,247 ps
     - +12 ps, -500 ps
     - the two RAMs of each level take their write data from copies of the update key, so the key register no longer drives every macro pin of its level. Copies that load on the same enable as the key register were joined by synthesis (no change in the first attempt), so the copies load on other enables that hold the same key whenever the level writes. The worst endpoint is now a read enable of a level 1 macro from the query walk (``qry_left_q[1]``), and the update path is at -361 ps, from the select of the parent key (``upd_pos_q``).
   * - ``seq_small``
     - +8 ps, -225 ps
     - superseded (Closure of the unit paths)
     - the free room of the tile descriptor queue is kept in a register, so the request size no longer waits for the queue count. ``fetch_addr_q`` was not among the 200 worst endpoints of either run, whose worst is the ``cmd_seq_abort`` input into the topology loader's request. ``seq_large`` gives +8 ps and -256 ps.
   * - ``dma_small``
     - +71 ps, -20 ps
     - not changed
     - forming the terms of the freed-slot path that only read registers apart from the ``m_axi_rid`` compare gave +9 ps and -129 ps (the burst queue from ``head_slot_q``), so it was taken back. Taking a freed slot a cycle later would lower the read rate at full occupancy.

Two paths of the list were left to other work. ``hsl_flt_lc``'s window from ``tctx_q`` goes with the window itself, which is being removed. The traceback walker's M pick and ``spad_addr_q`` were changed after the split of the walker (Closure of the unit paths).

Closure of the unit paths
-------------------------

The ideal-clock endpoints of traceback, the range tree, the path finder's heap and arc cache, ``hsl_dma`` and the sequencer's abort input were read from each unit's own run, before and after the changes below. A path whose depth lay in logic was changed in the RTL. A path whose time goes mostly into unbuffered nets of many loads was left to the unit's routed timing, because the layout buffers such nets. The list of each endpoint and its outcome is in ``doc/known_issues.rst``. Before is ``make synth SYNTH_ONLY=<run>`` on the RTL before these changes and after is one ``make synth SYNTH_ONLY="tbk_small tbk_large rmq_small rmq_large gpf_small gpf_large dma_small dma_large seq_small seq_large"`` on the final RTL, both on 2 threads. Estimate is the slack by the layout estimate, and Ideal the worst endpoint with ideal clocks. No change alters a rate or a cycle count that a test checks, and none adds a cycle of latency at a port.

.. list-table::
   :header-rows: 1

   * - run
     - before (estimate, ideal)
     - after (estimate, ideal)
     - worst ideal endpoint after
   * - ``tbk_small``
     - +45 ps, -50 ps
     - +4 ps, -176 ps
     - the ``seq_xcmd`` input into the merger's output register, through the fan-out of the ALIGN decode
   * - ``tbk_large``
     - +13 ps, -23 ps
     - +29 ps, +73 ps
     - a walker's ``spad_addr_q`` from ``wk_issue_q``
   * - ``rmq_small``
     - +12 ps, -500 ps
     - not changed
     - the level 1 read enables from ``qry_left_q[1]`` (fan-out)
   * - ``rmq_large``
     - +12 ps, -493 ps
     - not changed
     - as ``rmq_small``
   * - ``gpf_small``
     - +24 ps, -118 ps
     - +25 ps, +16 ps
     - ``hsl_gpf_rec``'s path buffer from the ``seq_gpf_swap`` input
   * - ``gpf_large``
     - +8 ps, -70 ps
     - +3 ps, -86 ps
     - as ``gpf_small``
   * - ``dma_small``
     - +71 ps, -20 ps
     - not changed
     - the burst queue from the ``m_axi_rid`` input (fan-out)
   * - ``dma_large``
     - +63 ps, -10 ps
     - not changed
     - the read splitter from the ``rd_req_valid`` input (fan-out)
   * - ``seq_small``
     - +10 ps, -205 ps
     - +7 ps, -169 ps
     - ``hsl_seq_exec``'s command register from the ``pea_seq_item_ready`` input
   * - ``seq_large``
     - +1 ps, -317 ps
     - +32 ps, -236 ps
     - ``hsl_seq_sched``'s row items from its own ``query_need_q``

The changes are these.

- Traceback walker: the stack of runs takes its address from its state, because it writes only while filling and reads only while popping, so the push decode is off the address. The overflow penalty splits its 12 by 8 multiplies over its first two steps. The maximum of the M candidates is built as the reads return, reads 0 and 1 at the last issue, read 2 a cycle later and read 3 into ``front_q``, one compare per cycle. The pick is registered with ``best_q`` and is matched against ``front_q``, because read 4 is the only candidate equal to the maximum when it wins. Both differences for the match run are formed beside the compare of read 4. The three linked sources of a step are located side by side with their word addresses, and the read index only picks one.
- Path finder: the heap leaves its clear out of the stage decisions. The counts and the stage valids still take it, so nothing written or read in a clear cycle is used, and the late search abort, which comes from the record fit test on ``free_q``, no longer reaches the level memories' enables. The bubble lookup registers each arc cache address in the state before its request, so no base sum is in front of the cache's line select.
- Sequencer: the live tile count of a job takes a descriptor request's tiles a cycle after the request, the queue reservation is formed with and without the request and picked at the end, and the image base of a reload is formed for every slot and picked at the end. In these two files the abort then steers selects only. The first try formed the image base of every slot and half (eight maps), which put ``seq_large`` at -303 ps on ``hsl_seq_topo``'s half state from the job order, so it was replaced by the one above.

The traceback walker's select of its read word from any of R rows sits in ``hsl_spad``. In ``make synth SYNTH_ONLY=spad_large`` its output ``spad_tbk_rdata`` meets its 500 ps output budget by 63 ps with ideal clocks, and timing the netlist of ``tbk_large`` from that input gives 257 ps to ``rd_value_q``. The path from the scratchpad to the walker therefore has about 295 ps to spare with ideal clocks, and the select was not changed. Other figures in ``doc/known_issues.rst`` that name one start point were taken the same way from the netlist of the run named.

The worst ideal endpoint of ``tbk_small`` moved from -50 ps to -176 ps, now on a path that was not changed (the ``seq_xcmd`` input into the merger), and that of ``gpf_large`` from -70 ps to -86 ps, now on the ``seq_gpf_swap`` input into ``hsl_gpf_rec``. Both cross nets of 33 to 207 loads after a 500 ps input budget, and runs of nearly the same RTL differ by this much.

PE array and chaining closure
-----------------------------

The PE array and the chaining control meet 575 MHz by the layout estimate in every run that holds them. The clock and the constraints are unchanged. We changed the RTL as follows.

- A PE decides the bounds and the order of its five wavefront candidates from the source bank, the diagonal and the item lengths alone. The ``+1`` of M, D1 and D2 is folded into each compare, so no incrementer, subtractor or operand select of a candidate is in front of the maxima (microarchitecture specification, PE array, Shared arithmetic). The pass round and its cycle counts are unchanged.
- Each shared operator and each bank of a PE reads its own registered copy of the bank owner, 15 in all. The chaining stages 2 and 5 had missed behind the subtractors' select, which drove about 200 operand bits, and synthesis had built those subtractors as ripple adders. In the 16 PEs of the rescan lane the copies are constants, so their wavefront logic is removed.
- ``hsl_pea_chain`` registers the stage 5 scores of the far lanes before their leaf sums and delays the tree's winner one stage less, so a leaf sum no longer starts at the unit input ``array_chain_score``.
- The near fold reads four copies of the final score, one per group of four fold stages, which synthesis now keeps apart.
- ``hsl_pea_array`` registers gamma once per row, so the stage 3 multiplies of a row start from a register of the array.

Earlier changes for these runs stay in the RTL. The first compare of an extension pass tests the lane bank against the lengths directly, so ``ext_first_q`` is not in front of the subtractions. ``hsl_pea`` registers the range tree update, which reaches ``hsl_rmq`` a cycle later (microarchitecture specification, Range bound). Its key register loads in every cycle, because with the update's enable synthesis took it for the rescan store's write register and put the subtraction back behind it.

The figures below come from one ``make synth SYNTH_ONLY="pea_small pea_large chain_small chain_large array_small"`` on 3 threads of a shared machine, on the committed RTL. Estimate is the slack by the layout estimate, and Ideal the worst endpoint with ideal clocks.

.. list-table::
   :header-rows: 1

   * - run
     - estimate
     - ideal
     - latest path by the estimate
     - worst endpoint with ideal clocks
   * - ``pea_small``
     - +23 ps
     - -269 ps
     - the chaining gamma into a rescan lane PE's stage 3 (23 cells)
     - a row's extension lane (``ext_h_q`` from the sequence buffer's ``ret_word_q``). The worst PE endpoint is -203 ps, from the row's ``q_len_q`` into the lane bank.
   * - ``pea_large``
     - +19 ps
     - -311 ps
     - a PE's owner copy of subtractor 4 into stage 5 of ``wbuf_q`` (29 cells)
     - a row's extension lane (``ext_path_left_q``). The worst PE endpoint is -282 ps, from the owner copy of comparator 3 into the lane bank.
   * - ``chain_small``
     - +14 ps
     - -125 ps
     - the fold's ``final_q`` into the rescan row mask (30 cells)
     - a rescan lane PE's stage 3 multiply (``lane_q`` into ``wbuf_q``)
   * - ``chain_large``
     - +41 ps
     - -107 ps
     - the chaining gamma into a rescan lane PE's stage 3 (24 cells)
     - as in ``chain_small``
   * - ``array_small``
     - +37 ps
     - -332 ps
     - the input ``chain_row_group`` into a PE's lane bank (24 cells)
     - the input ``row_q_len`` into a PE's lane bank, after its 500 ps input budget

The far lanes' registers add 4,752 flops to ``hsl_pea_chain`` in the large build and 864 in the small, and the owner copies add 12 flops to every PE of the array. No rate or cycle count that a test checks changed. ``perf_mode_large`` and ``perf_mode_small`` ran 188,561 and 411,013 cycles with 23 switches of 3 cycles each, ``pea_chain_small`` and ``pea_chain_large`` gave the same rates and rescan counts, and ``pea_row_round`` held the same 170 rounds to their lengths, all as on the RTL before the change (``make test``).

Item lengths
------------

Items and alignment ends carry 20-bit side lengths, and the item penalty has 32 bits (microarchitecture specification, Traceback, Overflow and release). The first run of ``make synth SYNTH_ONLY="tbk_small tbk_large seq_small"`` on the widened RTL missed in traceback by 1 ps (``tbk_small``) and 56 ps (``tbk_large``) by the layout estimate, on the sum of the two gaps of an overflowed item and on the multiplies from the penalty register that every walker shares. We changed the RTL as follows.

- ``hsl_tbk_ovf`` adds the two gaps over two cycles, the halves first and the carry into the upper half next, so an overflowed item takes one cycle more.
- Each walker copies the extension penalties when it pushes the D run of an overflowed item, and its multiplies start from that copy.
- A row loads the low 12 bits of each length into ``q_len_q`` and ``p_len_q``, with no logic in front of them. With a saturation to 4,095 there, ``pea_small`` missed by 0.5 ps by the layout estimate, and the row's ``q_len_q`` into a lane bank fell from -203 ps to -269 ps with ideal clocks.

The figures below are from ``make synth`` on 1 thread of a shared machine, with ``SYNTH_ONLY="tbk_small tbk_large"`` and ``SYNTH_ONLY=pea_small`` on the final RTL and ``SYNTH_ONLY=seq_small`` on the first run, whose sequencer RTL is final. The run of ``pea_small`` on the RTL before the change, in the same flow, gave +23 ps and -269 ps. In the final ``pea_small`` the row's ``q_len_q`` is not among the 200 worst endpoints with ideal clocks, the last of which is at -131 ps. ``seq_large`` and ``pea_large`` were not run. Estimate is the slack by the layout estimate, and Ideal the worst endpoint with ideal clocks.

.. list-table::
   :header-rows: 1

   * - run
     - estimate
     - ideal
   * - ``seq_small``
     - +9 ps
     - -134 ps
   * - ``tbk_small``
     - +5 ps
     - -46 ps
   * - ``tbk_large``
     - +10 ps
     - -34 ps
   * - ``pea_small``
     - +43 ps
     - -229 ps

Far window leaf sums
--------------------

``top_large`` missed by 15 ps on the far window of the chaining control (Whole builds). Each leaf sum added a history register's score to the registered score of its far lane in one 27-bit carry chain and clamped it to the score maximum in the same cycle. We changed ``hsl_pea_chain_far`` as follows.

- The raw sum is registered (``sum_q``) before the clamp and the sign test, which now fill the next stage into ``leaf_score_q``.
- The upper 15 bits of the sum are formed for both carries beside the lower 12 bits and picked by the lower carry.

The tree's winner is delayed two stages less than before these registers, so the far result meets the last fold stage in the same cycle as before. The rescan decision and its stall bound are unchanged. ``pea_chain_small`` and ``pea_chain_large`` give the same rates (0.082 and 0.688 anchors per cycle on the period-11 tile, 1.000 on the generator tiles), rescan counts and longest stalls (77 and 68 cycles) as before (``make test``). The figures below come from ``make synth SYNTH_ONLY=chain_large`` on 2 threads of a heavily loaded machine. Ideal is the worst endpoint with ideal clocks.

.. list-table::
   :header-rows: 1

   * - RTL
     - estimate
     - ideal
     - far window
   * - raw sum registered, one carry chain
     - +39 ps
     - -104 ps
     - ``sum_q`` from ``u_fold.hist_q`` at -29 ps with ideal clocks
   * - raw sum registered, upper half for both carries
     - +29 ps
     - -150 ps
     - no far window endpoint among the 162 that fail with ideal clocks

In both runs the latest path by the estimate is the chaining gamma into a rescan lane PE's stage 3 multiply, which this change does not touch. The second register adds one 27-bit sum and its valid to each far lane, and ``chain_large`` holds 78,179 registers against 73,288 before.

Whole builds
------------

Each build is synthesized whole with ``make synth SYNTH_ONLY="top_small top_large" SYNTH_THREADS=2``. The figures below are from one run of each build on the final RTL (commit e8499d7), on a machine shared with layout jobs. Both builds meet the clock by the layout estimate.

=========  =========  =========  ======  ==========  ==========  =====  ==========  ========
Run        Cells      Registers  Macros  Area (um2)  Slack (ps)  Depth  Ideal (ps)  Time (s)
=========  =========  =========  ======  ==========  ==========  =====  ==========  ========
top_small  1,044,816  204,715    543     364,121     +38         30     -877        191
top_large  2,470,567  411,980    791     1,033,457   +14         25     -1,538      426
=========  =========  =========  ======  ==========  ==========  =====  ==========  ========

The latest path of both builds runs from a registered gamma into a PE's stage 3 multiply (``wbuf_q``): in ``top_small`` from the chaining control's ``u_ctrl.gamma_q`` into a rescan PE (30 cells), and in ``top_large`` from ``g_row[8].gamma_q`` into a PE of that row (25 cells). The filter's link and list RAMs add 64 macros to each build. With ideal clocks the worst endpoints are macro fan-outs that the layout buffers, among them the read address of the filter's link RAM.

The runs on the way to these figures are listed below. Each row is one ``make synth SYNTH_ONLY=<run>`` with the thread count of the table above.

.. list-table::
   :header-rows: 1

   * - run
     - RTL
     - estimate
     - latest path
     - time (s)
   * - ``top_large``
     - f5938ad
     - -35 ps
     - traceback's ``u_merge.pen_q`` through the filter's 32-bit penalty sum into ``u_runs.penalty`` (33 cells)
     - 1,734
   * - ``top_small``
     - f5938ad
     - +30 ps
     - a row's ``gamma_q`` into a PE's stage 3 multiply (30 cells)
     - 1,130
   * - ``top_large``
     - d2a2e22
     - 0 ps
     - the item walk's ``query_end`` through the 32-bit trailing clip subtract into ``trail_clip_q`` of ``hsl_flt`` (30 cells)
     - 836
   * - ``top_small``
     - d2a2e22
     - +14 ps
     - a row's ``gamma_q`` into a PE's stage 3 multiply (28 cells)
     - 407

The first two runs were made while the machine was heavily loaded, which explains their longer times.

Five paths that only the whole builds showed were changed in the RTL on the way to these runs:

- The path finder's pair result reached the filter's pair FIFO through the query gap subtract in the cycle of the handshake (-100 ps in ``top_large``, from ``u_gpf.a_q_end_q``). ``hsl_flt_lc`` now takes the pair into a skid buffer and forms the gap from the registered pair. With the skid buffer alone the path still missed by 123 ps from the skid register in ``make synth SYNTH_ONLY=top_large``, because synthesis built the 32-bit subtract as a ripple chain, so its upper half is now subtracted for both borrows beside the lower half.
- The filter's item penalty sum in ``hsl_flt_runs`` (-35 ps in ``top_large``, from traceback's ``u_merge.pen_q``), which synthesis built as a ripple chain. Its upper half is now summed for both carries beside the lower half. No cycle is added.
- The trailing clip of ``hsl_flt`` (0 ps in ``top_large``, from the item walk's ``query_end``), another 32-bit ripple chain. Its upper half is now subtracted for both borrows beside the lower half. No cycle is added.
- The near fold of the chaining control read one copy of the final score for every four fold stages (-13 ps in ``top_large``, from ``g_pred_copy[3].pred_score_q`` into ``fold_q``). Every two fold stages now have their own copy.
- A job slot's record byte sum in ``hsl_cmd_jobs`` (-24 ps in ``top_small``), which synthesis built as a ripple chain. Its upper half is now summed for both carries beside the lower half.

The query gap, the penalty sum, the trailing clip and the byte sum are now instances of one carry-select module, ``hsl_carry_select``, with the same register placement. ``make synth SYNTH_ONLY="flt_large flt_small cmd_large cmd_small"`` on 2 threads gave the same figures on the RTL before and after that change: 81,487, 76,536, 12,126 and 12,141 cells at +43, +41, +9 and +33 ps. The ``flt_small`` and ``flt_large`` rows of the unit table come from older RTL.

With ideal clocks the worst endpoints of both builds are the read address of the filter's link RAM (-877 ps small, -1,538 ps large), where one registered row select drives every link macro, a fan-out that the layout buffers. ``flt_large`` and ``flt_small`` meet after routing (Layout, Results).

Unit endpoints
~~~~~~~~~~~~~~

A whole-build run also writes the ten worst endpoints of each unit with ideal clocks (``build/synth/<run>/unit_*.rpt``). These figures are pessimistic on wide fan-out, so they are a list of paths to watch after layout rather than a pass or fail. The table gives the worst endpoint of each unit in the run of ``top_small`` on commit d43080d. Three of them start at the path finder's ``next_chain_q``, which forms the address of its chain reads, so these paths run through the buffer's arbitration into other units.

==========  ==========  ===================================================================================
Unit        Ideal (ps)  Worst endpoint and its start
==========  ==========  ===================================================================================
hsl_cmd     +7          ``u_jobs.g_slot[1].bytes_q`` from ``u_jobs.tile_q``
hsl_dma     -346        the count of ``u_rd.u_burst_fifo`` from ``u_rd.head_slot_q``
hsl_flt     -231        ``u_port.glb_addr`` from the path finder's ``next_chain_q``
hsl_glb     +183        a bank's ``bank_wdata_q`` from the path finder's ``next_chain_q``
hsl_gpf     -220        the read data of ``u_rec.u_path`` from the sequencer's ``u_jobs.order_q``
hsl_pea     -300        a PE's ``lane_q`` from its owner copy ``own_chain_q``
hsl_prf     +203        a counter's ``low_q`` from ``mode_q``
hsl_rmq     -670        a level macro's write data from ``wr_left_key_q`` (fan-out)
hsl_seq     -127        a path lane's ``walk_word_q`` from the path finder's ``next_chain_q``
hsl_spad    +22         ``g_row[1].u_slice.u_ring.free_q`` from the row's ``cur_words_q``
hsl_tbk     -146        ``g_walk[0].u_walk.u_ovf.cost_q`` from the walker's ``wk_pen_e2_q``
==========  ==========  ===================================================================================

Earlier changes at the top
~~~~~~~~~~~~~~~~~~~~~~~~~~

The paths at the top that start or end outside ``hsl_pea`` were changed in the RTL as follows. Each change keeps the handshakes and the unit tests, and the figures are from ``make synth SYNTH_ONLY=top_small`` with ideal clocks.

- Traceback's gap penalties were selected from the job context by the tile's slot in the cycle of the walker's overflow multiply (``cost_q``, -249 ps). They are now registered in ``hsl_tbk``, two cycles after ALIGN and a cycle before a walker can use them.
- The scratchpad ring updated its free word count after the item limit compare, the take and two adds, behind the row's request (``free_q``, -155 ps). Both outcomes of the counts are now formed beside the compares. The ring meets with ideal clocks (+32 ps).
- Graph chaining results waited for the grant of the filter's port, so the path finder's buffer requests reached the filter's pending store through the bank arbiter (``u_gc.u_pending``, -168 ps, -184 ps in ``top_large``). Results now pass a two-entry skid buffer before their chain word is written. The pending store is no longer among the ten worst endpoints of ``hsl_flt``.
- Alignment items were formed with a subtraction and a saturation in the cycle that loaded the scheduler's input skid (-279 ps in an earlier run, -255 ps from the item walk's state). They now leave the filter through a skid buffer, after a state that registers the differences (-160 ps into that buffer after the first fixes). Neither the buffer nor the scheduler's skid is among the ten worst endpoints of ``hsl_flt`` or ``hsl_seq`` after the second fixes, but those lists are filled by one register at -362 ps and -147 ps, so the figure of the items is not known.
- The traceback walker picked the largest of five M candidates and then subtracted it for the match run in one cycle (``best_q`` -180 ps, the run stack -229 ps in ``top_large``). The first four candidates are now registered a cycle before the fifth returns, and the match length is registered with ``best_q``. The walker's pick of the candidate that equals the maximum still missed by 179 ps after two attempts, and was changed again in the unit (Closure of the unit paths).
- The scratchpad bank addresses from the walkers (-310 ps in an earlier run) meet since the walkers register their requests. The walker's own request register ``spad_addr_q`` missed by 141 ps, and its source location was changed later (Closure of the unit paths).

Two paths were left as they are.

- ``hsl_dma``: an R beat that frees the head slot lets the next burst take it in the same cycle, so the ``m_axi_rid`` input reaches the burst queue and the AR skid through the slot compare and the drain. The estimate gives every input path at least +498 ps, so the ideal figure comes from the unbuffered fan-out of ``m_axi_rid``. Taking a freed slot one cycle later would lower the read rate at full occupancy. In the unit's own runs the worst path from ``head_slot_q`` has +77 ps with ideal clocks, and the worst endpoints (-20 ps and -10 ps) spend over 300 ps in nets of 60 to 80 loads, so the unit's routed timing decides (Closure of the unit paths).
- The filter's port registers its winner on a grant of the buffer, so the grant fans out to the 272 enables of ``glb_addr`` and ``glb_wdata`` (-172 ps from ``u_gpf.u_rec.state_q`` in ``top_large``). Any request register that advances on the grant has this fan-out, which the layout buffers.

Three earlier changes at the top, made when ``top_small`` first ran (-342 ps, then -80 ps by the estimate, before the shared PE array was merged), stay in the RTL.

- ``hsl_dma`` writes an allocated burst into its burst table one cycle later, so the R beat that frees a slot does not drive the write enables of the whole table. The read rate stays at 0.992 beats per cycle (``make test``, ``dma_all_s1``).
- Each scratchpad ring keeps its free word count and the free words of the current item in registers, so an allocation request reaches ``spad_pea_alloc_ready`` through one compare each.
- ``hsl_flt_port`` registers the winner of the filter's arbiter before the bank arbiter, so a filter client sees its grant one cycle after its request at the earliest (microarchitecture specification, Global buffer addressing).

Shared PE array
---------------

After the change to one PE array for the three modes (microarchitecture specification, PE array), ``hsl_pea`` was synthesized again with ``make synth SYNTH_ONLY=pea_small`` and ``make synth SYNTH_ONLY=pea_large``. The first rows below were measured before the rescan lane was merged, and the last four on the RTL of the PE and rescan changes (Retiming of the PE array), first with the flop sequence buffer and then with the rows' sequence buffer in RAM, as in the unit table above. The flop counts of the array and of the sequence buffers (with the RAM, the flops of the lane windows) are counted by instance name in the netlist, because the flattened netlist does not keep the array's other cells apart.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - registers
     - array flops
     - sequence buffer flops
     - slack
     - depth
   * - ``pea_small`` before (separate datapaths)
     - 685,527
     - 135,502
     - 
     - 65,536
     - +24 ps
     - 40
   * - ``pea_small``
     - 682,112
     - 124,898
     - 14,832
     - 65,536
     - -132 ps
     - 42
   * - ``pea_large`` before (separate datapaths, unit table above)
     - 2,658,537
     - 460,505
     - 
     - 
     - -416 ps
     - 51
   * - ``pea_large``
     - 2,587,244
     - 451,181
     - 59,328
     - 262,144
     - -213 ps
     - 41
   * - ``pea_small`` with the rescan lane, after the PE and rescan changes
     - 795,231
     - 145,919
     - 14,928
     - 65,536
     - -126 ps
     - 26
   * - ``pea_large`` with the rescan lane, after the PE and rescan changes
     - 2,655,410
     - 472,503
     - 59,712
     - 262,144
     - -257 ps
     - 29
   * - ``pea_small`` with the rows' sequence buffer in RAM
     - 550,942
     - 89,639
     - 14,928
     - 8,688
     - +27 ps
     - 39
   * - ``pea_large`` with the rows' sequence buffer in RAM
     - 1,681,172
     - 247,366
     - 59,712
     - 34,720
     - -205 ps
     - 30

``pea_large`` took 881 s on 6 threads, close to the 15-minute limit of one run, and a first attempt on 4 threads was stopped by that limit. Those runs mapped each PE of the array to 311 flops. After the PE array and chaining closure (above) each PE of the array maps to 323 flops in both builds, the 388 register bits of the specification less the group bank, which the chaining control leaves idle so that synthesis removes it, and each row adds 16 flops of gamma (62,272 in the large build). The 16 PEs of the rescan lane map to 275 flops each (4,400 in all), and ``array_small``, which keeps the group bank at its ports, holds 388 per PE and the 64 flops of gamma (18,688).

Synthesis warnings
------------------

Synthesis reports reads that can go past the end of an array. There, simulation returns x while the netlist returns any value.

- ``rtl/pea/hsl_pea_row.v``: ``cmd_job_ctx``, ``delta_q``, ``src_entry_q``, ``src_ptr_q``, ``lane_m_q``, ``window_q`` and others.
- ``rtl/tbk/hsl_tbk.v``: ``cmd_job_ctx``, and ``tail_q`` in the small build, where a write index is also wider than ``tail_q`` needs.
- ``rtl/flt/hsl_flt.v``: ``cmd_job_ctx``.
- ``rtl/spad/hsl_spad.v``: ``row_tbk_rdata`` in the small build.

In ``rtl/pea/hsl_pea_pe.v`` synthesis warns that the upper 32 bits of the source bank are read but have no driver. This holds for the 16 PEs of the rescan lane, which never load their source bank. The readers are wavefront logic that the constant owner copies of those PEs cut off, so synthesis removes them.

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
   * - ``chain_small``, ideal clocks
     - -1,456 ps
     - -257 ps
     - far store macro addresses from per-lane registered row copies picked a cycle ahead, the first row and the empty test in a pick cycle of their own, a registered copy of the summary write per group of eight rows (estimate +5 ps before and after)
   * - ``chain_large``, ideal clocks
     - -1,640 ps
     - -253 ps
     - as above (estimate +4 ps before, 0 ps after)
   * - ``pea_small`` (``hsl_pea``, ROWS=4)
     - -132 ps
     - -126 ps, and +27 ps with the rows' sequence buffer in RAM
     - the maxima of a PE decided from raw compares beside the bounds, three copies of the bank owner in each PE, and the rescan changes above. The first figure was measured before the rescan lane was merged.
   * - ``pea_large`` (``hsl_pea``, ROWS=16)
     - -213 ps
     - -257 ps, and -205 ps with the rows' sequence buffer in RAM
     - as above. The latest path after the change is in the extension lanes of a row.

The row change costs rate: passes of one score are 5.60 cycles apart instead of 4.61 (``make test``, ``pea_row_s1``). The whole builds were not synthesized again.

The pick cycle of a rescan costs rate on tandem repeats, where most anchors rescan. A rescan now takes 3 cycles with an empty mask and 15 + n cycles for n rows, and the period-11 tile of ``pea_chain_large`` runs at 0.688 anchors per cycle (``make test``, ``pea_chain_large``).

Layout
------

``make pnr`` synthesizes each run for layout, takes the netlist through the stock OpenROAD flow scripts on ASAP7 to a routed and filled layout and a merged GDS, reads the reports, and proves the routed netlist equal to its RTL. It then runs the gate-level checks of ``make gls`` (below). It is not part of the per-landing CI. The tools behind each step are listed in ``tools/README.rst``.

The small build is laid out whole (``hsl_top_small``), and a hierarchical layout from its units as hardened blocks is prepared (Whole small build, below). The large build is too large to lay out whole in the time a run may take, so it is laid out unit by unit at its own parameters (runs ``*_large``), each unit with the same config and SDC. ``hsl_pea`` of the large build has 1.68 million cells, more than a run can route in a few hours here, so it is laid out by its parts:

- ``pea_pes_large``: one row of 12 PEs (``hsl_pea_array`` with one row). The 16 rows of the array are 16 copies of it, apart from their place in the shift chain.
- ``pea_row_large``: one row controller (``hsl_pea_row``) with its sequence buffer and four extension lanes. There is one per row.
- ``pea_chain_large``: the chaining control (``hsl_pea_chain`` with 16 rows) with the rescan lane and the far store.

The edit-distance result merge and the glue of ``hsl_pea`` itself are in none of these runs. Line ``pea_glue_small`` lays them out at the small build's four rows, around the chaining control and the PE array as hardened blocks (Hardened blocks, below). ``hsl_pea_chain`` does not elaborate with one row, and the PE array of 16 rows is too large for a block run here, so the glue has no large-build line. ``hsl_spad`` of the large build is laid out as its row slice (``spad_slice_large``) and its traceback network (``spad_net_large``), because each slice is placed beside its PE row. The runs are the lines of ``syn/layout/runs.list``, smallest first, and ``make pnr PNR_ONLY="cmd_large top_small"`` runs a subset. ``make pnr-runs`` runs the same lines without the gate-level checks. Each run writes ``build/pnr/<run>/``, and ``build/pnr/summary.rst`` collects the figures, the core count and the wall time of each stage.

Setup
~~~~~

- ``syn/layout/config.mk`` holds the flow settings of every run. The SRAM and register-file macros that ``rtl/models/`` models come in through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. Timing is signed off at the corners WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), with the macro libraries at both. The core starts at 50% utilization (``syn/layout/runs.list``). Runs that are crowded by their pins or macros, or that route on the four layers of a block, start lower: 30% for ``spad_net_large`` and ``spad_small``, 35% for ``dma_large``, ``dma_small``, ``spad_slice_large``, ``flt_small`` and ``pea_glue_small``, 40% for ``rmq_large``, ``rmq_small``, ``flt_large``, ``pea_pes_small`` and ``pea_chain_small``, and 42% and 33% for ``glb_large`` and ``glb_small``.
- ``syn/layout/hsl_layout.sdc`` has the clock of 1,739 ps and a maximum (500 ps) and minimum (50 ps) input and output delay on every port. Setup has 50 ps of clock uncertainty, as in synthesis. Hold has 20 ps, because jitter does not count against a check on one edge and the propagated clock tree gives the skew. With 50 ps on hold as well, ``cmd_large`` had 3,333 hold violations among 3,363 registers after clock tree synthesis, and repair stopped at its buffer limit with -7 ps left at BC.
- The port delays are given against a virtual clock (``clk_io``), which stands for the registers on the far side of each port. Those registers hang on the same clock tree in the whole build, so after clock tree synthesis ``syn/layout/port_latency.tcl`` moves every port delay, with its budget unchanged, to the clock arrival at one register clock pin (``-reference_pin``), the one whose latest arrival is nearest the mean of all clock pins. In a run with blocks, their clock pins are left out (Hardened blocks, below). It then runs the timing repair of the stage (``SKIP_CTS_REPAIR_TIMING`` moves it there). Before this, ports were timed against the ideal clock edge. In the large units the tree is deep (844 to 1,117 ps in ``glb_large``, 707 to 990 ps in ``spad_large``), so every output lost the whole insertion delay on setup and every input had to be delayed by it for hold. ``glb_large`` then ended clock tree synthesis at -1,481 ps of setup and -757 ps of hold with 58,966 hold buffers, where repair stopped at its buffer limit, and global routing failed on congestion. ``spad_large`` ended it at -1,456 ps and -861 ps.
- Each corner times the ports with the arrival of its own corner at that pin: WC with the WC arrival and BC with the BC arrival, the early one where a port launches a hold check or captures a setup check and the late one otherwise. A source latency on the virtual clock would be one value for both corners, and the latest arrival over the corners is the WC one, which credited the hold of every input at BC by the difference. In ``prf_large`` the port paths start at 118.5 and 132.2 ps (early, late) at WC and at 71.1 and 79.0 ps at BC. In ``prf_small`` the reference pin arrives at 101.4 and 122.5 ps at WC and at 65.9 and 79.3 ps at BC on the placement estimate after clock tree synthesis, and at 93.3 and 113.8 ps and 61.0 and 74.3 ps on the routed wires of the final stage. These were read with ``report_checks`` from every input and to every output at each corner, on the database and SDC file that each stage from clock tree synthesis to the final report loads, and every such path was timed against ``clk`` at that pin.
- The clock tree stage of the stock flow writes its timing report (``4_cts_final.rpt``) and its metrics before ``port_latency.tcl`` runs, with the ports on the ideal ``clk_io`` and no repair, so the script writes both again once its repair is done. The stage's database and SDC file are not touched by this. ``prf_small`` gave the same database after clock tree synthesis, the same routed netlist and the figures of its row below with and without the second report (``make pnr-runs PNR_ONLY=prf_small``).
- The reset input of a unit run is the output of the reset synchronizer at the top, so it is timed as a register output, with the 500 ps and 50 ps budgets of every port (Reset distribution, below). It is a false path only at a whole-build top (``hsl_top*``), where it meets the synchronizer alone and its release is asynchronous to the clock. Until clock tree synthesis only data pins are timed, because the reset is one unbuffered net before placement. ``syn/layout/time_resets.tcl`` takes that exception back before clock tree synthesis, so recovery and removal are checked at every asynchronous pin in every later stage and at sign-off, and a block's timing models carry the reset arc.
- Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``) after clock tree synthesis and after global routing. ``gpf_large``, ``seq_large`` and ``pea_row_large`` missed hold at BC after routing with 20 ps, and they keep the 60 ps with which they passed.
- Hold is repaired once more on the routed design, because the estimate of global routing does not bound the routed hold slack. ``syn/layout/routed_hold.tcl`` runs after detailed routing. It extracts the routed wires, and if either corner misses hold it repairs hold to a 5 ps margin, places the new cells, updates the global routes of the nets it touched and routes them again in detail. It repeats this up to three times and stops as soon as both corners meet. A run that meets hold after routing is left as it was.
- Pins are placed on M4 and M5 and may take every track. ``dma_large`` has 2,622 port bits on a core of 108 um, so its pins keep one free track between them and use M6 and M7 as well.
- Macros keep a halo of 2 um. The pins of a fakeregfile macro lie on one edge, 0.144 um apart, each between the ends of two of the macro's own M4 supply pins, so they can only leave on M4. ``syn/layout/regfile_pins.tcl`` blocks M5 above that pin column after macro placement, because vias dropped onto the pins from M5 shorted on the one M5 track above them. ``dma_large``, ``pea_row_large`` and ``tbk_large`` keep their rows 10 um from their fakeregfile_128x64 macros, because at 2 um the supply via stacks of the first M5 straps hemmed the pins in. The filter runs (``flt_large``, ``flt_small``) keep their macros and rows 10 um from a pin edge and 2 um above and below, because macro placement packed the link macros in columns with facing pin edges 2 um apart. Only these five runs use the blockage.
- ``top_small`` has settings of its own to bound its run time, each with its reason in the config: placement that is not timing driven, repair of the worst 5% of violating endpoints in each pass, no last-gasp repair and at most 30 router passes. Its flow has a limit of 14,400 s, and every other run 7,200 s (``PNR_TIMEOUT``).
- ``syn/layout/final_checks.tcl`` writes the worst setup and hold endpoints at each corner and counts nets of two or more pins without a wire. ``syn/layout/check_layout.py`` reads these reports and the flow's metrics. A missing report or section, or a line it does not understand, fails the run.

Reset distribution
~~~~~~~~~~~~~~~~~~

The large build is laid out unit by unit, so its synchronized reset, one net from the last flop of the synchronizer to about 42,000 flops, is timed in two parts that share the cycle as a data port does.

- The top has the 500 ps of an input budget at WC, counted from the clock arrival at a register of mean insertion delay to the ``rst_n`` pin of each unit. It holds the clock-to-output of the synchronizer (about 99 ps for a DFFASRHQNx1 flop at WC in ``prf_large``) and a buffered net to one pin per unit instance, so its fan-out is a few tens of pins and not the flops.
- At BC the reset must not reach a unit pin earlier than 50 ps after that clock arrival. The clock-to-output of such a flop is about 39 ps at BC, so the top needs at least one buffer after it and must clock the synchronizer near the mean insertion delay.
- Each unit has the rest of the cycle for its own tree, 1,739 ps less the 50 ps of setup uncertainty, the 500 ps of the top and the recovery time of its flops (34 ps at WC), or about 1,155 ps. ``prf_large`` uses 479 ps of it.

The unit runs check their own part at every asynchronous pin. The top's part is not checked by any run of the large build, and its 500 ps must be met by the top-level layout. In the hierarchical small build the blocks' timing models carry the recovery and removal arcs of ``rst_n``, so the top of ``top_blocks_small`` times the net from the synchronizer to the blocks.

A run passes when every net is routed, the router reports no DRC violation, no setup or hold slack is negative at WC or BC, and the routed netlist is proved equal to its RTL. A run that misses is recorded with its best figures, and its failing paths go to the RTL, never to the clock.

Results
~~~~~~~

Cells count every placed standard cell, buffers and tie cells included, but not taps and fillers. Area is that of the cells and macros. Slack is in picoseconds, DRC counts the router's violations after its last pass, and time is the wall-clock time of the whole run (synthesis, flow and equivalence) on a machine shared with other jobs. Cores is the number the router was given (``PNR_CORES``), and synthesis and equivalence ran on as many threads. Every row with a commit in the RTL column is from ``make pnr-runs PNR_ONLY=<run>`` on the config and SDC of that commit, which for each line are those committed now.

The RTL column gives the commit that a run was made on. Commits 681b9e0 and 709095e hold the RTL before the last changes to ``hsl_cmd``, ``hsl_dma`` and ``hsl_top``, and the later commits hold the final RTL. No file that the lines run on the two earlier commits read was changed (``git diff 681b9e0 e975e58 -- rtl/``), so every such row stands for the final RTL. The rows of the buffer and of the whole small build were not run again and keep older figures: grouped is the RTL with the buffer built as four bank groups, and 1-cycle the RTL with one-cycle buffer reads and one scratchpad.

================  ================  =======  ======  ==========  ========  =======  ========  =======  ===  ========  ===========  =======  =====  ========
Run               Stage reached     Cells    Macros  Area (um2)  WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Equivalence  RTL      Cores  Time (s)
================  ================  =======  ======  ==========  ========  =======  ========  =======  ===  ========  ===========  =======  =====  ========
cmd_large         final report      14,983   0       2,010       +337.4    +25.3    +566.3    +19.6    0    0         proved       e975e58  2      72
prf_large         final report      15,215   0       2,174       +304.1    +20.5    +784.4    +21.4    0    0         proved       e975e58  1      67
dma_large         final report      35,233   4       6,106       +198.4    +27.0    +464.1    +18.4    0    0         proved       e975e58  2      180
rmq_large         final report      58,925   248     32,731      +370.9    +21.1    +795.9    +9.1     0    0         proved       e975e58  1      269
flt_large         final report      119,896  78      33,995      +118.7    +24.1    +578.8    +18.8    0    0         proved       f5dd22d  2      343
tbk_large         final report      150,125  2       22,026      +140.8    +20.0    +775.8    +8.3     0    0         proved       709095e  2      429
seq_large         final report      205,615  0       25,902      +109.3    +40.9    +457.0    +31.4    0    0         proved       e975e58  2      640
gpf_large         final report      152,239  7       39,859      +124.5    +36.3    +429.8    +21.2    0    0         proved       709095e  1      437
glb_large         global route      95,320   128                 -1.7                                                 not run      grouped  2      911
spad_slice_large  final report      6,764    10      16,411      +207.5    +39.5    +486.0    +21.9    0    0         proved       681b9e0  1      95
spad_net_large    final report      16,974   0       2,110       +369.8    +37.9    +529.3    +20.4    0    0         proved       681b9e0  1      105
pea_pes_large     final report      47,353   0       5,764       +75.5     +27.1    +637.8    +19.5    0    0         proved       709095e  1      239
pea_row_large     final report      75,145   2       10,708      +4.5      +81.8    +569.7    +54.7    0    0         proved       681b9e0  1      400
pea_chain_large   final report      340,156  132     62,624      +146.0    +36.9    +494.9    +4.6     0    0         proved       681b9e0  2      1,237
top_small         global placement                                                                                    not run      1-cycle  2
cmd_small         final report      14,963   0       2,009       +247.2    +21.9    +528.6    +19.9    0    0         proved       e975e58  1      64
prf_small         final report      10,361   0       1,528       +235.3    +23.8    +747.1    +20.4    0    0         proved       e975e58  1      56
dma_small         final report      35,423   4       6,101       +206.6    +21.7    +470.1    +14.3    0    0         proved       f5dd22d  1      209
rmq_small         final report      60,119   248     33,272      +194.6    +26.4    +707.9    +17.7    0    0         proved       e975e58  1      435
spad_small        final report      35,178   40      66,582      +207.5    +36.4    +463.8    +19.8    0    0         proved       c1839bb  1      571
flt_small         final report      114,219  75      32,357      +102.9    +23.7    +547.9    +17.5    0    0         proved       349b330  1      871
tbk_small         final report      30,994   0       4,497       +168.4    +29.8    +755.4    +19.6    0    0         proved       c1839bb  1      160
seq_small         final report      103,229  0       14,685      +168.5    +34.1    +467.9    +15.5    0    0         proved       f5dd22d  1      431
gpf_small         final report      104,094  4       27,494      +202.4    +43.8    +461.7    +16.1    0    0         proved       664575b  1      565
glb_small         global route      83,047   32                  -0.2                                                 not run      grouped  3      315
pea_pes_small     final report      197,582  0       23,781      +76.8     +27.0    +598.2    +19.3    0    0         proved       e975e58  1      1,248
pea_chain_small   final report      215,726  132     44,271      +110.7    +39.6    +424.3    +10.6    0    0         proved       681b9e0  1      1,086
pea_glue_small    global route      394,040  10                  -3,420.5                                             not run      eb2eeab  2      1,855
top_blocks_small  not run                                                                                             not run
================  ================  =======  ======  ==========  ========  =======  ========  =======  ===  ========  ===========  =======  =====  ========

The wall time of each step of the flow, in seconds, is below. A step marked failed is where the flow stopped, and stopped marks a step that was still running when the run was stopped. Detailed route includes the hold repair after routing.

================  =============  ==========  =============  ==============  ================  ==================  ==========
Run               floorplan (s)  macros (s)  placement (s)  clock tree (s)  global route (s)  detailed route (s)  finish (s)
================  =============  ==========  =============  ==============  ================  ==================  ==========
cmd_large         4              0           11             7               4                 6                   3
prf_large         2              1           9              5               4                 6                   3
dma_large         4              5           27             19              13                36                  11
rmq_large         10             38          46             24              21                49                  16
flt_large         11             16          63             59              33                60                  18
tbk_large         10             7           70             48              27                56                  34
seq_large         15             1           125            92              61                105                 39
gpf_large         9              12          71             50              44                67                  27
glb_large         10             2           314            242             320 (failed)
spad_slice_large  2              16          10             6               7                 14                  7
spad_net_large    4              0           21             12              10                16                  7
pea_pes_large     6              0           40             28              19                33                  14
pea_row_large     6              7           47             78              101               42                  17
pea_chain_large   34             42          188            142             75                128                 42
top_small         151            232         334 (stopped)
cmd_small         2              0           8              4               3                 5                   3
prf_small         1              0           6              3               2                 3                   2
dma_small         4              42          25             15              10                17                  8
rmq_small         20             40          73             44              48                119                 22
spad_small        5              32          76             34              71                233                 33
flt_small         23             37          146            171             71                154                 30
tbk_small         4              0           23             14              9                 15                  8
seq_small         9              0           67             49              30                50                  20
gpf_small         9              15          77             78              43                117                 25
glb_small         5              1           112            79              99 (failed)
pea_pes_small     26             2           184            121             102               173                 50
pea_chain_small   31             70          162            114             71                180                 52
pea_glue_small    34             29          262            246             1,220 (failed)
================  =============  ==========  =============  ==============  ================  ==================  ==========

Notes on the runs:

- Every line laid out on the final RTL passes except ``pea_glue_small``. Four passed on a second attempt with other settings, each with its reason in ``syn/layout/config.mk`` or ``syn/layout/runs.list``, as the notes below say. No run needed the hold repair after routing, because each met hold at both corners on its extracted routed wires, so ``routed_hold.tcl`` only extracted them.
- The narrowest margins are +4.5 ps of setup at WC in ``pea_row_large``, from the input ``pe_lane_query`` into the address of the row's sequence buffer macro, and +4.6 ps of hold at BC in ``pea_chain_large``, from ``u_rescan.wr_state_q`` into a rescan state macro. Several other worst hold endpoints at BC are macro data pins as well (``tbk_large`` +8.3 ps into its store, ``rmq_large`` +9.1 ps into a level 3 macro).
- ``tbk_large`` maps its walked-run store to two fakeregfile_128x64 macros. With the common settings the router left 360 violations on M4 at their pin edge, the fault that ``dma_large`` had, and with the halo and pin blockage of ``dma_large`` it routes clean.
- ``flt_large`` and ``flt_small`` have 78 and 75 macros, 36 and 33 of them fakeregfile_128x64 for the link and list RAMs. At 50% macro placement packed the link macros in columns with facing pin edges 2 um apart, and detailed routing stalled there at 3,573 and 1,523 violations, after which the extraction for the hold repair stopped on the faults. With 10 um across the pin edges, the pin blockage and 40% (``flt_large``) or 35% (``flt_small``, a block on four layers) both pass.
- ``spad_small`` is the small build's scratchpad as one block, with 40 fakeram7_64x256 macros, which at 50% took 62,244 of its 127,850 um2 of core. Global routing on four layers failed with 41% of the die over capacity. At 30% it passes.
- ``pea_glue_small`` misses. It places ``pea_chain_small`` and ``pea_pes_small`` as blocks, with the four row controllers of ``hsl_pea`` flat around them. At 50% (a die of 631 um) global routing failed with 32% of the die over capacity, most of it on M6 and M7, the only layers over the blocks. At 35% (a die of 753 um) the first global route left only 2.3% of the die over capacity, but after clock tree synthesis the repair stood at -3,420 ps of setup and -708 ps of hold, with a clock tree of about 2,100 ps to the array block. The repair during global routing then added 154,365 buffers, after which 6% of the die was over capacity and the run stopped. The worst paths start at a row controller's ``state_q`` and end at the PE array block (-1,993 ps) and at the output ``pea_spad_wdata`` (-3,420 ps). Its row gives the second attempt with the setup slack of the repair after clock tree synthesis, and no routed figure or equivalence check exists for it. Both attempts ran as ``make pnr-runs PNR_ONLY=pea_glue_small`` on the abstracts of the two block rows above, which ``make pnr-blocks`` would have laid out again.
- The unit lines of the small build are named as blocks of ``top_blocks_small``, so each is laid out as a block and leaves its abstract, although only ``pea_glue_small`` places any so far.
- ``glb_large`` and ``glb_small`` were not run on this RTL, because the buffer's layout is a listed miss after two attempts on the grouped buffer (known issues, Missed targets). Their rows are from the second attempt, with the macros placed as four stacked lines of bank pairs around a central port band (``syn/layout/glb_macros.tcl``) and the pins on the side edges of that band (``syn/layout/glb_pins.tcl``). ``glb_small`` is laid out at 33% with an aspect ratio of 1.27 (494 by 627 um) as a block on M2 to M5, and ``glb_large`` at 42% with 3.4 (513 by 1,736 um). Both met setup within 2 ps after clock tree synthesis by the repair's estimate at WC (``gnt[1]`` and ``gnt[5]``) and failed global routing on congestion, ``glb_small`` with 366,200 tracks of overflow and 41.5% of its tracks used, and ``glb_large`` with 539,837 and 26.0%. The overflow lies in the channels and pair gaps of the two lines beside the port band, where placement put the groups' read muxes, whose inputs from the group's other channel then crossed the macros sideways. The next attempt should hold those channels to a low cell density with partial placement blockages. The first attempt, with each group's macros as one block in a corner of the core, failed with 1.23 million tracks of overflow in ``glb_small``. Splitting ``addr`` across the two side edges cost 257 ps of setup on ``glb_prf_conflict``, which is why the request and grant pins stay together.
- ``top_small`` was not run on this RTL, because the flat whole small build holds the buffer and needs the whole machine for hours. Its row is from the 1-cycle RTL (928,675 cells and 478 macros from synthesis), with the run-time settings of the config on two cores, and it was stopped in the resizing step after global placement, so no routed figure, DRC count or equivalence check exists for it.
- ``top_blocks_small`` was not run, because it places ``glb_small`` as a block.

Hardened blocks
~~~~~~~~~~~~~~~

A run can place other runs as hardened blocks. The last column of ``syn/layout/runs.list`` names them, and each block is an earlier line of the list laid out with the same config and SDC. ``make pnr-blocks PNR_ONLY=<run>`` lays out the blocks of each named run first and then the run itself, and ``make pnr-runs`` does the same in the order of the list.

- A block keeps its supply grid and its signals on M5 and below (``syn/layout/block_pdn.tcl``, ``MAX_ROUTING_LAYER``). Its M5 stripes and its M4 and M5 ring are pins.
- After its own checks, the block run writes its abstract with the stock flow's ``generate_abstract`` step: a LEF view that blocks every layer it uses, a timing model at WC and at BC, and its GDS. The timing models carry the insertion delay of the block's own clock tree.
- The parent is synthesized with each block module as a black box, timed by its WC model, and its instances lose their parameters, because the block was laid out at the parameters of its own line. A block module that the parent instantiates with two sets of parameters is refused, because one layout cannot serve both.
- The parent places the blocks as macros with a halo of 5 um. Its M6 straps run across them and reach their M5 supply pins (``syn/layout/top_pdn.tcl``), and its own signals pass over them on M6 and M7. SRAM and register-file macros in the parent keep their M4 to M5 connection.
- Equivalence compares the blocks at their pins, and each block is proved in its own run.
- The reference pin of the port delays is chosen among the parent's own clock pins. The blocks' clock pins are left out of the mean and of the choice, because clock tree synthesis balances a block's registers, whose insertion delay its timing model carries, with the parent's, so a block pin arrives earlier than the parent's registers by that delay. In a small parent of our own with 288 registers and two blocks, each an 8-stage pipeline of 256 registers (not kept in the repository, ``make pnr-blocks`` on a run list of its own), a block pin arrived at 33.5 ps at WC and 23.1 ps at BC, against 113.0 and 60.3 ps at the reference register. That parent's ports were timed from the register against ``clk`` at both corners in every stage from clock tree synthesis to the final report. ``port_latency.tcl`` stops with an error if it finds no clock pin of a block that the run places.

Within a block, ports are still timed against the 500 ps budgets of the SDC. In the parent, the real paths between blocks are timed through the models, so a wire between two units is checked once, end to end, and not in two halves.

``pea_glue_small`` is the parent run made on the final RTL. Its flow placed and powered both blocks and passed clock tree synthesis, and it failed global routing after timing repair at both utilizations tried (Results, above), so no parent has been routed yet. The only path report it left after clock tree synthesis was the stage's own, written before the port delays were moved (Setup, above), and it has not been laid out again since.

``spad_large``, since taken out of the list, was the first parent run. Its flow reached clock tree synthesis with the 16 slice blocks placed and powered, but it showed two points that still hold:

- The core of a parent is sized at its utilization over the whole area of its blocks, so 50% left half of a 1,236 um die empty and stretched every wire from the pins to the blocks. The right utilization of a parent depends on how much of its logic and wiring lies outside its blocks, and ``pea_glue_small``, whose four row controllers are flat and route over the blocks, overflowed at 50% and still failed at 35%.
- The parent's port timing followed the mean insertion delay of every clock pin, and in ``spad_large`` that mean (1,556 ps) came from a tree of 847 to 1,577 ps, which reaches the blocks' own trees through their models.

Whole small build
~~~~~~~~~~~~~~~~~

The flat run of the whole small build (``top_small``) did not get past global placement (Results, above). Line ``top_blocks_small`` lays the build out hierarchically instead, with ``make pnr-blocks PNR_ONLY=top_blocks_small``:

- every unit of the small build is a block at its own parameters (``cmd_small`` to ``glb_small``), and so are the chaining control (``pea_chain_small``) and the PE array (``pea_pes_small``) of ``hsl_pea``;
- the top level holds the reset synchronizer, the wiring between the units, the glue of ``hsl_pea`` (array owner, range tree update register and edit-distance merge) and the four row controllers of ``hsl_pea``, which stay flat.

The row controllers stay flat because each carries its row index as a parameter (``ROW_INDEX``), so the four rows are four different netlists and cannot share one layout. If the row index were an input port tied in ``hsl_pea``, one block run of ``hsl_pea_row`` would serve all four rows and the top level would shrink to the glue alone.

The blocks are 12 runs of 10,361 to 215,726 cells. Every one but ``glb_small`` has been laid out on the final RTL and passes (Results, above), each in 56 to 1,248 s on one core, and they can run side by side. They route on four layers (M2 to M5), so ``spad_small`` needed 30% and ``flt_small`` 35%, and ``pea_pes_small`` and ``pea_chain_small`` are laid out at 40%. The top level then holds about 310,000 cells of row controllers, 8 register-file macros and 12 blocks, which is the size of ``pea_chain_large``. ``top_blocks_small`` itself has not been run, because its block ``glb_small`` fails global routing (known issues, Missed targets). When it runs, its ports must be checked, because they are timed from a register of mean insertion delay among the top's own registers, which are mostly those of the row controllers.

Gate-level checks
~~~~~~~~~~~~~~~~~

``make gls`` runs the synthesized netlist of the small build (the netlist that run ``top_small`` lays out) in the simulator, with the ASAP7 cell models, no timing and the behavioural macro models of ``rtl/models/``. Four-state simulation starts every register at X.

- ``top_smoke_small`` is the test ``top_smoke`` on the netlist, run through the shared top ``top_tests`` with ``+TEST=top_smoke`` (``dv/gls/top_smoke_small.f``). The bound checkers are left out, because they reach into RTL modules that the flat netlist no longer has. The probes are compiled with the test packages that need them, and their binds find no target in the netlist.
- ``reset_x_small`` (``dv/gls/gls_reset_x.sv``) starts the netlist with its reset and data inputs unknown, holds reset for 16 cycles with the handshake inputs idle, and checks that the eleven control outputs are known in the last reset cycle and in each of the 32 cycles after it. These are the ready and valid outputs of the register port, the valid and ready outputs of the memory port, and ``irq``. The valid outputs must also be low in reset. A copy of the testbench that leaves the reset unknown fails with 34 errors.

Both passed on the netlist of the final RTL at commit 664575b (``make gls``, 12 s and 3 s). No layout run of ``top_small`` was made on that RTL, so ``make gls`` synthesized the netlist itself, with 1,044,139 cells, 204,984 of them registers, and 543 macros, in 326 s on one thread. The file list of ``top_smoke_small`` holds the packages and probes of ``dv/tests/top/top_small.f`` without its checkers.
