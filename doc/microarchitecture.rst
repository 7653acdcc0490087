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

Global buffer addresses are word addresses of 32 B words. The upper five bits select the physical bank and the lower ``GLB_ROW_W`` bits the word in the bank (10 in the large build, 8 in the small). The upper two bits of the bank number select one of four bank groups, so group g holds banks 8g to 8g+7 (``HSL_GLB_GROUPS``, ``HSL_GLB_GROUP_BANKS``). A job's split gives per half the bank counts A, I, S and T of the anchor, IR, sequence and topology banks, with 2(A+I+S+T) = 32. Banks are assigned in this order, each logical bank taking its two halves back to back: anchor half 0 at bank 0, anchor half 1 at bank A, IR half 0 at 2A, IR half 1 at 2A+I, sequence halves at 2A+2I and 2A+2I+S, topology halves at 2A+2I+2S and 2A+2I+2S+T. A half is therefore a contiguous range of word addresses, and ``hsl_glb_map`` turns a split and a half into a base address and a word count. ``hsl_seq`` hands each unit the bases of its tile's halves in the tile context. A half may span two groups, which only changes where its words sit.

Every port has ``req``, ``addr`` and ``gnt``. A port carries only the directions that its owner uses, and the directions are fixed in ``hsl_defs.vh`` (``HSL_GLB_PORT_READS``, ``HSL_GLB_PORT_WRITES``). A port that reads returns ``rvalid`` with ``rdata`` exactly ``HSL_GLB_RD_LAT`` (5) cycles after each of its granted reads. A request on a port that only reads is a read, and one on the port that only writes is a write. Only the ports that do both have ``we``. A port keeps ``req`` and its payload until ``gnt``, and may issue a new request every cycle. Among requests to one bank the oldest waiting one wins, so a request waits at most six grants on its bank.

.. list-table:: Global buffer ports
   :header-rows: 1

   * - port
     - owner
     - directions
     - use
   * - 0
     - hsl_dma
     - write
     - fill writes of the load and prefetch clients
   * - 1
     - hsl_dma
     - read
     - source reads of the record write client
   * - 2
     - hsl_pea, hsl_flt
     - read
     - anchor stream of chaining mode (two anchors per word), pair list and path records of the edit-distance reader
   * - 3
     - hsl_gpf
     - read, write
     - arc cache fills, vertex table reads, path record writes, chain table reads
   * - 4
     - hsl_seq feeder
     - read
     - query bases
   * - 5
     - hsl_seq feeder
     - read
     - path records and path bases, bubble table
   * - 6
     - hsl_flt
     - read, write
     - chain table, pair words of EDIT, reads of ALIGN, CIGAR runs from hsl_tbk, record assembly

The buses of ``hsl_glb`` hold the ports of one direction in port order, so ``wdata`` has three words (ports 0, 3 and 6), ``rvalid`` and ``rdata`` have six (ports 1 to 6) and ``we`` has two bits (ports 3 and 6). The place of each port in these buses is named in ``hsl_defs.vh`` (for example ``HSL_GLB_RD_POS_GPF``). The owners keep their full port, and the top level leaves the unused payload of a port unconnected and ties its unused returns to zero.

.. list-table:: Ports of hsl_glb
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - ``req``
     - in
     - 7
     - request of each port
   * - ``we``
     - in
     - 2
     - write enable of ports 3 and 6
   * - ``addr``
     - in
     - 7 x 16
     - word address of each port
   * - ``wdata``
     - in
     - 3 x 256
     - write data of ports 0, 3 and 6
   * - ``gnt``
     - out
     - 7
     - grant of each port, in the cycle of the request
   * - ``rvalid``
     - out
     - 6
     - read word valid on ports 1 to 6
   * - ``rdata``
     - out
     - 6 x 256
     - read word of ports 1 to 6
   * - ``glb_prf_conflict``
     - out
     - 1
     - some port requests without a grant in this cycle

Buffer access pipeline
~~~~~~~~~~~~~~~~~~~~~~

The buffer is built as four bank groups around a port side. A group holds the macros of its eight banks, the request select in front of each bank and the read-return mux of each read port behind them, and is placed as one cluster. The port side holds the seven ports, the 32 bank arbiters and a request register and a read register per port. The port side and every group are joined by one registered stage in each direction, so between a group and the port side exactly one request per port and one read word per read port cross, and no wire runs from a port to a bank, or from a bank to a port, within one cycle.

The bank arbiters sit at the port side, where ``req`` and ``gnt`` stay short, and ``gnt`` is given in the cycle of the request from ``req`` and ``addr`` alone. From there every access takes the same five register stages, whatever its port and its bank:

.. list-table:: Stages of one access granted in cycle t
   :header-rows: 1

   * - cycle
     - place
     - stage
   * - t
     - port side
     - arbitration, and the granted request (valid, address, write flag and write data) is registered at its port
   * - t+1
     - port side to group
     - the request crosses to the groups and is registered at the input of the group that holds its bank
   * - t+2
     - group
     - each bank selects the request addressed to it, and its macro takes the access at the end of the cycle
   * - t+3
     - group
     - the macro's read word passes the group's return mux for its port and is registered at the group's output
   * - t+4
     - group to port side
     - the word crosses to the port side, where the port takes the word of its read's group, and is registered at the port
   * - t+5
     - port side
     - ``rvalid`` and ``rdata`` at the port

Every bank still completes one access per clock and starts a new one every clock, so each port keeps one access per cycle, and only the read latency seen at a port grows. Each port sends at most one request per cycle, so a group's input holds one request per port, and a group returns at most one word per read port per cycle. A group needs no arbitration of its own, because the bank arbiters have already made the requests of each bank exclusive. Reads of one port return in grant order, whichever groups they go to. Each bank arbiter keeps a total order of its seven ports by the time since each was last served, starting in port order at reset, so two requests never tie and the oldest is always defined.

There is no ready on the return path. A granted read returns its word in cycle t+5 whatever its client is doing, so a client that stops early (abort, RELEASE, a tile end, a mode switch) counts the reads it has in flight and drops their words, and starts no read whose word it could take for an earlier one. A read counts as in flight from its request, not from its grant, because a port keeps ``req`` until ``gnt`` and a request still waiting for its bank will be granted and return a word after the client has stopped. Clients with independent reads issue them back to back and size their queues and owner registers from ``HSL_GLB_RD_LAT``, for the latency times their rate plus the wait for a bank, which is at most six grants. The latency is then paid once per dependent step and not once per read.

Reset clears the valid bits of every stage, so no ``rvalid`` appears for a read granted before reset, and a write granted within the two cycles before reset may or may not reach its bank. The contents of the buffer and the scratchpad are undefined after reset, and no unit reads a word of an area that it has not written, or been handed, since reset. ``hsl_glb_chk`` marks every word of its copy unknown at reset and checks a read only against a known word.

Write visibility
~~~~~~~~~~~~~~~~

Write visibility is set by the grant. Every port reaches every bank through the same stages, so the accesses of one bank take effect at its macro in their grant order, two cycles after each grant. A write granted in cycle t is seen by every read of any port granted in cycle t+1 or later, and a read granted before it returns the old word. This holds across groups and ports alike: a port can read in cycle t+1 a word that another port's write was granted in cycle t, whichever group holds it. A unit that hands an area of the buffer to another unit signals the hand-over no earlier than the cycle after the grant of the last write of that area, never when a write is merely accepted into a queue of its own. ``hsl_glb_chk`` keeps a copy of every bank, written at each write grant, and checks every read word against the copy as it stood at the read's grant.

.. list-table:: Hand-overs through the buffer
   :header-rows: 1

   * - writer (port)
     - reader (port)
     - area
     - signal
   * - ``hsl_dma`` fill (0)
     - ``hsl_pea``, ``hsl_gpf``, the feeder, ``hsl_flt``
     - anchors, query, bin image
     - ``rd_done_valid`` after the grant of the request's last write
   * - ``hsl_flt`` (6)
     - ``hsl_dma`` write source (1)
     - record body and header
     - the record write request, issued after the grant of the area's last write
   * - ``hsl_gpf`` (3)
     - the feeder (5), ``hsl_flt`` (2)
     - path records
     - the pair result, sent after the grant of the record's last write
   * - ``hsl_flt`` (6)
     - ``hsl_gpf`` (3)
     - chain table
     - ``flt_gpf_chain_count``, which counts a chain word from the cycle after its grant

A topology half's tag becomes valid on the done of its prefetch (``rd_done_valid[1]``), which ``hsl_dma`` raises in the cycle after the grant of the request's last fill write. The reorder buffer hands the beats of a request to port 0 in address order, so the burst that returns last from memory need not be the last one written, and the words of later addresses can still wait in the reorder buffer or in the buffer's stages when it arrives. The tag therefore never follows the memory's last beat, and the first tile's search reads the image only through a valid tag.

The filter shares port 6 among its own clients through a request register (``hsl_flt_port``). The winner of the filter's arbiter is registered before it reaches the bank arbiter, so a filter client sees its grant one cycle after its request at the earliest, and its read data ``HSL_GLB_RD_LAT`` cycles after the grant as on every port.

The request register also keeps the owner of every granted read for ``HSL_GLB_RD_LAT`` cycles and raises that client's ``rvalid`` alone when the word returns. The chain and pair reads of GC run back to back within their credits, and so do the pair writer of EDIT and the chain reader of ALIGN's item walk, which on a RELEASE counts its reads in flight and drops their words (sections Edit-distance items and Alignment items). The back-pointer walk and the record path of ALIGN have one read outstanding and wait for their own ``rvalid``. The edit-distance reader reads the pair list and the path records on port 2 (section Edit-distance items).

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

Fill writes keep port 0 busy at one word per cycle, and ``rd_done_valid`` of a fill request rises in the cycle after the grant of its last write. The write engine reads the record body and header through port 1 back to back, one word per cycle. A read holds a credit from its issue until its word leaves the prefetch FIFO. The FIFO holds ``HSL_GLB_RD_LAT`` + 10 words: four more than the latency cover that loop at one beat per cycle, and six more let the reads run ahead by the longest wait for a bank. A read is issued only with a free credit, and a returning word always finds room.

Aborted reads and the write halt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hsl_cmd`` drives ``cmd_dma_rd_kill[s]`` high from the register write of an ABORT that names the running job in slot s until the job's result is taken. The index is matched on the register write itself, a cycle before ``cmd_seq_abort[s]`` rises, and the read engine registers the kill, so the kill is in force from the edge of the ABORT's B handshake at the latest.

The read engine drops tile reads at its AR port, which every read passes:

- An AR of read client 1 or 2 whose job slot is killed, and that has not yet been presented, is taken off the AR skid without being shown, and its reorder slot is marked. An AR already presented stays until its handshake.
- A marked slot drains as soon as it reaches the head of the reorder buffer, with zero data and OKAY responses. The tile descriptor queue and the load therefore see every beat, ``rd_last`` and done of their requests in order, and they drop them as they drop the loads of any aborted tile (a descriptor of a killed job leaves the queue unused, and the load waits for its dones and then gives its halves back).
- Submission reads and prefetches are never dropped. A request can lose its later bursts after its first ones were issued, so the rest of an anchor load is dropped like any other tile read.

The write engine halts on an error B of write client 0, which only the completion writer uses. From the next cycle no AW that has not yet been presented is shown, an AW already presented stays until its handshake, and every burst behind it waits until reset. The beats of a burst enter the W channel only once its AW has been presented, so a held AW leaves no W beat on the port. The completion writer stops in its own halt state, and the held jobs run until their record writes wait on the engine. A submission read error does not halt the engine, so the jobs already held still write their records and completions.

Job and tile flow
-----------------

``hsl_cmd`` fetches and checks job descriptors and holds up to three jobs in slots 0 to 2 (``cmd_job_ctx`` is the descriptor and ring index per slot, ``cmd_job_live`` marks a held slot). It hands checked jobs to ``hsl_seq`` in submission order (``cmd_seq_job_valid`` with the slot). A job that fails its descriptor check is never handed over, and ``hsl_cmd`` completes it itself in ring order. ``cmd_seq_abort[s]`` is held high from an accepted abort of the job in slot s until that job's result is taken.

