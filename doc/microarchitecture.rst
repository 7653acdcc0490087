Microarchitecture
=================

The block is one clock domain. ``rst_n`` is synchronized by ``hsl_rst_sync`` and every unit runs on the synchronized reset. Every stream between units is a valid/ready handshake: the producer holds valid and the payload stable until ready is seen, and a transfer happens in a cycle where both are high. Payload layouts are in ``rtl/include/hsl_if.vh``. Memory formats are in ``rtl/include/hsl_formats.vh`` and described in the interface specification. Widths and codes are in ``rtl/include/hsl_defs.vh``.

Unit map
--------

.. code-block:: text

                 AXI4-Lite           irq
                     |                ^
                 +---v----------------+---+       +----------+
                 | hsl_cmd  regs, rings   |<----->| hsl_prf  |
                 +---+---------------+----+       +----------+
             jobs    |   tile/job    ^
                 +---v---------------+----+  row items, feeder
                 | hsl_seq  tiles, load,  |------------------------+
                 | prefetch, scheduler    |                        |
                 +--+------+------+----+--+                        |
       XCMD ops     |      |      |    |                           v
        +-----------+  +---v--+ +-v-------+  chains  +-------------------+
        | hsl_gpf   |<-| flt  |<| hsl_pea |<-------->| hsl_rmq           |
        | heap, arc |->|      |>| 16x12   |          +-------------------+
        +-----------+  +--^---+ +--+---^--+
                          |        |   |
                       +--+-----+  |  +v---------+
                       | hsl_tbk|<-+->| hsl_spad |
                       +--------+     +----------+
        all units  <--->  hsl_glb (32 banks, 7 ports)  <--->  hsl_dma  <---> AXI4 256-bit

Global buffer addressing
------------------------

Global buffer addresses are word addresses of 32 B words. The upper five bits select the physical bank and the lower ``GLB_ROW_W`` bits the word in the bank (10 in the large build, 8 in the small). A job's split gives per half the bank counts A, I, S and T of the anchor, IR, sequence and topology banks, with 2(A+I+S+T) = 32. Banks are assigned in this order, each logical bank taking its two halves back to back: anchor half 0 at bank 0, anchor half 1 at bank A, IR half 0 at 2A, IR half 1 at 2A+I, sequence halves at 2A+2I and 2A+2I+S, topology halves at 2A+2I+2S and 2A+2I+2S+T. A half is therefore a contiguous range of word addresses, and ``hsl_glb_map`` turns a split and a half into a base address and a word count. ``hsl_seq`` hands each unit the bases of its tile's halves in the tile context.

Each of the seven ports has ``req``, ``we``, ``addr``, ``wdata`` and ``gnt``, and returns ``rvalid`` with ``rdata`` exactly one cycle after a granted read. A port keeps ``req`` and its payload until ``gnt``. A port may issue a new request every cycle. Among requests to one bank the oldest waiting one wins, so a request waits at most six grants on its bank.

.. list-table:: Global buffer ports
   :header-rows: 1

   * - port
     - owner
     - use
   * - 0
     - hsl_dma
     - fill writes of the load and prefetch clients
   * - 1
     - hsl_dma
     - source reads of the record write client
   * - 2
     - hsl_pea
     - anchor stream (two anchors per word)
   * - 3
     - hsl_gpf
     - arc cache fills, vertex table reads, path record writes
   * - 4
     - hsl_seq feeder
     - query bases
   * - 5
     - hsl_seq feeder
     - path records and path bases, bubble table
   * - 6
     - hsl_flt
     - anchor links, chain table, CIGAR runs from hsl_tbk, record assembly

DMA clients
-----------

A request carries the memory address (32 B aligned), the byte count (a multiple of 32), the class, the job slot, a four-bit client tag and, for the fill and record clients, a global buffer address. The engine splits a request at 4 KB boundaries and into bursts of at most eight beats.

