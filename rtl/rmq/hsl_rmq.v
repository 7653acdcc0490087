// Range maxima of the three bound keys over the last 1,024 anchors of a tile.
module hsl_rmq #(
    parameter integer WINDOW = 192
) (
    clk,
    rst_n,
    clear,
    upd_valid,
    upd_index,
    upd_key,
    qry_valid,
    qry_index,
    qry_first,
    res_valid,
    res_found,
    res_key
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_rkey_max.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire upd_valid;
  input wire [HSL_ANCHOR_IDX_W-1:0] upd_index;
  input wire [HSL_RKEY_W-1:0] upd_key;
  input wire qry_valid;
  input wire [HSL_ANCHOR_IDX_W-1:0] qry_index;
  input wire [HSL_ANCHOR_IDX_W-1:0] qry_first;
  output wire res_valid;
  output wire res_found;
  output wire [HSL_RKEY_W-1:0] res_key;

  // Query in cycle q, result in cycle q + HSL_RMQ_LATENCY. An update seen in
  // cycle u is visible to every query seen in cycle u + 1 or later.

  localparam integer IDX_W = HSL_ANCHOR_IDX_W;
  localparam integer KEY_W = HSL_RKEY_W;
  localparam integer DEPTH = HSL_RMQ_DEPTH;
  localparam integer POS_W = 10;
  localparam integer LEVELS = POS_W;  // levels 0 (leaves) to 9, the root is never read
  localparam integer RAM_LEVELS = 5;  // levels 0 to 4 sit in RAMs, the rest in flops
  localparam integer SPAN_W = POS_W + 1;
  localparam [IDX_W:0] WINDOW_SPAN = WINDOW[IDX_W:0];
  localparam [IDX_W:0] RING = DEPTH[IDX_W:0];

  genvar level;


  // Only the ring position of an update is used, because updates arrive in
  // index order.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:POS_W] unused_round = upd_index[IDX_W-1:POS_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // UPDATE PIPELINE
  // Updates arrive in index order from 0 after a clear, so the left sibling of
  // every node on the update path is the last node completed on its level.
  // That node is kept in hold_q and no tree level is read on update.
  reg                  upd_valid_q                             [0:LEVELS-1];
  reg  [    POS_W-1:0] upd_pos_q                               [0:LEVELS-1];
  reg  [    KEY_W-1:0] upd_key_q                               [0:LEVELS-1];
  reg  [    KEY_W-1:0] hold_q                                  [0:LEVELS-2];

  // Copies of the key for the write ports of the two RAMs of a level. Each
  // RAM spans several macros, and the key register also drives the maximum
  // of the next level, so one register would carry every macro pin. The
  // copies load on other enables than the key register, because synthesis
  // joins registers that load the same value. The left copy loads every
  // cycle and the right one only when the update is not cleared. Both hold
  // the key whenever the level writes.
  reg  [    KEY_W-1:0] wr_left_key_q                           [0:RAM_LEVELS-1];
  reg  [    KEY_W-1:0] wr_right_key_q                          [0:RAM_LEVELS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q[0] <= 1'b0;
    end else begin
      upd_valid_q[0] <= upd_valid && !clear;
    end
  end

  always @(posedge clk) begin
    if (upd_valid) begin
      upd_pos_q[0] <= upd_index[POS_W-1:0];
      upd_key_q[0] <= upd_key;
    end
    wr_left_key_q[0] <= upd_key;
    if (upd_valid && !clear) begin
      wr_right_key_q[0] <= upd_key;
    end
  end

  generate
    for (level = 0; level < LEVELS - 1; level = level + 1) begin : g_upd
      localparam [POS_W-1:0] LOW_MASK = (1 << level) - 1;

      wire [KEY_W-1:0] parent_key;
      wire             node_done;

      assign parent_key = upd_pos_q[level][level] ? rkey_max(
          upd_key_q[level], hold_q[level]
      ) : upd_key_q[level];
      assign node_done = ((upd_pos_q[level] & LOW_MASK) == LOW_MASK);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          upd_valid_q[level+1] <= 1'b0;
        end else begin
          upd_valid_q[level+1] <= upd_valid_q[level] && !clear;
        end
      end

      always @(posedge clk) begin
        if (upd_valid_q[level]) begin
          upd_pos_q[level+1] <= upd_pos_q[level];
          upd_key_q[level+1] <= parent_key;
          if (node_done) begin
            hold_q[level] <= upd_key_q[level];
          end
        end
      end

      if (level + 1 < RAM_LEVELS) begin : g_write_copy
        always @(posedge clk) begin
          wr_left_key_q[level+1] <= parent_key;
          if (upd_valid_q[level] && !clear) begin
            wr_right_key_q[level+1] <= parent_key;
          end
        end
      end
    end
  endgenerate

  // QUERY FRONT END
  // The range [lo, hi] maps to leaf positions [l, r) on a ring that is
  // unrolled once, so a range that wraps past leaf 1023 needs no split.
  wire [   IDX_W:0] qry_hi_next;  // hi + 1, may be negative
  wire [   IDX_W:0] qry_ring_back;
  wire [ IDX_W-1:0] qry_lo;
  wire              qry_nonempty;
  wire [SPAN_W-1:0] qry_lo_base;
  wire [SPAN_W-1:0] qry_right;

  assign qry_hi_next = {1'b0, qry_index} - WINDOW_SPAN;
  assign qry_ring_back = {1'b0, qry_index} - RING;
  assign qry_lo = (!qry_ring_back[IDX_W] && (qry_ring_back[IDX_W-1:0] > qry_first)) ?
      qry_ring_back[IDX_W-1:0] : qry_first;
  assign qry_nonempty = !qry_hi_next[IDX_W] && (qry_hi_next[IDX_W-1:0] > qry_lo);
  assign qry_lo_base = {qry_lo[POS_W], {POS_W{1'b0}}};
  assign qry_right = qry_hi_next[SPAN_W-1:0] - qry_lo_base;

  // LEVEL WALK
  reg              qry_valid_q [  0:LEVELS];
  reg              qry_active_q[0:LEVELS-1];
  reg [SPAN_W-1:0] qry_left_q  [0:LEVELS-1];
  reg [SPAN_W-1:0] qry_right_q [0:LEVELS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qry_valid_q[0] <= 1'b0;
    end else begin
      qry_valid_q[0] <= qry_valid && !clear;
    end
  end

  always @(posedge clk) begin
    if (qry_valid) begin
      qry_active_q[0] <= qry_nonempty;
      qry_left_q[0]   <= {1'b0, qry_lo[POS_W-1:0]};
      qry_right_q[0]  <= qry_right;
    end
  end

  // Accumulators of the left and right boundary walks, one level behind the
  // reads. Left reads move toward higher indices, right reads toward lower.
  reg             acc_left_valid_q [  1:LEVELS];
  reg [KEY_W-1:0] acc_left_q       [  1:LEVELS];
  reg             acc_right_valid_q[  1:LEVELS];
  reg [KEY_W-1:0] acc_right_q      [  1:LEVELS];
  reg             read_left_q      [0:LEVELS-1];
  reg             read_right_q     [0:LEVELS-1];
  reg             qry_done_valid_q;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = DEPTH >> level;
      localparam integer NODE_W = POS_W - level;
      localparam [NODE_W-1:0] EVEN_MASK = ~1;

      wire              in_range;
      wire              read_left;
      wire              read_right;
      wire [NODE_W-1:0] left_node;
      wire [NODE_W-1:0] right_node;
      wire [NODE_W-1:0] write_node;
      wire [ KEY_W-1:0] left_key;
      wire [ KEY_W-1:0] right_key;

      assign in_range   = qry_valid_q[level] && qry_active_q[level] &&
          (qry_left_q[level] < qry_right_q[level]);
      assign read_left = in_range && qry_left_q[level][0];
      assign read_right = in_range && qry_right_q[level][0];
      assign left_node = qry_left_q[level][NODE_W-1:0];
      assign right_node = qry_right_q[level][NODE_W-1:0] & EVEN_MASK;
      assign write_node = upd_pos_q[level][POS_W-1:level];

      // STORAGE
      if (level < RAM_LEVELS) begin : g_ram
        // Two copies so that both boundary walks read in the same cycle.
        hsl_ram_1r1w #(
            .WIDTH(KEY_W),
            .DEPTH(NODES)
        ) u_left (
            .clk    (clk),
            .rd_en  (read_left),
            .rd_addr(left_node),
            .rd_data(left_key),
            .wr_en  (upd_valid_q[level]),
            .wr_addr(write_node),
            .wr_data(wr_left_key_q[level])
        );

        hsl_ram_1r1w #(
            .WIDTH(KEY_W),
            .DEPTH(NODES)
        ) u_right (
            .clk    (clk),
            .rd_en  (read_right),
            .rd_addr(right_node),
            .rd_data(right_key),
            .wr_en  (upd_valid_q[level]),
            .wr_addr(write_node),
            .wr_data(wr_right_key_q[level])
        );
      end else begin : g_flops
        reg [KEY_W-1:0] node_q      [0:NODES-1];
        reg [KEY_W-1:0] left_key_q;
        reg [KEY_W-1:0] right_key_q;

        always @(posedge clk) begin
          if (upd_valid_q[level]) begin
            node_q[write_node] <= upd_key_q[level];
          end
          if (read_left) begin
            left_key_q <= node_q[left_node];
          end
          if (read_right) begin
            right_key_q <= node_q[right_node];
          end
        end

        assign left_key  = left_key_q;
        assign right_key = right_key_q;
      end

      // WALK REGISTERS
      if (level < LEVELS - 1) begin : g_walk
        always @(posedge clk) begin
          qry_active_q[level+1] <= qry_active_q[level];
          qry_left_q[level+1]   <= (qry_left_q[level] + {{(SPAN_W - 1) {1'b0}}, qry_left_q[level][0]}) >> 1;
          qry_right_q[level+1] <= qry_right_q[level] >> 1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qry_valid_q[level+1] <= 1'b0;
        end else begin
          qry_valid_q[level+1] <= qry_valid_q[level] && !clear;
        end
      end

      // ACCUMULATE
      wire             prior_left_valid;
      wire             prior_right_valid;
      wire [KEY_W-1:0] prior_left;
      wire [KEY_W-1:0] prior_right;

      if (level == 0) begin : g_first
        assign prior_left_valid  = 1'b0;
        assign prior_right_valid = 1'b0;
        assign prior_left        = {KEY_W{1'b0}};
        assign prior_right       = {KEY_W{1'b0}};
      end else begin : g_next
        assign prior_left_valid  = acc_left_valid_q[level];
        assign prior_right_valid = acc_right_valid_q[level];
        assign prior_left        = acc_left_q[level];
        assign prior_right       = acc_right_q[level];
      end


      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_left_q[level]         <= 1'b0;
          read_right_q[level]        <= 1'b0;
          acc_left_valid_q[level+1]  <= 1'b0;
          acc_right_valid_q[level+1] <= 1'b0;
        end else begin
          read_left_q[level]         <= read_left;
          read_right_q[level]        <= read_right;
          acc_left_valid_q[level+1]  <= prior_left_valid || read_left_q[level];
          acc_right_valid_q[level+1] <= prior_right_valid || read_right_q[level];
        end
      end

      always @(posedge clk) begin
        if (!read_left_q[level]) acc_left_q[level+1] <= prior_left;
        else if (!prior_left_valid) acc_left_q[level+1] <= left_key;
        else acc_left_q[level+1] <= rkey_max(left_key, prior_left);
        if (!read_right_q[level]) acc_right_q[level+1] <= prior_right;
        else if (!prior_right_valid) acc_right_q[level+1] <= right_key;
        else acc_right_q[level+1] <= rkey_max(right_key, prior_right);
      end
    end
  endgenerate

  // MERGE
  reg              merge_valid_q;
  reg              merge_found_q;
  reg  [KEY_W-1:0] merge_key_q;
  reg              out_valid_q;
  reg              out_found_q;
  reg  [KEY_W-1:0] out_key_q;
  wire [KEY_W-1:0] merge_key;

  assign merge_key = !acc_right_valid_q[LEVELS] ? acc_left_q[LEVELS] :
      (!acc_left_valid_q[LEVELS] ? acc_right_q[LEVELS] :
      rkey_max(
      acc_left_q[LEVELS], acc_right_q[LEVELS]
  ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qry_done_valid_q <= 1'b0;
      merge_valid_q    <= 1'b0;
      merge_found_q    <= 1'b0;
      out_valid_q      <= 1'b0;
      out_found_q      <= 1'b0;
    end else begin
      qry_done_valid_q <= qry_valid_q[LEVELS] && !clear;
      merge_valid_q    <= qry_done_valid_q && !clear;
      merge_found_q    <= acc_left_valid_q[LEVELS] || acc_right_valid_q[LEVELS];
      out_valid_q      <= merge_valid_q && !clear;
      out_found_q      <= merge_found_q;
    end
  end

  // The second register keeps the answer at HSL_RMQ_LATENCY.
  always @(posedge clk) begin
    merge_key_q <= merge_key;
    out_key_q   <= merge_key_q;
  end

  assign res_valid = out_valid_q;
  assign res_found = out_found_q;
  assign res_key   = out_key_q;

endmodule