``hsl_seq`` reports each tile once on ``seq_cmd_tile`` (status, error code and class, record bytes) and then the job once on ``seq_cmd_job``, after its last tile. ``hsl_cmd`` builds the completion entry from these, writes it in submission order and frees the slot when the entry's B response has arrived. Tiles can finish out of index order, and the job status TILE_ERRORS from ``hsl_seq`` names the tile that failed first in time. ``hsl_cmd`` therefore takes the status alone from it and fills the error code and class from its own record of the lowest failed tile index.

A tile result leaves ``hsl_seq`` only once the job's topology half is valid, including the result of a tile that never runs. ``hsl_seq`` watches the fill writes of port 0 (``glb_fill_valid``, ``glb_fill_addr`` and the magic field of the write data) for the word written at the base of a loading topology half, and a half turns valid on the prefetch's done, only if that word holds the image magic and every beat came back OKAY (Write visibility). A bad magic fails the loading job like a prefetch error, with code BIN_FORMAT.

``hsl_seq`` loads a tile's anchors and query into the anchor and sequence halves of one parity. Every tile whose descriptor read came back without error and whose job is not aborted takes the next parity in turn. A tile claims both halves of its parity at its first load request, and only when both are free. The anchor half is given back when ``hsl_pea`` answers the tile's LC. The sequence half is held until the tile leaves alignment, when ``hsl_flt`` and ``hsl_tbk`` have answered ALIGN (``hsl_tbk`` alone for an aborted tile), because the feeder reads the query from it for the edit-distance and the alignment items. A tile that ends before alignment gives both halves back when it ends. A tile whose load fails, or whose job is aborted during its loads, gives them back once its loads are done, and a loaded tile whose job is aborted before Execute takes it gives them back when Execute drops it.

The loader holds one loaded tile, which waits until Execute takes it, so it is at most one tile ahead of Execute. A header-only tile (BAD_TILE or CAPACITY) also takes a parity and claims no half, a tile whose load failed has given its halves back, and both leave through Execute. A tile refused for a result capacity below the record header takes a parity but leaves the loader without passing through Execute. The tile after it can therefore take the parity of a tile still in Execute, and it waits before its first load request until that tile gives the halves back.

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
     - linear chaining of the tile's anchors. ``hsl_pea`` streams anchors from the anchor half, emits anchor results and local chains to ``hsl_flt``, which keeps the links in its link RAM, filters the chains and writes every kept chain into the chain table. ``hsl_gpf`` reads the kept chains from the chain table at its own pace and starts its searches (section Path finder). ``pea_flt_lc_last`` marks the end of the chain stream. The three units answer LC separately: ``hsl_pea`` when its last anchor and chain are out, ``hsl_flt`` when its chains are written, ``hsl_gpf`` when the pairs of its last chain are answered. ``hsl_seq`` issues EDIT only after all three.
   * - EDIT
     - flt
     - ``hsl_flt`` emits the edit-distance items of every pair with more than one path (after ``hsl_gpf`` is done) and selects the bridges from the results.
   * - GC
     - pea, flt
     - the graph chaining pass: ``hsl_flt`` sends one item per chain with the per-PE distances, ``hsl_pea`` returns the graph chain score and predecessor.
   * - ALIGN
     - flt, tbk
     - ``hsl_flt`` selects the best and second-best chains, computes the mapping quality and emits the alignment items (section Alignment items). ``hsl_tbk`` returns CIGAR runs and item penalties.
   * - WRITEBACK
     - flt
     - ``hsl_flt`` assembles the record and writes body then header. The tile result arrives on ``flt_seq_tile``.
   * - RELEASE
     - tbk
     - ``hsl_tbk`` frees every scratchpad word of an ended tile without output.

A tile that never runs (a header-only record) has no use for the topology base of its tile context. For such a tile the field carries the code and class of the load error that ended it (``HSL_TCTX_LOAD_CODE_LSB`` and ``HSL_TCTX_LOAD_CLASS_LSB``), so that ``hsl_flt`` can write them into the record and the tile result.

Rows and items
--------------

Items (``HSL_ITEM_*``) come from ``hsl_flt`` and are placed on rows by ``hsl_seq``. The feeder loads the query bases and the path bases of an item into one of the row's two sequence slots (``seq_pea_sbuf_*``, 128 bases per word, at most 2,048 bases per side), then presents the item to the row with ``seq_pea_item_valid[r]``. A slot is written only while the row is not using it. A row is idle when it holds no item and none is placed on it, and its second slot is free when no item is placed on it beyond the one it runs. Both follow the placements of the scheduler, not the row's item handshake. A row with an item placed but not yet taken, for example one still waiting for its path feed, is therefore not idle, and its second slot is taken. This is also what idle means for a bubble path: a path queued for such a block row may run on another row, and a check of a path that left its block looks at the block row in the cycle the path was placed on the other row, counting the block row's placed items as well as the items it has taken.

The block of a bubble is where its paths start, not where they must run. The block is ``rows = min(paths, R)`` rows from the bubble's first row, wrapping past row R−1 to row 0. The first row is taken modulo R (its low log2 R bits, because R is a power of two), so every value of the field names a row. The paths of a bubble arrive in rank order, so the scheduler finds a path's block row without a divider: rank 0 goes to ``first_row`` and each later path to the row after the previous one's, back to ``first_row`` after the last row of the block. This gives row ``(first_row + (rank mod rows)) mod R``.

The scheduler gives every row its own queue of two bubble paths, and every other item waits in one shared queue of R items. In one cycle these placements are made:

* Every row whose second slot is free takes the path at the head of its own queue.
* One item of the shared queue goes to a row with no path queued, to an idle row first and otherwise to the second slot of a busy row.
* In a cycle in which the shared queue places nothing on an idle row, the lowest idle row with no path queued takes over one waiting item. A waiting path comes first: the head of the queue of a row whose second slot is taken, from the lowest such row. Otherwise it takes the edit-distance item placed in the second slot of a busy row (from the lowest such row), provided no feed of that item is in flight. An alignment item is never taken over, because traceback needs the ends of every row in item order, and the idle row may already have ended a later item.

An item that is taken over moves its row table entry to the new row, and the old row's second slot is free again. The new row gets its own full feed. A feed is formed from the row table when it is issued, and a take-over clears the old row's feed requests, so no feed of the moved item reaches the old slot. Bases already written into the old slot stay there until the next item placed on that row overwrites them, which is harmless because a row reads only the slot of the item it takes.

A waiting edit-distance item therefore goes to the first row that turns idle, its own row included, whether it is a path at the head of a queue or an item in the second slot of a busy row. Idle rows take waiting items one per cycle, so a row stays idle only behind another idle row that takes an item in that cycle, or while every waiting item in a second slot still has a feed in flight. The filter's items enter in order, so a path whose row queue is full stops the intake until that row or an idle row takes a path from it.

The row table of the scheduler (one entry per row, the item placed on it and its sequence slot) records the row each path took. The row returns the item's ID, pair field and rank with its edit-distance result, so every result reaches ``hsl_flt`` with its pair and rank wherever the path ran. The filter finds the path distance through the pair field and selects the bridge from the result, the rank and that distance. The row is seen nowhere outside ``hsl_seq`` and ``hsl_pea``.

The query gap of a bubble can be written to several rows at once (a multicast). When the feeder issues a query feed, its group is every row that has an item placed and not yet fed with the same query range, job slot and parity, whose fill slot is the same. The group is fixed when the feed is issued, and a row placed later gets its own full feed. A row fills its two slots alternately, from slot 0 after reset, so rows share a feed only when their fill slots agree. The fill slot changes only when the row takes an item, so a placement after a take-over gets the slot that the moved item had. Items leave the filter one per cycle, so the paths of a wave share a feed when they are placed while the query port is busy with an earlier feed. A path that runs off its block, or an item that is taken over, joins a group only by these same conditions. Path bases are written to each row on its own, because the paths of a bubble differ after the entry vertex (section Feeder).

Edit-distance results go to ``hsl_flt``. An alignment row allocates scratchpad words per score step, reports its end to ``hsl_tbk`` and takes its next item at once. ``hsl_tbk`` reads the row's wavefronts with priority, frees the words and sends CIGAR runs in item order.

Edit-distance items
~~~~~~~~~~~~~~~~~~~

``hsl_flt_edit`` reads the pair list and, for every pair with more than one path, the header word of each of the pair's path records. The header gives the path distance and rank of one item. Items enter an item buffer of R entries, from which they leave for the scheduler at one per cycle. The paths of a pair are read in rank order, and no item of another pair comes between them.

Every edit-distance item needs a path feed of its own, so on short items the feeder's path rate, not the rows, can set the pace (section Feed rate). A step ends only when its last item ends, so a long item that starts late keeps one row busy while the others are idle. The reader therefore takes the pairs in passes by query gap. The query gap is only a proxy for the run time of an item, which also grows with the path length and the edit distance (Known issues, Known weaknesses). The query gap is ``q_start_b - q_end_a`` of the pair word as an unsigned 32-bit number, the query length of the item before it is clipped to 4,095. Every pair falls in one of four classes:

.. list-table::
   :header-rows: 1

   * - class
     - query gap (bases)
   * - 0
     - 1,024 or more
   * - 1
     - 256 to 1,023
   * - 2
     - 64 to 255
   * - 3
     - below 64

The pairs are read in seven passes:

.. list-table::
   :header-rows: 1

   * - pass
     - pairs
   * - 0
     - every pair of class 0
   * - 1 to 3
     - listed bubbles of classes 1 to 3
   * - 4 to 6
     - searched pairs (shortest-k) of classes 1 to 3

Listed bubbles come before the searched pairs of the same classes, so that a bubble's paths find the rows of its block idle when the tile holds no pair of class 0, as the algorithm specification's three-path bubble requires. ``hsl_flt_lc`` writes the pass into every pair word (field ``HSL_FLT_PW_PASS``), forming it from the queued word as the word is written, and sets the pass's bit in a pass mask for every pair word of more than one path. The mask is cleared when LC starts. When EDIT starts and the pair words are written, the reader takes the mask and goes through the pair list once for each pass whose bit is set, in pass order. In each pass it reads only the pair words of that pass with more than one path, which it finds in a pass map (below), and skips the others without a read. The items of a tile therefore leave in order of pass, then of the pair list, then of rank. A tile that ended with IR_OVERFLOW (a chain table, pair list or path record that found no room) gets no edit-distance item. ``hsl_flt`` hands the reader an empty mask for it, whatever pair words were written before the overflow. A tile whose mask is empty for either reason reads no pair word.

Every pair word tells where each of its records lies, so no read of the reader waits for the data of another read. The records of a pair follow each other from ``REC_ADDR``, and a record of V vertices takes ``1 + ceil(V/4)`` words. The records of a pair are numbered from 0 in the order they are written, which is rank order. A searched pair's ranks can skip values, because a path that is not stored still counts as a target pop, so the reader never forms an address from a rank. The pair word holds a 6-bit length code for each of the first four records, the record's word count less 2. A searched pair has at most k records, and k is at most 4, so its pair word lists them all. A listed bubble can have up to 32 paths. For a pair of more than four paths the pair word also holds the address of the pair's last record, whose header lists the codes of records 4 and later (path finder specification, Path records). Records keep their variable length, and no word is added to either half of the IR half, so the record area fills exactly as before.

.. list-table:: Pair word fields read by ``hsl_flt_edit``
   :header-rows: 1

   * - field
     - bits
     - value
   * - ``PATHS``
     - 29:24
     - records of the pair
   * - ``BUBBLE``, ``FIRST_ROW``
     - 31, 35:32
     - listed bubble and the first row of its block
   * - ``REC_ADDR``
     - 51:36
     - address of record 0
   * - ``Q_END_A``
     - 103:72
     - query start of the pair's items
   * - ``GAP``
     - 135:104
     - query gap
   * - ``PASS``
     - 197:195
     - pass, written by ``hsl_flt_lc``
   * - ``WORDS``
     - 221:198
     - length codes of records 0 to 3, record 0 in bits 203:198, zero past ``PATHS``
   * - ``LAST_ADDR``
     - 237:222
     - address of the last record when ``PATHS`` is over 4, otherwise 0

``hsl_flt_lc`` copies ``WORDS`` and ``LAST_ADDR`` from the path finder's pair result into the pair word, beside the fields it copied before.

