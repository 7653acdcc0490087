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

  localparam integer PES = HSL_PE_PER_ROW;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer DIAG_W = HSL_PE_DIAG_W;
  localparam integer POS_W = HSL_PE_POS_W;
  localparam integer SCORE_W = 16;
  localparam integer QR_W = 12;  // extent as {q, r} with value 12q + r
  localparam integer WORD_LANES_W = PES * OFF_W;
  localparam integer WINDOW_W = 3 * WORD_LANES_W;
  localparam integer SOURCES = 5;
  localparam integer ACCESSES = 7;
  localparam integer EXT_LANES = 3;
  localparam integer DIAGS_PER_LANE = PES / EXT_LANES;
  localparam integer DIR_DEPTH = HSL_SPAD_REGION_WORDS;
  localparam integer DIR_PTR_W = HSL_SPAD_WORD_ADDR_W + 1;
  localparam integer HALF_RING = HSL_SPAD_REGION_WORDS / 2;
  localparam integer JOB_CTX_ALL_W = (1 << HSL_SLOT_W) * HSL_JCTX_W;  // padded to every slot code

  localparam signed [OFF_W-1:0] NULL_OFFSET = -(1 <<< (OFF_W - 2));

  // LOOKBACK SOURCES
  localparam integer SRC_MIS = 0;  // M at s-x
  localparam integer SRC_OPEN1 = 1;  // M at s-o1-e1
  localparam integer SRC_OPEN2 = 2;  // M at s-o2-e2
  localparam integer SRC_GAP1 = 3;  // I1 and D1 at s-e1
  localparam integer SRC_GAP2 = 4;  // I2 and D2 at s-e2
  localparam [2:0] LOOK_OPEN2 = 3'd2;
  localparam [2:0] LOOK_GAP2 = 3'd4;
  localparam [2:0] LOOK_DONE = 3'd5;
  localparam [2:0] LANE_DIAGS = 3'd4;
  localparam [LEN_W-1:0] MAX_BASES = HSL_ITEM_MAX_BASES[LEN_W-1:0];
  localparam [8:0] RING_WORDS = HSL_SPAD_REGION_WORDS[8:0];

  // DIRECTORY ENTRY
  localparam integer DIR_SCORE_LSB = 0;
  localparam integer DIR_H_LSB = 16;
  localparam integer DIR_G1_BIT = 28;
  localparam integer DIR_HID1_LSB = 29;
  localparam integer DIR_G2_BIT = 41;
  localparam integer DIR_HID2_LSB = 42;
  localparam integer DIR_BASE_LSB = 54;
  localparam integer DIR_W = 61;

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

  // EXTENT ARITHMETIC
  function [QR_W-1:0] qr_inc;
    input [QR_W-1:0] a;
    begin
      qr_inc = (a[3:0] == 4'd11) ? {a[11:4] + 8'd1, 4'd0} : {a[11:4], a[3:0] + 4'd1};
    end
  endfunction

  function [QR_W-1:0] qr_max;
    input [QR_W-1:0] a;
    input [QR_W-1:0] b;
    begin
      qr_max = (a > b) ? a : b;
    end
  endfunction

  // Words of an M extent [-H, H]: ceil((2H + 1) / 12) = 2q + 1, plus 1 when r >= 6.
  // Saturates at 255, which is past the ring and so always overflows.
  function [7:0] qr_words;
    input [QR_W-1:0] a;
    reg [9:0] wide;
    begin
      wide = {1'b0, a[11:4], 1'b0} + ((a[3:0] >= 4'd6) ? 10'd2 : 10'd1);
      qr_words = (wide > 10'd255) ? 8'd255 : wide[7:0];
    end
  endfunction

  function [QR_W-1:0] qr_value;
    input [QR_W-1:0] a;
    begin
      qr_value = {1'b0, a[11:4], 3'b000} + {2'b00, a[11:4], 2'b00} + {8'd0, a[3:0]};
    end
  endfunction

  // The window is padded to 64 lanes so that every 6-bit index stays inside it.
  function signed [OFF_W-1:0] pick;
    input [WINDOW_W-1:0] window;
    input [5:0] index;
    reg [64*OFF_W-1:0] padded;
    begin
      padded = {{(64 * OFF_W - WINDOW_W) {1'b0}}, window};
      pick   = padded[index*OFF_W+:OFF_W];
    end
  endfunction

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
  reg        [           DIR_PTR_W-1:0] dir_wr_ptr_q;
  reg        [           DIR_PTR_W-1:0] src_ptr_q        [  0:SOURCES-1];
  reg        [               DIR_W-1:0] src_entry_q      [  0:SOURCES-1];
  reg        [             SOURCES-1:0] src_cached_q;
  reg        [                     2:0] look_src_q;

  wire                                  dir_rd_en;
  wire       [           DIR_PTR_W-2:0] dir_rd_addr;
  wire       [               DIR_W-1:0] dir_rd_data;
  wire                                  dir_wr_en;
  wire       [               DIR_W-1:0] dir_wr_data;

  // CURRENT SCORE
  reg        [                QR_W-1:0] cur_h_q;
  reg        [                QR_W-1:0] cur_hid1_q;
  reg        [                QR_W-1:0] cur_hid2_q;
  reg                                   cur_g1_q;
  reg                                   cur_g2_q;
  reg        [                     7:0] cur_words_q;
  reg        [                     7:0] prev_words_q;
  reg        [HSL_SPAD_WORD_ADDR_W-1:0] cur_base_q;
  reg        [                     7:0] pass_q;

  // FETCH WINDOWS
  reg        [            WINDOW_W-1:0] window_q         [ 0:ACCESSES-1];
  reg                                   src_on_q         [ 0:ACCESSES-1];
  reg signed [                     9:0] src_dq_q         [  0:SOURCES-1];
  reg        [                     3:0] src_dr_q         [  0:SOURCES-1];
  reg        [                     7:0] src_words_q      [  0:SOURCES-1];
  reg        [HSL_SPAD_WORD_ADDR_W-1:0] src_base_q       [  0:SOURCES-1];
  reg                                   fetch_active_q;
  reg        [                     7:0] fetch_pass_q;
  reg        [                     1:0] fetch_slot_q;
  reg        [                     1:0] fetch_step_q;
  reg                                   fetch_prologue_q;
  reg        [            ACCESSES-1:0] pend_mask_q;

  // LANES
  reg        [                     2:0] ext_count_q      [0:EXT_LANES-1];
  reg        [                 PES-1:0] ext_sel_q;
  reg                                   ext_first_q;

  // EXTEND POSITION
  // A diagonal that continues moves by exactly 16 bases, so its next compare
  // starts from these registers while the run of the last one is added.
  reg signed [               OFF_W-1:0] ext_h_q          [0:EXT_LANES-1];
  reg signed [               POS_W-1:0] ext_v_q          [0:EXT_LANES-1];
  reg signed [               POS_W-1:0] ext_path_left_q  [0:EXT_LANES-1];
  reg signed [               POS_W-1:0] ext_query_left_q [0:EXT_LANES-1];
  reg        [           EXT_LANES-1:0] fix_valid_q;
  reg        [                 PES-1:0] fix_sel_q;
  reg signed [               OFF_W-1:0] fix_h_q          [0:EXT_LANES-1];
  reg        [                     4:0] fix_run_q        [0:EXT_LANES-1];

  // PICKED SOURCES
  reg                                   pick_ready_q;

  // WRITE BUFFER
  // A finished pass waits in the write banks of the PEs for its slot while
  // the next pass extends.
  reg                                   wpend_q;
  reg        [                     7:0] wpass_q;
  reg        [HSL_SPAD_WORD_ADDR_W-1:0] wr_addr_q;

  integer                               i;

  // ACCESS MAP
  function [2:0] access_source;
    input [2:0] access;
    begin
      case (access)
        3'd0: access_source = 3'd0;
        3'd1: access_source = 3'd1;
        3'd2: access_source = 3'd2;
        3'd3, 3'd4: access_source = 3'd3;
        default: access_source = 3'd4;
      endcase
    end
  endfunction

  function [2:0] access_region;
    input [2:0] access;
    begin
      case (access)
        3'd3: access_region = HSL_SPAD_REGION_I1[2:0];
        3'd4: access_region = HSL_SPAD_REGION_D1[2:0];
        3'd5: access_region = HSL_SPAD_REGION_I2[2:0];
        3'd6: access_region = HSL_SPAD_REGION_D2[2:0];
        default: access_region = HSL_SPAD_REGION_M[2:0];
      endcase
    end
  endfunction

  // DIRECTORY LOOKUP
  // Each source keeps a pointer that only moves forward, so finding the
  // entry of score s - delta costs at most one step per score.
  wire signed [  SCORE_W+1:0] look_target;
  wire                        look_enabled;
  wire                        look_in_range;
  wire        [  SCORE_W-1:0] look_cached_score;

  // Source under lookup
  reg         [          8:0] look_delta;
  reg         [  SCORE_W-1:0] look_score;
  reg                         look_cached;
  reg         [DIR_PTR_W-1:0] look_ptr;

  always @(*) begin
    look_delta  = 9'd0;
    look_score  = {SCORE_W{1'b0}};
    look_cached = 1'b0;
    look_ptr    = {DIR_PTR_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (look_src_q == i[2:0]) begin
        look_delta  = delta_q[i];
        look_score  = src_entry_q[i][DIR_SCORE_LSB+:SCORE_W];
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

  // SOURCE MATCHES
  reg [SOURCES-1:0] src_match;

  always @(*) begin
    for (i = 0; i < SOURCES; i = i + 1) begin
      src_match[i] = src_cached_q[i] && (score_q != 0) &&
          (((i == SRC_OPEN2) || (i == SRC_GAP2)) ? gap2_on_q : 1'b1) &&
          ({1'b0, score_q} >= {8'd0, delta_q[i]}) &&
          (src_entry_q[i][DIR_SCORE_LSB+:SCORE_W] == score_q - {7'd0, delta_q[i]});
    end
  end

  // EXTENTS OF THE NEW SCORE
  wire            mis_on;
  wire            open1_on;
  wire            open2_on;
  wire            ext1_on;
  wire            ext2_on;
  wire            new_g1;
  wire            new_g2;
  wire [QR_W-1:0] new_hid1;
  wire [QR_W-1:0] new_hid2;
  wire            new_m;
  wire [QR_W-1:0] new_h;
  wire [     7:0] new_words;

  assign mis_on = src_match[SRC_MIS];
  assign open1_on = src_match[SRC_OPEN1];
  assign open2_on = src_match[SRC_OPEN2];
  assign ext1_on = src_match[SRC_GAP1] && src_entry_q[SRC_GAP1][DIR_G1_BIT];
  assign ext2_on = src_match[SRC_GAP2] && src_entry_q[SRC_GAP2][DIR_G2_BIT];

  assign new_g1 = open1_on || ext1_on;
  assign new_g2 = open2_on || ext2_on;
  assign new_hid1 = qr_inc(
      qr_max(
          open1_on ? src_entry_q[SRC_OPEN1][DIR_H_LSB+:QR_W] : {QR_W{1'b0}},
          ext1_on ? src_entry_q[SRC_GAP1][DIR_HID1_LSB+:QR_W] : {QR_W{1'b0}})
  );
  assign new_hid2 = qr_inc(
      qr_max(
          open2_on ? src_entry_q[SRC_OPEN2][DIR_H_LSB+:QR_W] : {QR_W{1'b0}},
          ext2_on ? src_entry_q[SRC_GAP2][DIR_HID2_LSB+:QR_W] : {QR_W{1'b0}})
  );
  assign new_m = (score_q == 0) || mis_on || new_g1 || new_g2;
  assign new_h = qr_max(
      mis_on ? src_entry_q[SRC_MIS][DIR_H_LSB+:QR_W] : {QR_W{1'b0}},
      qr_max(
          new_g1 ? new_hid1 : {QR_W{1'b0}}, new_g2 ? new_hid2 : {QR_W{1'b0}})
  );
  assign new_words = qr_words(new_h);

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
      .WIDTH(DIR_W),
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

  // SOURCE ALIGNMENT
  // Sources sit on the grid of their own M extent, so each gets the offset
  // (H - H_source) split into whole words and a lane remainder.
  reg signed [     9:0] align_dq     [0:SOURCES-1];
  reg        [     3:0] align_dr     [0:SOURCES-1];
  reg signed [     4:0] align_r_diff;
  reg        [QR_W-1:0] align_src_h;

  always @(*) begin
    for (i = 0; i < SOURCES; i = i + 1) begin
      align_src_h  = src_entry_q[i][DIR_H_LSB+:QR_W];
      align_r_diff = $signed({1'b0, cur_h_q[3:0]}) - $signed({1'b0, align_src_h[3:0]});
      if (align_r_diff < 0) begin
        align_dr[i] = align_r_diff[3:0] + 4'd12;
        align_dq[i] = $signed({2'b00, cur_h_q[11:4]}) - $signed({2'b00, align_src_h[11:4]}) -
            10'sd1;
      end else begin
        align_dr[i] = align_r_diff[3:0];
        align_dq[i] = $signed({2'b00, cur_h_q[11:4]}) - $signed({2'b00, align_src_h[11:4]});
      end
    end
  end

  // FETCH ADDRESS
  // Each source keeps the index and address of its next word. Both step by one
  // per round, because prologue step t reads word t-dq-1 and pass p reads word
  // p-dq+1, so the scratchpad request comes straight from registers.
  reg signed [                    10:0] src_index_q    [0:SOURCES-1];
  reg        [HSL_SPAD_WORD_ADDR_W-1:0] src_addr_q     [0:SOURCES-1];
  reg        [             SOURCES-1:0] src_in_range_q;
  reg signed [                    10:0] start_index    [0:SOURCES-1];
  reg        [                     7:0] start_words    [0:SOURCES-1];
  reg signed [                    10:0] next_index     [0:SOURCES-1];
  wire       [             SOURCES-1:0] src_enable;
  reg        [            ACCESSES-1:0] acc_in_range;
  reg        [            ACCESSES-1:0] slot_mask;
  integer                               a;

  assign src_enable = {src_on_q[5], src_on_q[3], src_on_q[2], src_on_q[1], src_on_q[0]};

  always @(*) begin
    for (i = 0; i < SOURCES; i = i + 1) begin
      start_index[i] = src_match[i] ? ~{align_dq[i][9], align_dq[i]} : -11'sd1;
      start_words[i] = qr_words(src_entry_q[i][DIR_H_LSB+:QR_W]);
      next_index[i]  = src_index_q[i] + 11'sd1;
    end
    for (a = 0; a < ACCESSES; a = a + 1) begin
      acc_in_range[a] = src_in_range_q[access_source(a[2:0])];
    end
    // A round reads every source once. Slot 0 reads M at s-x and the four gap
    // banks together, slots 1 and 2 read the two M opening sources.
    case (fetch_slot_q)
      2'd0: slot_mask = 7'b1111001;
      2'd1: slot_mask = 7'b0000010;
      default: slot_mask = 7'b0000100;
    endcase
  end

  wire [ACCESSES-1:0] fetch_issue_mask;
  wire                fetch_issue;
  wire                fetch_go;
  wire                round_last;
  wire [         1:0] slot_next;
  wire                fetch_last;

  // The next pass of a score is fetched while the current one extends.
  wire                fetch_state;

  assign fetch_state = fetch_active_q && !wpend_q &&
      ((state_q == ST_FETCH) || (state_q == ST_EXTEND));
  assign fetch_issue_mask = fetch_state ? (acc_in_range & slot_mask) : {ACCESSES{1'b0}};
  assign fetch_issue = |fetch_issue_mask;
  assign fetch_go = fetch_state && (!fetch_issue || spad_gnt);
  assign slot_next = (fetch_slot_q == 2'd0 && acc_in_range[1]) ? 2'd1 :
      (fetch_slot_q != 2'd2 && acc_in_range[2]) ? 2'd2 : 2'd3;
  assign round_last = (slot_next == 2'd3);
  assign fetch_last = round_last && (!fetch_prologue_q || fetch_step_q == 2'd2);

  // PE SOURCES
  wire signed [DIAG_W-1:0] pe_k        [0:PES-1];
  wire signed [ OFF_W-1:0] lane_m      [0:PES-1];
  wire signed [ POS_W-1:0] lane_v      [0:PES-1];
  wire signed [ OFF_W-1:0] wbuf_m      [0:PES-1];
  wire signed [DIAG_W-1:0] wbuf_k      [0:PES-1];
  wire signed [DIAG_W-1:0] k_end;
  wire        [  QR_W-1:0] cur_h_value;
  wire        [    QR_W:0] cur_width;

  assign cur_h_value = qr_value(cur_h_q);
  assign cur_width = {cur_h_value, 1'b0};
  assign k_end = $signed({2'b00, p_len_q}) - $signed({2'b00, q_len_q});

  // Source picks go into the PE source banks once the windows have settled,
  // which takes the lane select and the gap maxima out of the compute cycle.
  // The first load of an item waits until no chaining operation is left in
  // the PEs of the row, because the source bank is the window entry there.
  reg  pe_own_q;
  wire pe_free;
  wire window_settled;

  assign pe_free = pe_own_q || !pe_chain_busy;
  assign window_settled = (pend_mask_q == {ACCESSES{1'b0}}) && !fetch_active_q && pe_free;

  genvar pe;
  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_pe
      localparam [QR_W:0] PE_INDEX = pe;
      localparam [5:0] LANE_CENTER = 12 + pe;
      localparam [5:0] LANE_UP = 13 + pe;
      localparam [5:0] LANE_DOWN = 11 + pe;
      wire [QR_W:0] lane_pos;

      // The array computes the pass whose source words are in the windows.
      assign lane_pos = {2'b00, fetch_pass_q, 3'b000} + {3'b000, fetch_pass_q, 2'b00} + PE_INDEX;
      assign pe_k[pe] = $signed({1'b0, lane_pos}) - $signed({2'b00, cur_h_value});

      wire signed [OFF_W-1:0] open1_up;
      wire signed [OFF_W-1:0] open1_down;
      wire signed [OFF_W-1:0] ins1_src;
      wire signed [OFF_W-1:0] del1_src;
      wire signed [OFF_W-1:0] open2_up;
      wire signed [OFF_W-1:0] open2_down;
      wire signed [OFF_W-1:0] ins2_src;
      wire signed [OFF_W-1:0] del2_src;
      wire signed [OFF_W-1:0] mis_src;

      assign mis_src = pick(window_q[0], LANE_CENTER - {2'b00, src_dr_q[SRC_MIS]});
      assign open1_up = pick(window_q[1], LANE_UP - {2'b00, src_dr_q[SRC_OPEN1]});
      assign open1_down = pick(window_q[1], LANE_DOWN - {2'b00, src_dr_q[SRC_OPEN1]});
      assign ins1_src = pick(window_q[3], LANE_UP - {2'b00, src_dr_q[SRC_GAP1]});
      assign del1_src = pick(window_q[4], LANE_DOWN - {2'b00, src_dr_q[SRC_GAP1]});
      assign open2_up = pick(window_q[2], LANE_UP - {2'b00, src_dr_q[SRC_OPEN2]});
      assign open2_down = pick(window_q[2], LANE_DOWN - {2'b00, src_dr_q[SRC_OPEN2]});
      assign ins2_src = pick(window_q[5], LANE_UP - {2'b00, src_dr_q[SRC_GAP2]});
      assign del2_src = pick(window_q[6], LANE_DOWN - {2'b00, src_dr_q[SRC_GAP2]});

      assign pe_src[pe*HSL_PE_SRC_W+:HSL_PE_SRC_W] = {
        (score_q == 0) && (pe_k[pe] == 0),
        lane_pos <= cur_width,
        pe_k[pe],
        (open2_down > del2_src) ? open2_down : del2_src,
        (open2_up > ins2_src) ? open2_up : ins2_src,
        (open1_down > del1_src) ? open1_down : del1_src,
        (open1_up > ins1_src) ? open1_up : ins1_src,
        mis_src
      };

      assign lane_m[pe] = pe_lane_m[pe*OFF_W+:OFF_W];
      assign lane_v[pe] = pe_lane_query[pe*POS_W+:POS_W];
      assign wbuf_m[pe] = pe_wbuf[pe*HSL_PE_WBUF_W+HSL_PE_LANE_M_LSB+:OFF_W];
      assign wbuf_k[pe] = pe_wbuf[pe*HSL_PE_WBUF_W+HSL_PE_WBUF_DIAG_LSB+:DIAG_W];
    end
  endgenerate

  assign pe_own = pe_own_q;
  assign pe_src_load = window_settled;
  assign pe_q_len = q_len_q;
  assign pe_p_len = p_len_q;

  // EXTEND LANES
  wire [   EXT_LANES*11-1:0] ext_path_pos;
  wire [   EXT_LANES*11-1:0] ext_query_pos;
  wire [   EXT_LANES*32-1:0] ext_path_bases;
  wire [   EXT_LANES*32-1:0] ext_query_bases;
  wire [      EXT_LANES-1:0] ext_active;
  wire [      EXT_LANES-1:0] ext_skip;
  wire [      EXT_LANES-1:0] ext_move;
  wire [    EXT_LANES*5-1:0] ext_run;
  wire [EXT_LANES*OFF_W-1:0] ext_h;
  wire [EXT_LANES*OFF_W-1:0] ext_next_h;
  wire [EXT_LANES*POS_W-1:0] ext_next_v;
  wire [EXT_LANES*POS_W-1:0] ext_next_path_left;
  wire [EXT_LANES*POS_W-1:0] ext_next_query_left;
  wire [EXT_LANES*OFF_W-1:0] ext_step_h;
  wire [EXT_LANES*POS_W-1:0] ext_step_v;
  wire [EXT_LANES*POS_W-1:0] ext_step_path_left;
  wire [EXT_LANES*POS_W-1:0] ext_step_query_left;

  genvar lane;
  generate
    for (lane = 0; lane < EXT_LANES; lane = lane + 1) begin : g_ext
      localparam integer LANE_FIRST_INT = lane * DIAGS_PER_LANE;

      wire signed [OFF_W-1:0] h;
      wire signed [POS_W-1:0] v;
      wire signed [POS_W-1:0] path_left;
      wire signed [POS_W-1:0] query_left;
      wire        [     15:0] equal;
      reg         [      4:0] run;
      reg signed  [OFF_W-1:0] next_h;
      reg signed  [POS_W-1:0] next_v;
      integer                 b;
      integer                 d;

      // The first compare of a pass reads its lane registers directly.
      assign h = ext_first_q ? lane_m[LANE_FIRST_INT] : ext_h_q[lane];
      assign v = ext_first_q ? lane_v[LANE_FIRST_INT] : ext_v_q[lane];
      assign path_left = ext_first_q ? $signed(
          {6'd0, p_len_q}
      ) - {{2{h[OFF_W-1]}}, h} : ext_path_left_q[lane];
      assign query_left = ext_first_q ? $signed({6'd0, q_len_q}) - v : ext_query_left_q[lane];

      assign ext_active[lane] = (ext_count_q[lane] < LANE_DIAGS);
      assign ext_skip[lane] = (h < 0) || (path_left <= 0) || (query_left <= 0);
      assign ext_move[lane] = ext_active[lane] && (ext_skip[lane] || run != 5'd16);
      assign ext_path_pos[lane*11+:11] = h[10:0];
      assign ext_query_pos[lane*11+:11] = v[10:0];

      for (genvar base = 0; base < 16; base = base + 1) begin : g_cmp
        assign equal[base] = (ext_path_bases[lane*32+base*2+:2] == ext_query_bases[lane*32+base*2+:2]) &&
            (path_left > base) && (query_left > base);
      end

      // Leading run of equal bases.
      always @(*) begin
        run = 5'd16;
        for (b = 15; b >= 0; b = b - 1) begin
          if (!equal[b]) begin
            run = b[4:0];
          end
        end
      end

      // Start of the following diagonal, read from its lane registers.
      always @(*) begin
        next_h = {OFF_W{1'b0}};
        next_v = {POS_W{1'b0}};
        for (d = LANE_FIRST_INT; d < LANE_FIRST_INT + DIAGS_PER_LANE - 1; d = d + 1) begin
          next_h = next_h | ({OFF_W{ext_sel_q[d]}} & lane_m[d+1]);
          next_v = next_v | ({POS_W{ext_sel_q[d]}} & lane_v[d+1]);
        end
      end

      assign ext_run[lane*5+:5] = ext_skip[lane] ? 5'd0 : run;
      assign ext_h[lane*OFF_W+:OFF_W] = h;
      assign ext_next_h[lane*OFF_W+:OFF_W] = next_h;
      assign ext_next_v[lane*POS_W+:POS_W] = next_v;
      assign ext_next_path_left[lane*POS_W+:POS_W] = $signed(
          {6'd0, p_len_q}
      ) - {{2{next_h[OFF_W-1]}}, next_h};
      assign ext_next_query_left[lane*POS_W+:POS_W] = $signed({6'd0, q_len_q}) - next_v;
      assign ext_step_h[lane*OFF_W+:OFF_W] = h + 16'sd16;
      assign ext_step_v[lane*POS_W+:POS_W] = v + 18'sd16;
      assign ext_step_path_left[lane*POS_W+:POS_W] = path_left - 18'sd16;
      assign ext_step_query_left[lane*POS_W+:POS_W] = query_left - 18'sd16;
    end
  endgenerate

  hsl_pea_row_sbuf #(
      .LANES(EXT_LANES)
  ) u_sbuf (
      .clk        (clk),
      .sbuf_we    (sbuf_we),
      .sbuf_path  (sbuf_path),
      .sbuf_slot  (sbuf_slot),
      .sbuf_addr  (sbuf_addr),
      .sbuf_data  (sbuf_data),
      .read_slot  (buf_slot_q),
      .path_pos   (ext_path_pos),
      .query_pos  (ext_query_pos),
      .path_bases (ext_path_bases),
      .query_bases(ext_query_bases)
  );

  // END CELL
  reg                         end_hit;
  reg [HSL_STRAIL_LANE_W-1:0] end_lane;

  always @(*) begin
    end_hit  = 1'b0;
    end_lane = {HSL_STRAIL_LANE_W{1'b0}};
    for (i = 0; i < PES; i = i + 1) begin
      if (wbuf_k[i] == k_end && wbuf_m[i] == $signed({4'd0, p_len_q})) begin
        end_hit  = 1'b1;
        end_lane = i[HSL_STRAIL_LANE_W-1:0];
      end
    end
  end

  // SOURCE LINKS
  // Traceback follows these from a word to the words of its source scores.
  function [HSL_SLINK_W-1:0] link;
    input on;
    input [HSL_SPAD_WORD_ADDR_W-1:0] base;
    input [7:0] words;
    input [HSL_SLINK_DQ_W-1:0] dq;
    input [3:0] dr;
    begin
      link = {dr, dq, words, base, on};
    end
  endfunction

  wire [HSL_SLINK_W-1:0] link_mis;
  wire [HSL_SLINK_W-1:0] link_open1;
  wire [HSL_SLINK_W-1:0] link_open2;
  wire [HSL_SLINK_W-1:0] link_ext1;
  wire [HSL_SLINK_W-1:0] link_ext2;

  assign link_mis = link(
      src_on_q[0],
      src_base_q[SRC_MIS],
      src_words_q[SRC_MIS],
      src_dq_q[SRC_MIS][HSL_SLINK_DQ_W-1:0],
      src_dr_q[SRC_MIS]
  );
  assign link_open1 = link(
      src_on_q[1],
      src_base_q[SRC_OPEN1],
      src_words_q[SRC_OPEN1],
      src_dq_q[SRC_OPEN1][HSL_SLINK_DQ_W-1:0],
      src_dr_q[SRC_OPEN1]
  );
  assign link_open2 = link(
      src_on_q[2],
      src_base_q[SRC_OPEN2],
      src_words_q[SRC_OPEN2],
      src_dq_q[SRC_OPEN2][HSL_SLINK_DQ_W-1:0],
      src_dr_q[SRC_OPEN2]
  );
  assign link_ext1 = link(
      src_on_q[3],
      src_base_q[SRC_GAP1],
      src_words_q[SRC_GAP1],
      src_dq_q[SRC_GAP1][HSL_SLINK_DQ_W-1:0],
      src_dr_q[SRC_GAP1]
  );
  assign link_ext2 = link(
      src_on_q[5],
      src_base_q[SRC_GAP2],
      src_words_q[SRC_GAP2],
      src_dq_q[SRC_GAP2][HSL_SLINK_DQ_W-1:0],
      src_dr_q[SRC_GAP2]
  );

  // WRITE WORD
  reg [HSL_SPAD_WORD_W-1:0] trail_word;

  always @(*) begin
    trail_word = {HSL_SPAD_WORD_W{1'b0}};
    trail_word[HSL_STRAIL_END_BASE_LSB+:HSL_SPAD_WORD_ADDR_W] = cur_base_q;
    trail_word[HSL_STRAIL_END_PASS_LSB+:HSL_STRAIL_PASS_W] = end_pass_q;
    trail_word[HSL_STRAIL_END_LANE_LSB+:HSL_STRAIL_LANE_W] = end_lane_q;
    trail_word[HSL_STRAIL_WORDS_LSB+:HSL_STRAIL_WORDS_W] = item_words_q;
  end

  // One word per region, all written in the same cycle.
  reg     [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] write_words;
  reg     [                 HSL_SPAD_WORD_W-1:0] region_word;
  integer                                        g;

  always @(*) begin
    for (g = 0; g < HSL_SPAD_REGIONS; g = g + 1) begin
      region_word = {HSL_SPAD_WORD_W{1'b0}};
      if (g == HSL_SPAD_REGION_M) begin
        region_word[HSL_SWORD_MIS_LSB+:HSL_SLINK_W] = link_mis;
        region_word[HSL_SWORD_ORIGIN_BIT] = (score_q == {SCORE_W{1'b0}});
        region_word[HSL_SWORD_G1_BIT] = cur_g1_q;
        region_word[HSL_SWORD_G2_BIT] = cur_g2_q;
      end else if (g == HSL_SPAD_REGION_I1 || g == HSL_SPAD_REGION_D1) begin
        region_word[HSL_SWORD_OPEN_LSB+:HSL_SLINK_W] = link_open1;
        region_word[HSL_SWORD_EXT_LSB+:HSL_SLINK_W]  = link_ext1;
      end else begin
        region_word[HSL_SWORD_OPEN_LSB+:HSL_SLINK_W] = link_open2;
        region_word[HSL_SWORD_EXT_LSB+:HSL_SLINK_W]  = link_ext2;
      end
      for (i = 0; i < PES; i = i + 1) begin
        case (g)
          HSL_SPAD_REGION_M:
          region_word[i*OFF_W+:OFF_W] = pe_wbuf[i*HSL_PE_WBUF_W+HSL_PE_LANE_M_LSB+:OFF_W];
          HSL_SPAD_REGION_I1:
          region_word[i*OFF_W+:OFF_W] = pe_wbuf[i*HSL_PE_WBUF_W+HSL_PE_LANE_INS1_LSB+:OFF_W];
          HSL_SPAD_REGION_D1:
          region_word[i*OFF_W+:OFF_W] = pe_wbuf[i*HSL_PE_WBUF_W+HSL_PE_LANE_DEL1_LSB+:OFF_W];
          HSL_SPAD_REGION_I2:
          region_word[i*OFF_W+:OFF_W] = pe_wbuf[i*HSL_PE_WBUF_W+HSL_PE_LANE_INS2_LSB+:OFF_W];
          default:
          region_word[i*OFF_W+:OFF_W] = pe_wbuf[i*HSL_PE_WBUF_W+HSL_PE_LANE_DEL2_LSB+:OFF_W];
        endcase
      end
      if (state_q == ST_TRAIL) begin
        region_word = trail_word;
      end
      write_words[g*HSL_SPAD_WORD_W+:HSL_SPAD_WORD_W] = region_word;
    end
  end

  // NULL WORD
  wire [WORD_LANES_W-1:0] null_word;

  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_null
      assign null_word[pe*OFF_W+:OFF_W] = NULL_OFFSET;
    end
  endgenerate

  // EXTENDED OFFSETS
  // The run of a finished diagonal lands one cycle after its last compare.
  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_fix
      localparam integer LANE = pe / DIAGS_PER_LANE;

      assign pe_fix[pe] = fix_valid_q[LANE] && fix_sel_q[pe];
      assign pe_fix_offset[pe*OFF_W+:OFF_W] = fix_h_q[LANE] + $signed({11'd0, fix_run_q[LANE]});
    end
  endgenerate

  // EXTEND REGISTERS
  always @(posedge clk) begin
    for (i = 0; i < EXT_LANES; i = i + 1) begin
      fix_h_q[i]   <= ext_h[i*OFF_W+:OFF_W];
      fix_run_q[i] <= ext_run[i*5+:5];
      if (ext_move[i]) begin
        ext_h_q[i]          <= ext_next_h[i*OFF_W+:OFF_W];
        ext_v_q[i]          <= ext_next_v[i*POS_W+:POS_W];
        ext_path_left_q[i]  <= ext_next_path_left[i*POS_W+:POS_W];
        ext_query_left_q[i] <= ext_next_query_left[i*POS_W+:POS_W];
      end else begin
        ext_h_q[i]          <= ext_step_h[i*OFF_W+:OFF_W];
        ext_v_q[i]          <= ext_step_v[i*POS_W+:POS_W];
        ext_path_left_q[i]  <= ext_step_path_left[i*POS_W+:POS_W];
        ext_query_left_q[i] <= ext_step_query_left[i*POS_W+:POS_W];
      end
    end
  end

  // PASS START
  // A pass starts from the compute state, or straight from the write of the
  // previous pass when its source words are already in.
  wire start_pass;
  wire pass_finish;
  wire pass_overlap;
  wire next_ready;

  assign next_ready = window_settled && pick_ready_q && (pass_q + 8'd1 != cur_words_q);
  assign pass_finish = (state_q == ST_EXTEND) && (ext_active == {EXT_LANES{1'b0}}) &&
      !(fetch_issue && !spad_gnt) && !wpend_q;
  assign pass_overlap = pass_finish && next_ready;
  assign start_pass = ((state_q == ST_COMPUTE) && window_settled && pick_ready_q) ||
      ((state_q == ST_WRITE) && spad_gnt && !end_hit && next_ready) || pass_overlap;

  assign pe_compute = start_pass;
  assign pe_extend = (state_q == ST_EXTEND);
  assign pe_finish = pass_finish;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_IDLE;
      pe_own_q         <= 1'b0;
      item_id_q        <= 16'd0;
      item_edit_q      <= 1'b0;
      q_len_q          <= {LEN_W{1'b0}};
      p_len_q          <= {LEN_W{1'b0}};
      item_pair_q      <= 12'd0;
      item_rank_q      <= 5'd0;
      item_last_q      <= 1'b0;
      buf_slot_q       <= 1'b0;
      gap2_on_q        <= 1'b0;
      score_q          <= {SCORE_W{1'b0}};
      overflow_q       <= 1'b0;
      first_alloc_q    <= 1'b0;
      first_base_q     <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
      item_words_q     <= {HSL_STRAIL_WORDS_W{1'b0}};
      end_pass_q       <= {HSL_STRAIL_PASS_W{1'b0}};
      end_lane_q       <= {HSL_STRAIL_LANE_W{1'b0}};
      dir_wr_ptr_q     <= {DIR_PTR_W{1'b0}};
      src_cached_q     <= {SOURCES{1'b0}};
      look_src_q       <= 3'd0;
      cur_h_q          <= {QR_W{1'b0}};
      cur_hid1_q       <= {QR_W{1'b0}};
      cur_hid2_q       <= {QR_W{1'b0}};
      cur_g1_q         <= 1'b0;
      cur_g2_q         <= 1'b0;
      cur_words_q      <= 8'd0;
      prev_words_q     <= 8'd0;
      cur_base_q       <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
      pass_q           <= 8'd0;
      fetch_active_q   <= 1'b0;
      fetch_pass_q     <= 8'd0;
      wpend_q          <= 1'b0;
      wpass_q          <= 8'd0;
      fetch_slot_q     <= 2'd0;
      fetch_step_q     <= 2'd0;
      fetch_prologue_q <= 1'b0;
      pend_mask_q      <= {ACCESSES{1'b0}};
      for (i = 0; i < SOURCES; i = i + 1) begin
        delta_q[i]     <= 9'd1;
        src_ptr_q[i]   <= {DIR_PTR_W{1'b0}};
        src_dq_q[i]    <= 10'sd0;
        src_dr_q[i]    <= 4'd0;
        src_words_q[i] <= 8'd0;
        src_base_q[i]  <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
        src_index_q[i] <= 11'sd0;
        src_addr_q[i]  <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
      end
      src_in_range_q <= {SOURCES{1'b0}};
      wr_addr_q      <= {HSL_SPAD_WORD_ADDR_W{1'b0}};
      for (i = 0; i < ACCESSES; i = i + 1) begin
        src_on_q[i] <= 1'b0;
      end
      for (i = 0; i < EXT_LANES; i = i + 1) begin
        ext_count_q[i] <= 3'd0;
      end
      ext_sel_q    <= {PES{1'b0}};
      ext_first_q  <= 1'b0;
      fix_valid_q  <= {EXT_LANES{1'b0}};
      fix_sel_q    <= {PES{1'b0}};
      pick_ready_q <= 1'b0;
    end else begin
      pick_ready_q <= window_settled && !start_pass;
      if (state_q == ST_IDLE) begin
        pe_own_q <= 1'b0;
      end else if (window_settled) begin
        pe_own_q <= 1'b1;
      end
      ext_first_q <= 1'b0;
      fix_valid_q <= (state_q == ST_EXTEND) ? ext_move : {EXT_LANES{1'b0}};
      fix_sel_q   <= ext_sel_q;

      // Read data arrives exactly one cycle after its grant.
      if (spad_rvalid) begin
        pend_mask_q <= {ACCESSES{1'b0}};
      end

      if (wpend_q && spad_gnt) begin
        wpend_q <= 1'b0;
      end

      // FETCH ROUNDS
      if (fetch_go) begin
        pend_mask_q <= fetch_issue_mask;
        if (round_last) begin
          fetch_slot_q <= 2'd0;
          fetch_step_q <= fetch_step_q + 2'd1;
          for (i = 0; i < SOURCES; i = i + 1) begin
            src_index_q[i] <= next_index[i];
            src_addr_q[i] <= src_addr_q[i] + 1'b1;
            src_in_range_q[i] <= src_enable[i] && !next_index[i][10] && (next_index[i] < $signed(
                {3'd0, src_words_q[i]}
            ));
          end
        end else begin
          fetch_slot_q <= slot_next;
        end
        if (fetch_last) begin
          fetch_active_q <= 1'b0;
        end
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
            src_on_q[0] <= mis_on;
            src_on_q[1] <= open1_on;
            src_on_q[2] <= open2_on;
            src_on_q[3] <= ext1_on;
            src_on_q[4] <= ext1_on;
            src_on_q[5] <= ext2_on;
            src_on_q[6] <= ext2_on;
            state_q     <= ST_ALLOC;
          end
        end

        // WORDS OF THE SCORE
        ST_ALLOC: begin
          // An absent source keeps a zero alignment so its null window is read
          // through a known lane select.
          for (i = 0; i < SOURCES; i = i + 1) begin
            src_dq_q[i] <= src_match[i] ? align_dq[i] : 10'sd0;
            src_dr_q[i] <= src_match[i] ? align_dr[i] : 4'd0;
            src_words_q[i] <= start_words[i];
            src_base_q[i] <= src_entry_q[i][DIR_BASE_LSB+:HSL_SPAD_WORD_ADDR_W];
            src_index_q[i] <= start_index[i];
            src_addr_q[i]  <= src_entry_q[i][DIR_BASE_LSB+:HSL_SPAD_WORD_ADDR_W] +
                start_index[i][HSL_SPAD_WORD_ADDR_W-1:0];
            src_in_range_q[i] <= src_enable[i] && !start_index[i][10] && (start_index[i] < $signed(
                {3'd0, start_words[i]}
            ));
          end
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
              prev_words_q     <= cur_words_q;
              cur_base_q       <= score_base;
              dir_wr_ptr_q     <= dir_wr_ptr_q + 1'b1;
              pass_q           <= 8'd0;
              fetch_pass_q     <= 8'd0;
              fetch_active_q   <= 1'b1;
              fetch_slot_q     <= 2'd0;
              fetch_step_q     <= 2'd0;
              fetch_prologue_q <= 1'b1;
              state_q          <= ST_FETCH;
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
          for (i = 0; i < EXT_LANES; i = i + 1) begin
            if (ext_move[i]) begin
              ext_count_q[i] <= ext_count_q[i] + 3'd1;
              ext_sel_q[i*DIAGS_PER_LANE+:DIAGS_PER_LANE] <= {
                ext_sel_q[i*DIAGS_PER_LANE+:DIAGS_PER_LANE-1], 1'b0
              };
            end
          end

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
            end_pass_q     <= wpass_q;
            end_lane_q     <= end_lane;
            fetch_active_q <= 1'b0;
            state_q        <= item_edit_q ? ST_END : ST_TRAIL;
          end
        end

        // STORE THE PASS
        ST_WRITE: begin
          if (spad_gnt) begin
            if (end_hit) begin
              end_pass_q     <= wpass_q;
              end_lane_q     <= end_lane;
              fetch_active_q <= 1'b0;
              state_q        <= item_edit_q ? ST_END : ST_TRAIL;
            end else if (pass_q + 8'd1 == cur_words_q) begin
              score_q <= score_q + 1'b1;
              state_q <= ST_DIR_LOOK;
            end else begin
              // With the next pass already fetched, its compute shares this cycle.
              pass_q  <= pass_q + 8'd1;
              state_q <= fetch_active_q ? ST_FETCH : ST_COMPUTE;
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
        ext_first_q <= 1'b1;
        for (i = 0; i < EXT_LANES; i = i + 1) begin
          ext_count_q[i] <= 3'd0;
          ext_sel_q[i*DIAGS_PER_LANE+:DIAGS_PER_LANE] <= {{(DIAGS_PER_LANE - 1) {1'b0}}, 1'b1};
        end
        if (fetch_pass_q + 8'd1 != cur_words_q) begin
          fetch_active_q   <= 1'b1;
          fetch_pass_q     <= fetch_pass_q + 8'd1;
          fetch_slot_q     <= 2'd0;
          fetch_step_q     <= 2'd0;
          fetch_prologue_q <= 1'b0;
        end
        state_q <= ST_EXTEND;
      end
    end
  end

  // WINDOW SHIFT
  // A fetched word enters at the top of its source window, so after the
  // prologue the window holds words p-dq-1 to p-dq+1 for pass p.
  // Sources that are out of range in a round shift in a null word in its
  // first slot. The last read of the previous round can land in the same
  // cycle, and then its word goes in first.
  genvar access;
  generate
    for (access = 0; access < ACCESSES; access = access + 1) begin : g_window
      localparam [2:0] ACCESS_ID = access;
      wire [WORD_LANES_W-1:0] shift_word;
      wire                    shift_null;
      wire                    shift_data;

      assign shift_word = spad_rdata[access_region(ACCESS_ID)*HSL_SPAD_WORD_W+:WORD_LANES_W];
      assign shift_null = fetch_go && (fetch_slot_q == 2'd0) && !acc_in_range[access];
      assign shift_data = spad_rvalid && pend_mask_q[access];

      always @(posedge clk) begin
        if (shift_data && shift_null) begin
          window_q[access] <= {null_word, shift_word, window_q[access][WINDOW_W-1:2*WORD_LANES_W]};
        end else if (shift_data) begin
          window_q[access] <= {shift_word, window_q[access][WINDOW_W-1:WORD_LANES_W]};
        end else if (shift_null) begin
          window_q[access] <= {null_word, window_q[access][WINDOW_W-1:WORD_LANES_W]};
        end
      end
    end
  endgenerate

  // SCRATCHPAD PORT
  // An alignment item that holds words leaves a trailer for traceback.
  assign trail_needed = !item_edit_q && (item_words_q != {HSL_STRAIL_WORDS_W{1'b0}});

  reg [                     HSL_SPAD_REGIONS-1:0] bank_en;
  reg [HSL_SPAD_REGIONS*HSL_SPAD_WORD_ADDR_W-1:0] bank_addr;

  always @(*) begin
    bank_en   = {HSL_SPAD_REGIONS{1'b0}};
    bank_addr = {HSL_SPAD_REGIONS{wr_addr_q}};
    if (state_q == ST_TRAIL) begin
      bank_en[HSL_SPAD_REGION_I1] = 1'b1;
      bank_addr[HSL_SPAD_REGION_I1*HSL_SPAD_WORD_ADDR_W+:HSL_SPAD_WORD_ADDR_W] = first_base_q;
    end else if (wpend_q) begin
      bank_en = item_edit_q ? 5'b00111 : 5'b11111;
    end else begin
      for (a = 0; a < ACCESSES; a = a + 1) begin
        if (fetch_issue_mask[a]) begin
          bank_en[access_region(a[2:0])] = 1'b1;
          bank_addr[access_region(a[2:0])*HSL_SPAD_WORD_ADDR_W+:HSL_SPAD_WORD_ADDR_W] =
              src_addr_q[access_source(a[2:0])];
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
