// Random and directed traffic through hsl_dma against the memory, buffer and client models.
module tb_hsl_dma;
  import tb_hsl_dma_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int DRAIN_CYCLES = 60000;
  localparam real MIN_RD_RATE = 0.99;
  localparam real MIN_WR_RATE = 0.95;
  localparam int OFFSET_SWEEP = 48;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_dma_if dif (.clk(clk));

  hsl_dma #(
      .GLB_ROW_W(10)
  ) dut (
      .clk             (clk),
      .rst_n           (dif.rst_n),
      .m_axi_awid      (dif.awid),
      .m_axi_awaddr    (dif.awaddr),
      .m_axi_awlen     (dif.awlen),
      .m_axi_awsize    (dif.awsize),
      .m_axi_awburst   (dif.awburst),
      .m_axi_awcache   (dif.awcache),
      .m_axi_awprot    (dif.awprot),
      .m_axi_awvalid   (dif.awvalid),
      .m_axi_awready   (dif.awready),
      .m_axi_wdata     (dif.wdata),
      .m_axi_wstrb     (dif.wstrb),
      .m_axi_wlast     (dif.wlast),
      .m_axi_wvalid    (dif.wvalid),
      .m_axi_wready    (dif.wready),
      .m_axi_bid       (dif.bid),
      .m_axi_bresp     (dif.bresp),
      .m_axi_bvalid    (dif.bvalid),
      .m_axi_bready    (dif.bready),
      .m_axi_arid      (dif.arid),
      .m_axi_araddr    (dif.araddr),
      .m_axi_arlen     (dif.arlen),
      .m_axi_arsize    (dif.arsize),
      .m_axi_arburst   (dif.arburst),
      .m_axi_arcache   (dif.arcache),
      .m_axi_arprot    (dif.arprot),
      .m_axi_arvalid   (dif.arvalid),
      .m_axi_arready   (dif.arready),
      .m_axi_rid       (dif.rid),
      .m_axi_rdata     (dif.rdata),
      .m_axi_rresp     (dif.rresp),
      .m_axi_rlast     (dif.rlast),
      .m_axi_rvalid    (dif.rvalid),
      .m_axi_rready    (dif.rready),
      .rd_req_valid    (dif.rd_req_valid),
      .rd_req_ready    (dif.rd_req_ready),
      .rd_req          (dif.rd_req),
      .rd_valid        (dif.rd_valid),
      .rd_ready        (dif.rd_ready),
      .rd_data         (dif.rd_data),
      .rd_resp         (dif.rd_resp),
      .rd_last         (dif.rd_last),
      .rd_tag          (dif.rd_tag),
      .rd_done_valid   (dif.rd_done_valid),
      .rd_done_ready   (dif.rd_done_ready),
      .rd_done         (dif.rd_done),
      .rd_kill         (dif.rd_kill),
      .wr_req_valid    (dif.wr_req_valid),
      .wr_req_ready    (dif.wr_req_ready),
      .wr_req          (dif.wr_req),
      .wr_inline_data  (dif.wr_inline_data),
      .wr_done_valid   (dif.wr_done_valid),
      .wr_done_ready   (dif.wr_done_ready),
      .wr_done         (dif.wr_done),
      .glb_fill_req    (dif.fill_req),
      .glb_fill_we     (dif.fill_we),
      .glb_fill_addr   (dif.fill_addr),
      .glb_fill_wdata  (dif.fill_wdata),
      .glb_fill_gnt    (dif.fill_gnt),
      .glb_src_req     (dif.src_req),
      .glb_src_we      (dif.src_we),
      .glb_src_addr    (dif.src_addr),
      .glb_src_wdata   (dif.src_wdata),
      .glb_src_gnt     (dif.src_gnt),
      .glb_src_rvalid  (dif.src_rvalid),
      .glb_src_rdata   (dif.src_rdata),
      .dma_prf_rd_beat (dif.prf_rd_beat),
      .dma_prf_rd_class(dif.prf_rd_class),
      .dma_prf_wr_beat (dif.prf_wr_beat),
      .dma_prf_wr_class(dif.prf_wr_class)
  );

  dma_env env;
  int     cycle = 0;
  int     errors = 0;
  int     prf_rd_beats = 0;
  int     prf_wr_beats = 0;
  int     r_fires = 0;
  int     w_fires = 0;
  int     rd_class_expect = -1;
  int     wr_class_expect = -1;
  string  test_name;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // MODEL CLOCKING
  // Models sample handshakes at the rising edge and drive at the falling edge.
  initial begin
    wait (env != null);
    forever begin
      @(posedge clk);
      env.sample();
      // PERFORMANCE EVENTS
      if (dif.rst_n) begin
        if (dif.rvalid && dif.rready) r_fires++;
        if (dif.wvalid && dif.wready) w_fires++;
        if (dif.prf_rd_beat) begin
          prf_rd_beats++;
          if (rd_class_expect >= 0 && dif.prf_rd_class != rd_class_expect) begin
            $display("FAIL: read beat event with class %0d, expected %0d", dif.prf_rd_class,
                     rd_class_expect);
            errors++;
          end
        end
        if (dif.prf_wr_beat) begin
          prf_wr_beats++;
          if (wr_class_expect >= 0 && dif.prf_wr_class != wr_class_expect) begin
            $display("FAIL: write beat event with class %0d, expected %0d", dif.prf_wr_class,
                     wr_class_expect);
            errors++;
          end
        end
      end
      @(negedge clk);
      env.drive();
    end
  end

  task automatic apply_reset(int cycles, dma_req first = null);
    @(negedge clk);
    dif.rst_n = 1'b0;
    env.clients.idle();
    dif.rd_kill = '0;
    dif.arready = 1'b0;
    dif.awready = 1'b0;
    dif.wready = 1'b0;
    dif.rvalid = 1'b0;
    dif.bvalid = 1'b0;
    dif.fill_gnt = 1'b0;
    dif.src_gnt = 1'b0;
    dif.src_rvalid = 1'b0;
    repeat (cycles) @(posedge clk);
    env.flush();
    @(negedge clk);
    dif.rst_n = 1'b1;
    r_fires = 0;
    w_fires = 0;
    prf_rd_beats = 0;
    prf_wr_beats = 0;
    if (first != null) begin
      env.clients.offered[first.client] = first;
      dif.rd_req_valid[first.client] = 1'b1;
      dif.rd_req[first.client*90+:90] = first.pack();
    end
  endtask

  // Waits for every queued and accepted request to finish.
  task automatic drain(string phase);
    int waited = 0;
    while (env.busy() != 0 && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (env.busy() != 0) begin
      $display("FAIL: %s left %0d requests after %0d cycles", phase, env.busy(), waited);
      errors++;
    end else begin
      env.sb.check_bursts_settled(phase);
    end
  endtask

  task automatic queue_random(int per_client);
    for (int n = 0; n < per_client; n++) begin
      for (int c = 0; c < 4; c++) env.clients.add(env.gen.make(c, 0));
      for (int c = 0; c < 2; c++) env.clients.add(env.gen.make(c, 1));
    end
  endtask

  // DIRECTED
  // Single beats, an exact page, a request ending on a page boundary and
  // reads that cross 4 KB in the middle of a burst, for every client.
  task automatic test_directed();
    int unsigned offsets[5] = '{0, 127, 120, 125, 3};
    int unsigned sizes[5] = '{1, 1, 8, 12, 128};
    dma_req req;
    env.knobs.set_ideal(20);
    env.knobs.fixed_latency = 0;
    for (int k = 0; k < 5; k++) begin
      for (int c = 0; c < 4; c++) begin
        req = env.gen.make(c, 0, sizes[k]);
        req.addr = {28'(k * 4 + c + 1), 12'h000} + offsets[k] * 32;
        req.glb = (c == 3 ? 16'h4000 : 16'h0000) + k * 200;
        env.clients.add(req);
      end
      for (int c = 0; c < 2; c++) begin
        env.clients.add(env.gen.make(c, 1, sizes[k]));
      end
    end
    drain("directed");

    // A second read at every offset around the drain of a first one, so one
    // of them is allocated in the cycle that frees the only busy slot.
    for (int gap = 0; gap < OFFSET_SWEEP; gap++) begin
      req = env.gen.make(0, 0, 8);
      req.addr[11:0] = 0;
      env.clients.add(req);
      repeat (gap) @(posedge clk);
      req = env.gen.make(1, 0, (gap / 8) % 2 == 0 ? 1 : 8);
      req.addr[11:0] = 0;
      env.clients.add(req);
      drain($sformatf("read pair %0d cycles apart", gap));
    end
  endtask

  task automatic test_random(int rounds, int per_client, int unsigned err_permille);
    dma_content::err_permille = err_permille;
    for (int r = 0; r < rounds; r++) begin
      if (!env.knobs.randomize()) begin
        $display("FAIL: knob randomization");
        errors++;
      end
      env.knobs.fixed_latency = 0;
      env.knobs.interleave = 1;
      queue_random(per_client);
      drain($sformatf("random round %0d", r));
    end
    dma_content::err_permille = 0;
  endtask

  // KILLED SLOTS
  // Random traffic with job slots killed at random and released once their
  // tile reads are back, as hsl_cmd drives rd_kill.
  task automatic test_kill(int rounds, int per_client);
    int waited;
    env.kills = new(dif, env.clients, env.sb);
    for (int r = 0; r < rounds; r++) begin
      if (!env.knobs.randomize()) begin
        $display("FAIL: knob randomization");
        errors++;
      end
      env.knobs.fixed_latency = 0;
      env.knobs.interleave = 1;
      env.kills.start_permille = $urandom_range(8, 1);
      env.kills.aim_pct = 20;
      // Every second round has a slow AR channel and mostly aimed kills, so
      // that kills meet ARs already on the port.
      if (r % 2 == 1) begin
        env.knobs.ar_ready_pct = $urandom_range(30, 10);
        env.kills.start_permille = 1;
        env.kills.aim_pct = 50;
      end
      queue_random(per_client);
      for (int n = 0; n < per_client; n++) begin
        env.clients.add(env.gen.make(1, 0));
        env.clients.add(env.gen.make(2, 0));
      end
      drain($sformatf("kill round %0d", r));
      env.kills.start_permille = 0;
      waited = 0;
      while (!env.kills.idle() && waited < 100) begin
        @(posedge clk);
        waited++;
      end
      if (!env.kills.idle()) begin
        $display("FAIL: kill round %0d left a slot killed", r);
        errors++;
      end
    end
    $display("kills: %0d held and %0d pulses, %0d bursts dropped, %0d zero beats, %0d reads cut after their first bursts, %0d cycles of a shown AR held under a kill",
             env.kills.kills, env.kills.pulses, env.sb.dropped_bursts, env.sb.zero_beats,
             env.sb.cut_requests, env.sb.killed_shown);
    if (env.sb.dropped_bursts == 0 || env.sb.cut_requests == 0 || env.sb.killed_shown == 0) begin
      $display("FAIL: no dropped burst, no cut read or no shown AR held under a kill");
      errors++;
    end
  endtask

  // WRITE HALT
  // One completion write of each round gets an error response. Every write
  // whose AWs were all presented by then must finish, the rest must wait,
  // and a reset ends the round.
  task automatic test_halt(int rounds, int per_client);
    int waited;
    int held = 0;
    int halts = 0;
    for (int r = 0; r < rounds; r++) begin
      dma_req failing;
      if (!env.knobs.randomize()) begin
        $display("FAIL: knob randomization");
        errors++;
      end
      env.knobs.fixed_latency = 0;
      env.knobs.interleave = 1;
      // Every second round has a slow AW channel, and its error response is
      // given while an AW is on the port.
      env.mem.aim_error_b = (r % 2 == 1);
      if (r % 2 == 1) env.knobs.aw_ready_pct = $urandom_range(30, 10);
      queue_random(per_client);
      failing = env.clients.pending[4][$urandom_range(per_client / 2)];
      dma_content::cmd_err_beat = longint'(failing.first_beat());

      waited = 0;
      while (!env.sb.halted && waited < DRAIN_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      if (!env.sb.halted) begin
        $display("FAIL: halt round %0d saw no error response on %s", r, failing.name());
        errors++;
      end
      halts += env.sb.halted;

      // Reads and the presented writes finish, with their B responses.
      waited = 0;
      while ((env.sb.halt_owed() != 0 || env.mem.writes.size() != 0 || env.mem.b_owed() != 0 ||
              env.clients.reads_queued() != 0) && waited < DRAIN_CYCLES) begin
        @(posedge clk);
        waited++;
      end
      repeat (300) @(posedge clk);
      if (env.sb.halt_owed() != 0 || env.clients.reads_queued() != 0) begin
        $display("FAIL: halt round %0d left %0d reads and presented writes unfinished", r,
                 env.sb.halt_owed() + env.clients.reads_queued());
        errors++;
      end
      if (env.mem.writes.size() != 0 || env.mem.wbeats.size() != 0 || env.mem.b_owed() != 0 ||
          dif.awvalid) begin
        $display("FAIL: halt round %0d left %0d bursts short of W beats, %0d stray W beats, %0d B responses and AW valid %b",
                 r, env.mem.writes.size(), env.mem.wbeats.size(), env.mem.b_owed(), dif.awvalid);
        errors++;
      end
      held += env.sb.wr_held();
      $display("halt round %0d: %0d AWs presented, %0d writes held at the halt", r,
               env.sb.aw_presented, env.sb.wr_held());
      apply_reset(3);
      dma_content::cmd_err_beat = -1;
      env.mem.aim_error_b = 0;
    end
    $display("halt: %0d AWs taken and %0d W beats sent after the error response",
             env.sb.halt_aw_taken, env.sb.halt_w_beats);
    if (halts != rounds || held == 0 || env.sb.halt_aw_taken == 0 || env.sb.halt_w_beats == 0) begin
      $display("FAIL: %0d halts in %0d rounds, %0d writes held, %0d AWs and %0d W beats after the halts",
               halts, rounds, held, env.sb.halt_aw_taken, env.sb.halt_w_beats);
      errors++;
    end
  endtask

  // Reset with requests, bursts and beats in flight, then a request offered
  // in the first cycle after the reset ends.
  task automatic test_reset();
    dma_req req;
    void'(env.knobs.randomize());
    env.knobs.fixed_latency = 0;
    queue_random(6);
    repeat ($urandom_range(600, 150)) @(posedge clk);
    req = env.gen.make(0, 0, 20);
    apply_reset(3, req);
    drain("first request after reset");
    queue_random(4);
    drain("traffic after reset");
  endtask

  // Long fill read at a fixed 120-cycle latency with no backpressure. The
  // rate is taken over the R beats from the first to the last.
  task automatic test_read_rate();
    dma_req req;
    real rate;
    env.knobs.set_ideal(120);
    env.mem.clear_window();
    req = env.gen.make(2, 0, 4096);
    req.addr = 40'h00_0123_4000;
    req.glb = 0;
    rd_class_expect = req.cls;
    env.clients.add(req);
    drain("read rate");
    rate = real'(env.mem.r_count) / real'(env.mem.r_last - env.mem.r_first + 1);
    $display("read rate: %0d beats in %0d cycles, %0.3f beats per cycle at 120-cycle latency",
             env.mem.r_count, env.mem.r_last - env.mem.r_first + 1, rate);
    if (rate < MIN_RD_RATE) begin
      $display("FAIL: read rate %0.3f below %0.2f", rate, MIN_RD_RATE);
      errors++;
    end
    env.mem.clear_window();
    req = env.gen.make(0, 0, 4096);
    req.addr = 40'h00_0456_0000;
    rd_class_expect = req.cls;
    env.clients.add(req);
    drain("data client rate");
    repeat (4) @(posedge clk);
    rd_class_expect = -1;
    rate = real'(env.mem.r_count) / real'(env.mem.r_last - env.mem.r_first + 1);
    $display("data client read rate: %0.3f beats per cycle", rate);
    if (rate < MIN_RD_RATE) begin
      $display("FAIL: data client read rate %0.3f below %0.2f", rate, MIN_RD_RATE);
      errors++;
    end
  endtask

  // Long record write with the buffer granting every cycle and a short B
  // latency, so only the engine can hold the W channel back.
  task automatic test_write_rate();
    dma_req req;
    real rate;
    env.knobs.set_ideal(16);
    env.mem.clear_window();
    req = env.gen.make(1, 1, 2048);
    wr_class_expect = req.cls;
    env.clients.add(req);
    drain("write rate");
    repeat (4) @(posedge clk);
    wr_class_expect = -1;
    rate = real'(env.mem.w_count) / real'(env.mem.w_last - env.mem.w_first + 1);
    $display("write rate: %0d beats in %0d cycles, %0.3f beats per cycle", env.mem.w_count,
             env.mem.w_last - env.mem.w_first + 1, rate);
    if (rate < MIN_WR_RATE) begin
      $display("FAIL: write rate %0.3f below %0.2f", rate, MIN_WR_RATE);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    // Reset falls after time zero so the asynchronous reset sees an edge
    // whatever the starting state.
    dif.rst_n = 1'b1;
    dif.rd_kill = '0;
    #1 dif.rst_n = 1'b0;
    env = new(dif);
    apply_reset(4);

    if (test_name == "all" || test_name == "directed") test_directed();
    if (test_name == "all" || test_name == "random") test_random(6, 12, 0);
    if (test_name == "all" || test_name == "errors") test_random(3, 12, 8);
    if (test_name == "all" || test_name == "reset") test_reset();
    if (test_name == "all" || test_name == "rate") begin
      test_read_rate();
      test_write_rate();
    end
    // Not part of all, whose rows keep their stimulus
    if (test_name == "kill") test_kill(8, 12);
    if (test_name == "halt") test_halt(6, 12);
    repeat (20) @(posedge clk);

    errors += env.sb.errors;
    if (prf_rd_beats != r_fires || prf_wr_beats != w_fires) begin
      $display("FAIL: %0d read and %0d write beat events for %0d R and %0d W beats", prf_rd_beats,
               prf_wr_beats, r_fires, w_fires);
      errors++;
    end
    if (env.sb.rd_requests_done + env.sb.wr_requests_done == 0) begin
      $display("FAIL: no request completed");
      errors++;
    end
    if (env.mem.rd_max_seen > 16 || env.mem.wr_max_seen > 8) errors++;
    $display("requests: %0d reads, %0d writes, %0d with error responses", env.sb.rd_requests_done,
             env.sb.wr_requests_done, env.sb.error_requests);
    $display("beats: %0d to data clients, %0d filled, peak outstanding %0d reads %0d writes",
             env.sb.rd_beats, env.sb.fill_beats, env.mem.rd_max_seen, env.mem.wr_max_seen);
    if (errors == 0) $display("PASS: tb_hsl_dma %s", test_name);
    else $error("FAIL: tb_hsl_dma %s with %0d errors", test_name, errors);
    $finish;
  end
endmodule
