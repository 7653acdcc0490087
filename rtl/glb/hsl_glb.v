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

  // Stages of a read between the grant and the port register.
  localparam integer SELECT_STAGES = HSL_GLB_RD_LAT - 1;

  // PORT DECODE
  wire [  BANK_W-1:0] port_bank[0:PORTS-1];
  wire [GLB_ROW_W-1:0] port_row [0:PORTS-1];

  // BANK VIEW
  wire [   PORTS-1:0] bank_req  [0:BANKS-1];
  wire [   PORTS-1:0] bank_grant[0:BANKS-1];
  wire [  DATA_W-1:0] bank_word [0:BANKS-1];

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

      wire                 grant_any;
      wire [      PORTS:0] we_pick;
      wire [GLB_ROW_W-1:0] row_pick     [0:PORTS];
      wire [   DATA_W-1:0] wdata_pick   [0:PORTS];

      reg                  bank_en_q;
      reg                  bank_we_q;
      reg  [GLB_ROW_W-1:0] bank_row_q;
      reg  [   DATA_W-1:0] bank_wdata_q;
      reg                  bank_read_q;
      wire [   DATA_W-1:0] bank_rdata;
      reg  [   DATA_W-1:0] bank_word_q;

      for (port = 0; port < PORTS; port = port + 1) begin : g_req
        assign bank_req[bank][port] = req[port] && (port_bank[port] == BANK_ID);
      end

      // Arbiters sit with the ports, so gnt stays within the request cycle.
      hsl_arb_age #(
          .N(PORTS)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (bank_req[bank]),
          .advance(grant_any),
          .grant  (bank_grant[bank])
      );

      assign grant_any = |bank_req[bank];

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

      // Granted request, registered for the trip to the bank
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_en_q   <= 1'b0;
          bank_read_q <= 1'b0;
        end else begin
          bank_en_q   <= grant_any;
          bank_read_q <= bank_en_q && !bank_we_q;
        end
      end

      always @(posedge clk) begin
        if (grant_any) begin
          bank_we_q    <= we_pick[PORTS];
          bank_row_q   <= row_pick[PORTS];
          bank_wdata_q <= wdata_pick[PORTS];
        end
      end

      hsl_ram_1p #(
          .WIDTH(DATA_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en_q),
          .we   (bank_we_q),
          .addr (bank_row_q),
          .wdata(bank_wdata_q),
          .rdata(bank_rdata)
      );

      // Read word, registered at the bank
      always @(posedge clk) begin
        if (bank_read_q) begin
          bank_word_q <= bank_rdata;
        end
      end

      assign bank_word[bank] = bank_word_q;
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
  // Each read carries its bank select down the same stages as the bank
  // pipeline, and the select picks the bank's registered word in the last one.
  reg [SELECT_STAGES*PORTS-1:0] read_q;
  reg [              PORTS-1:0] rvalid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q   <= {(SELECT_STAGES * PORTS) {1'b0}};
      rvalid_q <= {PORTS{1'b0}};
    end else begin
      read_q   <= {read_q[(SELECT_STAGES-1)*PORTS-1:0], gnt & ~we};
      rvalid_q <= read_q[(SELECT_STAGES-1)*PORTS+:PORTS];
    end
  end

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_return
      reg [SELECT_STAGES*BANK_W-1:0] select_q;
      reg [              DATA_W-1:0] rdata_q;

      always @(posedge clk) begin
        select_q <= {select_q[(SELECT_STAGES-1)*BANK_W-1:0], port_bank[port]};
      end

      always @(posedge clk) begin
        if (read_q[(SELECT_STAGES-1)*PORTS+port]) begin
          rdata_q <= bank_word[select_q[(SELECT_STAGES-1)*BANK_W+:BANK_W]];
        end
      end

      assign rdata[port*DATA_W+:DATA_W] = rdata_q;
    end
  endgenerate

  assign rvalid = rvalid_q;

endmodule