The pass map holds a 4-bit entry per pair word, in a 1R1W RAM of 16 entries per 64-bit word (``hsl_ram_1r1w``). An entry is the pair's pass with a fourth bit that is set when the pair has more than one path. Its depth covers the largest pair list, one word per pair in the lower half of an IR half of 16 banks, so ``2^(GLB_ROW_W+3)`` pairs (512 map words in the large build and 128 in the small). ``hsl_flt_lc`` hands the reader the pass and the path bit of every pair word as it writes the word, in list order. The reader gathers the entries of one map word in a register, which it clears to zeros when LC starts and after every sixteenth entry, and writes the register with the new entry into the map at every pair word. A map word therefore holds zeros past the last pair word of a tile. The map is written only during LC and read only during EDIT, and ``hsl_seq`` never runs the two at once.

The reader's reads go to buffer port 2, not to the filter's port 6. Port 6 cannot carry them: each client of ``hsl_flt_port`` gets at most one access per two cycles, so one record client limits the source to two cycles per item, and on the short-bubble tiles of ``perf_rows_short_large`` the reader and the pair writer need 2.3 accesses of port 6 per item (0.65 pair word reads, one record read and 0.64 accesses of the pair writer), 92% of the port at 2.5 cycles per item. Port 2 carries the anchor stream of ``hsl_pea`` in chaining mode and nothing in the other modes, and it reaches every bank. ``hsl_top`` joins the two requesters on port 2. It passes the request of ``hsl_pea`` when that is asserted and the reader's request otherwise, and gives the grant to the requester it passed. The reader takes ``rvalid`` only in the cycles its own reads return, which it knows from its grants, because every read returns exactly ``HSL_GLB_RD_LAT`` cycles after its grant. It shows those cycles on ``glb_edit_own``, and ``hsl_top`` passes ``rvalid`` to ``hsl_pea`` only in the other cycles, because the anchor stream takes every word that returns on its port. ``hsl_seq`` issues EDIT only after LC is done and LC only after EDIT is done, and each requester answers its step only when its last read has returned, so the two never have reads on the port at once. An assertion checks that they never request in one cycle. The pair writer stays on port 6, because it writes.

The reader is a pipeline of four parts, each of which can take one word per cycle.

* List issue goes through the pass map once for each pass whose bit is set, in pass order, one map word per cycle up to the word that holds the last pair word. It registers the entries of each map word that match the pass and have the path bit, drops a map word with none, and keeps up to three such masks with their pass. It then reads the pair word of the lowest matching entry of the oldest mask, one per cycle, at ``region_top - 1`` minus the pair's index. A list read holds a list credit from the cycle its request is formed until its word is dropped or leaves the taken queue.
* A returning pair word goes into the taken queue if it has more than one path and its pass equals the pass that its read carries in its tag, and is dropped otherwise. With the map both always hold, and the bound checker asserts that no pair word is dropped and that no pair index is taken twice in one EDIT.
* Record issue takes the oldest pair of the taken queue while the fold has a free pair table entry, and reads the headers of the pair's records in rank order, one per cycle. Record 0 is read at ``REC_ADDR``, and record i + 1 at the address of record i plus its length code plus 2. The address of the next read is therefore always in a register and is formed by one 16-bit add from registers. A pair of more than four paths first reads the header of its last record, then records 0 to 3, and reads record 4 and later once that header's codes are registered in record issue. The next pair is taken in the cycle the pair's last read is formed, so the reads of consecutive pairs follow back to back. A record read, and the read of a last record for its codes, holds a record credit from the cycle its request is formed until its header leaves the record queue or, for the codes, until it returns.
* Item formation takes the header at the head of the record queue and forms the item with the fields of its pair, which travel with the read. The item enters the item buffer when the buffer has room and the fold's path table has a free entry.

A request register holds one read of list issue or record issue until its grant. When both can issue they take turns. The pair fields, the record address and the kind of each read go with it into a tag queue at the grant, and every returning word is matched with the oldest tag, because the port returns its reads in grant order. The reader has ``HSL_FLT_EDIT_CREDITS`` (``HSL_GLB_RD_LAT`` + 4) list credits and as many record credits, so a returning word always finds room, and a stream whose queue drains keeps one read per cycle while the port grants every request.

At best the reader thus issues one read per cycle and supplies one item per cycle within a pair. A pair of n paths takes one pair word read and n record reads, and one more if n is over 4. With every request granted and every item taken at once, it costs n + 1 cycles for its n items, so 1.5 cycles per item on pairs of two paths, whatever the passes. Going through the map takes one cycle per map word and pass, and it runs ahead of the reads. On the tile of pairs of two to four paths of ``flt_edit_rate`` the reader supplies 1.30 cycles per item, and 1.79 when ports 2 and 6 grant 70% of the requests (``flt_edit_rate_shared``). With it, edit-distance mode of ``perf_rows_short_large`` keeps the rows busy in 81.3% of its row-cycles, against 51.9% before (``make test``).

The source must supply its items at no more than 2.5 cycles per item averaged over the edit-distance mode of a tile, because the rows need them at that rate on the tiles of the row utilization tests. Twelve busy rows of sixteen (75%) need one item per twelfth of an item's run time:

.. list-table:: Item supply needed by the row utilization tests
   :header-rows: 1

   * - test
     - tile
     - mean item time (cycles)
     - needed (cycles per item)
     - reader at best (cycles per item)
   * - ``perf_rows_short_large``
     - 130 short bubbles of two to four alleles, k = 4, one or two passes
     - 63
     - 5.3
     - 1.32 (193 pairs of several paths for 607 items)
   * - ``perf_rows_large``
     - 40 listed bubbles of long alleles, five or six passes
     - 1,629
     - 136
     - 1.30 (348 pairs of several paths for 1,146 items)

The mean item times and the pair and item counts are those the tests print for the design before this reader. Before the map, every pass read the whole pair list, 2.13 pair word reads per item in ``perf_rows_large``. The row utilization also depends on the feeder's path rate (section Feed rate).

Results are folded inside the filter (``hsl_flt_edit_fold``), and each pair word is written once, after the last result of its pair. The fold holds a pair table of 32 entries. Record issue allocates an entry when it takes a pair, with the pair's index in the pair list and its path count, and takes a pair only while an entry is free. The fold also holds a path table of 64 entries, one per item in flight. As an item enters the buffer its path distance and record address are written into a free entry of the path table, and the item's pair field carries that entry's index. An item waits while no path table entry is free. A result is taken into a result queue of two entries. Its pair table entry is found by the item ID (exactly one entry in use holds that index), and its path distance and record address are read from the path table entry that the pair field names, which is then freed. The fold makes no port access for a result. The result is then compared with the entry's best by the bridge order of the algorithm specification (Bridge selection) and counted. Edit distances are compared only when neither result overflowed. Two overflowed results are compared by path distance and then rank, whatever distance the rows report for them. The bridge order is total over the paths of a pair, so the result order, which follows the rows, does not change the bridge. An entry whose count reaches its path count is complete. The pair writer takes the complete entry of the lowest index, reads its pair word, puts the best into the bridge fields and writes the word back, and frees the entry when the write is granted. Its reads follow each other without waiting for their words, in up to ``HSL_GLB_RD_LAT`` + 2 slots. A read holds a slot from the cycle its entry is taken until its write is granted, and a returning word is merged and queued for its write at once, so a pair costs two accesses of port 6 and no wait for the read latency. Waiting for each word would cost about nine cycles per pair, which the pair table of 32 entries would turn into the source's pace on pairs of two or three paths.

The pair writer reads on client 11 and writes on client 6 of the filter's port (``hsl_flt_port``), which registers one request per cycle from its clients and hands it to buffer port 6. A client may hold one request at a time, and the arbiter grants the least recently served client, so a request waits for at most one access of each other client that asks. Each client gets at most one access per two cycles, so the pair writer takes at most one pair per two cycles. Client 5, which carried the reader's record reads on port 6, makes no request. Nothing else writes a pair word during EDIT, and the reader uses no bridge field, so the reader's reads on port 2 and the pair writer's update of the same word on port 6 may meet in either order.

EDIT is answered when the last pass has reached the end of the list, no read of the reader is in flight, every queue of the reader and the item buffer are empty, every item has its result and no pair table entry is in use. EDIT always runs to this end. An abort does not reach the filter, ``hsl_flt`` takes RELEASE only while ALIGN runs or no step runs, and an IR overflow arises in LC or in the path finder before EDIT starts. A tile that overflowed gets an empty pass mask and reads nothing. The reader clears its pointers and counts when EDIT starts, and because no read is in flight at its answer, no word of one tile can reach the queues of the next. The reader's bound checker keeps the tile of every read from its request and asserts that every returned word belongs to the tile in work.

Alignment items
~~~~~~~~~~~~~~~

ALIGN makes one item per anchor of each chain of the best graph chain, from the end of the anchor before it (the chain start for the first anchor) to the anchor's own end, and between two chains one bridge item over the bridge path. A bridge with an empty query gap and an empty path gets no item. Items are numbered from 0 in this order, and traceback merges their runs in ID order, so the walk emits them in ID order.

The predecessor links point backward, and several anchors can share one predecessor, so the forward order of a chain is known only once the chain is walked back from its end anchor. The filter makes that walk while linear chaining runs, on links held inside the filter, and writes each kept chain into a list in forward order. ALIGN then reads every chain at known addresses, and no step of its item walk waits for a buffer read.

Link and list RAMs
^^^^^^^^^^^^^^^^^^

All three RAMs are sized for the tile's anchor limit (``HSL_MAX_ANCHORS``, 4,096) in both builds. Links and list entries are absolute indices.

.. list-table::
   :header-rows: 1

   * - RAM
     - wrapper and size
     - written
     - read
   * - link RAM
     - ``hsl_ram_1r1w``, 4,096 words of 61 bits (32 macros of 128 by 64)
     - by LC at each anchor result, at the anchor's index: predecessor valid bit and index, ``r_end``, ``q_end``
     - by the list walk during LC, by the item walk during ALIGN
   * - anchor list
     - ``hsl_ram_1p``, 4,096 words of 12 bits (16 macros of 512 by 8)
     - by the list walk, the anchor indices of each kept chain
     - by the item walk
   * - chain list
     - ``hsl_ram_1p``, 4,096 words of 12 bits (16 macros of 512 by 8)
     - by LC, the end anchor of each kept chain (the walk queue), then by the back-pointer walk of ALIGN, the chain indices of the best graph chain
     - by the list walk, then by the chain reader

LC writes one link per cycle and never waits, so the anchor results are taken as they arrive, and it queues every kept chain without waiting either. The link RAM's read port is shared by the list walk and the item walk, which never run together, and the single ports of the two lists likewise.

List walk
^^^^^^^^^

``hsl_flt_links`` queues the end anchor e of every kept chain in the chain list, which is idle during LC, at the next free word from word 0. A kept chain is written into the queue in the cycle LC takes it, so the chain stream never waits for the walk. The queue's head and the next entry are read ahead into two registers in cycles without a write. The walk starts a chain once LC has taken more than e anchor results, so every link it reads was written in an earlier cycle. For a chain of n anchors it writes the anchors into the anchor list at positions e, e − 1, down to e − n + 1:

* First cycle: e is written at position e, and the link of e is read.
* Each later cycle: when the link RAM returns a predecessor, that predecessor is written at the next lower position and its link is read. When it returns a clear predecessor bit, the chain is complete, and the next chain starts in the same cycle.

The read address is the link RAM's registered output, or the next chain's end anchor from its register, selected by the returned predecessor bit, so no arithmetic stands between the RAM's output and its next address. A chain of n anchors takes n cycles with no cycle between chains. The walk can still fall behind the anchor stream, because it starts a long chain only once the chain's end anchor has arrived, and the chains behind it then wait in the queue, which holds every kept chain of a tile. It catches up at one anchor per cycle. Chains of every length up to the anchor limit take this path.

A chain's anchors lie on one vertex, with indices from the vertex's first anchor up to e, because the lookback of linear chaining starts at the vertex's first anchor, and each vertex gives one chain. Positions e − n + 1 to e therefore belong to no other chain, and the list needs no allocation: a chain's anchors are found at the n positions that end at its end anchor. When the anchors are out of order the lists of two chains can overlap, but such a tile gets a header-only BAD_ANCHORS record, and its items are merely wrong.

LC's start clears the queue and stops the walk. The walk may still run after LC's done, so ALIGN starts its back-pointer walk, which writes the chain list, only once the walk is idle. It normally finishes during EDIT and GC.

