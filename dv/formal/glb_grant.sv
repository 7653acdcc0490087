// Proof harness for hsl_glb: one grant per bank per cycle.
module glb_grant #(
    parameter integer GLB_ROW_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire [      6:0] req,
    input wire [      6:0] we,
    input wire [ 7*16-1:0] addr,
    input wire [7*256-1:0] wdata
);

  localparam integer PORTS = 7;

  wire [      6:0] gnt;
  wire [      6:0] rvalid;
  wire [7*256-1:0] rdata;
  wire             conflict;

  hsl_glb #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req             (req),
      .we              (we),
      .addr            (addr),
      .wdata           (wdata),
      .gnt             (gnt),
      .rvalid          (rvalid),
      .rdata           (rdata),
      .glb_prf_conflict(conflict)
  );

  // RESET ONCE
  reg started_q = 1'b0;
  reg live_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    live_q    <= started_q;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  function [4:0] bank_of;
    input [7*16-1:0] addresses;
    input integer port;
    begin
      bank_of = addresses[port*16+GLB_ROW_W+:5];
    end
  endfunction

  integer p;
  integer q;

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      assert ((gnt & ~req) == 7'd0);
      assert (conflict == |(req & ~gnt));
      for (p = 0; p < PORTS; p = p + 1) begin
        for (q = p + 1; q < PORTS; q = q + 1) begin
          assert (!(gnt[p] && gnt[q]) || (bank_of(addr, p) != bank_of(addr, q)));
        end
      end
    end
  end

endmodule
