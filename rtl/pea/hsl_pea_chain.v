// Chaining datapath of the PE array for linear and graph chaining.
module hsl_pea_chain #(
    parameter integer ROWS = 16
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [        1583:0] cmd_job_ctx,
    input  wire [         251:0] seq_xcmd,
    input  wire                  seq_pea_cmd_valid,
    output wire                  pea_seq_cmd_ready,
    output wire                  pea_seq_done_valid,
    input  wire                  seq_pea_done_ready,
    output wire [           2:0] pea_seq_done_op,
    input  wire [           1:0] seq_pea_mode,
    // GLOBAL BUFFER PORT 2
    output wire                  glb_req,
    output wire                  glb_we,
    output wire [          15:0] glb_addr,
    output wire [         255:0] glb_wdata,
    input  wire                  glb_gnt,
    input  wire                  glb_rvalid,
    input  wire [         255:0] glb_rdata,
    // RANGE QUERY
    output wire                  pea_rmq_clear,
    output wire                  pea_rmq_upd_valid,
    output wire [          11:0] pea_rmq_upd_index,
    output wire [          23:0] pea_rmq_upd_score,
    output wire [         120:0] pea_rmq_upd_state,
    output wire                  pea_rmq_qry_valid,
    output wire [          11:0] pea_rmq_qry_index,
    output wire [          11:0] pea_rmq_qry_first,
    input  wire                  rmq_pea_res_valid,
    input  wire                  rmq_pea_res_found,
    input  wire [          11:0] rmq_pea_res_index,
    input  wire [          23:0] rmq_pea_res_score,
    input  wire [         120:0] rmq_pea_res_state,
    // HSL_FLT
    output wire                  pea_flt_anchor_valid,
    input  wire                  flt_pea_anchor_ready,
    output wire [          48:0] pea_flt_anchor,
    output wire                  pea_flt_chain_valid,
    input  wire                  flt_pea_chain_ready,
    output wire [         160:0] pea_flt_chain,
    output wire                  pea_flt_lc_last,
    input  wire                  flt_pea_gc_valid,
    output wire                  pea_flt_gc_ready,
    input  wire [         172:0] flt_pea_gc,
    output wire                  pea_flt_gcr_valid,
    input  wire                  flt_pea_gcr_ready,
    output wire [          40:0] pea_flt_gcr,
    output wire                  pea_prf_lc_anchor,
    // PE ARRAY
    output wire [      ROWS-1:0] chain_row_advance,
    output wire [      ROWS-1:0] chain_row_valid,
    output wire [      ROWS-1:0] chain_row_shift,
    output wire [      ROWS-1:0] chain_row_clear,
    output wire [      ROWS-1:0] chain_row_group,
    output wire [   16*ROWS-1:0] chain_row_gamma,
    output wire [   16*ROWS-1:0] chain_row_max_gap,
    output wire [   65*ROWS-1:0] chain_row_anchor,
    output wire [    8*ROWS-1:0] chain_row_span,
    output wire [   24*ROWS-1:0] chain_row_base,
    output wire [          64:0] chain_entry_pred,
    output wire [         135:0] chain_gc_cand,
    output wire [      ROWS-1:0] chain_load,
    output wire [         779:0] chain_load_pred,
    output wire                  chain_pe_last,
    input  wire [   12*ROWS-1:0] array_chain_valid,
    input  wire [12*26*ROWS-1:0] array_chain_score
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  // PIPELINE PLAN
  // An anchor is taken into the entry slot one cycle before stage 0, so that
  // the pipeline enable and the broadcast copies come from registers. It
  // enters stage 0 on the next advance and its score is final in stage
  // FINAL. The range query leaves from the slot as the anchor enters stage 0
  // and its answer is scored from stage RMQ_STAGE. Window
  // predecessors up to NEAR behind are folded one per stage in stages 7 to
  // FINAL as their scores become final. Farther ones go through the tree, and
  // their best meets the range candidate in stage MERGE.
  //
  // An anchor's update reaches the range tree one cycle after stage FINAL and
  // is visible to queries one cycle later, while the newest anchor of a range
  // entered WINDOW + 1 cycles before the query. WINDOW must therefore be at
  // least FINAL + 1 = 23, which leaves 25 cycles in the small build.
  localparam integer WINDOW = HSL_PE_PER_ROW * ROWS;
  localparam integer RMQ_LATENCY = HSL_RMQ_LATENCY;
  localparam integer RMQ_STAGE = RMQ_LATENCY + 1;
  localparam integer FINAL = RMQ_STAGE + 7;
  localparam integer MERGE = FINAL - 1;
  localparam integer FOLD_FIRST = 7;
  localparam integer NEAR = FINAL - FOLD_FIRST + 1;
  localparam integer FAR = WINDOW - NEAR;
  localparam integer TREE_LEVELS = $clog2(FAR);
  localparam integer PICK = FOLD_FIRST + TREE_LEVELS;
  localparam integer HIST = FAR + TREE_LEVELS + 1;
  localparam integer GC_SLOTS = HSL_KGC_MAX;
  localparam integer LANES = HSL_PE_PER_ROW;
  localparam integer DRAIN_W = 5;
  localparam integer DRAIN_COUNT = FINAL + 1;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = DRAIN_COUNT[DRAIN_W-1:0];
  localparam integer PICK_OFFSET = TREE_LEVELS + 1;
  localparam [23:0] SCORE_MAX = 24'h7F_FFFF;

  // OPERATION FIELDS
  localparam integer OP_GC = 0;
  localparam integer OP_LAST = 1;
  localparam integer OP_START_MAX = 2;
  localparam integer OP_INDEX = 3;
  localparam integer OP_VERTEX = 15;
  localparam integer OP_R_END = 31;
  localparam integer OP_Q_END = 47;
  localparam integer OP_SPAN = 79;
  localparam integer OP_START = 87;
  localparam integer OP_Q_START = 111;
  localparam integer OP_R_START = 143;
  localparam integer OP_W = 159;

  // CHAIN STATE, WINNER AND HISTORY FIELDS
  localparam integer CST_W = 73;  // chain start, count, q_start, r_start as in HSL_AST
  localparam integer CST_COUNT = 12;
  localparam integer WIN_SCORE = 0;
  localparam integer WIN_PRED_VALID = 24;
  localparam integer WIN_PRED = 25;
  localparam integer WIN_STATE = 37;
  localparam integer WIN_W = WIN_STATE + CST_W;
  localparam integer HIST_W = 24 + CST_W;

  // CONTROL STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LC = 3'd1;
  localparam [2:0] ST_GC = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_FLUSH = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;
  localparam [2:0] ST_DONE = 3'd6;

  genvar lane;
  genvar stage;

  // Chain state of an anchor that takes the given predecessor.
  function [CST_W-1:0] extend;
    input [CST_W-1:0] pred_state;
    begin
      extend = pred_state;
      extend[CST_COUNT+:13] = pred_state[CST_COUNT+:13] + 13'd1;
    end
  endfunction

  // Graph chaining and linear chaining share the datapath, and the mode of
  // the array is set by the command's operation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           1:0] unused_mode = seq_pea_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  // COMMAND
  // Only the operation, the slot, the anchor count and base of the command
  // and gamma and the gap of the job are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_XCMD_W-1:0] cmd;
  reg  [HSL_JCTX_W-1:0] job;
  wire [  HSL_AN_W-1:0] feed_anchor;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [           2:0] state_q;
  reg  [           2:0] op_code_q;
  reg  [          15:0] gamma_q;
  reg  [          15:0] max_gap_q;
  reg  [          12:0] anchors_q;
  reg  [          12:0] entered_q;
  reg  [   DRAIN_W-1:0] drain_q;
  reg                   start_q;
  wire                  cmd_take;
  wire [           2:0] cmd_op;
  wire                  room_lc;
  wire                  room_gc;
  wire                  drained;
  wire                  feed_valid;
  wire                  gc_in_valid;
  wire [ HSL_GCI_W-1:0] gc_item;
  wire                  fill_lc;
  wire                  fill_gc;
  reg  [           2:0] state_next;
  wire                  advance_next;
  reg                   advance_q;
  (* keep *)
  reg                   advance_hist_q;
  (* keep *)
  reg                   advance_far_q;

  assign cmd = seq_xcmd;
  assign cmd_op = cmd[HSL_XCMD_OP_LSB+:HSL_OP_W];
  assign cmd_take = seq_pea_cmd_valid && (state_q == ST_IDLE);

  // Slot 3 does not exist and reads slot 0.
  always @(*) begin
    case (cmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_SLOT_LSB+:HSL_SLOT_W])
      2'd1: job = cmd_job_ctx[HSL_JCTX_W+:HSL_JCTX_W];
      2'd2: job = cmd_job_ctx[2*HSL_JCTX_W+:HSL_JCTX_W];
      default: job = cmd_job_ctx[0+:HSL_JCTX_W];
    endcase
  end

  // The entry slot is free in every cycle, because an anchor in the slot
  // always advances into stage 0 in the next one.
  assign fill_lc = (state_q == ST_LC) && feed_valid && room_lc && (entered_q != anchors_q);
  assign fill_gc = (state_q == ST_GC) && gc_in_valid && room_gc;

  always @(*) begin
    state_next = state_q;
    case (state_q)
      ST_IDLE: begin
        if (cmd_take) begin
          if (cmd_op == HSL_OP_LC) state_next = ST_LC;
          else if (cmd_op == HSL_OP_GC) state_next = ST_GC;
          else state_next = ST_DONE;
        end
      end
      ST_LC: begin
        if (entered_q == anchors_q || (fill_lc && entered_q + 13'd1 == anchors_q)) begin
          state_next = ST_DRAIN;
        end
      end
      ST_GC: begin
        if (fill_gc && gc_item[HSL_GCI_LAST_BIT]) state_next = ST_DRAIN;
      end
      ST_DRAIN: begin
        if (drain_q == DRAIN_CYCLES) state_next = ST_FLUSH;
      end
      ST_FLUSH: state_next = ST_FINISH;
      ST_FINISH: begin
        if (drained) state_next = ST_DONE;
      end
      ST_DONE: begin
        if (seq_pea_done_ready) state_next = ST_IDLE;
      end
      default:  state_next = ST_IDLE;
    endcase
  end

  // PIPELINE ENABLE
  // The enable of the whole datapath is a register. The history, the far
  // tree and every PE row hold their own copies of it.
  assign advance_next = fill_lc || fill_gc || (state_next == ST_DRAIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      op_code_q      <= HSL_OP_LC;
      anchors_q      <= 13'd0;
      entered_q      <= 13'd0;
      drain_q        <= {DRAIN_W{1'b0}};
      start_q        <= 1'b0;
      advance_q      <= 1'b0;
      advance_hist_q <= 1'b0;
      advance_far_q  <= 1'b0;
    end else begin
      state_q        <= state_next;
      start_q        <= cmd_take;
      advance_q      <= advance_next;
      advance_hist_q <= advance_next;
      advance_far_q  <= advance_next;
      if (cmd_take) begin
        op_code_q <= cmd_op;
        anchors_q <= cmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_ANCHORS_LSB+:HSL_ANCHOR_CNT_W];
        entered_q <= 13'd0;
      end else if (fill_lc) begin
        entered_q <= entered_q + 13'd1;
      end
      if (state_q != ST_DRAIN) begin
        drain_q <= {DRAIN_W{1'b0}};
      end else begin
        drain_q <= drain_q + {{(DRAIN_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_take) begin
      gamma_q   <= job[HSL_JD_GAMMA_LSB+:HSL_GAMMA_W];
      max_gap_q <= job[HSL_JD_MAX_GAP_LSB+:HSL_GAP_W];
    end
  end

  assign pea_seq_cmd_ready  = (state_q == ST_IDLE);
  assign pea_seq_done_valid = (state_q == ST_DONE);
  assign pea_seq_done_op    = op_code_q;

  // ANCHOR FEED
  wire start_lc;

  assign start_lc = cmd_take && (cmd_op == HSL_OP_LC);

  hsl_pea_chain_feed u_feed (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start_lc),
      .start_base  (cmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_ANCHOR_BASE_LSB+:16]),
      .start_count (cmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_ANCHORS_LSB+:HSL_ANCHOR_CNT_W]),
      .glb_req     (glb_req),
      .glb_we      (glb_we),
      .glb_addr    (glb_addr),
      .glb_wdata   (glb_wdata),
      .glb_gnt     (glb_gnt),
      .glb_rvalid  (glb_rvalid),
      .glb_rdata   (glb_rdata),
      .anchor_valid(feed_valid),
      .anchor      (feed_anchor),
      .anchor_take (fill_lc)
  );

  // GRAPH CHAINING ITEMS
  hsl_skid #(
      .WIDTH(HSL_GCI_W)
  ) u_gc_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flt_pea_gc_valid),
      .in_ready (pea_flt_gc_ready),
      .in_data  (flt_pea_gc),
      .out_valid(gc_in_valid),
      .out_ready(fill_gc),
      .out_data (gc_item)
  );

  // ENTRY SLOT
  // slot_first_q is the index of the first anchor of the vertex of the
  // anchor in the slot.
  reg                             slot_valid_q;
  reg                             slot_lc_q;
  reg  [                OP_W-1:0] slot_op_q;
  reg  [                    11:0] slot_first_q;
  reg  [GC_SLOTS*HSL_GCAND_W-1:0] slot_cand_q;
  wire [                    15:0] in_vertex;
  wire [                    11:0] in_index;
  wire                            in_new_vertex;
  wire [                    11:0] in_first;
  wire [                OP_W-1:0] lc_op;
  wire [                OP_W-1:0] gc_op;

  assign in_vertex = feed_anchor[HSL_AN_VERTEX_LSB+:HSL_VERTEX_W];
  assign in_index = entered_q[11:0];
  assign in_new_vertex = (entered_q == 13'd0) || (in_vertex != slot_op_q[OP_VERTEX+:16]);
  assign in_first = in_new_vertex ? in_index : slot_first_q;

  assign lc_op[OP_GC] = 1'b0;
  assign lc_op[OP_LAST] = (entered_q + 13'd1 == anchors_q);
  assign lc_op[OP_START_MAX] = 1'b0;
  assign lc_op[OP_INDEX+:12] = in_index;
  assign lc_op[OP_VERTEX+:16] = in_vertex;
  assign lc_op[OP_R_END+:16] = feed_anchor[HSL_AN_R_END_LSB+:HSL_AN_R_END_W];
  assign lc_op[OP_Q_END+:32] = feed_anchor[HSL_AN_Q_END_LSB+:HSL_QPOS_W];
  assign lc_op[OP_SPAN+:8] = feed_anchor[HSL_AN_SPAN_LSB+:HSL_SPAN_W];
  assign lc_op[OP_START+:24] = {12'b0, feed_anchor[HSL_AN_SPAN_LSB+:HSL_SPAN_W], 4'b0};
  assign lc_op[OP_Q_START+:48] = 48'd0;

  assign gc_op[OP_GC] = 1'b1;
  assign gc_op[OP_LAST] = gc_item[HSL_GCI_LAST_BIT];
  assign gc_op[OP_START_MAX] = (gc_item[HSL_GCI_SCORE_LSB+:24] == SCORE_MAX);
  assign gc_op[OP_INDEX+:12] = gc_item[HSL_GCI_INDEX_LSB+:12];
  assign gc_op[OP_VERTEX+:72] = 72'd0;
  assign gc_op[OP_START+:24] = gc_item[HSL_GCI_SCORE_LSB+:24];
  assign gc_op[OP_Q_START+:48] = 48'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_lc_q    <= 1'b0;
    end else begin
      slot_valid_q <= fill_lc || fill_gc;
      slot_lc_q    <= fill_lc;
    end
  end

  always @(posedge clk) begin
    if (fill_lc) begin
      slot_op_q    <= lc_op;
      slot_first_q <= in_first;
    end else if (fill_gc) begin
      slot_op_q   <= gc_op;
      slot_cand_q <= gc_item[HSL_GCI_CAND_LSB+:GC_SLOTS*HSL_GCAND_W];
    end
  end

  // STAGE 0
  // The range query leaves as the anchor enters stage 0.
  reg                            op_valid_q[0:FINAL];
  reg [                OP_W-1:0] op_q      [0:FINAL];
  reg [GC_SLOTS*HSL_GCAND_W-1:0] gc_cand_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q[0] <= 1'b0;
    end else if (advance_q) begin
      op_valid_q[0] <= slot_valid_q;
    end
  end

  always @(posedge clk) begin
    if (slot_valid_q) begin
      op_q[0] <= slot_op_q;
    end
    if (slot_valid_q && !slot_lc_q) begin
      gc_cand_q <= slot_cand_q;
    end
  end

  assign pea_rmq_clear     = start_q && (op_code_q == HSL_OP_LC);
  assign pea_rmq_qry_valid = slot_lc_q;
  assign pea_rmq_qry_index = slot_op_q[OP_INDEX+:12];
  assign pea_rmq_qry_first = slot_first_q;
  assign pea_prf_lc_anchor = slot_lc_q;

  // OPERATION PIPELINE
  // Stage 1 adds the anchor's own start on the query and on the vertex.
  generate
    for (stage = 1; stage <= FINAL; stage = stage + 1) begin : g_op
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          op_valid_q[stage] <= 1'b0;
        end else if (advance_q) begin
          op_valid_q[stage] <= op_valid_q[stage-1];
        end
      end

      if (stage == 1) begin : g_own
        always @(posedge clk) begin
          if (advance_q) begin
            op_q[1] <= op_q[0];
            op_q[1][OP_Q_START+:32] <= op_q[0][OP_Q_END+:32] - {24'b0, op_q[0][OP_SPAN+:8]};
            op_q[1][OP_R_START+:16] <= op_q[0][OP_R_END+:16] - {8'b0, op_q[0][OP_SPAN+:8]};
          end
        end
      end else begin : g_carry
        always @(posedge clk) begin
          if (advance_q) begin
            op_q[stage] <= op_q[stage-1];
          end
        end
      end
    end
  endgenerate

  // PE ROWS
  // The window lives in the PE array: slot p holds the anchor p + 1 places
  // ahead of the one in stage 0. Every row keeps its own copy of the
  // enable, gamma, the gap and the fields of the anchor in stage 0, so the
  // fan-out from the entry slot ends in a register ahead of the PE
  // arithmetic. The keep attribute stops synthesis from joining the copies.
  localparam integer GC_STAGE = 3;

  wire               lane_valid[0:WINDOW-1];
  wire signed [25:0] lane_score[0:WINDOW-1];

  assign chain_entry_pred = {
    op_q[0][OP_Q_END+:32],
    op_q[0][OP_R_END+:16],
    op_q[0][OP_VERTEX+:16],
    op_valid_q[0] && !op_q[0][OP_GC]
  };
  assign chain_gc_cand = gc_cand_q;
  assign chain_load = {ROWS{1'b0}};
  assign chain_load_pred = 780'd0;
  assign chain_pe_last = slot_valid_q && slot_op_q[OP_LAST];

  genvar row;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      (* keep *)
      reg        row_advance_q;
      (* keep *)
      reg        row_enter_q;
      (* keep *)
      reg        row_valid_q;
      (* keep *)
      reg [15:0] row_gamma_q;
      (* keep *)
      reg [15:0] row_max_gap_q;
      (* keep *)
      reg        row_gc_q;
      (* keep *)
      reg [15:0] row_vertex_q;
      (* keep *)
      reg [15:0] row_r_end_q;
      (* keep *)
      reg [31:0] row_q_end_q;
      (* keep *)
      reg [ 7:0] row_span_q    [       0:1];
      (* keep *)
      reg [23:0] row_start_q   [0:GC_STAGE];

      // BROADCAST COPIES
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_advance_q <= 1'b0;
          row_enter_q   <= 1'b0;
          row_valid_q   <= 1'b0;
        end else begin
          row_advance_q <= advance_next;
          row_enter_q   <= fill_lc || fill_gc;
          if (row_advance_q) begin
            row_valid_q <= row_enter_q;
          end
        end
      end

      always @(posedge clk) begin
        row_gamma_q   <= gamma_q;
        row_max_gap_q <= max_gap_q;
        if (row_enter_q) begin
          row_gc_q       <= slot_op_q[OP_GC];
          row_vertex_q   <= slot_op_q[OP_VERTEX+:16];
          row_r_end_q    <= slot_op_q[OP_R_END+:16];
          row_q_end_q    <= slot_op_q[OP_Q_END+:32];
          row_span_q[0]  <= slot_op_q[OP_SPAN+:8];
          row_start_q[0] <= slot_op_q[OP_START+:24];
        end
        if (row_advance_q) begin
          row_span_q[1] <= row_span_q[0];
        end
      end

      for (stage = 1; stage <= GC_STAGE; stage = stage + 1) begin : g_start
        always @(posedge clk) begin
          if (row_advance_q) begin
            row_start_q[stage] <= row_start_q[stage-1];
          end
        end
      end

      // ARRAY PORTS
      assign chain_row_advance[row] = row_advance_q;
      assign chain_row_valid[row] = row_valid_q;
      assign chain_row_shift[row] = row_advance_q;
      assign chain_row_clear[row] = start_lc;
      assign chain_row_group[row] = 1'b0;
      assign chain_row_gamma[row*16+:16] = row_gamma_q;
      assign chain_row_max_gap[row*16+:16] = row_max_gap_q;
      assign chain_row_anchor[row*65+:65] = {row_q_end_q, row_r_end_q, row_vertex_q, row_gc_q};
      assign chain_row_span[row*8+:8] = row_span_q[1];
      assign chain_row_base[row*24+:24] = row_start_q[GC_STAGE];

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign lane_valid[row*LANES+lane] = array_chain_valid[row*LANES+lane];
        assign lane_score[row*LANES+lane] = array_chain_score[(row*LANES+lane)*26+:26];
      end
    end
  endgenerate

  // HISTORY
  // hist_q[m] holds the score and chain state of the anchor that left stage
  // FINAL m advances ago, and hist[0] is the final stage itself.
  reg [WIN_W-1:0] final_q;
  reg [HIST_W-1:0] hist_q[1:HIST-1];
  wire [HIST_W-1:0] hist[0:HIST-1];

  assign hist[0] = {final_q[WIN_STATE+:CST_W], final_q[WIN_SCORE+:24]};

  generate
    for (stage = 1; stage < HIST; stage = stage + 1) begin : g_hist
      always @(posedge clk) begin
        if (advance_hist_q) begin
          hist_q[stage] <= hist[stage-1];
        end
      end
      assign hist[stage] = hist_q[stage];
    end
  endgenerate

  // FAR CANDIDATES
  wire [      FAR-1:0] far_lane_valid;
  wire [   FAR*26-1:0] far_lane_score;
  wire [   FAR*24-1:0] far_hist_score;
  wire [FAR*CST_W-1:0] far_pick_state;
  wire                 window_valid;
  wire [         23:0] window_score;
  wire [         11:0] window_pred;
  wire [    CST_W-1:0] window_state;

  generate
    for (lane = 0; lane < FAR; lane = lane + 1) begin : g_far_bus
      assign far_lane_valid[lane] = lane_valid[NEAR+lane];
      assign far_lane_score[lane*26+:26] = lane_score[NEAR+lane];
      assign far_hist_score[lane*24+:24] = hist[lane][23:0];
      assign far_pick_state[lane*CST_W+:CST_W] = hist[PICK_OFFSET+lane][HIST_W-1:24];
    end
  endgenerate

  hsl_pea_chain_far #(
      .FAR   (FAR),
      .LEVELS(TREE_LEVELS),
      .NEAR  (NEAR),
      .DELAY (MERGE - PICK)
  ) u_far (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance_far_q),
      .lane_valid(far_lane_valid),
      .lane_score(far_lane_score),
      .hist_score(far_hist_score),
      .pick_state(far_pick_state),
      .pick_index(op_q[PICK-1][OP_INDEX+:12]),
      .best_valid(window_valid),
      .best_score(window_score),
      .best_pred (window_pred),
      .best_state(window_state)
  );

  // RANGE CANDIDATE
  wire             range_valid;
  wire [     23:0] range_score;
  wire [     11:0] range_pred;
  wire [CST_W-1:0] range_state;
  wire             res_take;

  assign res_take = advance_q && op_valid_q[RMQ_STAGE-1] && !op_q[RMQ_STAGE-1][OP_GC];

  hsl_pea_chain_range u_range (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance_q),
      .gamma     (gamma_q),
      .max_gap   (max_gap_q),
      .res_valid (rmq_pea_res_valid),
      .res_found (rmq_pea_res_found),
      .res_index (rmq_pea_res_index),
      .res_score (rmq_pea_res_score),
      .res_state (rmq_pea_res_state),
      .take      (res_take),
      .cur_vertex(op_q[RMQ_STAGE-1][OP_VERTEX+:16]),
      .cur_r_end (op_q[RMQ_STAGE-1][OP_R_END+:16]),
      .cur_q_end (op_q[RMQ_STAGE-1][OP_Q_END+:32]),
      .cur_span  (op_q[RMQ_STAGE][OP_SPAN+:8]),
      .cand_valid(range_valid),
      .cand_score(range_score),
      .cand_pred (range_pred),
      .cand_state(range_state)
  );

  // FAR MERGE
  // The window winner is nearer than the range candidate and wins a tie.
  reg              far_best_valid_q;
  reg  [WIN_W-1:0] far_best_q;
  wire             take_window;

  assign take_window = window_valid && (!range_valid || (window_score >= range_score));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_best_valid_q <= 1'b0;
    end else if (advance_q) begin
      far_best_valid_q <= window_valid || range_valid;
    end
  end

  always @(posedge clk) begin
    if (advance_q) begin
      far_best_q <= take_window ? {extend(window_state), window_pred, 1'b1, window_score} :
          {extend(range_state), range_pred, 1'b1, range_score};
    end
  end

  // LATE FOLD
  // Stage k adds the predecessor FINAL - k + 1 places ahead, which has just
  // left stage FINAL, to its precomputed transition score. The first fold
  // stage starts from the anchor's own start score.
  wire [WIN_W-1:0] start_win;
  wire [WIN_W-1:24] hist_win;
  reg [WIN_W-1:0] fold_q[FOLD_FIRST:MERGE];

  assign start_win[WIN_SCORE+:24] = op_q[FOLD_FIRST-1][OP_START+:24];
  assign start_win[WIN_PRED_VALID] = 1'b0;
  assign start_win[WIN_PRED+:12] = 12'd0;
  assign start_win[WIN_STATE+:CST_W] = {
    op_q[FOLD_FIRST-1][OP_R_START+:16],
    op_q[FOLD_FIRST-1][OP_Q_START+:32],
    13'd1,
    op_q[FOLD_FIRST-1][OP_INDEX+:12]
  };

  assign hist_win[WIN_PRED_VALID] = 1'b1;
  assign hist_win[WIN_PRED+:12] = op_q[FINAL][OP_INDEX+:12];
  assign hist_win[WIN_STATE+:CST_W] = extend(final_q[WIN_STATE+:CST_W]);

  generate
    for (stage = FOLD_FIRST; stage <= FINAL; stage = stage + 1) begin : g_fold
      localparam integer LANE = FINAL - stage;  // distance LANE + 1
      localparam integer DELAY = stage - 6;

      // Transition score of the lane, delayed until its predecessor is final.
      reg               near_valid_q[1:DELAY];
      reg signed [25:0] near_score_q[1:DELAY];
      genvar tap;

      for (tap = 1; tap <= DELAY; tap = tap + 1) begin : g_tap
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            near_valid_q[tap] <= 1'b0;
          end else if (advance_q) begin
            if (tap == 1) near_valid_q[tap] <= lane_valid[LANE];
            else near_valid_q[tap] <= near_valid_q[tap-1];
          end
        end

        always @(posedge clk) begin
          if (advance_q) begin
            if (tap == 1) near_score_q[tap] <= lane_score[LANE];
            else near_score_q[tap] <= near_score_q[tap-1];
          end
        end
      end

      wire [WIN_W-1:0] held;
      wire             held_start_max;
      wire             near_wins;
      wire [     23:0] near_sum;
      /* verilator lint_off UNUSEDSIGNAL */
      wire             near_nonnegative;  // a winner is never below the start score
      /* verilator lint_on UNUSEDSIGNAL */
      wire             near_take;
      wire [WIN_W-1:0] near_win;

      // A predecessor must beat the start score outright and wins a tie with
      // any farther one. A graph chain's start score can sit at the
      // saturation limit, where a saturated sum only ties it, so nothing may
      // replace it there.
      assign held = (stage == FOLD_FIRST) ? start_win : fold_q[stage-1];
      assign held_start_max = op_q[stage-1][OP_START_MAX] && !held[WIN_PRED_VALID];

      hsl_pea_chain_acs u_fold (
          .held       (held[WIN_SCORE+:24]),
          .strict     (!held[WIN_PRED_VALID]),
          .pred_score (final_q[WIN_SCORE+:24]),
          .link_score (near_score_q[DELAY]),
          .wins       (near_wins),
          .nonnegative(near_nonnegative),
          .sum        (near_sum)
      );

      assign near_take = near_valid_q[DELAY] && near_wins && !held_start_max;
      assign near_win  = {hist_win[WIN_W-1:24], near_sum};

      if (stage < FINAL) begin : g_fold_stage
        always @(posedge clk) begin
          if (advance_q) begin
            fold_q[stage] <= near_take ? near_win : held;
          end
        end
      end else begin : g_final_stage
        // The loop closes here: the nearest predecessor, the folded
        // candidates and the far winner meet in one add-compare-select.
        wire        near_beats_far;
        wire        far_wins_held;
        wire        take_near;
        wire        take_far;
        /* verilator lint_off UNUSEDSIGNAL */
        wire        unused_far_sign;  // only the compare is used
        wire [23:0] unused_far_sum;
        /* verilator lint_on UNUSEDSIGNAL */

        hsl_pea_chain_acs u_near_far (
            .held       (far_best_q[WIN_SCORE+:24]),
            .strict     (1'b0),
            .pred_score (final_q[WIN_SCORE+:24]),
            .link_score (near_score_q[DELAY]),
            .wins       (near_beats_far),
            .nonnegative(unused_far_sign),
            .sum        (unused_far_sum)
        );

        assign far_wins_held = far_best_valid_q && (far_best_q[WIN_SCORE+:24] > held[WIN_SCORE+:24]);
        assign take_near = near_take && (!far_best_valid_q || near_beats_far);
        assign take_far = !take_near && far_wins_held;

        always @(posedge clk) begin
          if (advance_q) begin
            final_q <= take_near ? near_win : (take_far ? far_best_q : held);
          end
        end
      end
    end
  endgenerate

  // RESULTS
  reg  final_fresh_q;
  wire final_lc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_fresh_q <= 1'b0;
    end else begin
      final_fresh_q <= advance_q && op_valid_q[FINAL-1];
    end
  end

  assign final_lc = final_fresh_q && !op_q[FINAL][OP_GC];

  assign pea_rmq_upd_valid = final_lc;
  assign pea_rmq_upd_index = op_q[FINAL][OP_INDEX+:12];
  assign pea_rmq_upd_score = final_q[WIN_SCORE+:24];
  assign pea_rmq_upd_state = {
    final_q[WIN_STATE+:CST_W], op_q[FINAL][OP_Q_END+:32], op_q[FINAL][OP_R_END+:16]
  };

  hsl_pea_chain_out u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cmd_take),
      .reserve_lc     (fill_lc),
      .reserve_gc     (fill_gc),
      .room_lc        (room_lc),
      .room_gc        (room_gc),
      .drained        (drained),
      .done_valid     (final_fresh_q),
      .done_gc        (op_q[FINAL][OP_GC]),
      .done_last      (op_q[FINAL][OP_LAST]),
      .done_index     (op_q[FINAL][OP_INDEX+:12]),
      .done_vertex    (op_q[FINAL][OP_VERTEX+:16]),
      .done_r_end     (op_q[FINAL][OP_R_END+:16]),
      .done_q_end     (op_q[FINAL][OP_Q_END+:32]),
      .done_score     (final_q[WIN_SCORE+:24]),
      .done_pred_valid(final_q[WIN_PRED_VALID]),
      .done_pred      (final_q[WIN_PRED+:12]),
      .done_count     (final_q[WIN_STATE+CST_COUNT+:13]),
      .done_q_start   (final_q[WIN_STATE+CST_COUNT+13+:32]),
      .done_r_start   (final_q[WIN_STATE+CST_COUNT+45+:16]),
      .flush          (state_q == ST_FLUSH && op_code_q == HSL_OP_LC),
      .anchor_valid   (pea_flt_anchor_valid),
      .anchor_ready   (flt_pea_anchor_ready),
      .anchor_result  (pea_flt_anchor),
      .chain_valid    (pea_flt_chain_valid),
      .chain_ready    (flt_pea_chain_ready),
      .chain          (pea_flt_chain),
      .chain_last     (pea_flt_lc_last),
      .gcr_valid      (pea_flt_gcr_valid),
      .gcr_ready      (flt_pea_gcr_ready),
      .gcr            (pea_flt_gcr)
  );

endmodule
