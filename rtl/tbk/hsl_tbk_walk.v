// Traceback walker: walks one item of any row back through the scratchpad.
module hsl_tbk_walk (
    clk,
    rst_n,
    pen_o1,
    pen_e1,
    pen_o2,
    pen_e2,
    in_valid,
    in_ready,
    in_end,
    in_tail,
    in_release,
    discard,
    idle,
    hold,
    spad_req,
    spad_row,
    spad_region,
    spad_addr,
    spad_rvalid,
    spad_rdata,
    free_valid,
    free_row,
    free_words,
    out_valid,
    out_ready,
    out_runs,
    out_item,
    out_last,
    out_pen
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_spad_word.vh"

  input wire clk;
  input wire rst_n;

  // GAP PENALTIES OF THE TILE
  input wire [HSL_PEN_W-1:0] pen_o1;
  input wire [HSL_PEN_W-1:0] pen_e1;
  input wire [HSL_PEN_W-1:0] pen_o2;
  input wire [HSL_PEN_W-1:0] pen_e2;

  // ITEMS
  input wire in_valid;
  output wire in_ready;
  input wire [HSL_AEND_W-1:0] in_end;
  input wire [HSL_SPAD_WORD_ADDR_W-1:0] in_tail;  // ring tail of the item's row
  input wire in_release;
  input wire discard;
  output wire idle;
  output wire hold;  // an item's row, from the take to the free

  // SCRATCHPAD
  output wire spad_req;
  output wire [HSL_ROW_ID_W-1:0] spad_row;
  output wire [HSL_SPAD_REGION_SEL_W-1:0] spad_region;
  output wire [HSL_SPAD_WORD_ADDR_W-1:0] spad_addr;
  input wire spad_rvalid;
  input wire [HSL_SPAD_WORD_W-1:0] spad_rdata;
  output wire free_valid;
  output wire [HSL_ROW_ID_W-1:0] free_row;
  output wire [HSL_SPAD_FREE_W-1:0] free_words;

  // WALKED ITEMS, RUNS IN FORWARD ORDER
  output wire out_valid;
  input wire out_ready;
  output wire [2*(HSL_CIGAR_OP_W+HSL_ITEM_LEN_W):0] out_runs;  // end mark and two runs
  output wire [HSL_ITEM_ID_W-1:0] out_item;
  output wire out_last;
  output wire [HSL_IPEN_W-1:0] out_pen;

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam integer TRACE_W = HSL_ITEM_ROW_LEN_W;  // run of a traced item
  localparam integer PASS_W = HSL_STRAIL_PASS_W;
  localparam integer LANE_W = HSL_STRAIL_LANE_W;
  localparam integer WORDS_W = HSL_STRAIL_WORDS_W;
  localparam integer SIDE_W = HSL_SPAD_WORD_W - HSL_SWORD_OFFSETS_W;
  localparam integer REGION_W = HSL_SPAD_REGION_SEL_W;
  localparam integer SEL_W = HSL_TBK_READ_SEL_W;
  localparam integer READS = HSL_TBK_READS;
  localparam integer ID_W = HSL_ITEM_ID_W;
  localparam integer SCORE_W = HSL_AEND_OVERFLOW_BIT - HSL_AEND_SCORE_LSB;
  localparam integer PEN_W = HSL_IPEN_PENALTY_W;
  localparam integer LAST_M = READS - 1;
  localparam [SEL_W-1:0] LAST_M_READ = LAST_M[SEL_W-1:0];
  localparam [SEL_W-1:0] LAST_GAP_READ = 1;  // a gap reads its extension and its opening
  localparam [LEN_W-1:0] MAX_BASES = HSL_ITEM_MAX_BASES[LEN_W-1:0];
  localparam integer FLIGHT = HSL_SPAD_TBK_LAT;  // cycles from a request to its data
  localparam integer WAIT_W = $clog2(FLIGHT + 1);
  localparam integer DATA_WAIT_CYCLES = FLIGHT - 1;
  localparam integer PICK_WAIT_CYCLES = FLIGHT - 2;
  localparam [WAIT_W-1:0] DATA_WAIT = DATA_WAIT_CYCLES[WAIT_W-1:0];
  localparam [WAIT_W-1:0] PICK_WAIT = PICK_WAIT_CYCLES[WAIT_W-1:0];

  // COMPONENTS
  localparam [REGION_W-1:0] COMP_M = HSL_SPAD_REGION_M[REGION_W-1:0];
  localparam [REGION_W-1:0] COMP_I1 = HSL_SPAD_REGION_I1[REGION_W-1:0];
  localparam [REGION_W-1:0] COMP_D1 = HSL_SPAD_REGION_D1[REGION_W-1:0];
  localparam [REGION_W-1:0] COMP_I2 = HSL_SPAD_REGION_I2[REGION_W-1:0];
  localparam [REGION_W-1:0] COMP_D2 = HSL_SPAD_REGION_D2[REGION_W-1:0];

  // WALKER STATES
  localparam [4:0] WK_IDLE = 5'd0;
  localparam [4:0] WK_TRAIL = 5'd1;
  localparam [4:0] WK_TRAIL_DATA = 5'd2;
  localparam [4:0] WK_END_DATA = 5'd4;
  localparam [4:0] WK_ISSUE = 5'd6;
  localparam [4:0] WK_WAIT = 5'd7;
  localparam [4:0] WK_MAX = 5'd8;
  localparam [4:0] WK_PICK = 5'd9;
  localparam [4:0] WK_PUSH_X = 5'd10;
  localparam [4:0] WK_GAP_PICK = 5'd11;
  localparam [4:0] WK_OVF_D = 5'd12;
  localparam [4:0] WK_OVF_I = 5'd13;
  localparam [4:0] WK_OVF_MUL = 5'd14;
  localparam [4:0] WK_OVF_ADD = 5'd15;
  localparam [4:0] WK_OVF_MIN = 5'd16;
  localparam [4:0] WK_OVF_SUM = 5'd17;
  localparam [4:0] WK_FREE = 5'd18;
  localparam [4:0] WK_HAND = 5'd19;
  localparam [4:0] WK_TRAIL_WAIT = 5'd20;
  localparam [4:0] WK_END_WAIT = 5'd21;
  localparam [4:0] WK_WAIT_LAST = 5'd22;
  localparam [4:0] WK_OVF_TOTAL = 5'd23;
  localparam [4:0] WK_FLIGHT = 5'd24;

  // WALKER
  reg        [             4:0] wk_state_q;
  reg        [HSL_ROW_ID_W-1:0] wk_row_q;
  reg        [        ID_W-1:0] wk_id_q;
  reg                           wk_last_q;
  reg                           wk_overflow_q;
  reg                           wk_release_q;
  reg        [     SCORE_W-1:0] wk_score_q;
  reg        [       LEN_W-1:0] wk_q_len_q;
  reg        [       LEN_W-1:0] wk_p_len_q;
  reg        [     WORDS_W-1:0] wk_words_q;
  reg        [    REGION_W-1:0] wk_comp_q;
  reg        [          AW-1:0] wk_base_q;
  reg        [      PASS_W-1:0] wk_pass_q;
  reg        [      LANE_W-1:0] wk_lane_q;
  reg signed [         OFF_W:0] wk_value_q;
  reg        [      SIDE_W-1:0] wk_side_q;
  reg        [       SEL_W-1:0] wk_issue_q;
  reg        [       PEN_W-1:0] wk_penalty_q;
  reg        [      WAIT_W-1:0] wk_wait_q;

  reg        [       READS-1:0] rd_ok_q;
  reg        [          AW-1:0] rd_base_q        [0:READS-1];
  reg        [      PASS_W-1:0] rd_pass_q        [0:READS-1];
  reg        [      LANE_W-1:0] rd_lane_q        [0:READS-1];
  reg signed [       OFF_W-1:0] rd_value_q       [0:READS-1];
  reg        [      SIDE_W-1:0] rd_side_q        [0:READS-1];
  // Stage n of the flight registers follows a step read n cycles after its
  // request left, so the last stage meets its data.
  reg        [        FLIGHT:0] rd_flight_q;
  reg        [       SEL_W-1:0] rd_flight_index_q[ 0:FLIGHT];
  reg        [      LANE_W-1:0] rd_flight_lane_q [ 0:FLIGHT];
  wire                          rd_pend;
  wire       [       SEL_W-1:0] rd_pend_index;
  wire       [      LANE_W-1:0] rd_pend_lane;

  reg signed [         OFF_W:0] best_q;
  reg signed [         OFF_W:0] front_q;
  reg signed [         OFF_W:0] part_q;

  reg        [          AW-1:0] wk_tail_q;

  wire                          item_take;
  wire                          runs_idle;
  wire                          too_long;
  wire                          wk_gap_is_delete;
  wire                          wk_m_step;
  wire                          wk_origin;
  wire       [       SEL_W-1:0] wk_issue_last;

  assign in_ready = (wk_state_q == WK_IDLE) && runs_idle;
  assign item_take = in_ready && in_valid;
  assign too_long = (in_end[HSL_AEND_Q_LEN_LSB+:LEN_W] > MAX_BASES) ||
      (in_end[HSL_AEND_P_LEN_LSB+:LEN_W] > MAX_BASES);
  assign wk_gap_is_delete = (wk_comp_q == COMP_D1) || (wk_comp_q == COMP_D2);
  assign wk_m_step = (wk_comp_q == COMP_M);
  assign wk_origin = wk_m_step && wk_side_q[HSL_SWORD_ORIGIN_BIT-HSL_SWORD_OFFSETS_W];
  assign wk_issue_last = wk_m_step ? LAST_M_READ : LAST_GAP_READ;

  // READ ISSUE
  wire                issue_ok;
  wire [REGION_W-1:0] issue_region;
  wire [      AW-1:0] issue_base;
  wire [  PASS_W-1:0] issue_pass;
  wire [  LANE_W-1:0] issue_lane;
  wire [      AW-1:0] issue_addr;

  hsl_tbk_issue u_issue (
      .m_step       (wk_m_step),
      .gap_is_delete(wk_gap_is_delete),
      .comp         (wk_comp_q),
      .index        (wk_issue_q),
      .side         (wk_side_q),
      .base         (wk_base_q),
      .pass         (wk_pass_q),
      .lane         (wk_lane_q),
      .issue_ok     (issue_ok),
      .issue_region (issue_region),
      .issue_base   (issue_base),
      .issue_pass   (issue_pass),
      .issue_lane   (issue_lane),
      .issue_addr   (issue_addr)
  );

  // SCRATCHPAD PORT
  wire [      AW-1:0] trail_end_base;
  wire [  PASS_W-1:0] trail_end_pass;
  wire                issue_send;
  reg                 spad_req_now;
  reg  [REGION_W-1:0] spad_region_now;
  reg  [      AW-1:0] spad_addr_now;

  // The end cell is read in the cycle the trailer returns, straight from the
  // word that the network holds beside the walker.
  assign trail_end_base = spad_rdata[HSL_STRAIL_END_BASE_LSB+:AW];
  assign trail_end_pass = spad_rdata[HSL_STRAIL_END_PASS_LSB+:PASS_W];

  // A walk ends at the origin cell, where the first issue cycle sends nothing.
  assign issue_send = issue_ok && !wk_origin;

  always @(*) begin
    spad_req_now    = 1'b0;
    spad_region_now = HSL_SPAD_REGION_M[REGION_W-1:0];
    spad_addr_now   = wk_base_q + wk_pass_q[AW-1:0];
    case (wk_state_q)
      WK_TRAIL: begin
        spad_req_now    = 1'b1;
        spad_region_now = HSL_SPAD_REGION_I1[REGION_W-1:0];
        spad_addr_now   = wk_tail_q;
      end
      WK_TRAIL_DATA: begin
        spad_req_now  = !wk_release_q && !wk_overflow_q;
        spad_addr_now = trail_end_base + trail_end_pass[AW-1:0];
      end
      WK_ISSUE: begin
        spad_req_now    = issue_send;
        spad_region_now = issue_region;
        spad_addr_now   = issue_addr;
      end
      default: begin
        spad_req_now = 1'b0;
      end
    endcase
  end

  // The request is registered before it leaves, because the lane arithmetic
  // of a source address and the wire to the far slice do not fit one cycle.
  // Read data therefore returns FLIGHT + 1 cycles after the state that asks
  // for it.
  reg                spad_req_q;
  reg [REGION_W-1:0] spad_region_q;
  reg [      AW-1:0] spad_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_req_q <= 1'b0;
    end else begin
      spad_req_q <= spad_req_now;
    end
  end

  always @(posedge clk) begin
    spad_region_q <= spad_region_now;
    spad_addr_q   <= spad_addr_now;
  end

  assign spad_req    = spad_req_q;
  assign spad_row    = wk_row_q;
  assign spad_region = spad_region_q;
  assign spad_addr   = spad_addr_q;

  // READ DATA
  wire signed [ OFF_W-1:0] return_value;
  wire        [SIDE_W-1:0] return_side;

  assign rd_pend       = rd_flight_q[FLIGHT];
  assign rd_pend_index = rd_flight_index_q[FLIGHT];
  assign rd_pend_lane  = rd_flight_lane_q[FLIGHT];
  assign return_value  = spad_rdata[rd_pend_lane*OFF_W+:OFF_W];
  assign return_side   = spad_rdata[HSL_SWORD_OFFSETS_W+:SIDE_W];

  always @(posedge clk) begin
    if (rd_pend && spad_rvalid) begin
      rd_value_q[rd_pend_index] <= return_value;
      rd_side_q[rd_pend_index]  <= return_side;
    end
    if (wk_state_q == WK_ISSUE) begin
      rd_base_q[wk_issue_q] <= issue_base;
      rd_pass_q[wk_issue_q] <= issue_pass;
      rd_lane_q[wk_issue_q] <= issue_lane;
    end
  end

  // CANDIDATES
  wire signed [        OFF_W:0] max_first;
  wire signed [        OFF_W:0] max_third;
  wire signed [        OFF_W:0] max_front;
  wire signed [        OFF_W:0] max_all;
  wire                          last_wins;
  wire        [      READS-1:0] cand_pick;
  reg         [      READS-1:0] pick_q;  // cand_pick, registered with best_q
  wire signed [        OFF_W:0] gap_target;
  wire                          gap_ext;
  wire                          gap_open;
  wire        [READS*OFF_W-1:0] rd_values;

  genvar read;
  generate
    for (read = 0; read < READS; read = read + 1) begin : g_read
      assign rd_values[read*OFF_W+:OFF_W] = rd_value_q[read];
    end
  endgenerate

  hsl_tbk_pick u_pick (
      .rd_ok        (rd_ok_q),
      .rd_value     (rd_values),
      .cell_value   (wk_value_q),
      .front        (front_q),
      .part         (part_q),
      .gap_is_delete(wk_gap_is_delete),
      .max_first    (max_first),
      .max_third    (max_third),
      .max_front    (max_front),
      .max_all      (max_all),
      .last_wins    (last_wins),
      .cand_pick    (cand_pick),
      .gap_target   (gap_target),
      .gap_ext      (gap_ext),
      .gap_open     (gap_open)
  );

  // PUSHES
  reg                       push_valid;
  reg  [HSL_CIGAR_OP_W-1:0] push_op;
  reg  [         LEN_W-1:0] push_len;
  reg  [       TRACE_W-1:0] match_len_q;  // wk_value_q - best_q, formed with best_q
  wire [       TRACE_W-1:0] match_front;
  wire [       TRACE_W-1:0] match_last;

  // Both differences are formed beside the compare of read 4, which then
  // only picks one, so the subtraction is not behind the maximum.
  assign match_front = wk_value_q[TRACE_W-1:0] - front_q[TRACE_W-1:0];
  assign match_last  = wk_value_q[TRACE_W-1:0] - rd_value_q[LAST_M][TRACE_W-1:0];

  always @(*) begin
    push_valid = 1'b0;
    push_op    = HSL_CIGAR_EQ;
    push_len   = {LEN_W{1'b0}};
    case (wk_state_q)
      WK_ISSUE: begin
        push_valid = wk_origin;
        push_len   = {{(LEN_W - TRACE_W) {1'b0}}, wk_value_q[TRACE_W-1:0]};
      end
      WK_PICK: begin
        push_valid = 1'b1;
        push_len   = {{(LEN_W - TRACE_W) {1'b0}}, match_len_q};
      end
      WK_PUSH_X: begin
        push_valid = 1'b1;
        push_op    = HSL_CIGAR_X;
        push_len   = {{(LEN_W - 1) {1'b0}}, 1'b1};
      end
      WK_GAP_PICK: begin
        push_valid = 1'b1;
        push_op    = wk_gap_is_delete ? HSL_CIGAR_D : HSL_CIGAR_I;
        push_len   = {{(LEN_W - 1) {1'b0}}, 1'b1};
      end
      WK_OVF_D: begin
        push_valid = 1'b1;
        push_op    = HSL_CIGAR_D;
        push_len   = wk_p_len_q;
      end
      WK_OVF_I: begin
        push_valid = 1'b1;
        push_op    = HSL_CIGAR_I;
        push_len   = wk_q_len_q;
      end
      default: begin
        push_valid = 1'b0;
      end
    endcase
  end

  // OVERFLOW PENALTY
  wire [    PEN_W-1:0] ovf_penalty;
  reg  [HSL_PEN_W-1:0] wk_pen_e1_q;
  reg  [HSL_PEN_W-1:0] wk_pen_e2_q;

  // The multiplies take their own copy of the extension penalties, loaded as
  // the overflow runs are pushed, and not the register that every walker shares.
  always @(posedge clk) begin
    if (wk_state_q == WK_OVF_D) begin
      wk_pen_e1_q <= pen_e1;
      wk_pen_e2_q <= pen_e2;
    end
  end

  hsl_tbk_ovf u_ovf (
      .clk     (clk),
      .rst_n   (rst_n),
      .step_mul(wk_state_q == WK_OVF_MUL),
      .step_add(wk_state_q == WK_OVF_ADD),
      .step_min(wk_state_q == WK_OVF_MIN),
      .step_sum(wk_state_q == WK_OVF_SUM),
      .q_len   (wk_q_len_q),
      .p_len   (wk_p_len_q),
      .pen_o1  (pen_o1),
      .pen_e1  (wk_pen_e1_q),
      .pen_o2  (pen_o2),
      .pen_e2  (wk_pen_e2_q),
      .penalty (ovf_penalty)
  );

  // WALKER CONTROL
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_state_q    <= WK_IDLE;
      wk_row_q      <= {HSL_ROW_ID_W{1'b0}};
      wk_tail_q     <= {AW{1'b0}};
      wk_id_q       <= {ID_W{1'b0}};
      wk_last_q     <= 1'b0;
      wk_overflow_q <= 1'b0;
      wk_release_q  <= 1'b0;
      wk_score_q    <= {SCORE_W{1'b0}};
      wk_q_len_q    <= {LEN_W{1'b0}};
      wk_p_len_q    <= {LEN_W{1'b0}};
      wk_words_q    <= {WORDS_W{1'b0}};
      wk_comp_q     <= COMP_M;
      wk_base_q     <= {AW{1'b0}};
      wk_pass_q     <= {PASS_W{1'b0}};
      wk_lane_q     <= {LANE_W{1'b0}};
      wk_value_q    <= {(OFF_W + 1) {1'b0}};
      wk_side_q     <= {SIDE_W{1'b0}};
      wk_issue_q    <= {SEL_W{1'b0}};
      wk_penalty_q  <= {PEN_W{1'b0}};
      wk_wait_q     <= {WAIT_W{1'b0}};
      rd_ok_q       <= {READS{1'b0}};
      rd_flight_q   <= {(FLIGHT + 1) {1'b0}};
      for (stage = 0; stage <= FLIGHT; stage = stage + 1) begin
        rd_flight_index_q[stage] <= {SEL_W{1'b0}};
        rd_flight_lane_q[stage]  <= {LANE_W{1'b0}};
      end
      best_q      <= {(OFF_W + 1) {1'b0}};
      pick_q      <= {READS{1'b0}};
      front_q     <= {(OFF_W + 1) {1'b0}};
      part_q      <= {(OFF_W + 1) {1'b0}};
      match_len_q <= {TRACE_W{1'b0}};
    end else begin
      rd_flight_q <= {rd_flight_q[FLIGHT-1:0], (wk_state_q == WK_ISSUE) && issue_send};
      rd_flight_index_q[0] <= wk_issue_q;
      rd_flight_lane_q[0] <= issue_lane;
      for (stage = 1; stage <= FLIGHT; stage = stage + 1) begin
        rd_flight_index_q[stage] <= rd_flight_index_q[stage-1];
        rd_flight_lane_q[stage]  <= rd_flight_lane_q[stage-1];
      end

      case (wk_state_q)

        // ITEM START
        WK_IDLE: begin
          if (item_take) begin
            wk_row_q      <= in_end[HSL_AEND_ROW_LSB+:HSL_ROW_ID_W];
            wk_tail_q     <= in_tail;
            wk_id_q       <= in_end[HSL_AEND_ID_LSB+:ID_W];
            wk_last_q     <= in_end[HSL_AEND_LAST_BIT];
            wk_overflow_q <= in_end[HSL_AEND_OVERFLOW_BIT];
            wk_release_q  <= in_release;
            wk_score_q    <= in_end[HSL_AEND_SCORE_LSB+:SCORE_W];
            wk_q_len_q    <= in_end[HSL_AEND_Q_LEN_LSB+:LEN_W];
            wk_p_len_q    <= in_end[HSL_AEND_P_LEN_LSB+:LEN_W];
            wk_words_q    <= {WORDS_W{1'b0}};
            // An item too long to start holds no words and has no trailer.
            if (in_end[HSL_AEND_OVERFLOW_BIT] && too_long) begin
              wk_state_q <= in_release ? WK_FREE : WK_OVF_D;
            end else begin
              wk_state_q <= WK_TRAIL;
            end
          end
        end

        // TRAILER
        WK_TRAIL: begin
          wk_wait_q  <= DATA_WAIT;
          wk_state_q <= WK_TRAIL_WAIT;
        end

        WK_TRAIL_WAIT: begin
          wk_wait_q <= wk_wait_q - {{(WAIT_W - 1) {1'b0}}, 1'b1};
          if (wk_wait_q == {WAIT_W{1'b0}}) begin
            wk_state_q <= WK_TRAIL_DATA;
          end
        end

        WK_TRAIL_DATA: begin
          wk_words_q <= spad_rdata[HSL_STRAIL_WORDS_LSB+:WORDS_W];
          wk_base_q  <= trail_end_base;
          wk_pass_q  <= trail_end_pass;
          wk_lane_q  <= spad_rdata[HSL_STRAIL_END_LANE_LSB+:LANE_W];
          wk_comp_q  <= COMP_M;
          wk_value_q <= {{(OFF_W + 1 - TRACE_W) {1'b0}}, wk_p_len_q[TRACE_W-1:0]};
          if (wk_release_q) begin
            wk_state_q <= WK_FREE;
          end else if (wk_overflow_q) begin
            wk_state_q <= WK_OVF_D;
          end else begin
            wk_wait_q  <= DATA_WAIT;
            wk_state_q <= WK_END_WAIT;
          end
        end

        // END CELL
        WK_END_WAIT: begin
          wk_wait_q <= wk_wait_q - {{(WAIT_W - 1) {1'b0}}, 1'b1};
          if (wk_wait_q == {WAIT_W{1'b0}}) begin
            wk_state_q <= WK_END_DATA;
          end
        end

        WK_END_DATA: begin
          wk_side_q  <= return_side;
          wk_issue_q <= {SEL_W{1'b0}};
          rd_ok_q    <= {READS{1'b0}};
          wk_state_q <= WK_ISSUE;
        end

        // ONE STEP BACK
        // Every state that ends a step clears the issue index and the read
        // flags, so the next step starts issuing at once.
        WK_ISSUE: begin
          rd_ok_q[wk_issue_q] <= issue_ok;
          wk_issue_q          <= wk_issue_q + {{(SEL_W - 1) {1'b0}}, 1'b1};
          if (wk_origin) begin
            wk_state_q <= WK_FREE;
          end else if (wk_issue_q == wk_issue_last) begin
            wk_wait_q  <= PICK_WAIT;
            wk_state_q <= WK_FLIGHT;
          end
        end

        // The maximum is built as the reads come back, one per cycle, and
        // starts on the cycle that reads 0 and 1 are both in.
        WK_FLIGHT: begin
          wk_wait_q <= wk_wait_q - {{(WAIT_W - 1) {1'b0}}, 1'b1};
          if (wk_wait_q == {WAIT_W{1'b0}}) begin
            part_q     <= max_first;
            wk_state_q <= WK_WAIT;
          end
        end

        WK_WAIT: begin
          part_q     <= max_third;
          wk_state_q <= WK_WAIT_LAST;
        end

        WK_WAIT_LAST: begin
          front_q    <= max_front;
          wk_state_q <= wk_m_step ? WK_MAX : WK_GAP_PICK;
        end

        // M CELL
        WK_MAX: begin
          best_q      <= max_all;
          pick_q      <= cand_pick;
          match_len_q <= last_wins ? match_last : match_front;
          wk_state_q  <= WK_PICK;
        end

        WK_PICK: begin
          wk_value_q <= best_q;
          wk_issue_q <= {SEL_W{1'b0}};
          rd_ok_q    <= {READS{1'b0}};
          wk_state_q <= WK_ISSUE;
          if (pick_q[0]) begin
            wk_base_q  <= rd_base_q[0];
            wk_pass_q  <= rd_pass_q[0];
            wk_lane_q  <= rd_lane_q[0];
            wk_value_q <= best_q - 17'sd1;
            wk_side_q  <= rd_side_q[0];
            wk_state_q <= WK_PUSH_X;
          end else if (pick_q[1]) begin
            wk_comp_q <= COMP_I1;
            wk_side_q <= rd_side_q[1];
          end else if (pick_q[2]) begin
            wk_comp_q <= COMP_D1;
            wk_side_q <= rd_side_q[2];
          end else if (pick_q[3]) begin
            wk_comp_q <= COMP_I2;
            wk_side_q <= rd_side_q[3];
          end else if (pick_q[4]) begin
            wk_comp_q <= COMP_D2;
            wk_side_q <= rd_side_q[4];
          end else begin
            wk_state_q <= WK_FREE;
          end
        end

        WK_PUSH_X: begin
          wk_state_q <= WK_ISSUE;
        end

        // GAP CELL
        WK_GAP_PICK: begin
          wk_value_q <= gap_target;
          wk_issue_q <= {SEL_W{1'b0}};
          rd_ok_q    <= {READS{1'b0}};
          wk_state_q <= WK_ISSUE;
          if (gap_ext) begin
            wk_base_q <= rd_base_q[0];
            wk_pass_q <= rd_pass_q[0];
            wk_lane_q <= rd_lane_q[0];
            wk_side_q <= rd_side_q[0];
          end else if (gap_open) begin
            wk_comp_q <= COMP_M;
            wk_base_q <= rd_base_q[1];
            wk_pass_q <= rd_pass_q[1];
            wk_lane_q <= rd_lane_q[1];
            wk_side_q <= rd_side_q[1];
          end else begin
            wk_state_q <= WK_FREE;
          end
        end

        // OVERFLOWED ITEM
        // The runs go on the stack in reverse, so the I run comes out first.
        WK_OVF_D: begin
          wk_state_q <= WK_OVF_I;
        end

        WK_OVF_I: begin
          wk_state_q <= WK_OVF_MUL;
        end

        WK_OVF_MUL: begin
          wk_state_q <= WK_OVF_ADD;
        end

        WK_OVF_ADD: begin
          wk_state_q <= WK_OVF_MIN;
        end

        WK_OVF_MIN: begin
          wk_state_q <= WK_OVF_SUM;
        end

        WK_OVF_SUM: begin
          wk_state_q <= WK_OVF_TOTAL;
        end

        WK_OVF_TOTAL: begin
          wk_penalty_q <= ovf_penalty;
          wk_state_q   <= WK_FREE;
        end

        // WORDS BACK TO THE RING
        WK_FREE: begin
          if (!wk_overflow_q) begin
            wk_penalty_q <= {{(PEN_W - SCORE_W) {1'b0}}, wk_score_q};
          end
          wk_state_q <= wk_release_q ? WK_IDLE : WK_HAND;
        end

        WK_HAND: begin
          wk_state_q <= WK_IDLE;
        end

        default: begin
          wk_state_q <= WK_IDLE;
        end
      endcase
    end
  end

  // WORDS FREED
  // hsl_tbk moves its copy of the row's ring tail by the same count.
  assign free_valid = (wk_state_q == WK_FREE) && (wk_words_q != {WORDS_W{1'b0}});
  assign free_row   = wk_row_q;
  assign free_words = {{(HSL_SPAD_FREE_W - WORDS_W) {1'b0}}, wk_words_q};

  // RUN STACK
  hsl_tbk_runs u_runs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_op   (push_op),
      .push_len  (push_len),
      .item_valid(wk_state_q == WK_HAND),
      .item_id   (wk_id_q),
      .item_last (wk_last_q),
      .item_pen  ({wk_overflow_q, wk_penalty_q, wk_id_q}),
      .idle      (runs_idle),
      .discard   (discard),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_runs  (out_runs),
      .out_item  (out_item),
      .out_last  (out_last),
      .out_pen   (out_pen)
  );

  assign idle = (wk_state_q == WK_IDLE) && runs_idle;
  assign hold = (wk_state_q != WK_IDLE) && (wk_state_q != WK_HAND);

endmodule
