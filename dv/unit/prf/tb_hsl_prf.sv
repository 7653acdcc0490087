// Random events into hsl_prf against a counter model read through the index port.
`timescale 1ns / 1ps

// Counter model. Events are taken one cycle after they are driven and counted
// the cycle after, and a read returns the count at the cycle of the index.
class prf_model #(
    int ROWS = 16
);
  localparam int COUNTERS = 64;
  localparam int MODE_CHAIN = 0;
  localparam int MODE_ALIGN = 1;
  localparam int MODE_EDIT = 2;
  localparam int BEAT_BYTES = 32;

  typedef struct {
    bit        clear;
    bit        freeze;
    bit        job_done;
    bit        cq_full;
    bit        rd_beat;
    bit [3:0]  rd_class;
    bit        wr_beat;
    bit [3:0]  wr_class;
    bit        conflict;
    bit [15:0] row_busy;
    bit        lc_anchor;
    bit [1:0]  mode;
    bit [8:0]  heap_occ;
    bit        heap_full;
    bit        ring_wait;
    bit [5:0]  stall;
    bit        issue;
    bit [1:0]  issue_mode;
    bit        tile_done;
  } events_t;

  bit      [63:0] count      [COUNTERS];
  events_t        held;
  bit             held_valid;
  int             mode_wait;
  bit      [ 1:0] issue_last;
  bit             issue_seen;

  // The event registers leave reset empty with the array idle, and the cycle
  // counter runs from the first edge.
  function void reset();
    foreach (count[n]) count[n] = 0;
    held = '{default: 0};
    held.mode = 2'd3;
    held.issue_mode = 2'd3;
    held_valid = 1;
    mode_wait = 0;
    issue_last = 2'd3;
    issue_seen = 0;
  endfunction

  // Counter 44 takes the stall cycles of a gap between two array issues, in
  // one step at the second issue and only if its mode differs from the first.
  function void track_issues(events_t ev);
    if (ev.clear || ev.issue) mode_wait = 0;
    else if (ev.stall[4] && mode_wait != 16'hFFFF) mode_wait++;
    if (ev.issue) begin
      issue_last = ev.issue_mode;
      issue_seen = 1;
    end
  endfunction

  function void apply(events_t ev);
    if (ev.clear) begin
      foreach (count[n]) count[n] = 0;
      track_issues(ev);
      return;
    end
    if (ev.freeze) begin
      track_issues(ev);
      return;
    end
    for (int c = 0; c < 10; c++) begin
      if (ev.rd_beat && ev.rd_class == c) count[c] += BEAT_BYTES;
      if (ev.wr_beat && ev.wr_class == c) count[c] += BEAT_BYTES;
    end
    for (int r = 0; r < ROWS; r++) begin
      if (ev.row_busy[r] && (ev.mode == MODE_ALIGN || ev.mode == MODE_EDIT)) count[16+r]++;
    end
    count[32] += ev.heap_occ;
    if (ev.heap_occ > count[33]) count[33] = ev.heap_occ;
    if (ev.heap_full) count[34]++;
    count[35]++;
    if (ev.lc_anchor) count[36]++;
    if (ev.mode == MODE_CHAIN) count[37]++;
    if (ev.mode == MODE_ALIGN) count[38]++;
    if (ev.mode == MODE_EDIT) count[39]++;
    for (int s = 0; s < 6; s++) begin
      if (s == 4) continue;
      if (ev.stall[s] || (s == 1 && ev.ring_wait) || (s == 2 && ev.conflict) ||
          (s == 5 && ev.cq_full))
        count[40+s]++;
    end
    if (ev.issue && issue_seen && ev.issue_mode != issue_last) count[44] += mode_wait;
    track_issues(ev);
    if (ev.tile_done) count[46]++;
    if (ev.job_done) count[47]++;
  endfunction

  // Called at every rising edge with the inputs of the cycle that ends.
  function void edge_step(events_t ev);
    if (held_valid) apply(held);
    held = ev;
    held_valid = 1;
  endfunction
endclass

class prf_stimulus;
  rand int unsigned event_pct;
  rand int unsigned clear_per_mille;
  rand int unsigned freeze_pct;
  constraint c_rates {
    event_pct inside {[0 : 100]};
    clear_per_mille inside {[0 : 5]};
    freeze_pct inside {[0 : 30]};
  }
endclass

module tb_hsl_prf #(
    parameter int ROWS = 16
);
  localparam int WATCHDOG_CYCLES = 400000;

  logic            clk = 1'b0;
  logic            rst_n;
  logic [     5:0] index;
  logic [    63:0] value;
  logic            clear;
  logic            freeze;
  logic            job_done;
  logic            cq_full;
  logic            rd_beat;
  logic [     3:0] rd_class;
  logic            wr_beat;
  logic [     3:0] wr_class;
  logic            conflict;
  logic [ROWS-1:0] row_busy;
  logic            lc_anchor;
  logic [     1:0] mode;
  logic [     8:0] heap_occ;
  logic            heap_full;
  logic            ring_wait;
  logic [     5:0] stall;
  logic            issue;
  logic [     1:0] issue_mode;
  logic            tile_done;

  always #5 clk = ~clk;

  hsl_prf #(
      .ROWS(ROWS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_prf_index    (index),
      .prf_cmd_value    (value),
      .cmd_prf_clear    (clear),
      .cmd_prf_freeze   (freeze),
      .cmd_prf_job_done (job_done),
      .cmd_prf_cq_full  (cq_full),
      .dma_prf_rd_beat  (rd_beat),
      .dma_prf_rd_class (rd_class),
      .dma_prf_wr_beat  (wr_beat),
      .dma_prf_wr_class (wr_class),
      .glb_prf_conflict (conflict),
      .pea_prf_row_busy (row_busy),
      .pea_prf_lc_anchor(lc_anchor),
      .pea_prf_mode     (mode),
      .gpf_prf_heap_occ (heap_occ),
      .gpf_prf_heap_full(heap_full),
      .spad_prf_ring_wait(ring_wait),
      .seq_prf_stall     (stall),
      .seq_prf_issue     (issue),
      .seq_prf_issue_mode(issue_mode),
      .seq_prf_tile_done (tile_done)
  );

  prf_model #(ROWS) model;
  prf_stimulus stim;
  int errors = 0;
  int cycle = 0;
  int reads = 0;
  int nonzero_reads = 0;
  int high_reads = 0;
  int mode_wait_reads = 0;
  bit [63:0] expect_value;
  bit expect_valid = 0;
  int expect_index;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  function automatic prf_model#(ROWS)::events_t current_events();
    prf_model #(ROWS)::events_t ev;
    ev.clear = clear;
    ev.freeze = freeze;
    ev.job_done = job_done;
    ev.cq_full = cq_full;
    ev.rd_beat = rd_beat;
    ev.rd_class = rd_class;
    ev.wr_beat = wr_beat;
    ev.wr_class = wr_class;
    ev.conflict = conflict;
    ev.row_busy = 16'(row_busy);
    ev.lc_anchor = lc_anchor;
    ev.mode = mode;
    ev.heap_occ = heap_occ;
    ev.heap_full = heap_full;
    ev.ring_wait = ring_wait;
    ev.stall = stall;
    ev.issue = issue;
    ev.issue_mode = issue_mode;
    ev.tile_done = tile_done;
    return ev;
  endfunction

  function automatic bit pick(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  task automatic drive_random(int unsigned pct, int unsigned clear_per_mille,
                              int unsigned freeze_pct);
    clear = ($urandom_range(999) < clear_per_mille);
    freeze = pick(freeze_pct);
    job_done = pick(pct / 4);
    cq_full = pick(pct / 2);
    rd_beat = pick(pct);
    rd_class = 4'($urandom_range(11));
    wr_beat = pick(pct);
    wr_class = pick(50) ? rd_class : 4'($urandom_range(11));
    conflict = pick(pct / 2);
    for (int r = 0; r < ROWS; r++) row_busy[r] = pick(pct);
    lc_anchor = pick(pct);
    mode = 2'($urandom_range(3));
    heap_occ = pick(pct) ? 9'($urandom_range(256)) : 9'd0;
    if (pick(5)) heap_occ = 9'($urandom_range(511));
    heap_full = pick(pct / 3);
    ring_wait = pick(pct / 2);
    stall = 6'($urandom);
    if (!pick(pct)) stall = '0;
    // issues come in runs of one mode, with a switch now and then
    issue = pick(pct / 5);
    if (pick(20)) issue_mode = 2'($urandom_range(2));
    tile_done = pick(pct / 3);
    index = 6'($urandom_range(63));
  endtask

  // One cycle: drive at the falling edge, check just before the rising edge.
  task automatic step(int unsigned pct, int unsigned clear_per_mille, int unsigned freeze_pct);
    @(negedge clk);
    drive_random(pct, clear_per_mille, freeze_pct);
    #4;
    if (expect_valid) begin
      reads++;
      if (value !== expect_value) begin
        $display("FAIL: counter %0d read %h, expected %h at cycle %0d", expect_index, value,
                 expect_value, cycle);
        errors++;
      end
      if (expect_value != 0) nonzero_reads++;
      if (expect_value != 0 && expect_index == 44) mode_wait_reads++;
      if (expect_value[63:16] != 0) high_reads++;
    end
    // The index of this cycle is read against the count before this edge.
    expect_value = model.count[index];
    expect_index = index;
    expect_valid = rst_n;
    @(posedge clk);
    if (rst_n) model.edge_step(current_events());
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    issue_mode = 2'd0;
    drive_random(0, 0, 0);
    clear = 0;
    freeze = 0;
    expect_valid = 0;
    model.reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  initial begin
    model = new();
    stim  = new();
    apply_reset();

    // BUSY TRAFFIC, CARRIES INTO THE HIGH PART
    repeat (3000) step(100, 0, 0);

    // RANDOM PHASES WITH CLEAR AND FREEZE
    repeat (20) begin
      if (!stim.randomize()) begin
        $display("FAIL: randomize");
        errors++;
      end
      repeat (1000) step(stim.event_pct, stim.clear_per_mille, stim.freeze_pct);
    end

    // RESET UNDER TRAFFIC
    apply_reset();
    repeat (2000) step(80, 1, 10);

    if (mode_wait_reads < 20) begin
      $display("FAIL: only %0d nonzero reads of counter 44", mode_wait_reads);
      errors++;
    end
    if (high_reads < 20) begin
      $display("FAIL: only %0d reads above 16 bits", high_reads);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_hsl_prf ROWS=%0d, %0d reads, %0d nonzero, %0d above 16 bits",
          ROWS,
          reads,
          nonzero_reads,
          high_reads
      );
    else $error("FAIL: tb_hsl_prf with %0d errors", errors);
    $finish;
  end
endmodule
