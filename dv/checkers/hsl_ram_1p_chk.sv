// Bound assertions for hsl_ram_1p.
module hsl_ram_1p_chk #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // FIRST EDGE
  // The wrapper has no reset, and from a random start its drivers can still
  // hold unreset values at the first edge, so the checks begin at the second.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  a_addr_range :
  assert property (@(posedge clk) started && en |-> addr < DEPTH);

  a_known_control :
  assert property (@(posedge clk) started && en |-> !$isunknown({we, addr}));

endmodule

bind hsl_ram_1p hsl_ram_1p_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_hsl_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