.. list-table:: DMA clients
   :header-rows: 1

   * - client
     - owner
     - data path
     - completion
   * - read 0
     - hsl_cmd (submission ring)
     - beats on ``rd_data`` with ``rd_valid[0]``, in request order, ``rd_last`` on the last beat of a request, ``rd_resp`` per beat
     - last beat
   * - read 1
     - hsl_seq (tile descriptors)
     - beats on ``rd_data`` with ``rd_valid[1]``
     - last beat
   * - read 2
     - hsl_seq (anchors and query)
     - written to the global buffer through port 0 from the request's buffer address upward
     - ``rd_done_valid[0]`` with tag and the worst response of the request, after its last beat is written
   * - read 3
     - hsl_seq (topology prefetch)
     - as read 2
     - ``rd_done_valid[1]``
   * - write 0
     - hsl_cmd (completion entries)
     - one beat, taken from ``wr_inline_data`` with the request
     - ``wr_done_valid[0]`` after the B response
   * - write 1
     - hsl_flt (record body and header)
     - read from the global buffer through port 1
     - ``wr_done_valid[1]`` after every B response of the request, with the worst response

Responses are delivered to each client in the order of its requests. Read data leaves the reorder buffer in issue order.

Job and tile flow
-----------------

``hsl_cmd`` fetches and checks job descriptors and holds up to three jobs in slots 0 to 2 (``cmd_job_ctx`` is the descriptor and ring index per slot, ``cmd_job_live`` marks a held slot). It hands checked jobs to ``hsl_seq`` in submission order (``cmd_seq_job_valid`` with the slot). A job that fails its descriptor check is never handed over, and ``hsl_cmd`` completes it itself in ring order. ``cmd_seq_abort[s]`` is held high from an accepted abort of the job in slot s until that job's result is taken.

``hsl_seq`` reports each tile once on ``seq_cmd_tile`` (status, error code and class, record bytes) and then the job once on ``seq_cmd_job``, after its last tile. ``hsl_cmd`` builds the completion entry from these, writes it in submission order and frees the slot when the entry's B response has arrived.

Execute operations
------------------

``hsl_seq`` drives one command bus ``seq_xcmd`` (operation and tile context) with a separate valid and ready per unit (``hsl_pea``, ``hsl_gpf``, ``hsl_flt``, ``hsl_tbk``). Each unit answers every command once on its done stream.

.. list-table:: Operations
   :header-rows: 1

   * - operation
     - units
     - meaning
   * - LC
     - pea, flt, gpf
     - linear chaining of the tile's anchors. ``hsl_pea`` streams anchors from the anchor half, emits anchor results and local chains to ``hsl_flt``, which stores them, filters chains and passes them to ``hsl_gpf``, which starts searches at once. ``pea_flt_lc_last`` marks the end of the chain stream.
   * - EDIT
     - flt
     - ``hsl_flt`` emits the edit-distance items of every pair with more than one path (after ``hsl_gpf`` is done) and selects the bridges from the results.
   * - GC
     - pea, flt
     - the graph chaining pass: ``hsl_flt`` sends one item per chain with the per-PE distances, ``hsl_pea`` returns the graph chain score and predecessor.
   * - ALIGN
     - flt, tbk
     - ``hsl_flt`` selects the best and second-best chains, computes the mapping quality and emits the alignment items. ``hsl_tbk`` returns CIGAR runs and item penalties.
   * - WRITEBACK
     - flt
     - ``hsl_flt`` assembles the record and writes body then header. The tile result arrives on ``flt_seq_tile``.
   * - RELEASE
     - tbk
     - ``hsl_tbk`` frees every scratchpad word of an ended tile without output.

A tile that never runs (a header-only record) has no use for the topology base of its tile context. For such a tile the field carries the code and class of the load error that ended it (``HSL_TCTX_LOAD_CODE_LSB`` and ``HSL_TCTX_LOAD_CLASS_LSB``), so that ``hsl_flt`` can write them into the record and the tile result.

Rows and items
--------------

Items (``HSL_ITEM_*``) come from ``hsl_flt`` and are placed on rows by ``hsl_seq``. The feeder loads the query bases and the path bases of an item into one of the row's two sequence slots (``seq_pea_sbuf_*``, 128 bases per word, at most 2,048 bases per side), then presents the item to the row with ``seq_pea_item_valid[r]``. A slot is written only while the row is not using it. An edit-distance item of a bubble goes to a row of the bubble's block (``first_row`` and ``rows`` of the item), and a sequential item goes to any idle row. Edit-distance results go to ``hsl_flt``. An alignment row allocates scratchpad words per score step, reports its end to ``hsl_tbk`` and takes its next item at once. ``hsl_tbk`` reads the row's wavefronts with priority, frees the words and sends CIGAR runs in item order.

