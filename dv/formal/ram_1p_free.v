// Stand-in for hsl_ram_1p whose read data is free, for proofs that need no data.
module hsl_ram_1p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  (* anyseq *) reg [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
