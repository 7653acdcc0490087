Interface specification
=======================

Hamsterley-S2G maps long reads onto one bin of a pangenome graph at a time. The host seeds each read, partitions the graph into bins offline and submits jobs through a ring in memory. A job names one bin image and a table of tiles, where a tile is the anchor set of one read (or of one slice of a long read) on that bin. For every tile the block runs linear chaining, graph chaining with a shortest-k path search, filtering and bridging, and dual gap-affine wavefront alignment, and writes one result record with the graph path, score, mapping quality and CIGAR. The algorithms are specified in the algorithm specification (``algorithms.rst``). This document covers what is seen at the ports, in the registers and in memory.

Ports
-----

The block has one clock and one reset. Both AXI ports run on ``clk``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 575 MHz
   * - ``rst_n``
     - in
     - 1
     - reset, active low, asserted asynchronously, released through a two-flop synchronizer
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - slave
     - 12-bit address, 32-bit data
     - AXI4-Lite register port (all five channels, ``awprot`` and ``arprot`` ignored)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - master
     - 40-bit address, 256-bit data, 4-bit ID
     - AXI4 memory port
   * - ``irq``
     - out
     - 1
     - level interrupt, active high

The two builds differ only in parameters of ``hsl_top`` (``ROWS`` and ``GLB_ROW_W``), wrapped as ``hsl_top_large`` and ``hsl_top_small``.

.. list-table::
   :header-rows: 1

   * - build
     - PE rows
     - global buffer
     - scratchpad
     - chaining window W
   * - large
     - 16
     - 1 MiB, 32 banks of 32 KiB
     - 320 KiB
     - 192
   * - small
     - 4
     - 256 KiB, 32 banks of 8 KiB
     - 80 KiB
     - 48

Memory port
-----------

The master issues INCR bursts of 32 B beats (``arsize`` and ``awsize`` 5) of at most eight beats. No burst crosses a 4 KB boundary. At most 16 reads and 8 writes are outstanding. Read IDs are reused only after the last beat of their burst. Responses with different IDs may return in any order and may interleave beat by beat. Every address the block issues is 32 B aligned, and every write beat has all 32 strobes set. ``arcache`` and ``awcache`` are 4'b0011 and ``arprot`` and ``awprot`` are 0.

The block never depends on the memory's latency for correctness. A SLVERR or DECERR response is charged to the job whose request got it (see `Errors`_).

Reset
-----

While ``rst_n`` is low, and until the synchronized reset is released, every valid and ready output of both AXI ports is low and ``irq`` is low. The synchronized reset is released at the second rising edge of ``clk`` at which ``rst_n`` is high. Counting that edge as edge 2, the register port can complete its first handshake (``arready`` or ``awready`` and ``wready`` high) at edge 3, so a register access issued in the first cycle after the synchronized reset ends is accepted at once. The memory port issues nothing until a job is submitted.

