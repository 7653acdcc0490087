Test plan

Every test is a class-based SystemVerilog testbench that runs under the simulator and under Verilator, checks itself, has a cycle watchdog and prints PASS or FAIL. Expected values come from the reference model ``hsl_model_pkg`` or from an independent implementation inside the test, never from the design. Random tests run on fixed seeds in CI and on further seeds in ``make test-seeds`` (Test runs). Top-level tests run both builds unless a row says otherwise, with assertions on, from a random initial state, and with the memory model adding random latency and backpressure.

Checks
------

The scoreboard compares every result record with the model's expected record (``hsl_model::map_tile``):

* header fields (status, flags, score, second-best score, mapping quality, query and reference range, path, chain and item counts, penalty, job tag, tile index) are compared exactly,
* the path is compared vertex by vertex,
* the CIGAR is checked by ``hsl_model::check_cigar`` for consumption, base-by-base ``=`` and ``X``, item boundaries and per-item penalty against the model's Gotoh DP,
* per-anchor scores and predecessors, when a test taps them, are compared bit for bit, and each transition of the chosen chains is checked against equation 1 in double precision within 1/16,
* pair results from the path finder are compared path by path (vertices, distance, rank, truncation flag),
* whether a record is TRUNCATED is decided from the model's record size and the tile's result capacity, never from the counts the design wrote,
* a tile without a record (failed descriptor read, capacity below two units, a job that failed or was aborted before the tile reported) must leave its whole record slot untouched,
* the completion entry is compared field by field, and for an aborted job only the records whose header landed are checked and counted.

Model self-tests
----------------

