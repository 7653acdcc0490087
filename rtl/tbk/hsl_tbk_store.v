// Traceback walked-run store: holds walked items until the merger reaches them.
module hsl_tbk_store #(
    parameter integer WALKERS = 4
) (
    clk,
    rst_n,
    discard,
    clear,
    next_id,
    item_done,
    walk_valid,
    walk_ready,
    walk_runs,
    walk_item,
    walk_last,
    walk_pen,
    out_valid,
    out_ready,
    out_runs,
    out_item,
    out_last,
    out_pen,
    holds_next,
    idle
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_tbk_store.vh"

  localparam integer ENTRY_W = 2 * (HSL_CIGAR_OP_W + HSL_ITEM_LEN_W) + 1;
  localparam integer ITEMS = HSL_TBK_STORE_ITEMS;
  localparam integer SLOT_W = HSL_TBK_STORE_SLOT_W;
  localparam integer PAGES = HSL_TBK_STORE_PAGES;
  localparam integer PAGE_W = HSL_TBK_STORE_PAGE_SEL_W;
  localparam integer OFFSET_W = HSL_TBK_STORE_OFFSET_W;
  localparam integer COUNT_W = HSL_TBK_STORE_COUNT_W;
  localparam integer WORDS = PAGES * HSL_TBK_STORE_PAGE_WORDS;
  localparam integer ITEM_W = HSL_IPEN_W + 1;
  localparam integer WALK_SEL_W = (WALKERS > 1) ? $clog2(WALKERS) : 1;
  localparam integer QUEUE_DEPTH = 3;
  localparam integer QUEUE_W = HSL_ITEM_ID_W + ITEM_W + ENTRY_W;
  localparam [OFFSET_W:0] PAGE_END = HSL_TBK_STORE_PAGE_WORDS[OFFSET_W:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  input wire clk;
  input wire rst_n;

  // TILE CONTROL
  input wire discard;
  input wire clear;
  input wire [HSL_ITEM_ID_W-1:0] next_id;  // the item the merger takes or waits for
  input wire item_done;  // the merger takes the end entry of next_id

  // WALKED ITEMS
  input wire [WALKERS-1:0] walk_valid;
  output wire [WALKERS-1:0] walk_ready;
  input wire [WALKERS*ENTRY_W-1:0] walk_runs;
  input wire [WALKERS*HSL_ITEM_ID_W-1:0] walk_item;
  input wire [WALKERS-1:0] walk_last;
  input wire [WALKERS*HSL_IPEN_W-1:0] walk_pen;

  // ENTRIES OF THE MERGER'S NEXT ITEM
  output wire out_valid;
  input wire out_ready;
  output wire [ENTRY_W-1:0] out_runs;
  output wire [HSL_ITEM_ID_W-1:0] out_item;
  output wire out_last;
  output wire [HSL_IPEN_W-1:0] out_pen;
  output wire holds_next;  // an entry of next_id is stored, queued or read
  output wire idle;  // no entry queued or read

  integer                     i;

  // DIRECTORY
  reg     [        ITEMS-1:0] dir_valid_q;
  reg     [HSL_ITEM_ID_W-1:0] dir_id_q      [0:ITEMS-1];
  reg     [      COUNT_W-1:0] dir_count_q   [0:ITEMS-1];  // entries written
  reg     [       PAGE_W-1:0] dir_first_q   [0:ITEMS-1];
  reg     [       PAGE_W-1:0] link_q        [0:PAGES-1];

  // FREE PAGES AND SLOTS
  // One free page is kept aside in spare_q, so a write never waits on the
  // search of the free map.
  reg     [        PAGES-1:0] free_q;
  reg                         spare_valid_q;
  reg     [       PAGE_W-1:0] spare_q;
  reg     [       PAGE_W-1:0] free_pick;
  reg                         free_any;
  reg     [       SLOT_W-1:0] slot_pick;
  reg                         slot_any;

  always @(*) begin
    free_pick = {PAGE_W{1'b0}};
    free_any  = 1'b0;
    for (i = PAGES - 1; i >= 0; i = i - 1) begin
      if (free_q[i]) begin
        free_pick = i[PAGE_W-1:0];
        free_any  = 1'b1;
      end
    end
    slot_pick = {SLOT_W{1'b0}};
    slot_any  = 1'b0;
    for (i = ITEMS - 1; i >= 0; i = i - 1) begin
      if (!dir_valid_q[i]) begin
        slot_pick = i[SLOT_W-1:0];
        slot_any  = 1'b1;
      end
    end
  end

  // WRITE PORT OWNER
  // A walker keeps the port from the first entry of its item to the end
  // entry. It gives the port up early when its item becomes the merger's
  // next, and the rest of that item then goes straight to the merger.
  reg                   owner_valid_q;
  reg  [WALK_SEL_W-1:0] owner_q;
  reg  [    SLOT_W-1:0] owner_slot_q;
  reg  [    PAGE_W-1:0] owner_page_q;
  reg  [    OFFSET_W:0] owner_offset_q;

  reg  [   WALKERS-1:0] writable;
  reg  [WALK_SEL_W-1:0] first_writer;
  reg                   first_any;
  wire [WALK_SEL_W-1:0] writer;
  wire                  writer_valid;
  wire                  owner_is_next;
  wire                  open_item;
  wire                  need_page;
  wire                  write_room;
  wire                  write;
  wire [    SLOT_W-1:0] write_slot;
  wire [   ENTRY_W-1:0] writer_runs;
  wire                  writer_end;
  wire [    PAGE_W-1:0] write_page;
  wire [  OFFSET_W-1:0] write_offset;

  always @(*) begin
    first_writer = {WALK_SEL_W{1'b0}};
    first_any    = 1'b0;
    for (i = WALKERS - 1; i >= 0; i = i - 1) begin
      writable[i] = walk_valid[i] && !discard &&
          (walk_item[i*HSL_ITEM_ID_W+:HSL_ITEM_ID_W] != next_id);
      if (writable[i]) begin
        first_writer = i[WALK_SEL_W-1:0];
        first_any    = 1'b1;
      end
    end
  end

  // WALKER SELECTS
  // The selects compare the walker number instead of indexing, so a build of
  // one walker never reads past its ports.
  reg     [HSL_ITEM_ID_W-1:0] owner_item;
  reg                         owner_writable;
  reg     [HSL_ITEM_ID_W-1:0] writer_item;
  reg     [      ENTRY_W-1:0] writer_pick;
  reg                         writer_last;
  reg     [   HSL_IPEN_W-1:0] writer_pen;
  integer                     walker;

  always @(*) begin
    owner_item     = {HSL_ITEM_ID_W{1'b0}};
    owner_writable = 1'b0;
    writer_item    = {HSL_ITEM_ID_W{1'b0}};
    writer_pick    = {ENTRY_W{1'b0}};
    writer_last    = 1'b0;
    writer_pen     = {HSL_IPEN_W{1'b0}};
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin
      if (owner_q == walker[WALK_SEL_W-1:0]) begin
        owner_item     = walk_item[walker*HSL_ITEM_ID_W+:HSL_ITEM_ID_W];
        owner_writable = writable[walker];
      end
      if (writer == walker[WALK_SEL_W-1:0]) begin
        writer_item = walk_item[walker*HSL_ITEM_ID_W+:HSL_ITEM_ID_W];
        writer_pick = walk_runs[walker*ENTRY_W+:ENTRY_W];
        writer_last = walk_last[walker];
        writer_pen  = walk_pen[walker*HSL_IPEN_W+:HSL_IPEN_W];
      end
    end
  end

  assign owner_is_next = owner_valid_q && (owner_item == next_id);
  assign writer = owner_valid_q ? owner_q : first_writer;
  assign writer_valid = owner_valid_q ? owner_writable : first_any;
  assign open_item = !owner_valid_q;
  assign need_page = open_item || (owner_offset_q == PAGE_END);
  assign write_room = (!need_page || spare_valid_q) && (!open_item || slot_any);
  assign write = writer_valid && write_room;
  assign writer_runs = writer_pick;
  assign writer_end = writer_runs[ENTRY_W-1];
  assign write_slot = open_item ? slot_pick : owner_slot_q;
  assign write_page = need_page ? spare_q : owner_page_q;
  assign write_offset = need_page ? {OFFSET_W{1'b0}} : owner_offset_q[OFFSET_W-1:0];
  assign walk_ready = write ? ({{(WALKERS - 1) {1'b0}}, 1'b1} << writer) : {WALKERS{1'b0}};

  // READER
  // Only the merger's next item is read, in order, through its page links.
  reg                      rd_active_q;
  reg  [       SLOT_W-1:0] rd_slot_q;
  reg  [       PAGE_W-1:0] rd_page_q;
  reg  [       OFFSET_W:0] rd_offset_q;
  reg  [      COUNT_W-1:0] rd_index_q;
  reg                      rd_inflight_q;
  reg                      rd_start_q;
  reg  [HSL_ITEM_ID_W-1:0] rd_item_q;  // the item read, or looked up next
  reg  [HSL_ITEM_ID_W-1:0] rd_inflight_item_q;
  reg  [       ITEM_W-1:0] arrive_item_q;  // last flag and penalty of the words arriving

  reg  [       SLOT_W-1:0] look_slot;
  reg                      look_hit;
  reg  [        ITEMS-1:0] look_match;
  reg  [        ITEMS-1:0] dir_single_q;  // slots with exactly one entry written
  reg  [        ITEMS-1:0] dir_done_q;  // slots whose end entry is written
  wire [              1:0] queue_count;
  wire                     queue_room;
  wire                     rd_go;
  wire [       SLOT_W-1:0] rd_slot;
  wire                     rd_cross;
  wire [       PAGE_W-1:0] rd_page;
  wire [     OFFSET_W-1:0] rd_offset;
  wire [      COUNT_W-1:0] rd_index;
  wire                     rd_finish;
  wire                     rd_is_next;
  wire                     rd_start_ok;

  always @(*) begin
    look_slot = {SLOT_W{1'b0}};
    look_hit  = 1'b0;
    for (i = ITEMS - 1; i >= 0; i = i - 1) begin
      look_match[i] = dir_valid_q[i] && (dir_id_q[i] == rd_item_q);
      if (look_match[i]) begin
        look_slot = i[SLOT_W-1:0];
        look_hit  = 1'b1;
      end
    end
  end

  assign queue_room = ({1'b0, queue_count} + {2'b00, rd_inflight_q}) < QUEUE_DEPTH[2:0];
  // The reader runs ahead of the merger over items whose end entry is
  // written. An item still being written is read only once the merger
  // expects it, because its walker then stops writing.
  assign rd_is_next = (rd_item_q == next_id);
  assign rd_start_ok = look_hit && (rd_is_next || ((look_match & dir_done_q) != {ITEMS{1'b0}}));
  assign rd_go = !discard && queue_room && (rd_active_q || rd_start_ok);
  assign rd_slot = rd_active_q ? rd_slot_q : look_slot;
  assign rd_cross = rd_active_q && (rd_offset_q == PAGE_END);
  assign rd_page = !rd_active_q ? dir_first_q[look_slot] : rd_cross ? link_q[rd_page_q] : rd_page_q;
  assign rd_offset = (!rd_active_q || rd_cross) ? {OFFSET_W{1'b0}} : rd_offset_q[OFFSET_W-1:0];
  assign rd_index = rd_active_q ? (rd_index_q + COUNT_ONE) : COUNT_ONE;
  // At the first read the count of the looked-up slot is not muxed in,
  // because the lookup already fills the cycle, and a flag per slot tells
  // whether that read is the last.
  assign rd_finish = rd_go && (rd_active_q ? (rd_index == dir_count_q[rd_slot_q]) :
      ((look_match & dir_single_q) != {ITEMS{1'b0}}));

  // ENTRY AND ITEM RAMS
  wire [ENTRY_W-1:0] entry_rdata;
  wire [ ITEM_W-1:0] item_rdata;

  hsl_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(WORDS)
  ) u_entries (
      .clk    (clk),
      .rd_en  (rd_go),
      .rd_addr({rd_page, rd_offset}),
      .rd_data(entry_rdata),
      .wr_en  (write),
      .wr_addr({write_page, write_offset}),
      .wr_data(writer_runs)
  );

  hsl_ram_1r1w #(
      .WIDTH(ITEM_W),
      .DEPTH(ITEMS)
  ) u_items (
      .clk    (clk),
      .rd_en  (rd_go && !rd_active_q),
      .rd_addr(look_slot),
      .rd_data(item_rdata),
      .wr_en  (write && open_item),
      .wr_addr(slot_pick),
      .wr_data({writer_last, writer_pen})
  );

  // OUTPUT QUEUE
  // Words read during RELEASE are dropped, and the queue drains itself.
  // Every read has a place reserved by queue_room.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               queue_out_valid;
  wire [QUEUE_W-1:0] queue_in_data;
  wire [QUEUE_W-1:0] queue_out_data;
  wire [ ITEM_W-1:0] arrive_item;

  assign arrive_item   = rd_start_q ? item_rdata : arrive_item_q;
  assign queue_in_data = {rd_inflight_item_q, arrive_item, entry_rdata};

  hsl_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_inflight_q && !discard),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(out_ready || discard),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  assign out_valid = queue_out_valid && !discard;
  assign {out_item, out_last, out_pen, out_runs} = queue_out_data;

  // Queued items are in item order, so only the head and the word in
  // flight can be the merger's next item.
  assign holds_next = (rd_is_next && (look_hit || rd_active_q)) ||
      (rd_inflight_q && (rd_inflight_item_q == next_id)) ||
      (queue_out_valid && (out_item == next_id));
  assign idle = !rd_inflight_q && (queue_count == 2'd0);

  // PAGES FREED BY THE READER
  // A page is freed when the reader leaves it, because only then is its
  // link read. The last page of an item goes when its last entry is read.
  reg [PAGES-1:0] freed;

  always @(*) begin
    freed = {PAGES{1'b0}};
    if (rd_go && rd_cross) begin
      freed[rd_page_q] = 1'b1;
    end
    if (rd_finish) begin
      freed[rd_page] = 1'b1;
    end
  end

  // STORE CONTROL
  wire spare_reload;

  assign spare_reload = !spare_valid_q || (write && need_page);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_valid_q    <= {ITEMS{1'b0}};
      free_q         <= {PAGES{1'b1}};
      spare_valid_q  <= 1'b0;
      spare_q        <= {PAGE_W{1'b0}};
      owner_valid_q  <= 1'b0;
      owner_q        <= {WALK_SEL_W{1'b0}};
      owner_slot_q   <= {SLOT_W{1'b0}};
      owner_page_q   <= {PAGE_W{1'b0}};
      owner_offset_q <= {(OFFSET_W + 1) {1'b0}};
      rd_active_q    <= 1'b0;
      rd_slot_q      <= {SLOT_W{1'b0}};
      rd_page_q      <= {PAGE_W{1'b0}};
      rd_offset_q    <= {(OFFSET_W + 1) {1'b0}};
      rd_index_q     <= {COUNT_W{1'b0}};
      rd_inflight_q  <= 1'b0;
      rd_start_q     <= 1'b0;
      rd_item_q      <= {HSL_ITEM_ID_W{1'b0}};
    end else if (clear || discard) begin
      dir_valid_q   <= {ITEMS{1'b0}};
      free_q        <= {PAGES{1'b1}};
      spare_valid_q <= 1'b0;
      owner_valid_q <= 1'b0;
      rd_active_q   <= 1'b0;
      rd_inflight_q <= 1'b0;
      rd_start_q    <= 1'b0;
      rd_item_q     <= {HSL_ITEM_ID_W{1'b0}};
    end else begin
      // spare page
      free_q <= free_q | freed;
      if (spare_reload) begin
        spare_valid_q <= free_any;
        spare_q       <= free_pick;
        if (free_any) begin
          free_q[free_pick] <= 1'b0;
        end
      end

      // writes
      if (owner_is_next) begin
        owner_valid_q <= 1'b0;
      end
      if (write) begin
        owner_valid_q  <= !writer_end;
        owner_q        <= writer;
        owner_page_q   <= write_page;
        owner_offset_q <= {1'b0, write_offset} + 1'b1;
        if (open_item) begin
          owner_slot_q           <= slot_pick;
          dir_valid_q[slot_pick] <= 1'b1;
        end
      end

      // reads
      rd_inflight_q <= rd_go;
      rd_start_q    <= rd_go && !rd_active_q;
      if (rd_finish) begin
        rd_active_q          <= 1'b0;
        rd_item_q            <= rd_item_q + {{(HSL_ITEM_ID_W - 1) {1'b0}}, 1'b1};
        dir_valid_q[rd_slot] <= 1'b0;
      end else if (!rd_active_q && rd_is_next && item_done) begin
        // the merger took the item from its walker
        rd_item_q <= rd_item_q + {{(HSL_ITEM_ID_W - 1) {1'b0}}, 1'b1};
      end else if (rd_go) begin
        rd_active_q <= 1'b1;
        rd_slot_q   <= rd_slot;
        rd_page_q   <= rd_page;
        rd_offset_q <= {1'b0, rd_offset} + 1'b1;
        rd_index_q  <= rd_index;
      end
    end
  end

  // Directory fields beside the valid bits need no reset.
  always @(posedge clk) begin
    if (write && !open_item && need_page && !clear && !discard) begin
      link_q[owner_page_q] <= spare_q;
    end
    if (write && open_item && !clear && !discard) begin
      dir_id_q[slot_pick]    <= writer_item;
      dir_first_q[slot_pick] <= spare_q;
    end
    if (write && !clear && !discard) begin
      dir_count_q[write_slot]  <= open_item ? COUNT_ONE : (dir_count_q[owner_slot_q] + COUNT_ONE);
      dir_single_q[write_slot] <= open_item;
      dir_done_q[write_slot]   <= writer_end;
    end
    rd_inflight_item_q <= rd_item_q;
    if (rd_start_q) begin
      arrive_item_q <= item_rdata;
    end
  end

endmodule
