// Row busy, heap and stall counters against the events counted by the bound probes.
package hsl_top_counter_pkg;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;
  import hsl_top_tests_pkg::*;

  localparam int PRF_ROW_BUSY = 16;
  localparam int PRF_HEAP_SUM = 32;
  localparam int PRF_HEAP_MAX = 33;
  localparam int PRF_HEAP_FULL = 34;
  localparam int PRF_GPF_WAIT = 40;
  localparam int PRF_SPAD_WAIT = 41;
  localparam int PRF_GLB_WAIT = 42;
  localparam int PRF_LOAD_WAIT = 43;
  localparam int PRF_MODE_WAIT = 44;
  localparam int PRF_CQ_FULL = 45;

  // Heap counters alone, for a test whose other counters are not in question.
  task automatic check_heap_counters(hsl_tb_env env, string name);
    longint value;
    env.wait_cycles(20);
    hsl_tb_log::equal(hsl_tb_prf_pkg::heap_errors, 0, {name, ": extract-min on an empty heap"});
    read_counter(env, PRF_HEAP_SUM, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::heap_sum, {name, ": heap occupancy sum"});
    read_counter(env, PRF_HEAP_MAX, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::heap_max, {name, ": heap occupancy maximum"});
    read_counter(env, PRF_HEAP_FULL, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::heap_full, {name, ": heap-full cycles"});
  endtask

  // The counts of hsl_tb_prf_pkg run since the last clear, so the block must be idle
  // when this is called. Counter 44 has no event at a unit port and is bounded by the
  // mode switch gaps that hsl_tb_mode_probe records since the last clear. Counter 45
  // is exact only while the completion ring never fills, because when an entry turns
  // ready is decided inside hsl_cmd. Otherwise it is held to the cycles with the ring
  // full, plus the one cycle that a CQ_HEAD write may leave on the old head.
  task automatic check_event_counters(hsl_tb_env env, string name);
    longint value;
    longint expected;
    longint gaps = 0;
    env.wait_cycles(20);
    hsl_tb_log::equal(hsl_tb_prf_pkg::end_errors, 0, {
                      name, ": done without a command at the sequencer"});

    // row busy
    for (int row = 0; row < hsl_tb_prf_pkg::MAX_ROWS; row++) begin
      read_counter(env, PRF_ROW_BUSY + row, value);
      expected = (row < env.rows) ? hsl_tb_prf_pkg::row_busy[row] : 0;
      hsl_tb_log::equal(value, expected, $sformatf("%s: busy cycles of row %0d", name, row));
      if (row < env.rows && value != expected)
        $display(
            "%s: row %0d has %0d items taken, %0d alignment and %0d edit ends, %0d cycles with pea_seq_row_busy apart from the handshakes, %0d of them taking an item on an idle row and %0d ending an alignment item",
            name,
            row,
            hsl_tb_prf_pkg::items_taken[row],
            hsl_tb_prf_pkg::align_ends[row],
            hsl_tb_prf_pkg::edit_ends[row],
            hsl_tb_prf_pkg::busy_flag_differs[row],
            hsl_tb_prf_pkg::busy_flag_high_take[row],
            hsl_tb_prf_pkg::busy_flag_low_end[row]
        );
    end

    check_heap_counters(env, name);

    // stalls
    read_counter(env, PRF_GPF_WAIT, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::gpf_wait, {name, ": path-finder wait cycles"});
    read_counter(env, PRF_SPAD_WAIT, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::spad_wait, {name, ": scratchpad ring wait cycles"});
    if (value != hsl_tb_prf_pkg::spad_wait)
      $display(
          "%s: counter 41 is %0d, probe %0d, %0d cycles with any allocation waiting",
          name,
          value,
          hsl_tb_prf_pkg::spad_wait,
          hsl_tb_prf_pkg::spad_wait_any
      );
    read_counter(env, PRF_GLB_WAIT, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::glb_wait, {name, ": buffer grant wait cycles"});
    read_counter(env, PRF_LOAD_WAIT, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::load_wait, {name, ": load wait cycles"});
    if (value != hsl_tb_prf_pkg::load_wait) begin
      $display("%s: counter 43 is %0d, probe %0d, %0d without the handshake cycles", name, value,
               hsl_tb_prf_pkg::load_wait, hsl_tb_prf_pkg::load_wait_open);
      foreach (hsl_tb_prf_pkg::load_notes[n])
      $display("%s: load stall %s", name, hsl_tb_prf_pkg::load_notes[n]);
    end
    foreach (hsl_tb_mode_pkg::gaps[n])
      if (n >= hsl_tb_prf_pkg::gap_base) gaps += hsl_tb_mode_pkg::gaps[n];
    read_counter(env, PRF_MODE_WAIT, value);
    hsl_tb_log::check(
        value <= gaps, $sformatf(
        "%s: %0d mode dependency cycles in mode switch gaps of %0d cycles", name, value, gaps));
    read_counter(env, PRF_CQ_FULL, value);
    if (hsl_tb_prf_pkg::cq_full == 0)
      hsl_tb_log::equal(value, 0, {name, ": completion ring stall cycles, ring never full"});
    else
      hsl_tb_log::check(value <= hsl_tb_prf_pkg::cq_full + hsl_tb_prf_pkg::head_writes, $sformatf(
                        "%s: %0d completion ring stall cycles, ring full for %0d cycles with %0d CQ_HEAD writes",
                        name,
                        value,
                        hsl_tb_prf_pkg::cq_full,
                        hsl_tb_prf_pkg::head_writes
                        ));

    $display(
        "%s: probe counts: heap sum %0d, maximum %0d, full %0d, %0d inserts dropped, stalls 40 to 43: %0d %0d %0d %0d",
        name, hsl_tb_prf_pkg::heap_sum, hsl_tb_prf_pkg::heap_max, hsl_tb_prf_pkg::heap_full,
        hsl_tb_prf_pkg::heap_drops, hsl_tb_prf_pkg::gpf_wait, hsl_tb_prf_pkg::spad_wait,
        hsl_tb_prf_pkg::glb_wait, hsl_tb_prf_pkg::load_wait);
  endtask

  // ==========================================================================
  // TESTS
  // ==========================================================================

  // A two-entry completion ring that the host leaves full while the jobs behind the
  // first one finish. The block must write nothing into the full ring, and counter 45
  // must count the wait.
  class top_cq_full extends hsl_tb_test;
    localparam int JOBS = 3;
    localparam int HOLD_CYCLES = 2000;

    function new();
      super.new("top_cq_full");
      watchdog_cycles = 800_000;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_tb_job jobs[$];
      bit [255:0] entry;
      bit [31:0] data;
      longint value;
      longint waited = 0;
      for (int n = 0; n < JOBS; n++) jobs.push_back(case_job(env, cases.line()));
      env.setup(2'b00, 4, 1);
      env.regs.write_ok(12'h070, 1);
      env.submit(jobs);

      // every job finishes while the first entry stays unread
      while (hsl_tb_prf_pkg::job_results < JOBS && waited < 600_000) begin
        env.wait_cycles(16);
        waited += 16;
      end
      hsl_tb_log::equal(hsl_tb_prf_pkg::job_results, JOBS, {name, ": job results before the hold"});
      env.wait_cycles(HOLD_CYCLES);
      entry = env.mem.read_word(env.host.cq_base);
      hsl_tb_log::equal(entry[56], env.host.phase, {name, ": first entry written"});
      hsl_tb_log::equal(env.monitor.write_bytes[7], 32, {
                        name, ": completion bytes with the ring full"});
      env.regs.read_ok(12'h00C, data);
      hsl_tb_log::equal(data[2], 1, {name, ": STATUS.CQ_FULL with an entry waiting"});
      env.regs.expect_reg(12'h050, 1, {name, ": CQ_TAIL with the ring full"});

      // the host takes one entry at a time, so the ring fills again after each write
      env.collect(jobs, name, 200_000);
      check_event_counters(env, name);
      read_counter(env, 45, value);
      hsl_tb_log::check(
          value >= HOLD_CYCLES, $sformatf(
          "%s: %0d completion ring stall cycles over a hold of %0d", name, value, HOLD_CYCLES));
    endtask
  endclass
endpackage
