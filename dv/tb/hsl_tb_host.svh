// ==========================================================================
// REGISTER PORT MASTER
// ==========================================================================

class hsl_tb_axil_master;
  virtual hsl_axil_if vif;
  int timeout_cycles = 5000;

  function new(virtual hsl_axil_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endfunction

  // Address and data are offered together, and each is dropped on its own handshake.
  task write(bit [11:0] address, bit [31:0] data, bit [3:0] strobes = 4'hF, output bit [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    int waited = 0;
    vif.awvalid <= 1'b1;
    vif.awaddr  <= address;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strobes;
    vif.bready  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge vif.clk);
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (++waited > timeout_cycles) begin
        hsl_tb_log::fail($sformatf("axil: write to %h not accepted", address));
        drive_idle();
        return;
      end
    end
    do begin
      @(posedge vif.clk);
      if (++waited > timeout_cycles) begin
        hsl_tb_log::fail($sformatf("axil: no B for write to %h", address));
        drive_idle();
        return;
      end
    end while (vif.bvalid !== 1'b1);
    resp = vif.bresp;
    vif.bready <= 1'b0;
  endtask

  task read(bit [11:0] address, output bit [31:0] data, output bit [1:0] resp);
    int waited = 0;
    vif.arvalid <= 1'b1;
    vif.araddr  <= address;
    vif.rready  <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout_cycles) begin
        hsl_tb_log::fail($sformatf("axil: read of %h not accepted", address));
        drive_idle();
        data = 'x;
        return;
      end
    end while (!(vif.arvalid === 1'b1 && vif.arready === 1'b1));
    vif.arvalid <= 1'b0;
    while (!(vif.rvalid === 1'b1 && vif.rready === 1'b1)) begin
      @(posedge vif.clk);
      if (++waited > timeout_cycles) begin
        hsl_tb_log::fail($sformatf("axil: no R for read of %h", address));
        drive_idle();
        data = 'x;
        return;
      end
    end
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
  endtask

  task write_ok(bit [11:0] address, bit [31:0] data, bit [3:0] strobes = 4'hF);
    bit [1:0] resp;
    write(address, data, strobes, resp);
    hsl_tb_log::equal(resp, 0, $sformatf("axil: bresp of write to %h", address));
  endtask

  task read_ok(bit [11:0] address, output bit [31:0] data);
    bit [1:0] resp;
    read(address, data, resp);
    hsl_tb_log::equal(resp, 0, $sformatf("axil: rresp of read of %h", address));
  endtask

  task expect_reg(bit [11:0] address, bit [31:0] expected, string name);
    bit [31:0] data;
    read_ok(address, data);
    hsl_tb_log::check(data === expected, $sformatf(
                      "register %s (%h): read %h, expected %h", name, address, data, expected));
  endtask
endclass

// ==========================================================================
// HOST DRIVER
// ==========================================================================

class hsl_tb_completion;
  bit [255:0] bits;

  function int unsigned job_tag();
    return bits[31:0];
  endfunction
  function int status();
    return bits[39:32];
  endfunction
  function int error_code();
    return bits[47:40];
  endfunction
  function int error_class();
    return bits[55:48];
  endfunction
  function bit phase();
    return bits[56];
  endfunction
  function int unsigned first_failed();
    return bits[95:64];
  endfunction
  function int unsigned tiles_done();
    return bits[127:96];
  endfunction
  function int unsigned tiles_failed();
    return bits[159:128];
  endfunction
  function int unsigned record_bytes();
    return bits[191:160];
  endfunction
  function int sq_index();
    return bits[207:192];
  endfunction
endclass

class hsl_tb_host;
  hsl_tb_axil_master regs;
  hsl_tb_mem mem;
  virtual hsl_axil_if vif;
  longint sq_base;
  longint cq_base;
  int sq_log2;
  int cq_log2;
  int sq_tail;
  int cq_head;
  bit phase;
  int poll_interval = 16;

  function new(hsl_tb_axil_master regs, hsl_tb_mem mem);
    this.regs = regs;
    this.mem  = mem;
    this.vif  = regs.vif;
  endfunction

  function int sq_entries();
    return 1 << sq_log2;
  endfunction

  function int cq_entries();
    return 1 << cq_log2;
  endfunction

  // Clears the completion ring so that no stale phase bit is taken as new.
  task setup_rings(longint sq_base, int sq_log2, longint cq_base, int cq_log2,
                   bit [1:0] irq_enable);
    this.sq_base = sq_base;
    this.sq_log2 = sq_log2;
    this.cq_base = cq_base;
    this.cq_log2 = cq_log2;
    sq_tail = 0;
    cq_head = 0;
    phase = 1;
    for (int n = 0; n < cq_entries(); n++) mem.write_word(cq_base + 32 * n, '0, '1);
    regs.write_ok(12'h020, sq_base[31:0]);
    regs.write_ok(12'h024, {24'd0, sq_base[39:32]});
    regs.write_ok(12'h028, sq_log2);
    regs.write_ok(12'h040, cq_base[31:0]);
    regs.write_ok(12'h044, {24'd0, cq_base[39:32]});
    regs.write_ok(12'h048, cq_log2);
    regs.write_ok(12'h014, {30'd0, irq_enable});
    regs.write_ok(12'h008, 32'd1);
  endtask

  // Writes the descriptor into the ring; the doorbell is rung separately.
  function int place_descriptor(bit [511:0] descriptor);
    int index = sq_tail;
    for (int n = 0; n < 2; n++)
    mem.write_word(sq_base + 64 * index + 32 * n, descriptor[256*n+:256], '1);
    sq_tail = (sq_tail + 1) % sq_entries();
    return index;
  endfunction

  task ring_doorbell();
    regs.write_ok(12'h02C, sq_tail);
  endtask

  // Waits for the next entry by its phase bit and hands it back to the block.
  task poll(output hsl_tb_completion entry, input longint timeout_cycles);
    longint waited = 0;
    entry = new();
    forever begin
      entry.bits = mem.read_word(cq_base + 32 * cq_head);
      if (entry.bits[56] == phase) break;
      repeat (poll_interval) @(posedge vif.clk);
      waited += poll_interval;
      if (waited > timeout_cycles) begin
        hsl_tb_log::fail($sformatf("host: no completion at ring index %0d", cq_head));
        entry = null;
        return;
      end
    end
    advance_head();
    regs.write_ok(12'h04C, cq_head);
  endtask

  function void advance_head();
    cq_head = (cq_head + 1) % cq_entries();
    if (cq_head == 0) phase = !phase;
  endfunction

  // Waits for irq, clears the completion bit and takes every entry up to CQ_TAIL.
  task wait_irq(ref hsl_tb_completion entries[$], input longint timeout_cycles);
    longint waited = 0;
    bit [31:0] status;
    bit [31:0] tail;
    while (vif.irq !== 1'b1) begin
      @(posedge vif.clk);
      if (++waited > timeout_cycles) begin
        hsl_tb_log::fail("host: irq did not rise");
        return;
      end
    end
    regs.read_ok(12'h010, status);
    hsl_tb_log::check(status[0], $sformatf("host: irq high with IRQ_STATUS %h", status));
    regs.write_ok(12'h010, 32'd1);
    regs.read_ok(12'h050, tail);
    while (cq_head != tail[11:0]) begin
      hsl_tb_completion entry = new();
      entry.bits = mem.read_word(cq_base + 32 * cq_head);
      hsl_tb_log::check(entry.bits[56] == phase, $sformatf(
                        "host: entry %0d below CQ_TAIL has phase %0d", cq_head, entry.bits[56]));
      entries.push_back(entry);
      advance_head();
    end
    regs.write_ok(12'h04C, cq_head);
  endtask
endclass
