// ==========================================================================
// ENVIRONMENT
// ==========================================================================

class hsl_tb_env;
  virtual hsl_tb_ctrl_if ctrl;
  virtual hsl_axi_if axi;
  virtual hsl_axil_if axil;
  int rows;
  hsl_tb_random random;
  hsl_tb_mem mem;
  hsl_tb_alloc alloc;
  hsl_tb_axi_slave slave;
  hsl_tb_axi_monitor monitor;
  hsl_tb_axil_master regs;
  hsl_tb_host host;
  hsl_tb_scoreboard scoreboard;
  longint sq_base = 40'h00_0010_0000;
  longint cq_base = 40'h00_0020_0000;
  int next_tag = 32'h7A00;
  int jobs_collected;
  longint irq_rises[$];  // monitor cycles at which irq went high
  bit check_traffic = 1;

  function new(virtual hsl_tb_ctrl_if ctrl, virtual hsl_axi_if axi, virtual hsl_axil_if axil,
               int rows, int unsigned seed);
    this.ctrl = ctrl;
    this.axi = axi;
    this.axil = axil;
    this.rows = rows;
    random = new(seed);
    mem = new();
    alloc = new(40'h01_0000_0000);
    slave = new(axi, mem, random);
    monitor = new(axi, axil);
    regs = new(axil);
    host = new(regs, mem);
    scoreboard = new(mem, rows);
  endfunction

  task start();
    regs.drive_idle();
    fork
      slave.run();
      monitor.run();
      watch_irq();
    join_none
  endtask

  // Resets are queued here rather than in a process of their own, because a
  // new process takes a seed from the random state of the one that forks it.
  task watch_irq();
    bit last = 0;
    bit in_reset = 1;
    forever begin
      @(posedge ctrl.clk);
      if (axil.irq === 1'b1 && !last) irq_rises.push_back(monitor.cycle);
      last = (axil.irq === 1'b1);
      if (ctrl.rst_n === 1'b0 && !in_reset) hsl_tb_cover_points::add_reset();
      in_reset = (ctrl.rst_n === 1'b0);
    end
  endtask

  // The first irq rise must follow the B of the completion entry it reports.
  function void check_irq_after(longint entry_address, string name);
    longint completion_b = -1;
    foreach (monitor.write_events[n])
    if (monitor.write_events[n].address == entry_address)
      completion_b = monitor.write_events[n].b_cycle;
    hsl_tb_log::check(irq_rises.size() > 0, {name, ": irq never rose"});
    if (irq_rises.size() > 0)
      hsl_tb_log::check(completion_b >= 0 && irq_rises[0] > completion_b, $sformatf(
                        "%s: irq rose at %0d, completion B at %0d", name, irq_rises[0], completion_b
                        ));
  endfunction

  // Reset held for the given cycles and released between edges.
  task reset(int cycles = 8);
    ctrl.rst_n <= 1'b0;
    repeat (cycles) @(posedge ctrl.clk);
    #0.2;
    ctrl.rst_n <= 1'b1;
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge ctrl.clk);
  endtask

  // Default ring layout: 16 submission and 16 completion entries.
  task setup(bit [1:0] irq_enable = 2'b01, int sq_log2 = 4, int cq_log2 = 4);
    monitor.add_range(sq_base, 64 << sq_log2, 1);
    monitor.add_range(cq_base, 32 << cq_log2, 7);
    host.setup_rings(sq_base, sq_log2, cq_base, cq_log2, irq_enable);
  endtask

  function hsl_job_params default_params();
    hsl_job_params params = new();
    params.rows = rows;
    return params;
  endfunction

  function hsl_tb_job new_job(hsl_job_params params, hsl_bin_graph graph);
    hsl_tb_job job;
    params.rows = rows;
    job = new(params, graph, next_tag++);
    return job;
  endfunction

  // Places each job, writes its descriptor and rings the doorbell once.
  task submit(hsl_tb_job jobs[$]);
    foreach (jobs[n]) begin
      if (!jobs[n].placed) jobs[n].place(mem, alloc, monitor);
      jobs[n].sq_index = host.place_descriptor(jobs[n].descriptor());
    end
    host.ring_doorbell();
    if (hsl_tb_cover_points::phase == hsl_tb_cover_points::PHASE_IDLE)
      hsl_tb_cover_points::phase = hsl_tb_cover_points::PHASE_RUNNING;
  endtask

  // Polls one completion per job in submission order and checks each job.
  task collect(hsl_tb_job jobs[$], string name, longint timeout_cycles = 2_000_000);
    foreach (jobs[n]) begin
      hsl_tb_completion entry;
      bit phase = host.phase;
      host.poll(entry, timeout_cycles);
      scoreboard.check_job(jobs[n], entry, phase, name);
      check_order(jobs[n], name);
      jobs_collected++;
    end
    hsl_tb_cover_points::phase = hsl_tb_cover_points::PHASE_IDLE;
    if (check_traffic) begin
      hsl_tb_log::equal(monitor.read_bytes[1], 64 * jobs_collected, {
                        name, ": job descriptor bytes read"});
      hsl_tb_log::equal(monitor.write_bytes[7], 32 * jobs_collected, {
                        name, ": completion bytes written"});
    end
    hsl_tb_log::equal(monitor.unknown_bytes, 0, {name, ": bytes moved outside the placed structures"
                      });
  endtask

  // Record headers after their bodies, completion after every record.
  function void check_order(hsl_tb_job job, string name);
    longint last_record_b = -1;
    foreach (job.tiles[t]) begin
      longint lo = job.record_address[t];
      longint hi = lo + job.record_slot[t];
      longint header_aw = -1;
      longint body_b = -1;
      if (job.has_record.size() > t && !job.has_record[t]) continue;
      foreach (monitor.write_events[n]) begin
        hsl_tb_write_event event_entry = monitor.write_events[n];
        if (event_entry.address < lo || event_entry.address >= hi) continue;
        // the 64 B header may go out as two single-beat bursts
        if (event_entry.address < lo + 64) begin
          if (header_aw < 0 || event_entry.aw_cycle < header_aw) header_aw = event_entry.aw_cycle;
        end else if (event_entry.b_cycle > body_b) body_b = event_entry.b_cycle;
        if (event_entry.b_cycle > last_record_b) last_record_b = event_entry.b_cycle;
      end
      hsl_tb_log::check(header_aw >= 0, $sformatf(
                        "%s job %0d tile %0d: no header write", name, job.tag, t));
      if (body_b >= 0 && header_aw <= body_b)
        foreach (monitor.write_events[n])
        if (monitor.write_events[n].address >= lo && monitor.write_events[n].address < hi)
          $display("%s job %0d tile %0d: write at +%0d, %0d beats, AW %0d, B %0d", name, job.tag,
                   t, monitor.write_events[n].address - lo, monitor.write_events[n].beats,
                   monitor.write_events[n].aw_cycle, monitor.write_events[n].b_cycle);
      if (body_b >= 0)
        hsl_tb_log::check(header_aw > body_b, $sformatf(
                          "%s job %0d tile %0d: header issued at %0d before body B at %0d",
                          name,
                          job.tag,
                          t,
                          header_aw,
                          body_b
                          ));
    end
    if (job.has_record.size() == job.tiles.size()) begin
      longint entry_address = host.cq_base + 32 * ((host.cq_head + host.cq_entries() - 1)
                                                  % host.cq_entries());
      longint completion_aw = -1;
      foreach (monitor.write_events[n])
      if (monitor.write_events[n].address == entry_address)
        completion_aw = monitor.write_events[n].aw_cycle;
      hsl_tb_log::check(completion_aw > last_record_b, $sformatf(
                        "%s job %0d: completion issued at %0d, last record B at %0d",
                        name,
                        job.tag,
                        completion_aw,
                        last_record_b
                        ));
    end
  endfunction

  function void report(string name);
    $display("%s: %0d records, %0d transitions, %0d checks, %0d reordered responses, %0d cycles",
             name, scoreboard.records_checked, scoreboard.transitions_checked, hsl_tb_log::checks,
             slave.reordered, ctrl.cycle);
    for (int n = 1; n < 10; n++)
    if (monitor.total(n) > 0) $display("%s: class %0d moved %0d bytes", name, n, monitor.total(n));
  endfunction
endclass

// A test runs its body on a built environment.
virtual class hsl_tb_test;
  string  name;
  longint watchdog_cycles = 2_000_000;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task body(hsl_tb_env env);
endclass