Reset clears every register to its reset value, empties every ring pointer, job slot, queue and tag (including the topology halves' tags), and discards every transfer in flight. AXI transactions that were open at the reset are not completed by the block, so the memory system must be reset with it.

Registers
---------

All registers are 32 bits. One read and one write are served at a time. A read returns R three cycles after its AR handshake, and a write returns B two cycles after both its AW and W handshakes. Unmapped addresses read as 0 and writes to them are ignored, with an OKAY response. Writes to read-only registers are ignored with OKAY. Write strobes are honoured per byte on read-write registers. Registers not listed as write-one-to-clear or doorbells take the written value. Bits outside the listed fields read as 0 and ignore writes. SQ_SIZE and CQ_SIZE read back the value written to [3:0], and a value outside 1 to 12 is used as 12.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x48534C01
     - block identifier and version
   * - 0x004
     - BUILD
     - RO
     - build
     - [7:0] PE rows, [15:8] log2 words per buffer bank, [23:16] buffer banks (32)
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE: fetching from the submission ring is allowed
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] BUSY: a job is held or a fetch is in flight, [1] FATAL, [2] CQ_FULL
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] COMPLETION, [1] FATAL (not cleared by writing)
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [0] COMPLETION, [1] FATAL
   * - 0x018
     - FATAL
     - RO
     - 0
     - [7:0] fatal code
   * - 0x020
     - SQ_BASE_LO
     - RW
     - 0
     - submission ring address [31:6], bits [5:0] read as 0
   * - 0x024
     - SQ_BASE_HI
     - RW
     - 0
     - submission ring address [39:32] in [7:0]
   * - 0x028
     - SQ_SIZE
     - RW
     - 1
     - [3:0] log2 of the entry count, 1 to 12
   * - 0x02C
     - SQ_TAIL
     - RW
     - 0
     - [11:0] doorbell: index of the entry after the last submitted one
   * - 0x030
     - SQ_HEAD
     - RO
     - 0
     - [11:0] index of the next entry to fetch
   * - 0x040
     - CQ_BASE_LO
     - RW
     - 0
     - completion ring address [31:5], bits [4:0] read as 0
   * - 0x044
     - CQ_BASE_HI
     - RW
     - 0
     - completion ring address [39:32] in [7:0]
   * - 0x048
     - CQ_SIZE
     - RW
     - 1
     - [3:0] log2 of the entry count, 1 to 12
   * - 0x04C
     - CQ_HEAD
     - RW
     - 0
     - [11:0] doorbell: index of the next entry the host will read
   * - 0x050
     - CQ_TAIL
     - RO
     - 0
     - [11:0] index of the next entry the block will write
   * - 0x060
     - ABORT
     - WO
     - \-
     - [31] request, [11:0] submission ring index of the job to abort
   * - 0x064
     - ABORT_STATUS
     - RO
     - 0
     - [31] PENDING: an abort of an entry not yet fetched is held, [11:0] its index
   * - 0x070
     - PRF_CTRL
     - RW
     - 0
     - [0] CLEAR (writing 1 clears every counter, reads 0), [1] FREEZE
   * - 0x100 + 8n
     - PRF_LO(n)
     - RO
     - 0
     - counter n, bits [31:0]. Reading it latches bits [63:32] for PRF_HI(n)
   * - 0x104 + 8n
     - PRF_HI(n)
     - RO
     - 0
     - bits [63:32] of counter n as latched by the last PRF_LO read

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. It is driven from a flop, so it follows a change one cycle later. IRQ_STATUS.COMPLETION is set in the cycle given in `Submission and completion`_. If a write of 1 to the bit takes effect in that same cycle, the bit stays set.

Counter events are registered before they count, so a counter lags its event by one cycle (a memory beat by three, a ring wait by two). An event in the same cycle as a clear is dropped, and the cycle counter runs from the first edge after reset. Exact values are read when the block is idle, for example after the last completion's interrupt. Counter indices that the table does not list read as 0, and so do the per-row counters of rows that the build does not have.

.. list-table:: Performance counters (64 bits, index n)
   :header-rows: 1

   * - n
     - counts
   * - 0 to 9
     - bytes moved on the memory port for requests of class n: 32 for every R beat and every W beat accepted, whatever its response, including beats of aborted jobs whose data is dropped. Counters 0, 8 and 9 stay 0, because no request has those classes.
   * - 16 to 31
     - cycles in which PE row n-16 holds an item while the array is in alignment or edit-distance mode. A row holds an item from the cycle after it takes it (``seq_pea_item_valid[r]`` and ``pea_seq_item_ready[r]``) to the cycle in which it hands over the item's end, that cycle included. An alignment item ends with its handshake on the row's end stream to ``hsl_tbk``, and an edit-distance item with the handshake of its result into the array's result merge.
   * - 32, 33
     - heap occupancy summed over cycles, and its largest value. The path finder's heap is counted alone, without the up to 8 entries waiting in its insert queue, and it is empty between searches. The occupancy of a cycle counts the inserts and extract-mins accepted at the heap's request port in earlier cycles. An insert accepted at full occupancy is dropped, and a clear empties the heap from the next cycle, together with any request accepted in its own cycle.
   * - 34
     - cycles with the heap full
   * - 35
     - cycles since the last clear
   * - 36
     - anchors scored by linear chaining
   * - 37
     - cycles in chaining mode, the graph chaining pass included
   * - 38, 39
     - cycles in alignment mode and in edit-distance mode. The array returns to idle mode two cycles after its last issue once no tile is in Execute, so cycles between tiles and after the last job count in none of 37 to 39.
   * - 40
     - cycles in which the array has finished a tile's linear chaining and the path finder has not. They run from the cycle after the array's done handshake of LC to the cycle of the path finder's done handshake of the same LC, that cycle included, and are 0 for a tile whose path finder finishes first.
   * - 41
     - cycles in which at least one row has taken an item but cannot start it, because its scratchpad ring has too few free words. This is the wait for the first allocation of the item (``pea_spad_alloc_valid[r]`` and ``pea_spad_alloc_first[r]`` without ``spad_pea_alloc_ready[r]``). A wait for words later in an item is not counted.
   * - 42
     - cycles in which at least one of the seven global buffer ports requests without a grant
   * - 43
     - cycles in which the Load phase waits for a load request to be taken or for its data. Each anchor or query load counts from the first cycle its request is offered to ``hsl_dma`` to the cycle of its done handshake, both included, and a cycle counts once however many loads wait in it.
   * - 44
     - cycles in which a mode switch waits on a dependency between modes. The waiting cycles between two issues to the array (an array command, or an item taken by a row) are added in one step at the second issue, and only when its mode differs from the first issue's. A gap of more than 65,535 waiting cycles adds 65,535.
   * - 45
     - cycles in which a completion entry is ready and the completion ring is full
   * - 46
     - tile results: every tile that the completions count as finished, with or without a record. Tiles dropped by an abort or by a failed image are not counted.
   * - 47
     - completion entries written with an OKAY response, whatever the job status