The model is tested on its own before it checks the design. These tests use hand-computed values and independent implementations.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - what it checks
   * - ``model_lc``
     - both log2 tables against the values written in the algorithm specification, a three-anchor chain worked by hand, validity, tie rules, predecessors beyond the window scored like near ones, a valid predecessor behind a stronger invalid one, a tie between two far predecessors, the end of the 1,024-anchor lookback, and 20,000 random transitions within the 0.0525 bound of double precision
   * - ``model_gpf``
     - a diamond with a direct edge in the specified order, the settlement limit by node and pop counts, heap overflow at 256 entries with the search going on, a full node store, a 301-vertex path, 400 random small DAGs against the exhaustive enumerator, and IR_OVERFLOW at the edge of one small-build bank from the path records of a wide bubble and from the links, chains and pair results of a line
   * - ``model_align``
     - edit distance on known pairs, Gotoh against a brute-force enumerator of every alignment on 300 random tiny pairs, wavefront word counts worked by hand, overflow by words and by length, and the CIGAR checker on good and bad run lists, merged gaps and random tracebacks
   * - ``model_record``
     - mapping quality corners and its error against the real ratio, whole records for a line, a searched SNP diamond, a listed bubble with a zero-length allele, bin 0 of the eight-unit partition, the three-path bubble and an unmapped tile, and the capacity and traffic sums
   * - ``gen_dense_selftest``
     - the generator of bubble-dense bins and reads for the row-utilization sweep, without the design, on 200 bins of 40 units with one read of 1,600 to 1,800 bases each (k-mers of 11 to 31 bases every 3 to 12 bases, 2% spurious anchors). Everything is judged from the graph and the tile. A bin must be a DAG in topological order with one source and one sink, its backbone of 20 to 80 bp vertices must give 40 units, and every unit that is not a backbone vertex must be a listed bubble whose paths are exactly the routes through it. A SNP bubble has two to four different one-base alleles. Any other bubble has one to four alleles, each of one or two vertices of 50 to 160 bp or a nested bubble of two different one-base alleles between two such vertices, and at most one zero-length path, which a single allele always gets. Listed bubbles per unit (90%), SNP bubbles (20%), nested alleles (one in seven), zero-length paths beside two or more alleles (25%) and equal bases of two alleles (25%) must lie within four standard deviations over all bins, and every length range must be reached at both ends. An anchor is true when it is exact and on the read's haplotype. True anchors must span 11 to 31 bases, lie in order along the haplotype and start 3 to 12 bases apart within a clean run, and the spurious anchors of a read must be 2% of the true ones, rounded, and at least one. One read per run may hold a spurious anchor that fell on the read's own alignment. The query length must lie within five standard deviations of the indel drift. Bins and tiles must keep the limits of the interface specification (Memory formats) and the algorithm specification (Bubble table), and every image passes the decoder of ``gen_selftest``.

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - stimulus and checks
   * - ``top_smoke``
     - one job, one tile, a line of three vertices. The record, the completion entry and the interrupt are checked.
   * - ``top_partition``
     - the two 35 bp bins of the eight-unit partition as two jobs, one read each, records against the model
   * - ``top_three_path``
     - the three-path bubble with its sequential region, with the read along S1 (a substitution every 5 bases inside V1 and V2), so that S3, the longest allele, runs longest. The record and its path are checked against the model and the haplotype. ``hsl_tb_row_probe``, bound to ``hsl_pea``, records the row, cycle and fields of every item taken (``seq_pea_item_valid[r]`` and ``pea_seq_item_ready[r]``, with ``seq_pea_item``) and the end of each item, on the row's end stream to ``hsl_tbk`` (``pea_tbk_end_valid[r]`` and ``tbk_pea_end_ready[r]``) or, for an edit-distance item, into the array's result merge (``in_valid[r]`` and ``in_ready[r]`` of ``hsl_pea_merge``). The edit-distance items are grouped by item ID and matched to the model's pairs of more than one path by their query gap, every path rank must be taken once and every item must end. S1, S2 and S3 must start on rows 0, 1 and 2 (row ``(first_row + rank mod rows) mod R`` with ``rows = min(paths, R)``) and carry the bubble's first row and block size, S1 and S2 must end before S3, the first sequential item must go to an idle row outside rows 0 to 2 (row 3 in the small build, one of rows 3 to 15 in the large build), and no sequential item may start on row 2 while it holds S3 (from the cycle after its take to its end). In the small build, where row 3 is the only idle row when the sequential items arrive, rows 0 and 1 must each take a sequential item while row 2 still holds S3. The large build has idle rows to spare, so which rows take the later sequential items there depends on the run lengths and is printed, not checked.
   * - ``top_bubble_wide``
     - a listed bubble with 24 alternative paths (more than the small build's 4 rows and the large build's 16), read along allele 20, which lies in the second wave of either build. Two jobs, run one after the other, put the bubble's first row at 0 and at R/2. The record is checked. With ``hsl_tb_row_probe`` as in ``top_three_path``, every path must carry the bubble's first row (modulo R) and a block of R rows, and run on its block row ``(first_row + rank mod R) mod R``, or on another row only if, in the cycle the path was placed there, its block row held an item or had one placed (microarchitecture specification, Rows and items). ``hsl_tb_sched_probe`` records every row's placements for this. The number of paths that ran off their block row is printed.
   * - ``top_bubble_k``
     - 17 listed alleles of 4 to 36 bases in shuffled order with k = 4, read along the tenth shortest (review case SR-3)
   * - ``top_zero_allele``
     - a listed bubble of a 12-base allele and a zero-length allele. The read takes the zero-length allele with an empty bridge item, then with one substituted base on each side of it, then the 12-base allele, and last the zero-length allele of the same bubble left out of the table, so that the search finds it.
   * - ``top_long_bridge``
     - three jobs, each a line of an anchored 60-base vertex, unanchored vertices of 4,095, 4,096 and 5,400 bases in all, and an anchored 60-base vertex, read end to end with G = 8,000. Each bridge passes 2,048 bases, so the model overflows it into one I run of the query gap and one D run of the path. The records must equal the model and their paths the haplotype.
   * - ``top_gap_classes``
     - a line of eight listed bubbles of two equal-length alleles that differ by one substitution, with query gaps of 63, 1,024, 256, 64, 1,023, 255, 5 and 300 bases in that order along the pair list, so that the gap classes of the edit-distance reader (microarchitecture specification, Edit-distance items) meet both sides of every boundary and its passes take the pairs out of list order. One anchor covers each backbone vertex, K_gc is 1 and k is 2. The read takes the first allele and the second in turn. The model must give exactly these eight pairs of two paths with these gaps, the record must equal it, and its path must be the haplotype.
   * - ``pea_row_path_end``
     - alignment and edit-distance items on one row in which one side ends inside a 16-base compare and the other runs on with base A, the value that the fill past the written bases reads as. Scores against the Gotoh DP and the Levenshtein distance.
   * - ``pea_row_steal``
     - the random items of ``pea_row_s1`` on one row, with a burst of up to three traceback reads started in one of the five cycles after each compute, so that each cycle of the pass round and the first of the next loses its bank slot in turn (review cases RR-1 and RR-2). Scores against the Gotoh DP and the Levenshtein distance. Like every random ``pea_row`` test it fails unless a second-to-last pass of a score of two or three passes has a run past the shortest extension.
   * - ``pea_row_round``
     - twelve directed items on one row, six per mode, of 120 bases with a substitution every 4 to 10 bases and one match of 24 to 72 bases, with no traceback read (review case RR-1). Their scores take one, two, three and more passes, and the long match lies on the main diagonal, which is the second-to-last pass of a score of two or three passes. A wavefront model in the testbench, written from the extent rules of the algorithm specification, gives the offsets and runs of every pass, and the cycles from each compute to the next compute of the same score must equal ``max(4, 1 + L)`` of the microarchitecture specification (Pass schedule). The pass after the one that holds the end cell is computed and dropped, and its round is not checked. The test fails unless each mode has checked rounds in scores of two and of three passes and a round longer than 4 on a second-to-last pass.
   * - ``pea_sbuf_s1``, ``pea_sbuf_s2``, ``pea_sbuf_vl``
     - random items of up to 2,048 bases per side and random diagonals through the extension lanes and sequence buffer of one row, with directed items for an empty side after reset, a full item written into the freed slot from the take, identical sides ending at and around chunk and word boundaries, a pass dropped by the row and a reset during a refill. Every extended offset is checked against a base-by-base run, the lane reads of every pass against the most that the window rule of the microarchitecture specification allows, and the cycles of every pass without a miss against the lanes' compare count.
   * - ``tbk_store_s1``, ``tbk_store_s2``, ``tbk_store_small_s1``, ``tbk_store_vl``
     - the traceback unit testbench (rows, scratchpad and ``hsl_tbk``) with item 2 of a tile kept off its row until the walked-run store has been full for 300 cycles, behind 157 items of one entry (every slot taken) or behind 117 items of 40 to 90 bases with 14% substitutions (every page taken). In a third kind of tile of 72 items the held item enters its row once the store has been full for 100 cycles and RELEASE follows while it computes. Every run and penalty is checked against the reference model, ``hsl_tbk_store_chk`` checks every stored entry back in order, and the cycle watchdog ends a hang. The 16-row rows fail unless the store was full of items and of pages and a RELEASE met a full store. The small build has one walker and no store, so its row checks that nothing hangs.
   * - ``pea_group``
     - the 16 direct PEs of the rescan lane, as the lane connects them: random anchors and jobs, each held for a run of up to 12 rows of far predecessors streamed one row per cycle with gaps. Valid flags and transition scores of every row are checked five cycles after it enters against equation 1 of the chaining reference.
   * - ``top_heap_overflow``
     - two vertices of 1 and 2 bases after the source, each with an edge to the same 200 poly-A vertices (an out-degree of 300 does not fit the vertex entry). The second fan fills the heap to 256 entries and drops the last 144 of its 200 inserts while entries remain to pop. The test confirms on the model that the heap fills and that the search still finds k paths, then checks the record (PATH_TRUNCATED included) and its path.
   * - ``top_ir_overflow``
     - small build with one bank per IR half (128 words on each side of the middle): bubbles of 25 and 26 alleles of 14 vertices, whose path records need 125 and 130 words, and a line of 20 chains with G = 0 at K_gc 6 and 7, whose links, chains and pair results need 124 and 137 words. The model must put IR_OVERFLOW exactly on the second of each pair, and the records must match it.
   * - ``top_long_overflow_large``
     - the stimulus of ``perf_traffic_large_b10`` (ten generator reads of 10,000 bases on one bin, large build) with K_gc and k as drawn and the default split of 4, 4, 2 and 6 banks (``DRAWN_KNOBS=1``). The path records of a long read do not fit that IR half, so every tile ends with IR_OVERFLOW and its searches are aborted while the heap may hold a request. Every record is checked against the model, and the bound checkers run, ``a_req_hold`` among them. The traffic target and the counter checks are left out, because no tile is aligned. It has no small-build row, so it runs in CI.
   * - ``top_spad_overflow``
     - a bridge whose wavefront needs more than 128 words in a region, and one longer than 2,048 bases on both sides. The record has the I and D runs and the OVERFLOW flag, its status stays OK, and the anchor items after the bridge and a following job run normally.
   * - ``top_rmq_hidden``
     - a read of 60 copies (small build) or 210 copies (large build) of a 30-base unit against a vertex of 30 or 19 copies, with an anchor for every pair of copies, so that each anchor's best predecessor lies beyond the window and the range maximum is an invalid anchor (review case SR-4). Three random tiles follow on bins of tandem repeats, seeded with every exact hit of each k-mer on its vertex. Records against the model's exhaustive lookback. The test reports how many predecessors a range maximum would hide.
   * - ``top_item_stretches``
     - a 1,000-base read on one vertex with 30 substitutions, one anchor per exact stretch, so that the chain is aligned as 31 anchor-to-anchor items (review case SR-1). The model must give no overflow and a penalty of 30x, and the record must equal it.
   * - ``top_align_stack``
     - a line of five vertices read end to end with 8-base anchors back to back, so that the best graph chain holds chains of 64, 65, 63, 3 and 123 anchors in that order (chains on both sides of 64 anchors, the length of an earlier anchor stack, and a short chain after a long one). Four substitutions, each at the start of an anchor block, give four items a mismatch. The model must give these chain sizes, no overflow and a penalty of 4x, and the record must equal it.
   * - ``top_truncated``
     - result capacities one unit short of the model's record, half of it and exactly the header, each with status TRUNCATED and the full counts in the header, then capacities of 1 and 0 units, which must write nothing
   * - ``top_refused_between``
     - tiles refused for a result capacity of 0 or 1 unit between tiles that run, in one job of eight tiles (run, 0, run, 1, 0, run, 1, run), and a job on the same image whose first and last tiles are refused (1, run, 0, run, 0). Both jobs are submitted together, so the second job opens with a refused tile right after the first job's last running tile. Every tile is a generator read with a query of its own, drawn at 400 to 900 bases on a bin whose every haplotype holds 900 bases. Only the reads of running tiles are redrawn when they come out shorter than 400 bases. The model must map each running tile to a path and CIGAR after at least three pairs of several paths, so that the next running tile can load while the one before is still in edit distance, graph chaining or alignment. A refused tile must end as TRUNCATED with its record slot untouched and no read of its anchors or query, and every record and both completions are checked against the model. Every running tile must take exactly one LC, GC, EDIT and ALIGN command at the filter. By the parity rule of Microarchitecture, Job and tile flow, job 0 tiles 2 and 7 and job 1 tiles 1 and 3 take the halves of the running tile before them, so each of them is ready to load and waits for those halves. The test requires the first anchor or query read of each of these four tiles to come after the filter took the ALIGN command of that earlier tile, and it must check exactly as many tiles as the pattern gives. The answers to ALIGN are not visible to the test, so this is a lower bound of the give-back. The test prints each tile's capacity and model record size and the cycles of each running tile's phases as figures. The bin and read draws are bounded, and running out of them fails the test.
   * - ``top_capacity``
     - tiles that meet each inequality of the capacity bound exactly and tiles one step past it: anchors with one anchor bank, the query with one sequence bank, the IR term with one IR bank and rho codes that put it at B and at B + 1 bytes, and an image padded to one topology bank (32 B more fails the descriptor with BIN_SIZE).
   * - ``top_first_error``
     - a job whose tile 1 breaks the anchor bound and whose tile 2 breaks it too with a result capacity of one unit, so tile 2 is refused as TRUNCATED before tile 1's CAPACITY. The completion must name tile 1 and its error.
   * - ``top_tile_checks``
     - tiles that fail BAD_TILE with no anchors, with 4,097 anchors and with no query, and a tile without anchors and a result capacity of one unit, which must be TRUNCATED, between tiles that run. Records and the completion against the scoreboard's tile checks.
   * - ``top_bad_anchors``
     - one job of seven tiles on a line of four vertices: a tile that runs, tiles whose anchors fall in ``r_end`` at the first pair, in vertex in the middle (with ``r_end`` rising across the pair), in ``q_end`` with equal vertex and ``r_end``, and in ``r_end`` at the last pair, a tile with two equal anchors, which is in order and runs, and a tile that runs. Each tile out of order must end with a header-only BAD_ANCHORS record, and the records and the completion (status and the first failing tile) are checked against the model and the scoreboard's tile checks.
   * - ``top_cq_full``
     - a completion ring of two entries that the host leaves full until three short jobs have reported their results and 2,000 more cycles have passed. No completion may be written into the full ring, STATUS.CQ_FULL must be set and CQ_TAIL held, and every completion must be right once the host takes them one at a time, which fills the ring twice. Counter 45 must count at least the 2,000 held cycles.
   * - ``top_split_change``
     - consecutive jobs with different buffer splits, with and without the same image
   * - ``top_prefetch``
     - an error response on the last beat of the next bin's prefetch while the current job's tiles compute, the failed image named again once the memory answers, and an abort during a large prefetch followed by a job naming the same image
   * - ``top_same_address``
     - a bin rewritten at the same address with a new generation, which must be loaded afresh and give records of the new image
   * - ``top_bins_same_ids``
     - two bins with the same vertex IDs and different edges, back to back
   * - ``top_three_jobs``
     - three jobs with different penalties and bins and short tiles, every record and completion
   * - ``top_abort``
     - abort of an unfetched job, of a fetched job waiting behind a running one, of a waiting job whose descriptor fails its checks, of a running job in each phase of its first tile (load, chaining, graph chaining, edit distance, alignment, writeback) and of a completed job, each followed by a job on the same image. A compute phase is found in the cycle the filter takes its execute command (LC, GC, EDIT or ALIGN), which ``hsl_tb_phase_probe`` sees at the filter's command port.
   * - ``top_abort_late``
     - an abort of a job whose records are written while its completion waits on a full two-entry completion ring, which must have no effect (the job completes OK and ABORT_STATUS reads 0), then an abort of a job after an error response on its image prefetch while an earlier job still runs, which must complete as ABORTED, and a job on the same image once the memory answers
   * - ``top_record_errors``
     - write error on each piece of a record split at 4 KB, read error on a tile descriptor, on anchors and on a query
   * - ``top_fatal``
     - error on a submission ring read with a job already held, and on a completion write after a reset: FATAL code, IRQ_STATUS.FATAL not cleared by writing, ``irq`` held, no load or completion write afterwards
   * - ``top_fatal_halt``
     - rings of eight entries, both interrupts enabled, and five one-tile jobs on one bin submitted together. The memory answers the B of completion entry 0 with SLVERR, and after a reset with DECERR. From that B on (interface specification, Errors) FATAL must read 2, STATUS must read FATAL and BUSY without CQ_FULL, IRQ_STATUS.FATAL must be set, CQ_TAIL must stay 0 and SQ_HEAD 3, ``irq`` must stay high, and no AW of any kind may be offered (``awvalid`` first high after the B cycle). The watch lasts 20,000 cycles from the B and at least 5,000 cycles past the last AR, at most 100,000. After a reset the five jobs run again, the fourth with three tiles, on a completion ring of two entries. Entry 0 must equal the model, and ``irq`` must fall once IRQ_STATUS.COMPLETION is cleared. The host keeps the ring full until the fourth job issues its first record write, then writes CQ_HEAD, and the memory answers the B of entry 1 with SLVERR. The fourth job must still have a record header to write at that B, and the same watch follows with CQ_TAIL at 1 and SQ_HEAD at 4. After a further reset the read of submission entry 2 gets DECERR while jobs 0 and 1 are held. FATAL must read 1, and both held jobs must write records and completions equal to the model. Once IRQ_STATUS.COMPLETION is cleared, IRQ_STATUS must read FATAL alone and ``irq`` must stay high for 5,000 cycles. STATUS must then read FATAL alone, SQ_HEAD and CQ_TAIL 2, exactly three submission entries must have been read and two completion entries written, and no anchor, query or record of the later jobs may be read or written. After a last reset a normal job must give a record and completion equal to the model, and ``irq`` must rise after its completion B.
   * - ``top_abort_reads``
     - memory latency of 200 cycles on every request and jobs of line tiles with 48 anchors (anchor loads of three or four bursts). A job is aborted when its image load is first offered on an idle block, a job on a new 120-unit image prefetched behind a running job is aborted when its first anchor burst is offered, and a job whose split differs from the running job's is aborted when its image load is first offered. Then a job on a new image is aborted when its prefetch is first offered behind a running job of three tiles, which must still have reads offered after the abort. Last, a job of three tiles is aborted when the anchor load of its tile 1 is first offered, with a job behind it on the image whose prefetch was aborted, which must load it again. That job's tile 0 may have written its record, which must then equal the model and be counted. Every other aborted job must complete ABORTED with 0 tiles and an untouched record slot, every other record must equal the model, and a last job on the image of the split change must run. We take the abort as accepted by the B handshake of the ABORT write, because the specification names no earlier point at the ports. No AR of the aborted job's tile table, anchors or query may be offered after that cycle, except further bursts of an anchor load whose first burst was offered by then (interface specification, Abort of a running job and Ordering rules). Image reads may go on, because a prefetch in flight completes. The test fails unless the image, or the first anchor burst, was still outstanding at the B, so that the abort met the phase it was meant for.
   * - ``dma_kill_s1``, ``dma_kill_s2``, ``dma_kill_vl``
     - the ``hsl_dma`` unit testbench with random traffic and job slots killed on ``rd_kill`` as ``hsl_cmd`` holds and releases them, some kills aimed at a tile read already on AR (``dv/unit/dma/README.rst``). Every AR must be the next burst in acceptance order, a burst may be missing only if it is a tile read whose slot was killed after its request was accepted, no tile read of a killed slot is presented for the first time from the cycle after the kill, and a presented AR stays until its handshake. Dropped bursts must drain in order with zero data and OKAY, shown ones with memory data, and the other clients must keep their data and order. The rows fail unless bursts were dropped, a read lost its later bursts after its first ones were shown and a shown AR was held under a kill.
   * - ``dma_halt_s1``, ``dma_halt_s2``, ``dma_halt_vl``
     - the ``hsl_dma`` unit testbench with one completion write per round answered with SLVERR, then a reset. From the cycle after that B no AW may be presented for the first time. Every read, and every write whose AWs were all presented, must finish with its W beats, B responses and done, and the other writes must not. Every W beat must follow its burst's AW. In every second round the error B is held back until an AW is on the port. The rows fail unless every round halted, some writes were left waiting, an AW presented before an error response was taken after it and W beats were sent after one.
   * - ``top_abort_random``
     - batches of one to three jobs of up to three generator tiles of 100 to 400 bases, on new and reused bins, with a memory latency of 1 to at most 200 cycles and backpressure drawn for each batch. One job of each batch is aborted at a drawn point: in the ring before the doorbell, fetched behind a job that loads, when its submission entry is first offered, when its new image is first offered, when the first anchor burst of a drawn tile is offered, at the next execute command of a drawn operation (LC, GC, EDIT or ALIGN) after that burst, or when the first record write of a drawn tile is offered. Each point and a batch without an abort come once in a drawn order, and six drawn points follow. In half of the batches the job after the aborted one names its image. As in ``top_abort_reads``, the abort is taken as accepted at the B of the ABORT write. No AR of the aborted job's tile table, anchors or query may be offered after that cycle, except further bursts of an anchor load whose first burst was offered by then. We take a record as issued when its first AW was offered by that cycle (interface specification, Abort of a running job). Such a record must be written in full and equal the model, and no byte of the job's other record slots may be written. The completion must be ABORTED with error ABORTED and class NONE and count exactly the issued records. When every record of the job was issued, the abort may have come after the job's last result, which has no effect (interface specification, Ordering rules), so a completion that is not ABORTED is checked as a normal one. ABORT_STATUS must read the held index after an abort in the ring, 0 after an abort of a job that holds a slot, either of the two after an abort while the job waits or is fetched, and 0 at the end of every batch. Every other job must complete in submission order with records equal to the model. At the end SQ_HEAD must equal SQ_TAIL and CQ_TAIL must equal CQ_HEAD, STATUS, FATAL and ABORT_STATUS must read 0 and IRQ_STATUS 1, and the byte counters of classes 1 to 7 and the tile and job counters must equal the monitor's bytes and the counts of the checked completions. After a reset, two to five jobs run on rings of eight entries with both interrupts enabled, and the B of a drawn completion entry gets SLVERR or DECERR. The entries before it must equal the model. From the failed B, FATAL must read 2, STATUS FATAL and BUSY alone, IRQ_STATUS.FATAL must be set, ``irq`` must stay high and CQ_TAIL must stay at the failed entry. SQ_HEAD must lie between the failed entry plus one and plus three, and at most the job count, because three slots are held. No AW may be offered after the failed B, watched as in ``top_fatal_halt``. A job after a last reset must equal the model.
   * - ``top_bin_format``
     - a bin image with a bad magic, and descriptors that fail two checks (K_RANGE before SPLIT_SUM) and one check
   * - ``top_desc_checks``
     - each descriptor check the other tests leave out (KGC_RANGE above and below its range, ZERO_SIZE on the tile count and the bin size, PENALTY on x, e1 and e2, ALIGN on the image address, the tile table address and the bin size), pairs of failing fields for each step of the stated order from K_RANGE to BIN_SIZE, and a clean job on the same image afterwards. Then two jobs on an image with a bad magic, which must each load and check it (BIN_FORMAT), and a job on the same image once the magic is mended, which must load it a third time and run.
   * - ``top_reset``
     - reset in mid-traffic and a register access in the first cycle after the synchronized reset
   * - ``top_reset_phases``
     - reset in each phase of a job (load, chaining, graph chaining, edit distance, alignment, writeback, completion), found as in ``top_abort``, a register read issued after edge 2 and accepted at edge 3, then a clean job with a memory that answers every request at the earliest cycle
   * - ``top_long_items``
     - three jobs of designed reads whose items reach the specification's 2,048 bases per side. Step items of up to 1,000 bases on one vertex carry substitutions at item positions 15 and 16, 63 and 64, 111 to 113 and 127 and 128, indels there that put the two sides on different 64-base chunks, gaps of 8 to 16 bases, and items of 127, 128, 256 and 384 bases that end on or beside a 128-base word. Bridges across interior vertices have 2,048 bases on both sides, exact and with substitutions at the vertex joint and on the last base, 2,047 against 2,048, 2,049 on either side or both (overflow, status OK with flag OVERFLOW), sides of 300 against 1,300 and 1,400 against 1,500, an empty side against 12 bases on either side, 2,049 query bases against an empty path, and sides of 64 and 192 bases whose last base is substituted. Listed bubbles give edit-distance items of 2,048 bases, of 2,049 (overflow, the shorter allele wins on path distance), of 1,000 bases with differences at chunk edges, and of 360 and 400 edits. Every record is checked against the model.
   * - ``top_mode_mix``
     - one job of nine tiles on a generator bin with long components added, in which tiles that need edit-distance mode alternate with tiles that do not (a step tile, a 1,924-base bridge, a single anchor of a 1,024-base read), with items from a few bases to 1,924. Three random jobs with their own penalties follow in the same submission. The model must show at least six changes between the two kinds of tile, and every record and completion is checked.
   * - ``top_chain_overflow``
     - one IR bank per half and a line of 160 (small build) or 600 (large build) one-anchor vertices at K_gc 1, so that the links, chains and pair results fill the lower half within the first half of the chains (review finding PF-1). The tile must end with a header-only IR_OVERFLOW record and the completion must name it, which needs the chain stream to the path finder closed. A clean 12-vertex tile follows in the same job. One job keeps the path finder idle (G = 0 and a base between the vertices), the other has a search per pair.
   * - ``top_record_area``
     - one IR bank per half and one job of six tiles on a line of 1,000-base vertices (two in the small build, eight in the large), each read with a substitution every 6 bases over its first part and one anchor per exact stretch, so that the CIGAR runs fill the record area of the lower half. The number of substitutions is searched on the model for the largest record that fits and the smallest that does not, and the model must put IR_OVERFLOW on the second only. Then a record 40 substitutions further with a result capacity of 2 units must be IR_OVERFLOW rather than TRUNCATED, the same read with two anchors swapped must be BAD_ANCHORS, and a clean tile must run. Every step item holds one substitution in six bases, so its optimal alignment and run count are unique. Records and the completion against the model.
   * - ``top_many_items``
     - a 10 kb read on the small build, along 12 vertices of 900 bases joined by listed SNP bubbles, with 3% substitutions and 0.8% insertions and deletions. The model's M-region words over all items must come to at least three turns of each row's ring on average (3.1 at seed 1), so every ring wraps while traceback runs. A read that falls short is drawn again, up to four times, and the test fails if none reaches three turns. The record is checked, and the watchdog ends a hang.
   * - ``top_overflow_after_bubbles``
     - one IR bank per half and two jobs whose reads first cross four listed SNP bubbles, so that pair words and path records of several paths are written before the tile overflows (review case ES-4). In one job a line of one-anchor vertices at K_gc 7 then fills the lower half with links, chains and pair words (24 vertices in the small build, 80 in the large), and in the other a listed bubble of one-base vertices fills the upper half with path records (25 alleles of 14 vertices in the small build, 32 of 64 in the large). The model must end both tiles with IR_OVERFLOW, and must not with the bubbles alone. The records and completions must equal the model, and ``hsl_tb_row_probe`` must see no edit-distance item taken by a row.
   * - ``top_early_end``
     - tiles that end while the filter's item sources are busy, each followed by a normal tile whose record must equal the model (review finding IS-5). A job of one tile on a bin of 40 listed bubbles of short alleles, read with 15-mer anchors, is aborted once the array is in alignment mode, and again in edit-distance mode, with at least a quarter of the tile's items of that mode handed from the filter to the scheduler (``hsl_tb_row_align_probe``). The test fails unless the abort's register write completed before the filter had handed over the last item of the mode. A record area that fills about halfway through the alignment items follows (one IR bank, a line read with a substitution every 6 bases): the model must put the filling item before 60% of the items, and at least eight items must still be handed over when that item's end is taken. Last, listed bubbles whose path records overflow the upper half of one IR bank after pairs of several paths were written, so that the tile gets no edit-distance item, and a short tile after it in the same job, whose edit-distance items must be the only ones handed over. An IR_OVERFLOW cannot arise in edit-distance mode, because every table of the IR half is settled before EDIT starts.
   * - ``top_prefetch_late``
     - a job of one random tile, and once its anchors and query are in, a job on another bin, whose image is then prefetched while the tile computes (review finding IS-4). The memory model holds back the burst that carries the first edge entry of the next job's first search, a burst in the middle of the image, until every other burst of the image has returned and the current job's record header is issued (at most 100,000 cycles), so that the next job's first tile starts as the held words arrive. Reads are delivered in issue order, so the held burst also holds the next job's tile loads. The test fails unless the held burst was read, returned last of the image, does not hold the image's last address and was released before the current job completed. The records of both jobs must equal the model.
   * - ``top_path_words``
     - three anchored vertices joined by two ladders of ten SNP diamonds, searched with k = 4 and K_gc 4, so that each of the three pairs has four paths of 22 or 43 vertices, whose path records take 7 or 12 buffer words (review finding IS-3). The read follows the model's last-ranked path on each ladder, so that its bridge has the only edit distance of zero. The model must give these pairs, every path rank must be taken as an edit-distance item, and the record must equal the model.
   * - ``top_shared_pred``
     - anchors a0 (20, 20), a1 (40, 40), a2 (40, 41), a3 (60, 60) and a4 (80, 80) of 20 bases on one vertex, where a1 and a2 both take a0 as predecessor and the best chain is a0, a1, a3, a4, then a tile of 99 anchors on the diagonal of a 2,000-base vertex with an anchor one query base off the diagonal beside every third, which takes the same predecessor as its neighbour on the chain (review finding IS-1). The model must give these predecessors, a best chain of more than 65 anchors in the second tile and at least 20 shared predecessors on it, and the records, CIGAR and ranges included, must equal the model.
   * - ``top_ir_one_bank``
     - a bin of 40 bubbles (70% listed) and two jobs of eight tiles (small build) or four (large) with the split 4, 1, 2 and 9 banks (A, I, S, T), so that each IR half is one bank and the filter's record writes, the write source's reads, the path records and the reads of the feeder and the filter all meet on it (review case LR-3). K_gc is 4, k is 3 and reads of 250 to 700 bases (small build) or 800 to 2,400 (large) carry a 12-base anchor every 6 bases. Tiles are drawn until the model gives enough per job that fit the IR half and have a pair of several paths. Every record and completion is checked against the model. ``hsl_tb_glb_wait_probe`` counts per buffer port the accesses that waited for their bank, and the test fails unless a write of the filter and a path read of the feeder waited and the write source read a word within 16 cycles of the filter's write of it. The path finder writes its records during LC, when only the filter's port shares the bank, so its waits are printed and not required (8 of 3,081 path record writes waited in the large build and none in the small).
   * - ``flt_port_s1``, ``flt_port_three_s2``
     - ``hsl_flt_port`` with 12 and 3 clients that raise random reads and writes and hold them until their grant, against a buffer that refuses grants at random, in phases of light and heavy load (review case ES-6). A reference port in the testbench registers one request per cycle from the clients that ask, leaving out the one whose request the register still holds, and picks the least recently served, with clients never served taken in any order. Each cycle the port's request and payload, the client grants and the client read returns are compared with it, and a read must return to its client exactly ``HSL_GLB_RD_LAT`` cycles after the buffer grant. No request may wait for more than one pick of each other client. The test fails unless every client is served, the buffer refuses a grant, a client asks again in the cycle after its grant and a request waits for every other client.
   * - ``flt_edges``, ``flt_edges_small``
     - well-formed edge tiles in the filter unit test's environment, each run twice: soft clips of zero at both ends, a query of one base, the fallback anchor on a query of four bases, and bridges with both sides empty, with query bases only and with path bases only. Every record is checked against the model as in ``flt_s1``. The ``_small`` row runs the small build's filter.
   * - ``flt_port2_random_s1``, ``flt_port2_random_vl``
     - the tiles of ``flt_s1`` with buffer port 2 granting 70% of the requests at random and returning random data in the cycles without a read word, under the simulator and under Verilator.
   * - ``flt_edit_port_s3``, ``flt_edit_port_small_s5``
     - ``hsl_flt`` in the filter unit test's environment, on the tile of ``flt_edit_rate``, a tile of listed bubbles of 5, 8, 17 and 32 alleles of several words each, a tile of two pairs of several paths in passes 1 and 3 and single-path pairs between them (shorter than the list credits, review finding SG-2), a tile whose searched pair stores records 0, 2 and 3 of its k = 4 target pops (review finding SG-1) and 12 random tiles, with buffer ports 2 and 6 that return read words ``HSL_GLB_RD_LAT`` cycles after a grant they give in 40% of the cycles and a scheduler, results and DMA that hold back at random (review cases ES-2 and IS-3). From the EDIT command to its done the accesses of the tile's IR half are counted by address on both ports: every path record of a pair of several paths must be read exactly once on port 2, and the last record of a pair of more than four paths once more, every pair word of several paths once on port 2 and no other pair word, and every pair word of several paths read and written once on port 6, and nothing else of the half may be touched. Every record read on port 2 must land on a record header. A pair result of LC whose word write is still queued when EDIT is taken is allowed only before the first EDIT read. A tile that ends with IR_OVERFLOW must make no access.
   * - ``seq_small_refused``, ``seq_refused_vl``
     - ``hsl_seq`` in its unit testbench with a job of 15 tiles and a job of 5 tiles on one image. Tiles refused for a result capacity of 0 or 1 unit come first in the first job, last in the second, alone and two in a row between tiles that run. The first job ends with a running tile and the second opens with a refused one, so a tile of the second job takes the parity of a tile of the first. The filter and traceback models hold their EDIT and ALIGN answers for 800 more cycles, so a running tile is still in Execute when the tile behind it is ready to load. A refused tile must take no load and report TRUNCATED with 0 bytes, every other tile must run LC, EDIT, GC, ALIGN and WRITEBACK, and both jobs must end with TILE_ERRORS. The buffer model keeps the owner of every anchor and query half from the ports alone. A load request names its tile by its host address and its half by its buffer address. A tile holds both halves while any of its loads waits for its done, and holds none once a load of it failed or its writeback was issued. A loaded tile holds them until Execute takes it, and then the anchor half until ``hsl_pea`` answers its LC and the query half until ``hsl_flt`` and ``hsl_tbk`` have both answered its ALIGN. An aborted tile that Execute has taken holds its query half until ``hsl_tbk`` answers, if its ALIGN was issued, and otherwise until every LC, EDIT and GC command of it is answered. Loads are checked against the owners as they stood before the answers of the same cycle. A load into a half that another tile still holds fails with both tiles, the half, the word range and the cycle, and so does a job result while a tile of the job still holds a half. One exception remains: a loaded tile of an aborted job or of a failed image that Execute has not taken is taken to give its halves back when the abort or the failure is seen, because no port shows when Execute drops it, so an overwrite of such a tile is not caught. A running tile with an odd number of refused tiles between it and the running tile before it takes that tile's parity and must wait for it. Such a tile counts as waiting when its first load request comes within 40 cycles of the later give-back of its two halves and the refused tile just before it reported its result before that give-back. The count must equal the number of such positions in the tile pattern, which is five. The ownership check also runs in every other ``tb_hsl_seq`` row, beside an older check per parity that also fails a second load of one tile to the base of a half it holds.

