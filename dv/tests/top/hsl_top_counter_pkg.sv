// Row busy, heap and stall counters against the events counted by the bound probes.
package hsl_top_counter_pkg;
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
  // mode switch gaps that hsl_tb_mode_probe records. Counter 45 is exact only while
  // the completion ring never fills.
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
      $display("%s: %0d cycles with any allocation waiting", name, hsl_tb_prf_pkg::spad_wait_any);
    read_counter(env, PRF_GLB_WAIT, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::glb_wait, {name, ": buffer grant wait cycles"});
    read_counter(env, PRF_LOAD_WAIT, value);
    hsl_tb_log::equal(value, hsl_tb_prf_pkg::load_wait, {name, ": load wait cycles"});
    if (value != hsl_tb_prf_pkg::load_wait) begin
      $display("%s: %0d load wait cycles without the handshake cycles", name,
               hsl_tb_prf_pkg::load_wait_open);
      foreach (hsl_tb_prf_pkg::load_notes[n])
      $display("%s: load stall %s", name, hsl_tb_prf_pkg::load_notes[n]);
    end
    foreach (hsl_tb_mode_pkg::gaps[n]) gaps += hsl_tb_mode_pkg::gaps[n];
    read_counter(env, PRF_MODE_WAIT, value);
    hsl_tb_log::check(
        value <= gaps, $sformatf(
        "%s: %0d mode dependency cycles in mode switch gaps of %0d cycles", name, value, gaps));
    read_counter(env, PRF_CQ_FULL, value);
    if (hsl_tb_prf_pkg::cq_full == 0)
      hsl_tb_log::equal(value, 0, {name, ": completion ring full cycles, ring never full"});
    else
      hsl_tb_log::check(value <= hsl_tb_prf_pkg::cq_full, $sformatf(
                        "%s: %0d completion ring stall cycles, ring full for %0d",
                        name,
                        value,
                        hsl_tb_prf_pkg::cq_full
                        ));

    $display(
        "%s: probe counts: heap sum %0d, maximum %0d, full %0d, %0d inserts dropped, stalls 40 to 43: %0d %0d %0d %0d",
        name, hsl_tb_prf_pkg::heap_sum, hsl_tb_prf_pkg::heap_max, hsl_tb_prf_pkg::heap_full,
        hsl_tb_prf_pkg::heap_drops, hsl_tb_prf_pkg::gpf_wait, hsl_tb_prf_pkg::spad_wait,
        hsl_tb_prf_pkg::glb_wait, hsl_tb_prf_pkg::load_wait);
  endtask
endpackage