Chain list and chain reader
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The back-pointer walk of the best graph chain and the record path stay as they were: both read one chain word at a time through the buffer, before the first item, while the array is still in chaining mode. They cost about 8 cycles per chain of the best graph chain for the back-pointer walk and about 20 for the record path, so the rows wait some hundred cycles at the start of an ALIGN whose best graph chain holds tens of chains. These cycles do not count in the alignment mode, but they delay the tile (Known issues). ``flt_align_rate`` reports the cycles from the ALIGN command to the first item. At the grant of each on-best write the back-pointer walk also writes the chain's index into the chain list at 4,095 − k for the k-th chain it visits, so the m chains of the best graph chain lie at 4,096 − m to 4,095 in forward order.

The chain reader (``hsl_flt_align_chains``) reads the bin header once for the vertex table, then reads the chain list in order and, for each chain, its chain word on client 9 and then the vertex word that holds the chain's reference base on client 2. Both reads run back to back within credits. A chain takes one slot of the chain queue (``HSL_GLB_RD_LAT`` + 6 slots) from the cycle its index is read from the list until the item walk takes it, so every word returns to a slot of its own. Each client returns its words in order. A chain is ready once its vertex word has returned. A slot holds the end anchor, the anchor count, ``q_start``, ``r_start``, the bridge address and distance and the reference base. A filter client gets at most one access per two cycles, so the reader delivers one chain per two cycles while the port grants at once.

Item walk
^^^^^^^^^

``hsl_flt_align_items`` enters one token per cycle into its pipeline while the item buffer has room for it and for every token ahead of it. A token is the next anchor of the current chain, or, after a chain's last anchor, the bridge to the next chain, in whose cycle the next chain is taken from the queue. A chain of n anchors therefore costs n + 1 cycles for its n anchor items and its bridge item, and the walk can supply one item per cycle. The pipeline has five stages:

1. the anchor list is read at the token's position (a counter),
2. the link RAM is read at the list's registered output,
3. the link's ``q_end`` and ``r_end`` are registered,
4. the differences are formed: from the previous anchor's end, or from the chain's ``q_start`` and ``r_start`` for the first anchor, and for a bridge from the previous anchor's ``q_end`` (the chain's end) to the next chain's ``q_start``, with the bridge distance as path length,
5. the query length is saturated to the item field and the item enters the item buffer of eight entries with its ID. An empty bridge is dropped here, before it takes an ID.

The last item (LAST set) is the last anchor of the last chain. The buffer and the pipeline together hold at most eight items, and the scheduler takes them at one per cycle.

ALIGN starts the item walk after the record path. A tile with no kept chain has no item, and ``hsl_flt`` answers its ALIGN at once. Otherwise ALIGN is answered once the buffer is empty, the run collector is done and a penalty has arrived for every item.

Rate
^^^^

The item source must supply at most 2.5 cycles per item averaged over the alignment mode on the tiles of the row-utilization tests, and one item per cycle at best. R rows at 75% utilization that run items of c cycles each need one item every c / (0.75 R) cycles. The item lengths below are the mean computing cycles per item of each tile in ``perf_rows`` and ``perf_rows_short`` (``make test``), with traceback's hold left out:

.. list-table:: Item supply needed for 75% utilization
   :header-rows: 1

   * - row
     - tile
     - items
     - cycles per item
     - needed interval (cycles)
   * - ``perf_rows_large``
     - 0
     - 221
     - 38.9
     - 3.2
   * - ``perf_rows_large``
     - 1
     - 214
     - 43.9
     - 3.7
   * - ``perf_rows_short_large``
     - 0
     - 825
     - 28.8
     - 2.4
   * - ``perf_rows_short_large``
     - 1
     - 729
     - 26.6
     - 2.2
   * - ``perf_rows_small``
     - 0
     - 221
     - 39.0
     - 13.0
   * - ``perf_rows_small``
     - 1
     - 214
     - 44.0
     - 14.7

A chain of n anchors whose bridge is not empty gives n + 1 items in n + 1 cycles, and the chain reader keeps up when n + 1 is at least two cycles, so the walk supplies about one item per cycle on every tile above, well inside the 2.2 cycles of the tightest. Tiles of one-anchor chains with empty bridges are the slowest case, at two cycles per item. ALIGN's port-6 accesses are the bin header, two reads per chain and the run writes of ``hsl_flt_runs`` (one per eight runs), with no link access. The unit test ``flt_align_rate`` measures the supply on chains of 3, 64 and 65 anchors and on one chain at the anchor limit, with a buffer that grants at once and a scheduler that takes every item: 1.0 cycles per item on every tile, also with ``HSL_GLB_RD_LAT`` raised to 6.

On the tiles of ``perf_rows_large`` the alignment mode reaches 63.5% and misses the target (Known issues). Its items enter at 4.3 and 5.3 cycles per item as rows free, and each tile's mode ends in a drain of about 680 cycles behind its longest items. On the tiles of ``perf_rows_short_large`` the alignment mode reaches 83.2% (``make test``). The items enter the scheduler at 5.5 and 4.5 cycles per item, set by the rows and not by the walk: the rows hold ends that traceback does not yet take for 45,702 and 30,199 row-cycles, against 23,781 and 19,394 row-cycles of computing, and rows wait with the scheduler empty for only 6,857 row-cycles of the 143,168 of the mode, most of them after the last item. With eight walkers instead of four (one per two rows) the alignment mode of that test took 7,935 cycles instead of 8,948, but its utilization fell to 67.4%, because rows then sat idle for 36,720 row-cycles while alignment items waited in the second slot of busy rows (Rows and items). The build keeps four walkers.

Early end
^^^^^^^^^

A RELEASE (an abort reaches the filter as RELEASE) stops the walk:

* The item walk enters no further token, and the chain reader reads no further list entry and raises no further request. A request already raised is held until its grant, as on every port, and counts as in flight from the cycle it was raised.
* Every word that returns after the RELEASE is dropped.
* The tokens already in the pipeline enter the item buffer, and its items (at most eight) go to the scheduler with their IDs, so that no handshake is broken. The rows run them, and ``hsl_tbk`` frees them under its own RELEASE.
* Once the buffer is empty and no read is in flight, ``hsl_flt`` answers ALIGN and then RELEASE, without waiting for runs (section Overflow and release). The chain reader then goes idle and raises no request, takes no word and offers no chain until the next ALIGN, whose start clears its queues and pointers, so nothing of the old tile reaches the next one.

An IR_OVERFLOW found during LC leaves ALIGN with no chain, and a full record area does not stop the alignment (section IR half layout), so neither ends the walk early. ``hsl_flt_align_chains_chk`` tags every read with the tile at its request and asserts that every word the reader keeps belongs to the tile in work and that the reader starts only with no read in flight.

Feeder
~~~~~~

The feeder has a query lane on buffer port 4 and two path lanes that share port 5. The scheduler hands a query feed with its group of rows to the query lane, and a path feed for one row to a path lane that can take a command, lane 0 first. All lanes write through the one sequence-buffer write port of the array, one word per cycle, in a fixed rotation when several have a word. A feed is done in the cycle its last word is written.

Each lane is a pipeline, so that the reads of the next feed overlap the data of the current one:

* Fetch. For a path feed the lane reads the first entry word of the path record (record address plus one) as soon as it takes the command, and queues the word with the command. It can hold two feeds ahead of the walk.
* Walk. The walk takes the queued feeds in order. It turns each stretch into one slot per buffer word, at one slot per cycle. A stretch is a record entry, or the item's own range for a query feed and for a path without a record. An entry of length 0 costs one cycle and no slot. Each further entry word of a path of more than four vertices is read when the walk reaches it, and the walk waits for it. A feed ends with an end slot, which writes the last, partly filled word or a bare end mark.
* Merge. Every slot follows the reads through a delay of ``HSL_GLB_RD_LAT`` cycles, in grant order, and is then shifted and merged into sequence-buffer words.

The walk ends a path when the item's path length is used up. The path length of an item is the DIST of its record, the sum of the entries' lengths, so the record's header word is never read. Trailing entries of length 0 are not visited.

Each path lane keeps the last four topology words it read in a word store, with their buffer addresses. The walk looks up the word of every slot, and only a word that is not held is read from the buffer. A word whose read is still in flight counts as held, because the slot that takes it from the store follows that read through the same delay. A word is replaced, oldest first, only by a later read, whose data reaches the store after every earlier slot has taken its copy. The paths of a bubble all begin with the suffix of the entry vertex and end with the prefix of the exit vertex, and short alleles lie in a few words between them, so each lane reads a bubble's words once and forms every path of the bubble from them, each row at its own offsets. Every row still gets its own words, since a sequence-buffer word holds the path's bases from its first base on. The store is cleared when the topology half changes, and the query lane keeps none.

A lane orders its own requests as follows: the bin header (while the lane holds no valid header), an entry word of the walk, the fetch's entry word, then the walk's data reads. A request is held until it is granted. The two path lanes take turns on port 5, and a lane whose request is shown keeps the port until it is granted. Each lane follows only its own grants, so it takes ``rvalid`` only in the cycles its own reads return. A granted read always returns, and the feeder never abandons a feed once the scheduler has issued it, including feeds of a released or aborted tile, so no read is dropped. A lane's output queue holds ``HSL_GLB_RD_LAT + 6`` words, and the walk issues a slot only while the queue has room for every slot in flight. A bin header whose read was granted before a topology change is not kept.

Feed rate
~~~~~~~~~

A path lane spends w + z + 1 cycles of walk on a feed whose stretches cover w buffer words and which has z entries of length 0, plus ``HSL_GLB_RD_LAT`` + 1 cycles for each further entry word. Port 5 serves one read per feed for the first entry word and one for each word that no lane store holds. To keep a utilization U, R rows running items of c cycles need one path feed every c / (U × R) cycles.

.. list-table:: Path feed interval needed for 75% utilization
   :header-rows: 1

   * - build
     - rows
     - items of 63 cycles
     - items of 46 cycles
   * - large
     - 16
     - 5.3 cycles
     - 3.8 cycles
   * - small
     - 4
     - 21.0 cycles
     - 15.3 cycles

The feeder must complete a path feed every 3.0 cycles or fewer, averaged over back-to-back feeds of short bubble paths (three stretches of at most one buffer word each, the paths of each bubble in rank order, a buffer that grants every request and returns its data ``HSL_GLB_RD_LAT`` cycles later). A stream of such paths keeps both path lanes busy at four cycles of walk per feed, and costs port 5 one or two reads per feed.

PE array
--------

``hsl_pea`` holds one array of R rows of 12 PEs (``hsl_pea_array``, R × 12 instances of ``hsl_pea_pe``), the chaining control (``hsl_pea_chain``), one row controller per row (``hsl_pea_row``) and the edit-distance result merge. The same PEs serve all three modes. The chaining control drives every row of the array in chaining mode, and each row controller drives its own row in alignment and edit-distance mode. Pass sequencing, the score directory, the scratchpad schedule, the extension lanes and the sequence buffer stay in the row controller, outside the PEs. This follows the reconfigurable PE array of the reference paper (Section IV-B), in which the adders, comparators and max-selectors of a PE are repurposed per mode.

Shared arithmetic
~~~~~~~~~~~~~~~~~

A PE has five subtractors, one incrementer, four magnitude comparators and three max-selectors that both datapaths use. Each has a two-way operand select, set by the mode of the row (see Mode switch below). The PE keeps 15 registered copies of the bank owner: one for each subtractor and each comparator, one for the incrementer, one for the max-selectors, one for each bank and one for its control. No copy then drives more than about fifty selects, and ``hsl_pea_chk`` asserts that the copies agree. The chaining stages use them in their pipeline order, one anchor per cycle. The wavefront update uses all of them in its single compute cycle, which reads the source registers and writes the lane registers.

