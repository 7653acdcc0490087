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

Rows and items
--------------

Items (``HSL_ITEM_*``) come from ``hsl_flt`` and are placed on rows by ``hsl_seq``. The feeder loads the query bases and the path bases of an item into one of the row's two sequence slots (``seq_pea_sbuf_*``, 128 bases per word, at most 2,048 bases per side), then presents the item to the row with ``seq_pea_item_valid[r]``. A slot is written only while the row is not using it. An edit-distance item of a bubble goes to a row of the bubble's block (``first_row`` and ``rows`` of the item), and a sequential item goes to any idle row. Edit-distance results go to ``hsl_flt``. An alignment row allocates scratchpad words per score step, reports its end to ``hsl_tbk`` and takes its next item at once. ``hsl_tbk`` reads the row's wavefronts with priority, frees the words and sends CIGAR runs in item order.

Linear chaining and the range query
-----------------------------------

``hsl_pea`` sends every anchor's final score and state to ``hsl_rmq`` (update) and, for each anchor, a query with its index and the index of the first anchor on its vertex. ``hsl_rmq`` answers each query after a fixed latency (``HSL_RMQ_LATENCY`` in the unit) with the best anchor in the range of the specification. The window W = 12R must cover the chaining latency plus the tree's update and query latency, so that every anchor in the range is final when the query issues. A bound checker asserts this margin.

Path finder
-----------

``hsl_gpf`` takes indexed chains in order, forms pairs with the K_gc previous chains, runs one shortest-k search per pair over the active topology half (or takes the listed paths of a bubble), writes path records into the tile's IR half and emits one pair result per pair. ``seq_gpf_swap`` invalidates the arc cache.

Performance counters
--------------------

Events go to ``hsl_prf`` as single-cycle pulses or levels. ``hsl_cmd`` reads counter n by placing n on ``cmd_prf_index``. ``prf_cmd_value`` is valid the next cycle.
