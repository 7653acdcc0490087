// PE row: folded dual gap-affine and edit-distance wavefront of one item.
module hsl_pea_row #(
    parameter integer ROW_INDEX = 0
) (
    clk,
    rst_n,
    cmd_job_ctx,
    item_valid,
    item_ready,
    item,
    sbuf_we,
    sbuf_path,
    sbuf_slot,
    sbuf_addr,
    sbuf_data,
    busy,
    spad_req,
    spad_we,
    spad_en,
    spad_addr,
    spad_wdata,
    spad_gnt,
    spad_rvalid,
    spad_rdata,
    alloc_valid,
    alloc_first,
    alloc_words,
    alloc_ready,
    alloc_overflow,
    alloc_base,
    ed_valid,
    ed_ready,
    ed,
    end_valid,
    end_ready,
    end_data,
    allow_item,
    pe_own,
    pe_src_load,
    pe_src,
    pe_q_len,
    pe_p_len,
    pe_compute,
    pe_extend,
    pe_fix,
    pe_fix_offset,
    pe_finish,
    pe_chain_busy,
    pe_lane_m,
    pe_lane_query,
    pe_wbuf
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_spad_word.vh"
  `include "hsl_pea_bank.vh"

  input wire clk;
  input wire rst_n;

  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;

  // ITEM AND SEQUENCE BUFFER
  input wire item_valid;
  output wire item_ready;
  input wire [HSL_ITEM_W-1:0] item;
  input wire sbuf_we;
  input wire sbuf_path;
  input wire sbuf_slot;
  input wire [3:0] sbuf_addr;
  input wire [HSL_DATA_W-1:0] sbuf_data;
  output wire busy;

  // SCRATCHPAD
  output wire spad_req;
  output wire spad_we;
  output wire [HSL_SPAD_REGIONS-1:0] spad_en;
  output wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_ADDR_W-1:0] spad_addr;
  output wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] spad_wdata;
  input wire spad_gnt;
  input wire spad_rvalid;
  // Offsets fill the low 192 bits of a word.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] spad_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire alloc_valid;
  output wire alloc_first;
  output wire [7:0] alloc_words;
  input wire alloc_ready;
  input wire alloc_overflow;
  input wire [HSL_SPAD_WORD_ADDR_W-1:0] alloc_base;

  // RESULTS
  output wire ed_valid;
  input wire ed_ready;
  output wire [HSL_EDR_W-1:0] ed;
  output wire end_valid;
  input wire end_ready;
  output wire [HSL_AEND_W-1:0] end_data;
  input wire allow_item;  // the array is not held by the chaining control

  // PE BANKS
  output wire pe_own;
  output wire pe_src_load;
  output wire [HSL_PE_SRC_W*HSL_PE_PER_ROW-1:0] pe_src;
  output wire [HSL_ITEM_LEN_W-1:0] pe_q_len;
  output wire [HSL_ITEM_LEN_W-1:0] pe_p_len;
  output wire pe_compute;
  output wire pe_extend;
  output wire [HSL_PE_PER_ROW-1:0] pe_fix;
  output wire [HSL_OFFSET_W*HSL_PE_PER_ROW-1:0] pe_fix_offset;
  output wire pe_finish;
  input wire pe_chain_busy;
  input wire [HSL_OFFSET_W*HSL_PE_PER_ROW-1:0] pe_lane_m;
  input wire [HSL_PE_POS_W*HSL_PE_PER_ROW-1:0] pe_lane_query;
  input wire [HSL_PE_WBUF_W*HSL_PE_PER_ROW-1:0] pe_wbuf;

  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer SCORE_W = 16;
  localparam integer QR_W = 12;  // extent as {q, r} with value 12q + r
  localparam integer SOURCES = 5;
  localparam integer ACCESSES = 7;
  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer DIR_DEPTH = HSL_SPAD_REGION_WORDS;
  localparam integer DIR_PTR_W = HSL_SPAD_WORD_ADDR_W + 1;
  localparam integer HALF_RING = HSL_SPAD_REGION_WORDS / 2;
  localparam integer JOB_CTX_ALL_W = (1 << HSL_SLOT_W) * HSL_JCTX_W;  // padded to every slot code


  // LOOKBACK SOURCES
  localparam integer SRC_MIS = 0;  // M at s-x
  localparam integer SRC_OPEN1 = 1;  // M at s-o1-e1
  localparam integer SRC_OPEN2 = 2;  // M at s-o2-e2
  localparam integer SRC_GAP1 = 3;  // I1 and D1 at s-e1
  localparam integer SRC_GAP2 = 4;  // I2 and D2 at s-e2
  localparam [2:0] LOOK_OPEN2 = 3'd2;
  localparam [2:0] LOOK_GAP2 = 3'd4;
  localparam [2:0] LOOK_DONE = 3'd5;
  localparam [LEN_W-1:0] MAX_BASES = HSL_ITEM_MAX_BASES[LEN_W-1:0];
  localparam [8:0] RING_WORDS = HSL_SPAD_REGION_WORDS[8:0];


  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DIR_LOOK = 4'd1;
  localparam [3:0] ST_DIR_WAIT = 4'd2;
  localparam [3:0] ST_EXTENT = 4'd3;
  localparam [3:0] ST_ALLOC = 4'd4;
  localparam [3:0] ST_FETCH = 4'd5;
  localparam [3:0] ST_COMPUTE = 4'd6;
  localparam [3:0] ST_EXTEND = 4'd7;
  localparam [3:0] ST_WRITE = 4'd8;
  localparam [3:0] ST_END = 4'd9;
  localparam [3:0] ST_TRAIL = 4'd10;

  // ITEM
  reg  [                     3:0] state_q;
  reg  [                    15:0] item_id_q;
  reg                             item_edit_q;
  reg  [               LEN_W-1:0] q_len_q;
  reg  [               LEN_W-1:0] p_len_q;
  reg  [                    11:0] item_pair_q;
  reg  [                     4:0] item_rank_q;
  reg                             item_last_q;
  reg                             buf_slot_q;
  reg                             gap2_on_q;
  reg  [                     8:0] delta_q       [0:SOURCES-1];
  reg  [             SCORE_W-1:0] score_q;
  reg                             overflow_q;
  reg                             first_alloc_q;

  // TRAILER
  reg  [HSL_SPAD_WORD_ADDR_W-1:0] first_base_q;
  reg  [  HSL_STRAIL_WORDS_W-1:0] item_words_q;
  reg  [   HSL_STRAIL_PASS_W-1:0] end_pass_q;
  reg  [   HSL_STRAIL_LANE_W-1:0] end_lane_q;
  wire                            trail_needed;

  wire                            item_take;
  // Only the penalty fields of the job context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       JOB_CTX_ALL_W-1:0] job_ctx_all;
  wire [          HSL_JCTX_W-1:0] item_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          HSL_SLOT_W-1:0] item_slot;
  wire [               LEN_W-1:0] item_q_len;
  wire [               LEN_W-1:0] item_p_len;
  wire                            item_too_long;

  assign item_take = item_valid && item_ready;
  assign item_slot = item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W];
  // Slot codes past the last job read zeros, so the select stays inside the vector.
  assign job_ctx_all = {{((1 << HSL_SLOT_W) - HSL_NUM_SLOTS) * HSL_JCTX_W{1'b0}}, cmd_job_ctx};
  assign item_ctx = job_ctx_all[item_slot*HSL_JCTX_W+:HSL_JCTX_W];
  assign item_q_len = item[HSL_ITEM_Q_LEN_LSB+:LEN_W];
  assign item_p_len = item[HSL_ITEM_P_LEN_LSB+:LEN_W];
  assign item_too_long = (item_q_len > MAX_BASES) || (item_p_len > MAX_BASES);

  // DIRECTORY
  // One entry per score at which M exists: extents, gap existence and word base.
  reg         [           DIR_PTR_W-1:0] dir_wr_ptr_q;
  reg         [           DIR_PTR_W-1:0] src_ptr_q         [ 0:SOURCES-1];
  reg         [       HSL_ROW_DIR_W-1:0] src_entry_q       [ 0:SOURCES-1];
  reg         [             SOURCES-1:0] src_cached_q;
  reg         [                     2:0] look_src_q;

  wire                                   dir_rd_en;
  wire        [           DIR_PTR_W-2:0] dir_rd_addr;
  wire        [       HSL_ROW_DIR_W-1:0] dir_rd_data;
  wire                                   dir_wr_en;
  wire        [       HSL_ROW_DIR_W-1:0] dir_wr_data;

  // CURRENT SCORE
  reg         [                QR_W-1:0] cur_h_q;
  reg         [                QR_W-1:0] cur_hid1_q;
  reg         [                QR_W-1:0] cur_hid2_q;
  reg                                    cur_g1_q;
  reg                                    cur_g2_q;
  reg         [                     7:0] cur_words_q;
  reg         [                     7:0] prev_words_q;
  reg         [HSL_SPAD_WORD_ADDR_W-1:0] cur_base_q;
  reg         [                     7:0] pass_q;

  // FETCH WINDOWS
  reg                                    src_on_q          [0:ACCESSES-1];

  // PICKED SOURCES
  reg                                    pick_ready_q;

  // WRITE BUFFER
  // A finished pass waits in the write banks of the PEs for its slot while
  // the next pass extends.
  reg                                    wpend_q;
  reg         [                     7:0] wpass_q;
  reg         [HSL_SPAD_WORD_ADDR_W-1:0] wr_addr_q;

  integer                                i;

  // DIRECTORY LOOKUP
  // Each source keeps a pointer that only moves forward, so finding the
  // entry of score s - delta costs at most one step per score.
  wire signed [             SCORE_W+1:0] look_target;
  wire                                   look_enabled;
  wire                                   look_in_range;
  wire        [             SCORE_W-1:0] look_cached_score;

  // Source under lookup
  reg         [                     8:0] look_delta;
  reg         [             SCORE_W-1:0] look_score;
  reg                                    look_cached;
  reg         [           DIR_PTR_W-1:0] look_ptr;

  always @(*) begin
    look_delta  = 9'd0;
    look_score  = {SCORE_W{1'b0}};
    look_cached = 1'b0;
    look_ptr    = {DIR_PTR_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (look_src_q == i[2:0]) begin
        look_delta  = delta_q[i];
        look_score  = src_entry_q[i][HSL_ROW_DIR_SCORE_LSB+:SCORE_W];
        look_cached = src_cached_q[i];
        look_ptr    = src_ptr_q[i];
      end
    end
  end

  assign look_enabled = (look_src_q == LOOK_OPEN2 || look_src_q == LOOK_GAP2) ? gap2_on_q : 1'b1;
  assign look_target = $signed({2'b00, score_q}) - $signed({9'd0, look_delta});
  assign look_in_range = look_enabled && (look_target >= 0) && (score_q != 0);
  assign look_cached_score = look_score;

  assign dir_rd_en = (state_q == ST_DIR_LOOK) && (look_src_q < LOOK_DONE) && look_in_range &&
      !look_cached && (look_ptr != dir_wr_ptr_q);
  assign dir_rd_addr = look_ptr[DIR_PTR_W-2:0];

  // EXTENTS OF THE NEW SCORE
  wire [              SOURCES-1:0] src_match;
  wire [              SOURCES-1:0] new_src_on;
  wire                             new_g1;
  wire                             new_g2;
  wire [                 QR_W-1:0] new_hid1;
  wire [                 QR_W-1:0] new_hid2;
  wire                             new_m;
  wire [                 QR_W-1:0] new_h;
  wire [                      7:0] new_words;
  wire [           10*SOURCES-1:0] align_dq_bus;
  wire [            4*SOURCES-1:0] align_dr_bus;
  wire [            8*SOURCES-1:0] start_words_bus;
  wire [                 QR_W-1:0] cur_h_value;
  wire [HSL_ROW_DIR_W*SOURCES-1:0] entries;
  wire [            9*SOURCES-1:0] deltas;

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_entry
      assign entries[source*HSL_ROW_DIR_W+:HSL_ROW_DIR_W] = src_entry_q[source];
      assign deltas[source*9+:9] = delta_q[source];
    end
  endgenerate

  hsl_pea_row_extent u_extent (
      .entries    (entries),
      .cached     (src_cached_q),
      .deltas     (deltas),
      .score      (score_q),
      .gap2_on    (gap2_on_q),
      .cur_h      (cur_h_q),
      .src_match  (src_match),
      .src_on     (new_src_on),
      .new_g1     (new_g1),
      .new_g2     (new_g2),
      .new_hid1   (new_hid1),
      .new_hid2   (new_hid2),
      .new_m      (new_m),
      .new_h      (new_h),
      .new_words  (new_words),
      .align_dq   (align_dq_bus),
      .align_dr   (align_dr_bus),
      .start_words(start_words_bus),
      .cur_h_value(cur_h_value)
  );

  // ALLOCATION
  wire                            ed_over;
  wire                            alloc_done;
  wire                            alloc_bad;
  wire [HSL_SPAD_WORD_ADDR_W-1:0] score_base;

  assign ed_over = ({1'b0, cur_words_q} + {1'b0, prev_words_q}) > RING_WORDS;
  assign alloc_done = (state_q == ST_ALLOC) && (item_edit_q || alloc_ready);
  assign alloc_bad = item_edit_q ? ed_over : alloc_overflow;
  assign score_base = item_edit_q ? (score_q[0] ? HALF_RING[HSL_SPAD_WORD_ADDR_W-1:0] : 0) :
      alloc_base;

  assign dir_wr_en = alloc_done && !alloc_bad;
  assign dir_wr_data = {score_base, cur_hid2_q, cur_g2_q, cur_hid1_q, cur_g1_q, cur_h_q, score_q};

  hsl_ram_1r1w #(
      .WIDTH(HSL_ROW_DIR_W),
      .DEPTH(DIR_DEPTH)
  ) u_dir (
      .clk    (clk),
      .rd_en  (dir_rd_en),
      .rd_addr(dir_rd_addr),
      .rd_data(dir_rd_data),
      .wr_en  (dir_wr_en),
      .wr_addr(dir_wr_ptr_q[DIR_PTR_W-2:0]),
      .wr_data(dir_wr_data)
  );

  // FETCH ROUNDS
  wire [            SOURCES-1:0] src_enable;
  wire [         AW*SOURCES-1:0] src_base_bus;
  wire [          8*SOURCES-1:0] link_dq;
  wire [          4*SOURCES-1:0] link_dr;
  wire [          8*SOURCES-1:0] link_words;
  wire [         AW*SOURCES-1:0] link_base;
  wire                           fetch_active;
  wire [                    7:0] fetch_pass;
  wire                           fetch_issue;
  wire                           fetch_go;
  wire                           fetch_last;
  wire [           ACCESSES-1:0] pend_mask;
  wire [           ACCESSES-1:0] null_mask;
  wire [   HSL_SPAD_REGIONS-1:0] read_en;
  wire [HSL_SPAD_REGIONS*AW-1:0] read_addr;
  wire                           fetch_start;
  wire                           fetch_stop;
  wire                           end_hit;
  wire                           start_pass;

  assign src_enable = {src_on_q[5], src_on_q[3], src_on_q[2], src_on_q[1], src_on_q[0]};
  assign fetch_start = (state_q == ST_ALLOC) && alloc_done && !alloc_bad;
  assign fetch_stop = (((state_q == ST_EXTEND) && wpend_q) || (state_q == ST_WRITE)) && spad_gnt &&
      end_hit;

  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      assign src_base_bus[source*AW+:AW] = src_entry_q[source][HSL_ROW_DIR_BASE_LSB+:AW];
    end
  endgenerate

  hsl_pea_row_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (state_q == ST_ALLOC),
      .src_match  (src_match),
      .src_enable (src_enable),
      .align_dq   (align_dq_bus),
      .align_dr   (align_dr_bus),
      .src_words  (start_words_bus),
      .src_base   (src_base_bus),
      .start      (fetch_start),
      .next       (start_pass),
      .stop       (fetch_stop),
      .cur_words  (cur_words_q),
      .allow      (!wpend_q && ((state_q == ST_FETCH) || (state_q == ST_EXTEND))),
      .spad_gnt   (spad_gnt),
      .spad_rvalid(spad_rvalid),
      .active     (fetch_active),
      .pass       (fetch_pass),
      .issue      (fetch_issue),
      .go         (fetch_go),
      .last       (fetch_last),
      .pend_mask  (pend_mask),
      .null_mask  (null_mask),
      .read_en    (read_en),
      .read_addr  (read_addr),
      .link_dq    (link_dq),
      .link_dr    (link_dr),
      .link_words (link_words),
      .link_base  (link_base)
  );

  // PE SOURCES
  // Source picks go into the PE source banks once the windows have settled,
  // which takes the lane select and the gap maxima out of the compute cycle.
  // The first load of an item waits until no chaining operation is left in
  // the PEs of the row, because the source bank is the window entry there.
  reg  pe_own_q;
  wire pe_free;
  wire window_settled;

  assign pe_free = pe_own_q || !pe_chain_busy;
  assign window_settled = (pend_mask == {ACCESSES{1'b0}}) && !fetch_active && pe_free;

  // WINDOWS AND PICKS
  hsl_pea_row_pick u_pick (
      .clk       (clk),
      .rd_data   (spad_rdata),
      .rd_valid  (spad_rvalid),
      .pend_mask (pend_mask),
      .null_mask (null_mask),
      .src_shift (link_dr),
      .fetch_pass(fetch_pass),
      .cur_h     (cur_h_value),
      .score_zero(score_q == {SCORE_W{1'b0}}),
      .pe_src    (pe_src)
  );

  assign pe_own = pe_own_q;
  assign pe_src_load = window_settled;
  assign pe_q_len = q_len_q;
  assign pe_p_len = p_len_q;

  // SOURCE LINKS
  // Traceback follows these from a word to the words of its source scores.
  wire [HSL_SLINK_W*SOURCES-1:0] links;

  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_link
      assign links[source*HSL_SLINK_W+:HSL_SLINK_W] = {
        link_dr[source*4+:4],
        link_dq[source*8+:HSL_SLINK_DQ_W],
        link_words[source*8+:8],
        link_base[source*AW+:AW],
        src_enable[source]
      };
    end
  endgenerate

  // WRITE WORDS AND END CELL
  wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] write_words;
  wire [               HSL_STRAIL_LANE_W-1:0] end_lane;

  hsl_pea_row_word u_word (
      .wbuf      (pe_wbuf),
      .q_len     (q_len_q),
      .p_len     (p_len_q),
      .links     (links),
      .origin    (score_q == {SCORE_W{1'b0}}),
      .gap1      (cur_g1_q),
      .gap2      (cur_g2_q),
      .trail     (state_q == ST_TRAIL),
      .end_base  (cur_base_q),
      .end_pass  (end_pass_q),
      .end_lane_q(end_lane_q),
      .item_words(item_words_q),
      .words     (write_words),
      .end_hit   (end_hit),
      .end_lane  (end_lane)
  );

  // PASS START
  wire ext_done;
  // A pass starts from the compute state, or straight from the write of the
  // previous pass when its source words are already in.
  wire pass_finish;
  wire pass_overlap;
  wire next_ready;

  assign next_ready = window_settled && pick_ready_q && (pass_q + 8'd1 != cur_words_q);
  assign pass_finish = (state_q == ST_EXTEND) && ext_done &&
      !(fetch_issue && !spad_gnt) && !wpend_q;
  assign pass_overlap = pass_finish && next_ready;
  assign start_pass = ((state_q == ST_COMPUTE) && window_settled && pick_ready_q) ||
      ((state_q == ST_WRITE) && spad_gnt && !end_hit && next_ready) || pass_overlap;

  assign pe_compute = start_pass;
  assign pe_extend = (state_q == ST_EXTEND);
  assign pe_finish = pass_finish;

  // EXTENSION
  hsl_pea_row_ext u_ext (
      .clk       (clk),
      .rst_n     (rst_n),
      .sbuf_we   (sbuf_we),
      .sbuf_path (sbuf_path),
      .sbuf_slot (sbuf_slot),
      .sbuf_addr (sbuf_addr),
      .sbuf_data (sbuf_data),
      .read_slot (buf_slot_q),
      .take      (item_take),
      .q_len     (q_len_q),
      .p_len     (p_len_q),
      .start     (start_pass),
      .extending (state_q == ST_EXTEND),
      .lane_m    (pe_lane_m),
      .lane_query(pe_lane_query),
      .done      (ext_done),
      .fix       (pe_fix),
      .fix_offset(pe_fix_offset)
  );

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      pe_own_q      <= 1'b0;
      item_id_q     <= 16'd0;
      item_edit_q   <= 1'b0;
      q_len_q       <= {LEN_W{1'b0}};
      p_len_q       <= {LEN_W{1'b0}};
      item_pair_q   <= 12'd0;
      item_rank_q   <= 5'd0;
      item_last_q   <= 1'b0;
      buf_slot_q    <= 1'b0;
      gap2_on_q     <= 1'b0;
      score_q       <= {SCORE_W{1'b0}};
      overflow_q    <= 1'b0;
      first_alloc_q <= 1'b0;
      first_base_q  <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
      item_words_q  <= {HSL_STRAIL_WORDS_W{1'b0}};
      end_pass_q    <= {HSL_STRAIL_PASS_W{1'b0}};
      end_lane_q    <= {HSL_STRAIL_LANE_W{1'b0}};
      dir_wr_ptr_q  <= {DIR_PTR_W{1'b0}};
      src_cached_q  <= {SOURCES{1'b0}};
      look_src_q    <= 3'd0;
      cur_h_q       <= {QR_W{1'b0}};
      cur_hid1_q    <= {QR_W{1'b0}};
      cur_hid2_q    <= {QR_W{1'b0}};
      cur_g1_q      <= 1'b0;
      cur_g2_q      <= 1'b0;
      cur_words_q   <= 8'd0;
      prev_words_q  <= 8'd0;
      cur_base_q    <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
      pass_q        <= 8'd0;
      wpend_q       <= 1'b0;
      wpass_q       <= 8'd0;
      for (i = 0; i < SOURCES; i = i + 1) begin
        delta_q[i]   <= 9'd1;
        src_ptr_q[i] <= {DIR_PTR_W{1'b0}};
      end
      wr_addr_q <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
      for (i = 0; i < ACCESSES; i = i + 1) begin
        src_on_q[i] <= 1'b0;
      end
      pick_ready_q <= 1'b0;
    end else begin
      pick_ready_q <= window_settled && !start_pass;
      if (state_q == ST_IDLE) begin
        pe_own_q <= 1'b0;
      end else if (window_settled) begin
        pe_own_q <= 1'b1;
      end

      if (wpend_q && spad_gnt) begin
        wpend_q <= 1'b0;
      end

      case (state_q)

        // ITEM START
        ST_IDLE: begin
          if (item_take) begin
            item_id_q     <= item[HSL_ITEM_ID_LSB+:16];
            item_edit_q   <= item[HSL_ITEM_EDIT_BIT];
            q_len_q       <= item_q_len;
            p_len_q       <= item_p_len;
            item_pair_q   <= item[HSL_ITEM_PAIR_LSB+:12];
            item_rank_q   <= item[HSL_ITEM_RANK_LSB+:5];
            item_last_q   <= item[HSL_ITEM_LAST_BIT];
            score_q       <= {SCORE_W{1'b0}};
            overflow_q    <= item_too_long;
            first_alloc_q <= 1'b1;
            item_words_q  <= {HSL_STRAIL_WORDS_W{1'b0}};
            prev_words_q  <= 8'd0;
            look_src_q    <= 3'd0;
            src_cached_q  <= {SOURCES{1'b0}};
            for (i = 0; i < SOURCES; i = i + 1) begin
              src_ptr_q[i] <= dir_wr_ptr_q;
            end
            if (item[HSL_ITEM_EDIT_BIT]) begin
              gap2_on_q          <= 1'b0;
              delta_q[SRC_MIS]   <= 9'd1;
              delta_q[SRC_OPEN1] <= 9'd1;
              delta_q[SRC_OPEN2] <= 9'd1;
              delta_q[SRC_GAP1]  <= 9'd1;
              delta_q[SRC_GAP2]  <= 9'd1;
            end else begin
              gap2_on_q <= 1'b1;
              delta_q[SRC_MIS] <= {1'b0, item_ctx[HSL_JD_X_LSB+:HSL_PEN_W]};
              delta_q[SRC_OPEN1]  <= {1'b0, item_ctx[HSL_JD_O1_LSB+:HSL_PEN_W]} +
                  {1'b0, item_ctx[HSL_JD_E1_LSB+:HSL_PEN_W]};
              delta_q[SRC_OPEN2]  <= {1'b0, item_ctx[HSL_JD_O2_LSB+:HSL_PEN_W]} +
                  {1'b0, item_ctx[HSL_JD_E2_LSB+:HSL_PEN_W]};
              delta_q[SRC_GAP1] <= {1'b0, item_ctx[HSL_JD_E1_LSB+:HSL_PEN_W]};
              delta_q[SRC_GAP2] <= {1'b0, item_ctx[HSL_JD_E2_LSB+:HSL_PEN_W]};
            end
            state_q <= item_too_long ? ST_END : ST_DIR_LOOK;
          end
        end

        // LOOKBACK
        ST_DIR_LOOK: begin
          if (look_src_q == LOOK_DONE) begin
            state_q <= ST_EXTENT;
          end else if (!look_in_range) begin
            look_src_q <= look_src_q + 3'd1;
          end else if (!look_cached) begin
            if (look_ptr != dir_wr_ptr_q) begin
              state_q <= ST_DIR_WAIT;
            end else begin
              look_src_q <= look_src_q + 3'd1;
            end
          end else if ({2'b00, look_cached_score} < look_target) begin
            src_ptr_q[look_src_q]    <= look_ptr + 1'b1;
            src_cached_q[look_src_q] <= 1'b0;
          end else begin
            look_src_q <= look_src_q + 3'd1;
          end
        end

        ST_DIR_WAIT: begin
          src_entry_q[look_src_q]  <= dir_rd_data;
          src_cached_q[look_src_q] <= 1'b1;
          state_q                  <= ST_DIR_LOOK;
        end

        // EXTENTS
        ST_EXTENT: begin
          look_src_q <= 3'd0;
          if (!new_m) begin
            if (score_q == {SCORE_W{1'b1}}) begin
              overflow_q <= 1'b1;
              state_q    <= trail_needed ? ST_TRAIL : ST_END;
            end else begin
              score_q <= score_q + 1'b1;
              state_q <= ST_DIR_LOOK;
            end
          end else begin
            cur_h_q     <= new_h;
            cur_hid1_q  <= new_hid1;
            cur_hid2_q  <= new_hid2;
            cur_g1_q    <= new_g1;
            cur_g2_q    <= new_g2;
            cur_words_q <= new_words;
            src_on_q[0] <= new_src_on[SRC_MIS];
            src_on_q[1] <= new_src_on[SRC_OPEN1];
            src_on_q[2] <= new_src_on[SRC_OPEN2];
            src_on_q[3] <= new_src_on[SRC_GAP1];
            src_on_q[4] <= new_src_on[SRC_GAP1];
            src_on_q[5] <= new_src_on[SRC_GAP2];
            src_on_q[6] <= new_src_on[SRC_GAP2];
            state_q     <= ST_ALLOC;
          end
        end

        // WORDS OF THE SCORE
        ST_ALLOC: begin
          if (alloc_done) begin
            first_alloc_q <= 1'b0;
            if (alloc_bad) begin
              overflow_q <= 1'b1;
              state_q    <= trail_needed ? ST_TRAIL : ST_END;
            end else begin
              if (first_alloc_q) begin
                first_base_q <= score_base;
              end
              if (!item_edit_q) begin
                item_words_q <= item_words_q + cur_words_q;
              end
              prev_words_q <= cur_words_q;
              cur_base_q   <= score_base;
              dir_wr_ptr_q <= dir_wr_ptr_q + 1'b1;
              pass_q       <= 8'd0;
              state_q      <= ST_FETCH;
            end
          end
        end

        // SOURCE WORDS
        ST_FETCH: begin
          if (fetch_go && fetch_last) begin
            state_q <= ST_COMPUTE;
          end
        end

        // WAVEFRONT COMPUTE
        ST_COMPUTE: begin
          // Handled under PASS START.
        end

        // EXTEND
        ST_EXTEND: begin

          // The finished pass moves to the write buffer. The next pass of the
          // score starts at once when its words are in, and the write takes
          // its slot during that pass.
          if (pass_finish) begin
            wpend_q   <= 1'b1;
            wpass_q   <= pass_q;
            wr_addr_q <= cur_base_q + pass_q[HSL_SPAD_WORD_ADDR_W-1:0];
            if (pass_overlap) begin
              pass_q <= pass_q + 8'd1;
            end else begin
              state_q <= ST_WRITE;
            end
          end

          // An overlapped write that ends the item drops the pass behind it.
          if (wpend_q && spad_gnt && end_hit) begin
            end_pass_q <= wpass_q;
            end_lane_q <= end_lane;
            state_q    <= item_edit_q ? ST_END : ST_TRAIL;
          end
        end

        // STORE THE PASS
        ST_WRITE: begin
          if (spad_gnt) begin
            if (end_hit) begin
              end_pass_q <= wpass_q;
              end_lane_q <= end_lane;
              state_q    <= item_edit_q ? ST_END : ST_TRAIL;
            end else if (pass_q + 8'd1 == cur_words_q) begin
              score_q <= score_q + 1'b1;
              state_q <= ST_DIR_LOOK;
            end else begin
              // With the next pass already fetched, its compute shares this cycle.
              pass_q  <= pass_q + 8'd1;
              state_q <= fetch_active ? ST_FETCH : ST_COMPUTE;
            end
          end
        end

        // ITEM TRAILER
        ST_TRAIL: begin
          if (spad_gnt) begin
            state_q <= ST_END;
          end
        end

        // ITEM END
        ST_END: begin
          if ((item_edit_q && ed_ready) || (!item_edit_q && end_ready)) begin
            buf_slot_q <= !buf_slot_q;
            state_q    <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      // PASS START
      if (start_pass) begin
        state_q <= ST_EXTEND;
      end
    end
  end

  // SCRATCHPAD PORT
  // An alignment item that holds words leaves a trailer for traceback.
  assign trail_needed = !item_edit_q && (item_words_q != {HSL_STRAIL_WORDS_W{1'b0}});

  reg     [                     HSL_SPAD_REGIONS-1:0] bank_en;
  integer                                             g;

  reg     [HSL_SPAD_REGIONS*HSL_SPAD_WORD_ADDR_W-1:0] bank_addr;

  always @(*) begin
    bank_en   = {HSL_SPAD_REGIONS{1'b0}};
    bank_addr = {HSL_SPAD_REGIONS{wr_addr_q}};
    if (state_q == ST_TRAIL) begin
      bank_en[HSL_SPAD_REGION_I1] = 1'b1;
      bank_addr[HSL_SPAD_REGION_I1*HSL_SPAD_WORD_ADDR_W+:HSL_SPAD_WORD_ADDR_W] = first_base_q;
    end else if (wpend_q) begin
      bank_en = item_edit_q ? 5'b00111 : 5'b11111;
    end else begin
      bank_en = read_en;
      for (g = 0; g < HSL_SPAD_REGIONS; g = g + 1) begin
        if (read_en[g]) begin
          bank_addr[g*AW+:AW] = read_addr[g*AW+:AW];
        end
      end
    end
  end

  assign spad_req = fetch_issue || wpend_q || (state_q == ST_TRAIL);
  assign spad_we = wpend_q || (state_q == ST_TRAIL);
  assign spad_en = bank_en;
  assign spad_addr = bank_addr;
  assign spad_wdata = write_words;

  assign alloc_valid = (state_q == ST_ALLOC) && !item_edit_q;
  assign alloc_first = first_alloc_q;
  assign alloc_words = cur_words_q;

  // OUTPUTS
  assign item_ready = (state_q == ST_IDLE) && allow_item;
  assign busy = (state_q != ST_IDLE);

  assign ed_valid = (state_q == ST_END) && item_edit_q;
  assign ed[HSL_EDR_ID_LSB+:16] = item_id_q;
  assign ed[HSL_EDR_PAIR_LSB+:12] = item_pair_q;
  assign ed[HSL_EDR_RANK_LSB+:5] = item_rank_q;
  assign ed[HSL_EDR_DIST_LSB+:16] = score_q;
  assign ed[HSL_EDR_OVERFLOW_BIT] = overflow_q;

  assign end_valid = (state_q == ST_END) && !item_edit_q;
  assign end_data[HSL_AEND_ID_LSB+:16] = item_id_q;
  assign end_data[HSL_AEND_ROW_LSB+:HSL_ROW_ID_W] = ROW_INDEX[HSL_ROW_ID_W-1:0];
  assign end_data[HSL_AEND_SCORE_LSB+:16] = score_q;
  assign end_data[HSL_AEND_OVERFLOW_BIT] = overflow_q;
  assign end_data[HSL_AEND_Q_LEN_LSB+:LEN_W] = q_len_q;
  assign end_data[HSL_AEND_P_LEN_LSB+:LEN_W] = p_len_q;
  assign end_data[HSL_AEND_LAST_BIT] = item_last_q;

endmodule