.. list-table:: Shared operators of one PE
   :header-rows: 1
   :widths: 18 41 41

   * - operator
     - chaining
     - alignment and edit distance
   * - subtractors 0 and 1
     - stage 1: ``dr`` and the low half of ``dq``
     - query position ``h − k`` of the M and I1 candidates
   * - subtractors 2 and 3
     - stage 2: ``dr − dq`` and ``dq − dr``
     - query position of the D1 and I2 candidates
   * - subtractor 4 (26 bits)
     - stage 5: base score minus penalty
     - query position of the D2 candidate
   * - incrementer
     - stage 3: ``d + 1`` into the leading-one detector
     - M candidate ``h + 1`` from M at s−x
   * - comparators 0 to 3
     - stage 2: ``dr <= G``, ``dq <= G``, ``dr < span``, ``dq < span``
     - upper bound ``h <= p_len`` of the M, I1, D1 and I2 candidates, on their sources
   * - max-selectors 0 to 2
     - stage 2: ``min(dr, span)``, ``min(dq, span)`` and the choice between them
     - I1 against D1, I2 against D2, and gap 1 against gap 2

What cannot be shared stays private to its mode.

* Chaining keeps the validity tests of stage 1 (a 16-bit vertex compare, and a compare of the upper halves of the query ends for equal or one above, which with the borrow of the low half decides that ``dq`` fits 16 bits), the tests ``dr > 0`` and ``dq != 0`` of stage 2, the two 16 × 8 multipliers, the leading-one detector, the log table and the four-input penalty adder.
* The wavefront keeps the two ``+1`` of the deletion candidates, the path bound of D2, the query bounds of all five candidates and the last max-selector (best gap against the M candidate). It also keeps ten compares of the raw candidates (I1 against D1, I2 against D2, each gap 2 candidate against each gap 1 candidate, and each gap candidate against M). A bounded candidate is either its raw value, which is at least 0, or the null offset, so every compare of the maxima follows from a raw compare and two bound bits. The raw compares run beside the bounds, and the max-selectors only steer.

The bounds and the raw compares of the wavefront read the source bank, the diagonal and the item lengths directly. The ``+1`` of the M, D1 and D2 candidates is folded into each compare: a comparator gives ``a < b + c``, with c = 1 for M and D1, and a raw compare either cancels the ``+1`` of both sides (D1 against M is ``src_d1 > src_m``) or adds it inside the compare (I1 against M is ``src_i1 > src_m + 1``). The query bounds ``0 <= h - k <= q_len`` are tested as ``k <= h`` and ``h - k <= q_len``, each as one compare. No incrementer, subtractor or operand select of a candidate therefore stands in front of the maxima. The incrementer, the two private ``+1`` and the query subtractors, which take the ``+1`` as a third operand, feed only the data selects behind them.

Edit-distance items use the alignment datapath with ``x = 1``, ``o1 = 0``, ``e1 = 1`` and the second gap pair off, so a gap of length L costs L and the score is the Levenshtein distance. They need nothing of their own.

PE registers
~~~~~~~~~~~~

The registers of a PE are shared between the modes as well. They fall in three banks, whose contents per mode are given below. Only the 22 control bits are reset. Every data bit is written before it is read in every mode.

.. list-table:: Registers of one PE
   :header-rows: 1
   :widths: 14 8 28 22 28

   * - bank
     - bits
     - alignment
     - edit distance
     - chaining
   * - source
     - 96
     - picked sources of M, I1, D1, I2 and D2 (5 × 16), diagonal (14), lane on, origin
     - sources of M, I1 and D1, diagonal, lane on, origin
     - the predecessor: vertex (16), ``r_end`` (16), ``q_end`` (32)
   * - lane
     - 112
     - M, I1, D1, I2, D2 (5 × 16), diagonal (14), query position of M (18)
     - M, I1, D1, diagonal, query position
     - stage 1 (35: graph chaining flag, ``dr`` 17, ``dq`` fits, low half of ``dq`` 16), stage 2 (25) and stage 4 (48)
   * - write
     - 94
     - the finished pass waiting for its scratchpad slot: 5 × 16 and the diagonal
     - M, I1, D1 and the diagonal
     - stage 3 (68) and stage 5 (26)
   * - control
     - 21
     - 15 copies of the bank owner
     - 15 copies of the bank owner
     - 15 copies of the bank owner, window predecessor valid, stage valids 1 to 5

A PE therefore holds 323 register bits. A separate chaining PE with its window entry would need 272 and a separate wavefront lane 302, 574 per PE position in all. The chaining stages need 202 data bits, which fit in the lane and write banks (206 bits). Every bank serves every mode.

Synthesis of the unit maps each PE to its 323 flops. The array then holds 15,504 PE flops and 64 flops of gamma in the small build, in a unit of 559,060 cells and 90,632 flops (``make synth``, run ``pea_small``). In the large build the array holds 62,016 PE flops and 256 of gamma, in a unit of 1,758,309 cells and 253,836 flops (run ``pea_large``). The flattened netlist does not keep the array's other cells apart from the rest of the unit. Synthesized alone, the small build's array takes 168,877 cells and 15,568 flops (run ``array_small``). The large build's array was not synthesized alone, because that run did not finish within the time limit of one run.

Chaining on the array
~~~~~~~~~~~~~~~~~~~~~

In chaining mode PE (r, p) holds the predecessor of window lane 12r + p. The predecessors form one shift chain through the array: each row shifts from PE 0 to PE 11 when its shift is asserted, PE 0 of row r takes PE 11 of row r − 1, and PE 0 of row 0 takes the anchor that the chaining control presents on ``chain_entry_pred``. The chaining control keeps the per-row registered copies of the broadcast fields, so the fan-out of the entry slot ends in a register ahead of each row's arithmetic. The stage column below gives the PE stage whose registers take a value, with 0 for the predecessor bank. The anchor fields and the candidates of one operation are presented together, and its scores leave stage 5 of every PE of the row five advances later. The chaining control folds the window scores with the history.

.. list-table:: Ports between the chaining control and the array
   :header-rows: 1
   :widths: 28 14 14 44

   * - signal
     - width
     - stage
     - use
   * - ``chain_row_advance``
     - R
     - all
     - advances every stage of the row
   * - ``chain_row_valid``
     - R
     - 1
     - an operation is presented to the row, so its stage 1 valid may be set
   * - ``chain_row_shift``
     - R
     - 0
     - shifts the window predecessors of the row by one PE
   * - ``chain_row_clear``
     - R
     - 0
     - clears the predecessor valids of the row at the start of LC
   * - ``chain_row_gamma``, ``chain_row_max_gap``
     - 16 R each
     - 2, 2
     - job parameters, one copy per row. The array registers gamma once more per row, so the stage 3 multiply reads the value the port had a cycle earlier.
   * - ``chain_row_anchor``
     - 65 R
     - 1
     - graph chaining flag, vertex, ``r_end`` and ``q_end`` of the anchor in stage 0
   * - ``chain_row_span``
     - 8 R
     - 2
     - span of that anchor
   * - ``chain_row_base``
     - 24 R
     - 4
     - graph chaining base score of that item
   * - ``chain_entry_pred``
     - 65
     - 0
     - valid and fields of the anchor that enters PE (0, 0)
   * - ``chain_gc_cand``
     - 17 × ``HSL_KGC_MAX``
     - 1
     - valid and distance of the graph chaining candidates, slot n on PE n
   * - ``chain_pe_last``
     - 1
     - 1
     - the last operation of the command that enters the PEs
   * - ``array_chain_valid``, ``array_chain_score``
     - 12 R, 26 × 12 R
     - 5
     - transition scores, slot 12r + p in PE (r, p)

The array scores the window only. Predecessors older than the window are scored by the rescan lane of the chaining control (Far store and rescan lane), whose 16 PEs are ``hsl_pea_pe`` in its direct form (``DIRECT_PRED = 1``):

* A direct PE scores the predecessor on its ``direct_valid`` and ``direct_pred`` ports, presented in the same cycle as the anchor fields. It holds no predecessor of its own, and its window entry stays empty.
* Its owner copies are constants, so synthesis removes its wavefront logic.
* The PEs of the array tie the direct ports to zero and score their window entry.

The order of the window lanes is not checked by an assertion, because a PE does not hold the anchor index. The chaining tests compare every anchor result with the model, which catches a lane out of place.

Alignment on the array
~~~~~~~~~~~~~~~~~~~~~~

In alignment mode PE p of a row holds diagonal ``12·pass − H + p`` of the current pass, with its five components. The row controller fetches the source words of a pass into three-word windows per source and loads the source bank of every PE in one cycle. A PE reads the window lane of its own diagonal for M at s−x, the lane one diagonal up for its insertion sources and the lane one diagonal down for its deletion sources. Insertion values are therefore passed to the neighbour one diagonal down and deletion values to the neighbour one diagonal up. PEs 0 and 11 take their outer neighbour from the adjacent word of the window. The compute cycle writes the lane bank. The row's extension lanes then advance the M offsets in the lane bank, and the finished pass moves to the write bank. Edit-distance items keep M, I1 and D1 only.

Sequence buffer
~~~~~~~~~~~~~~~

Each row keeps its two sequence slots in one single-port RAM of 64 words of 256 bits (``hsl_ram_1p``, one ``fakeram7_64x256`` macro). The word address is the slot, the side and the word of the feeder's write, so the feeder port is unchanged and has no ready. A slot holds the whole item, up to 2,048 bases per side, so no item is streamed.

Four extension lanes read the RAM through windows of their own. Lane j takes PEs 3j, 3j + 1 and 3j + 2 of the row, in that order. A lane window holds two consecutive 64-base chunks per side (128 bases, so 512 bits per lane), with the 5-bit index of the lower chunk (chunks 0 to 31). A compare of 16 bases at position x is served from the window when ``64c <= x <= 64c + 112`` for its lower chunk c, or when x lies in the upper chunk and the side ends before chunk c + 2. Otherwise the side misses and the lane stops. The side then asks for chunk ``floor(x/64)`` and the next one. When the new lower chunk is the old upper one, the upper chunk moves down and one chunk is read (a step). Otherwise both chunks are read (a jump), which takes one read when both lie in one word and two otherwise. Chunks past the end of a side are not read. Bases at or past the end of a side are masked before the run is formed, so a base that was never written cannot reach a result.

A diagonal is extended in compares of 16 bases. Its run ends at the first mismatch or with the compare that reaches the end of either side, so no compare is issued at a position equal to a side's length. A diagonal whose M offset is null (negative), or whose start lies at or past the end of either side, spends one extension cycle with no compare and no request. A run of r bases therefore takes ``floor(r/16) + 1`` compare cycles when it ends at a mismatch and ``max(1, ceil(r/16))`` when it ends at a side's end.

The RAM serves one access per cycle in a fixed order: the feeder's write, then the two word-0 loads of a new item, then the side requests in round-robin order (lane 0 query, lane 0 path, lane 1 query, and so on to lane 3 path). The pointer is at lane 0 query after reset and moves to the side after each granted side. A side asks in the cycle of its miss and joins the round-robin in that cycle with no precedence, and each read of a two-word jump is a request of its own. The feeder writes at most one item (32 words) into a row between two takes, so a side request is granted within 39 cycles. A read returns its word in the next cycle. Every side of the same kind (query or path) that still asks for that word takes it as well and drops its request, so lanes that cross a chunk boundary together read the word once. The compare of the return cycle takes the word directly while it is written into the window. A lane stops for the reads of both its sides and for their waits, so a miss costs one cycle per read while the port is free, and a miss never needs more reads than the rule above gives.

When a row takes an item, every pending side request is dropped and every window side becomes invalid. The row reads word 0 of both sides (bases 0 to 127) and writes each into the windows of its side at once, which makes them valid. A compare waits until both sides of its lane are valid, at most 34 cycles after the take (32 feeder writes and the two loads). The two loads take place during the directory lookup of score 0, so an item of up to 128 bases per side never misses. A request left from the item before, or from a pass that the row dropped at its end, can still be granted before the take, and its word is discarded because the load overwrites every window. After reset no window side is valid, no request is pending and the pointer is at lane 0 query. The RAM keeps its contents, and a word is used only after the feeder has written it, apart from masked bases past the end of a side.

Pass schedule
~~~~~~~~~~~~~

The specification's budget is 4 cycles between passes of one score. The M region is the limit: every pass reads three M words (at s−x, s−o1−e1 and s−o2−e2), one new word per source because the windows move by one word per pass, and writes one. A pass of score s therefore runs as a round of four bank slots, during which the previous pass is written and the next pass is fetched.