Request classes
---------------

.. list-table::
   :header-rows: 1

   * - class
     - name
     - requests
   * - 1
     - JOB_DESC
     - submission ring reads
   * - 2
     - TILE_DESC
     - tile table reads
   * - 3
     - ANCHOR
     - anchor loads
   * - 4
     - QUERY
     - packed query loads
   * - 5
     - TOPOLOGY
     - bin image loads
   * - 6
     - RECORD
     - result record writes
   * - 7
     - COMPLETION
     - completion ring writes
   * - 8
     - CHECK
     - descriptor checks (error class only)
   * - 9
     - COMPUTE
     - on-chip limits such as capacity and IR overflow (error class only)

Submission and completion
-------------------------

The host writes 64 B job descriptors into the submission ring at SQ_BASE + 64·index, then writes the index after the last one to SQ_TAIL. While CTRL.ENABLE is set, the block reads entries from SQ_HEAD up to SQ_TAIL, one at a time, whenever it has a free job slot (three slots). Clearing ENABLE stops the start of a fetch. A fetch already started is completed. The block advances SQ_HEAD once the entry's data has been taken in, before the job makes its first request. Read data is taken in the order of the reads, so this waits for the data of every read issued before the entry. The ring is empty when SQ_HEAD equals SQ_TAIL. The host must leave one entry free, so SQ_TAIL - SQ_HEAD, modulo the ring size, is at most the ring size minus one. Indices wrap modulo the ring size.

Each job ends with one 32 B completion entry written at CQ_BASE + 32·CQ_TAIL. Entries are written in submission order, whatever the order in which jobs finish. CQ_TAIL advances, and IRQ_STATUS.COMPLETION is set, one cycle after the B handshake of the entry. The phase bit of the entries is 1 on the first pass through the ring after reset and flips each time CQ_TAIL wraps to 0, so the host can find new entries without reading CQ_TAIL. The ring is full when CQ_TAIL plus one equals CQ_HEAD modulo the ring size, and the block then stalls (STATUS.CQ_FULL) until the host writes CQ_HEAD.

A job's completion entry is issued only after every record write of the job has its B response.

