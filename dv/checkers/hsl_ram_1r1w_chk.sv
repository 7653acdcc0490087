// Bound assertions for hsl_ram_1r1w.
module hsl_ram_1r1w_chk #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  // FIRST EDGE
  // The wrapper has no reset, and from a random start its drivers can still
  // hold unreset values at the first edge, so the checks begin at the second.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  a_rd_addr_range :
  assert property (@(posedge clk) started && rd_en |-> rd_addr < DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) started && wr_en |-> wr_addr < DEPTH);

  a_known_rd_addr :
  assert property (@(posedge clk) started && rd_en |-> !$isunknown(rd_addr));

  a_known_wr_addr :
  assert property (@(posedge clk) started && wr_en |-> !$isunknown(wr_addr));

  // The register file macros leave a read of the word being written
  // undefined, so the flop build forbids it as well.
  a_no_read_during_write :
  assert property (@(posedge clk) started && rd_en && wr_en |-> rd_addr != wr_addr);

endmodule

bind hsl_ram_1r1w hsl_ram_1r1w_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_hsl_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