.. list-table:: Steady round of pass p
   :header-rows: 1
   :widths: 10 30 30 30

   * - cycle
     - PEs
     - scratchpad
     - extension
   * - 0
     - compute pass p into the lane bank, pass p − 1 moves to the write bank
     - read M at s−o1−e1 and the four gap words of pass p + 1
     - runs of the third diagonals of pass p − 1 land
   * - 1
     - 
     - read M at s−o2−e2 of pass p + 1
     - pass p, first diagonal of each lane
   * - 2
     - 
     - read M at s−x of pass p + 1
     - second diagonal
   * - 3
     - load the source bank of pass p + 1
     - write pass p − 1 from the write bank (all five regions)
     - third diagonal

The twelve diagonals of a pass are split over the four lanes, three each, as given under Sequence buffer. A pass after the first of its score takes 4 cycles when every diagonal ends in its first compare, no side misses and no traceback read falls in its round. In general its round takes ``max(4, 1 + L) + T`` cycles. L is the largest, over the lanes, of the lane's compare cycles plus its stop cycles, and T counts the traceback reads granted in one of the four slot cycles. A traceback read in a cycle in which the round only waits for a lane costs nothing. The start positions of a pass are in the lane bank only after its compute cycle, so the refill for a lane's first diagonal cannot begin before the first extension cycle. The last M read (at s−x) goes straight into the source bank, because its pick is a lane select with no maximum behind it. The first pass of a score still pays for the directory lookup and a three-round prologue, and is outside the budget. The row test reports passes after the first of their score.

The round follows these rules.

* Moves. The extension writes the run of a diagonal into the lane bank at the end of the cycle after its compare. A finished pass moves to the write bank in the first cycle after the last compare of all four lanes in which the write bank is empty. In that cycle the write bank takes the lane bank with the runs of that cycle added, and the lane bank takes only the compute of the next pass. A pass is never computed before the pass ahead of it has moved.
* Writes. A pass in the write bank is written in the first cycle after its move that is not used by a read of a round begun in or before the move cycle. A round that would begin after the move waits until the write is granted. The write is therefore granted at most 3 cycles after the move, plus one cycle for each cycle from the move on in which a traceback read takes the row's slot. The last two passes of a score are written without a round of their own.
* Read slots. Each read carries a registered tag of the windows it fills, and only those windows take its word. An issued slot enables only the regions whose sources have a word, and the window of a source without a word shifts in a null word in the cycle after its slot. A read slot in which no source has a word is passed over, and its windows shift their null words with the next slot of the round. The M read at s−x always takes its cycle, because its landing completes the pass. A slot with no word to read issues no request, so a traceback read in its cycle costs nothing.
* Loads. The source bank takes the next pass in the cycle its M word at s−x lands. If the bank still holds a pass that is not yet computed, it takes the next pass in the cycle after that compute, with the M word from its window. The word enters its window in both cases.
* Round start. The first slot of a round is issued in the cycle after the source bank takes the previous pass, and later only by a write that goes first or by traceback reads. The rounds of the prologue follow each other with no load between them. The first prologue round of a score is issued two cycles after the score's directory entry is written, because the source address registers are loaded in that cycle and the request is formed from them in the next.
* Item end. The write of the pass that holds the end cell ends the item. It clears the source, lane and write banks and the queued round, and the request formed in that cycle is the trailer of an alignment item (none for edit distance). No read is in flight after that write, and runs still in flight reach no PE because the row no longer asserts the extension. A row has no abort of its own, so an item of an ended tile runs to its end and ``hsl_tbk`` releases it.

A read never meets a word that is still in the write bank. Within a score every source is an older score (x, e1 and e2 are at least 1), so the reads of a round never address the pass being written. The last pass of a score is written at the earliest two cycles after its last compare, and the directory lookup of the next score starts only once that write is granted. The last pass of an item is written before the trailer, and the row raises its end only after both writes have been granted. ``hsl_pea_chk`` asserts that no prologue read is issued, no lookup runs and no end is raised while the source, lane or write bank of the row holds a pass, and that a pass in the write bank is written within the bound above. The chaining control therefore cannot take PEs whose write bank still holds a pass.

Every scratchpad request of a row comes from registers. The round's slot counter and the source addresses are set one cycle ahead, so ``pea_spad_req``, ``pea_spad_en``, ``pea_spad_addr`` and ``pea_spad_we`` leave the array through flops, and the grant is seen in the cycle of the request.

Mode switch
~~~~~~~~~~~

Each row has a mode register that sets the operand selects of its PEs. The array has one owner, either the chaining control or the rows.

* The chaining control takes the array with its LC or GC command. ``pea_seq_cmd_ready`` is asserted only in a cycle in which no row is busy and no row takes an item, and every row's mode becomes chaining with the command. While the chaining control owns the array, ``pea_seq_item_ready`` is low on every row.
* The chaining control marks the last operation of its command that enters the PEs (``chain_pe_last``), which is the issue of the last anchor or graph chaining item. Two cycles later the owner returns to the rows, and a row may take an item in the third cycle, so a row takes its first item at the earliest 3 cycles after the last chaining issue. A row's mode follows the item it takes (alignment or edit distance).
* A row's first write of a PE bank (the source-bank load that ends its first prologue) comes at least seven cycles after it takes an item, and the last chaining operation has left the PEs seven cycles after its issue unless the pipeline is held. The source bank is also the window bank of stage 0, so when the chaining pipeline is held, the row waits with its first source-bank load until no stage of its PEs holds a chaining operation. ``hsl_pea_chk`` asserts that no PE bank is written by its row while a stage of that PE holds a chaining operation.

The switch from rows to chaining cannot overlap, because a busy row holds its PEs. ``hsl_seq`` issues LC and GC only after the edit-distance and alignment operations before them are done, so the rows are idle in normal operation and the command is accepted in its first cycle. After an abort the command waits for the rows to end. Those cycles are data-dependency stalls of the switch. The array's 3-cycle rule is therefore measured from the last chaining issue to the first item taken, and from the cycle the last busy row ends to the acceptance of the chaining command (at most 3 cycles each). The mode-switch test ``pea_mode`` measures both on the array.

Linear chaining and the range query
-----------------------------------

``hsl_pea`` streams the anchors of a tile from the anchor half (two per word on port 2), one anchor per cycle into a pipeline of ``FINAL + 1`` stages. The window is scored by the array: every PE slot holds one of the last W anchors and scores it against the incoming anchor in the five-stage arithmetic. Window predecessors up to ``NEAR`` places back are folded into the anchor's best one per stage as their own scores become final, and farther window predecessors meet in a maximum tree. The chaining control registers the stage 5 scores of these far lanes before it adds them to the history, so every leaf sum starts from a register of its own unit. The raw leaf sum is registered once more before its clamp to the score maximum and its sign test. The tree's winner is delayed two stages less for these two registers, so it still meets the fold in the last stage and the rescan decision and its stall bound do not change. The anchor's final score, predecessor and chain state leave the last stage, go to ``hsl_flt`` and update ``hsl_rmq`` and the far store.

Range bound. For each anchor ``hsl_pea`` sends ``hsl_rmq`` a query with its index and the index of the first anchor of its vertex. ``hsl_rmq`` is a segment tree over the last 1,024 anchors whose nodes hold the maxima of the three keys of the algorithm specification (``a``, ``b`` and ``c``, each maximized on its own). It answers after ``HSL_RMQ_LATENCY`` cycles with whether the far range is empty and, if not, the three maxima. It holds no anchor state. The bound lane forms the three sums and their minimum ``B_i`` in two stages. The window W = 12R must cover the chaining latency plus the tree's update and query latency, so that every anchor of the far range is final when the query issues. An anchor's update leaves ``hsl_pea`` from registers two cycles after stage ``FINAL``, because the unit registers the keys after their subtraction and clamp, and the tree shows it to queries one cycle later. The newest anchor of a far range entered W + 1 cycles before the query, so W must be at least ``FINAL + 2`` = 24, which leaves 24 cycles in the small build. A bound checker asserts this margin. Answers wait in a 16-entry FIFO of the bound lane while the pipeline stalls, because the tree keeps its fixed latency.

Rescan decision. In the stage before the last, the bound is compared with ``w'_i`` of the algorithm specification: with the start score and the folded predecessors through ``i-2``, by a second compare of the fold's own three-input sum, and with the far window. A far reach bit is carried from stage 2. It holds when the anchor that has just left the window lies on the anchor's vertex within the gap in ``r_end``. When the bound is larger, the far range is not empty and the reach bit is set, the stall signal is set in the cycle the anchor enters the last stage. It is an AND of flops, so it can hold the entry slot and every copy of the pipeline enable in that cycle. The anchor then completes its window result ``w_i`` and the whole pipeline waits, so nothing reads ``f(i)`` before the rescan has decided it. The drain at the end of a tile counts advances and waits in the same way. Graph chaining items never start a rescan.

Far store and rescan lane (``hsl_pea_chain_rescan``). Every final anchor writes ``r_end``, ``q_end`` and ``f`` into one of 16 lane memories (lane ``j mod 16``, row ``(j mod 1024) >> 4``, 64 rows of 72 bits each) and its chain state into a 1,024-entry state table. The summaries of each of the 64 rows (three key maxima and the ``r_end`` and ``q_end`` extents) are kept in flops, restarted by each write to lane 0 and widened by the others. Each group of eight rows takes its own registered copy of the write, so that no write field fans out to all 64 rows. A rescan takes these steps, counted from the cycle ``c`` in which the stall is set:

1. cycle ``c``: the anchor's index, far range ends, ``r_end``, ``q_end``, span and the offsets of the three sums are captured,
2. cycle ``c+1``: every row's summaries are tested against the window result ``w_i`` (each sum as one three-input compare) and a 64-bit row mask is kept, with the split row of the algorithm specification added,
3. cycle ``c+2``: the lowest row of the mask is picked, or the rescan ends if the mask is empty,
4. from cycle ``c+3``: one row of the mask is read per cycle from all 16 lane memories, lowest row first, and its 16 predecessors are scored by the lane's 16 direct PEs, each taking its predecessor from its direct port, with indices outside the far range masked,
5. each row's sums ``sat(f + s)`` meet in a four-level tree keyed by score and then index, and a running best is kept,
6. 12 cycles after the last read, the far best replaces the anchor's result if its score exceeds ``w_i``, with the chain state read from the state table in the next cycle.

Each row is picked in the cycle before its read, the first from the mask of step 2 and each later one from the rows not yet read. The first pick and the empty test have a cycle of their own, because behind the row test in the same cycle they missed the clock by 104 ps and 101 ps (``make synth``, run ``pea_small``). Every lane memory has its own registered copy of the row and of the walk's read enable, because one address net to all the register-file macros of the store does not meet the clock. Outside a rescan the copies hold the row of the next probe, which is known one cycle ahead from the count of anchors entered.

The stall clears one cycle before the result is written, so the next anchor enters in that cycle and reads the new score one cycle later. With an empty mask the stall clears at the end of cycle ``c+2``.

Longest rescan stall. An anchor's rescan holds the anchor stream (``hold`` of the chaining control, the start cycle ``c`` and every cycle of the stall) for 3 cycles with an empty mask and for ``15 + n`` cycles when n rows are read, from ``c`` to ``c + 14 + n``. The far range of anchor i holds at most ``1024 - W`` anchors, so it touches at most ``(1024 - W)/16 + 1`` rows of the far store, the split row included: n is at most 53 in the large build (W = 192) and 62 in the small (W = 48). No anchor therefore stalls more than 68 cycles (large) or 77 cycles (small) for its rescan, and an anchor is rescanned at most once. ``hsl_pea_chain_chk`` asserts the bound from the build's W on every rescan (``a_rescan_stall_max``), and ``pea_chain_small`` and ``pea_chain_large`` run it. The order in which rows are read does not matter, because the tie order comes from the index alone. The lane has its own 16 PEs beside the array. During a rescan the array's PE stages still hold the window scores of the anchors that wait behind the stalled one, so they cannot take the far predecessors as well. The far store delivers 16 predecessors per cycle, which the lane matches.

Anchor results to the filter. Each anchor result carries the anchor's vertex, ``r_end`` and ``q_end`` along with its index, score and predecessor (``HSL_ARES_*``). ``hsl_flt`` writes the link records from these fields and checks the anchor order (vertex, then ``r_end``, then ``q_end``, nondescending) on consecutive results, so it does not read the anchor half. Port 2 is then the only reader of the anchor half during LC.

Path finder
-----------

