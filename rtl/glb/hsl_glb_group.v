// One group of eight global buffer banks with its request selects and read-return muxes.
module hsl_glb_group #(
    parameter integer GLB_ROW_W = 10,
    parameter integer GROUP     = 0
) (
    clk,
    rst_n,
    req_valid,
    req_write,
    req_bank,
    req_row,
    req_wdata,
    group_rdata
);

  `include "hsl_defs.vh"

  localparam integer PORTS = HSL_GLB_PORTS;
  localparam integer READ_PORTS = HSL_GLB_READ_PORTS;
  localparam integer WRITE_PORTS = HSL_GLB_WRITE_PORTS;
  localparam integer BANKS = HSL_GLB_GROUP_BANKS;
  localparam integer BANK_W = HSL_GLB_GROUP_BANK_W;
  localparam integer DATA_W = HSL_DATA_W;
  localparam integer DEPTH = 1 << GLB_ROW_W;
  localparam [PORTS-1:0] READS = HSL_GLB_PORT_READS;
  localparam [PORTS-1:0] WRITES = HSL_GLB_PORT_WRITES;
  localparam [HSL_GLB_GROUP_W-1:0] GROUP_ID = GROUP[HSL_GLB_GROUP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [PORTS-1:0] req_valid;
  input wire [PORTS-1:0] req_write;
  input wire [PORTS*HSL_GLB_BANK_W-1:0] req_bank;
  input wire [PORTS*GLB_ROW_W-1:0] req_row;
  input wire [WRITE_PORTS*DATA_W-1:0] req_wdata;
  output wire [READ_PORTS*DATA_W-1:0] group_rdata;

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

  // Port that holds a place among the ports of one direction
  function integer port_at;
    input [PORTS-1:0] mask;
    input integer slot;
    integer candidate;
    begin
      port_at = 0;
      for (candidate = PORTS - 1; candidate >= 0; candidate = candidate - 1) begin
        if (mask[candidate] && (place(mask, candidate) == slot)) begin
          port_at = candidate;
        end
      end
    end
  endfunction

  genvar port;
  genvar slot;
  genvar bank;

  // GROUP INPUT
  // Every port's request reaches every group, and only the group that holds
  // its bank registers it. The load enables differ between groups, which also
  // keeps synthesis from merging the four groups' registers into one.
  wire [    PORTS-1:0] here;
  wire [    PORTS-1:0] in_valid;
  wire [    PORTS-1:0] in_write;
  wire [   BANK_W-1:0] in_bank   [0:PORTS-1];
  wire [GLB_ROW_W-1:0] in_row    [0:PORTS-1];
  wire [   DATA_W-1:0] in_wdata  [0:WRITE_PORTS-1];

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_input
      wire [HSL_GLB_BANK_W-1:0] bank_field;
      reg                       valid_q;
      reg                       write_q;
      reg  [        BANK_W-1:0] bank_q;
      reg  [     GLB_ROW_W-1:0] row_q;

      assign bank_field = req_bank[port*HSL_GLB_BANK_W+:HSL_GLB_BANK_W];
      assign here[port] = req_valid[port] &&
          (bank_field[HSL_GLB_BANK_W-1-:HSL_GLB_GROUP_W] == GROUP_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= here[port];
        end
      end

      always @(posedge clk) begin
        if (here[port]) begin
          write_q <= req_write[port];
          bank_q  <= bank_field[BANK_W-1:0];
          row_q   <= req_row[port*GLB_ROW_W+:GLB_ROW_W];
        end
      end

      assign in_valid[port] = valid_q;
      assign in_write[port] = write_q;
      assign in_bank[port]  = bank_q;
      assign in_row[port]   = row_q;
    end

    for (slot = 0; slot < WRITE_PORTS; slot = slot + 1) begin : g_input_data
      localparam integer PORT = port_at(WRITES, slot);

      reg [DATA_W-1:0] wdata_q;

      always @(posedge clk) begin
        if (here[PORT]) begin
          wdata_q <= req_wdata[slot*DATA_W+:DATA_W];
        end
      end

      assign in_wdata[slot] = wdata_q;
    end
  endgenerate

  // BANKS
  // The bank arbiters grant one port per bank and cycle, so at most one
  // registered request selects a bank and each select is an AND-OR.
  wire [DATA_W-1:0] bank_rdata[0:BANKS-1];

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = bank;

      wire [    PORTS-1:0] pick;
      wire [      PORTS:0] we_pick;
      wire [GLB_ROW_W-1:0] row_pick  [0:PORTS];
      wire [   DATA_W-1:0] wdata_pick[0:PORTS];

      assign we_pick[0]    = 1'b0;
      assign row_pick[0]   = {GLB_ROW_W{1'b0}};
      assign wdata_pick[0] = {DATA_W{1'b0}};

      for (port = 0; port < PORTS; port = port + 1) begin : g_pick
        assign pick[port] = in_valid[port] && (in_bank[port] == BANK_ID);
        assign we_pick[port+1] = we_pick[port] | (pick[port] & in_write[port]);
        assign row_pick[port+1] = row_pick[port] | ({GLB_ROW_W{pick[port]}} & in_row[port]);

        if (WRITES[port]) begin : g_data
          assign wdata_pick[port+1] = wdata_pick[port] |
              ({DATA_W{pick[port]}} & in_wdata[place(WRITES, port)]);
        end else begin : g_no_data
          assign wdata_pick[port+1] = wdata_pick[port];
        end
      end

      hsl_ram_1p #(
          .WIDTH(DATA_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (|pick),
          .we   (we_pick[PORTS]),
          .addr (row_pick[PORTS]),
          .wdata(wdata_pick[PORTS]),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // READ RETURN
  // Each read port takes the word of its bank in the cycle after the access
  // and registers it at the group's edge. The port side knows which cycles
  // carry a read, so the register loads in every cycle.
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_return
      if (READS[port]) begin : g_read
        localparam integer SLOT = place(READS, port);

        reg [BANK_W-1:0] ret_bank_q;
        reg [DATA_W-1:0] ret_word_q;

        always @(posedge clk) begin
          ret_bank_q <= in_bank[port];
        end

        always @(posedge clk) begin
          ret_word_q <= bank_rdata[ret_bank_q];
        end

        assign group_rdata[SLOT*DATA_W+:DATA_W] = ret_word_q;
      end
    end
  endgenerate

endmodule
