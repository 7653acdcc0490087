// Edit-distance items of multi-path pairs and bridge selection from their results.
module hsl_flt_edit #(
    parameter integer ROWS = 16,
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    lc_start,
    map_valid,
    map_entry,
    start,
    pair_count,
    region_top,
    pairs_written,
    pair_passes,
    slot,
    parity,
    done,
    item_valid,
    item_ready,
    item,
    pea_flt_ed_valid,
    flt_pea_ed_ready,
    pea_flt_ed,
    read_req,
    read_addr,
    read_gnt,
    read_rvalid,
    read_rdata,
    read_own,
    pair_req,
    pair_addr,
    pair_gnt,
    pair_rvalid,
    glb_rdata,
    update_req,
    update_addr,
    update_wdata,
    update_gnt
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  // PASS MAP FILL (during LC)
  input wire lc_start;
  input wire map_valid;
  input wire [HSL_FLT_MAP_ENTRY_W-1:0] map_entry;

  // TILE
  input wire start;
  // Pair lists end below 2^(GLB_ROW_W+3) words, so the top bits of the count are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_PAIR_CNT_W-1:0] pair_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HSL_GLB_ADDR_W-1:0] region_top;
  input wire pairs_written;
  input wire [HSL_FLT_PASSES-1:0] pair_passes;
  input wire [HSL_SLOT_W-1:0] slot;
  input wire parity;
  output wire done;

  // ITEMS AND RESULTS
  output wire item_valid;
  input wire item_ready;
  output wire [HSL_ITEM_W-1:0] item;
  input wire pea_flt_ed_valid;
  output wire flt_pea_ed_ready;
  input wire [HSL_EDR_W-1:0] pea_flt_ed;

  // READS (buffer port 2: pair words and record headers)
  output wire read_req;
  output wire [HSL_GLB_ADDR_W-1:0] read_addr;
  input wire read_gnt;
  input wire read_rvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_DATA_W-1:0] read_rdata;  // the top bits of a record header are zero
  /* verilator lint_on UNUSEDSIGNAL */
  output wire read_own;  // a word of the reader returns in this cycle

  // PAIR WORD UPDATES (buffer port 6, reads and writes on two clients)
  output wire pair_req;
  output wire [HSL_GLB_ADDR_W-1:0] pair_addr;
  input wire pair_gnt;
  input wire pair_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;
  output wire update_req;
  output wire [HSL_GLB_ADDR_W-1:0] update_addr;
  output wire [HSL_DATA_W-1:0] update_wdata;
  input wire update_gnt;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [4:0] ROW_COUNT = ROWS[4:0];
  localparam integer LAT = HSL_GLB_RD_LAT;
  localparam integer PW = HSL_PAIR_PATHS_W;
  localparam integer PASS_W = HSL_FLT_PASS_W;
  localparam integer CODE_W = HSL_PREC_CODE_W;
  localparam integer WORDS_W = HSL_PAIR_CODES * CODE_W;
  localparam integer MORE_W = HSL_PREC_CODES * CODE_W;
  localparam [PW-1:0] LISTED = HSL_PAIR_CODES[PW-1:0];

  // CREDITS
  localparam integer CREDITS = HSL_FLT_EDIT_CREDITS;
  localparam integer CREDIT_W = $clog2(CREDITS + 1);
  localparam [CREDIT_W-1:0] CREDIT_FULL = CREDITS[CREDIT_W-1:0];
  localparam integer TAG_DEPTH = 2 * CREDITS;

  // PASS MAP
  localparam integer ENTRY_W = HSL_FLT_MAP_ENTRY_W;
  localparam integer ENTRIES = HSL_FLT_MAP_ENTRIES;
  localparam integer INDEX_W = HSL_FLT_MAP_INDEX_W;
  localparam integer MAP_W = ENTRIES * ENTRY_W;
  localparam integer MAP_ADDR_W = GLB_ROW_W - 1;  // pair words of an IR half of 16 banks
  localparam integer MAP_DEPTH = 1 << MAP_ADDR_W;

  // STATES
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DRAIN = 2'd1;
  localparam [1:0] ST_READ = 2'd2;
  localparam [1:0] ST_COLLECT = 2'd3;

  // READ KINDS
  localparam [1:0] KIND_LIST = 2'd0;
  localparam [1:0] KIND_RECORD = 2'd1;
  localparam [1:0] KIND_CODES = 2'd2;

  // Item fields of a pair, carried by each of its reads: ID, query start,
  // query length, first row and block rows.
  localparam integer ID_LSB = 0;
  localparam integer Q_START_LSB = ID_LSB + HSL_ITEM_ID_W;
  localparam integer Q_LEN_LSB = Q_START_LSB + HSL_QPOS_W;
  localparam integer FIRST_ROW_LSB = Q_LEN_LSB + LEN_W;
  localparam integer ROWS_LSB = FIRST_ROW_LSB + HSL_ITEM_FIRST_ROW_W;
  localparam integer FIELDS_W = ROWS_LSB + HSL_ITEM_ROWS_W;

  // Tag of a read: pair fields, address, pass and kind.
  localparam integer TAG_ADDR_LSB = FIELDS_W;
  localparam integer TAG_PASS_LSB = TAG_ADDR_LSB + GA;
  localparam integer TAG_KIND_LSB = TAG_PASS_LSB + PASS_W;
  localparam integer TAG_W = TAG_KIND_LSB + 2;

  // Taken pair word: its index and the pair word below the bridge fields
  // with the record list above them.
  localparam integer KEEP_W = HSL_FLT_PW_BEST_VALID_BIT;
  localparam integer LIST_W = HSL_FLT_PW_LAST_ADDR_LSB + GA - HSL_FLT_PW_WORDS_LSB;
  localparam integer TAKEN_W = HSL_PAIR_CNT_W + LIST_W + KEEP_W;

  // Record header with the pair fields and address of its read.
  localparam integer RECORD_DIST_LSB = TAG_PASS_LSB;
  localparam integer RECORD_RANK_LSB = RECORD_DIST_LSB + HSL_DIST_W;
  localparam integer RECORD_W = RECORD_RANK_LSB + HSL_ITEM_RANK_W;

  reg  [                   1:0] state_q;
  reg                           done_q;
  reg  [                  15:0] items_q;
  wire [                  15:0] results_q;
  wire                          table_room;
  wire                          path_room;
  wire [HSL_FLT_EDIT_TAG_W-1:0] path_tag;
  wire                          fold_busy;

  reg  [                GA-1:0] region_top_q;
  reg  [        MAP_ADDR_W-1:0] last_word_q;
  reg  [          CREDIT_W-1:0] list_used_q;
  reg  [          CREDIT_W-1:0] record_used_q;

  // PASS MAP

  // The entries of one map word are gathered and the word is written again
  // with every entry, so a word holds zeros past the tile's last pair word.
  reg                           map_valid_q;
  reg  [           ENTRY_W-1:0] map_entry_q;
  reg  [MAP_ADDR_W+INDEX_W-1:0] map_count_q;
  reg  [             MAP_W-1:0] gather_q;
  wire [           INDEX_W-1:0] gather_slot;
  wire [             MAP_W-1:0] gather_word;
  wire                          scan_read;
  reg  [        MAP_ADDR_W-1:0] scan_q;
  wire [             MAP_W-1:0] map_word;

  assign gather_slot = map_count_q[INDEX_W-1:0];
  assign gather_word = gather_q | ({{(MAP_W - ENTRY_W) {1'b0}}, map_entry_q} << (gather_slot * ENTRY_W));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= 1'b0;
      map_entry_q <= {ENTRY_W{1'b0}};
      map_count_q <= {(MAP_ADDR_W + INDEX_W) {1'b0}};
      gather_q    <= {MAP_W{1'b0}};
    end else begin
      map_valid_q <= map_valid && !lc_start;
      map_entry_q <= map_entry;
      if (lc_start) begin
        map_count_q <= {(MAP_ADDR_W + INDEX_W) {1'b0}};
        gather_q    <= {MAP_W{1'b0}};
      end else if (map_valid_q) begin
        map_count_q <= map_count_q + 1'b1;
        gather_q    <= (gather_slot == {INDEX_W{1'b1}}) ? {MAP_W{1'b0}} : gather_word;
      end
    end
  end

  hsl_ram_1r1w #(
      .WIDTH (MAP_W),
      .DEPTH (MAP_DEPTH),
      .ADDR_W(MAP_ADDR_W)
  ) u_map (
      .clk    (clk),
      .rd_en  (scan_read),
      .rd_addr(scan_q),
      .rd_data(map_word),
      .wr_en  (map_valid_q),
      .wr_addr(map_count_q[INDEX_W+:MAP_ADDR_W]),
      .wr_data(gather_word)
  );

  // LIST ISSUE

  // PASS SELECT
  // Listed bubbles first, then searched pairs, each by gap class with the
  // longest gaps first.
  reg                          list_active_q;
  reg     [        PASS_W-1:0] pass_q;
  reg     [HSL_FLT_PASSES-1:0] passes_q;
  wire    [HSL_FLT_PASSES-1:0] later_passes;
  reg     [        PASS_W-1:0] first_pass;
  reg     [        PASS_W-1:0] next_pass;
  integer                      p;

  assign later_passes = passes_q & ({{(HSL_FLT_PASSES - 1) {1'b1}}, 1'b0} << pass_q);

  always @(*) begin
    first_pass = {PASS_W{1'b0}};
    next_pass  = {PASS_W{1'b0}};
    for (p = HSL_FLT_PASSES - 1; p >= 0; p = p - 1) begin
      if (pair_passes[p]) begin
        first_pass = p[PASS_W-1:0];
      end
      if (later_passes[p]) begin
        next_pass = p[PASS_W-1:0];
      end
    end
  end

  // MAP SCAN
  // One map word per cycle while the mask queue has room for it. A word with
  // no pair of its pass is dropped.
  localparam integer MASK_W = PASS_W + MAP_ADDR_W + ENTRIES;

  reg                      scan_valid_q;
  reg     [    PASS_W-1:0] scan_pass_q;
  reg     [MAP_ADDR_W-1:0] scan_word_q;
  reg     [   ENTRIES-1:0] scan_mask;
  wire                     mask_push;
  wire                     mask_valid;
  wire                     mask_pop;
  wire    [    MASK_W-1:0] mask_head;
  wire    [           1:0] mask_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     mask_in_ready;  // room is kept by the scan
  /* verilator lint_on UNUSEDSIGNAL */
  integer                  e;

  assign scan_read = list_active_q && ({1'b0, mask_count} + {1'b0, 1'b0, scan_valid_q} < 3'd2);

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      scan_mask[e] = map_word[e*ENTRY_W+ENTRY_W-1] && (map_word[e*ENTRY_W+:PASS_W] == scan_pass_q);
    end
  end

  assign mask_push = scan_valid_q && (scan_mask != {ENTRIES{1'b0}});

  hsl_fifo #(
      .WIDTH  (MASK_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_masks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mask_push),
      .in_ready (mask_in_ready),
      .in_data  ({scan_pass_q, scan_word_q, scan_mask}),
      .out_valid(mask_valid),
      .out_ready(mask_pop),
      .out_data (mask_head),
      .count    (mask_count)
  );

  // PAIR WORD PICK
  // The lowest matching entry of the current mask is read next. The base
  // address of the mask's map word is formed when the mask is loaded.
  reg                          current_valid_q;
  reg     [        PASS_W-1:0] current_pass_q;
  reg     [    MAP_ADDR_W-1:0] current_word_q;
  reg     [       ENTRIES-1:0] current_mask_q;
  reg     [            GA-1:0] current_base_q;
  reg     [       INDEX_W-1:0] pick;
  wire    [       ENTRIES-1:0] pick_bit;
  wire    [       ENTRIES-1:0] rest_mask;
  wire                         list_can_issue;
  wire                         list_issue;
  wire                         current_load;
  wire    [            GA-1:0] list_addr;
  wire    [HSL_PAIR_CNT_W-1:0] list_index;
  integer                      b;

  always @(*) begin
    pick = {INDEX_W{1'b0}};
    for (b = ENTRIES - 1; b >= 0; b = b - 1) begin
      if (current_mask_q[b]) begin
        pick = b[INDEX_W-1:0];
      end
    end
  end

  assign pick_bit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << pick;
  assign rest_mask = current_mask_q & ~pick_bit;
  assign list_can_issue = current_valid_q && (list_used_q < CREDIT_FULL);
  assign current_load = mask_valid && (!current_valid_q || (list_issue && (rest_mask == {ENTRIES{1'b0}})));
  assign mask_pop = current_load;
  assign list_addr = current_base_q - {{(GA - INDEX_W) {1'b0}}, pick};
  assign list_index = {{(HSL_PAIR_CNT_W - MAP_ADDR_W - INDEX_W) {1'b0}}, current_word_q, pick};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      current_pass_q  <= {PASS_W{1'b0}};
      current_word_q  <= {MAP_ADDR_W{1'b0}};
      current_mask_q  <= {ENTRIES{1'b0}};
      current_base_q  <= {GA{1'b0}};
    end else if (current_load) begin
      current_valid_q <= 1'b1;
      current_pass_q <= mask_head[MAP_ADDR_W+ENTRIES+:PASS_W];
      current_word_q <= mask_head[ENTRIES+:MAP_ADDR_W];
      current_mask_q <= mask_head[0+:ENTRIES];
      current_base_q  <= region_top_q +
          ~{{(GA - MAP_ADDR_W - INDEX_W) {1'b0}}, mask_head[ENTRIES+:MAP_ADDR_W], {INDEX_W{1'b0}}};
    end else if (list_issue) begin
      current_valid_q <= (rest_mask != {ENTRIES{1'b0}});
      current_mask_q  <= rest_mask;
    end
  end

  // RETURNS

  // The reads of the reader return in grant order, exactly HSL_GLB_RD_LAT
  // cycles after their grants, and only those are taken from the port.
  reg  [                LAT-1:0] own_q;
  wire                           returned;
  wire [              TAG_W-1:0] tag;
  wire [                    1:0] tag_kind;
  wire [             PASS_W-1:0] tag_pass;
  wire                           read_taken;
  wire                           taken_push;
  wire                           list_drop;
  wire                           record_push;
  wire                           codes_return;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           tag_valid;  // observed by the bound checker
  wire                           tag_in_ready;
  wire [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= {LAT{1'b0}};
    end else begin
      own_q <= {own_q[LAT-2:0], read_req && read_gnt};
    end
  end

  assign returned = own_q[LAT-1] && read_rvalid;
  assign read_own = own_q[LAT-1];

  reg             request_valid_q;
  reg [   GA-1:0] request_addr_q;
  reg [TAG_W-1:0] request_tag_q;

  hsl_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_req && read_gnt),
      .in_ready (tag_in_ready),
      .in_data  (request_tag_q),
      .out_valid(tag_valid),
      .out_ready(returned),
      .out_data (tag),
      .count    (tag_count)
  );

  assign tag_kind = tag[TAG_KIND_LSB+:2];
  assign tag_pass = tag[TAG_PASS_LSB+:PASS_W];
  assign read_taken = (read_rdata[HSL_FLT_PW_PATHS_LSB+:PW] > 6'd1) &&
      (read_rdata[HSL_FLT_PW_PASS_LSB+:PASS_W] == tag_pass);
  assign taken_push = returned && (tag_kind == KIND_LIST) && read_taken;
  assign list_drop = returned && (tag_kind == KIND_LIST) && !read_taken;
  assign record_push = returned && (tag_kind == KIND_RECORD);
  assign codes_return = returned && (tag_kind == KIND_CODES);

  // TAKEN QUEUE
  wire                taken_valid;
  wire                taken_pop;
  wire [ TAKEN_W-1:0] taken;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                taken_in_ready;
  wire [CREDIT_W-1:0] taken_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH  (TAKEN_W),
      .DEPTH  (CREDITS),
      .COUNT_W(CREDIT_W)
  ) u_taken (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(taken_push),
      .in_ready(taken_in_ready),
      .in_data({
        tag[ID_LSB+:HSL_PAIR_CNT_W],
        read_rdata[HSL_FLT_PW_WORDS_LSB+:LIST_W],
        read_rdata[KEEP_W-1:0]
      }),
      .out_valid(taken_valid),
      .out_ready(taken_pop),
      .out_data(taken),
      .count(taken_count)
  );

  // RECORD QUEUE
  wire                record_valid;
  wire                record_pop;
  wire [RECORD_W-1:0] record;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                record_in_ready;
  wire [CREDIT_W-1:0] record_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH  (RECORD_W),
      .DEPTH  (CREDITS),
      .COUNT_W(CREDIT_W)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_push),
      .in_ready(record_in_ready),
      .in_data({
        read_rdata[HSL_PREC_RANK_LSB+:HSL_ITEM_RANK_W],
        read_rdata[HSL_PREC_DIST_LSB+:HSL_DIST_W],
        tag[0+:TAG_PASS_LSB]
      }),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data(record),
      .count(record_count)
  );

  // RECORD ISSUE

  // Fields of the taken pair at the head of the queue
  wire [HSL_PAIR_CNT_W-1:0] head_index;
  wire [            PW-1:0] head_paths;
  wire                      head_bubble;
  wire [  HSL_ROW_ID_W-1:0] head_first_row;
  wire [            GA-1:0] head_record;
  wire [    HSL_QPOS_W-1:0] head_q_end_a;
  wire [    HSL_QPOS_W-1:0] head_gap;
  wire [       WORDS_W-1:0] head_words;
  wire [            GA-1:0] head_last;
  wire [         LEN_W-1:0] head_q_len;
  wire [               4:0] head_rows;

  assign head_index = taken[KEEP_W+LIST_W+:HSL_PAIR_CNT_W];
  assign head_paths = taken[HSL_FLT_PW_PATHS_LSB+:PW];
  assign head_bubble = taken[HSL_FLT_PW_BUBBLE_BIT];
  assign head_first_row = taken[HSL_FLT_PW_FIRST_ROW_LSB+:HSL_ROW_ID_W];
  assign head_record = taken[HSL_FLT_PW_REC_ADDR_LSB+:GA];
  assign head_q_end_a = taken[HSL_FLT_PW_Q_END_A_LSB+:HSL_QPOS_W];
  assign head_gap = taken[HSL_FLT_PW_GAP_LSB+:HSL_QPOS_W];
  assign head_words = taken[KEEP_W+:WORDS_W];
  assign head_last = taken[KEEP_W+HSL_FLT_PW_LAST_ADDR_LSB-HSL_FLT_PW_WORDS_LSB+:GA];
  assign head_q_len = (head_gap > {{(HSL_QPOS_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      head_gap[LEN_W-1:0];

  // A bubble's paths are verified in waves of up to R rows from its first
  // row, wrapping past the last row of the array to row 0.
  assign head_rows = !head_bubble ? 5'd0 :
      ({1'b0, head_paths} < {2'b0, ROW_COUNT}) ? head_paths[4:0] : ROW_COUNT;

  // Pair in work
  reg                 pair_valid_q;
  reg  [FIELDS_W-1:0] pair_fields_q;
  reg  [      PW-1:0] pair_final_q;  // index of the pair's last record
  reg  [      PW-1:0] record_index_q;  // next record to read
  reg  [      GA-1:0] record_addr_q;
  reg  [      GA-1:0] last_addr_q;
  reg                 codes_due_q;  // the last record's codes are still to be read
  reg                 codes_ready_q;
  reg  [ WORDS_W-1:0] words_q;
  reg  [  MORE_W-1:0] more_q;
  wire                record_can_issue;
  wire                record_issue;
  wire                final_issue;
  wire [  CODE_W-1:0] code;

  assign record_can_issue = pair_valid_q && (record_used_q < CREDIT_FULL) &&
      (codes_due_q || (record_index_q < LISTED) || codes_ready_q);
  assign final_issue = record_issue && !codes_due_q && (record_index_q == pair_final_q);
  assign taken_pop = taken_valid && table_room && (!pair_valid_q || final_issue);
  assign code = (record_index_q < LISTED) ? words_q[CODE_W-1:0] : more_q[CODE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q   <= 1'b0;
      pair_fields_q  <= {FIELDS_W{1'b0}};
      pair_final_q   <= {PW{1'b0}};
      record_index_q <= {PW{1'b0}};
      record_addr_q  <= {GA{1'b0}};
      last_addr_q    <= {GA{1'b0}};
      codes_due_q    <= 1'b0;
      codes_ready_q  <= 1'b0;
      words_q        <= {WORDS_W{1'b0}};
      more_q         <= {MORE_W{1'b0}};
    end else begin
      if (taken_pop) begin
        pair_valid_q   <= 1'b1;
        pair_fields_q  <= {head_rows, head_first_row, head_q_len, head_q_end_a, head_index};
        pair_final_q   <= head_paths - 6'd1;
        record_index_q <= {PW{1'b0}};
        record_addr_q  <= head_record;
        last_addr_q    <= head_last;
        codes_due_q    <= (head_paths > LISTED);
        codes_ready_q  <= 1'b0;
        words_q        <= head_words;
      end else if (final_issue) begin
        pair_valid_q <= 1'b0;
      end else if (record_issue && codes_due_q) begin
        codes_due_q <= 1'b0;
      end else if (record_issue) begin
        record_index_q <= record_index_q + 6'd1;
        record_addr_q  <= record_addr_q + {{(GA - CODE_W - 1) {1'b0}}, {1'b0, code} + 7'd2};
        if (record_index_q < LISTED) begin
          words_q <= {{CODE_W{1'b0}}, words_q[WORDS_W-1:CODE_W]};
        end else begin
          more_q <= {{CODE_W{1'b0}}, more_q[MORE_W-1:CODE_W]};
        end
      end

      // A pair waits at its record 4 for the codes, so they are its own.
      if (codes_return) begin
        codes_ready_q <= 1'b1;
        more_q        <= read_rdata[HSL_PREC_WORDS_LSB+:MORE_W];
      end
    end
  end

  // REQUEST REGISTER

  // A request is held until its grant. List issue and record issue take
  // turns when both can issue.
  reg  turn_q;  // the record issue goes first on a tie
  wire request_load;
  wire pick_record;
  wire pick_list;

  assign request_load = !request_valid_q || read_gnt;
  assign pick_record = record_can_issue && (!list_can_issue || turn_q);
  assign pick_list = list_can_issue && !pick_record;
  assign record_issue = request_load && pick_record;
  assign list_issue = request_load && pick_list;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
      turn_q          <= 1'b1;
    end else begin
      if (request_load) begin
        request_valid_q <= pick_record || pick_list;
      end
      if (request_load && record_can_issue && list_can_issue) begin
        turn_q <= !turn_q;
      end
    end
  end

  always @(posedge clk) begin
    if (record_issue) begin
      request_addr_q <= codes_due_q ? last_addr_q : record_addr_q;
      request_tag_q <= {
        codes_due_q ? KIND_CODES : KIND_RECORD, {PASS_W{1'b0}}, record_addr_q, pair_fields_q
      };
    end else if (list_issue) begin
      request_addr_q <= list_addr;
      request_tag_q <= {
        KIND_LIST, current_pass_q, list_addr, {(FIELDS_W - HSL_PAIR_CNT_W) {1'b0}}, list_index
      };
    end
  end

  assign read_req  = request_valid_q;
  assign read_addr = request_addr_q;

  // CREDITS
  // A read holds its credit from the cycle its request is formed until its
  // word leaves the reader's queue, or is dropped or used on return. A word
  // can return in the cycle another leaves its queue, so two credits may
  // come back at once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_used_q   <= {CREDIT_W{1'b0}};
      record_used_q <= {CREDIT_W{1'b0}};
    end else begin
      list_used_q <= list_used_q + {{(CREDIT_W - 1) {1'b0}}, list_issue} -
          {{(CREDIT_W - 1) {1'b0}}, list_drop} - {{(CREDIT_W - 1) {1'b0}}, taken_pop};
      record_used_q <= record_used_q + {{(CREDIT_W - 1) {1'b0}}, record_issue} -
          {{(CREDIT_W - 1) {1'b0}}, record_pop} - {{(CREDIT_W - 1) {1'b0}}, codes_return};
    end
  end

  // STEP CONTROL

  wire reads_idle;

  assign reads_idle = !list_active_q && !scan_valid_q && !mask_valid && !current_valid_q &&
      !pair_valid_q && (list_used_q == {CREDIT_W{1'b0}}) &&
      (record_used_q == {CREDIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      done_q        <= 1'b0;
      items_q       <= 16'd0;
      region_top_q  <= {GA{1'b0}};
      last_word_q   <= {MAP_ADDR_W{1'b0}};
      list_active_q <= 1'b0;
      pass_q        <= {PASS_W{1'b0}};
      passes_q      <= {HSL_FLT_PASSES{1'b0}};
      scan_q        <= {MAP_ADDR_W{1'b0}};
      scan_valid_q  <= 1'b0;
      scan_pass_q   <= {PASS_W{1'b0}};
      scan_word_q   <= {MAP_ADDR_W{1'b0}};
    end else begin
      done_q <= 1'b0;
      if (record_pop) begin
        items_q <= items_q + 16'd1;
      end

      // map scan
      scan_valid_q <= scan_read;
      if (scan_read) begin
        scan_pass_q <= pass_q;
        scan_word_q <= scan_q;
        if (scan_q != last_word_q) begin
          scan_q <= scan_q + 1'b1;
        end else if (later_passes != {HSL_FLT_PASSES{1'b0}}) begin
          scan_q <= {MAP_ADDR_W{1'b0}};
          pass_q <= next_pass;
        end else begin
          list_active_q <= 1'b0;
        end
      end

      case (state_q)
        ST_IDLE: begin
          if (start) begin
            items_q <= 16'd0;
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (pairs_written) begin
            region_top_q <= region_top;
            last_word_q   <= pair_count[INDEX_W+:MAP_ADDR_W] -
                {{(MAP_ADDR_W - 1) {1'b0}}, (pair_count[INDEX_W-1:0] == {INDEX_W{1'b0}})};
            list_active_q <= (pair_passes != {HSL_FLT_PASSES{1'b0}});
            pass_q <= first_pass;
            passes_q <= pair_passes;
            scan_q <= {MAP_ADDR_W{1'b0}};
            state_q <= (pair_passes == {HSL_FLT_PASSES{1'b0}}) ? ST_COLLECT : ST_READ;
          end
        end
        ST_READ: begin
          if (reads_idle) begin
            state_q <= ST_COLLECT;
          end
        end
        default: begin
          if ((results_q == items_q) && !fold_busy) begin
            done_q  <= 1'b1;
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign done = done_q;

  // ITEMS

  // Items wait here, so the records of a wave are read while the rows still
  // run the wave before it.
  wire                  buffer_room;
  wire [HSL_ITEM_W-1:0] buffer_item;

  assign record_pop = record_valid && buffer_room && path_room;

  /* verilator lint_off PINCONNECTEMPTY */
  hsl_fifo #(
      .WIDTH(HSL_ITEM_W),
      .DEPTH(ROWS)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_pop),
      .in_ready (buffer_room),
      .in_data  (buffer_item),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The pair field names the item's entry in the fold's path table.
  wire [HSL_DIST_W-1:0] record_dist;
  wire [        GA-1:0] record_addr;

  assign record_dist = record[RECORD_DIST_LSB+:HSL_DIST_W];
  assign record_addr = record[TAG_ADDR_LSB+:GA];

  assign buffer_item[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W] = record[ID_LSB+:HSL_ITEM_ID_W];
  assign buffer_item[HSL_ITEM_EDIT_BIT] = 1'b1;
  assign buffer_item[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W] = record[Q_START_LSB+:HSL_QPOS_W];
  assign buffer_item[HSL_ITEM_Q_LEN_LSB+:LEN_W] = record[Q_LEN_LSB+:LEN_W];
  assign buffer_item[HSL_ITEM_P_LEN_LSB+:LEN_W] = record_dist;
  assign buffer_item[HSL_ITEM_PATH_ADDR_LSB+:GA] = record_addr;
  assign buffer_item[HSL_ITEM_USE_PATH_BIT] = 1'b1;
  assign buffer_item[HSL_ITEM_REF_BASE_LSB+:HSL_ITEM_REF_BASE_W] = {HSL_ITEM_REF_BASE_W{1'b0}};
  assign buffer_item[HSL_ITEM_FIRST_ROW_LSB+:HSL_ITEM_FIRST_ROW_W] =
      record[FIRST_ROW_LSB+:HSL_ITEM_FIRST_ROW_W];
  assign buffer_item[HSL_ITEM_ROWS_LSB+:HSL_ITEM_ROWS_W] = record[ROWS_LSB+:HSL_ITEM_ROWS_W];
  assign buffer_item[HSL_ITEM_RANK_LSB+:HSL_ITEM_RANK_W] = record[RECORD_RANK_LSB+:HSL_ITEM_RANK_W];
  assign buffer_item[HSL_ITEM_PAIR_LSB+:HSL_ITEM_PAIR_W] = {
    {(HSL_ITEM_PAIR_W - HSL_FLT_EDIT_TAG_W) {1'b0}}, path_tag
  };
  assign buffer_item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W] = slot;
  assign buffer_item[HSL_ITEM_PARITY_BIT] = parity;
  assign buffer_item[HSL_ITEM_LAST_BIT] = 1'b0;

  // RESULT FOLD

  hsl_flt_edit_fold #(
      .ENTRIES(HSL_FLT_EDIT_PAIRS)
  ) u_fold (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .region_top      (region_top),
      .alloc_valid     (taken_pop),
      .alloc_pair      (head_index),
      .alloc_paths     (head_paths),
      .table_room      (table_room),
      .path_valid      (record_pop),
      .path_dist       (record_dist),
      .path_addr       (record_addr),
      .path_room       (path_room),
      .path_tag        (path_tag),
      .busy            (fold_busy),
      .results         (results_q),
      .pea_flt_ed_valid(pea_flt_ed_valid),
      .flt_pea_ed_ready(flt_pea_ed_ready),
      .pea_flt_ed      (pea_flt_ed),
      .pair_req        (pair_req),
      .pair_addr       (pair_addr),
      .pair_gnt        (pair_gnt),
      .pair_rvalid     (pair_rvalid),
      .glb_rdata       (glb_rdata),
      .update_req      (update_req),
      .update_addr     (update_addr),
      .update_wdata    (update_wdata),
      .update_gnt      (update_gnt)
  );

endmodule
