// Graph chaining items per kept chain and the graph chaining results into the chain table.
module hsl_flt_gc (
    clk,
    rst_n,
    start,
    chain_count,
    pair_count,
    chain_base,
    region_top,
    kgc,
    done,
    best_score,
    best_index,
    second_valid,
    second_score,
    flt_pea_gc_valid,
    pea_flt_gc_ready,
    flt_pea_gc,
    pea_flt_gcr_valid,
    flt_pea_gcr_ready,
    pea_flt_gcr,
    send_req,
    send_addr,
    send_gnt,
    send_rvalid,
    result_req,
    result_addr,
    result_wdata,
    result_gnt,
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
  input wire [HSL_CHAIN_CNT_W-1:0] chain_count;
  input wire [HSL_PAIR_CNT_W-1:0] pair_count;
  input wire [HSL_GLB_ADDR_W-1:0] chain_base;
  input wire [HSL_GLB_ADDR_W-1:0] region_top;
  input wire [HSL_KGC_W-1:0] kgc;
  output wire done;
  output reg [HSL_SCORE_W-1:0] best_score;
  output reg [HSL_CHAIN_IDX_W-1:0] best_index;
  output wire second_valid;
  output wire [HSL_SCORE_W-1:0] second_score;

  // ITEMS AND RESULTS
  output wire flt_pea_gc_valid;
  input wire pea_flt_gc_ready;
  output wire [HSL_GCI_W-1:0] flt_pea_gc;
  input wire pea_flt_gcr_valid;
  output wire flt_pea_gcr_ready;
  input wire [HSL_GCR_W-1:0] pea_flt_gcr;

  // BUFFER CLIENTS (chain and pair reads, chain updates)
  output wire send_req;
  output wire [HSL_GLB_ADDR_W-1:0] send_addr;
  input wire send_gnt;
  input wire send_rvalid;
  output wire result_req;
  output wire [HSL_GLB_ADDR_W-1:0] result_addr;
  output wire [HSL_DATA_W-1:0] result_wdata;
  input wire result_gnt;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer SLOTS = HSL_KGC_MAX;
  localparam integer BRIDGE_W = GA + HSL_DIST_W;
  localparam integer PEND_W = 1 + HSL_CHAIN_W + SLOTS * BRIDGE_W;
  // The array moves an item on only as later items enter, so the first result
  // comes back after HSL_RMQ_LATENCY + 9 items and the store must hold them all.
  localparam integer PEND_ITEMS = HSL_RMQ_LATENCY + 9;
  localparam integer PEND_DEPTH = 1 << $clog2(PEND_ITEMS + 1);
  localparam integer PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam [15:0] D_MAX = 16'hFFFF;
  localparam integer STREAM_DEPTH = HSL_GLB_RD_LAT;
  localparam integer STREAM_COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam integer KIND_COUNT_W = $clog2(2 * STREAM_DEPTH + 1);
  localparam [STREAM_COUNT_W-1:0] STREAM_FULL = STREAM_DEPTH[STREAM_COUNT_W-1:0];
  localparam [STREAM_COUNT_W-1:0] STREAM_ONE = 1;
  // The fields the sender uses lie below the pass field of a pair word.
  localparam integer PAIR_KEEP_W = HSL_FLT_PW_PASS_LSB;

  // SEND STATES
  localparam [2:0] SD_IDLE = 3'd0;
  localparam [2:0] SD_CHAIN = 3'd1;
  localparam [2:0] SD_MATCH = 3'd3;
  localparam [2:0] SD_PAIR = 3'd4;
  localparam [2:0] SD_SLOT = 3'd6;
  localparam [2:0] SD_SEND = 3'd7;

  reg  [               2:0] sd_state_q;
  reg  [              12:0] chain_q;
  reg  [              15:0] pair_q;
  reg  [   HSL_CHAIN_W-1:0] chain_word_q;
  reg                       peek_valid_q;
  reg  [   PAIR_KEEP_W-1:0] peek_q;
  reg  [         SLOTS-1:0] cand_valid_q;
  reg  [      SLOTS*16-1:0] cand_d_q;
  reg  [SLOTS*BRIDGE_W-1:0] cand_bridge_q;
  reg  [              12:0] sent_q;
  reg  [              12:0] received_q;
  reg                       marker_q;
  reg                       done_q;

  wire                      pend_ready;
  wire                      last_chain;

  // CANDIDATE OF THE PEEKED PAIR
  wire [              11:0] peek_a;
  wire [              11:0] peek_b;
  wire [               5:0] peek_paths;
  wire                      peek_best;
  wire [    HSL_DIST_W-1:0] peek_dr;
  wire [            GA-1:0] peek_addr;
  wire [    HSL_QPOS_W-1:0] peek_gap;
  // slots stop at K_gc
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              11:0] peek_slot_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               2:0] peek_slot;
  wire [      HSL_QPOS_W:0] diff_up;
  wire [      HSL_QPOS_W:0] diff_down;
  wire [      HSL_QPOS_W:0] diff_abs;
  wire [              15:0] peek_d;

  assign peek_a = peek_q[HSL_FLT_PW_A_LSB+:12];
  assign peek_b = peek_q[HSL_FLT_PW_B_LSB+:12];
  assign peek_paths = peek_q[HSL_FLT_PW_PATHS_LSB+:HSL_PAIR_PATHS_W];
  assign peek_best = (peek_paths > 6'd1) && peek_q[HSL_FLT_PW_BEST_VALID_BIT];
  assign peek_dr = peek_best ? peek_q[HSL_FLT_PW_BEST_DIST_LSB+:HSL_DIST_W] :
      peek_q[HSL_FLT_PW_DIST_LSB+:HSL_DIST_W];
  assign peek_addr = peek_best ? peek_q[HSL_FLT_PW_BEST_ADDR_LSB+:GA] : peek_q[HSL_FLT_PW_REC_ADDR_LSB+:GA];
  assign peek_gap = peek_q[HSL_FLT_PW_GAP_LSB+:HSL_QPOS_W];
  assign peek_slot_full = peek_b - peek_a - 12'd1;
  assign peek_slot = peek_slot_full[2:0];

  // Both differences are formed at once, so |dr - dq| costs one adder delay.
  assign diff_up = {{(HSL_QPOS_W + 1 - HSL_DIST_W) {1'b0}}, peek_dr} - {1'b0, peek_gap};
  assign diff_down = {1'b0, peek_gap} - {{(HSL_QPOS_W + 1 - HSL_DIST_W) {1'b0}}, peek_dr};
  assign diff_abs = diff_up[HSL_QPOS_W] ? diff_down : diff_up;
  assign peek_d = (diff_abs[HSL_QPOS_W:16] != 0) ? D_MAX : diff_abs[15:0];

  assign last_chain = (chain_q + 13'd1 == chain_count);

  // CHAIN AND PAIR STREAMS
  // Chain words and pair words are each read in order and independently of
  // the data, so both are read ahead on the one client into queues of their
  // own. The held request has its kind, and a read holds a credit of its
  // stream from its request until its word leaves the queue.

  reg                       read_req_q;
  reg                       read_pair_q;  // kind of the held request
  reg  [            GA-1:0] send_addr_q;
  reg  [              12:0] chain_read_q;
  reg  [              15:0] pair_read_q;
  reg  [STREAM_COUNT_W-1:0] chain_flight_q;
  reg  [STREAM_COUNT_W-1:0] pair_flight_q;
  reg                       prefer_pair_q;
  wire [STREAM_COUNT_W-1:0] chain_queued;
  wire [STREAM_COUNT_W-1:0] pair_queued;
  wire [STREAM_COUNT_W-1:0] chain_used;
  wire [STREAM_COUNT_W-1:0] pair_used;
  wire                      chain_want;
  wire                      pair_want;
  wire                      read_load;
  wire                      chain_sent;
  wire                      pair_sent;
  wire                      chain_back;
  wire                      pair_back;
  wire                      issue_chain;
  wire                      issue_pair;
  wire                      kind_pair;
  wire                      chain_word_valid;
  wire [   HSL_CHAIN_W-1:0] chain_word;
  wire                      chain_take;
  wire                      pair_word_valid;
  wire [   PAIR_KEEP_W-1:0] pair_word;
  wire                      pair_take;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      kind_valid;  // observed by the bound checker
  wire                      kind_in_ready;
  wire                      chain_in_ready;
  wire                      pair_in_ready;
  wire [  KIND_COUNT_W-1:0] kind_count;
  wire [    HSL_DATA_W-1:0] unused_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rdata = glb_rdata;
  assign chain_used = chain_flight_q + chain_queued +
      ((read_req_q && !read_pair_q) ? STREAM_ONE : {STREAM_COUNT_W{1'b0}});
  assign pair_used = pair_flight_q + pair_queued +
      ((read_req_q && read_pair_q) ? STREAM_ONE : {STREAM_COUNT_W{1'b0}});
  assign chain_want = (sd_state_q != SD_IDLE) && (chain_read_q != chain_count) &&
      (chain_used < STREAM_FULL);
  assign pair_want = (sd_state_q != SD_IDLE) && (pair_read_q != pair_count) &&
      (pair_used < STREAM_FULL);
  assign read_load = !read_req_q || send_gnt;
  assign chain_sent = send_gnt && !read_pair_q;
  assign pair_sent = send_gnt && read_pair_q;
  assign chain_back = send_rvalid && !kind_pair;
  assign pair_back = send_rvalid && kind_pair;
  assign issue_pair = read_load && pair_want && (prefer_pair_q || !chain_want);
  assign issue_chain = read_load && chain_want && !issue_pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_req_q     <= 1'b0;
      read_pair_q    <= 1'b0;
      chain_read_q   <= 13'd0;
      pair_read_q    <= 16'd0;
      chain_flight_q <= {STREAM_COUNT_W{1'b0}};
      pair_flight_q  <= {STREAM_COUNT_W{1'b0}};
      prefer_pair_q  <= 1'b0;
    end else begin
      if ((sd_state_q == SD_IDLE) && start) begin
        chain_read_q <= 13'd0;
        pair_read_q  <= 16'd0;
      end else begin
        if (issue_chain) begin
          chain_read_q <= chain_read_q + 13'd1;
        end
        if (issue_pair) begin
          pair_read_q <= pair_read_q + 16'd1;
        end
      end
      if (read_load) begin
        read_req_q  <= issue_chain || issue_pair;
        read_pair_q <= issue_pair;
      end
      if (issue_chain || issue_pair) begin
        prefer_pair_q <= issue_chain;
      end
      if (chain_sent && !chain_back) begin
        chain_flight_q <= chain_flight_q + STREAM_ONE;
      end else if (!chain_sent && chain_back) begin
        chain_flight_q <= chain_flight_q - STREAM_ONE;
      end
      if (pair_sent && !pair_back) begin
        pair_flight_q <= pair_flight_q + STREAM_ONE;
      end else if (!pair_sent && pair_back) begin
        pair_flight_q <= pair_flight_q - STREAM_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_chain) begin
      send_addr_q <= chain_base + {3'd0, chain_read_q};
    end else if (issue_pair) begin
      send_addr_q <= region_top - 16'd1 - pair_read_q;
    end
  end

  hsl_fifo #(
      .WIDTH  (1),
      .DEPTH  (2 * STREAM_DEPTH),
      .COUNT_W(KIND_COUNT_W)
  ) u_kinds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_gnt),
      .in_ready (kind_in_ready),
      .in_data  (read_pair_q),
      .out_valid(kind_valid),
      .out_ready(send_rvalid),
      .out_data (kind_pair),
      .count    (kind_count)
  );

  hsl_fifo #(
      .WIDTH  (HSL_CHAIN_W),
      .DEPTH  (STREAM_DEPTH),
      .COUNT_W(STREAM_COUNT_W)
  ) u_chain_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chain_back),
      .in_ready (chain_in_ready),
      .in_data  (glb_rdata[HSL_CHAIN_W-1:0]),
      .out_valid(chain_word_valid),
      .out_ready(chain_take),
      .out_data (chain_word),
      .count    (chain_queued)
  );

  hsl_fifo #(
      .WIDTH  (PAIR_KEEP_W),
      .DEPTH  (STREAM_DEPTH),
      .COUNT_W(STREAM_COUNT_W)
  ) u_pair_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pair_back),
      .in_ready (pair_in_ready),
      .in_data  (glb_rdata[PAIR_KEEP_W-1:0]),
      .out_valid(pair_word_valid),
      .out_ready(pair_take),
      .out_data (pair_word),
      .count    (pair_queued)
  );

  assign chain_take = (sd_state_q == SD_CHAIN) && chain_word_valid;
  assign pair_take  = (sd_state_q == SD_PAIR) && pair_word_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_state_q    <= SD_IDLE;
      chain_q       <= 13'd0;
      pair_q        <= 16'd0;
      chain_word_q  <= {HSL_CHAIN_W{1'b0}};
      peek_valid_q  <= 1'b0;
      peek_q        <= {PAIR_KEEP_W{1'b0}};
      cand_valid_q  <= {SLOTS{1'b0}};
      cand_d_q      <= {(SLOTS * 16) {1'b0}};
      cand_bridge_q <= {(SLOTS * BRIDGE_W) {1'b0}};
      sent_q        <= 13'd0;
      marker_q      <= 1'b0;
    end else begin
      case (sd_state_q)
        SD_IDLE: begin
          if (start) begin
            chain_q      <= 13'd0;
            pair_q       <= 16'd0;
            peek_valid_q <= 1'b0;
            sent_q       <= 13'd0;
            marker_q     <= (chain_count == 13'd0);
            chain_word_q <= {HSL_CHAIN_W{1'b0}};
            cand_valid_q <= {SLOTS{1'b0}};
            sd_state_q   <= (chain_count == 13'd0) ? SD_SEND : SD_CHAIN;
          end
        end
        SD_CHAIN: begin
          if (chain_take) begin
            chain_word_q <= chain_word;
            cand_valid_q <= {SLOTS{1'b0}};
            sd_state_q   <= SD_MATCH;
          end
        end
        SD_MATCH: begin
          if (peek_valid_q && (peek_b == chain_q[11:0])) begin
            sd_state_q <= SD_SLOT;
          end else if (peek_valid_q || (pair_q == pair_count)) begin
            sd_state_q <= SD_SEND;
          end else begin
            sd_state_q <= SD_PAIR;
          end
        end
        SD_PAIR: begin
          if (pair_take) begin
            peek_q       <= pair_word;
            peek_valid_q <= 1'b1;
            pair_q       <= pair_q + 16'd1;
            sd_state_q   <= SD_MATCH;
          end
        end
        SD_SLOT: begin
          // Slots beyond K_gc cannot occur, since the path finder pairs only
          // the K_gc previous chains.
          if ({1'b0, peek_slot} < kgc) begin
            cand_valid_q[peek_slot] <= (peek_paths != 6'd0);
            cand_d_q[peek_slot*16+:16] <= peek_d;
            cand_bridge_q[peek_slot*BRIDGE_W+:BRIDGE_W] <= {peek_dr, peek_addr};
          end
          peek_valid_q <= 1'b0;
          sd_state_q   <= SD_MATCH;
        end
        default: begin
          if (pea_flt_gc_ready && pend_ready) begin
            sent_q <= sent_q + 13'd1;
            if (marker_q || last_chain) begin
              sd_state_q <= SD_IDLE;
            end else begin
              chain_q    <= chain_q + 13'd1;
              sd_state_q <= SD_CHAIN;
            end
          end
        end
      endcase
    end
  end

  assign send_req  = read_req_q;
  assign send_addr = send_addr_q;

  // ITEM
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_cand
      assign flt_pea_gc[HSL_GCI_CAND_LSB+s*HSL_GCAND_W+HSL_GCAND_VALID_BIT] = cand_valid_q[s];
      assign flt_pea_gc[HSL_GCI_CAND_LSB+s*HSL_GCAND_W+HSL_GCAND_D_LSB+:16] = cand_d_q[s*16+:16];
    end
  endgenerate

  assign flt_pea_gc[HSL_GCI_INDEX_LSB+:12] = chain_q[11:0];
  assign flt_pea_gc[HSL_GCI_SCORE_LSB+:HSL_SCORE_W] =
      chain_word_q[HSL_CHAIN_SCORE_LSB+:HSL_SCORE_W];
  assign flt_pea_gc[HSL_GCI_LAST_BIT] = marker_q || last_chain;
  assign flt_pea_gc_valid = (sd_state_q == SD_SEND) && pend_ready;

  // PENDING RESULTS
  wire                      pend_valid;
  wire [        PEND_W-1:0] pend;
  wire                      pend_marker;
  wire                      gcr_here;
  wire [   HSL_CHAIN_W-1:0] pend_chain;
  wire [SLOTS*BRIDGE_W-1:0] pend_bridge;
  // occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  PEND_COUNT_W-1:0] pend_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(PEND_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flt_pea_gc_valid && pea_flt_gc_ready),
      .in_ready (pend_ready),
      .in_data  ({cand_bridge_q, chain_word_q, marker_q}),
      .out_valid(pend_valid),
      .out_ready(gcr_here && flt_pea_gcr_ready),
      .out_data (pend),
      .count    (pend_count)
  );

  assign pend_marker = pend[0];
  assign pend_chain  = pend[1+:HSL_CHAIN_W];
  assign pend_bridge = pend[1+HSL_CHAIN_W+:SLOTS*BRIDGE_W];

  // RESULT WRITE
  wire [           11:0] gcr_index;
  wire [HSL_SCORE_W-1:0] gcr_score;
  wire                   gcr_pred_valid;
  wire [            2:0] gcr_pred;
  wire [   BRIDGE_W-1:0] gcr_bridge;

  assign gcr_index = pea_flt_gcr[HSL_GCR_INDEX_LSB+:12];
  assign gcr_score = pea_flt_gcr[HSL_GCR_SCORE_LSB+:HSL_SCORE_W];
  assign gcr_pred_valid = pea_flt_gcr[HSL_GCR_PRED_VALID_BIT];
  assign gcr_pred = pea_flt_gcr[HSL_GCR_PRED_LSB+:3];
  assign gcr_bridge = pend_bridge[gcr_pred*BRIDGE_W+:BRIDGE_W];
  assign gcr_here = pea_flt_gcr_valid && pend_valid;

  // A result goes through a skid buffer before its chain word is written, so
  // the grant of the buffer port reaches neither the pending store nor the
  // array's ready. The port grants a client every second cycle at most, so
  // two entries keep the result rate.
  localparam integer RESULT_W = HSL_FLT_CW_BRIDGE_DIST_LSB + HSL_DIST_W;

  wire                   write_in_ready;
  wire [GA+RESULT_W-1:0] write_in;
  wire                   write_valid;
  wire [         GA-1:0] write_addr;
  wire [   RESULT_W-1:0] write_word;

  assign write_in = {
    chain_base + {4'd0, gcr_index},
    gcr_pred_valid ? gcr_bridge : {BRIDGE_W{1'b0}},
    gcr_pred,
    gcr_pred_valid,
    gcr_score,
    pend_chain
  };

  hsl_skid #(
      .WIDTH(GA + RESULT_W)
  ) u_write (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gcr_here && !pend_marker),
      .in_ready (write_in_ready),
      .in_data  (write_in),
      .out_valid(write_valid),
      .out_ready(result_gnt),
      .out_data ({write_addr, write_word})
  );

  assign result_req = write_valid;
  assign result_addr = write_addr;
  assign result_wdata = {{(HSL_DATA_W - RESULT_W) {1'b0}}, write_word};
  assign flt_pea_gcr_ready = pend_valid && (pend_marker || write_in_ready);

  // BEST CHAIN
  // Results come in chain order, so a strictly larger score keeps the
  // lowest index on a tie.
  reg  best_valid_q;
  reg  done_wait_q;  // every result taken, writes still queued
  wire gcr_take;
  wire new_best;

  assign gcr_take = gcr_here && flt_pea_gcr_ready && !pend_marker;
  assign new_best = !best_valid_q || ($signed(gcr_score) > $signed(best_score));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      best_score   <= {HSL_SCORE_W{1'b0}};
      best_index   <= 12'd0;
      received_q   <= 13'd0;
      done_wait_q  <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (done_wait_q && !write_valid) begin
        done_wait_q <= 1'b0;
        done_q      <= 1'b1;
      end
      if (start) begin
        best_valid_q <= 1'b0;
        best_score   <= {HSL_SCORE_W{1'b0}};
        best_index   <= 12'd0;
        received_q   <= 13'd0;
        done_wait_q  <= 1'b0;
      end else if (gcr_here && flt_pea_gcr_ready) begin
        received_q <= received_q + 13'd1;
        if (gcr_take && new_best) begin
          best_valid_q <= 1'b1;
          best_score   <= gcr_score;
          best_index   <= gcr_index;
        end
        if ((sd_state_q == SD_IDLE) && (received_q + 13'd1 == sent_q)) begin
          done_wait_q <= 1'b1;
        end
      end
    end
  end

  // SECOND-BEST SCORE
  // For each chain b, off(b) is the best g among chains up to b that are not
  // on b's own graph chain. With a = gpred(b), off(b) = max(off(a), g of the
  // chains between a and b), and a is at most K_gc chains back, so a window
  // of the last K_gc chains is enough. Without a predecessor, off(b) is the
  // best g of all earlier chains. The second-best score is then the larger of
  // off(best) and the best g after the best chain, and no scan of the chain
  // table is needed.
  reg  [            SLOTS-1:0] win_off_valid_q;  // slot j holds off() of chain b-1-j
  reg  [SLOTS*HSL_SCORE_W-1:0] win_off_q;
  reg  [            SLOTS-1:0] span_valid_q;  // slot j holds the best g of slots 0 to j-1
  reg  [SLOTS*HSL_SCORE_W-1:0] span_q;
  reg                          prefix_valid_q;
  reg  [      HSL_SCORE_W-1:0] prefix_q;
  reg                          best_off_valid_q;
  reg  [      HSL_SCORE_W-1:0] best_off_q;
  reg                          after_valid_q;
  reg  [      HSL_SCORE_W-1:0] after_q;

  wire                         from_valid;
  wire [      HSL_SCORE_W-1:0] from_off;
  wire                         gap_valid;
  wire [      HSL_SCORE_W-1:0] gap_best;
  wire                         off_valid;
  wire [      HSL_SCORE_W-1:0] off_now;

  assign from_valid = gcr_pred_valid ? win_off_valid_q[gcr_pred] : prefix_valid_q;
  assign from_off   = gcr_pred_valid ? win_off_q[gcr_pred*HSL_SCORE_W+:HSL_SCORE_W] : prefix_q;
  assign gap_valid  = gcr_pred_valid && span_valid_q[gcr_pred];
  assign gap_best   = span_q[gcr_pred*HSL_SCORE_W+:HSL_SCORE_W];
  assign off_valid  = from_valid || gap_valid;

  integer j;

  function [HSL_SCORE_W-1:0] larger;
    input [HSL_SCORE_W-1:0] left;
    input [HSL_SCORE_W-1:0] right;
    begin
      larger = ($signed(left) > $signed(right)) ? left : right;
    end
  endfunction

  assign off_now = !gap_valid ? from_off : !from_valid ? gap_best : larger(gap_best, from_off);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_off_valid_q  <= {SLOTS{1'b0}};
      win_off_q        <= {(SLOTS * HSL_SCORE_W) {1'b0}};
      span_valid_q     <= {SLOTS{1'b0}};
      span_q           <= {(SLOTS * HSL_SCORE_W) {1'b0}};
      prefix_valid_q   <= 1'b0;
      prefix_q         <= {HSL_SCORE_W{1'b0}};
      best_off_valid_q <= 1'b0;
      best_off_q       <= {HSL_SCORE_W{1'b0}};
      after_valid_q    <= 1'b0;
      after_q          <= {HSL_SCORE_W{1'b0}};
    end else if (start) begin
      win_off_valid_q  <= {SLOTS{1'b0}};
      span_valid_q     <= {SLOTS{1'b0}};
      prefix_valid_q   <= 1'b0;
      best_off_valid_q <= 1'b0;
      after_valid_q    <= 1'b0;
    end else if (gcr_take) begin
      // shift the window by one chain
      win_off_valid_q <= {win_off_valid_q[SLOTS-2:0], off_valid};
      win_off_q <= {win_off_q[(SLOTS-1)*HSL_SCORE_W-1:0], off_now};
      span_valid_q[0] <= 1'b0;
      for (j = 1; j < SLOTS; j = j + 1) begin
        span_valid_q[j] <= 1'b1;
        span_q[j*HSL_SCORE_W+:HSL_SCORE_W] <= !span_valid_q[j-1] ? gcr_score : larger(
            span_q[(j-1)*HSL_SCORE_W+:HSL_SCORE_W], gcr_score
        );
      end
      prefix_valid_q <= 1'b1;
      prefix_q <= prefix_valid_q ? larger(prefix_q, gcr_score) : gcr_score;

      // best chain so far and the chains after it
      if (new_best) begin
        best_off_valid_q <= off_valid;
        best_off_q       <= off_now;
        after_valid_q    <= 1'b0;
      end else begin
        after_valid_q <= 1'b1;
        after_q <= after_valid_q ? larger(after_q, gcr_score) : gcr_score;
      end
    end
  end

  assign second_valid = best_off_valid_q || after_valid_q;
  assign second_score = !after_valid_q ? best_off_q : !best_off_valid_q ? after_q : larger(
      after_q, best_off_q
  );

  assign done = done_q;

endmodule