Linear chaining and the range query
-----------------------------------

``hsl_pea`` streams the anchors of a tile from the anchor half (two per word on port 2), one anchor per cycle into a pipeline of ``FINAL + 1`` stages. The window is scored by the array: every PE slot holds one of the last W anchors and scores it against the incoming anchor in the five-stage arithmetic. Window predecessors up to ``NEAR`` places back are folded into the anchor's best one per stage as their own scores become final, and farther window predecessors meet in a maximum tree. The anchor's final score, predecessor and chain state leave the last stage, go to ``hsl_flt`` and update ``hsl_rmq`` and the far store.

Range bound. For each anchor ``hsl_pea`` sends ``hsl_rmq`` a query with its index and the index of the first anchor of its vertex. ``hsl_rmq`` is a segment tree over the last 1,024 anchors whose nodes hold the maxima of the three keys of the algorithm specification (``a``, ``b`` and ``c``, each maximized on its own). It answers after ``HSL_RMQ_LATENCY`` cycles with whether the far range is empty and, if not, the three maxima. It holds no anchor state. The bound lane forms the three sums and their minimum ``B_i`` in two stages. The window W = 12R must cover the chaining latency plus the tree's update and query latency, so that every anchor of the far range is final when the query issues. A bound checker asserts this margin. Answers wait in a 16-entry FIFO of the bound lane while the pipeline stalls, because the tree keeps its fixed latency.

Rescan decision. In the stage before the last, the bound is compared with ``w'_i`` of the algorithm specification: with the start score and the folded predecessors through ``i-2``, by a second compare of the fold's own three-input sum, and with the far window. A far reach bit is carried from stage 2. It holds when the anchor that has just left the window lies on the anchor's vertex within the gap in ``r_end``. When the bound is larger, the far range is not empty and the reach bit is set, the stall signal is set in the cycle the anchor enters the last stage. It is an AND of flops, so it can hold the entry slot and every copy of the pipeline enable in that cycle. The anchor then completes its window result ``w_i`` and the whole pipeline waits, so nothing reads ``f(i)`` before the rescan has decided it. The drain at the end of a tile counts advances and waits in the same way. Graph chaining items never start a rescan.

Far store and rescan lane (``hsl_pea_chain_rescan``). Every final anchor writes ``r_end``, ``q_end`` and ``f`` into one of 16 lane memories (lane ``j mod 16``, row ``(j mod 1024) >> 4``, 64 rows of 72 bits each) and its chain state into a 1,024-entry state table. The summaries of each of the 64 rows (three key maxima and the ``r_end`` and ``q_end`` extents) are kept in flops, restarted by each write to lane 0 and widened by the others. A rescan takes these steps, counted from the cycle ``c`` in which the stall is set:

1. cycle ``c``: the anchor's index, far range ends, ``r_end``, ``q_end``, span and the offsets of the three sums are captured,
2. cycle ``c+1``: every row's summaries are tested against the window result ``w_i`` (each sum as one three-input compare) and a 64-bit row mask is kept, with the split row of the algorithm specification added,
3. from cycle ``c+2``: one row of the mask is read per cycle from all 16 lane memories, lowest row first, and its 16 predecessors are scored in 16 slots of the five-stage arithmetic, masking indices outside the far range,
4. each row's sums ``sat(f + s)`` meet in a four-level tree keyed by score and then index, and a running best is kept,
5. 12 cycles after the last read, the far best replaces the anchor's result if its score exceeds ``w_i``, with the chain state read from the state table in the next cycle.

The stall clears one cycle before the result is written, so the next anchor enters in that cycle and reads the new score one cycle later. With an empty mask the stall clears at the end of cycle ``c+1``. The order in which rows are read does not matter, because the tie order comes from the index alone. The lane has its own 16 scoring slots beside the array rather than loading the array's slots, because the far store delivers 16 predecessors per cycle. Passing them through the R × 12 slots of the array would take as many cycles and a load path into every slot.

Anchor results to the filter. Each anchor result carries the anchor's vertex, ``r_end`` and ``q_end`` along with its index, score and predecessor (``HSL_ARES_*``). ``hsl_flt`` writes the link records from these fields and checks the anchor order (vertex, then ``r_end``, then ``q_end``, nondescending) on consecutive results, so it does not read the anchor half. Port 2 is then the only reader of the anchor half during LC.