Ordering rules where requests meet
----------------------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - SQ_TAIL write and a fetch decision in the same cycle
     - the fetch uses the old tail. The new tail is seen from the next cycle.
   * - CQ_HEAD write and a completion write decision in the same cycle
     - the decision uses the old head, so the block may stall for one extra cycle.
   * - two register writes
     - handled in order of their AW and W handshakes, one at a time. A read and a write may be served in either order.
   * - ABORT of a job still in the ring (not fetched)
     - the index is held in ABORT_STATUS. When that entry is fetched the job completes as ABORTED without running. A new ABORT write replaces a held index.
   * - ABORT of a fetched job not yet started
     - the job completes as ABORTED without running, in its turn in submission order.
   * - ABORT of a running job
     - the job issues no new memory request beyond those that `Abort of a running job`_ allows, drains what is in flight (AXI transactions always complete, their data is dropped) and completes as ABORTED. Tiles whose records were already written keep them. No record is written for the others.
   * - ABORT of a job whose completion write has been issued
     - no effect, and nothing is held while the job keeps its slot (until CQ_TAIL passes its entry). From then on the index no longer belongs to a held job, so an ABORT naming it is held as pending by the next row.
   * - ABORT naming an index that does not belong to a held job and is not in the range from SQ_HEAD to SQ_TAIL
     - held as pending, like an unfetched entry. It takes effect if the host later submits that index.
   * - ABORT of a job that failed its descriptor check and is not yet completed
     - the job completes as ABORTED with class NONE.
   * - ABORT arriving after the job's last result but before its completion write is issued
     - no effect.
   * - a second ABORT while one is pending
     - it replaces the pending one only if it goes pending itself. ABORT_STATUS[11:0] reads 0 while nothing is pending.
   * - record body writes and the record header
     - the header is written after every body write of the record has its B response, and carries the final status.
   * - record writes and the job's completion entry
     - the completion is written after the B response of every record write of the job.
   * - completion write and interrupt
     - IRQ_STATUS.COMPLETION is set after the completion's B handshake, in the cycle given in `Submission and completion`_.
   * - prefetch of the next bin and the current tile's work
     - independent. An error on the prefetch never disturbs the current tile.

Memory formats
--------------

Every structure is little-endian and 32 B aligned. Bit positions below count from bit 0 of the structure's first byte. The same positions are in ``rtl/include/hsl_formats.vh``.

Job descriptor (64 B)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - rule
   * - 31:0
     - job tag
     - copied to the completion and to each record
   * - 47:32
     - tile count
     - 1 or more
   * - 55:48
     - k, paths per search
     - 1 to 4
   * - 63:56
     - K_gc, graph chaining predecessors
     - 1 to 8
   * - 103:64
     - bin image address
     - 32 B aligned
   * - 159:128
     - bin image size in bytes
     - multiple of 32, nonzero, at most the topology half
   * - 191:160
     - bin generation
     - the host changes it whenever it rewrites an image at the same address
   * - 231:192
     - tile table address
     - 32 B aligned
   * - 263:256, 271:264, 279:272, 287:280
     - banks per half of the anchor, IR, sequence and topology banks (A, I, S, T)
     - each 1 or more, 2(A+I+S+T) = 32
   * - 303:288
     - gamma
     - unsigned, 12 fraction bits
   * - 319:304
     - maximum gap G
     - bases
   * - 327:320, 335:328, 343:336, 351:344, 359:352
     - x, o1, e1, o2, e2
     - dual gap-affine penalties, x, e1 and e2 at least 1
   * - 367:360
     - distance threshold factor
     - unsigned, 4 fraction bits
   * - 375:368, 383:376
     - rho_c, rho_p
     - compaction ratios, unsigned, 8 fraction bits
   * - 415:384
     - minimum chain score
     - signed, 4 fraction bits
   * - 431:416
     - distance slack
     - bases

Other bits are reserved and must be 0.

Tile descriptor (32 B)
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - rule
   * - 31:0
     - read ID
     - copied to the record
   * - 63:32
     - query length in bases
     - 1 or more
   * - 103:64
     - anchor array address
     - 32 B aligned
   * - 116:104
     - anchor count
     - 1 to 4,096
   * - 167:128
     - packed query address
     - 32 B aligned, 2 bits per base
   * - 231:192
     - result record address
     - 32 B aligned
   * - 255:232
     - result capacity
     - in 32 B units, header included

Anchor (16 B)
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - vertex ID, local to the bin
   * - 31:16
     - r_end: offset in the vertex just past the match
   * - 63:32
     - q_end: query position just past the match
   * - 71:64
     - span: match length
   * - 79:72
     - flags (reserved, 0)

The anchors of a tile are sorted by vertex ID, then r_end, then q_end. A tile is single-strand. An anchor array out of this order fails the tile with status BAD_ANCHORS. Anchors that are not well-formed (algorithm specification, Anchors and tiles) are forbidden, and the outcome of their tile is undefined.