``hsl_gpf`` takes the kept chains of a tile in order from the chain table in the IR half, forms pairs with the K_gc previous chains, runs one shortest-k search per pair over the active topology half (or takes the listed paths of a bubble), writes path records into the tile's IR half and emits one pair result per pair. ``seq_gpf_swap`` invalidates the arc cache.

Chain intake. Linear chaining never waits for the path finder. ``hsl_flt`` writes every kept chain into the chain table (one word per chain, chain n at ``chain_base + n``) and tells the path finder how far the table is written:

.. list-table:: Chain table signals from ``hsl_flt`` to ``hsl_gpf``
   :header-rows: 1
   :widths: 28 8 64

   * - signal
     - width
     - meaning
   * - ``flt_gpf_chain_count``
     - 13
     - number of chain words of the tile whose write to the chain table has been granted on port 6. A word counts from the cycle after its grant, so a read of it granted in that cycle or later returns it.
   * - ``flt_gpf_chain_closed``
     - 1
     - the count is final: the last chain of the array's stream (``pea_flt_lc_last``) has been taken and every kept chain's write has been granted.
   * - ``flt_gpf_overflow``
     - 1
     - a chain or a pair result of the tile found no room in the lower half (IR overflow in ``hsl_flt``).

The three signals hold from the cycle after ``hsl_flt`` accepts LC (count 0, closed and overflow low) until it accepts the next LC, so they stay valid after the filter's own LC done while the path finder still works. ``hsl_seq`` offers LC to the three units together and only after all three have answered the tile before, so the filter and the path finder accept it in the same cycle, and the path finder looks at the signals only after its two bin header reads, at least six cycles later.

The path finder reads chain n through port 3 once ``n < flt_gpf_chain_count`` and keeps its own copy of the fields it needs: those of chain b (vertex, ``q_start``, ``r_start``, ``q_end``, ``r_end``) and those of the K_gc chains before it (index, vertex, ``q_end``, ``r_end``). Chain n is the last one of the tile when the count is n + 1 and closed is high, and the tile has no kept chain when the count is 0 and closed is high. The pair result carries the query end of chain a and the query start of chain b from this copy, so ``hsl_flt`` forms the pair word without a copy of its own and the path finder may lag any number of chains behind the chain stream. The path finder takes the next chain only once the pairs of the one before are answered, so its lag grows while its searches are slower than the anchor stream and shrinks when they are faster. The chain table holds every chain the path finder has not yet taken, so nothing is lost.

Pace of the anchor stream. Within LC the anchor stream of ``hsl_pea`` stalls only

* for a rescan (at most 68 cycles per anchor in the large build and 77 in the small, section Linear chaining and the range query),
* for the first anchor word of the tile, which arrives ``HSL_GLB_RD_LAT`` + 2 cycles after LC is taken, and for a wait of port 2 on the anchor bank that outlasts the anchor queue. The queue holds ``HSL_GLB_RD_LAT`` + 7 words, the words in flight, six grants of waiting and the word being unpacked, so a wait within the six-grant bound never stalls a running stream,
* for a chain whose chain-table word cannot be taken, because the two-entry write queue of that table in ``hsl_flt`` waits for a grant of port 6. Anchor results are never held, and the list walk's queue takes every kept chain (section Alignment items).

``flt_pea_chain_ready`` therefore depends only on the filter's chain write queue, and no signal of the path finder or the list walk reaches the anchor stream.

Performance counters
--------------------

Events go to ``hsl_prf`` as single-cycle pulses or levels. ``hsl_cmd`` reads counter n by placing n on ``cmd_prf_index``. ``prf_cmd_value`` is valid the next cycle.

The stall bits of counters 40 to 45 come from ``hsl_seq`` (``seq_prf_stall``), except for three events that other units see. The scratchpad reports the ring wait of counter 41 on ``spad_prf_ring_wait``, the global buffer its ungranted requests on ``glb_prf_conflict`` and ``hsl_cmd`` a full completion ring on ``cmd_prf_cq_full``. ``hsl_prf`` ORs each of them into its bit of the stall vector before the event register, and ``hsl_seq`` holds the ring wait and completion ring bits at 0.

The mode-switch stall bit of ``hsl_seq`` is high in every drained cycle of the array with work in flight and no request, also between two issues in the same mode. ``hsl_seq`` therefore also reports each array issue and its mode (``seq_prf_issue`` and ``seq_prf_issue_mode``). ``hsl_prf`` sums the bit over the cycles since the last issue and adds the sum to counter 44 at the next issue only when the mode has changed. The bit itself is left as it is, because the mode-switch figure of the sequencer's test takes the stall cycles of each gap from it.

IR half layout
--------------

A tile's IR half is split in two. ``hsl_gpf`` writes path records into the upper half, from ``IR_BASE + IR_WORDS/2`` up to the end. ``hsl_flt`` owns the lower half, which holds the tables below in this order. Addresses are word addresses of 32 B words.

