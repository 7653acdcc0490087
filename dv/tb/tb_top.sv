// Top-level harness: the mapping block between the memory model and the host.
module tb_top #(
    parameter int LARGE = 1
);
  import hsl_tb_pkg::*;

  localparam int ROWS = LARGE ? 16 : 4;
  localparam real HALF_PERIOD = 0.87;  // 575 MHz

  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  hsl_tb_ctrl_if ctrl (.clk(clk));
  hsl_axi_if axi (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  hsl_axil_if axil (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  // DESIGN
  if (LARGE) begin : g_large
    hsl_top_large dut (
        .clk           (clk),
        .rst_n         (ctrl.rst_n),
        .s_axil_awaddr (axil.awaddr),
        .s_axil_awprot (axil.awprot),
        .s_axil_awvalid(axil.awvalid),
        .s_axil_awready(axil.awready),
        .s_axil_wdata  (axil.wdata),
        .s_axil_wstrb  (axil.wstrb),
        .s_axil_wvalid (axil.wvalid),
        .s_axil_wready (axil.wready),
        .s_axil_bresp  (axil.bresp),
        .s_axil_bvalid (axil.bvalid),
        .s_axil_bready (axil.bready),
        .s_axil_araddr (axil.araddr),
        .s_axil_arprot (axil.arprot),
        .s_axil_arvalid(axil.arvalid),
        .s_axil_arready(axil.arready),
        .s_axil_rdata  (axil.rdata),
        .s_axil_rresp  (axil.rresp),
        .s_axil_rvalid (axil.rvalid),
        .s_axil_rready (axil.rready),
        .m_axi_awid    (axi.awid),
        .m_axi_awaddr  (axi.awaddr),
        .m_axi_awlen   (axi.awlen),
        .m_axi_awsize  (axi.awsize),
        .m_axi_awburst (axi.awburst),
        .m_axi_awcache (axi.awcache),
        .m_axi_awprot  (axi.awprot),
        .m_axi_awvalid (axi.awvalid),
        .m_axi_awready (axi.awready),
        .m_axi_wdata   (axi.wdata),
        .m_axi_wstrb   (axi.wstrb),
        .m_axi_wlast   (axi.wlast),
        .m_axi_wvalid  (axi.wvalid),
        .m_axi_wready  (axi.wready),
        .m_axi_bid     (axi.bid),
        .m_axi_bresp   (axi.bresp),
        .m_axi_bvalid  (axi.bvalid),
        .m_axi_bready  (axi.bready),
        .m_axi_arid    (axi.arid),
        .m_axi_araddr  (axi.araddr),
        .m_axi_arlen   (axi.arlen),
        .m_axi_arsize  (axi.arsize),
        .m_axi_arburst (axi.arburst),
        .m_axi_arcache (axi.arcache),
        .m_axi_arprot  (axi.arprot),
        .m_axi_arvalid (axi.arvalid),
        .m_axi_arready (axi.arready),
        .m_axi_rid     (axi.rid),
        .m_axi_rdata   (axi.rdata),
        .m_axi_rresp   (axi.rresp),
        .m_axi_rlast   (axi.rlast),
        .m_axi_rvalid  (axi.rvalid),
        .m_axi_rready  (axi.rready),
        .irq           (axil.irq)
    );
  end else begin : g_small
    hsl_top_small dut (
        .clk           (clk),
        .rst_n         (ctrl.rst_n),
        .s_axil_awaddr (axil.awaddr),
        .s_axil_awprot (axil.awprot),
        .s_axil_awvalid(axil.awvalid),
        .s_axil_awready(axil.awready),
        .s_axil_wdata  (axil.wdata),
        .s_axil_wstrb  (axil.wstrb),
        .s_axil_wvalid (axil.wvalid),
        .s_axil_wready (axil.wready),
        .s_axil_bresp  (axil.bresp),
        .s_axil_bvalid (axil.bvalid),
        .s_axil_bready (axil.bready),
        .s_axil_araddr (axil.araddr),
        .s_axil_arprot (axil.arprot),
        .s_axil_arvalid(axil.arvalid),
        .s_axil_arready(axil.arready),
        .s_axil_rdata  (axil.rdata),
        .s_axil_rresp  (axil.rresp),
        .s_axil_rvalid (axil.rvalid),
        .s_axil_rready (axil.rready),
        .m_axi_awid    (axi.awid),
        .m_axi_awaddr  (axi.awaddr),
        .m_axi_awlen   (axi.awlen),
        .m_axi_awsize  (axi.awsize),
        .m_axi_awburst (axi.awburst),
        .m_axi_awcache (axi.awcache),
        .m_axi_awprot  (axi.awprot),
        .m_axi_awvalid (axi.awvalid),
        .m_axi_awready (axi.awready),
        .m_axi_wdata   (axi.wdata),
        .m_axi_wstrb   (axi.wstrb),
        .m_axi_wlast   (axi.wlast),
        .m_axi_wvalid  (axi.wvalid),
        .m_axi_wready  (axi.wready),
        .m_axi_bid     (axi.bid),
        .m_axi_bresp   (axi.bresp),
        .m_axi_bvalid  (axi.bvalid),
        .m_axi_bready  (axi.bready),
        .m_axi_arid    (axi.arid),
        .m_axi_araddr  (axi.araddr),
        .m_axi_arlen   (axi.arlen),
        .m_axi_arsize  (axi.arsize),
        .m_axi_arburst (axi.arburst),
        .m_axi_arcache (axi.arcache),
        .m_axi_arprot  (axi.arprot),
        .m_axi_arvalid (axi.arvalid),
        .m_axi_arready (axi.arready),
        .m_axi_rid     (axi.rid),
        .m_axi_rdata   (axi.rdata),
        .m_axi_rresp   (axi.rresp),
        .m_axi_rlast   (axi.rlast),
        .m_axi_rvalid  (axi.rvalid),
        .m_axi_rready  (axi.rready),
        .irq           (axil.irq)
    );
  end

  // PORT CHECKS
  hsl_axi_chk axi_chk (.axi(axi));

  // COVER POINTS
  hsl_tb_cover #(.ROWS(ROWS)) cover_points (.clk(clk));

  // The first edge is left out, as in the memory port checker.
  a_register_port_reset :
  assert property (@(posedge clk) ctrl.cycle > 0 && !ctrl.rst_n |-> !axil.awready && !axil.wready && !axil.bvalid
      && !axil.arready && !axil.rvalid && !axil.irq)
  else hsl_tb_log::fail("register port output high in reset");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!ctrl.rst_n) !$isunknown(axil.irq))
  else hsl_tb_log::fail("irq unknown");

  // CYCLE COUNT AND WATCHDOG
  longint watchdog_cycles = 2_000_000;
  initial ctrl.cycle = 0;
  always @(posedge clk) begin
    ctrl.cycle <= ctrl.cycle + 1;
    if (ctrl.cycle == watchdog_cycles) begin
      $display("FAIL watchdog: no end after %0d cycles", watchdog_cycles);
      $error("watchdog");
      $finish;
    end
  end

  // Reset falls just after time 0 so that the asynchronous resets see an edge
  // even when the design starts from a random two-state value.
  initial begin
    ctrl.rst_n = 1'b1;
    #0.1 ctrl.rst_n = 1'b0;
  end

  // Builds the environment, runs the test and prints the verdict.
  task automatic run_test(hsl_tb_test test);
    hsl_tb_env env;
    env = new(ctrl, axi, axil, ROWS, $urandom());
    watchdog_cycles = test.watchdog_cycles;
    env.start();
    env.reset(8);

    // A random start can leave irq high until the first edge in reset, which
    // the register port checks leave out as well, so that edge is no rise.
    env.irq_rises.delete();
    test.body(env);
    env.report(test.name);
    if (hsl_tb_log::errors == 0 && hsl_tb_log::checks > 0) $display("PASS %s", test.name);
    else
      $display(
          "FAIL %s: %0d of %0d checks failed", test.name, hsl_tb_log::errors, hsl_tb_log::checks
      );
    $finish;
  endtask

endmodule