Bin image
~~~~~~~~~

The bin image is one contiguous block whose offsets are relative to its start. Vertex IDs are in topological order, every edge goes from a lower to a higher ID, and no vertex is longer than 1,024 bases.

.. list-table:: Header (64 B)
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - magic 0x424C5348
   * - 47:32
     - vertex count
   * - 63:48
     - bubble count
   * - 95:64
     - edge count
   * - 127:96
     - vertex table offset
   * - 159:128
     - edge array offset
   * - 191:160
     - bubble table offset
   * - 223:192
     - path list offset
   * - 255:224
     - packed sequence offset
   * - 287:256
     - bubble index offset
   * - 511:288
     - reserved, 0

.. list-table:: Vertex entry (8 B)
   :header-rows: 1

   * - bits
     - field
   * - 23:0
     - index of the vertex's first base in the packed sequence area
   * - 31:24
     - out-degree
   * - 47:32
     - length in bases, 1 to 1,024
   * - 63:48
     - index of the first out-edge in the edge array

.. list-table:: Edge entry (4 B)
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - destination vertex ID
   * - 31:16
     - length of the destination vertex in bases, equal to the length in its vertex entry

A vertex's out-edges are consecutive and in the order the search expands them.

.. list-table:: Bubble entry (16 B)
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - entry vertex
   * - 31:16
     - exit vertex
   * - 39:32
     - number of alternative paths, 1 to 32
   * - 47:40
     - first PE row of the bubble's block, where its paths start, taken modulo the number of rows
   * - 95:64
     - byte offset of the bubble's first path from the start of the path list area

The bubble table is read two entries (one 32 B word) at a time. At most two bubbles share an entry vertex, and the bubbles of one entry vertex lie in one word. A padding entry, with a path count of 0, fills the other half of a word where needed and is counted in the header's bubble count. Apart from this the order of the table is free.

The bubble index has one 2 B entry per vertex, vertex v at byte 2v. It is 0 when no bubble starts at v, and otherwise 1 plus the number of the bubble table word that holds the bubbles starting at v. The header's section offsets are multiples of 32. A path in the path list area is a 4 B word with the number of interior vertices that follow, in bits 15:0, followed by the interior vertex IDs (2 B each, entry and exit excluded), padded to 4 B. A zero-length allele is a path with no interior vertex. Paths of a bubble follow each other.

Packed sequences hold 2 bits per base (A 0, C 1, G 2, T 3), base n in bits 2(n mod 128)+1 : 2(n mod 128) of the 32 B word n/128. The packed query of a tile uses the same layout.

Apart from the magic, which is checked (`Errors`_), bin images that break the rules of this section are forbidden, and the outcome of their job is undefined.

Result record
~~~~~~~~~~~~~

A record is a 64 B header, the path (4 B per vertex, vertex ID in bits 15:0) and then the CIGAR (4 B per run), padded with zeros to a multiple of 32 B. The CIGAR starts right after the last path entry.

.. list-table:: Header (64 B)
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - read ID
   * - 39:32
     - status
   * - 47:40
     - flags: [0] TRUNCATED, [1] OVERFLOW, [2] PATH_TRUNCATED, [3] UNMAPPED, [4] NO_SECOND
   * - 55:48
     - mapping quality, 0 to 60
   * - 95:64
     - graph chain score, signed, 4 fraction bits, sign-extended from 24 bits
   * - 127:96
     - second-best graph chain score, same format
   * - 159:128, 191:160
     - query start and end of the aligned range
   * - 223:192
     - path vertex count
   * - 255:224
     - CIGAR run count
   * - 287:256
     - alignment penalty (sum of the item penalties)
   * - 303:288, 319:304
     - chain count of the best graph chain, alignment item count
   * - 335:320, 351:336
     - offset in the first path vertex where the alignment starts, offset in the last path vertex where it ends
   * - 383:352
     - job tag
   * - 399:384
     - tile index

A CIGAR run holds the length in bits 31:4 and the operation in bits 3:0: = is 7, X is 8, I is 1, D is 2 and S is 4. The leading and trailing query bases outside the aligned range are S runs.

