// Stand-in for hsl_ram_1p that keeps bit 0 of every word and leaves the other read bits free.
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

  reg [DEPTH-1:0] low_bits_q;
  reg             low_q;

  (* anyseq *) reg [WIDTH-1:0] free_data;

  always @(posedge clk) begin
    if (en && we) begin
      low_bits_q[addr] <= wdata[0];
    end
    if (en && !we) begin
      low_q <= low_bits_q[addr];
    end
  end

  assign rdata = {free_data[WIDTH-1:1], low_q};

endmodule
