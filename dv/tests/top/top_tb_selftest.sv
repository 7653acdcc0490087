// Memory model, monitor, protocol checker and host driver against stand-in masters and slaves.
module top_tb_selftest;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;

  localparam longint READ_BASE = 40'h00_4000_0000;
  localparam longint WRITE_BASE = 40'h00_5000_0000;
  localparam longint READ_ERROR = 40'h00_4000_3000;  // one page answers SLVERR
  localparam longint WRITE_ERROR = 40'h00_5000_2000;  // one page answers DECERR
  localparam int REGION_BYTES = 16384;

  logic clk = 1'b0;
  always #0.87 clk = ~clk;

  hsl_tb_ctrl_if ctrl (.clk(clk));
  hsl_axi_if axi (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  hsl_axil_if axil (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  logic completion;

  hsl_axi_chk axi_chk (.axi(axi));
  hsl_tb_axil_regs regs_model (
      .axil      (axil),
      .completion(completion)
  );

  // ==========================================================================
  // STAND-IN MASTER
  // ==========================================================================

  // Random bursts within the port's limits; reads check data and responses.
  class burst_master;
    virtual hsl_axi_if vif;
    hsl_tb_random random;
    hsl_tb_mem expected;
    int reads_left;
    int writes_left;
    int reads_open;
    bit [15:0] read_busy;
    longint read_address[16];
    int read_beat[16];
    longint read_issue_cycle[16];
    int writes_open;
    longint write_queue[$];
    int write_len_queue[$];
    int write_beat;
    bit [1:0] write_resp_queue[16][$];
    longint cycle;
    int beats_read;
    int beats_written;
    int read_errors;
    int write_errors;
    int min_first_beat = 1 << 30;
    int interleaved;
    int last_rid = -1;
    bit last_was_last = 1;

    function new(virtual hsl_axi_if vif, hsl_tb_random random, hsl_tb_mem expected);
      this.vif = vif;
      this.random = random;
      this.expected = expected;
    endfunction

    function void idle();
      vif.arvalid <= 1'b0;
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.rready  <= 1'b0;
      vif.bready  <= 1'b0;
    endfunction

    // A burst inside one region that does not cross 4 KB.
    function void pick(longint base, output longint address, output int len);
      int beats = random.range(1, 8);
      longint offset = 32 * random.below(REGION_BYTES / 32);
      if ((offset % 4096) + 32 * beats > 4096)
        offset = offset - (offset % 4096) + 4096 - 32 * beats;
      address = base + offset;
      len = beats - 1;
    endfunction

    function bit [1:0] read_resp(longint address);
      return (address >= READ_ERROR && address < READ_ERROR + 4096) ? 2'b10 : 2'b00;
    endfunction

    function bit [1:0] write_resp(longint address);
      return (address >= WRITE_ERROR && address < WRITE_ERROR + 4096) ? 2'b11 : 2'b00;
    endfunction

    task run();
      idle();
      while (reads_left > 0 || writes_left > 0 || reads_open > 0 || writes_open > 0
             || write_queue.size() > 0) begin
        @(posedge vif.clk);
        cycle++;
        tick();
      end
      idle();
    endtask

    function void tick();
      // R
      if (vif.rvalid && vif.rready) begin
        int id = vif.rid;
        longint address = read_address[id] + 32 * read_beat[id];
        hsl_tb_log::check(read_busy[id], $sformatf("R beat for idle ID %0d", id));
        if (read_beat[id] == 0 && cycle - read_issue_cycle[id] < min_first_beat)
          min_first_beat = int'(cycle - read_issue_cycle[id]);
        if (!last_was_last && id != last_rid) interleaved++;
        last_rid = id;
        last_was_last = vif.rlast;
        hsl_tb_log::equal(vif.rresp, read_resp(address), $sformatf("rresp at %h", address));
        if (vif.rresp == 2'b00)
          hsl_tb_log::check(vif.rdata == expected.read_word(address), $sformatf(
                            "read data at %h", address));
        else read_errors++;
        beats_read++;
        read_beat[id]++;
        if (vif.rlast) begin
          read_busy[id] = 1'b0;
          reads_open--;
        end
      end
      vif.rready <= random.chance(75);

      // AR
      if (vif.arvalid && vif.arready) begin
        read_busy[vif.arid] = 1'b1;
        read_beat[vif.arid] = 0;
        read_address[vif.arid] = vif.araddr;
        read_issue_cycle[vif.arid] = cycle;
        reads_open++;
        reads_left--;
        vif.arvalid <= 1'b0;
      end else if (!vif.arvalid && reads_left > 0 && reads_open < 16 && random.chance(60)) begin
        int id = random.below(16);
        longint address;
        int len;
        while (read_busy[id]) id = (id + 1) % 16;
        pick(READ_BASE, address, len);
        vif.arvalid <= 1'b1;
        vif.arid    <= id;
        vif.araddr  <= address;
        vif.arlen   <= len;
        vif.arsize  <= 3'd5;
        vif.arburst <= 2'b01;
        vif.arcache <= 4'b0011;
        vif.arprot  <= 3'd0;
      end

      // AW
      if (vif.awvalid && vif.awready) begin
        writes_left--;
        vif.awvalid <= 1'b0;
      end else if (!vif.awvalid && writes_left > 0 && writes_open < 8 && random.chance(50)) begin
        longint address;
        int len;
        int id = random.below(16);
        pick(WRITE_BASE, address, len);
        writes_open++;
        write_queue.push_back(address);
        write_len_queue.push_back(len);
        write_resp_queue[id].push_back(write_resp(address));
        for (int n = 0; n <= len; n++)
        if (write_resp(address) == 2'b00)
          expected.write_word(address + 32 * n, {8{random.next()}}, '1);
        vif.awvalid <= 1'b1;
        vif.awid    <= id;
        vif.awaddr  <= address;
        vif.awlen   <= len;
        vif.awsize  <= 3'd5;
        vif.awburst <= 2'b01;
        vif.awcache <= 4'b0011;
        vif.awprot  <= 3'd0;
      end

      // W, in address order and allowed to run ahead of AW
      if (vif.wvalid && vif.wready) begin
        beats_written++;
        if (write_beat == write_len_queue[0]) begin
          void'(write_queue.pop_front());
          void'(write_len_queue.pop_front());
          write_beat = 0;
        end else write_beat++;
      end
      if (write_queue.size() > 0 && random.chance(80)) begin
        longint address = write_queue[0] + 32 * write_beat;
        vif.wvalid <= 1'b1;
        vif.wdata  <= expected.read_word(address);
        vif.wstrb  <= '1;
        vif.wlast  <= (write_beat == write_len_queue[0]);
      end else if (!(vif.wvalid && !vif.wready)) vif.wvalid <= 1'b0;

      // B
      if (vif.bvalid && vif.bready) begin
        bit [1:0] resp;
        if (write_resp_queue[vif.bid].size() == 0) hsl_tb_log::fail("B for an idle ID");
        else begin
          resp = write_resp_queue[vif.bid].pop_front();
          hsl_tb_log::equal(vif.bresp, resp, "bresp");
          if (resp != 2'b00) write_errors++;
        end
        writes_open--;
      end
      vif.bready <= random.chance(70);
    endfunction
  endclass

  // ==========================================================================
  // TESTS
  // ==========================================================================

  hsl_tb_random random;
  hsl_tb_mem mem;
  hsl_tb_mem expected;
  hsl_tb_axi_slave slave;
  hsl_tb_axi_monitor monitor;

  task automatic reset(int cycles);
    ctrl.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    #0.2;
    ctrl.rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Random traffic with backpressure, reordering and errors.
  task automatic test_memory(string name, int reads, int writes, bit fixed);
    burst_master master = new(axi, random, expected);
    longint read_bytes_before = monitor.read_bytes[3];
    longint write_bytes_before = monitor.write_bytes[6];
    master.reads_left  = reads;
    master.writes_left = writes;
    if (fixed) slave.fixed_latency(120);
    else begin
      slave.min_latency = 1;
      slave.max_latency = 60;
    end
    master.run();
    repeat (4) @(posedge clk);
    hsl_tb_log::equal(master.beats_read, monitor.read_bytes[3] / 32 - read_bytes_before / 32, {
                      name, ": monitor read bytes"});
    hsl_tb_log::equal(master.beats_written, monitor.write_bytes[6] / 32 - write_bytes_before / 32, {
                      name, ": monitor write bytes"});
    hsl_tb_log::check(master.read_errors > 0, {name, ": no read error seen"});
    hsl_tb_log::check(master.write_errors > 0, {name, ": no write error seen"});
    if (fixed)
      hsl_tb_log::check(master.min_first_beat >= 120, $sformatf(
                        "%s: first beat after %0d cycles", name, master.min_first_beat));
    else begin
      hsl_tb_log::check(master.interleaved > 0, {name, ": no interleaved read beats"});
      hsl_tb_log::check(slave.reordered > 0, {name, ": no response out of order"});
    end
    for (longint address = WRITE_BASE; address < WRITE_BASE + REGION_BYTES; address += 32)
      hsl_tb_log::check(mem.read_word(address) == expected.read_word(address), $sformatf(
                        "%s: memory at %h", name, address));
    $display("%s: %0d read and %0d write beats, %0d interleaved, %0d reordered", name,
             master.beats_read, master.beats_written, master.interleaved, slave.reordered);
  endtask

  // Host driver: register access, ring setup, submission and both completion waits.
  task automatic test_host();
    hsl_tb_axil_master regs = new(axil);
    hsl_tb_host host = new(regs, mem);
    hsl_tb_completion entries[$];
    hsl_tb_completion entry;
    bit [511:0] descriptor = '0;
    bit [255:0] word;
    bit [31:0] data;

    regs.drive_idle();
    regs.expect_reg(12'h000, 32'h4853_4C01, "ID");
    regs.write_ok(12'h014, 32'h0000_00FF, 4'b0001);
    regs.expect_reg(12'h014, 32'h0000_00FF, "byte strobe");
    regs.write_ok(12'h014, 32'h1234_5600, 4'b0010);
    regs.expect_reg(12'h014, 32'h0000_56FF, "second byte strobe");
    host.setup_rings(40'h00_0010_0000, 2, 40'h00_0020_0000, 1, 2'b01);
    regs.expect_reg(12'h020, 32'h0010_0000, "SQ_BASE_LO");
    regs.expect_reg(12'h028, 32'd2, "SQ_SIZE");
    regs.expect_reg(12'h008, 32'd1, "CTRL");

    // submission wraps the four-entry ring
    for (int n = 0; n < 6; n++) begin
      descriptor[31:0] = 32'hC0DE_0000 + n;
      hsl_tb_log::equal(host.place_descriptor(descriptor), n % 4, "submission index");
      word = mem.read_word(40'h00_0010_0000 + 64 * (n % 4));
      hsl_tb_log::equal(word[31:0], 32'hC0DE_0000 + n, "descriptor in the ring");
    end
    host.ring_doorbell();
    regs.expect_reg(12'h02C, 32'd2, "SQ_TAIL");

    // completion by phase bit over two passes of the two-entry ring
    for (int n = 0; n < 4; n++) begin
      bit [255:0] bits = '0;
      bits[31:0] = 32'hBEEF_0000 + n;
      bits[56]   = (n < 2);
      fork
        begin
          repeat (30) @(posedge clk);
          mem.write_word(40'h00_0020_0000 + 32 * (n % 2), bits, '1);
        end
      join_none
      host.poll(entry, 1000);
      if (entry != null) hsl_tb_log::equal(entry.job_tag(), 32'hBEEF_0000 + n, "polled entry");
    end
    regs.expect_reg(12'h04C, 32'd0, "CQ_HEAD after two passes");

    // completion by interrupt
    begin
      bit [255:0] bits = '0;
      bits[31:0] = 32'hFACE_0001;
      bits[56]   = 1;
      mem.write_word(40'h00_0020_0000, bits, '1);
      regs.write_ok(12'h050, 32'd1);
      fork
        begin
          repeat (10) @(posedge clk);
          completion <= 1'b1;
          @(posedge clk);
          completion <= 1'b0;
        end
      join_none
      host.wait_irq(entries, 1000);
      hsl_tb_log::equal(entries.size(), 1, "entries taken on irq");
      if (entries.size() > 0) hsl_tb_log::equal(entries[0].job_tag(), 32'hFACE_0001, "irq entry");
      repeat (3) @(posedge clk);
      hsl_tb_log::equal(axil.irq, 0, "irq after W1C");
    end
  endtask

  initial begin
    random = new($urandom());
    mem = new();
    expected = new();
    completion = 1'b0;
    slave = new(axi, mem, random);
    monitor = new(axi);
    monitor.add_range(READ_BASE, REGION_BYTES, 3);
    monitor.add_range(WRITE_BASE, REGION_BYTES, 6);
    slave.add_error(READ_ERROR, READ_ERROR + 4096, 2'b10, 1, 0);
    slave.add_error(WRITE_ERROR, WRITE_ERROR + 4096, 2'b11, 0, 1);
    for (longint address = READ_BASE; address < READ_BASE + REGION_BYTES; address += 32) begin
      automatic bit [255:0] word = {8{random.next()}};
      mem.write_word(address, word, '1);
      expected.write_word(address, word, '1);
    end
    ctrl.rst_n = 1'b0;
    begin
      automatic burst_master idle_master = new(axi, random, expected);
      automatic hsl_tb_axil_master idle_regs = new(axil);
      idle_master.idle();
      idle_regs.drive_idle();
    end
    fork
      slave.run();
      monitor.run();
    join_none
    reset(5);
    test_memory("random latency", 400, 300, 0);
    test_memory("fixed latency", 100, 60, 1);

    // reset with bursts open: the model drops them and serves new traffic
    begin
      automatic burst_master master = new(axi, random, expected);
      slave.min_latency = 30;
      slave.max_latency = 60;
      master.reads_left = 20;
      fork
        begin
          fork
            master.run();
          join_none
          repeat (40) @(posedge clk);
          disable fork;
        end
      join
      master.idle();
      hsl_tb_log::check(slave.reads.size() > 0, "reset: no burst open");
      reset(3);
      hsl_tb_log::equal(slave.reads.size(), 0, "reset: bursts left in the model");
      test_memory("after reset", 50, 50, 0);
    end

    test_host();
    if (hsl_tb_log::errors == 0 && hsl_tb_log::checks > 0) $display("PASS top_tb_selftest");
    else
      $display(
          "FAIL top_tb_selftest: %0d of %0d checks failed", hsl_tb_log::errors, hsl_tb_log::checks
      );
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL top_tb_selftest: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