A record that does not fit the tile's result capacity is written up to the capacity with status TRUNCATED and flag TRUNCATED, and the header still gives the full counts. The header itself always fits, because a capacity below two units is refused before the tile loads. Such a tile does not run and gets no record, so nothing is written at its record address. Its tile result has status TRUNCATED, error code TRUNCATED and class RECORD, and it adds no record bytes to the completion. This check comes before every other tile check, so a tile with a capacity of 0 or 1 is reported this way even when it would also fail BAD_TILE or CAPACITY. A header-only record (status CAPACITY, BUS_ERROR on a load, BAD_TILE, BAD_ANCHORS, IR_OVERFLOW) holds its status, read ID, job tag and tile index, and 0 in every other field. A tile whose descriptor read failed gets no record, because its record address is not trusted.

Completion entry (32 B)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - job tag
   * - 39:32
     - job status
   * - 47:40
     - first error code
   * - 55:48
     - class of the first error
   * - 56
     - phase
   * - 95:64
     - index of the first failed tile, or 0xFFFFFFFF
   * - 127:96
     - tiles finished (with or without a record)
   * - 159:128
     - tiles failed (status other than OK)
   * - 191:160
     - record bytes written
   * - 207:192
     - submission ring index of the job

Record bytes written is the sum, over the job's tiles, of the bytes the block issued for their records (the 64 B header and the body up to the capacity), whatever the write responses. A record whose body or header write failed is counted in full, and a tile without a record adds nothing.

The first failed tile is the lowest tile index with a status other than OK. The first error is that tile's error, unless the job itself failed (bad descriptor, prefetch error, abort), in which case it is the job's error.

Status and error codes
----------------------

.. list-table:: Record status
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - OK
     -
   * - 1
     - CAPACITY
     - the tile breaks the on-chip capacity bound and was not loaded
   * - 2
     - IR_OVERFLOW
     - a table of the IR half (chain table, pair list, path records or record area) overflowed at run time, see `IR half overflow`_
   * - 3
     - BUS_ERROR
     - an error response on the tile's anchors, query or record body
   * - 4
     - ABORTED
     - reserved for records of an aborted job (none is written today)
   * - 5
     - TRUNCATED
     - the record was cut at the result capacity (error code TRUNCATED, class RECORD)
   * - 6
     - BAD_ANCHORS
     - anchors out of order
   * - 7
     - BAD_TILE
     - anchor count or query length out of range

.. list-table:: Job status
   :header-rows: 1

   * - code
     - name
   * - 0
     - OK: every tile has status OK
   * - 1
     - TILE_ERRORS: at least one tile failed
   * - 3
     - BUS_ERROR: the bin image prefetch failed, no tile ran
   * - 4
     - ABORTED
   * - 8
     - BAD_DESC: the descriptor failed its checks, or the bin image header is bad, no tile ran

.. list-table:: Error codes
   :header-rows: 1

   * - code
     - name
   * - 0x01
     - K_RANGE
   * - 0x02
     - SPLIT_SUM
   * - 0x03
     - ZERO_SIZE (tile count or bin size)
   * - 0x04
     - ANCHOR_ORDER
   * - 0x05
     - BIN_SIZE (image larger than the topology half)
   * - 0x06
     - KGC_RANGE
   * - 0x07
     - BIN_FORMAT (bad magic in the bin image header)
   * - 0x08
     - ALIGN (an address not 32 B aligned, or a bin size that is not a multiple of 32)
   * - 0x09
     - ANCHOR_COUNT
   * - 0x0A
     - PENALTY (x, e1 or e2 is 0, so the wavefront cannot advance)
   * - 0x10, 0x11
     - read SLVERR, read DECERR
   * - 0x12, 0x13
     - write SLVERR, write DECERR
   * - 0x20
     - CAPACITY
   * - 0x21
     - IR_OVERFLOW
   * - 0x22
     - TRUNCATED
   * - 0x30
     - ABORTED

A failed tile's result carries the error code and class of its status, and the completion repeats those of its first failed tile.

.. list-table:: Error code and class of a failed tile
   :header-rows: 1

   * - tile status
     - error code
     - class
   * - CAPACITY
     - CAPACITY
     - COMPUTE
   * - IR_OVERFLOW
     - IR_OVERFLOW
     - COMPUTE
   * - BUS_ERROR
     - the read or write code of the failed request
     - TILE_DESC, ANCHOR, QUERY or RECORD, the class of that request
   * - TRUNCATED
     - TRUNCATED
     - RECORD
   * - BAD_ANCHORS
     - ANCHOR_ORDER
     - CHECK
   * - BAD_TILE
     - ANCHOR_COUNT, also for a query length of 0
     - CHECK

