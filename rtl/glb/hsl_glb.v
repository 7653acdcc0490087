// Global buffer of 32 single-port banks shared by seven requesters.
module hsl_glb #(
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    req,
    we,
    addr,
    wdata,
    gnt,
    rvalid,
    rdata,
    glb_prf_conflict
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [HSL_GLB_PORTS-1:0] req;
  input wire [HSL_GLB_PORTS-1:0] we;
  input wire [HSL_GLB_PORTS*HSL_GLB_ADDR_W-1:0] addr;
  input wire [HSL_GLB_PORTS*HSL_DATA_W-1:0] wdata;
  output wire [HSL_GLB_PORTS-1:0] gnt;
  output wire [HSL_GLB_PORTS-1:0] rvalid;
  output wire [HSL_GLB_PORTS*HSL_DATA_W-1:0] rdata;
  output wire glb_prf_conflict;

  localparam integer PORTS = HSL_GLB_PORTS;
  localparam integer BANKS = HSL_GLB_BANKS;
  localparam integer BANK_W = HSL_GLB_BANK_W;
  localparam integer ADDR_W = HSL_GLB_ADDR_W;
  localparam integer DATA_W = HSL_DATA_W;
  localparam integer DEPTH = 1 << GLB_ROW_W;

  // PORT DECODE
  wire [  BANK_W-1:0] port_bank[0:PORTS-1];
  wire [GLB_ROW_W-1:0] port_row [0:PORTS-1];

  // BANK VIEW
  wire [   PORTS-1:0] bank_req  [0:BANKS-1];
  wire [   PORTS-1:0] bank_grant[0:BANKS-1];
  wire [  DATA_W-1:0] bank_rdata[0:BANKS-1];

  // Bits above the build's range are not decoded. The checker flags them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  ADDR_W-1:0] port_addr [0:PORTS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar port;
  genvar bank;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port_decode
      assign port_addr[port] = addr[port*ADDR_W+:ADDR_W];
      assign port_bank[port] = port_addr[port][GLB_ROW_W+:BANK_W];
      assign port_row[port]  = port_addr[port][GLB_ROW_W-1:0];
    end
  endgenerate

  // BANKS
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = bank;

      wire                 bank_en;
      wire                 bank_we;
      wire [GLB_ROW_W-1:0] bank_row;
      wire [   DATA_W-1:0] bank_wdata;
      wire [      PORTS:0] we_pick;
      wire [GLB_ROW_W-1:0] row_pick   [0:PORTS];
      wire [   DATA_W-1:0] wdata_pick [0:PORTS];

      for (port = 0; port < PORTS; port = port + 1) begin : g_req
        assign bank_req[bank][port] = req[port] && (port_bank[port] == BANK_ID);
      end

      hsl_arb_age #(
          .N(PORTS)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (bank_req[bank]),
          .advance(bank_en),
          .grant  (bank_grant[bank])
      );

      // Grant is one-hot, so the winner's payload is an AND-OR.
      assign we_pick[0]    = 1'b0;
      assign row_pick[0]   = {GLB_ROW_W{1'b0}};
      assign wdata_pick[0] = {DATA_W{1'b0}};

      for (port = 0; port < PORTS; port = port + 1) begin : g_pick
        assign we_pick[port+1] = we_pick[port] | (bank_grant[bank][port] & we[port]);
        assign row_pick[port+1] = row_pick[port] | ({GLB_ROW_W{bank_grant[bank][port]}} & port_row[port]);
        assign wdata_pick[port+1] = wdata_pick[port] |
            ({DATA_W{bank_grant[bank][port]}} & wdata[port*DATA_W+:DATA_W]);
      end

      assign bank_en    = |bank_req[bank];
      assign bank_we    = we_pick[PORTS];
      assign bank_row   = row_pick[PORTS];
      assign bank_wdata = wdata_pick[PORTS];

      hsl_ram_1p #(
          .WIDTH(DATA_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_row),
          .wdata(bank_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // GRANTS
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_gnt
      wire [BANKS-1:0] granted_by;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_or
        assign granted_by[bank] = bank_grant[bank][port];
      end
      assign gnt[port] = |granted_by;
    end
  endgenerate

  assign glb_prf_conflict = |(req & ~gnt);

  // READ RETURN
  reg [ PORTS-1:0] rvalid_q;
  reg [BANK_W-1:0] rbank_q  [0:PORTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= {PORTS{1'b0}};
    end else begin
      rvalid_q <= gnt & ~we;
    end
  end

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_return
      always @(posedge clk) begin
        if (gnt[port] && !we[port]) begin
          rbank_q[port] <= port_bank[port];
        end
      end

      assign rdata[port*DATA_W+:DATA_W] = bank_rdata[rbank_q[port]];
    end
  endgenerate

  assign rvalid = rvalid_q;

endmodule
