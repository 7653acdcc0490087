// Chaining datapath of the PE array for linear and graph chaining.
module hsl_pea_chain #(
    parameter integer ROWS = 16
) (
    clk,
    rst_n,
    cmd_job_ctx,
    seq_xcmd,
    seq_pea_cmd_valid,
    pea_seq_cmd_ready,
    pea_seq_done_valid,
    seq_pea_done_ready,
    pea_seq_done_op,
    seq_pea_mode,
    glb_req,
    glb_we,
    glb_addr,
    glb_wdata,
    glb_gnt,
    glb_rvalid,
    glb_rdata,
    pea_rmq_clear,
    pea_rmq_upd_valid,
    pea_rmq_upd_index,
    pea_rmq_upd_key,
    pea_rmq_qry_valid,
    pea_rmq_qry_index,
    pea_rmq_qry_first,
    rmq_pea_res_valid,
    rmq_pea_res_found,
    rmq_pea_res_key,
    pea_flt_anchor_valid,
    flt_pea_anchor_ready,
    pea_flt_anchor,
    pea_flt_chain_valid,
    flt_pea_chain_ready,
    pea_flt_chain,
    pea_flt_lc_last,
    flt_pea_gc_valid,
    pea_flt_gc_ready,
    flt_pea_gc,
    pea_flt_gcr_valid,
    flt_pea_gcr_ready,
    pea_flt_gcr,
    pea_prf_lc_anchor,
    chain_row_advance,
    chain_row_valid,
    chain_row_shift,
    chain_row_clear,
    chain_row_gamma,
    chain_row_max_gap,
    chain_row_anchor,
    chain_row_span,
    chain_row_base,
    chain_entry_pred,
    chain_gc_cand,
    chain_pe_last,
    array_chain_valid,
    array_chain_score
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_chain.vh"

  input wire clk;
  input wire rst_n;
  input wire [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  input wire [HSL_XCMD_W-1:0] seq_xcmd;
  input wire seq_pea_cmd_valid;
  output wire pea_seq_cmd_ready;
  output wire pea_seq_done_valid;
  input wire seq_pea_done_ready;
  output wire [HSL_OP_W-1:0] pea_seq_done_op;
  input wire [HSL_MODE_W-1:0] seq_pea_mode;

  // GLOBAL BUFFER PORT 2
  output wire glb_req;
  output wire glb_we;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;
  input wire glb_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  // RANGE QUERY
  output wire pea_rmq_clear;
  output wire pea_rmq_upd_valid;
  output wire [HSL_ANCHOR_IDX_W-1:0] pea_rmq_upd_index;
  output wire [HSL_RKEY_W-1:0] pea_rmq_upd_key;
  output wire pea_rmq_qry_valid;
  output wire [HSL_ANCHOR_IDX_W-1:0] pea_rmq_qry_index;
  output wire [HSL_ANCHOR_IDX_W-1:0] pea_rmq_qry_first;
  input wire rmq_pea_res_valid;
  input wire rmq_pea_res_found;
  input wire [HSL_RKEY_W-1:0] rmq_pea_res_key;

  // HSL_FLT
  output wire pea_flt_anchor_valid;
  input wire flt_pea_anchor_ready;
  output wire [HSL_ARES_W-1:0] pea_flt_anchor;
  output wire pea_flt_chain_valid;
  input wire flt_pea_chain_ready;
  output wire [HSL_CHAIN_W-1:0] pea_flt_chain;
  output wire pea_flt_lc_last;
  input wire flt_pea_gc_valid;
  output wire pea_flt_gc_ready;
  input wire [HSL_GCI_W-1:0] flt_pea_gc;
  output wire pea_flt_gcr_valid;
  input wire flt_pea_gcr_ready;
  output wire [HSL_GCR_W-1:0] pea_flt_gcr;
  output wire pea_prf_lc_anchor;

  // PE ARRAY
  output wire [ROWS-1:0] chain_row_advance;
  output wire [ROWS-1:0] chain_row_valid;
  output wire [ROWS-1:0] chain_row_shift;
  output wire [ROWS-1:0] chain_row_clear;
  output wire [HSL_GAMMA_W*ROWS-1:0] chain_row_gamma;
  output wire [HSL_GAP_W*ROWS-1:0] chain_row_max_gap;
  output wire [HSL_PE_ANCHOR_W*ROWS-1:0] chain_row_anchor;
  output wire [HSL_SPAN_W*ROWS-1:0] chain_row_span;
  output wire [HSL_SCORE_W*ROWS-1:0] chain_row_base;
  output wire [HSL_PE_ANCHOR_W-1:0] chain_entry_pred;
  output wire [HSL_GCAND_W*HSL_KGC_MAX-1:0] chain_gc_cand;
  output wire chain_pe_last;
  input wire [HSL_PE_PER_ROW*ROWS-1:0] array_chain_valid;
  input wire [HSL_PE_PER_ROW*HSL_PE_SCORE_W*ROWS-1:0] array_chain_score;

  // PIPELINE PLAN
  // An anchor is taken into the entry slot one cycle before stage 0, so that
  // the pipeline enable and the broadcast copies come from registers. It
  // enters stage 0 on the next advance and its score is final in stage
  // FINAL. The range query leaves from the slot as the anchor enters stage 0
  // and its answer becomes the far range bound from stage RMQ_STAGE. Window
  // predecessors up to NEAR behind are folded one per stage in stages 7 to
  // FINAL as their scores become final. Farther ones go through the tree, and
  // their best meets the fold in the last stage. An anchor whose bound may
  // beat its window result holds the pipeline while its far range is
  // rescanned.
  //
  // An anchor's update leaves this module one cycle after stage FINAL, the PE
  // unit registers it once more, and it is visible to queries one cycle
  // later, while the newest anchor of a range entered WINDOW + 1 cycles
  // before the query. WINDOW must therefore be at least FINAL + 2 = 24, which
  // leaves 24 cycles in the small build.
  localparam integer WINDOW = HSL_PE_PER_ROW * ROWS;
  localparam integer RMQ_LATENCY = HSL_RMQ_LATENCY;
  localparam integer RMQ_STAGE = RMQ_LATENCY + 1;
  localparam integer FINAL = RMQ_STAGE + 7;
  localparam integer FOLD_FIRST = 7;
  localparam integer NEAR = FINAL - FOLD_FIRST + 1;
  localparam integer FAR = WINDOW - NEAR;
  localparam integer TREE_LEVELS = $clog2(FAR);
  localparam integer PICK = FOLD_FIRST + TREE_LEVELS + 2;
  localparam integer GC_SLOTS = HSL_KGC_MAX;
  localparam integer LANES = HSL_PE_PER_ROW;
  localparam [23:0] SCORE_MAX = 24'h7F_FFFF;

  genvar lane;
  genvar stage;

  // Graph chaining and linear chaining share the datapath, and the mode of
  // the array is set by the command's operation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           1:0] unused_mode = seq_pea_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  // COMMAND AND CONTROL
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_XCMD_W-1:0] cmd;
  wire [  HSL_AN_W-1:0] feed_anchor;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           2:0] state_q;
  wire [           2:0] op_code_q;
  wire [          15:0] gamma_q;
  wire [          15:0] max_gap_q;
  wire [          12:0] entered_q;
  wire                  start_q;
  wire                  cmd_take;
  wire                  start_lc;
  wire                  room_lc;
  wire                  room_gc;
  wire                  drained;
  wire                  feed_valid;
  wire                  gc_in_valid;
  wire [ HSL_GCI_W-1:0] gc_item;
  wire                  fill_lc;
  wire                  fill_gc;
  wire                  last_entry;
  wire                  advance_next;
  wire                  advance_q;
  wire                  advance_hist_q;
  wire                  advance_far_q;
  wire                  hold;
  wire                  rescan_stall;

  assign cmd = seq_xcmd;

  hsl_pea_chain_ctrl #(
      .FINAL(FINAL)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_job_ctx       (cmd_job_ctx),
      .seq_xcmd          (seq_xcmd),
      .seq_pea_cmd_valid (seq_pea_cmd_valid),
      .pea_seq_cmd_ready (pea_seq_cmd_ready),
      .pea_seq_done_valid(pea_seq_done_valid),
      .seq_pea_done_ready(seq_pea_done_ready),
      .pea_seq_done_op   (pea_seq_done_op),
      .feed_valid        (feed_valid),
      .gc_valid          (gc_in_valid),
      .gc_last           (gc_item[HSL_GCI_LAST_BIT]),
      .room_lc           (room_lc),
      .room_gc           (room_gc),
      .drained           (drained),
      .hold              (hold),
      .cmd_take          (cmd_take),
      .start_lc          (start_lc),
      .start_q           (start_q),
      .state_q           (state_q),
      .op_code_q         (op_code_q),
      .fill_lc           (fill_lc),
      .fill_gc           (fill_gc),
      .last_entry        (last_entry),
      .entered_q         (entered_q),
      .advance_next      (advance_next),
      .advance_q         (advance_q),
      .advance_hist_q    (advance_hist_q),
      .advance_far_q     (advance_far_q),
      .gamma_q           (gamma_q),
      .max_gap_q         (max_gap_q)
  );

  // ANCHOR FEED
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
  reg  [        HSL_CHN_OP_W-1:0] slot_op_q;
  reg  [                    11:0] slot_first_q;
  reg  [GC_SLOTS*HSL_GCAND_W-1:0] slot_cand_q;
  wire [                    15:0] in_vertex;
  wire [                    11:0] in_index;
  wire                            in_new_vertex;
  wire [                    11:0] in_first;
  wire [        HSL_CHN_OP_W-1:0] lc_op;
  wire [        HSL_CHN_OP_W-1:0] gc_op;

  assign in_vertex = feed_anchor[HSL_AN_VERTEX_LSB+:HSL_VERTEX_W];
  assign in_index = entered_q[11:0];
  assign in_new_vertex = (entered_q == 13'd0) || (in_vertex != slot_op_q[HSL_CHN_OP_VERTEX+:16]);
  assign in_first = in_new_vertex ? in_index : slot_first_q;

  assign lc_op[HSL_CHN_OP_GC] = 1'b0;
  assign lc_op[HSL_CHN_OP_LAST] = last_entry;
  assign lc_op[HSL_CHN_OP_START_MAX] = 1'b0;
  assign lc_op[HSL_CHN_OP_INDEX+:12] = in_index;
  assign lc_op[HSL_CHN_OP_VERTEX+:16] = in_vertex;
  assign lc_op[HSL_CHN_OP_R_END+:16] = feed_anchor[HSL_AN_R_END_LSB+:HSL_AN_R_END_W];
  assign lc_op[HSL_CHN_OP_Q_END+:32] = feed_anchor[HSL_AN_Q_END_LSB+:HSL_QPOS_W];
  assign lc_op[HSL_CHN_OP_SPAN+:8] = feed_anchor[HSL_AN_SPAN_LSB+:HSL_SPAN_W];
  assign lc_op[HSL_CHN_OP_START+:24] = {12'b0, feed_anchor[HSL_AN_SPAN_LSB+:HSL_SPAN_W], 4'b0};
  assign lc_op[HSL_CHN_OP_Q_START+:48] = 48'd0;
  assign lc_op[HSL_CHN_OP_FIRST+:12] = in_first;

  assign gc_op[HSL_CHN_OP_GC] = 1'b1;
  assign gc_op[HSL_CHN_OP_LAST] = gc_item[HSL_GCI_LAST_BIT];
  assign gc_op[HSL_CHN_OP_START_MAX] = (gc_item[HSL_GCI_SCORE_LSB+:24] == SCORE_MAX);
  assign gc_op[HSL_CHN_OP_INDEX+:12] = gc_item[HSL_GCI_INDEX_LSB+:12];
  assign gc_op[HSL_CHN_OP_VERTEX+:72] = 72'd0;
  assign gc_op[HSL_CHN_OP_START+:24] = gc_item[HSL_GCI_SCORE_LSB+:24];
  assign gc_op[HSL_CHN_OP_Q_START+:48] = 48'd0;
  assign gc_op[HSL_CHN_OP_FIRST+:12] = 12'd0;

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
  reg [        HSL_CHN_OP_W-1:0] op_q      [0:FINAL];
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
  assign pea_rmq_qry_index = slot_op_q[HSL_CHN_OP_INDEX+:12];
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
            op_q[1][HSL_CHN_OP_Q_START+:32] <= op_q[0][HSL_CHN_OP_Q_END+:32] - {24'b0, op_q[0][HSL_CHN_OP_SPAN+:8]};
            op_q[1][HSL_CHN_OP_R_START+:16] <= op_q[0][HSL_CHN_OP_R_END+:16] - {8'b0, op_q[0][HSL_CHN_OP_SPAN+:8]};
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
    op_q[0][HSL_CHN_OP_Q_END+:32],
    op_q[0][HSL_CHN_OP_R_END+:16],
    op_q[0][HSL_CHN_OP_VERTEX+:16],
    op_valid_q[0] && !op_q[0][HSL_CHN_OP_GC]
  };
  assign chain_gc_cand = gc_cand_q;
  assign chain_pe_last = slot_valid_q && slot_op_q[HSL_CHN_OP_LAST];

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
          row_gc_q       <= slot_op_q[HSL_CHN_OP_GC];
          row_vertex_q   <= slot_op_q[HSL_CHN_OP_VERTEX+:16];
          row_r_end_q    <= slot_op_q[HSL_CHN_OP_R_END+:16];
          row_q_end_q    <= slot_op_q[HSL_CHN_OP_Q_END+:32];
          row_span_q[0]  <= slot_op_q[HSL_CHN_OP_SPAN+:8];
          row_start_q[0] <= slot_op_q[HSL_CHN_OP_START+:24];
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

  // FAR REACH
  // The far range ends at the anchor W + 1 places ahead, read from the far
  // store as the anchor enters the slot. Anchors of a vertex are sorted by
  // r_end, so when that anchor lies more than the gap below the anchor in
  // stage 0, no far anchor is valid and the far range needs no rescan. A far
  // anchor on another vertex leaves the range empty, which the bound shows.
  wire [15:0] probe_r_end;
  reg  [15:0] beyond_r_end_q;
  reg  [16:0] far_span_q;
  reg         far_reach_q    [2:FINAL-2];

  always @(posedge clk) begin
    if (advance_q) begin
      beyond_r_end_q <= probe_r_end;
      far_span_q     <= {1'b0, op_q[0][HSL_CHN_OP_R_END+:16]} - {1'b0, beyond_r_end_q};
    end
  end

  generate
    for (stage = 2; stage <= FINAL - 2; stage = stage + 1) begin : g_far_reach
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          far_reach_q[stage] <= 1'b0;
        end else if (advance_q) begin
          if (stage == 2) far_reach_q[stage] <= (far_span_q <= {1'b0, max_gap_q});
          else far_reach_q[stage] <= far_reach_q[stage-1];
        end
      end
    end
  endgenerate

  // RANGE BOUND
  wire               bound_valid;
  wire signed [25:0] bound;
  wire               res_take;

  assign res_take = advance_q && op_valid_q[RMQ_STAGE-1] && !op_q[RMQ_STAGE-1][HSL_CHN_OP_GC];

  hsl_pea_chain_range #(
      .DELAY(FINAL - RMQ_STAGE - 4)
  ) u_range (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance_q),
      .res_valid  (rmq_pea_res_valid),
      .res_found  (rmq_pea_res_found),
      .res_key    (rmq_pea_res_key),
      .take       (res_take),
      .cur_span   (op_q[RMQ_STAGE][HSL_CHN_OP_SPAN+:8]),
      .cur_r_end  (op_q[RMQ_STAGE][HSL_CHN_OP_R_END+:16]),
      .cur_q_end  (op_q[RMQ_STAGE][HSL_CHN_OP_Q_END+:32]),
      .bound_valid(bound_valid),
      .bound      (bound)
  );

  // FOLD
  wire [        WINDOW-1:0] fold_lane_valid;
  wire [     WINDOW*26-1:0] fold_lane_score;
  wire [FINAL-FOLD_FIRST:0] fold_start_max;
  wire [ HSL_CHN_WIN_W-1:0] final_q;
  wire                      rescan_flag;
  wire                      rescan_done;
  wire                      rescan_load;
  wire [              23:0] rescan_score;
  wire [              11:0] rescan_pred;
  wire [ HSL_CHN_CST_W-1:0] rescan_state;

  generate
    for (lane = 0; lane < WINDOW; lane = lane + 1) begin : g_fold_bus
      assign fold_lane_valid[lane] = lane_valid[lane];
      assign fold_lane_score[lane*26+:26] = lane_score[lane];
    end
    for (stage = FOLD_FIRST; stage <= FINAL; stage = stage + 1) begin : g_start_max
      assign fold_start_max[stage-FOLD_FIRST] = op_q[stage-1][HSL_CHN_OP_START_MAX];
    end
  endgenerate

  hsl_pea_chain_fold #(
      .WINDOW    (WINDOW),
      .FINAL     (FINAL),
      .FOLD_FIRST(FOLD_FIRST)
  ) u_fold (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance_q),
      .advance_hist(advance_hist_q),
      .advance_far(advance_far_q),
      .lane_valid(fold_lane_valid),
      .lane_score(fold_lane_score),
      .start_score(op_q[FOLD_FIRST-1][HSL_CHN_OP_START+:24]),
      .start_state({
        op_q[FOLD_FIRST-1][HSL_CHN_OP_R_START+:16],
        op_q[FOLD_FIRST-1][HSL_CHN_OP_Q_START+:32],
        13'd1,
        op_q[FOLD_FIRST-1][HSL_CHN_OP_INDEX+:12]
      }),
      .start_max(fold_start_max),
      .pick_index(op_q[PICK-1][HSL_CHN_OP_INDEX+:12]),
      .final_index(op_q[FINAL][HSL_CHN_OP_INDEX+:12]),
      .bound_valid(bound_valid && far_reach_q[FINAL-2]),
      .bound(bound),
      .rescan_flag(rescan_flag),
      .rescan_load(rescan_done && rescan_load),
      .rescan_score(rescan_score),
      .rescan_pred(rescan_pred),
      .rescan_state(rescan_state),
      .final_win(final_q)
  );

  // RESCAN
  // The anchor entering the last stage stops the pipeline when its far
  // range may hold a better predecessor. It finishes its window result and
  // waits there until the rescan has decided its score.
  reg  final_fresh_q;
  wire final_lc;
  wire rescan_start;

  assign rescan_start = advance_q && rescan_flag;
  assign hold = rescan_start || rescan_stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_fresh_q <= 1'b0;
    end else begin
      final_fresh_q <= (advance_q && op_valid_q[FINAL-1] && !rescan_start) || rescan_done;
    end
  end

  assign final_lc = final_fresh_q && !op_q[FINAL][HSL_CHN_OP_GC];

  hsl_pea_chain_rescan #(
      .WINDOW(WINDOW)
  ) u_rescan (
      .clk          (clk),
      .rst_n        (rst_n),
      .gamma        (gamma_q),
      .max_gap      (max_gap_q),
      .upd_valid    (final_lc),
      .upd_index    (op_q[FINAL][HSL_CHN_OP_INDEX+:12]),
      .upd_r_end    (op_q[FINAL][HSL_CHN_OP_R_END+:16]),
      .upd_q_end    (op_q[FINAL][HSL_CHN_OP_Q_END+:32]),
      .upd_score    (final_q[HSL_CHN_WIN_SCORE+:24]),
      .upd_state    (final_q[HSL_CHN_WIN_STATE+:HSL_CHN_CST_W]),
      .upd_key      (pea_rmq_upd_key),
      .probe        (fill_lc),
      .probe_restart(cmd_take),
      .probe_index  (entered_q[11:0]),
      .probe_r_end  (probe_r_end),
      .start        (rescan_start),
      .start_index  (op_q[FINAL-1][HSL_CHN_OP_INDEX+:12]),
      .start_first  (op_q[FINAL-1][HSL_CHN_OP_FIRST+:12]),
      .start_r_end  (op_q[FINAL-1][HSL_CHN_OP_R_END+:16]),
      .start_q_end  (op_q[FINAL-1][HSL_CHN_OP_Q_END+:32]),
      .start_span   (op_q[FINAL-1][HSL_CHN_OP_SPAN+:8]),
      .window_score (final_q[HSL_CHN_WIN_SCORE+:24]),
      .stall        (rescan_stall),
      .done         (rescan_done),
      .load         (rescan_load),
      .win_score    (rescan_score),
      .win_pred     (rescan_pred),
      .win_state    (rescan_state)
  );

  // RESULTS
  assign pea_rmq_upd_valid = final_lc;
  assign pea_rmq_upd_index = op_q[FINAL][HSL_CHN_OP_INDEX+:12];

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
      .done_gc        (op_q[FINAL][HSL_CHN_OP_GC]),
      .done_last      (op_q[FINAL][HSL_CHN_OP_LAST]),
      .done_index     (op_q[FINAL][HSL_CHN_OP_INDEX+:12]),
      .done_vertex    (op_q[FINAL][HSL_CHN_OP_VERTEX+:16]),
      .done_r_end     (op_q[FINAL][HSL_CHN_OP_R_END+:16]),
      .done_q_end     (op_q[FINAL][HSL_CHN_OP_Q_END+:32]),
      .done_score     (final_q[HSL_CHN_WIN_SCORE+:24]),
      .done_pred_valid(final_q[HSL_CHN_WIN_PRED_VALID]),
      .done_pred      (final_q[HSL_CHN_WIN_PRED+:12]),
      .done_count     (final_q[HSL_CHN_WIN_STATE+HSL_CHN_CST_COUNT+:13]),
      .done_q_start   (final_q[HSL_CHN_WIN_STATE+HSL_CHN_CST_Q_START+:32]),
      .done_r_start   (final_q[HSL_CHN_WIN_STATE+HSL_CHN_CST_R_START+:16]),
      .flush          (state_q == HSL_CHN_ST_FLUSH && op_code_q == HSL_OP_LC),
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