The tile checks are made in this order, and the first that fails gives the tile's status: the descriptor read, a result capacity below two units, BAD_TILE, CAPACITY, the anchor and query loads, BAD_ANCHORS, IR_OVERFLOW and last a record cut at the result capacity (TRUNCATED). An error response on a record write then gives BUS_ERROR in place of TRUNCATED or OK. A tile that fails BAD_TILE or CAPACITY is not loaded, so it cannot get a load error. The anchor order is checked while the tile runs, so a tile with anchors out of order executes and then writes a header-only record with status BAD_ANCHORS, even where its tables also overflowed the IR half. Anchors with equal keys are in order.

Errors
------

- An error response on a tile's anchors or query fails that tile with status BUS_ERROR, and the job goes on.
- An error on the next bin's prefetch fails the next job, which completes with BUS_ERROR, the read error code and class TOPOLOGY without running a tile. The current tile is not disturbed. No tile of a job reports a result before the job's image is in, not even a tile that ends without running (a header-only record or a tile without a record). Tiles of the failed job are therefore dropped without a result, and the completion gives 0 tiles finished, 0 tiles failed, no first failed tile (0xFFFFFFFF) and 0 record bytes.
- A bin image whose first word does not hold the magic 0x424C5348 in bits 31:0 fails the job that loaded it in the same way, with job status BAD_DESC, error code BIN_FORMAT and class TOPOLOGY. The magic is checked only when an image is loaded. The format has no separate version field, so a new image format gets a new magic. The topology half is left invalid, so a later job naming the same image loads it again and is checked again.
- An error on a tile descriptor read fails that tile without a record. The completion counts it and names it.
- An error on a record body write fails the tile. The header is then written with status BUS_ERROR. An error on the header write itself is reported only in the completion.
- An error response on a submission ring read or a completion write cannot be charged to a job. The block stops fetching and sets FATAL (code 1 for a submission read, 2 for a completion write), STATUS.FATAL and IRQ_STATUS.FATAL. They are set when the failed entry's data has been taken in (in read order, as for SQ_HEAD), or one cycle after the B handshake of the failed completion write. ``irq`` then stays high until reset if IRQ_ENABLE.FATAL is set.
- After a submission ring read error, the completions of jobs already held are still written. After a completion write error nothing more is written and the slots stay held until reset. An AW presented before the B handshake of the failed entry is completed with its W beats, and no AW is presented after it. Reads of the held jobs may still be presented.
- SQ_HEAD does not pass a submission entry whose read failed, and CQ_TAIL does not pass a completion entry whose write failed, so both registers keep the index of the failed entry until reset.
- Descriptor checks fail a job with status BAD_DESC and the first failing code in this order: K_RANGE, KGC_RANGE, SPLIT_SUM, ZERO_SIZE, PENALTY, ALIGN, BIN_SIZE.
- Heap overflow during a search sets the record's PATH_TRUNCATED flag and the search goes on with the entries it holds.
- An alignment item that outgrows its row's scratchpad slice is not an error either. It is emitted as the algorithm specification gives it (Wavefront extent and overflow), the record keeps status OK with flag OVERFLOW, and the next items on that row run normally.

IR half overflow
~~~~~~~~~~~~~~~~

