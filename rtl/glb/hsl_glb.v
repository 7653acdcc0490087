// Global buffer of 32 single-port banks in four groups, shared by seven requesters.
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

  localparam integer PORTS = HSL_GLB_PORTS;
  localparam integer READ_PORTS = HSL_GLB_READ_PORTS;
  localparam integer WRITE_PORTS = HSL_GLB_WRITE_PORTS;
  localparam integer WE_PORTS = HSL_GLB_WE_PORTS;
  localparam integer BANKS = HSL_GLB_BANKS;
  localparam integer BANK_W = HSL_GLB_BANK_W;
  localparam integer GROUPS = HSL_GLB_GROUPS;
  localparam integer GROUP_W = HSL_GLB_GROUP_W;
  localparam integer ADDR_W = HSL_GLB_ADDR_W;
  localparam integer DATA_W = HSL_DATA_W;
  localparam [PORTS-1:0] READS = HSL_GLB_PORT_READS;
  localparam [PORTS-1:0] WRITES = HSL_GLB_PORT_WRITES;
  localparam [PORTS-1:0] ONE_PORT = 1;

  // Stages of a read between the grant and the port's read register
  localparam integer RETURN_STAGES = HSL_GLB_RD_LAT - 1;

  input wire clk;
  input wire rst_n;
  input wire [PORTS-1:0] req;
  input wire [WE_PORTS-1:0] we;
  input wire [PORTS*ADDR_W-1:0] addr;
  input wire [WRITE_PORTS*DATA_W-1:0] wdata;
  output wire [PORTS-1:0] gnt;
  output wire [READ_PORTS-1:0] rvalid;
  output wire [READ_PORTS*DATA_W-1:0] rdata;
  output wire glb_prf_conflict;

  // Place of a port among the ports of one direction
  function integer place;
    input [PORTS-1:0] mask;
    input integer port;
    integer lower;
    begin
      place = 0;
      for (lower = 0; lower < port; lower = lower + 1) begin
        place = place + mask[lower];
      end
    end
  endfunction

  genvar port;
  genvar bank;
  genvar group;

  // PORT DECODE
  wire [   BANK_W-1:0] port_bank [0:PORTS-1];
  wire [GLB_ROW_W-1:0] port_row  [0:PORTS-1];
  wire [    PORTS-1:0] port_write;

  // Bits above the build's range are not decoded. The checker flags them.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ADDR_W-1:0] port_addr [0:PORTS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port_decode
      assign port_addr[port] = addr[port*ADDR_W+:ADDR_W];
      assign port_bank[port] = port_addr[port][GLB_ROW_W+:BANK_W];
      assign port_row[port]  = port_addr[port][GLB_ROW_W-1:0];

      if (READS[port] && WRITES[port]) begin : g_both
        assign port_write[port] = we[place(READS & WRITES, port)];
      end else begin : g_one
        assign port_write[port] = WRITES[port];
      end
    end
  endgenerate

  // ARBITERS
  // The arbiters sit at the port side, so gnt stays within the request cycle.
  wire [PORTS-1:0] bank_req  [0:BANKS-1];
  wire [PORTS-1:0] bank_grant[0:BANKS-1];
  wire [BANKS-1:0] bank_shared;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = bank;

      wire grant_any;

      for (port = 0; port < PORTS; port = port + 1) begin : g_req
        assign bank_req[bank][port] = req[port] && (port_bank[port] == BANK_ID);
      end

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
      assign bank_shared[bank] = |(bank_req[bank] & (bank_req[bank] - ONE_PORT));
    end
  endgenerate

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_gnt
      wire [BANKS-1:0] granted_by;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_or
        assign granted_by[bank] = bank_grant[bank][port];
      end
      assign gnt[port] = |granted_by;
    end
  endgenerate

  // A bank with two or more requests leaves one of them without a grant, so
  // the flag is taken from the requests and stays off the arbiters' path.
  assign glb_prf_conflict = |bank_shared;

  // PORT REQUEST REGISTERS
  // One granted request per port leaves for the groups. The payload loads in
  // every cycle and only the valid bit follows the grant, so the grant does
  // not fan out to the enables of the write data.
  wire [              PORTS-1:0] send_valid;
  wire [              PORTS-1:0] send_write;
  wire [       PORTS*BANK_W-1:0] send_bank;
  wire [    PORTS*GLB_ROW_W-1:0] send_row;
  wire [WRITE_PORTS*DATA_W-1:0] send_wdata;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_send
      reg                 valid_q;
      reg                 write_q;
      reg [   BANK_W-1:0] bank_q;
      reg [GLB_ROW_W-1:0] row_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= gnt[port];
        end
      end

      always @(posedge clk) begin
        write_q <= port_write[port];
        bank_q  <= port_bank[port];
        row_q   <= port_row[port];
      end

      assign send_valid[port] = valid_q;
      assign send_write[port] = write_q;
      assign send_bank[port*BANK_W+:BANK_W] = bank_q;
      assign send_row[port*GLB_ROW_W+:GLB_ROW_W] = row_q;

      if (WRITES[port]) begin : g_data
        localparam integer SLOT = place(WRITES, port);

        reg [DATA_W-1:0] wdata_q;

        always @(posedge clk) begin
          wdata_q <= wdata[SLOT*DATA_W+:DATA_W];
        end

        assign send_wdata[SLOT*DATA_W+:DATA_W] = wdata_q;
      end
    end
  endgenerate

  // GROUPS
  wire [READ_PORTS*DATA_W-1:0] group_rdata[0:GROUPS-1];

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      hsl_glb_group #(
          .GLB_ROW_W(GLB_ROW_W),
          .GROUP    (group)
      ) u_group (
          .clk        (clk),
          .rst_n      (rst_n),
          .req_valid  (send_valid),
          .req_write  (send_write),
          .req_bank   (send_bank),
          .req_row    (send_row),
          .req_wdata  (send_wdata),
          .group_rdata(group_rdata[group])
      );
    end
  endgenerate

  // READ RETURN
  // Each read carries its group down the stages of the access, and the port
  // takes that group's word into its read register in the last one.
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_return
      if (READS[port]) begin : g_read
        localparam integer SLOT = place(READS, port);

        reg  [        RETURN_STAGES-1:0] pending_q;
        reg  [RETURN_STAGES*GROUP_W-1:0] from_q;
        reg                              rvalid_q;
        reg  [               DATA_W-1:0] rdata_q;
        wire [              GROUP_W-1:0] from;

        assign from = from_q[(RETURN_STAGES-1)*GROUP_W+:GROUP_W];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pending_q <= {RETURN_STAGES{1'b0}};
            rvalid_q  <= 1'b0;
          end else begin
            pending_q <= {pending_q[RETURN_STAGES-2:0], gnt[port] && !port_write[port]};
            rvalid_q  <= pending_q[RETURN_STAGES-1];
          end
        end

        always @(posedge clk) begin
          from_q <= {from_q[(RETURN_STAGES-1)*GROUP_W-1:0], port_bank[port][BANK_W-1-:GROUP_W]};
        end

        always @(posedge clk) begin
          if (pending_q[RETURN_STAGES-1]) begin
            rdata_q <= group_rdata[from][SLOT*DATA_W+:DATA_W];
          end
        end

        assign rvalid[SLOT] = rvalid_q;
        assign rdata[SLOT*DATA_W+:DATA_W] = rdata_q;
      end
    end
  endgenerate

endmodule
