// Proof harness for hsl_glb: grants and the fixed read latency.
module glb_grant #(
    parameter integer GLB_ROW_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire [      6:0] req,
    input wire [      1:0] we,
    input wire [ 7*16-1:0] addr,
    input wire [3*256-1:0] wdata
);

  localparam integer PORTS = 7;
  localparam integer SPEC_RD_LAT = 5;
  localparam [6:0] READS = 7'b1111110;
  localparam [6:0] WRITES = 7'b1001001;

  wire [      6:0] gnt;
  wire [      5:0] rvalid;
  wire [6*256-1:0] rdata;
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

  function integer place;
    input [6:0] mask;
    input integer port;
    integer q;
    begin
      place = 0;
      for (q = 0; q < port; q = q + 1) place = place + mask[q];
    end
  endfunction

  // PORT VIEW
  reg [PORTS-1:0] writes;
  integer p;
  integer q;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      writes[p] = WRITES[p] && (!READS[p] || we[place(READS & WRITES, p)]);
    end
  end

  // READS IN FLIGHT
  reg [5:0] due_q[0:SPEC_RD_LAT-1];
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SPEC_RD_LAT; s = s + 1) begin
        due_q[s] <= 6'd0;
      end
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (READS[p]) begin
          due_q[0][place(READS, p)] <= gnt[p] && !writes[p];
        end
      end
      for (s = 1; s < SPEC_RD_LAT; s = s + 1) begin
        due_q[s] <= due_q[s-1];
      end
    end
  end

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
      assert (rvalid == due_q[SPEC_RD_LAT-1]);
    end
  end

endmodule
