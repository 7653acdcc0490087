// Far store of final anchors and the lane that rescans an anchor's far range row by row.
module hsl_pea_chain_rescan #(
    parameter integer WINDOW = 192
) (
    clk,
    rst_n,
    gamma,
    max_gap,
    upd_valid,
    upd_index,
    upd_r_end,
    upd_q_end,
    upd_score,
    upd_state,
    upd_key,
    probe,
    probe_restart,
    probe_index,
    probe_r_end,
    start,
    start_index,
    start_first,
    start_r_end,
    start_q_end,
    start_span,
    window_score,
    stall,
    done,
    load,
    win_score,
    win_pred,
    win_state
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_chain.vh"
  `include "hsl_rkey_max.vh"

  input wire clk;
  input wire rst_n;
  input wire [HSL_GAMMA_W-1:0] gamma;
  input wire [HSL_GAP_W-1:0] max_gap;

  // FINAL ANCHORS
  input wire upd_valid;
  input wire [HSL_ANCHOR_IDX_W-1:0] upd_index;
  input wire [HSL_AN_R_END_W-1:0] upd_r_end;
  input wire [HSL_QPOS_W-1:0] upd_q_end;
  input wire [HSL_SCORE_W-1:0] upd_score;
  input wire [HSL_CHN_CST_W-1:0] upd_state;
  output wire [HSL_RKEY_W-1:0] upd_key;

  // NEWEST FAR ANCHOR OF THE ANCHOR ENTERING THE SLOT, ONE CYCLE LATER
  input wire probe;
  input wire probe_restart;  // the index of the next probe restarts at 0
  input wire [HSL_ANCHOR_IDX_W-1:0] probe_index;
  output wire [HSL_AN_R_END_W-1:0] probe_r_end;

  // ANCHOR ENTERING THE LAST STAGE
  input wire start;
  input wire [HSL_ANCHOR_IDX_W-1:0] start_index;
  input wire [HSL_ANCHOR_IDX_W-1:0] start_first;
  input wire [HSL_AN_R_END_W-1:0] start_r_end;
  input wire [HSL_QPOS_W-1:0] start_q_end;
  input wire [HSL_SPAN_W-1:0] start_span;
  input wire [HSL_SCORE_W-1:0] window_score;  // read in the cycle after start

  // RESULT
  output wire stall;
  output wire done;
  output wire load;
  output wire [HSL_SCORE_W-1:0] win_score;
  output wire [HSL_ANCHOR_IDX_W-1:0] win_pred;
  output wire [HSL_CHN_CST_W-1:0] win_state;

  localparam integer LANES = HSL_CHN_FAR_LANES;
  localparam integer ROWS = HSL_CHN_FAR_ROWS;
  localparam integer ROW_W = 6;
  localparam integer LANE_W = 4;
  localparam integer POS_W = ROW_W + LANE_W;
  localparam integer ENTRY_W = HSL_CHN_FAR_W;
  localparam integer CST_W = HSL_CHN_CST_W;
  localparam integer KEY_W = HSL_RKEY_W;
  localparam integer OFFSET_W = 27;
  localparam integer TEST_W = 28;
  localparam integer SPREAD_W = HSL_CHN_SPREAD_W;
  localparam integer SPREAD_MAX_Q = HSL_CHN_SPREAD_MAX_Q;
  localparam integer SPREAD_MIN_Q = HSL_CHN_SPREAD_MIN_Q;
  localparam integer SPREAD_MAX_R = HSL_CHN_SPREAD_MAX_R;
  localparam integer SPREAD_MIN_R = HSL_CHN_SPREAD_MIN_R;
  localparam integer WIDE_W = 38;
  localparam integer CARRY = 10;  // row read data to the tree root
  localparam integer PE_STAGES = 5;
  localparam [WIDE_W-1:0] KEY_FLOOR = -(38'sd1 <<< 24);
  localparam [OFFSET_W-1:0] OFFSET_CLIP = 27'h400_0000;
  localparam integer WINDOW_BACK_COUNT = WINDOW + 1;
  localparam [11:0] WINDOW_BACK = WINDOW_BACK_COUNT[11:0];
  localparam [23:0] SCORE_MAX = 24'h7F_FFFF;
  localparam integer LAST_ROW_COUNT = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_COUNT[ROW_W-1:0];
  localparam integer LAST_LANE_COUNT = LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_COUNT[LANE_W-1:0];
  localparam [3:0] FLUSH_LAST = HSL_CHN_RESCAN_FLUSH[3:0];

  genvar lane;
  genvar row;
  genvar stage;

  // KEYS
  // The q_end key is clamped from below, which only raises a bound. The
  // store keeps ring positions, so the index's round is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:POS_W] unused_round = upd_index[11:POS_W];
  wire [11:POS_W] unused_probe_round = probe_index[11:POS_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] key_c_wide;

  assign key_c_wide = $signed({14'd0, upd_score}) - $signed({2'd0, upd_q_end, 4'd0});
  assign upd_key[HSL_RKEY_A_LSB+:HSL_RKEY_A_W] = upd_score;
  assign upd_key[HSL_RKEY_B_LSB+:HSL_RKEY_BC_W] = {1'b0, upd_score} - {5'd0, upd_r_end, 4'd0};
  assign upd_key[HSL_RKEY_C_LSB+:HSL_RKEY_BC_W] = (key_c_wide < $signed(
      KEY_FLOOR
  )) ? KEY_FLOOR[HSL_RKEY_BC_W-1:0] : key_c_wide[HSL_RKEY_BC_W-1:0];

  // STORE WRITE
  reg                wr_valid_q;
  reg  [  POS_W-1:0] wr_index_q;
  reg  [ENTRY_W-1:0] wr_entry_q;
  reg  [  CST_W-1:0] wr_state_q;
  wire [  ROW_W-1:0] wr_row;
  wire [ LANE_W-1:0] wr_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= upd_valid;
    end
  end

  always @(posedge clk) begin
    if (upd_valid) begin
      wr_index_q <= upd_index[POS_W-1:0];
      wr_entry_q <= {upd_score, upd_q_end, upd_r_end};
      wr_state_q <= upd_state;
    end
  end

  assign wr_row  = wr_index_q[LANE_W+:ROW_W];
  assign wr_lane = wr_index_q[0+:LANE_W];

  // ROW SUMMARIES
  // Each row keeps the maxima of the three keys and the extent of its
  // coordinates since its lane 0 was last written, which starts a new round.
  // Every group of eight rows takes its own copy of the write, so that no
  // write field fans out to all 64 rows.
  localparam integer GROUP_ROWS = 8;
  localparam integer GROUPS = ROWS / GROUP_ROWS;

  reg [KEY_W-1:0] row_max_q[0:ROWS-1];
  reg [SPREAD_W-1:0] row_spread_q[0:ROWS-1];  // min r_end, max r_end, min q_end, max q_end
  (* keep *)
  reg [GROUPS-1:0] sum_valid_q;
  (* keep *)
  reg [POS_W-1:0] sum_index_q[0:GROUPS-1];
  (* keep *)
  reg [KEY_W-1:0] sum_key_q[0:GROUPS-1];
  (* keep *)
  reg [15:0] sum_r_end_q[0:GROUPS-1];
  (* keep *)
  reg [31:0] sum_q_end_q[0:GROUPS-1];

  genvar part;

  generate
    for (part = 0; part < GROUPS; part = part + 1) begin : g_summary_copy
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_valid_q[part] <= 1'b0;
        end else begin
          sum_valid_q[part] <= upd_valid;
        end
      end

      always @(posedge clk) begin
        if (upd_valid) begin
          sum_index_q[part] <= upd_index[POS_W-1:0];
          sum_key_q[part]   <= upd_key;
          sum_r_end_q[part] <= upd_r_end;
          sum_q_end_q[part] <= upd_q_end;
        end
      end
    end

    for (row = 0; row < ROWS; row = row + 1) begin : g_row_summary
      localparam integer PART = row / GROUP_ROWS;
      localparam [ROW_W-1:0] ROW = row;

      wire [SPREAD_W-1:0] spread;
      wire [SPREAD_W-1:0] old;
      wire [SPREAD_W-1:0] merged;

      assign spread = {sum_r_end_q[PART], sum_r_end_q[PART], sum_q_end_q[PART], sum_q_end_q[PART]};
      assign old = row_spread_q[row];
      assign merged = {
        (spread[SPREAD_MIN_R+:16] < old[SPREAD_MIN_R+:16]) ? spread[SPREAD_MIN_R+:16] :
            old[SPREAD_MIN_R+:16],
        (spread[SPREAD_MAX_R+:16] > old[SPREAD_MAX_R+:16]) ? spread[SPREAD_MAX_R+:16] :
            old[SPREAD_MAX_R+:16],
        (spread[SPREAD_MIN_Q+:32] < old[SPREAD_MIN_Q+:32]) ? spread[SPREAD_MIN_Q+:32] :
            old[SPREAD_MIN_Q+:32],
        (spread[SPREAD_MAX_Q+:32] > old[SPREAD_MAX_Q+:32]) ? spread[SPREAD_MAX_Q+:32] :
            old[SPREAD_MAX_Q+:32]
      };

      always @(posedge clk) begin
        if (sum_valid_q[PART] && (sum_index_q[PART][LANE_W+:ROW_W] == ROW)) begin
          if (sum_index_q[PART][0+:LANE_W] == {LANE_W{1'b0}}) begin
            row_max_q[row]    <= sum_key_q[PART];
            row_spread_q[row] <= spread;
          end else begin
            row_max_q[row]    <= rkey_max(row_max_q[row], sum_key_q[PART]);
            row_spread_q[row] <= merged;
          end
        end
      end
    end
  endgenerate

  // CONTROL
  reg        [         2:0] state_q;
  reg                       stall_q;
  reg        [        11:0] index_q;
  reg        [   ROW_W-1:0] lo_row_q;
  reg        [   ROW_W-1:0] hi_row_q;
  reg        [        15:0] r_end_q;
  reg        [        31:0] q_end_q;
  reg        [         7:0] span_q;
  reg        [OFFSET_W-1:0] offset_a_q;
  reg        [OFFSET_W-1:0] offset_b_q;
  reg        [OFFSET_W-1:0] offset_c_q;
  reg signed [        16:0] r_floor_q;
  reg signed [        32:0] q_floor_q;
  reg        [        23:0] window_q;
  reg        [   LANES-1:0] lo_lanes_q;
  reg        [   LANES-1:0] hi_lanes_q;
  reg        [    ROWS-1:0] mask_q;
  reg        [         3:0] flush_q;
  reg                       load_q;
  reg        [        23:0] win_score_q;
  reg        [        11:0] win_pred_q;
  wire       [        11:0] index_back;
  // Only the ring positions of the far range's ends are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [        11:0] first_back;
  wire       [        11:0] hi_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [   ROW_W-1:0] lo_row;
  wire       [   ROW_W-1:0] hi_row;
  wire       [   ROW_W-1:0] index_row;
  wire                      wraps;
  wire       [    ROWS-1:0] from_lo;  // rows from the first of the far range
  wire       [    ROWS-1:0] to_hi;  // rows up to its last
  wire       [    ROWS-1:0] mask_next;
  wire                      window_max;
  reg        [   ROW_W-1:0] pick_row_q;  // row read in this cycle
  wire       [    ROWS-1:0] pick_one;
  wire       [    ROWS-1:0] mask_rest;
  wire       [   ROW_W-1:0] pick_next;
  wire                      walk_next;
  wire                      mask_empty;
  wire                      read_en;
  wire                      last_read;
  wire                      compare;

  // The far range is [max(first, index - 1024), index - WINDOW - 1].
  assign index_back = start_index - 12'd1024;
  assign first_back = (start_index[11:10] != 2'd0 && index_back > start_first) ? index_back : start_first;
  assign hi_index = start_index - WINDOW_BACK;
  assign lo_row = lo_row_q;
  assign hi_row = hi_row_q;
  assign index_row = index_q[LANE_W+:ROW_W];
  assign wraps = (lo_row > hi_row);
  assign from_lo = {ROWS{1'b1}} << lo_row;
  assign to_hi = {ROWS{1'b1}} >> (LAST_ROW - hi_row);
  assign window_max = (window_score == SCORE_MAX);

  // ROW TEST
  // A row passes when each of its three sums exceeds the window result and
  // its extent admits a valid predecessor. Each sum is compared as one
  // three-input add, straight from the window result. The row of the
  // anchor's own position mixes window anchors in its low lanes with far
  // anchors written before its lane 0, so its summaries do not cover it and
  // it is read whenever it holds a far index.
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row_test
      localparam [ROW_W-1:0] ROW = row;

      wire                       in_range;
      wire                       split;
      wire signed [  TEST_W-1:0] gap_a;
      wire signed [  TEST_W-1:0] gap_b;
      wire signed [  TEST_W-1:0] gap_c;
      wire                       keys_pass;
      wire                       extent_pass;
      wire        [SPREAD_W-1:0] spread;

      assign spread = row_spread_q[row];
      assign in_range = wraps ? (from_lo[row] || to_hi[row]) : (from_lo[row] && to_hi[row]);
      assign split = (ROW == index_row) && (index_q[0+:LANE_W] != {LANE_W{1'b0}});
      assign gap_a = $signed(
          {4'd0, window_score}
      ) - $signed(
          {4'd0, row_max_q[row][HSL_RKEY_A_LSB+:HSL_RKEY_A_W]}
      ) - $signed(
          {1'b0, offset_a_q}
      );
      assign gap_b = $signed(
          {4'd0, window_score}
      ) - $signed(
          {{3{row_max_q[row][HSL_RKEY_B_LSB+HSL_RKEY_BC_W-1]}},
          row_max_q[row][HSL_RKEY_B_LSB+:HSL_RKEY_BC_W]}
      ) - $signed(
          {1'b0, offset_b_q}
      );
      assign gap_c = $signed(
          {4'd0, window_score}
      ) - $signed(
          {{3{row_max_q[row][HSL_RKEY_C_LSB+HSL_RKEY_BC_W-1]}},
          row_max_q[row][HSL_RKEY_C_LSB+:HSL_RKEY_BC_W]}
      ) - $signed(
          {1'b0, offset_c_q}
      );
      assign keys_pass = !window_max && gap_a[TEST_W-1] && gap_b[TEST_W-1] && gap_c[TEST_W-1];
      assign extent_pass = (spread[SPREAD_MIN_R+:16] < r_end_q) && ($signed(
          {1'b0, spread[SPREAD_MAX_R+:16]}
      ) >= r_floor_q) && (spread[SPREAD_MIN_Q+:32] < q_end_q) && ($signed(
          {1'b0, spread[SPREAD_MAX_Q+:32]}
      ) >= q_floor_q);
      assign mask_next[row] = in_range && (split || (keys_pass && extent_pass));
    end
  endgenerate

  // ROW PICK
  // Lowest row of the mask first, as a priority over eight groups of eight.
  // The row is picked one cycle ahead of its read, so that the macro
  // addresses come from flops. The first row, or the end of a rescan with an
  // empty mask, has a cycle of its own after the row test, because neither
  // the priority nor the empty test fits behind it.
  function [ROW_W-1:0] lowest_row;
    input [ROWS-1:0] rows;
    integer group;
    integer member;
    reg [2:0] pick_group;
    reg [7:0] group_bits;
    reg [2:0] pick_member;
    begin
      pick_group = 3'd0;
      for (group = 7; group >= 0; group = group - 1) if (|rows[group*8+:8]) pick_group = group[2:0];
      group_bits  = rows[pick_group*8+:8];
      pick_member = 3'd0;
      for (member = 7; member >= 0; member = member - 1)
      if (group_bits[member]) pick_member = member[2:0];
      lowest_row = {pick_group, pick_member};
    end
  endfunction

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_pick
      assign pick_one[row] = (pick_row_q == row);
    end
  endgenerate

  assign mask_rest  = mask_q & ~pick_one;
  assign pick_next  = lowest_row((state_q == HSL_CHN_RS_PICK) ? mask_q : mask_rest);
  assign mask_empty = (mask_q == {ROWS{1'b0}});
  assign walk_next  = ((state_q == HSL_CHN_RS_PICK) && !mask_empty) || (read_en && !last_read);

  always @(posedge clk) begin
    pick_row_q <= pick_next;
  end

  assign read_en   = (state_q == HSL_CHN_RS_WALK);
  assign last_read = read_en && (mask_rest == {ROWS{1'b0}});
  assign compare   = (state_q == HSL_CHN_RS_FLUSH) && (flush_q == FLUSH_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HSL_CHN_RS_IDLE;
      stall_q <= 1'b0;
      flush_q <= 4'd0;
      mask_q  <= {ROWS{1'b0}};
    end else begin
      case (state_q)
        HSL_CHN_RS_IDLE: begin
          if (start) begin
            state_q <= HSL_CHN_RS_MASK;
            stall_q <= 1'b1;
          end
        end
        HSL_CHN_RS_MASK: begin
          mask_q  <= mask_next;
          state_q <= HSL_CHN_RS_PICK;
        end
        HSL_CHN_RS_PICK: begin
          if (mask_empty) begin
            state_q <= HSL_CHN_RS_DONE;
            stall_q <= 1'b0;
          end else begin
            state_q <= HSL_CHN_RS_WALK;
          end
        end
        HSL_CHN_RS_WALK: begin
          mask_q  <= mask_rest;
          flush_q <= 4'd0;
          if (last_read) state_q <= HSL_CHN_RS_FLUSH;
        end
        HSL_CHN_RS_FLUSH: begin
          flush_q <= flush_q + 4'd1;
          if (compare) begin
            state_q <= HSL_CHN_RS_DONE;
            stall_q <= 1'b0;
          end
        end
        default: state_q <= HSL_CHN_RS_IDLE;
      endcase
    end
  end

  // Offsets above 2^26 are clipped, which still passes every row.
  wire [37:0] q_offset;

  assign q_offset = {2'd0, start_q_end, 4'd0};

  always @(posedge clk) begin
    if (start) begin
      index_q <= start_index;
      lo_row_q <= first_back[LANE_W+:ROW_W];
      hi_row_q <= hi_index[LANE_W+:ROW_W];
      lo_lanes_q <= {LANES{1'b1}} << first_back[0+:LANE_W];
      hi_lanes_q <= {LANES{1'b1}} >> (LAST_LANE - hi_index[0+:LANE_W]);
      r_end_q <= start_r_end;
      q_end_q <= start_q_end;
      span_q <= start_span;
      offset_a_q <= {{(OFFSET_W - 12) {1'b0}}, start_span, 4'd0};
      offset_b_q <= {{(OFFSET_W - 20) {1'b0}}, start_r_end, 4'd0};
      offset_c_q <= (q_offset[37:OFFSET_W] != {(38 - OFFSET_W) {1'b0}}) ? OFFSET_CLIP :
          q_offset[OFFSET_W-1:0];
      r_floor_q <= $signed({1'b0, start_r_end}) - $signed({1'b0, max_gap});
      q_floor_q <= $signed({1'b0, start_q_end}) - $signed({17'd0, max_gap});
    end
    if (state_q == HSL_CHN_RS_MASK) begin
      window_q <= window_score;
    end
  end

  // LANE MEMORIES
  // Outside a rescan the memories read the newest far anchor of each
  // entering anchor. Entry is held during a rescan, so the two never meet.
  // Every lane memory has its own copy of the read row and of the walk
  // enable, set one cycle ahead, because a single net to all the macros is
  // far too slow. The keep attribute stops synthesis from joining the copies.
  localparam [POS_W-1:0] PROBE_FIRST = {POS_W{1'b0}} - WINDOW_BACK[POS_W-1:0];

  wire [ENTRY_W-1:0] entry                                        [0:LANES-1];
  wire [  POS_W-1:0] probe_pos;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  POS_W-1:0] probe_pos_next;  // only its row is set ahead
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  ROW_W-1:0] store_row_next;
  reg  [ LANE_W-1:0] probe_lane_q;

  assign probe_pos = probe_index[POS_W-1:0] - WINDOW_BACK[POS_W-1:0];
  assign probe_pos_next = probe_restart ? PROBE_FIRST : (probe ? probe_pos + 1'b1 : probe_pos);
  assign store_row_next = walk_next ? pick_next : probe_pos_next[LANE_W+:ROW_W];

  always @(posedge clk) begin
    if (probe) begin
      probe_lane_q <= probe_pos[0+:LANE_W];
    end
  end

  assign probe_r_end = entry[probe_lane_q][HSL_CHN_FAR_R_END+:16];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_store
      (* keep *)
      reg [ROW_W-1:0] store_row_q;
      (* keep *)
      reg             store_walk_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          store_walk_q <= 1'b0;
        end else begin
          store_walk_q <= walk_next;
        end
      end

      always @(posedge clk) begin
        store_row_q <= store_row_next;
      end

      hsl_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(ROWS)
      ) u_lane (
          .clk    (clk),
          .rd_en  (store_walk_q || probe),
          .rd_addr(store_row_q),
          .rd_data(entry[lane]),
          .wr_en  (wr_valid_q && (wr_lane == lane)),
          .wr_addr(wr_row),
          .wr_data(wr_entry_q)
      );
    end
  endgenerate

  // ROW IN FLIGHT
  // row_q[k] is the row read k cycles ago. below_q[k] marks the lanes whose
  // position lies below the anchor's own, whose index is therefore in the
  // anchor's own 1,024 round rather than the one before.
  reg              row_valid_q;
  reg  [ROW_W-1:0] row_q       [1:CARRY+1];
  reg  [LANES-1:0] below_q     [2:CARRY+1];
  wire [LANES-1:0] below_now;

  assign below_now = (row_q[1] < index_row) ? {LANES{1'b1}} :
      ((row_q[1] == index_row) ? ~({LANES{1'b1}} << index_q[0+:LANE_W]) : {LANES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
    end else begin
      row_valid_q <= read_en;
    end
  end

  generate
    for (stage = 1; stage <= CARRY + 1; stage = stage + 1) begin : g_row_carry
      always @(posedge clk) begin
        if (stage == 1) row_q[stage] <= pick_row_q;
        else row_q[stage] <= row_q[stage-1];
      end
    end
    for (stage = 2; stage <= CARRY + 1; stage = stage + 1) begin : g_below_carry
      always @(posedge clk) begin
        if (stage == 2) below_q[stage] <= below_now;
        else below_q[stage] <= below_q[stage-1];
      end
    end
  endgenerate

  // SCORING SLOTS
  wire        [   LANES-1:0] slot_valid;
  wire        [   LANES-1:0] leaf_in_valid;
  wire signed [        25:0] slot_score    [0:LANES-1];
  reg         [        23:0] slot_f_q      [0:LANES-1] [1:PE_STAGES];
  reg         [   LANES-1:0] leaf_valid_q;
  reg         [LANES*24-1:0] leaf_score_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_slot
      localparam integer LEAF = LANES - 1 - lane;  // the higher lane wins a tie in the tree

      wire in_range;
      wire nonnegative;
      wire [23:0] sum;
      /* verilator lint_off UNUSEDSIGNAL */
      wire wins;  // nothing is held here, only the sum is used
      /* verilator lint_on UNUSEDSIGNAL */

      assign in_range = row_valid_q && ((row_q[1] != lo_row) || lo_lanes_q[lane]) &&
          ((row_q[1] != hi_row) || hi_lanes_q[lane]);

      // The slot scores its predecessor straight from the direct port, and
      // its wavefront side is unused.
      /* verilator lint_off PINCONNECTEMPTY */
      hsl_pea_pe #(
          .DIRECT_PRED(1)
      ) u_pe (
          .clk(clk),
          .rst_n(rst_n),
          .row_own(1'b0),
          .advance(1'b1),
          .op_valid(1'b1),
          .shift(1'b0),
          .clear(1'b0),
          .gamma(gamma),
          .max_gap(max_gap),
          .cur_gc(1'b0),
          .cur_vertex(16'd0),
          .cur_r_end(r_end_q),
          .cur_q_end(q_end_q),
          .cur_span(span_q),
          .gc_base(24'd0),
          .gc_valid(1'b0),
          .gc_distance(16'd0),
          .shift_in_valid(1'b0),
          .shift_in_pred(64'd0),
          .shift_out_valid(),
          .shift_out_pred(),
          .direct_valid(in_range),
          .direct_pred({
            entry[lane][HSL_CHN_FAR_Q_END+:32], entry[lane][HSL_CHN_FAR_R_END+:16], 16'd0
          }),
          .score_valid(slot_valid[lane]),
          .score(slot_score[lane]),
          .chain_busy(),
          .src_load(1'b0),
          .mis_src(16'sd0),
          .ins1_src(16'sd0),
          .del1_src(16'sd0),
          .ins2_src(16'sd0),
          .del2_src(16'sd0),
          .src_diag(14'sd0),
          .src_lane_on(1'b0),
          .src_origin(1'b0),
          .q_len(12'd0),
          .p_len(12'd0),
          .compute(1'b0),
          .extend(1'b0),
          .fix(1'b0),
          .fix_offset(16'sd0),
          .finish(1'b0),
          .lane_m(),
          .lane_query(),
          .wbuf_m(),
          .wbuf_ins1(),
          .wbuf_del1(),
          .wbuf_ins2(),
          .wbuf_del2(),
          .wbuf_diag()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      for (stage = 1; stage <= PE_STAGES; stage = stage + 1) begin : g_f
        always @(posedge clk) begin
          if (stage == 1) slot_f_q[lane][stage] <= entry[lane][HSL_CHN_FAR_SCORE+:24];
          else slot_f_q[lane][stage] <= slot_f_q[lane][stage-1];
        end
      end

      hsl_pea_chain_acs u_sum (
          .held       (24'd0),
          .strict     (1'b0),
          .pred_score (slot_f_q[lane][PE_STAGES]),
          .link_score (slot_score[lane]),
          .wins       (wins),
          .nonnegative(nonnegative),
          .sum        (sum)
      );

      assign leaf_in_valid[lane] = slot_valid[lane] && nonnegative;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          leaf_valid_q[LEAF] <= 1'b0;
        end else begin
          leaf_valid_q[LEAF] <= leaf_in_valid[lane];
        end
      end

      always @(posedge clk) begin
        leaf_score_q[LEAF*24+:24] <= sum;
      end
    end
  endgenerate

  // ROW MAXIMUM
  wire        tree_valid;
  wire [23:0] tree_score;
  wire [ 3:0] tree_tag;

  hsl_pea_chain_tree #(
      .LEAVES(LANES),
      .LEVELS(LANE_W),
      .TAG_W (LANE_W)
  ) u_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (1'b1),
      .leaf_valid(leaf_valid_q),
      .leaf_score(leaf_score_q),
      .best_valid(tree_valid),
      .best_score(tree_score),
      .best_tag  (tree_tag)
  );

  // RUNNING BEST
  // Candidates are keyed by score and then index, so the order of the rows
  // does not matter.
  reg               acc_valid_q;
  reg  [      23:0] acc_score_q;
  reg  [      11:0] acc_index_q;
  wire [LANE_W-1:0] tree_lane;
  wire [      11:0] tree_index;
  wire [       1:0] index_round;
  wire              tree_better;

  assign tree_lane = ~tree_tag;
  assign index_round = below_q[CARRY+1][tree_lane] ? index_q[11:10] : (index_q[11:10] - 2'd1);
  assign tree_index = {index_round, row_q[CARRY+1], tree_lane};
  assign tree_better = !acc_valid_q || (tree_score > acc_score_q) ||
      ((tree_score == acc_score_q) && (tree_index > acc_index_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
    end else if (state_q == HSL_CHN_RS_MASK) begin
      acc_valid_q <= 1'b0;
    end else if (tree_valid) begin
      acc_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tree_valid && tree_better) begin
      acc_score_q <= tree_score;
      acc_index_q <= tree_index;
    end
  end

  // RESULT
  // The far best must beat the window outright.
  wire [CST_W-1:0] table_state;

  hsl_ram_1r1w #(
      .WIDTH(CST_W),
      .DEPTH(1 << POS_W)
  ) u_state (
      .clk    (clk),
      .rd_en  (compare && acc_valid_q),
      .rd_addr(acc_index_q[POS_W-1:0]),
      .rd_data(table_state),
      .wr_en  (wr_valid_q),
      .wr_addr(wr_index_q),
      .wr_data(wr_state_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else if (state_q == HSL_CHN_RS_MASK) begin
      load_q <= 1'b0;
    end else if (compare) begin
      load_q <= acc_valid_q && (acc_score_q > window_q);
    end
  end

  always @(posedge clk) begin
    if (compare) begin
      win_score_q <= acc_score_q;
      win_pred_q  <= acc_index_q;
    end
  end

  assign stall     = stall_q;
  assign done      = (state_q == HSL_CHN_RS_DONE);
  assign load      = load_q;
  assign win_score = win_score_q;
  assign win_pred  = win_pred_q;
  assign win_state = table_state;

endmodule
