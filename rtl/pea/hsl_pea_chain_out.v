// Result streams of the chaining datapath: anchor results, local chains and graph chain results.
module hsl_pea_chain_out (
    clk,
    rst_n,
    start,
    reserve_lc,
    reserve_gc,
    room_lc,
    room_gc,
    drained,
    done_valid,
    done_gc,
    done_last,
    done_index,
    done_vertex,
    done_r_end,
    done_q_end,
    done_score,
    done_pred_valid,
    done_pred,
    done_count,
    done_q_start,
    done_r_start,
    flush,
    anchor_valid,
    anchor_ready,
    anchor_result,
    chain_valid,
    chain_ready,
    chain,
    chain_last,
    gcr_valid,
    gcr_ready,
    gcr
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  input wire clk;
  input wire rst_n;
  input wire start;

  // ENTRY RESERVATIONS
  input wire reserve_lc;
  input wire reserve_gc;
  output wire room_lc;
  output wire room_gc;
  output wire drained;

  // FINISHED ANCHOR OR ITEM
  input wire done_valid;
  input wire done_gc;
  input wire done_last;
  input wire [HSL_ANCHOR_IDX_W-1:0] done_index;
  input wire [HSL_VERTEX_W-1:0] done_vertex;
  input wire [HSL_AN_R_END_W-1:0] done_r_end;
  input wire [HSL_QPOS_W-1:0] done_q_end;
  input wire [HSL_SCORE_W-1:0] done_score;
  input wire done_pred_valid;
  input wire [HSL_ANCHOR_IDX_W-1:0] done_pred;
  input wire [HSL_ANCHOR_CNT_W-1:0] done_count;
  input wire [HSL_QPOS_W-1:0] done_q_start;
  input wire [HSL_AN_R_END_W-1:0] done_r_start;
  input wire flush;

  // HSL_FLT
  output wire anchor_valid;
  input wire anchor_ready;
  output wire [HSL_ARES_W-1:0] anchor_result;
  output wire chain_valid;
  input wire chain_ready;
  output wire [HSL_CHAIN_W-1:0] chain;
  output wire chain_last;
  output wire gcr_valid;
  input wire gcr_ready;
  output wire [HSL_GCR_W-1:0] gcr;

  localparam integer DEPTH = 32;
  localparam integer COUNT_W = 6;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [COUNT_W-1:0] ZERO = 0;

  // LOCAL CHAIN TRACKER
  // The best anchor of the current vertex is kept, the earlier one on a tie.
  // When the stream moves to another vertex the kept chain is emitted.
  reg                    current_q;
  reg                    chain_push_q;
  reg                    chain_last_q;
  reg  [HSL_CHAIN_W-1:0] chain_q;
  reg  [           15:0] best_vertex_q;
  reg  [           23:0] best_score_q;
  reg  [           11:0] best_index_q;
  reg  [           15:0] best_r_end_q;
  reg  [           31:0] best_q_end_q;
  reg  [           12:0] best_count_q;
  reg  [           31:0] best_q_start_q;
  reg  [           15:0] best_r_start_q;
  wire                   lc_event;
  wire                   new_vertex;
  wire                   take_best;
  wire [HSL_CHAIN_W-1:0] best_chain;

  assign lc_event = done_valid && !done_gc;
  assign new_vertex = !current_q || (done_vertex != best_vertex_q);
  assign take_best = new_vertex || (done_score > best_score_q);

  assign best_chain[HSL_CHAIN_VERTEX_LSB+:16] = best_vertex_q;
  assign best_chain[HSL_CHAIN_SCORE_LSB+:24] = best_score_q;
  assign best_chain[HSL_CHAIN_Q_START_LSB+:32] = best_q_start_q;
  assign best_chain[HSL_CHAIN_Q_END_LSB+:32] = best_q_end_q;
  assign best_chain[HSL_CHAIN_R_START_LSB+:16] = best_r_start_q;
  assign best_chain[HSL_CHAIN_R_END_LSB+:16] = best_r_end_q;
  assign best_chain[HSL_CHAIN_COUNT_LSB+:13] = best_count_q;
  assign best_chain[HSL_CHAIN_END_ANCHOR_LSB+:12] = best_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q    <= 1'b0;
      chain_push_q <= 1'b0;
      chain_last_q <= 1'b0;
    end else if (start) begin
      current_q    <= 1'b0;
      chain_push_q <= 1'b0;
      chain_last_q <= 1'b0;
    end else begin
      chain_push_q <= (lc_event && current_q && new_vertex) || (flush && current_q);
      chain_last_q <= flush;
      if (lc_event) begin
        current_q <= 1'b1;
      end else if (flush) begin
        current_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if ((lc_event && current_q && new_vertex) || flush) begin
      chain_q <= best_chain;
    end
    if (lc_event && take_best) begin
      best_vertex_q  <= done_vertex;
      best_score_q   <= done_score;
      best_index_q   <= done_index;
      best_r_end_q   <= done_r_end;
      best_q_end_q   <= done_q_end;
      best_count_q   <= done_count;
      best_q_start_q <= done_q_start;
      best_r_start_q <= done_r_start;
    end
  end

  // RESULT FIFOS
  wire [HSL_ARES_W-1:0] anchor_word;
  wire [ HSL_GCR_W-1:0] gcr_word;
  wire [           2:0] gc_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  anchor_in_ready;  // observed by the bound checker
  wire                  chain_in_ready;
  wire                  gcr_in_ready;
  wire [   COUNT_W-1:0] anchor_count;
  wire [   COUNT_W-1:0] chain_count;
  wire [   COUNT_W-1:0] gcr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign anchor_word[HSL_ARES_INDEX_LSB+:12] = done_index;
  assign anchor_word[HSL_ARES_SCORE_LSB+:24] = done_score;
  assign anchor_word[HSL_ARES_PRED_VALID_BIT] = done_pred_valid;
  assign anchor_word[HSL_ARES_PRED_LSB+:12] = done_pred;
  assign anchor_word[HSL_ARES_VERTEX_LSB+:16] = done_vertex;
  assign anchor_word[HSL_ARES_R_END_LSB+:16] = done_r_end;
  assign anchor_word[HSL_ARES_Q_END_LSB+:32] = done_q_end;

  // The graph chaining predecessor is sent as its slot p, a = b - 1 - p.
  assign gc_offset = done_index[2:0] - done_pred[2:0] - 3'd1;
  assign gcr_word[HSL_GCR_INDEX_LSB+:12] = done_index;
  assign gcr_word[HSL_GCR_SCORE_LSB+:24] = done_score;
  assign gcr_word[HSL_GCR_PRED_VALID_BIT] = done_pred_valid;
  assign gcr_word[HSL_GCR_PRED_LSB+:3] = done_pred_valid ? gc_offset : 3'd0;
  assign gcr_word[HSL_GCR_LAST_BIT] = done_last;

  hsl_fifo #(
      .WIDTH(HSL_ARES_W),
      .DEPTH(DEPTH)
  ) u_anchor_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lc_event),
      .in_ready (anchor_in_ready),
      .in_data  (anchor_word),
      .out_valid(anchor_valid),
      .out_ready(anchor_ready),
      .out_data (anchor_result),
      .count    (anchor_count)
  );

  hsl_fifo #(
      .WIDTH(HSL_CHAIN_W + 1),
      .DEPTH(DEPTH)
  ) u_chain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain_push_q),
      .in_ready (chain_in_ready),
      .in_data  ({chain_last_q, chain_q}),
      .out_valid(chain_valid),
      .out_ready(chain_ready),
      .out_data ({chain_last, chain}),
      .count    (chain_count)
  );

  hsl_fifo #(
      .WIDTH(HSL_GCR_W),
      .DEPTH(DEPTH)
  ) u_gcr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid && done_gc),
      .in_ready (gcr_in_ready),
      .in_data  (gcr_word),
      .out_valid(gcr_valid),
      .out_ready(gcr_ready),
      .out_data (gcr),
      .count    (gcr_count)
  );

  // CREDITS
  // Every entering anchor reserves one anchor slot and one chain slot. The
  // chain slot is given back when the anchor continues its vertex, used by
  // the emission when it starts a new vertex, and the first anchor's slot is
  // used by the last chain of the tile.
  reg  [COUNT_W-1:0] anchor_credit_q;
  reg  [COUNT_W-1:0] chain_credit_q;
  reg  [COUNT_W-1:0] gcr_credit_q;
  wire               anchor_pop;
  wire               chain_pop;
  wire               gcr_pop;
  wire               chain_release;

  assign anchor_pop = anchor_valid && anchor_ready;
  assign chain_pop = chain_valid && chain_ready;
  assign gcr_pop = gcr_valid && gcr_ready;
  assign chain_release = lc_event && current_q && !new_vertex;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_credit_q <= ZERO;
      chain_credit_q  <= ZERO;
      gcr_credit_q    <= ZERO;
    end else begin
      anchor_credit_q <= anchor_credit_q + (reserve_lc ? ONE : ZERO) - (anchor_pop ? ONE : ZERO);
      chain_credit_q  <= chain_credit_q + (reserve_lc ? ONE : ZERO) - (chain_release ? ONE : ZERO) -
          (chain_pop ? ONE : ZERO);
      gcr_credit_q <= gcr_credit_q + (reserve_gc ? ONE : ZERO) - (gcr_pop ? ONE : ZERO);
    end
  end

  assign room_lc = (anchor_credit_q < DEPTH_COUNT) && (chain_credit_q < DEPTH_COUNT);
  assign room_gc = (gcr_credit_q < DEPTH_COUNT);
  assign drained = (anchor_credit_q == ZERO) && (chain_credit_q == ZERO) && (gcr_credit_q == ZERO) &&
      !chain_push_q;

endmodule