Random tests
------------

The generator builds pangenome bins with a backbone and SNP, indel, nested and empty-allele bubbles, with sequential vertex lengths around 50 bp and bubble vertex lengths around 108 bp, splits vertices longer than 1,024 bases and writes the bubble table. Reads are sampled along haplotype paths with substitutions and indels, seeded with exact k-mer matches and grouped into tiles of up to 4,096 anchors. Penalties, gamma, k, K_gc, the threshold and the split are drawn per job.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - setting
   * - ``top_random``
     - mixed jobs, backpressure and random latency, every record against the model
   * - ``top_tiles``
     - one job of three random tiles of 150 to 800 bases on a random bin, every record against the model, then the byte, tile and job counters against the memory monitor
   * - ``top_random_errors``
     - five random jobs on two seeds per build, each with an error response on one request of its own class: a query, an anchor array, a tile descriptor, a record body and the job's bin image. Records, completions and the counters are checked. Errors on the rings are in ``top_fatal``.
   * - ``top_random_volume``
     - four jobs on two seeds per build: one of two reads of 4,000 to 5,000 bases on a bin of 80 bubbles, then jobs of 1 to 8 tiles with a query error in some of them, latency of 1 to 200 cycles and backpressure. The counters are read at the end. The byte, tile, job and anchor counters are compared with the memory monitor and the testbench's counts, and the row busy, heap and stall counters with the probes (Counter checks below).
   * - ``top_kpaths``
     - five jobs of three tiles on hub bins. Hubs of random bases are joined by small DAGs of poly-A vertices, and the read carries a poly-A gap between hubs, so that a path's edit distance is the difference between its length and the gap and equal lengths tie until distance and rank decide. k, K_gc, the threshold factor and slack are drawn per job. The k paths of every searched pair of the model are compared with the exhaustive enumerator, and the test fails unless some bridge is chosen by rank. The pair results of the design are reached through the record's path, which holds the bridge of every pair on the best graph chain, because the path records in the IR half are not visible at the ports.
   * - ``gpf_paths``
     - the path finder alone on random bins, heap and pair results against the model

