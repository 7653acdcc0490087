// Linear chaining intake: anchor links, chain filter, chain table and pair list.
module hsl_flt_lc (
    clk,
    rst_n,
    start,
    anchors,
    chain_base,
    region_top,
    min_score,
    done,
    chain_count,
    pair_count,
    path_truncated,
    overflow,
    order_error,
    pairs_written,
    pair_passes,
    map_valid,
    map_entry,
    pea_flt_anchor_valid,
    flt_pea_anchor_ready,
    pea_flt_anchor,
    pea_flt_chain_valid,
    flt_pea_chain_ready,
    pea_flt_chain,
    pea_flt_lc_last,
    chains_written,
    chains_closed,
    gpf_flt_pair_valid,
    flt_gpf_pair_ready,
    gpf_flt_pair,
    link_wr_en,
    link_wr_addr,
    link_wr_data,
    walk_push,
    walk_end,
    chain_req,
    chain_addr,
    chain_wdata,
    chain_gnt,
    pair_req,
    pair_addr,
    pair_wdata,
    pair_gnt
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  // TILE
  input wire start;
  input wire [HSL_ANCHOR_CNT_W-1:0] anchors;
  input wire [HSL_GLB_ADDR_W-1:0] chain_base;
  input wire [HSL_GLB_ADDR_W-1:0] region_top;
  input wire [HSL_JD_MIN_SCORE_W-1:0] min_score;
  output wire done;
  output reg [HSL_CHAIN_CNT_W-1:0] chain_count;
  output reg [HSL_PAIR_CNT_W-1:0] pair_count;
  output reg path_truncated;
  output wire overflow;
  output wire order_error;
  output wire pairs_written;
  output wire [HSL_FLT_PASSES-1:0] pair_passes;
  output wire map_valid;  // a pair word is written, in list order
  output wire [HSL_FLT_MAP_ENTRY_W-1:0] map_entry;

  // ANCHOR RESULTS AND CHAINS
  input wire pea_flt_anchor_valid;
  output wire flt_pea_anchor_ready;
  input wire [HSL_ARES_W-1:0] pea_flt_anchor;
  input wire pea_flt_chain_valid;
  output wire flt_pea_chain_ready;
  input wire [HSL_CHAIN_W-1:0] pea_flt_chain;
  input wire pea_flt_lc_last;

  // PATH FINDER
  output wire [HSL_CHAIN_CNT_W-1:0] chains_written;
  output wire chains_closed;
  input wire gpf_flt_pair_valid;
  output wire flt_gpf_pair_ready;
  input wire [HSL_PAIR_W-1:0] gpf_flt_pair;

  // LINK RAM AND LIST WALK
  output wire link_wr_en;
  output wire [HSL_ANCHOR_IDX_W-1:0] link_wr_addr;
  output wire [HSL_FLT_LINK_W-1:0] link_wr_data;
  output wire walk_push;
  output wire [HSL_ANCHOR_IDX_W-1:0] walk_end;

  // BUFFER CLIENTS (chain and pair writes)
  output wire chain_req;
  output wire [HSL_GLB_ADDR_W-1:0] chain_addr;
  output wire [HSL_DATA_W-1:0] chain_wdata;
  input wire chain_gnt;
  output wire pair_req;
  output wire [HSL_GLB_ADDR_W-1:0] pair_addr;
  output wire [HSL_DATA_W-1:0] pair_wdata;
  input wire pair_gnt;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer AW = HSL_ANCHOR_IDX_W;
  localparam integer WRITE_W = GA + HSL_DATA_W;
  localparam integer KEY_W = HSL_VERTEX_W + HSL_OFFSET_W + HSL_QPOS_W;

  reg              active_q;
  reg  [     12:0] taken_q;

  // ANCHOR ORDER CHECK
  // Keys are vertex, r_end and q_end, compared on consecutive anchor results.
  // The field compares and their lexicographic merge take a stage each.
  reg              key_valid_q;
  reg              key_cross_q;
  reg  [KEY_W-1:0] key_q;
  reg  [KEY_W-1:0] key_prev_q;
  reg              cmp_valid_q;
  reg  [      4:0] flags_q;
  reg              order_error_q;
  wire [KEY_W-1:0] ares_key;
  wire             descends;
  wire             order_busy;
  wire             ares_take;

  assign ares_key = {
    pea_flt_anchor[HSL_ARES_VERTEX_LSB+:HSL_VERTEX_W],
    pea_flt_anchor[HSL_ARES_R_END_LSB+:HSL_OFFSET_W],
    pea_flt_anchor[HSL_ARES_Q_END_LSB+:HSL_QPOS_W]
  };

  // flags: vertex less, vertex equal, r_end less, r_end equal, q_end less
  function automatic [4:0] key_flags;
    input [KEY_W-1:0] later;
    input [KEY_W-1:0] earlier;
    begin
      key_flags[4] = later[KEY_W-1-:HSL_VERTEX_W] < earlier[KEY_W-1-:HSL_VERTEX_W];
      key_flags[3] = later[KEY_W-1-:HSL_VERTEX_W] == earlier[KEY_W-1-:HSL_VERTEX_W];
      key_flags[2] = later[HSL_QPOS_W+:HSL_OFFSET_W] < earlier[HSL_QPOS_W+:HSL_OFFSET_W];
      key_flags[1] = later[HSL_QPOS_W+:HSL_OFFSET_W] == earlier[HSL_QPOS_W+:HSL_OFFSET_W];
      key_flags[0] = later[0+:HSL_QPOS_W] < earlier[0+:HSL_QPOS_W];
    end
  endfunction

  assign descends   = flags_q[4] || (flags_q[3] && (flags_q[2] || (flags_q[1] && flags_q[0])));
  assign order_busy = key_valid_q || cmp_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q   <= 1'b0;
      key_cross_q   <= 1'b0;
      key_q         <= {KEY_W{1'b0}};
      key_prev_q    <= {KEY_W{1'b0}};
      cmp_valid_q   <= 1'b0;
      flags_q       <= 5'd0;
      order_error_q <= 1'b0;
    end else if (start) begin
      key_valid_q   <= 1'b0;
      key_cross_q   <= 1'b0;
      cmp_valid_q   <= 1'b0;
      order_error_q <= 1'b0;
    end else begin
      // arrival
      key_valid_q <= ares_take;
      if (ares_take) begin
        key_cross_q <= (taken_q != 13'd0);
        key_q       <= ares_key;
        key_prev_q  <= key_q;
      end

      // field compares
      cmp_valid_q <= key_valid_q && key_cross_q;
      if (key_valid_q) begin
        flags_q <= key_flags(key_q, key_prev_q);
      end

      // lexicographic merge
      if (cmp_valid_q && descends) begin
        order_error_q <= 1'b1;
      end
    end
  end

  assign order_error = order_error_q;

  // ANCHOR LINKS
  // Every result writes its link into the link RAM at once, so the anchor
  // stream is never held here.
  assign ares_take = pea_flt_anchor_valid && active_q;
  assign flt_pea_anchor_ready = active_q;

  assign link_wr_en = ares_take;
  assign link_wr_addr = pea_flt_anchor[HSL_ARES_INDEX_LSB+:AW];
  assign link_wr_data[HSL_FLT_LINK_PRED_VALID_BIT] = pea_flt_anchor[HSL_ARES_PRED_VALID_BIT];
  assign link_wr_data[HSL_FLT_LINK_PRED_LSB+:AW] = pea_flt_anchor[HSL_ARES_PRED_LSB+:AW];
  assign link_wr_data[HSL_FLT_LINK_R_END_LSB+:HSL_OFFSET_W] =
      pea_flt_anchor[HSL_ARES_R_END_LSB+:HSL_OFFSET_W];
  assign link_wr_data[HSL_FLT_LINK_Q_END_LSB+:HSL_QPOS_W] =
      pea_flt_anchor[HSL_ARES_Q_END_LSB+:HSL_QPOS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 13'd0;
    end else if (start) begin
      taken_q <= 13'd0;
    end else if (ares_take) begin
      taken_q <= taken_q + 13'd1;
    end
  end

  // CHAIN FILTER
  // The stream never waits for the path finder, which reads the kept chains
  // back from the chain table.
  wire [HSL_SCORE_W-1:0] chain_score;
  wire                   chain_keep;
  wire                   chain_take;
  wire                   chain_store;
  wire                   chain_fifo_ready;
  wire                   table_full;
  reg                    last_taken_q;
  reg                    chain_overflow_q;

  assign chain_score = pea_flt_chain[HSL_CHAIN_SCORE_LSB+:HSL_SCORE_W];
  assign chain_keep = $signed(
      {{(32 - HSL_SCORE_W) {chain_score[HSL_SCORE_W-1]}}, chain_score}
  ) >= $signed(
      min_score
  );
  assign chain_take = pea_flt_chain_valid && active_q && !last_taken_q && chain_fifo_ready;
  assign chain_store = chain_take && chain_keep && !table_full;
  assign flt_pea_chain_ready = active_q && !last_taken_q && chain_fifo_ready;

  // Every kept chain is walked into the anchor list behind the stream.
  assign walk_push = chain_store;
  assign walk_end = pea_flt_chain[HSL_CHAIN_END_ANCHOR_LSB+:AW];

  // The chain table grows upward and the pair list downward, so they meet
  // only when the lower half is full.
  assign table_full = ({1'b0, chain_base} + {4'd0, chain_count} + 17'd1) >
      ({1'b0, region_top} - {1'b0, pair_count});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken_q     <= 1'b0;
      chain_count      <= 13'd0;
      chain_overflow_q <= 1'b0;
    end else if (start) begin
      last_taken_q     <= 1'b0;
      chain_count      <= 13'd0;
      chain_overflow_q <= 1'b0;
    end else if (chain_take) begin
      last_taken_q <= pea_flt_lc_last;
      if (chain_store) begin
        chain_count <= chain_count + 13'd1;
      end
      if (chain_keep && table_full) begin
        chain_overflow_q <= 1'b1;
      end
    end
  end

  wire               chain_out_valid;
  wire [WRITE_W-1:0] chain_out;
  // occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        1:0] chain_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(2)
  ) u_chain_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chain_store),
      .in_ready(chain_fifo_ready),
      .in_data({
        chain_base + {3'd0, chain_count}, {(HSL_DATA_W - HSL_CHAIN_W) {1'b0}}, pea_flt_chain
      }),
      .out_valid(chain_out_valid),
      .out_ready(chain_gnt),
      .out_data(chain_out),
      .count(chain_fill)
  );

  assign chain_req   = chain_out_valid;
  assign chain_addr  = chain_out[HSL_DATA_W+:GA];
  assign chain_wdata = chain_out[0+:HSL_DATA_W];

  // CHAIN TABLE PROGRESS
  // A word counts from the cycle after its write grant, so a read that the
  // path finder has granted later returns it. Closed follows the count.
  reg [HSL_CHAIN_CNT_W-1:0] written_q;
  reg                       closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {HSL_CHAIN_CNT_W{1'b0}};
      closed_q  <= 1'b0;
    end else if (start) begin
      written_q <= {HSL_CHAIN_CNT_W{1'b0}};
      closed_q  <= 1'b0;
    end else begin
      if (chain_gnt) begin
        written_q <= written_q + 13'd1;
      end
      closed_q <= last_taken_q && !chain_out_valid;
    end
  end

  // The start cycle already shows the new tile.
  assign chains_written = start ? {HSL_CHAIN_CNT_W{1'b0}} : written_q;
  assign chains_closed  = closed_q && !start;

  // PAIR LIST
  wire [        AW-1:0] pair_a;
  wire [        AW-1:0] pair_b;
  wire [HSL_QPOS_W-1:0] pair_q_end_a;
  wire [HSL_QPOS_W-1:0] pair_gap;
  wire [HSL_QPOS_W-1:0] pair_q_start_b;
  wire                  pair_fifo_ready;
  wire                  pair_take;
  wire                  pair_full;
  wire [HSL_DATA_W-1:0] pair_word;

  // The path finder's pair is registered before its gap is formed, because
  // its query ends reach the filter late in the cycle.
  wire                  pair_in_valid;
  wire [HSL_PAIR_W-1:0] pair_in;

  hsl_skid #(
      .WIDTH(HSL_PAIR_W)
  ) u_pair_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gpf_flt_pair_valid),
      .in_ready (flt_gpf_pair_ready),
      .in_data  (gpf_flt_pair),
      .out_valid(pair_in_valid),
      .out_ready(pair_fifo_ready),
      .out_data (pair_in)
  );

  // A chain kept in the same cycle takes its word first.
  assign pair_a = pair_in[HSL_PAIR_A_LSB+:AW];
  assign pair_b = pair_in[HSL_PAIR_B_LSB+:AW];
  assign pair_q_end_a = pair_in[HSL_PAIR_Q_END_A_LSB+:HSL_QPOS_W];
  assign pair_q_start_b = pair_in[HSL_PAIR_Q_START_B_LSB+:HSL_QPOS_W];

  // Query gap
  hsl_carry_select #(
      .WIDTH   (HSL_QPOS_W),
      .SUBTRACT(1)
  ) u_gap (
      .a     (pair_q_start_b),
      .b     (pair_q_end_a),
      .result(pair_gap)
  );

  assign pair_full = ({1'b0, chain_base} + {4'd0, chain_count} + {16'd0, chain_store}) >=
      ({1'b0, region_top} - {1'b0, pair_count});
  assign pair_take = pair_in_valid && pair_fifo_ready;

  assign pair_word = {
    {(HSL_DATA_W - HSL_FLT_PW_LAST_ADDR_LSB - GA) {1'b0}},
    pair_in[HSL_PAIR_LAST_ADDR_LSB+:GA],
    pair_in[HSL_PAIR_WORDS_LSB+:HSL_PAIR_CODES*HSL_PREC_CODE_W],
    {(HSL_FLT_PW_WORDS_LSB - HSL_FLT_PW_GAP_LSB - HSL_QPOS_W) {1'b0}},
    pair_gap,
    pair_q_end_a,
    pair_in[HSL_PAIR_DIST_LSB+:HSL_DIST_W],
    pair_in[HSL_PAIR_REC_ADDR_LSB+:GA],
    pair_in[HSL_PAIR_FIRST_ROW_LSB+:HSL_ROW_ID_W],
    pair_in[HSL_PAIR_BUBBLE_BIT],
    pair_in[HSL_PAIR_TRUNC_BIT],
    pair_in[HSL_PAIR_PATHS_LSB+:HSL_PAIR_PATHS_W],
    pair_b,
    pair_a
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count     <= 16'd0;
      path_truncated <= 1'b0;
    end else if (start) begin
      pair_count     <= 16'd0;
      path_truncated <= 1'b0;
    end else if (pair_take) begin
      path_truncated <= path_truncated | pair_in[HSL_PAIR_TRUNC_BIT];
      if (!pair_full) begin
        pair_count <= pair_count + 16'd1;
      end
    end
  end

  // A pair that finds the lower half full is dropped and the tile ends
  // with IR_OVERFLOW.
  reg pair_overflow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_overflow_q <= 1'b0;
    end else if (start) begin
      pair_overflow_q <= 1'b0;
    end else if (pair_take && pair_full) begin
      pair_overflow_q <= 1'b1;
    end
  end

  wire               pair_out_valid;
  wire [WRITE_W-1:0] pair_out;
  // occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        1:0] pair_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  hsl_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(2)
  ) u_pair_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pair_take && !pair_full),
      .in_ready (pair_fifo_ready),
      .in_data  ({region_top - 16'd1 - pair_count, pair_word}),
      .out_valid(pair_out_valid),
      .out_ready(pair_gnt),
      .out_data (pair_out),
      .count    (pair_fill)
  );

  // EDIT PASS
  // The pass is formed from the queued word, away from the gap subtract,
  // and goes into bits that the word leaves zero.
  wire [         HSL_QPOS_W-1:0] out_gap;
  wire [HSL_FLT_GAP_CLASS_W-1:0] out_class;
  wire [     HSL_FLT_PASS_W-1:0] out_pass;
  wire                           out_multi;
  reg  [     HSL_FLT_PASSES-1:0] passes_q;

  assign out_gap = pair_out[HSL_FLT_PW_GAP_LSB+:HSL_QPOS_W];
  assign out_class = (out_gap >= HSL_FLT_GAP_CLASS_0) ? 2'd0 :
      (out_gap >= HSL_FLT_GAP_CLASS_1) ? 2'd1 : (out_gap >= HSL_FLT_GAP_CLASS_2) ? 2'd2 : 2'd3;
  assign out_pass = (out_class == 2'd0) ? 3'd0 :
      pair_out[HSL_FLT_PW_BUBBLE_BIT] ? {1'b0, out_class} : {1'b0, out_class} + 3'd3;
  assign out_multi = (pair_out[HSL_FLT_PW_PATHS_LSB+:HSL_PAIR_PATHS_W] > 6'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q <= {HSL_FLT_PASSES{1'b0}};
    end else if (start) begin
      passes_q <= {HSL_FLT_PASSES{1'b0}};
    end else if (pair_out_valid && pair_gnt && out_multi) begin
      passes_q[out_pass] <= 1'b1;
    end
  end

  assign pair_req = pair_out_valid;
  assign pair_addr = pair_out[HSL_DATA_W+:GA];
  assign pair_wdata = pair_out[0+:HSL_DATA_W] |
      ({{(HSL_DATA_W - HSL_FLT_PASS_W) {1'b0}}, out_pass} << HSL_FLT_PW_PASS_LSB);
  assign pairs_written = !pair_out_valid && !pair_in_valid && !gpf_flt_pair_valid;
  assign pair_passes = passes_q;
  assign map_valid = pair_out_valid && pair_gnt;
  assign map_entry = {out_multi, out_pass};

  // DONE
  reg done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start) begin
        active_q <= 1'b1;
      end else if (active_q && closed_q && !order_busy && (taken_q == anchors)) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end
    end
  end

  assign done = done_q;

  assign overflow = (chain_overflow_q || pair_overflow_q) && !start;

endmodule