Each executing tile has one IR half of I banks (``IR_WORDS = I × 1,024`` words of 32 B in the large build, ``I × 256`` in the small), from ``IR_BASE``. Its lower half (``IR_WORDS/2`` words, up to ``top = IR_BASE + IR_WORDS/2``) holds, in this order, a link area (``ceil(T/4)`` words for T anchors), the chain table (one word per kept chain, a chain being kept when its score is at least the job's minimum chain score), the pair list (one word per pair result, from ``top`` downward) during linear chaining, and after graph chaining the record area in place of the pair list. Its upper half holds the path records. A tile ends with IR_OVERFLOW when any of these finds no room:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - table
     - overflows when
     - what the block does then
   * - chain table and pair list
     - the tile keeps at least one chain and ``ceil(T/4) + chains + pairs > IR_WORDS/2``, counting every chain that passes the score rule and every pair result of the tile. There is one pair result for every pair (a, b) with ``max(0, b - K_gc) <= a < b``, pairs that fail the gap rule included.
     - keeps no further chain or pair, finishes linear chaining and the path search of the chains it kept without further paths
   * - path records
     - a path record does not fit between ``top`` and the end of the IR half. A record takes ``1 + ceil(V/4)`` words for a path of V vertices, both chain vertices counted (path finder specification, Path records).
     - writes no further path record
   * - record area
     - the tile keeps at least one chain and ``ceil(T/4) + chains + 2 + ceil((P + C)/8) > IR_WORDS/2`` for its record of P path entries and C CIGAR runs, both counted as in the record header (the S runs included), checked after graph chaining
     - runs the alignment to its end but writes no body word at or above ``top``

In every case the tile's outcome is the same:

* the record is header-only with status IR_OVERFLOW (`Result record`_). Only the 64 B header is written, at the tile's record address, and the body area of the record in memory is not written,
* the tile result has status IR_OVERFLOW, error code IR_OVERFLOW (0x21) and class COMPUTE, and adds 64 record bytes to the completion,
* the tile counts as failed, and the job goes on with its next tile.

A tile that keeps no chain is unmapped and never ends with IR_OVERFLOW, whatever its anchor count. The capacity bound keeps its links within the IR half, and its record, which has no body, is assembled at ``IR_BASE``. IR_OVERFLOW comes after BAD_ANCHORS and before TRUNCATED in the tile check order, so a record area overflow gives IR_OVERFLOW whatever the result capacity, even when the record would also have been cut at the capacity. The record area is the last table to fill: a tile whose chain table, pair list and path records fit can still overflow it with a long path or CIGAR. Its test uses the design's own record, so a design that picks another optimal alignment with a different run count can decide a tile at the edge differently from a model that counts its own runs.

Abort of a running job
~~~~~~~~~~~~~~~~~~~~~~

An abort of a running job is accepted with the B handshake of the ABORT write, and no tile table, anchor or query read of the job that the table below does not allow is presented on AR after that handshake. The abort acts on each of the job's tiles by the phase the tile is in. The job then completes as ABORTED with error code ABORTED and class NONE once every tile has left, and the completion counts only the tiles that reported a result.

.. list-table::
   :header-rows: 1

   * - phase of the tile when the abort is accepted
     - outcome
   * - in the descriptor queue, or its descriptor read in flight
     - dropped. No record, not counted.
   * - Load (checks, anchor and query loads), or a tile without a record that has not reported yet
     - dropped once its loads in flight are back. An anchor load whose first burst has been presented to the memory port may be issued in full. No other read of the job is issued, apart from a prefetch in flight (below). No record, not counted.
   * - Execute (linear chaining to alignment)
     - ends at the next operation boundary. An alignment in progress is answered at once and its scratchpad words are released before the next tile's alignment or edit-distance work. No record, not counted.
   * - Writeback issued
     - the record is written in full with the tile's own status, and the tile is counted as usual.

A prefetch in flight for the aborted job completes and its half is left invalid, so a later job naming the same image loads it again. An abort also takes precedence over a prefetch failure of the same job.

Reset in each phase
~~~~~~~~~~~~~~~~~~~

A reset has the same effect whatever the jobs are doing. No completion entry, record header or interrupt is produced for any job that was held, and the block starts as described in `Reset`_. Data that reached memory before the reset stays there: records whose header write had its B response are complete, a record without it may hold any mix of old and new words, and a completion entry is valid only if CQ_TAIL had advanced past it. The host must reset the memory system with the block, program the ring registers again and resubmit from index 0.

Topology reuse
--------------

The two halves of the topology bank are tagged with the image address, size, generation and the split's topology banks. A job whose image matches the tag of a valid half reuses it without loading, so the host must change the generation whenever it rewrites an image in place. A job whose buffer split differs from the previous job's waits until the previous job's last record is written, and always loads its image afresh. The previous job is the last earlier job that passed the descriptor checks (`Errors`_). A job aborted before its first read (image or tile table) may or may not count as one, and a job aborted after it counts.
