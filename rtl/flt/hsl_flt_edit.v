// Edit-distance items of multi-path pairs and bridge selection from their results.
module hsl_flt_edit #(
    parameter integer ROWS = 16
) (
    clk,
    rst_n,
    start,
    pair_count,
    region_top,
    pairs_written,
    slot,
    parity,
    done,
    item_valid,
    item_ready,
    item,
    pea_flt_ed_valid,
    flt_pea_ed_ready,
    pea_flt_ed,
    emit_req,
    emit_addr,
    emit_gnt,
    emit_rvalid,
    result_req,
    result_we,
    result_addr,
    result_wdata,
    result_gnt,
    result_rvalid,
    glb_rdata
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  // TILE
  input wire start;
  input wire [HSL_PAIR_CNT_W-1:0] pair_count;
  input wire [HSL_GLB_ADDR_W-1:0] region_top;
  input wire pairs_written;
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

  // BUFFER CLIENTS (pair and record reads, pair updates)
  output wire emit_req;
  output wire [HSL_GLB_ADDR_W-1:0] emit_addr;
  input wire emit_gnt;
  input wire emit_rvalid;
  output wire result_req;
  output wire result_we;
  output wire [HSL_GLB_ADDR_W-1:0] result_addr;
  output wire [HSL_DATA_W-1:0] result_wdata;
  input wire result_gnt;
  input wire result_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [4:0] ROW_COUNT = ROWS[4:0];

  // EMITTER STATES
  localparam [2:0] EM_IDLE = 3'd0;
  localparam [2:0] EM_DRAIN = 3'd1;
  localparam [2:0] EM_PAIR = 3'd2;
  localparam [2:0] EM_PAIR_WAIT = 3'd3;
  localparam [2:0] EM_RECORD = 3'd4;
  localparam [2:0] EM_RECORD_WAIT = 3'd5;
  localparam [2:0] EM_ITEM = 3'd6;
  localparam [2:0] EM_COLLECT = 3'd7;

  reg  [           2:0] em_state_q;
  reg  [          15:0] pair_q;
  reg  [HSL_DATA_W-1:0] pair_word_q;
  reg  [          15:0] items_q;
  reg  [          15:0] results_q;
  reg  [           5:0] path_q;
  reg  [        GA-1:0] record_q;
  reg  [HSL_DIST_W-1:0] record_dist_q;
  reg  [           4:0] record_rank_q;
  reg  [        GA-1:0] record_next_q;
  reg                   done_q;

  wire [           5:0] pair_paths;
  wire [        GA-1:0] pair_first;
  wire [HSL_QPOS_W-1:0] pair_q_end_a;
  wire [HSL_QPOS_W-1:0] pair_gap;
  wire [           3:0] pair_first_row;
  wire                  pair_bubble;
  wire [           4:0] block_rows;
  wire                  buffer_room;
  wire                  buffer_push;
  wire                  path_end;
  wire [HSL_DIST_W-1:0] record_dist;
  wire [           4:0] record_rank;
  wire [        GA-1:0] record_next;
  wire [HSL_ITEM_W-1:0] buffer_item;

  assign pair_paths = pair_word_q[HSL_FLT_PW_PATHS_LSB+:HSL_PAIR_PATHS_W];
  assign pair_first = pair_word_q[HSL_FLT_PW_REC_ADDR_LSB+:GA];
  assign pair_q_end_a = pair_word_q[HSL_FLT_PW_Q_END_A_LSB+:HSL_QPOS_W];
  assign pair_gap = pair_word_q[HSL_FLT_PW_GAP_LSB+:HSL_QPOS_W];
  assign pair_first_row = pair_word_q[HSL_FLT_PW_FIRST_ROW_LSB+:HSL_ROW_ID_W];
  assign pair_bubble = pair_word_q[HSL_FLT_PW_BUBBLE_BIT];

  // A bubble's paths are verified in waves of up to R rows from its first
  // row, wrapping past the last row of the array to row 0.
  assign block_rows = !pair_bubble ? 5'd0 :
      ({1'b0, pair_paths} < {2'b0, ROW_COUNT}) ? pair_paths[4:0] : ROW_COUNT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_state_q    <= EM_IDLE;
      pair_q        <= 16'd0;
      pair_word_q   <= {HSL_DATA_W{1'b0}};
      items_q       <= 16'd0;
      path_q        <= 6'd0;
      record_q      <= {GA{1'b0}};
      record_dist_q <= {HSL_DIST_W{1'b0}};
      record_rank_q <= 5'd0;
      record_next_q <= {GA{1'b0}};
      done_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (buffer_push) begin
        items_q  <= items_q + 16'd1;
        path_q   <= path_q + 6'd1;
        record_q <= record_next;
        if (path_end) begin
          pair_q <= pair_q + 16'd1;
        end
      end

      case (em_state_q)
        EM_IDLE: begin
          if (start) begin
            pair_q     <= 16'd0;
            items_q    <= 16'd0;
            em_state_q <= EM_DRAIN;
          end
        end
        EM_DRAIN: begin
          if (pairs_written) begin
            em_state_q <= EM_PAIR;
          end
        end
        EM_PAIR: begin
          if (pair_q == pair_count) begin
            em_state_q <= EM_COLLECT;
          end else if (emit_gnt) begin
            em_state_q <= EM_PAIR_WAIT;
          end
        end
        EM_PAIR_WAIT: begin
          if (emit_rvalid) begin
            pair_word_q <= glb_rdata;
            record_q    <= glb_rdata[HSL_FLT_PW_REC_ADDR_LSB+:GA];
            path_q      <= 6'd0;
            if (glb_rdata[HSL_FLT_PW_PATHS_LSB+:HSL_PAIR_PATHS_W] > 6'd1) begin
              em_state_q <= EM_RECORD;
            end else begin
              pair_q     <= pair_q + 16'd1;
              em_state_q <= EM_PAIR;
            end
          end
        end
        EM_RECORD: begin
          if (emit_gnt) begin
            em_state_q <= EM_RECORD_WAIT;
          end
        end
        EM_RECORD_WAIT: begin
          if (emit_rvalid) begin
            record_dist_q <= glb_rdata[HSL_PREC_DIST_LSB+:HSL_DIST_W];
            record_rank_q <= glb_rdata[HSL_PREC_RANK_LSB+:5];
            record_next_q <= glb_rdata[HSL_PREC_NEXT_LSB+:GA];
            em_state_q    <= EM_ITEM;
          end
          if (buffer_push) begin
            em_state_q <= path_end ? EM_PAIR : EM_RECORD;
          end
        end
        EM_ITEM: begin
          if (buffer_push) begin
            em_state_q <= path_end ? EM_PAIR : EM_RECORD;
          end
        end
        default: begin
          if (results_q == items_q) begin
            done_q     <= 1'b1;
            em_state_q <= EM_IDLE;
          end
        end
      endcase
    end
  end

  // The next record is asked for in the cycle its address returns, so a
  // record takes two cycles. The filter's port registers a request before
  // it grants it, so this request cannot be granted in its first cycle.
  assign emit_req = ((em_state_q == EM_PAIR) && (pair_q != pair_count)) ||
      (em_state_q == EM_RECORD) || (buffer_push && (em_state_q == EM_RECORD_WAIT) && !path_end);
  assign emit_addr = (em_state_q == EM_PAIR) ? region_top - 16'd1 - pair_q :
      (em_state_q == EM_RECORD_WAIT) ? record_next : record_q;
  assign done = done_q;

  // ITEM BUFFER
  // Items are formed as their record returns and wait here, so the records
  // of a wave are read while the rows still run the wave before it.

  assign record_dist = (em_state_q == EM_RECORD_WAIT) ? glb_rdata[HSL_PREC_DIST_LSB+:HSL_DIST_W] :
      record_dist_q;
  assign record_rank = (em_state_q == EM_RECORD_WAIT) ? glb_rdata[HSL_PREC_RANK_LSB+:5] :
      record_rank_q;
  assign record_next = (em_state_q == EM_RECORD_WAIT) ? glb_rdata[HSL_PREC_NEXT_LSB+:GA] :
      record_next_q;
  assign buffer_push = buffer_room &&
      (((em_state_q == EM_RECORD_WAIT) && emit_rvalid) || (em_state_q == EM_ITEM));
  assign path_end = (path_q + 6'd1 == pair_paths);

  /* verilator lint_off PINCONNECTEMPTY */
  hsl_fifo #(
      .WIDTH(HSL_ITEM_W),
      .DEPTH(ROWS)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buffer_push),
      .in_ready (buffer_room),
      .in_data  (buffer_item),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ITEM
  wire [LEN_W-1:0] query_len;
  wire [LEN_W-1:0] path_len;
  // a pair's records span fewer than 4,096 words
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   GA-1:0] path_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign query_len = (pair_gap > {{(HSL_QPOS_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      pair_gap[LEN_W-1:0];
  assign path_len = record_dist;
  assign path_offset = record_q - pair_first;

  // The pair field names the path by its word offset in the pair's record
  // list, so a result finds its record without walking the list.
  assign buffer_item[HSL_ITEM_ID_LSB+:16] = pair_q;
  assign buffer_item[HSL_ITEM_EDIT_BIT] = 1'b1;
  assign buffer_item[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W] = pair_q_end_a;
  assign buffer_item[HSL_ITEM_Q_LEN_LSB+:LEN_W] = query_len;
  assign buffer_item[HSL_ITEM_P_LEN_LSB+:LEN_W] = path_len;
  assign buffer_item[HSL_ITEM_PATH_ADDR_LSB+:GA] = record_q;
  assign buffer_item[HSL_ITEM_USE_PATH_BIT] = 1'b1;
  assign buffer_item[HSL_ITEM_REF_BASE_LSB+:24] = 24'd0;
  assign buffer_item[HSL_ITEM_FIRST_ROW_LSB+:4] = pair_first_row;
  assign buffer_item[HSL_ITEM_ROWS_LSB+:5] = block_rows;
  assign buffer_item[HSL_ITEM_RANK_LSB+:5] = record_rank;
  assign buffer_item[HSL_ITEM_PAIR_LSB+:12] = path_offset[11:0];
  assign buffer_item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W] = slot;
  assign buffer_item[HSL_ITEM_PARITY_BIT] = parity;
  assign buffer_item[HSL_ITEM_LAST_BIT] = 1'b0;

  // RESULT STATES
  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_PAIR = 3'd1;
  localparam [2:0] RS_PAIR_WAIT = 3'd2;
  localparam [2:0] RS_RECORD = 3'd3;
  localparam [2:0] RS_RECORD_WAIT = 3'd4;
  localparam [2:0] RS_COMPARE = 3'd5;
  localparam [2:0] RS_WRITE = 3'd6;

  reg  [           2:0] rs_state_q;
  reg  [          15:0] ed_pair_q;
  reg  [          11:0] ed_offset_q;
  reg  [           4:0] ed_rank_q;
  reg  [          15:0] ed_dist_q;
  reg                   ed_overflow_q;
  reg  [HSL_DATA_W-1:0] ed_word_q;
  reg  [HSL_DIST_W-1:0] ed_path_dist_q;
  reg  [        GA-1:0] ed_record_q;

  wire                  best_valid;
  wire                  best_overflow;
  wire [          15:0] best_edit;
  wire [HSL_DIST_W-1:0] best_dist;
  wire [           4:0] best_rank;
  reg                   better;

  assign best_valid = ed_word_q[HSL_FLT_PW_BEST_VALID_BIT];
  assign best_overflow = ed_word_q[HSL_FLT_PW_BEST_OVERFLOW_BIT];
  assign best_edit = ed_word_q[HSL_FLT_PW_BEST_EDIT_LSB+:16];
  assign best_dist = ed_word_q[HSL_FLT_PW_BEST_DIST_LSB+:HSL_DIST_W];
  assign best_rank = ed_word_q[HSL_FLT_PW_BEST_RANK_LSB+:5];

  // Bridge order: no overflow, smaller edit distance, shorter path, lower rank.
  always @(*) begin
    if (!best_valid) begin
      better = 1'b1;
    end else if (ed_overflow_q != best_overflow) begin
      better = !ed_overflow_q;
    end else if (!ed_overflow_q && (ed_dist_q != best_edit)) begin
      better = ed_dist_q < best_edit;
    end else if (ed_path_dist_q != best_dist) begin
      better = ed_path_dist_q < best_dist;
    end else begin
      better = ed_rank_q < best_rank;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_state_q     <= RS_IDLE;
      ed_pair_q      <= 16'd0;
      ed_offset_q    <= 12'd0;
      ed_rank_q      <= 5'd0;
      ed_dist_q      <= 16'd0;
      ed_overflow_q  <= 1'b0;
      ed_word_q      <= {HSL_DATA_W{1'b0}};
      ed_path_dist_q <= {HSL_DIST_W{1'b0}};
      ed_record_q    <= {GA{1'b0}};
      results_q      <= 16'd0;
    end else begin
      if (start) begin
        results_q <= 16'd0;
      end
      case (rs_state_q)
        RS_IDLE: begin
          if (pea_flt_ed_valid) begin
            ed_pair_q     <= pea_flt_ed[HSL_EDR_ID_LSB+:16];
            ed_offset_q   <= pea_flt_ed[HSL_EDR_PAIR_LSB+:12];
            ed_rank_q     <= pea_flt_ed[HSL_EDR_RANK_LSB+:5];
            ed_dist_q     <= pea_flt_ed[HSL_EDR_DIST_LSB+:16];
            ed_overflow_q <= pea_flt_ed[HSL_EDR_OVERFLOW_BIT];
            rs_state_q    <= RS_PAIR;
          end
        end
        RS_PAIR: begin
          if (result_gnt) begin
            rs_state_q <= RS_PAIR_WAIT;
          end
        end
        RS_PAIR_WAIT: begin
          if (result_rvalid) begin
            ed_word_q   <= glb_rdata;
            ed_record_q <= glb_rdata[HSL_FLT_PW_REC_ADDR_LSB+:GA] + {4'd0, ed_offset_q};
            rs_state_q  <= RS_RECORD;
          end
        end
        RS_RECORD: begin
          if (result_gnt) begin
            rs_state_q <= RS_RECORD_WAIT;
          end
        end
        RS_RECORD_WAIT: begin
          if (result_rvalid) begin
            ed_path_dist_q <= glb_rdata[HSL_PREC_DIST_LSB+:HSL_DIST_W];
            rs_state_q     <= RS_COMPARE;
          end
        end
        RS_COMPARE: begin
          if (better) begin
            ed_word_q[HSL_FLT_PW_BEST_VALID_BIT] <= 1'b1;
            ed_word_q[HSL_FLT_PW_BEST_OVERFLOW_BIT] <= ed_overflow_q;
            ed_word_q[HSL_FLT_PW_BEST_EDIT_LSB+:16] <= ed_dist_q;
            ed_word_q[HSL_FLT_PW_BEST_DIST_LSB+:HSL_DIST_W] <= ed_path_dist_q;
            ed_word_q[HSL_FLT_PW_BEST_RANK_LSB+:5] <= ed_rank_q;
            ed_word_q[HSL_FLT_PW_BEST_ADDR_LSB+:GA] <= ed_record_q;
          end
          rs_state_q <= RS_WRITE;
        end
        default: begin
          if (result_gnt) begin
            results_q  <= results_q + 16'd1;
            rs_state_q <= RS_IDLE;
          end
        end
      endcase
    end
  end

  assign flt_pea_ed_ready = (rs_state_q == RS_IDLE);
  assign result_req = (rs_state_q == RS_PAIR) || (rs_state_q == RS_RECORD) ||
      (rs_state_q == RS_WRITE);
  assign result_we = (rs_state_q == RS_WRITE);
  assign result_addr = (rs_state_q == RS_RECORD) ? ed_record_q : region_top - 16'd1 - ed_pair_q;
  assign result_wdata = ed_word_q;

endmodule
