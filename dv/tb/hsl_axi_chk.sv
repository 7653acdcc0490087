// Protocol rules of the memory port, checked on the master side.
module hsl_axi_chk #(
    parameter int MAX_READS  = 16,
    parameter int MAX_WRITES = 8,
    parameter int MAX_BEATS  = 8
) (
    hsl_axi_if axi
);

  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 32;

  // OUTSTANDING COUNTS
  int          reads_open;
  int          writes_open;
  logic [15:0] read_id_busy;

  wire         ar_fire = axi.arvalid && axi.arready;
  wire         r_last_fire = axi.rvalid && axi.rready && axi.rlast;
  wire         aw_fire = axi.awvalid && axi.awready;
  wire         b_fire = axi.bvalid && axi.bready;

  always_ff @(posedge axi.clk or negedge axi.rst_n) begin
    if (!axi.rst_n) begin
      reads_open   <= 0;
      writes_open  <= 0;
      read_id_busy <= '0;
    end else begin
      reads_open  <= reads_open + int'(ar_fire) - int'(r_last_fire);
      writes_open <= writes_open + int'(aw_fire) - int'(b_fire);
      if (r_last_fire) read_id_busy[axi.rid] <= 1'b0;
      if (ar_fire) read_id_busy[axi.arid] <= 1'b1;
    end
  end

  // VALID SIGNALS KNOWN
  a_valid_known :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n) !$isunknown(
      {axi.arvalid, axi.awvalid, axi.wvalid, axi.rready, axi.bready}
  ))
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: valid or ready unknown"));

  // HANDSHAKE STABILITY
  a_ar_stable :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.arvalid && !axi.arready |=> axi.arvalid
      && $stable(
      {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst, axi.arcache, axi.arprot}
  ))
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: AR dropped or changed before arready"));

  a_aw_stable :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.awvalid && !axi.awready |=> axi.awvalid
      && $stable(
      {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst, axi.awcache, axi.awprot}
  ))
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: AW dropped or changed before awready"));

  a_w_stable :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ))
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: W dropped or changed before wready"));

  // BURST SHAPE
  a_ar_shape :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.arvalid |-> axi.arlen < MAX_BEATS && axi.arsize == 3'd5 && axi.arburst == 2'b01
      && axi.araddr[4:0] == 5'd0 && axi.arcache == 4'b0011 && axi.arprot == 3'd0)
  else
    hsl_tb_pkg::hsl_tb_log::fail($sformatf(
                                 "axi: AR burst shape addr=%h len=%0d", axi.araddr, axi.arlen));

  a_aw_shape :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.awvalid |-> axi.awlen < MAX_BEATS && axi.awsize == 3'd5 && axi.awburst == 2'b01
      && axi.awaddr[4:0] == 5'd0 && axi.awcache == 4'b0011 && axi.awprot == 3'd0)
  else
    hsl_tb_pkg::hsl_tb_log::fail($sformatf(
                                 "axi: AW burst shape addr=%h len=%0d", axi.awaddr, axi.awlen));

  a_ar_page :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.arvalid |-> int'(axi.araddr[11:0]) + (int'(axi.arlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else
    hsl_tb_pkg::hsl_tb_log::fail($sformatf(
                                 "axi: AR crosses 4 KB at %h len %0d", axi.araddr, axi.arlen));

  a_aw_page :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n)
      axi.awvalid |-> int'(axi.awaddr[11:0]) + (int'(axi.awlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else
    hsl_tb_pkg::hsl_tb_log::fail($sformatf(
                                 "axi: AW crosses 4 KB at %h len %0d", axi.awaddr, axi.awlen));

  a_w_strobes :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n) axi.wvalid |-> &axi.wstrb)
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: write beat without every strobe"));

  // OUTSTANDING LIMITS
  a_reads_open :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n) reads_open <= MAX_READS)
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: %0d reads outstanding", reads_open));

  a_writes_open :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n) writes_open <= MAX_WRITES)
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: %0d writes outstanding", writes_open));

  a_read_id_reuse :
  assert property (@(posedge axi.clk) disable iff (!axi.rst_n) ar_fire |-> !read_id_busy[axi.arid])
  else
    hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: read ID %0d reused before its last beat", axi.arid
                                 ));

  // RESET
  // The first edge is left out because a design started from random two-state
  // values sees no falling reset edge before it.
  logic past_first_edge = 1'b0;
  always @(posedge axi.clk) past_first_edge <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge axi.clk) past_first_edge && !axi.rst_n |-> !axi.arvalid && !axi.awvalid && !axi.wvalid
      && !axi.rready && !axi.bready)
  else hsl_tb_pkg::hsl_tb_log::fail($sformatf("axi: master output high in reset"));

endmodule
