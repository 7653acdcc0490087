// Command, state and pipeline enable of the chaining datapath.
module hsl_pea_chain_ctrl #(
    parameter integer FINAL = 22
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
    feed_valid,
    gc_valid,
    gc_last,
    room_lc,
    room_gc,
    drained,
    hold,
    cmd_take,
    start_lc,
    start_q,
    state_q,
    op_code_q,
    fill_lc,
    fill_gc,
    last_entry,
    entered_q,
    advance_next,
    advance_q,
    advance_hist_q,
    advance_far_q,
    gamma_q,
    max_gap_q
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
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

  // ENTRY SOURCES AND ROOM
  input wire feed_valid;
  input wire gc_valid;
  input wire gc_last;
  input wire room_lc;
  input wire room_gc;
  input wire drained;
  input wire hold;  // a rescan stops the pipeline

  // CONTROL
  output wire cmd_take;
  output wire start_lc;
  output reg start_q;
  output reg [HSL_CHN_ST_W-1:0] state_q;
  output reg [HSL_OP_W-1:0] op_code_q;
  output wire fill_lc;
  output wire fill_gc;
  output wire last_entry;
  output reg [HSL_ANCHOR_CNT_W-1:0] entered_q;
  output wire advance_next;
  output reg advance_q;
  output reg advance_hist_q;
  output reg advance_far_q;
  output reg [HSL_GAMMA_W-1:0] gamma_q;
  output reg [HSL_GAP_W-1:0] max_gap_q;

  localparam integer DRAIN_W = 5;
  localparam integer DRAIN_COUNT = FINAL + 1;
  localparam [DRAIN_W-1:0] DRAIN_CYCLES = DRAIN_COUNT[DRAIN_W-1:0];

  // COMMAND
  // Only the operation, the slot and the anchor count of the command and
  // gamma and the gap of the job are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HSL_XCMD_W-1:0] cmd;
  reg  [HSL_JCTX_W-1:0] job;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [          12:0] anchors_q;
  reg  [   DRAIN_W-1:0] drain_q;
  wire [           2:0] cmd_op;
  reg  [           2:0] state_next;

  assign cmd = seq_xcmd;
  assign cmd_op = cmd[HSL_XCMD_OP_LSB+:HSL_OP_W];
  assign cmd_take = seq_pea_cmd_valid && (state_q == HSL_CHN_ST_IDLE);
  assign start_lc = cmd_take && (cmd_op == HSL_OP_LC);

  // Slot 3 does not exist and reads slot 0.
  always @(*) begin
    case (cmd[HSL_XCMD_TCTX_LSB+HSL_TCTX_SLOT_LSB+:HSL_SLOT_W])
      2'd1: job = cmd_job_ctx[HSL_JCTX_W+:HSL_JCTX_W];
      2'd2: job = cmd_job_ctx[2*HSL_JCTX_W+:HSL_JCTX_W];
      default: job = cmd_job_ctx[0+:HSL_JCTX_W];
    endcase
  end

  // The entry slot is free in every cycle, because an anchor in the slot
  // always advances into stage 0 in the next one. A hold therefore also
  // keeps the slot empty.
  assign fill_lc = (state_q == HSL_CHN_ST_LC) && feed_valid && room_lc && (entered_q != anchors_q) &&
      !hold;
  assign fill_gc = (state_q == HSL_CHN_ST_GC) && gc_valid && room_gc && !hold;
  assign last_entry = (entered_q + 13'd1 == anchors_q);

  always @(*) begin
    state_next = state_q;
    case (state_q)
      HSL_CHN_ST_IDLE: begin
        if (cmd_take) begin
          if (cmd_op == HSL_OP_LC) state_next = HSL_CHN_ST_LC;
          else if (cmd_op == HSL_OP_GC) state_next = HSL_CHN_ST_GC;
          else state_next = HSL_CHN_ST_DONE;
        end
      end
      HSL_CHN_ST_LC: begin
        if (entered_q == anchors_q || (fill_lc && last_entry)) begin
          state_next = HSL_CHN_ST_DRAIN;
        end
      end
      HSL_CHN_ST_GC: begin
        if (fill_gc && gc_last) state_next = HSL_CHN_ST_DRAIN;
      end
      HSL_CHN_ST_DRAIN: begin
        if (drain_q == DRAIN_CYCLES && !hold) state_next = HSL_CHN_ST_FLUSH;
      end
      HSL_CHN_ST_FLUSH: state_next = HSL_CHN_ST_FINISH;
      HSL_CHN_ST_FINISH: begin
        if (drained) state_next = HSL_CHN_ST_DONE;
      end
      HSL_CHN_ST_DONE: begin
        if (seq_pea_done_ready) state_next = HSL_CHN_ST_IDLE;
      end
      default: state_next = HSL_CHN_ST_IDLE;
    endcase
  end

  // PIPELINE ENABLE
  // The enable of the whole datapath is a register. The history, the far
  // tree and every PE row hold their own copies of it. The drain counts
  // advances, so a rescan in the drain only delays it.
  wire drain_advance;

  assign drain_advance = (state_next == HSL_CHN_ST_DRAIN) && (drain_q != DRAIN_CYCLES) && !hold;
  assign advance_next  = fill_lc || fill_gc || drain_advance;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= HSL_CHN_ST_IDLE;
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
      if (state_q != HSL_CHN_ST_DRAIN) begin
        drain_q <= {DRAIN_W{1'b0}};
      end else if (drain_advance) begin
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

  assign pea_seq_cmd_ready  = (state_q == HSL_CHN_ST_IDLE);
  assign pea_seq_done_valid = (state_q == HSL_CHN_ST_DONE);
  assign pea_seq_done_op    = op_code_q;

endmodule
