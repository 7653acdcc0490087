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
    pair_passes,
    slot,
    parity,
    done,
    item_valid,
    item_ready,
    item,
    pea_flt_ed_valid,
    flt_pea_ed_ready,
    pea_flt_ed,
    list_req,
    list_addr,
    list_gnt,
    list_rvalid,
    emit_req,
    emit_addr,
    emit_gnt,
    emit_rvalid,
    pair_req,
    pair_we,
    pair_addr,
    pair_wdata,
    pair_gnt,
    pair_rvalid,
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
  input wire [HSL_FLT_PASSES-1:0] pair_passes;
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

  // BUFFER CLIENTS (pair list, path records, pair updates)
  output wire list_req;
  output wire [HSL_GLB_ADDR_W-1:0] list_addr;
  input wire list_gnt;
  input wire list_rvalid;
  output wire emit_req;
  output wire [HSL_GLB_ADDR_W-1:0] emit_addr;
  input wire emit_gnt;
  input wire emit_rvalid;
  output wire pair_req;
  output wire pair_we;
  output wire [HSL_GLB_ADDR_W-1:0] pair_addr;
  output wire [HSL_DATA_W-1:0] pair_wdata;
  input wire pair_gnt;
  input wire pair_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer LEN_W = HSL_ITEM_LEN_W;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [4:0] ROW_COUNT = ROWS[4:0];

  // EMITTER STATES
  localparam [2:0] EM_IDLE = 3'd0;
  localparam [2:0] EM_DRAIN = 3'd1;
  localparam [2:0] EM_PAIR = 3'd2;
  localparam [2:0] EM_RECORD = 3'd4;
  localparam [2:0] EM_RECORD_WAIT = 3'd5;
  localparam [2:0] EM_ITEM = 3'd6;
  localparam [2:0] EM_COLLECT = 3'd7;

  // The fields the reader uses lie below the bridge fields of a pair word.
  localparam integer KEEP_W = HSL_FLT_PW_BEST_VALID_BIT;
  localparam integer TAKEN_W = 16 + KEEP_W;
  localparam integer TAG_W = HSL_FLT_PASS_W + 16;
  localparam integer LIST_DEPTH = HSL_GLB_RD_LAT + 2;
  localparam integer LIST_COUNT_W = $clog2(LIST_DEPTH + 1);
  localparam [LIST_COUNT_W-1:0] LIST_FULL = LIST_DEPTH[LIST_COUNT_W-1:0];
  localparam [LIST_COUNT_W-1:0] LIST_ONE = 1;

  reg     [                   2:0] em_state_q;
  reg     [                  15:0] pair_q;
  reg     [            KEEP_W-1:0] pair_word_q;
  reg     [                  15:0] items_q;
  wire    [                  15:0] results_q;
  wire                             table_room;
  wire                             path_room;
  wire    [HSL_FLT_EDIT_TAG_W-1:0] path_tag;
  wire                             fold_busy;
  reg     [                   5:0] path_q;
  reg     [                GA-1:0] record_q;
  reg     [        HSL_DIST_W-1:0] record_dist_q;
  reg     [                   4:0] record_rank_q;
  reg     [                GA-1:0] record_next_q;
  reg                              done_q;
  reg     [    HSL_FLT_PASS_W-1:0] pass_q;
  reg     [    HSL_FLT_PASSES-1:0] passes_q;

  wire    [                   5:0] pair_paths;
  wire    [        HSL_QPOS_W-1:0] pair_q_end_a;
  wire    [        HSL_QPOS_W-1:0] pair_gap;
  wire    [                   3:0] pair_first_row;
  wire                             pair_bubble;
  wire                             read_taken;
  wire    [    HSL_FLT_PASSES-1:0] later_passes;
  reg     [    HSL_FLT_PASS_W-1:0] first_pass;
  reg     [    HSL_FLT_PASS_W-1:0] next_pass;
  integer                          p;
  wire    [                   4:0] block_rows;
  wire                             buffer_room;
  wire                             buffer_push;
  wire                             path_end;
  wire    [        HSL_ITEM_W-1:0] buffer_item;

  assign pair_paths = pair_word_q[HSL_FLT_PW_PATHS_LSB+:HSL_PAIR_PATHS_W];
  assign pair_q_end_a = pair_word_q[HSL_FLT_PW_Q_END_A_LSB+:HSL_QPOS_W];
  assign pair_gap = pair_word_q[HSL_FLT_PW_GAP_LSB+:HSL_QPOS_W];
  assign pair_first_row = pair_word_q[HSL_FLT_PW_FIRST_ROW_LSB+:HSL_ROW_ID_W];
  assign pair_bubble = pair_word_q[HSL_FLT_PW_BUBBLE_BIT];

  // PASS SELECT
  // The pair list is read once for each pass that holds a pair of more than
  // one path: listed bubbles first, then searched pairs, each by gap class
  // with the longest gaps first, so that the longest items start early and
  // short ones fill the rows at the end of the step.
  assign later_passes = passes_q & ({{(HSL_FLT_PASSES - 1) {1'b1}}, 1'b0} << pass_q);

  always @(*) begin
    first_pass = {HSL_FLT_PASS_W{1'b0}};
    next_pass  = {HSL_FLT_PASS_W{1'b0}};
    for (p = HSL_FLT_PASSES - 1; p >= 0; p = p - 1) begin
      if (pair_passes[p]) begin
        first_pass = p[HSL_FLT_PASS_W-1:0];
      end
      if (later_passes[p]) begin
        next_pass = p[HSL_FLT_PASS_W-1:0];
      end
    end
  end

  // PAIR LIST READS
  // The pair words are independent of each other, so they are read back to
  // back on a client of their own. A read holds a credit from its grant until
  // its word is dropped or leaves the taken queue, so every returning word
  // finds room.
  reg                       list_active_q;
  reg  [              15:0] list_index_q;
  reg  [  LIST_COUNT_W-1:0] list_flight_q;
  wire [  LIST_COUNT_W-1:0] taken_count;
  wire                      list_last;
  wire [         TAG_W-1:0] tag;
  wire [HSL_FLT_PASS_W-1:0] tag_pass;
  wire [              15:0] tag_index;
  wire                      taken_push;
  wire                      taken_valid;
  wire                      taken_pop;
  wire [       TAKEN_W-1:0] taken;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      tag_valid;  // observed by the bound checker
  wire                      tag_in_ready;
  wire                      taken_in_ready;
  wire [  LIST_COUNT_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign list_last = (list_index_q + 16'd1 == pair_count);
  assign list_req  = list_active_q && (list_flight_q + taken_count < LIST_FULL);
  assign list_addr = region_top - 16'd1 - list_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_active_q <= 1'b0;
      list_index_q  <= 16'd0;
      list_flight_q <= {LIST_COUNT_W{1'b0}};
      pass_q        <= {HSL_FLT_PASS_W{1'b0}};
      passes_q      <= {HSL_FLT_PASSES{1'b0}};
    end else begin
      if (list_gnt && !list_rvalid) begin
        list_flight_q <= list_flight_q + LIST_ONE;
      end else if (!list_gnt && list_rvalid) begin
        list_flight_q <= list_flight_q - LIST_ONE;
      end
      if ((em_state_q == EM_DRAIN) && pairs_written) begin
        list_active_q <= (pair_passes != {HSL_FLT_PASSES{1'b0}});
        list_index_q  <= 16'd0;
        pass_q        <= first_pass;
        passes_q      <= pair_passes;
      end else if (list_gnt) begin
        list_index_q <= list_last ? 16'd0 : list_index_q + 16'd1;
        if (list_last && (later_passes != {HSL_FLT_PASSES{1'b0}})) begin
          pass_q <= next_pass;
        end else if (list_last) begin
          list_active_q <= 1'b0;
        end
      end
    end
  end

  hsl_fifo #(
      .WIDTH  (TAG_W),
      .DEPTH  (LIST_DEPTH),
      .COUNT_W(LIST_COUNT_W)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (list_gnt),
      .in_ready (tag_in_ready),
      .in_data  ({pass_q, list_index_q}),
      .out_valid(tag_valid),
      .out_ready(list_rvalid),
      .out_data (tag),
      .count    (tag_count)
  );

  assign tag_pass = tag[16+:HSL_FLT_PASS_W];
  assign tag_index = tag[0+:16];
  assign read_taken = (glb_rdata[HSL_FLT_PW_PATHS_LSB+:HSL_PAIR_PATHS_W] > 6'd1) &&
      (glb_rdata[HSL_FLT_PW_PASS_LSB+:HSL_FLT_PASS_W] == tag_pass);
  assign taken_push = list_rvalid && read_taken;

  hsl_fifo #(
      .WIDTH  (TAKEN_W),
      .DEPTH  (LIST_DEPTH),
      .COUNT_W(LIST_COUNT_W)
  ) u_taken (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (taken_push),
      .in_ready (taken_in_ready),
      .in_data  ({tag_index, glb_rdata[KEEP_W-1:0]}),
      .out_valid(taken_valid),
      .out_ready(taken_pop),
      .out_data (taken),
      .count    (taken_count)
  );

  // The fold takes a pair only while its pair table has a free entry.
  assign taken_pop = (em_state_q == EM_PAIR) && taken_valid && table_room;

  // A bubble's paths are verified in waves of up to R rows from its first
  // row, wrapping past the last row of the array to row 0.
  assign block_rows = !pair_bubble ? 5'd0 :
      ({1'b0, pair_paths} < {2'b0, ROW_COUNT}) ? pair_paths[4:0] : ROW_COUNT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_state_q    <= EM_IDLE;
      pair_q        <= 16'd0;
      pair_word_q   <= {KEEP_W{1'b0}};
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
        record_q <= record_next_q;
      end

      case (em_state_q)
        EM_IDLE: begin
          if (start) begin
            items_q    <= 16'd0;
            em_state_q <= EM_DRAIN;
          end
        end
        EM_DRAIN: begin
          if (pairs_written) begin
            em_state_q <= (pair_passes == {HSL_FLT_PASSES{1'b0}}) ? EM_COLLECT : EM_PAIR;
          end
        end
        EM_PAIR: begin
          if (taken_pop) begin
            pair_q      <= taken[KEEP_W+:16];
            pair_word_q <= taken[KEEP_W-1:0];
            record_q    <= taken[HSL_FLT_PW_REC_ADDR_LSB+:GA];
            path_q      <= 6'd0;
            em_state_q  <= EM_RECORD;
          end else if (!list_active_q && (list_flight_q == {LIST_COUNT_W{1'b0}}) && !taken_valid) begin
            em_state_q <= EM_COLLECT;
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
        end
        EM_ITEM: begin
          if (buffer_push) begin
            em_state_q <= path_end ? EM_PAIR : EM_RECORD;
          end
        end
        default: begin
          if ((results_q == items_q) && !fold_busy) begin
            done_q     <= 1'b1;
            em_state_q <= EM_IDLE;
          end
        end
      endcase
    end
  end

  // The next record is asked for as the item leaves for the buffer, with
  // the address registered from the record before. The port cannot grant a
  // request in its first cycle.
  assign emit_req = (em_state_q == EM_RECORD) || (buffer_push && !path_end);
  assign emit_addr = (em_state_q == EM_ITEM) ? record_next_q : record_q;
  assign done = done_q;

  // ITEM BUFFER
  // Items wait here, so the records of a wave are read while the rows
  // still run the wave before it.

  assign buffer_push = buffer_room && path_room && (em_state_q == EM_ITEM);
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

  assign query_len = (pair_gap > {{(HSL_QPOS_W - LEN_W) {1'b0}}, LEN_MAX}) ? LEN_MAX :
      pair_gap[LEN_W-1:0];
  assign path_len = record_dist_q;

  // The pair field names the item's entry in the fold's path table.
  assign buffer_item[HSL_ITEM_ID_LSB+:HSL_ITEM_ID_W] = pair_q;
  assign buffer_item[HSL_ITEM_EDIT_BIT] = 1'b1;
  assign buffer_item[HSL_ITEM_Q_START_LSB+:HSL_QPOS_W] = pair_q_end_a;
  assign buffer_item[HSL_ITEM_Q_LEN_LSB+:LEN_W] = query_len;
  assign buffer_item[HSL_ITEM_P_LEN_LSB+:LEN_W] = path_len;
  assign buffer_item[HSL_ITEM_PATH_ADDR_LSB+:GA] = record_q;
  assign buffer_item[HSL_ITEM_USE_PATH_BIT] = 1'b1;
  assign buffer_item[HSL_ITEM_REF_BASE_LSB+:HSL_ITEM_REF_BASE_W] = {HSL_ITEM_REF_BASE_W{1'b0}};
  assign buffer_item[HSL_ITEM_FIRST_ROW_LSB+:HSL_ITEM_FIRST_ROW_W] = pair_first_row;
  assign buffer_item[HSL_ITEM_ROWS_LSB+:HSL_ITEM_ROWS_W] = block_rows;
  assign buffer_item[HSL_ITEM_RANK_LSB+:HSL_ITEM_RANK_W] = record_rank_q;
  assign buffer_item[HSL_ITEM_PAIR_LSB+:HSL_ITEM_PAIR_W] = {
    {(HSL_ITEM_PAIR_W - HSL_FLT_EDIT_TAG_W) {1'b0}}, path_tag
  };
  assign buffer_item[HSL_ITEM_SLOT_LSB+:HSL_SLOT_W] = slot;
  assign buffer_item[HSL_ITEM_PARITY_BIT] = parity;
  assign buffer_item[HSL_ITEM_LAST_BIT] = 1'b0;

  // RESULT FOLD
  hsl_flt_edit_fold #(
      .ENTRIES(HSL_FLT_EDIT_PAIRS)
  ) u_fold (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .region_top      (region_top),
      .alloc_valid     (taken_pop),
      .alloc_pair      (taken[KEEP_W+:16]),
      .alloc_paths     (taken[HSL_FLT_PW_PATHS_LSB+:HSL_PAIR_PATHS_W]),
      .table_room      (table_room),
      .path_valid      (buffer_push),
      .path_dist       (record_dist_q),
      .path_addr       (record_q),
      .path_room       (path_room),
      .path_tag        (path_tag),
      .busy            (fold_busy),
      .results         (results_q),
      .pea_flt_ed_valid(pea_flt_ed_valid),
      .flt_pea_ed_ready(flt_pea_ed_ready),
      .pea_flt_ed      (pea_flt_ed),
      .pair_req        (pair_req),
      .pair_we         (pair_we),
      .pair_addr       (pair_addr),
      .pair_wdata      (pair_wdata),
      .pair_gnt        (pair_gnt),
      .pair_rvalid     (pair_rvalid),
      .glb_rdata       (glb_rdata)
  );

endmodule
