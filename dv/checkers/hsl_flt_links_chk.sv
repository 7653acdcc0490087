// Assertions of the list walk and the sharing of the link and list RAMs.
module hsl_flt_links_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        idle,
    input logic        walk_write,
    input logic        step,
    input logic        chain_start,
    input logic [11:0] walk_pos,
    input logic [11:0] walk_anchor,
    input logic [12:0] written_q,
    input logic [12:0] tail_q,
    input logic [12:0] ahead_q,
    input logic        chain_push,
    input logic        chain_wr_en,
    input logic        chain_rd_en,
    input logic        list_rd_en,
    input logic        link_rd_en
);

  // Every link the walk reads was written in an earlier cycle.
  a_link_written :
  assert property (@(posedge clk) disable iff (!rst_n) walk_write |-> 13'(walk_anchor) < written_q);

  // A chain's anchors never lie above their list positions.
  a_anchor_below_pos :
  assert property (@(posedge clk) disable iff (!rst_n) walk_write |-> walk_anchor <= walk_pos);

  // ALIGN uses the RAMs only while the walk is idle.
  a_align_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_wr_en || chain_rd_en || list_rd_en || link_rd_en |-> idle && !chain_push);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 13'(tail_q - ahead_q) <= 13'd4096);

  // LONG CHAINS AND BACK-TO-BACK CHAINS
  int run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 0;
    else if (chain_start) run_q <= 1;
    else if (step) run_q <= run_q + 1;
  end

  c_chain_over_64 :
  cover property (@(posedge clk) disable iff (!rst_n) step && run_q == 64);

  c_chain_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) step && run_q == 4095);

  c_one_anchor_chains :
  cover property (@(posedge clk) disable iff (!rst_n) chain_start && $past(chain_start));

  c_queue_deep :
  cover property (@(posedge clk) disable iff (!rst_n) 13'(tail_q - ahead_q) > 13'd8);

endmodule

bind hsl_flt_links hsl_flt_links_chk u_hsl_flt_links_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .idle       (idle),
    .walk_write (walk_write),
    .step       (step),
    .chain_start(chain_start),
    .walk_pos   (walk_pos),
    .walk_anchor(walk_anchor),
    .written_q  (written_q),
    .tail_q     (tail_q),
    .ahead_q    (ahead_q),
    .chain_push (chain_push),
    .chain_wr_en(chain_wr_en),
    .chain_rd_en(chain_rd_en),
    .list_rd_en (list_rd_en),
    .link_rd_en (link_rd_en)
);