Path finder
-----------

``hsl_gpf`` takes indexed chains in order, forms pairs with the K_gc previous chains, runs one shortest-k search per pair over the active topology half (or takes the listed paths of a bubble), writes path records into the tile's IR half and emits one pair result per pair. ``seq_gpf_swap`` invalidates the arc cache.

Performance counters
--------------------

Events go to ``hsl_prf`` as single-cycle pulses or levels. ``hsl_cmd`` reads counter n by placing n on ``cmd_prf_index``. ``prf_cmd_value`` is valid the next cycle.

IR half layout
--------------

A tile's IR half is split in two. ``hsl_gpf`` writes path records into the upper half, from ``IR_BASE + IR_WORDS/2`` up to the end. ``hsl_flt`` owns the lower half, which holds the tables below in this order. Addresses are word addresses of 32 B words.

.. list-table::
   :header-rows: 1

   * - region
     - place
     - contents
   * - anchor links
     - from ``IR_BASE``, ``ceil(T/4)`` words
     - one 8 B link per anchor, four per word, anchor i at word i/4, slot i mod 4
   * - chain table
     - from the end of the links, one word per kept chain, upward
     - the local chain (``HSL_CHAIN_*``) and, after GC, its graph chaining result
   * - pair list
     - from the top of the lower half, one word per pair, downward
     - pair results in arrival order, then the selected bridge
   * - record area
     - from the end of the chain table, upward
     - two header words, then the path entries and the CIGAR runs, 8 per word

The chain table and the pair list grow toward each other during LC, and a chain or pair that finds no room ends the tile with IR_OVERFLOW. The pair list is no longer needed after GC, so the record area reuses its space. Field positions of the link, chain and pair words are in ``rtl/flt/hsl_flt_ir.vh``.

A link holds the predecessor (valid bit and index) and the anchor's own ``r_end`` and ``q_end``, which the filter takes from the anchor results, because the anchor half is released when the array finishes chaining. The score is not kept. The start of a chain comes from its chain record, so the span is not needed either. During ALIGN the links of each chain on the best graph chain are reversed in place, so the predecessor field then points at the successor.

The chain word also carries, from GC onward, the graph chaining score, the predecessor slot, the bridge record address and distance of the winning pair, a successor slot and an on-best bit, both written while the best chain's back pointers are walked.