.. list-table::
   :header-rows: 1

   * - region
     - place
     - contents
   * - link area
     - from ``IR_BASE``, ``ceil(T/4)`` words
     - nothing (the links are held in the filter's link RAM)
   * - chain table
     - from the end of the links, one word per kept chain, upward
     - the local chain (``HSL_CHAIN_*``) and, after GC, its graph chaining result
   * - pair list
     - from the top of the lower half, one word per pair, downward
     - pair results in arrival order, then the selected bridge
   * - record area
     - from the end of the chain table, upward
     - two header words, then the path entries and the CIGAR runs, 8 per word

The chain table and the pair list grow toward each other, and a chain or pair that finds no room ends the tile with IR_OVERFLOW. A chain is kept only when ``chain_base + chains + 1 <= top - pairs`` and a pair word is written only under the same test, where ``top`` is ``IR_BASE + IR_WORDS/2``, ``chains`` counts the kept chains and ``pairs`` the pair words written. A chain kept in a cycle counts against a pair result taken in the same cycle, so the two never get one word, and the pair result then finds no room. A tile that keeps no chain makes no test, so its link area alone never overflows the half, even when it reaches past ``top`` (the capacity bound keeps it within the IR half). Both tables only grow, so whether a tile overflows depends only on its number of kept chains and pairs, not on how far the path finder lags. Its lag decides only which of the two finds no room first: while the path finder lags, the chain table can fill the lower half and a later pair result then overflows. EDIT reads the pair words, so ``hsl_flt`` starts its EDIT reads only when every pair result it has taken has its word write granted and no pair result is on offer. The path finder answers LC once its last pair result is handed over, which can be before that pair's word is written. The pair list is no longer needed after GC, so the record area reuses its space. Field positions of the link, chain and pair words are in ``rtl/flt/hsl_flt_ir.vh``.

IR overflow in the lower half during LC:

* After the first chain or pair that found no room, no later chain or pair fits either, because both tests compare the same sum. ``hsl_flt`` keeps no further chain and writes no further pair word, but takes the rest of the array's chain stream to its end, so linear chaining ends normally. ``flt_gpf_chain_closed`` rises at the end of the stream as for any tile.
* ``flt_gpf_overflow`` rises with the first chain or pair that found no room. The pair in work finishes as usual, and from the next pair on the path finder treats the tile as after a path record overflow of its own (path finder specification, Path records): it answers every later pair at once with every path field zero, and still reads each chain already in the table so that it answers its pairs (two cycles per chain and two per pair, plus port waits). The pair results are dropped by ``hsl_flt``, and the tile gets a header-only record with status IR_OVERFLOW.
* The path finder is done once ``flt_gpf_chain_closed`` is high and the pairs of every counted chain are answered. A chain that was not kept is never counted, so the path finder finishes on the chains before it.
* An abort does not reach ``hsl_pea``, ``hsl_flt`` or ``hsl_gpf``. ``hsl_seq`` waits for all three LC answers, so LC of an aborted tile ends when the path finder has answered the pairs of every chain in the table.

Record area. After GC, ``hsl_flt`` assembles the tile's record in the lower half from ``area_base``, the word just past the chain table (``chain_base + chains``), up to ``top``: two header words, then the body, which is the path entries and then the CIGAR runs, eight 4 B entries per word, with the runs starting in the word of the last path entry. A record with P path entries and C runs needs ``2 + ceil((P + C)/8)`` words. When ``area_base + 2 + ceil((P + C)/8) > top``, the record area is full:

* every body word at or above ``top`` is dropped and never written, so the upper half (the path records) is untouched while the alignment runs,
* the alignment runs to its end as for any tile, and its items, runs and penalties are taken as usual,
* at WRITEBACK the record is header-only: status IR_OVERFLOW, error code IR_OVERFLOW (0x21), class COMPUTE, zero path and CIGAR counts and the other fields as for every header-only record (interface specification, Result record). The two header words are assembled at ``IR_BASE``, and only the 64 B header is written to memory,
* IR_OVERFLOW takes precedence over TRUNCATED, so the record capacity plays no part, and BAD_ANCHORS takes precedence over IR_OVERFLOW, as in the tile check order.

A record that exactly reaches ``top`` (its last body word at ``top - 1``) fits. A mapped record has at least one path entry and one run, so the test also covers the two header words, which lie below ``top`` whenever the body fits. A record with no body (an unmapped tile, which kept no chain, and every header-only record) is assembled at ``IR_BASE`` over the link area and never fills the record area. Its header words therefore stay in the tile's own IR half even when the link area reaches past ``top``.

The link area keeps its ``ceil(T/4)`` words (8 B per anchor), so the chain table starts where it did and the capacity rule of the interface specification is unchanged, but nothing is written there. The links are held in the filter's link RAM (section Alignment items). A link holds the predecessor (valid bit and index) and the anchor's own ``r_end`` and ``q_end``, which the filter takes from the anchor results, because the anchor half is released when the array finishes chaining. The score is not kept. The start of a chain comes from its chain record, so the span is not needed either. Links are never changed after LC writes them.

The sender of GC reads the chain words and the pair words in order as two streams on one client, back to back and ahead of their use, with ``HSL_GLB_RD_LAT`` credits each, and takes a queued word in one cycle. A chain word is read before its item is sent and its result is written after that, so no read ahead meets a result write. Each graph chaining result is taken into a two-entry buffer and written into its chain word from there, so the array's result ready never waits for a grant of port 6. GC ends once the buffer is empty.

The best chain and the second-best score are kept as the graph chaining results arrive in chain order, so the chain table is never scanned. For each chain b the filter forms ``off(b)``, the largest g among chains up to b that are not on b's own graph chain:

* without a predecessor, ``off(b)`` is the largest g of all earlier chains,
* with ``a = gpred(b)``, ``off(b) = max(off(a), g of the chains between a and b)``.

Because a is at most K_gc chains back, the filter holds ``off`` and a running maximum of g for the last K_gc chains only (eight registers each). When a chain becomes the best, its ``off`` is kept and the largest g after it starts again. At the end of GC the second-best score is the larger of the two, which is the largest g among chains not on the best chain's list. When both are empty the record gets NO_SECOND.

The chain word also carries, from GC onward, the graph chaining score, the predecessor slot, the bridge record address and distance of the winning pair, a successor slot and an on-best bit, both written while the best chain's back pointers are walked.

Edit-distance items name their pair by the item ID (the pair's place in the pair list) and their path by the pair field, which holds the index of the item's entry in the filter's path table (Edit-distance items). The bridge is selected in the filter's pair table as results arrive and written into the pair word after the pair's last result (Edit-distance items).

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

Traceback has one walker per four rows, so the large build has four walkers and the small build one. Every walker reads every row. Rows finish out of order, so each row has its own end stream (``pea_tbk_end_valid[r]``) into a four-entry queue in ``hsl_tbk``. A row's ends arrive in item order, so the head of a row's queue is its oldest untraced end. The dispatcher looks only at the heads and hands one end per cycle to the lowest free walker. A head may go when all of these hold:

* no walker holds an item of its row, from the dispatch of that item to the cycle in which the walker frees its words (so walkers never meet on a row, and a row's items are walked and freed in ring order),
* it is the lowest item not yet walked, or at least two walkers are free,
* its ID is less than 128 above the lowest item not yet walked.

Among the heads that may go, the lowest item not yet walked goes first, and otherwise the lowest row. A row's end therefore waits only while every walker is busy, while another walker walks an item of the same row, or, for any other end, while a single walker is free. That last walker is kept for the lowest item not yet walked, because the merger can need it next while every other walker holds a later item that waits for room in the store.

The dispatcher keeps a window of 128 dispatch flags, indexed by the low 7 bits of the item ID, that starts at the lowest item not yet walked (``L``, 0 at ALIGN). A dispatch sets the flag of its item. While the flag of ``L`` is set, it is cleared and ``L`` moves on by one, one item per cycle. ``L`` can therefore lag for a few cycles behind a run of dispatched items. While it lags, no head matches it, which only delays later items. The third rule keeps every dispatched item inside the window.

A row whose end is queued takes its next item at once, and a row whose queue is full waits in its end state. The merger takes the items in item order from the walked-run store or from the walker that holds them (see Walked-run store).

``hsl_tbk`` keeps its own copy of each row's ring tail, which is where the next item of that row starts, and hands it to the walker with the end. The copy moves on by the item's word count when the walker frees the item, which is before the next end of that row can be dispatched.

Walk
~~~~

The walker reads the trailer, then the M word of the end cell, and then takes one step per component change:

* At an M cell with value h it reads M at s−x (through the link) and the four gap words of score s that exist. The largest candidate not above h is the value before extension (h0), and ``h − h0`` matches are pushed. A mismatch source pushes one X. A candidate that is past the matrix edge is larger than h, so this rule matches the row's bound check.
* At an I cell it reads the same component at s−e and M at s−o−e on diagonal k+1 and follows the one that equals h, extension first. A D cell uses diagonal k−1 and h−1. Each step pushes one I or D.
* The M cell with the score-0 flag pushes its value as the final match run.

An M step takes 12 or 13 cycles and a gap step 8. The walker registers each request before it leaves, and the read returns ``HSL_SPAD_TBK_LAT`` cycles later (Row bank port), so its data arrives five cycles after the walker forms the address and is compared in the cycle after that. The reads of one step do not depend on each other and are issued one per cycle, so a step pays the latency once. The candidates of an M step are folded into a running maximum as their words come back. The pick that ends a step also starts the next one, and at the origin cell the walk ends without a read. The end cell is read in the cycle the trailer returns, so an item takes 12 cycles from its take to its first step.

Each walker pushes runs onto its own stack. The newest run stays in a register, so a gap built one base at a time uses one entry, and the run before it waits in a second register until a third run pushes both into a stack word of two runs. The stack has 128 words, enough for the 255 runs of the longest item (128 scores, at most two runs each). The walker frees the item's words as soon as the walk ends. The stack then hands the item out as entries of two runs, one entry per cycle, newest first, so the runs leave in forward order. An entry goes to the walked-run store, or straight to the merger when the item is the one the merger expects. The walker takes its next item once the stack is empty. Two runs of one entry never have the same operation.

Walked-run store
~~~~~~~~~~~~~~~~

A walker that finishes an item ahead of the merger writes the item's entries into the walked-run store (``hsl_tbk_store``) and takes its next end at once. The store is the same in every build with two or more walkers. A lone walker is only ever given the lowest item not yet walked (Item order), which is the item the merger expects, so it never writes a store. The small build therefore has none, and its merger takes every item from the walker.

.. list-table:: Walked-run store
   :header-rows: 1

   * - part
     - size
     - contents
   * - entry RAM (``hsl_ram_1r1w``)
     - 256 × 49 bits
     - one entry of the stack (two runs and the end mark) per word, in 64 pages of four words
   * - item directory (flops)
     - 64 slots
     - valid, item ID, entries written, end written, first page
   * - item RAM (``hsl_ram_1r1w``)
     - 64 × 50 bits
     - the item penalty (``HSL_IPEN``) and the last-item flag, by slot
   * - page links (flops)
     - 64 × 6 bits
     - the page that follows each page of an item

We sized the store from the pile-up behind the slowest item of a tile in ``perf_rows_large`` (``make test TEST_FILTER='perf_rows_large$'``, peak reported by ``hsl_tbk_store_state_chk``). In its two tiles 29 and 67 later items end before the slowest item, and they filled all 64 slots with 73 entries. A trial store of 128 slots and 128 pages of two entries held up to 125 items and 147 entries, and it did not shorten alignment mode, whose pace is then set by the item intake (Known issues, Missed targets). Most items have one or two entries, so a page of four entries holds nearly every item whole, and slots and pages run out together.

Writing
  One walker at a time owns the write port, from the first entry of its item to the end entry. An item's first entry needs a free slot and a free page, and an entry that starts a new page needs a free page. The owner waits while none is free. The owner changes only between items, and among walkers that wait, the lowest walker takes the port. A walker never writes the item the merger expects. If the owner's item becomes the one the merger expects, it stops at once and gives up the port, and its remaining entries go straight to the merger.

Reading
  The store reads its items in item order, one entry per cycle, from the first page and through the page links, into a three-entry queue, as long as the queue has room for every read in flight. The queue carries each entry's item ID, penalty and last flag, which are read from the item RAM with the item's first entry, so a slot freed at the item's last read can be written again at once. The reader runs ahead of the merger over items whose end entry is written. It reads an item whose end is not yet written only once the merger expects it, because its walker then stops writing it, so the count of entries is final. A page is freed when the last of its entries is read, and the slot when the last entry written is read. When the merger takes an item's end from its walker, the reader moves past that item in the same cycle, so it is never behind the merger. A stored item whose end is written therefore reaches the merger right behind the item before it. An item that is read only once it is expected reaches the merger three cycles after the merger took the end entry of the item before.

Merger input
  The merger takes the item it expects from the store while the store holds any entry of it (a directory hit, an entry in the queue or a read in flight). Otherwise it takes it from the walker that holds it. An item that became the expected one while it was being written therefore comes first from the store and then from its walker, in order.

The merger takes one entry per cycle. Only the first run of an entry can join the run held from the item before. The merger joins runs of one operation across item boundaries, holds the last run until the next item shows whether it continues, and sends up to two runs per transfer to ``hsl_flt``. The run that ends the last item carries ``TILE_END`` and always leaves alone. The item penalty (``HSL_IPEN``) is the end score, sent once per item in item order when the merger takes the item's end entry.

Two rules keep a full store from deadlocking, and both are needed:

* One walker is kept for the lowest item not yet walked (Item order). Without it, every walker can hold a later item that waits for room while the merger's item ends with no walker free.
* The merger takes its next item straight from the walker that holds it when the store holds none of it. Without it, the merger's next item can sit in a walker that waits for room that only the merger frees.

With both, the merger always progresses. The item it expects (``N``) is in one of three places. If the store holds entries of ``N``, the store reads them, because reading needs no room. If a walker holds ``N`` and the store holds none of it, the merger takes it from the walker. Otherwise ``N`` is not yet walked, so it is ``L``. At most W − 1 walkers hold items that were not ``L`` when they were dispatched, because such an item takes a walker only while two are free, and every item dispatched as ``L`` is below ``N`` and already merged. A walker is therefore free for ``N``. Its row's earlier items are merged, so their words are freed and ``N`` is at the head of its row's queue once it ends, within the window.

The item that the merger expects is the ID of the item it takes or waits for (0 at ALIGN). The store changes only when runs are merged, not the order of walks within a row, so a row's items are still walked and freed in ring order and a row's ring never waits on words that a later item holds. Whether the walkers keep up with R rows at 75% utilization, as the traceback budget of the algorithm specification asks, is measured by the traceback wait of ``perf_rows``.

Overflow and release
~~~~~~~~~~~~~~~~~~~~

An overflowed item gives one I run of its query length and one D run of its path length (zero-length runs are left out) and the penalty ``gap(q_len) + gap(p_len)``. Its words, if any, are freed like those of any other item. Items and alignment ends carry both lengths in 20 bits (``HSL_ITEM_LEN_W``), and the penalty field has 32 bits, so neither the runs nor the penalty are ever cut.

A row never computes an item with a side over 2,048 bases. Such an item ends at intake, so the row keeps only the low 12 bits of each length (``HSL_ITEM_ROW_LEN_W``) for its lanes and bounds, and holds the whole lengths in two registers that feed only its end. For the same reason a run stack word keeps 12 bits of each run length. The two runs of an overflowed item stay in the stack's top and half registers and never reach a stack word, so they keep their full length.

RELEASE can arrive while ALIGN is still open. An abort or an IR_OVERFLOW during alignment reaches traceback the same way. Traceback then drops every run and penalty still in flight, empties every stack and drops every item of the walked-run store. The store clears its directory, frees every page and empties its queue in the cycle RELEASE is taken, and takes no write until the next ALIGN, which clears it again, so no run of the ended tile reaches the next tile's merge. The dispatcher hands every queued end to a free walker in any order, which frees it without a walk. The rule that no two walkers hold items of one row still holds, so a row's items are freed in ring order. The rule of the lowest item not yet walked and the window do not apply, because nothing is merged. It answers RELEASE once no row is busy, every end queue is empty and every walker is idle. The next ALIGN starts again at item 0.

A tile that is aborted during alignment is released in three steps by ``hsl_seq``, so that no item of the tile is left behind:

1. RELEASE goes to ``hsl_flt``, which is taken while its ALIGN runs. The filter makes no further item, waits until its item pipeline and item buffer have handed every item to the scheduler and its reads in flight have returned, answers ALIGN and then RELEASE, and drops runs and penalties until the next ALIGN.
2. ``hsl_seq`` waits until its scheduler holds no item, so that every item of the tile is on a row.
3. RELEASE goes to ``hsl_tbk``, which frees the items as the rows end them.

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
     - W per field
     - one read per cycle per walker to any row and any region, one free per item
   * - ``tbk_flt_run``
     - 2 × ``HSL_CRUN_W``
     - up to two CIGAR runs per transfer to ``hsl_flt``, the first in the low half. A second run of length 0 is absent.
   * - ``tbk_flt_pen``
     - ``HSL_IPEN_W``
     - item penalties to ``hsl_flt``

W is the number of walkers. ``hsl_flt`` adds both runs of a transfer to its record word in one cycle, and a run that finds the word full opens the next one. The unit test reports the walkers' busy share, the cycles in which several walkers work at once, the transfers that carried two runs, the row-cycles spent waiting on a full end queue, the cycles in which two or more rows hand over an end, the items taken ahead of the merger and the most items and entries held in the walked-run store (``tbk_large_s1`` for four walkers). It fails if the ends of two rows never wait at once or, with several walkers, if no item is taken ahead of the merger.

Row bank port
~~~~~~~~~~~~~

The scratchpad is built as one slice per row (``hsl_spad_slice``), which holds the row's five region banks, its ring and its overflow detection and is placed beside the row's controller. Each row drives its five region banks in the same cycle (``pea_spad_en``, one address and one write word per bank) and keeps one-cycle access, so the pass round is unchanged. Each walker has its own read port and reaches every row through a registered network, because the walkers sit away from the rows:

.. list-table:: Stages of one traceback read issued in cycle t
   :header-rows: 1

   * - cycle
     - stage
   * - t
     - the walker's request, registered at the row's slice
   * - t+1
     - the registered request takes all five banks of the row, and the row's own request of that cycle gets no grant
   * - t+2
     - the read word is registered in the slice
   * - t+3
     - the word crosses to the walker through the row select and is registered at the walker
   * - t+4
     - ``spad_tbk_rvalid`` and ``spad_tbk_rdata`` at the walker (``HSL_SPAD_TBK_LAT``)

A walker may issue one read every cycle, and its reads return in issue order. A free takes the same first stage and reaches the ring in cycle t+1, so every read a walker issued before its free has taken the banks before the freed words can be allocated again. A row whose request meets a traceback read sees ``spad_pea_gnt`` low in that cycle, holds the request unchanged and repeats it in the next cycle, so its round slips by one cycle, as it did when traceback reads took one cycle. A walker counts its reads in flight and is idle only when none are left. At RELEASE it drops the words of reads issued for the walk it abandons before it reads the trailer of the next end, because a free without a walk takes the item's word count from that trailer. The dispatch rule keeps two walkers off one row, so a slice sees at most one traceback read per cycle and needs no arbiter between walkers. The scratchpad's checker asserts that no two walker requests or frees name the same row in one cycle. A prologue round reads M at s−o1−e1 and the four gap banks in its first slot, M at s−o2−e2 in the second and M at s−x in the third, and skips slots whose source is out of range. A pass writes all five banks in one cycle. The steady round of a score is given under Pass schedule.
