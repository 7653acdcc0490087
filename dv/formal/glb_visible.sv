// Proof harness for hsl_glb: every read returns the word as it stood at its grant.
module glb_visible #(
    parameter integer GLB_ROW_W = 1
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
  localparam integer WORDS = 32 << GLB_ROW_W;
  localparam integer WORD_W = 5 + GLB_ROW_W;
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
  reg [PORTS-1:0] wbit;
  reg [WORD_W-1:0] word[0:PORTS-1];
  integer p;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      word[p] = addr[p*16+:WORD_W];
      writes[p] = WRITES[p] && (!READS[p] || we[place(READS & WRITES, p)]);
      wbit[p] = WRITES[p] ? wdata[place(WRITES, p)*256] : 1'b0;
    end
  end

  // SHADOW OF BIT 0
  // Written at each write grant and read at each read grant, as the buffer's
  // contents stood at the grant.
  reg [WORDS-1:0] shadow_q;
  reg [WORDS-1:0] known_q;
  reg [5:0] due_q[0:SPEC_RD_LAT-1];
  reg [5:0] due_known_q[0:SPEC_RD_LAT-1];
  reg [5:0] due_bit_q[0:SPEC_RD_LAT-1];
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      known_q <= {WORDS{1'b0}};
      for (s = 0; s < SPEC_RD_LAT; s = s + 1) begin
        due_q[s] <= 6'd0;
      end
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (READS[p]) begin
          due_q[0][place(READS, p)]       <= gnt[p] && !writes[p];
          due_known_q[0][place(READS, p)] <= known_q[word[p]];
          due_bit_q[0][place(READS, p)]   <= shadow_q[word[p]];
        end
        if (gnt[p] && writes[p]) begin
          shadow_q[word[p]] <= wbit[p];
          known_q[word[p]]  <= 1'b1;
        end
      end
      for (s = 1; s < SPEC_RD_LAT; s = s + 1) begin
        due_q[s]       <= due_q[s-1];
        due_known_q[s] <= due_known_q[s-1];
        due_bit_q[s]   <= due_bit_q[s-1];
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      for (p = 0; p < 6; p = p + 1) begin
        assert (!(rvalid[p] && due_known_q[SPEC_RD_LAT-1][p]) ||
                (rdata[p*256] == due_bit_q[SPEC_RD_LAT-1][p]));
      end
    end
  end

endmodule