Edit-distance items name their pair by the item ID (the pair's place in the pair list) and their path by the pair field, which holds the record's word offset from the pair's first record. The bridge is selected in the pair word as results arrive.

Traceback
---------

``hsl_tbk`` walks every alignment item back from its end cell through the words the row stored, emits the item's CIGAR runs in forward order and its penalty, and then frees the item's words. It runs from the first item of ALIGN, so rows keep allocating while earlier items are traced.

We make the directory reachable by writing it into the scratchpad itself. A word holds twelve 16-bit offsets in bits 0 to 191, and the row fills the upper 64 bits with links to the words of the source scores. Traceback therefore never reads the row's own score directory, and no extra memory is needed. The layout is in ``rtl/spad/hsl_spad_word.vh``.

.. list-table:: Side fields of a scratchpad word
   :header-rows: 1

   * - word
     - bits 192 and up
   * - M at score s
     - link to M at s−x, score-0 flag, I1/D1 present at s, I2/D2 present at s
   * - I1 or D1 at score s
     - link to M at s−o1−e1, link to the same component at s−e1
   * - I2 or D2 at score s
     - link to M at s−o2−e2, link to the same component at s−e2
   * - trailer (I1 region, first word of the item)
     - base, pass and lane of the end cell, and the item's word count

A link gives the source score's base address, its word count, and the shift between the two grids as whole words and a lane remainder (``H − H_source = 12·dq + dr``). Moving to a source is a 4-bit lane subtraction with a carry into the pass, with one more diagonal for gap sources, so no divide or directory lookup is needed. A source position outside ``[0, words)`` does not exist.

When an item ends, the row writes the trailer over the I1 word of score 0 before it raises its end. That word is never read, because I1 cannot exist at score 0. An item that is too long to start holds no words and gets no trailer. Traceback keeps its own copy of each ring tail, which is where the next item of that row starts, so the trailer is always at the tail.

Item order
~~~~~~~~~~

Rows finish out of order, so each row has its own end stream (``pea_tbk_end_valid[r]``) into a four-entry queue in ``hsl_tbk``. A row's ends arrive in item order, so the next expected ID (0 at ALIGN) is always at the head of one queue, and the walker compares only the heads. A row whose end is queued takes its next item at once, and a row whose queue is full waits in its end state. This cannot deadlock: the oldest untraced item is on a row whose earlier items are all freed, so its queue is empty when it ends.

Walk
~~~~

The walker reads the trailer, then the M word of the end cell, and then takes one step per component change:

* At an M cell with value h it reads M at s−x (through the link) and the four gap words of score s that exist. The largest candidate not above h is the value before extension (h0), and ``h − h0`` matches are pushed. A mismatch source pushes one X. A candidate that is past the matrix edge is larger than h, so this rule matches the row's bound check.
* At an I cell it reads the same component at s−e and M at s−o−e on diagonal k+1 and follows the one that equals h, extension first. A D cell uses diagonal k−1 and h−1. Each step pushes one I or D.
* The M cell with the score-0 flag pushes its value as the final match run.

An M step takes 9 or 10 cycles and a gap step 5. Traceback reads take priority in the bank schedule and return the next cycle.

Runs are pushed onto a 256-entry stack whose newest run stays in a register, so a gap built one base at a time uses one entry. An item has at most 255 runs, because it has at most 128 scores and each score adds at most two. After the walk, the stack is popped into the merger, which joins runs of one operation across item boundaries and holds the last run until the next item shows whether it continues. The run that ends the last item carries ``TILE_END``. The item penalty (``HSL_IPEN``) is the end score, sent once per item in item order.

Overflow and release
~~~~~~~~~~~~~~~~~~~~

An overflowed item gives one I run of its query length and one D run of its path length (zero-length runs are left out) and the penalty ``gap(q_len) + gap(p_len)``. The penalty field has 16 bits, so a larger value is sent as 65,535. Its words, if any, are freed like those of any other item.

RELEASE can arrive while ALIGN is still open. Traceback then answers ALIGN at once, drops every run and penalty still in flight, and frees each parked item without walking it. It answers RELEASE once no row is busy, every end queue is empty and the walker is idle. The next ALIGN starts again at item 0.

Ports
~~~~~

.. list-table:: Traceback ports beyond the execute handshake
   :header-rows: 1

   * - port
     - width
     - use
   * - ``pea_tbk_end_valid``, ``tbk_pea_end_ready``
     - R
     - one alignment end stream per row
   * - ``pea_tbk_end``
     - R × ``HSL_AEND_W``
     - the end records, row r in slice r
   * - ``pea_tbk_row_busy``
     - R
     - row busy flags (``pea_seq_row_busy``), used only to finish RELEASE
   * - ``tbk_spad_*``
     - 
     - one read per cycle to any row and region, one free per item
   * - ``tbk_flt_run``, ``tbk_flt_pen``
     - ``HSL_CRUN_W``, ``HSL_IPEN_W``
     - CIGAR runs and item penalties to ``hsl_flt``

The walker is a single unit for all rows. The specification's budget is one walker per four rows and a merger that takes two runs per cycle, so the large build is short of that rate. The unit test reports the walker's busy share and the row-cycles spent waiting on a full end queue.

Row bank port
~~~~~~~~~~~~~

Each row drives its five region banks in the same cycle (``pea_spad_en``, one address and one write word per bank), and a traceback read of the row holds all five banks for that cycle. A fetch round reads M at s−x and the four gap banks in its first slot and the two M opening sources in the next two, and skips slots whose source is out of range. A pass writes all five banks in one cycle.

The next pass of a score is fetched while the current one extends. The finished pass goes to a write buffer, and when the next pass's words are already in, that pass starts at once and the buffered write takes its bank slot during it. In the row test, passes after the first of their score are 4.6 cycles apart, against the budget of 4. A pass whose three M sources are all present needs 5 to 6 cycles, because the last M read returns only after the extension of the current pass has ended. The first pass of every score also pays for the directory lookup and a three-round fetch.
