// Reset of the synthesized small build from an unknown start state.
module gls_reset_x;
  localparam real HALF_PERIOD = 0.87;  // 575 MHz
  localparam int UNKNOWN_CYCLES = 8;
  localparam int RESET_CYCLES = 16;
  localparam int AFTER_CYCLES = 32;
  localparam int CONTROLS = 11;

  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  logic rst_n = 1'bx;
  logic inputs_valid = 1'bx;
  logic inputs_ready = 1'bx;

  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire irq;

  // DESIGN
  // Data inputs stay unknown throughout, so only the handshakes decide what is known.
  hsl_top_small dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr ('x),
      .s_axil_awprot ('x),
      .s_axil_awvalid(inputs_valid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  ('x),
      .s_axil_wstrb  ('x),
      .s_axil_wvalid (inputs_valid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (inputs_ready),
      .s_axil_araddr ('x),
      .s_axil_arprot ('x),
      .s_axil_arvalid(inputs_valid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (),
      .s_axil_rresp  (),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (inputs_ready),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (inputs_ready),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (inputs_ready),
      .m_axi_bid     ('x),
      .m_axi_bresp   ('x),
      .m_axi_bvalid  (inputs_valid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (inputs_ready),
      .m_axi_rid     ('x),
      .m_axi_rdata   ('x),
      .m_axi_rresp   ('x),
      .m_axi_rlast   ('x),
      .m_axi_rvalid  (inputs_valid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  wire [CONTROLS-1:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };
  wire [4:0] valids = {s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid};

  int errors = 0;

  task automatic check_known(string phase, int cycle);
    if ($isunknown(controls)) begin
      $error("%s cycle %0d: control outputs %b are not all known", phase, cycle, controls);
      errors++;
    end
  endtask

  // SEQUENCE
  // The reset is unknown at first, then held low, then released with the
  // handshake inputs idle.
  initial begin
    repeat (UNKNOWN_CYCLES) @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    inputs_valid = 1'b0;
    inputs_ready = 1'b0;
    check_known("reset", RESET_CYCLES);
    if (valids !== '0) begin
      $error("reset: valid outputs %b are not low", valids);
      errors++;
    end
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= AFTER_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end
    if (errors == 0) $display("PASS gls_reset_x: control outputs known after reset");
    else $display("FAIL gls_reset_x: %0d errors", errors);
    $finish;
  end
endmodule