Measurements
------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - target and rule (algorithm specification, traffic and measurement rules)
   * - ``perf_lc``
     - at least 0.9 anchors per cycle on every 2,000-anchor generator tile with a 120-cycle memory latency: three tiles in jobs of their own and two tiles in one job, so that the second tile loads while the path finder still works on the first. The gap between the first tile's last anchor result and the second tile's first is printed, not checked. The rate follows the measurement rule, T over the cycles from the first to the last anchor of the tile, both counted, taken from ``hsl_tb_lc_probe``, which is bound to ``hsl_pea`` and records the cycle of every anchor result handshake into ``hsl_flt`` (``pea_flt_anchor_valid`` and ``flt_pea_anchor_ready``). The results leave the pipeline one per anchor in issue order and a stall holds the whole pipeline, so their span is the issue span, lengthened only by a rescan or an output wait of the last anchors. The probe also records the range queries (``pea_rmq_qry_valid``), whose span is printed beside it. The result count per job must equal the anchors, and so must counter 36. Counter 36 over counter 37 is printed as well. Every record is checked against the model.
   * - ``perf_lc_repeat``
     - the rule and checks of ``perf_lc`` on one tile of 2,000 anchors on a single tandem-repeat vertex (a 30-base unit repeated 33 times in the vertex and 61 times in the read, one anchor for every pair of copies). It runs as a row of its own so that ``perf_lc`` keeps guarding the generator tiles while the repeat tile misses the target.
   * - ``perf_traffic``
     - AXI bytes within 5% of equation 5 for one job of β reads on one generated bin (the large build's rows in ``make test-long``, outside CI), with the query term, both excess figures and the bytes of every request class beside its term reported, and the counters read at the end. Each row runs one batch. The reads are sampled by the read generator at its usual settings (1% substitutions, 0.3% insertions, 0.3% deletions, one exact 17-mer anchor per 17 bases of each error-free run and two spurious anchors), which gives one anchor per 23 bases. The bin gets as many bubbles as it takes for its shortest haplotype to hold a whole read. K_gc and k are capped at 2 and the split is 1, 12, 1 and 2 banks (A, I, S, T), so that the path records of a long read fit the IR half, and the test fails if the model leaves any read without a path and CIGAR. ``perf_traffic_large_b10`` runs 10 reads of 10,000 bases, the reference paper's representative length. ``perf_traffic_large_b50`` runs 50 reads of 2,000 bases, the same 100,000 bases, because the block took 12 cycles per base at β = 50 (6 at β = 10), so 50 reads of 10,000 bases would take about 6 million cycles, several times the 1,200 s that a row may run on a loaded machine. The small build took 15 and 25 cycles per base, so ``perf_traffic_small_b10`` and ``perf_traffic_small_b50`` run reads of 4,000 and 1,000 bases. Ten reads of 10,000 bases would take about 1.5 million cycles there, and their bin image (25 KB) would also need four topology banks of 8 KiB, where the split gives two, so the job would fail its descriptor check with BIN_SIZE. Each row took 5 to 8 minutes, two rows at a time, on a heavily loaded 8-core machine.
   * - ``perf_rows``
     - PE-row utilization of 75% in alignment and edit-distance modes on two 4,000-base reads of a bin of 40 listed bubbles, in both builds. The whole figure follows the measurement rule from counters 16 to 31, 38 and 39. The figure of each mode comes from ``hsl_tb_row_probe``, which adds the rows busy in each cycle (from the item handshakes and item ends, as ``hsl_tb_prf_row_probe`` counts them) to the array's mode of that cycle (``pea_prf_mode``). Their sum must equal counters 16 to 31. The whole figure and both mode figures must reach 75%. The path-finder wait (counter 40) and the traceback wait are reported beside them. The traceback wait is the row-cycles in which a row holds an end that ``hsl_tbk`` does not take, from ``hsl_tb_tbk_probe`` on the end handshake at ``hsl_tbk``, plus the row-cycles in which a row waits for ring words (``pea_spad_alloc_valid[r]`` without ``spad_pea_alloc_ready[r]``, every allocation of an item). Counter 41, which counts only the first allocation and in cycles, is printed as well. The model's edit-distance and alignment item counts of every tile are printed, and the test fails if the model ends a tile with IR_OVERFLOW. The cycles from take to end of every item (median, mean, 10th and 90th percentile) are printed from ``hsl_tb_row_probe``. The same figures of each mode, the path-finder wait and the traceback wait are printed for every tile from ``hsl_tb_tile_probe``, and the mode cycles and busy row-cycles of the tiles must add up to the job's. For each tile ``hsl_tb_row_align_probe`` reports the alignment items against the rows, the cycles over which they enter the scheduler, the cycles of alignment mode after the last one enters, the busy row-cycles spent computing and holding an end, and the item that computes longest with the count of later items that end before it. For every tile and mode ``hsl_tb_row_probe`` also prints the best figure that any order of the tile's items could reach with one item per row and their measured run times, and list schedules of the items in take order, longest first, by the longer side and by the squared length difference plus three times the longer side, and the busy row-cycles of the items must equal those of the tile probe.
   * - ``perf_rows_short``
     - the rule and checks of ``perf_rows`` on a bin of short bubbles, whose items take a few tens of cycles each. The bin has 130 listed bubbles of two to four alleles of 1 to 14 bases between backbone vertices of 24 to 40 bases. The alleles of a bubble differ from its first allele by one substitution, insertion or deletion, and a bubble whose first allele has one base may have a zero-length allele. Two reads of 4,000 bases carry exact 15-mer anchors every 2 bases, so no allele holds an anchor, and K_gc is 1, so every pair spans exactly one bubble. The large build runs k = 4 with the split 2, 8, 1 and 5 banks (A, I, S, T) and the small build k = 2 with 2, 10, 1 and 3.
   * - ``perf_rows_sweep``
     - the rule, checks and printed figures of ``perf_rows`` on one tile of a fixed kind in the large build, with one summary line of the read length, the bin's vertices, bases, listed bubbles and paths, and the three figures. The rows ``perf_rows_sweep_large_s1`` to ``perf_rows_sweep_large_s12`` of ``make test-long`` run seeds 1 to 12, and the seed draws both the bin and the read. The bin is a sequential vertex followed by 40 units, each a listed bubble with probability 0.9 and otherwise a sequential vertex. Sequential vertices have 20 to 80 bases, and every bubble ends in one. One bubble in five is a SNP bubble of two to four distinct one-base alleles. Every other bubble has one to four alleles of one or two vertices of 50 to 160 bases, except that one allele in seven is a vertex of 50 to 160 bases, a bubble of two differing one-base alleles and another such vertex. The outer bubble lists both paths through a nested allele, and the inner bubble is listed as well, as ``hsl_tb_graph_gen::build`` lists its nested bubbles, because neither the algorithm specification (Bubble table) nor the interface specification (Bin image) forbids a listed bubble inside an allele of another. We chose the following where the requirement is silent:

       * allele bases are drawn per vertex, so the alleles of a bubble are not variants of each other,
       * a bubble of one drawn allele always gets a zero-length allele too, so every listed bubble has two paths or more, and a bubble of two to four drawn alleles gets one with chance 1 in 4,
       * the first row of every listed bubble is drawn uniformly over the rows.

       No draw can break a limit of the interface specification. A bubble has at most nine paths of at most three interior vertices, no vertex is longer than 160 bases, and the largest bin the draws allow takes 37,600 bytes, within the 64 KiB of two topology banks. The read has 1,600 to 1,800 bases, drawn uniformly, and is sampled along a haplotype with the generator's usual 1% substitutions, 0.3% insertions and 0.3% deletions. Anchors of 11 to 31 bases start every 3 to 12 bases along each error-free run, with length and spacing drawn per anchor, and an anchor whose drawn length would not take it past the end of the anchor before it is lengthened to end one base later, so no two anchors share an end. A read has at most 600 true anchors. Spurious anchors of 11 to 31 bases are placed at random, 2% of the true anchor count, rounded, and at least one. The memory latency is a fixed 60 cycles. The job runs k = 4, K_gc = 4, threshold factor 2.0, slack 30, minimum chain score 0, G = 2,000, x = 4, o1/e1 = 6/2, o2/e2 = 24/1 and the split 2, 10, 2 and 2 banks (A, I, S, T). The test fails if it runs on the small build.
   * - ``seq_feed_rate``
     - one path feed every 3.0 cycles or fewer (microarchitecture specification, Feed rate) on 64 back-to-back paths of 16 short bubbles of four paths, each path the suffix of the entry vertex, an allele of 0 to 14 bases and the prefix of the exit vertex, with every request granted and data ``HSL_GLB_RD_LAT`` cycles after the grant. ``tb_hsl_seq_feed`` drives ``hsl_seq_feed`` alone and counts from the first path command taken to the last path done. It then feeds paths of up to nine stretches of up to 1,200 bases, some past the item limit, and more bubbles under random grants over two topology halves. Every feed's bases are checked against the records and the sequence area when its done arrives. ``seq_feed_small`` runs the same stimulus on four rows, where each row takes a new feed only after its last one is done, and prints the rate without checking it.
   * - ``gpf_heap``
     - insert every 2 cycles and extract-min every 3 with at least 192 entries held
   * - ``gpf_rates``
     - the heap's rates during a real search on a dense bin, by the heap-rate rule of the algorithm specification, and the search pace, at most 9 cycles per extract-min (review finding LR-4)
   * - ``perf_mode``
     - 3 cycles from the last issue in the old mode to the first in the new mode at every mode change, less the dependency stalls, measured by a probe bound to the sequencer's array command and item handshakes, with an assertion
   * - ``pea_row_s1``
     - cycles per pass of a row (one pass per 4 cycles)
   * - ``flt_align_rate``, ``flt_align_rate_small``
     - the alignment item supply of ``hsl_flt`` with an always-ready scheduler and a buffer port that grants every request and returns its word ``HSL_GLB_RD_LAT`` cycles later (review findings IS-1, IS-2, IS-5, SG-4 and SG-5). The tiles are a line of 40 vertices with a chain of 3 colinear anchors each, lines of 4 vertices with chains of 64 and of 65 anchors, one vertex with a chain at the anchor limit (4,096 anchors), the shared-predecessor tile of ``flt_s1``, and a chain of 400 anchors ahead of 200 chains of 8. The cycles from the first alignment item offered to the last one taken, per item, must be at most 2.5 on every tile and at most 1.05 on the chain at the anchor limit. The items are checked field by field against the model as in ``flt_s1``. In the last tile no offered chain may be held back during LC while the chain table's write queue has room. The cycles from the ALIGN command to the first item are printed. A tile of four chains of 65 anchors is then released after 100 items, with chain and vertex reads in flight, and the tile after it must equal the model. The ``_small`` rows run the small build's filter.
   * - ``flt_edit_rate``, ``flt_edit_rate_small``, ``flt_edit_rate_shared``
     - the edit-distance item rate of ``hsl_flt`` with an always-ready scheduler and results that return within 2 cycles (review findings ES-1, IS-2 and IS-3). The tile is a line of vertices with one 20-base anchor each, joined by 60 listed bubbles of two, three and four alleles in turn, read along the first allele at K_gc 1. Every allele has 5 to 12 one-base vertices, so every record takes three to five words, each pair falls in pass 3 and is taken, and the pairs follow each other in the list. Buffer port 2 grants every request and returns its word ``HSL_GLB_RD_LAT`` cycles later. The test checks the rate of the microarchitecture specification (Edit-distance items): the cycles from the first item to the last, per item, must not pass the pair costs of n + 1 cycles for n items (1.33 on this tile) by more than 0.2, nor 2.5, and two items must leave in consecutive cycles somewhere. The items are also checked field by field as in ``flt_s1``. ``flt_edit_rate_shared`` lets port 2 and port 6 grant 70% of the requests at random, as the banks would under the other ports' load, and checks at most 2.5 cycles per item. The ``_small`` rows run the small build's filter (4 rows, bank rows of 8 bits).
   * - ``pea_mode``
     - one array switched from chaining to alignment, to edit distance and back to chaining, every result against its reference. At most 3 cycles from the last chaining issue to the first item taken, and from the end of the last busy row to the acceptance of the chaining command.
   * - ``rmq_small``, ``rmq_large``
     - one update and one query per cycle, range maxima and empty ranges against a brute-force maximum, and the window margin assertion

Counter checks
--------------

At the end of ``top_random_volume``, ``perf_lc``, ``perf_rows``, ``perf_traffic`` and ``perf_mode`` the block is idle and every counter is read through the registers. ``top_heap_overflow``, the only test whose heap fills, reads the heap counters alone. Probes bound to the units count the events of the row busy, heap and stall counters at unit ports, by the rules of the interface specification's counter table, without reading ``hsl_prf``:

* rows: the item handshakes at ``hsl_pea`` and each item's end, on the row's end stream to ``hsl_tbk`` or into the edit-distance result merge,
* heap: the insert, extract-min and clear at the heap's request port,
* path-finder wait: the LC done handshakes of ``hsl_pea`` and ``hsl_gpf`` at ``hsl_seq``,
* ring wait: the first allocation handshake of each item between ``hsl_pea`` and ``hsl_spad``,
* buffer wait: request and grant of the seven ports of ``hsl_glb``,
* load wait: the load requests and their done handshakes between ``hsl_seq`` and ``hsl_dma``.

Counters 16 to 34 and 40 to 43 must equal the probes. Counter 44 has no event at a unit port, so it is held to the sum of the mode switch gaps that ``hsl_tb_mode_probe`` records since the last clear. Counter 45 must be 0 while the completion ring never fills, which the probe on ``hsl_cmd`` follows from the register writes and completion writes. When the ring fills (``top_cq_full``), the cycle in which an entry turns ready is decided inside ``hsl_cmd``, so counter 45 is held to the cycles with the ring full plus one cycle per CQ_HEAD write, which the ordering rules allow to use the old head.

Cover points
------------

* anchor candidates: start wins, window predecessor wins, far predecessor wins after a rescan, rescan with no passing row, far predecessor invalid, tie between start and predecessor, tie between two predecessors, tie between the window and a far predecessor, saturated sum
* log2 table: every ``e`` from 0 to 16 and both table halves
* pairs: 0, 1, 2 to 4 paths, listed bubble, bubble of more than R paths, zero-length allele as bridge, truncation by heap, by node store and by path length, threshold reached before k paths
* bridges: chosen by edit distance, by distance, by rank, every path overflowed
* graph chaining: start wins, nearer pair wins a tie, ``d`` saturated at 65,535
* mapping quality: 0, 60, no second-best chain, second-best equal to best
* items: anchor match, anchor step, bridge with empty query side, bridge with empty path side, overflow by words, overflow by length, CIGAR run merged across items
* records: OK, TRUNCATED, CAPACITY, IR_OVERFLOW, BUS_ERROR, BAD_ANCHORS, BAD_TILE, UNMAPPED
* topology: swap, same-image reuse, split change, prefetch error, abort during prefetch
* errors on every request class, and abort in every job state

The covergroups of these points are members of ``hsl_tb_cover`` (``dv/tb/hsl_tb_cover.svh``), which the top-level environment creates. They are sampled from what the testbench sees and never from signals inside the block: the record read back from memory, the completion entry, the model's record of the tile, and the phase of a tile that a test waited for before it aborts or resets the block. The points on anchor candidates, the log2 table, bridges, graph chaining and topology have no covergroup yet. An error on a submission ring read or a completion write raises FATAL and leaves no completion, so ``cg_error`` has no bin for those classes.

.. list-table::
   :header-rows: 1

   * - covergroup
     - sampled on
     - bins
   * - ``cg_record``
     - every record the scoreboard reads
     - each record status (OK, CAPACITY, IR_OVERFLOW, BUS_ERROR, TRUNCATED, BAD_ANCHORS, BAD_TILE) and the UNMAPPED flag
   * - ``cg_mapq``
     - the model's record of every mapped tile
     - mapping quality 0, 1 to 59 and 60, no second-best chain, second-best equal to best
   * - ``cg_bubble``
     - every chain pair of the model's record
     - 0, 1, 2 to 4 and more paths, listed or searched, a listed bubble within the rows and with more paths than rows, nested, zero-length allele, zero-length allele as bridge, every path overflowed
   * - ``cg_heap``
     - every searched pair that the model truncates, from a second run of its search
     - truncation by heap, node store and path length, the most heap entries (256 or fewer), no path or some paths found before the truncation
   * - ``cg_fold``
     - every alignment item of the model's record
     - item kind, passes of 12 diagonals of the M wavefront at the final score (1, 2, 3, 4 or more), item overflow
   * - ``cg_error``
     - every completion with an error
     - error class of the first error, named by its phase (load of the tile table, anchors, query or topology, record writeback, descriptor checks, compute limits), for a tile and for a whole job
   * - ``cg_abort``, ``cg_reset``
     - every abort register write and every falling edge of the reset
     - the phase of the tile that the test waited for (load, chaining, graph chaining, edit distance, alignment, writeback, completion), a job running in a phase not followed, and no job

Formal proofs
-------------

``make formal`` runs every proof in ``dv/formal`` with SymbiYosys, in parallel up to ``JOBS``. Each proof has its own harness, which instances the smallest module that holds the property, drives its inputs freely under the interface rules written as assumptions, and states the property as immediate assertions. Ordering and loss are checked on abstract data: the harness marks one push or request chosen by the solver, counts the entries ahead of it and checks its data when it leaves. Each harness starts from one reset. A proof passes only when the engine ends in PASS, so a failed, undecided or timed-out proof fails the target.

``make formal JOBS=1`` took 4 minutes 53 seconds (2 minutes 48 seconds of CPU) on the 8-core machine while its load average stood near 60. The longest proof, ``spad_ring_owner``, took 87 seconds, so with eight jobs the target is bounded by that proof. That run came before ``tbk_store_progress``, which took 79 seconds alone (``scripts/formal.sh`` with the name filter ``tbk_`` and one job), so it now bounds the target, and the whole target was not timed again. ``make formal FORMAL_FILTER='^dma_rd_(kill|order)$' JOBS=1`` took 39 seconds, 32 of them for ``dma_rd_kill`` and 7 for ``dma_rd_order``, and 50 seconds (41 and 9) in an earlier run while other jobs loaded the machine. The whole target has not been timed with ``dma_rd_kill``.

.. list-table::
   :header-rows: 1
   :widths: 16 22 44 18

   * - proof
     - module and size
     - property
     - depth
   * - ``fifo_order``
     - ``hsl_fifo``, flop form, 4 bits by 4 entries
     - the watched entry leaves in order with its data, the count equals pushes less pops, ``in_ready`` and ``out_valid`` follow the count
     - unbounded (abc pdr)
   * - ``skid_order``
     - ``hsl_skid``, 4 bits
     - as ``fifo_order``, with at most two entries held
     - unbounded (abc pdr)
   * - ``arb_age_wait``
     - ``hsl_arb_age``, 7 requesters
     - at most one grant, only to a requester, a grant whenever one requests, and a requester granted after at most 6 grants to others while it holds its request
     - unbounded (abc pdr)
   * - ``glb_grant``
     - ``hsl_glb``, four groups of eight banks of 4 words, RAM read data left free
     - no two ports granted one bank in a cycle, a grant only on a request, the conflict flag, and ``rvalid`` of every reading port exactly 5 cycles after each of its read grants
     - unbounded (k-induction, length 8)
   * - ``glb_visible``
     - ``hsl_glb``, four groups of eight banks of 2 words, the RAMs keeping bit 0 of each word
     - bit 0 of every read word equals the harness's copy of that word at the read's grant, written at each write grant of any port, for every word written since reset
     - 9 cycles (BMC)
   * - ``heap_count``
     - ``hsl_gpf_heap``, 256 entries, 2-bit keys
     - the occupancy equals the inserts taken less the extracts, the empty, full and drop flags, and a request is ready exactly when 2 cycles (insert) or 3 cycles (extract) have passed since the last one taken
     - unbounded (abc pdr)
   * - ``dma_rd_order``
     - ``hsl_dma_rd`` whole, 16 slots, requests of 1 to 8 beats, a memory that returns the IDs in any order and each beat's own address as its data
     - each data client receives the beats of a watched request after all beats it was owed before it, at the request's addresses, with its tag and ``rd_last`` on the last beat; no beat without an owed request; a read ID is not reused while outstanding
     - 12 cycles (BMC)
   * - ``dma_rd_kill``
     - ``hsl_dma_rd`` whole, 16 slots, requests of 1 to 8 beats from all four clients, ``rd_kill`` free, the memory of ``dma_rd_order`` with a mark and the response in each beat
     - Once a job slot's kill is registered, a tile read (client 1 or 2) of that slot is on AR only if it was shown and not taken in the cycle before, and a shown AR holds until its handshake. Every client receives the beats of a watched request after all beats it was owed before it. Each beat is the memory's beat at its own address from an AR that was shown, or zeros with OKAY from a burst never shown, of a tile client whose slot was killed since the request was taken. The data clients get the tag, the response and ``rd_last`` on the last beat, the fill port gets the buffer address of each beat, and a fill done follows the last beat with the tag, class, job slot and worst response. No beat or done comes without an owed request, and a read ID is not reused while outstanding.
     - 13 cycles (BMC)
   * - ``tbk_merge_order``
     - ``hsl_tbk_merge``, 2 walkers
     - only the walker holding the next item is taken, one at a time, and the items of the runs that leave never decrease and never pass the next item
     - 16 cycles (BMC)
   * - ``tbk_store_progress``
     - ``hsl_tbk``, 3 rows and 2 walkers, the store cut to 1 slot and 2 pages of 2 entries and the window to 4 items, walkers replaced by a stand-in that walks for 1 or 2 cycles and hands out 1 to 3 entries
     - once the row of the merger's next item has offered its end, the item's penalty leaves within 14 cycles
     - 28 cycles (BMC)
   * - ``cmd_complete_order``
     - ``hsl_cmd_jobs``, 3 job slots
     - completion entries are written in the order the jobs landed, each carrying its own submission ring index, and never without a landed job
     - unbounded (abc pdr)
   * - ``spad_ring_owner``
     - ``hsl_spad_ring``, 128 words
     - an allocation starts at the end of the live words and fits the free words, so no live word is handed out twice, and a request that fits is taken
     - unbounded (abc pdr)

The assumptions are the interface rules: a request held until it is taken (DMA clients), a job that lands only into a free slot, no extract-min on an empty heap, an item held by one walker, walkers empty when the merger is cleared, an entry that fills its first run before its second, a row that frees only its live words, oldest first, and for ``tbk_store_progress`` items that enter the rows in ID order, two at most per row, and a filter that takes every transfer. ``dma_rd_order`` and ``dma_rd_kill`` also limit requests to 8 beats so that their counters stay small. ``heap_count`` sees the heap's ports only, so the subtree counts inside it are checked by ``hsl_gpf_heap_chk`` in simulation. ``cmd_complete_order`` replaces the unknown bits of out-of-range selects with free values, which can only widen what the proof covers. ``tbk_store_progress`` does the same and reads its own store sizes in place of ``rtl/include/hsl_tbk_store.vh``. Its depth covers a full store, both walkers holding later items and the merger's item ending after them. With either rule of the walked-run store taken out of the RTL the proof fails within that depth, at cycle 27 without the kept walker and at cycle 23 when the merger takes items from the store alone.

``dma_rd_kill`` makes no assumption on ``rd_kill``, so the top's one-cycle kill on an ABORT write and its kill held until the job's result is taken are both included. The engine passes the address bits above the page offset through unchanged, so the harness labels each request there with its client, its job slot and a count of its client's requests (bits 39 to 31), and holds bit 30 low so that a page carry stops below the label. Fill requests carry their client in bit 14 of the buffer address, with bit 13 held low for the same reason. A cover run of a copy of the harness reached, within the depth, a kill arriving while a tile read was shown (cycle 7), the zeros of a dropped burst at a client (cycle 9), a shown burst delivered after a dropped one to the same client, a request that lost its later burst after its first was shown, and a fill done after dropped beats (cycle 10). At 14 cycles the proof took 3 minutes 26 seconds. Each of these faults, applied to a copy of ``hsl_dma_rd.v``, fails the proof: the kill register held at zero (cycle 6), a drop of an AR already shown (cycle 7), the kill applied to clients 1 and 3 (cycle 6), the beats of a dropped burst kept out of the output queue (cycle 10) and the stale buffer words of a dropped burst passed on in place of zeros (cycle 9).

The same properties are concurrent assertions in the bound checkers, so they run in every test that instances the module: ``a_order``, ``a_count_is_held`` and ``a_valid_is_held`` (``hsl_fifo_chk``, ``hsl_skid_chk``), ``a_one_hot``, ``a_work_conserving`` and ``a_granted_when_due`` (``hsl_arb_age_chk``), ``a_one_grant_per_bank``, ``a_conflict_flag``, ``a_rvalid_after_read_grant`` and ``a_read_matches_grant_order`` (``hsl_glb_chk``), ``a_occupancy_step``, ``a_flags`` and ``a_ready_after_gap`` (``hsl_gpf_heap_chk``), ``a_rd_order`` (``hsl_dma_chk``), ``a_take_next_item`` and ``a_runs_in_order`` (``hsl_tbk_merge_chk``), ``a_merge_progress`` (``hsl_tbk_store_chk``, with a bound of 4,096 cycles because real walks are longer), ``a_complete_in_order`` (``hsl_cmd_jobs_chk``), and ``a_alloc_no_overlap`` and ``a_free_count`` (``hsl_spad_ring_chk``). ``dma_rd_kill`` has no such counterpart, because ``hsl_dma_chk`` does not see ``rd_kill`` (Known issues, Formal).

Mutants
-------

The mutant table, ``mutants/table.tsv``, holds deliberate test bugs: one-line faults of the RTL, each applied to a copy of the tree and never to the product, with the test that must catch it. The first thirty rows were drawn at random across the units, half of them in control logic, and later draws replaced rows that left. A row leaves the table only if it does not build or its line is gone, and later draws only add rows. ``make mutants-ci`` runs every row, and a row whose unit is missing from ``mutants/ci_units.list`` fails the target.

- A drawn row is applied under ``build/mutants/<id>/`` and its test is run there. The test must fail. A testbench's cycle watchdog counts as a kill, while a build error or a wall-clock time-out is an error.
- A row marked EQUIVALENT is proved again by ``scripts/mutants_eqy.sh``, with no bound.
- A WAIVED row is listed with its reason. At most two rows may be waived.
- An OPEN row, a survivor with neither a test nor a proof, would be listed with its reason and stand in the known issues. There is none.

The target ends with the counts of killed, proved, waived and open rows. It fails on a survivor, an error, a failed proof or a third waiver.

``make mutants-ci`` on the whole table killed 25 rows, proved m017, m018, m019, m030 and m036, and listed m001 and m037 as waived. Before m039 was added, on two cores of a shared machine it took 2 min 32 s and 296 CPU-seconds (README, CI time). By eqy's own count of process time the five proofs take 221 of those CPU-seconds, and m030 and m036 take 83 and 84 each, because eqy cuts ``hsl_tbk_walk`` into 1,245 partitions and starts a SAT proof for each. Each proof has a time-out of 1,200 s, which only guards against a hung proof.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

eqy reads the file of the row before and after the fault, with the signal that the faulty line assigns left unmatched, so the proof runs through it to the next registers and outputs. A SAT proof settles each partition it can, and k-induction with bitwuzla takes the rest (m017, m030, m036).

A row that says "whole module" is proved from one reset, with the outputs compared from the cycle after it, for a fault that differs only before a register is first loaded or that a later stage masks. Where the row names its unmatched registers, every other register of the module is a cut point, and the RAM wrappers stay black boxes whose pins are matched, because both copies hand them the same requests.

- m018 leaves ``lead_q``, ``zero_q``, ``scaled_q`` and ``mapq_q`` of the mapping-quality pipeline unmatched and passes k-induction of depth 10. The leading-one default is used only for a best score whose low 23 bits are zero, so the shifted fraction and the products are the same in both copies, and only the final shift differs, where the zero flag forces the mapping quality to 0. A SAT proof of the same cone stalled on the two copies of each multiplier.
- m019 leaves ``r_start_b_q`` and ``state_q`` of ``hsl_gpf_rec`` unmatched and passes abc pdr. With no register matched and the path buffer mapped to flops, the proof had taken about 24 minutes.

We checked that both set-ups find a real fault. With the settings of m018, the reciprocal table fault of m015 fails at ``recip_q``. With those of m019, a record start that loads ``r_end_a`` into ``r_start_b_q`` fails at ``word_q`` and ``distance_q``.

A fault that only illegal inputs can reach can be proved by SymbiYosys on a miter in ``dv/formal`` that the row names. The miter holds the module and the faulty copy from one reset, drives both with the same inputs under the interface rules written as assumptions, and asserts that every output agrees. Flops without reset start at zero in both copies.

Waived rows
~~~~~~~~~~~

- m001 differs only when ``clear`` meets an update, which the interface forbids and ``hsl_rmq_chk`` asserts (``a_clear_alone``).
- m037 differs only when a result meets its own rank as the best of its pair. The ranks of a pair are distinct (``a_rank_once`` of ``hsl_flt_edit_fold_chk``), so no legal stimulus kills it. The miter ``flt_fold_rank`` holds the fold with two pair entries, four pair indices and four paths in flight under that rule and passes to a depth of 10 cycles (``scripts/mutants_eqy.sh m037``), and without the rule it fails in 9 steps. Nothing shows that 10 cycles reach every state of the fold, and abc pdr did not end within 20 minutes, so the row is waived rather than proved. m018 held that waiver until it was proved.

Added rows
~~~~~~~~~~

A fault that passed every test stays in the table with status added, and its test is the one written to catch it.

- m039 gives back the sequence half of the tile in Execute in every cycle in which the loader's latest tile is not header-only, whether or not a tile is ready. A tile behind one refused for a result capacity below the header then claims the sequence half of the tile still in Execute (Microarchitecture, Job and tile flow) and overwrites its query during edit distance and alignment. ``seq_small_refused`` kills it with the half owner check. On a copy, ``top_refused_between_small``, ``top_refused_between_small_vl`` and ``top_refused_between_large`` also fail on it, each by record mismatches of its running tiles (status, penalty, path vertices and CIGAR) and by its load order check at every position it checks, and not by the watchdog. ``make mutants-ci`` runs only the unit row. The fault also gives back the half of a dropped header-only tile, which by our reading of ``hsl_seq_exec`` and ``hsl_seq_load`` changes no output: such a tile holds no half and is dropped only while Execute is idle and the loader still holds it, so no tile holds or claims that half in that cycle. No test was run for that part.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

We ran each row that left at the last commit where its line still held its old text. Only m024 survived there. Its line was an unused copy of the bubble probe address and was removed with it. m024 is back in the table with its original fault, an add turned into a subtract, on the line that now forms the bubble lookup's table address (``hsl_gpf_bubble``), where ``gpf_paths`` kills it.

.. list-table::
   :header-rows: 1
   :widths: 8 30 36 26

   * - row
     - line
     - why it left
     - at its last run
   * - m006
     - anchor result take, ``hsl_flt_lc``
     - line rewritten in the linear chaining intake
     - killed by ``flt_s1``
   * - m008
     - best-overflow compare, ``hsl_flt_edit``
     - line went with the result fold
     - killed by ``flt_s1``
   * - m013
     - ring-wait flag, ``hsl_seq_sched``
     - flag moved into ``hsl_spad``
     - killed by ``seq_small_s1``
   * - m023
     - client grant, ``hsl_flt_port``
     - line rewritten with the port owner register
     - killed by ``flt_s1``
   * - m024
     - bubble probe address, ``hsl_gpf``
     - the address was unused and was removed
     - survived ``gpf_paths``, back in the table
   * - m025
     - loop bound, ``hsl_pea_chain_range``
     - does not build
     - not run
   * - m029
     - expected item ID, ``hsl_tbk``
     - line went with the walker split
     - killed by ``tbk_s1``
   * - m033
     - GC read data, ``hsl_flt_gc``
     - line went with the GC sender's read-ahead
     - killed by ``flt_s1``

Rows that followed their line when it was rewritten keep their fault on the new text: m006 before it left, m027 (state name), m028 (moved to ``hsl_pea_row_ext``, and killed by the new test ``pea_row_path_end``) and m031 (the candidate's lower query bound in its pipelined form). No fault was redrawn.

Coverage
--------

``make coverage`` runs every Verilator row of ``dv/tests.list``: the unit testbenches that have a Verilator row, and 40 top-level tests of the small build (rows ``*_small_vl``), which share one compile of ``top_tests``. A row that passed in ``make test`` with the same arguments on a binary that has not been built again since is taken from that run. The runs are merged with verilator_coverage. Both shipped builds are translated to C++ by Verilator without a compile while the rows run, and every line and branch point found there joins the figures with a count of zero, so a file of ``rtl/hsl_small.f`` or ``rtl/hsl_large.f`` that no run reaches counts as missed rather than absent. The report has a row for every file of the two lists, and a file with no point of its own, such as a wrapper that holds instances alone, is marked "no statement". Verilator counts a block of lines and each arm of an if or case statement as separate points, so lines and branches are reported apart. A line counts as covered when any block that holds it ran in any instance of any testbench.

The top-level build reads ``dv/tests/top/top_small.vlt``, which keeps ``hsl_pea_pe``, the rows and their sub-units, and the wrappers that are instanced many times (RAMs, FIFOs, skid buffers, arbiters, PE chaining stages, bank maps, scratchpad rings, counters, feeder lanes, traceback walkers) as classes of their own instead of flattening them into their parents. Its C++ came to 60 MB against 99 MB flattened. The rows still differ by ``ROW_INDEX``, so each row is a class of its own, but their sub-units are shared.

The target fails below 90% of the lines or of the branches, on a covergroup bin that was never hit and is not excluded, on an exclusion that matches no point, on a file of the lists that does not exist and on a build that Verilator could not translate. Every exclusion is a line of ``dv/coverage_exclusions`` that names its lines or its bin and gives the reason. While the figures stay below 90%, ``coverage`` is listed in ``dv/known_failures.list`` with the figures it misses (``line_coverage``, ``branch_coverage``, ``covergroup_bins``), and a miss of a listed figure is reported as a known failure. Every other failure of the target still fails it.

Test runs
---------

``make test`` runs every row of ``dv/tests.list`` and CI runs it on every landing. The runner cuts the work into tasks of one job slot each: a Verilator build, one Verilator run, or a batch of simulator rows of one build, which share one compile. Each row of the simulator gets its own seed within its batch. ``dv/test_seconds.list`` holds the CPU seconds of every row and Verilator build from an earlier run, and the runner starts the task with the longest expected path to its end first, so the longest rows and the builds that many rows wait for begin at once and the short rows fill the slots behind them. A row that the list does not name counts as 60 seconds. Every run writes the same figures to ``build/tests/durations``, and ``scripts/update_seconds.py`` merges them into the list when rows are added or grow. Verilator builds every testbench without C++ optimization, because their builds cost far more than their runs, except ``top_tests``, whose rows together run for minutes and keep ``-O1``. ``tbk_store_vl`` is the longest unit row at 235 CPU-seconds, on a build of 285 (``tb_tbk`` at 16 rows with ``HOLD=1``). Its build with ``-O1`` had spent 507 CPU-seconds on 10 of its 182 C++ files when it was stopped, so that build stays unoptimized too. ``JOBS`` defaults to the number of cores.

Rows outside CI
~~~~~~~~~~~~~~~

``make test-long`` runs the rows of ``dv/tests_long.list``, which CI does not run. They are the large build's top-level rows, except ``perf_rows_large``, ``perf_rows_short_large``, ``perf_lc_large``, ``perf_lc_repeat_large`` and ``top_long_overflow_large``, which stay in CI. Every test among them but ``perf_rows_sweep``, whose tile is defined for the large build, has its small-build row in ``dv/tests.list``, so each check and each target is still taken in CI on at least one build, and the large build still runs in CI in its unit rows (``rmq_large``, ``pea_chain_large``, ``pea_mode_large``, ``tbk_large_*``) and in those five top-level rows. They moved because they took more than half of the CPU time of ``make test``, which on two cores would not end in time. ``perf_lc_repeat_large`` stays because it is the one row that meets the tandem-repeat target and takes half a CPU-minute. ``perf_traffic_large_b10`` and ``perf_traffic_large_b50`` run for several minutes each, and ``perf_traffic_small_b10`` and ``perf_traffic_small_b50`` measure their target in CI (``perf_traffic`` above). ``top_long_overflow_large`` has no small-build row and stays in CI. On the final RTL ``make test-long JOBS=3`` passed 53 of its 67 rows in 919 seconds (78.8 CPU-minutes, on a machine shared with other runs), and the other 14 were the listed misses of ``perf_traffic_large_b10`` (22.15%), ``perf_traffic_large_b50`` (28.03%) and the twelve ``perf_rows_sweep_large`` rows.

Known failures
~~~~~~~~~~~~~~

A test that measures a target of the requirements checks it through ``hsl_tb_log::target`` (``dv/tb/README.rst``), or the path finder testbench's own ``target``, which tag the error line with ``TARGET-MISS`` and the target's name. Each row of ``dv/known_failures.list`` gives the test, the targets that it may miss (comma-separated) and the reason. The runner of ``make test``, ``make test-long``, ``make test-seeds`` and ``make coverage`` counts a listed row as a known failure only when all of the following hold:

- the row neither timed out, failed to build nor ended on a signal, and the simulator exited with 0 or 1,
- the log holds exactly one closing line of the testbench (``FAIL NAME: N of M checks failed``, or ``FAIL: N errors`` in the path finder testbench),
- every error line of the log (``FAIL``, ``ERROR``, ``FATAL``, ``%Error``, ``%Fatal`` or a failed assertion) is that closing line or a ``TARGET-MISS`` line of a listed target,
- the count of the closing line equals the number of those ``TARGET-MISS`` lines.

Every other verdict of a listed row counts as a failure, and so does a line of the list that names no target. A listed row that passes is reported as fixed. A known failure is printed with the figure of each missed target.

Seeds
~~~~~

Every row of both lists is random, in that its stimulus depends on its seed. The unit testbenches draw their stimulus from the simulator's seed. The top-level testbench seeds its generator from it, which draws the bins, reads and knobs of the random tests and the memory model's latency and backpressure in every test. The model self-tests take the seed as ``+seed=N``, which the runner gives every row. A Verilator row also starts its registers from values drawn from the seed. CI runs each row on the seed of its row alone.

``make test-seeds`` runs every row of both lists on 20 further seeds, the row's own seed plus 100, 200 and on to 2,000, and the large build's top-level rows on 10 (``SEEDS`` and ``SEEDS_LARGE``). A row on a further seed is named with its seed (``dma_all_s1_seed701``), and ``make test`` runs it again once that seed is written into the row's seed column. A row listed in ``dv/known_failures.list`` is known on every seed by the same rule as in ``make test`` (Known failures above). By the figures of ``dv/test_seconds.list`` the sweep takes about 34 CPU-hours, some 4.5 hours on eight cores, of which the unit rows take about 3.5 CPU-hours, the small build's top-level rows about 15 and the large build's about 15, so it runs outside CI.

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - case
     - covered by
   * - DR-1
     - ``top_split_change``
   * - DR-2
     - ``top_prefetch``
   * - DR-3
     - ``top_bins_same_ids``
   * - DR-4
     - ``top_many_items``
   * - DR-5
     - ``top_abort`` (abort during alignment, then a normal job)
   * - DR-6
     - ``top_record_errors``
   * - DR-7
     - ``top_three_jobs``
   * - DR-8
     - ``top_abort``
   * - DR-9
     - ``pea_row_s1`` and synthesis of hsl_pea and hsl_spad with macros mapped
   * - DR-10
     - ``perf_rows`` on the large build
   * - DR-11
     - ``perf_rows`` (path-finder wait reported separately), ``seq_small_s1`` and the top-level tests (no EDIT while a path finder command is unanswered, asserted in ``hsl_seq_order_chk``)
   * - DR-12
     - ``perf_traffic``
   * - DR-13
     - ``perf_mode``
   * - DR-14
     - ``rmq_small``, ``rmq_large``, ``gpf_heap`` and synthesis of hsl_rmq and hsl_gpf with memories mapped
   * - DR-15
     - ``top_truncated``, ``top_refused_between``
   * - whole-chain items
     - ``top_item_stretches`` and ``model_record`` (items per anchor pair)
   * - bin rewritten at the same address
     - ``top_same_address``
   * - bubble alleles beyond k
     - ``top_bubble_k``, ``top_bubble_wide`` and ``model_record`` (listed paths)
   * - RMQ hiding a valid predecessor
     - ``top_rmq_hidden``, ``model_lc``, ``pea_chain_small`` and ``pea_chain_large`` (repeat tiles)
   * - abort hanging the next same-image job
     - ``top_abort`` (abort in each phase, then a job naming the same image)
   * - traceback rate
     - ``perf_rows`` (traceback wait) and ``top_many_items``
   * - chain stream after an IR overflow (PF-1)
     - ``top_chain_overflow``, ``gpf_limits``
   * - ES-1
     - ``flt_edit_rate``, ``flt_edit_rate_small``
   * - ES-2
     - ``flt_edit_port_s3``, ``flt_edit_port_small_s5``, ``flt_edit_rate``
   * - ES-4
     - ``top_overflow_after_bubbles_small``, ``top_overflow_after_bubbles_large``, ``flt_edit_port_s3``
   * - ES-6
     - ``flt_port_s1``, ``flt_port_three_s2``
   * - two anchors sharing one predecessor (IS-1)
     - ``flt_s1``, ``flt_s2``, ``flt_stress_s4``, ``flt_small_s6``, ``flt_align_rate`` (tile ``shared_pred``)
   * - alignment item supply (IS-2, SG-4, SG-5)
     - ``flt_align_rate``, ``flt_align_rate_small``, ``perf_rows_large``, ``perf_rows_short_large``
   * - early end of the item walk with reads in flight (IS-5)
     - ``flt_align_rate`` (tile ``released_long``), the released tiles of ``flt_s1``, ``top_abort``, ``top_abort_late``, ``hsl_flt_align_chains_chk`` (tile of every kept word)
   * - LR-3
     - ``top_ir_one_bank_small``, ``top_ir_one_bank_large``
   * - IS-1
     - ``top_shared_pred_small``, ``top_shared_pred_large``
   * - IS-3
     - ``top_path_words_small``, ``top_path_words_large``
   * - IS-4
     - ``top_prefetch_late_small``, ``top_prefetch_late_large``
   * - IS-5
     - ``top_early_end_small``, ``top_early_end_large``
