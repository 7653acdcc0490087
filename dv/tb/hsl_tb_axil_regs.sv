// Small register slave that stands in for the block when the host driver is tested alone.
module hsl_tb_axil_regs (
    hsl_axil_if axil,
    input logic completion  // sets IRQ_STATUS.COMPLETION
);

  logic [31:0] regs       [64];
  logic [31:0] irq_status;
  logic        aw_held;
  logic [11:0] aw_address;
  logic        w_held;
  logic [31:0] w_data;
  logic [ 3:0] w_strobes;

  function automatic logic [31:0] read_value(logic [11:0] address);
    if (address == 12'h000) return 32'h4853_4C01;
    if (address == 12'h010) return irq_status;
    if (address >= 12'h100) return 32'd0;
    return regs[address[7:2]];
  endfunction

  always_ff @(posedge axil.clk or negedge axil.rst_n) begin
    if (!axil.rst_n) begin
      axil.awready <= 1'b0;
      axil.wready  <= 1'b0;
      axil.bvalid  <= 1'b0;
      axil.bresp   <= 2'b00;
      axil.arready <= 1'b0;
      axil.rvalid  <= 1'b0;
      axil.rdata   <= '0;
      axil.rresp   <= 2'b00;
      axil.irq     <= 1'b0;
      aw_held      <= 1'b0;
      w_held       <= 1'b0;
      irq_status   <= '0;
      for (int n = 0; n < 64; n++) regs[n] <= '0;
    end else begin
      // WRITES
      if (axil.awvalid && axil.awready) begin
        aw_held    <= 1'b1;
        aw_address <= axil.awaddr;
      end
      if (axil.wvalid && axil.wready) begin
        w_held    <= 1'b1;
        w_data    <= axil.wdata;
        w_strobes <= axil.wstrb;
      end
      axil.awready <= !aw_held && !(axil.awvalid && axil.awready);
      axil.wready  <= !w_held && !(axil.wvalid && axil.wready);
      if (aw_held && w_held && !axil.bvalid) begin
        if (aw_address == 12'h010) irq_status <= irq_status & ~w_data;
        else if (aw_address < 12'h100)
          for (int n = 0; n < 4; n++)
          if (w_strobes[n]) regs[aw_address[7:2]][8*n+:8] <= w_data[8*n+:8];
        aw_held     <= 1'b0;
        w_held      <= 1'b0;
        axil.bvalid <= 1'b1;
        axil.bresp  <= 2'b00;
      end else if (axil.bvalid && axil.bready) axil.bvalid <= 1'b0;

      // READS
      axil.arready <= !axil.rvalid && !(axil.arvalid && axil.arready);
      if (axil.arvalid && axil.arready) begin
        axil.rvalid <= 1'b1;
        axil.rdata  <= read_value(axil.araddr);
        axil.rresp  <= 2'b00;
      end else if (axil.rvalid && axil.rready) axil.rvalid <= 1'b0;

      // INTERRUPT
      if (completion) irq_status[0] <= 1'b1;
      axil.irq <= |(irq_status & regs[5]);
    end
  end

endmodule
