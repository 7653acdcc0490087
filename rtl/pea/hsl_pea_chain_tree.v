// Pipelined maximum over the far window candidates, the nearer candidate winning a tie.
module hsl_pea_chain_tree #(
    parameter integer LEAVES = 32,
    parameter integer LEVELS = 5,   // at least log2(LEAVES)
    parameter integer TAG_W  = 8
) (
    clk,
    rst_n,
    advance,
    leaf_valid,
    leaf_score,
    best_valid,
    best_score,
    best_tag
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire [LEAVES-1:0] leaf_valid;
  input wire [LEAVES*HSL_SCORE_W-1:0] leaf_score;
  output wire best_valid;
  output wire [HSL_SCORE_W-1:0] best_score;
  output wire [TAG_W-1:0] best_tag;

  // Nodes are numbered as a heap: node 1 is the root, the children of node n
  // are 2n and 2n + 1, and leaf l is node 2^LEVELS + l.
  localparam integer NODES = 1 << LEVELS;

  // Heap slot 0 is not a node.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      2*NODES-1:0] node_valid;
  wire [   2*NODES*24-1:0] node_score;
  wire [2*NODES*TAG_W-1:0] node_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar node;

  // LEAVES
  generate
    for (node = NODES; node < 2 * NODES; node = node + 1) begin : g_leaf
      localparam integer LEAF = node - NODES;
      localparam [TAG_W-1:0] TAG = LEAF[TAG_W-1:0];
      if (LEAF < LEAVES) begin : g_used
        assign node_valid[node] = leaf_valid[LEAF];
        assign node_score[node*24+:24] = leaf_score[LEAF*24+:24];
      end else begin : g_pad
        assign node_valid[node] = 1'b0;
        assign node_score[node*24+:24] = 24'd0;
      end
      assign node_tag[node*TAG_W+:TAG_W] = TAG;
    end
  endgenerate

  // INNER NODES
  generate
    for (node = 1; node < NODES; node = node + 1) begin : g_node
      wire left_valid;
      wire right_valid;
      wire take_left;
      reg valid_q;
      reg [23:0] score_q;
      reg [TAG_W-1:0] tag_q;

      assign left_valid = node_valid[2*node];
      assign right_valid = node_valid[2*node+1];
      assign take_left   = left_valid && (!right_valid ||
          (node_score[2*node*24+:24] >= node_score[(2*node+1)*24+:24]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else if (advance) begin
          valid_q <= left_valid || right_valid;
        end
      end

      always @(posedge clk) begin
        if (advance) begin
          score_q <= take_left ? node_score[2*node*24+:24] : node_score[(2*node+1)*24+:24];
          tag_q   <= take_left ? node_tag[2*node*TAG_W+:TAG_W] : node_tag[(2*node+1)*TAG_W+:TAG_W];
        end
      end

      assign node_valid[node] = valid_q;
      assign node_score[node*24+:24] = score_q;
      assign node_tag[node*TAG_W+:TAG_W] = tag_q;
    end
  endgenerate

  assign node_valid[0] = 1'b0;
  assign node_score[23:0] = 24'd0;
  assign node_tag[TAG_W-1:0] = {TAG_W{1'b0}};

  assign best_valid = node_valid[1];
  assign best_score = node_score[47:24];
  assign best_tag = node_tag[2*TAG_W-1:TAG_W];

endmodule
