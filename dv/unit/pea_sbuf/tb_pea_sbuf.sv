// Random items and diagonals through the extension lanes and sequence buffer of one PE row.
`timescale 1ns / 1ps

// One pass: the start of every diagonal and what the reference expects of it.
class sbuf_pass;
  int h[12];
  int v[12];
  int expected[12];
  int got[12];
  int lane_reads;  // lane reads of the window rule
  int fills;  // windows that miss, with or without a read
  int steps;  // compare cycles of the slowest lane without waits
  bit first;  // first pass after a take
  bit abandon;  // the row drops the pass in its second cycle
  int slot;
endclass

module tb_pea_sbuf #(
    parameter int ITEMS = 24
);
  timeunit 1ns; timeprecision 1ps;

  localparam int PES = 12;
  localparam int LANES = 4;
  localparam int DIAGS = 3;
  localparam int MAX_BASES = 2048;
  localparam int WATCHDOG = 3000000;
  localparam int NULL_OFFSET = -16384;

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  // DUT
  logic              rst_n;
  logic              sbuf_we;
  logic              sbuf_path;
  logic              sbuf_slot;
  logic [       3:0] sbuf_addr;
  logic [     255:0] sbuf_data;
  logic              read_slot;
  logic              take;
  logic [      11:0] q_len;
  logic [      11:0] p_len;
  logic              start;
  logic              start_q;
  logic              extending;
  logic [16*PES-1:0] lane_m;
  logic [18*PES-1:0] lane_query;
  logic              done;
  logic [   PES-1:0] fix;
  logic [16*PES-1:0] fix_offset;

  hsl_pea_row_ext u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .sbuf_we   (sbuf_we),
      .sbuf_path (sbuf_path),
      .sbuf_slot (sbuf_slot),
      .sbuf_addr (sbuf_addr),
      .sbuf_data (sbuf_data),
      .read_slot (read_slot),
      .take      (take),
      .q_len     (q_len),
      .p_len     (p_len),
      .start     (start),
      .extending (extending),
      .lane_m    (lane_m),
      .lane_query(lane_query),
      .done      (done),
      .fix       (fix),
      .fix_offset(fix_offset)
  );

  // RAM PORT PROBE
  logic       ram_read;
  logic [5:0] ram_addr;

  assign ram_read = u_dut.u_sbuf.u_ram.en && !u_dut.u_sbuf.u_ram.we;
  assign ram_addr = u_dut.u_sbuf.u_ram.addr;

  // SEQUENCES
  // Bases as written into each slot, side 0 query and side 1 path. Words past
  // an item's end keep what older items left there.
  logic [1:0] slot_bases           [    2] [2] [MAX_BASES];
  int         item_q_len           [    2];
  int         item_p_len           [    2];

  // Window model: the lower chunk of every lane side.
  int         model_chunk          [LANES] [2];

  int         errors = 0;
  int         cycles = 0;
  int         passes_checked = 0;
  int         passes_timed = 0;
  int         model_fills = 0;
  int         model_reads = 0;
  int         jumps_two = 0;
  int         steps_seen = 0;
  int         end_reads = 0;
  int         same_cycle_takes = 0;
  int         writes_in_pass = 0;
  int         long_runs = 0;
  int         passes_dropped = 0;
  int         design_reads = 0;
  int         reset_items = 0;
  bit         finished = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG && !finished) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // REFERENCE
  function automatic bit base_equal(int slot, int x, int y);
    return slot_bases[slot][1][x] == slot_bases[slot][0][y];
  endfunction

  function automatic bit skipped(int h, int v, int slot);
    return h < 0 || h >= item_p_len[slot] || v >= item_q_len[slot];
  endfunction

  // Plain run of equal bases from (h, v), base by base.
  function automatic int extend(int slot, int h, int v);
    int n;
    if (skipped(h, v, slot)) return h;
    n = 0;
    while (h + n < item_p_len[slot] && v + n < item_q_len[slot] && base_equal(
        slot, h + n, v + n
    ))
    n++;
    return h + n;
  endfunction

  // Reads of one window access by the rule of the specification.
  function automatic int window_access(int lane, int side, int x, int length, sbuf_pass p);
    int lower;
    int target;
    int reads;
    lower = model_chunk[lane][side];
    if (x >= 64 * lower && (x <= 64 * lower + 112 || (lower + 2) * 64 >= length)) return 0;
    target = x / 64;
    if (target == lower + 1) begin
      reads = ((target + 1) * 64 < length) ? 1 : 0;
      steps_seen++;
    end else if (target % 2 == 0) begin
      reads = 1;
    end else begin
      reads = ((target + 1) * 64 < length) ? 2 : 1;
      if (reads == 2) jumps_two++;
    end
    if ((target + 1) * 64 >= length) end_reads++;
    model_chunk[lane][side] = target;
    p.fills++;
    return reads;
  endfunction

  // Walks every lane through its diagonals as 16-base compares.
  function automatic void model_pass(sbuf_pass p);
    int lane_steps;
    p.lane_reads = 0;
    p.fills = 0;
    p.steps = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_steps = 0;
      for (int d = lane * DIAGS; d < lane * DIAGS + DIAGS; d++) begin
        int h;
        int v;
        int run;
        h = p.h[d];
        v = p.v[d];
        p.expected[d] = extend(p.slot, h, v);
        p.got[d] = -1000000;
        while (1) begin
          lane_steps++;
          if (skipped(h, v, p.slot)) break;
          p.lane_reads += window_access(lane, 0, v, item_q_len[p.slot], p);
          p.lane_reads += window_access(lane, 1, h, item_p_len[p.slot], p);
          run = 0;
          while (run < 16 && h + run < item_p_len[p.slot] && v + run < item_q_len[p.slot] &&
                 base_equal(
              p.slot, h + run, v + run
          ))
          run++;
          if (run < 16) break;
          if (item_p_len[p.slot] - h <= 16 || item_q_len[p.slot] - v <= 16) break;
          h += 16;
          v += 16;
          long_runs++;
        end
      end
      if (lane_steps > p.steps) p.steps = lane_steps;
    end
    model_reads += p.lane_reads;
    model_fills += p.fills;
  endfunction

  // ITEMS
  // Directed items first: an empty side right after reset, two short items
  // with a full item written into the freed slot from the take, then
  // identical sides ending on and around chunk and word boundaries, and an
  // item whose last pass the row drops.
  localparam int DIRECTED = 18;
  localparam int DIRECTED_Q[DIRECTED] = '{
      100,
      0,
      100,
      100,
      2048,
      1,
      16,
      63,
      64,
      112,
      113,
      127,
      128,
      129,
      1,
      2048,
      0,
      700
  };
  localparam int DIRECTED_P[DIRECTED] = '{
      0,
      100,
      100,
      100,
      2048,
      1,
      16,
      63,
      64,
      112,
      113,
      127,
      128,
      129,
      2048,
      1,
      0,
      700
  };
  localparam bit DIRECTED_SAME[DIRECTED] = '{0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0};
  localparam int BURST_ITEM = 4;  // written in one burst from the take of item 3
  localparam int DROP_ITEM = 17;

  int item_shift[2];

  function automatic int pick_length();
    int roll;
    roll = $urandom_range(0, 19);
    case (roll)
      0: return 0;
      1: return MAX_BASES;
      2: return MAX_BASES - 1;
      3: return 64 * $urandom_range(1, 31) + $urandom_range(0, 2) - 1;
      4, 5, 6: return $urandom_range(1, 128);
      7: return $urandom_range(1900, MAX_BASES);
      default: return $urandom_range(129, MAX_BASES);
    endcase
  endfunction

  // The query copies the path at a shift with a few substitutions, so some
  // diagonals run for hundreds of bases.
  function automatic void make_item(int slot, int n);
    int shift;
    int rate;
    item_p_len[slot] = pick_length();
    item_q_len[slot] = ($urandom_range(0, 3) == 0) ? pick_length() :
        item_p_len[slot] + $urandom_range(0, 40) - 20;
    if (item_q_len[slot] < 0) item_q_len[slot] = 0;
    if (item_q_len[slot] > MAX_BASES) item_q_len[slot] = MAX_BASES;
    shift = $urandom_range(0, 60) - 30;
    rate  = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 40);
    if (n < DIRECTED) begin
      item_q_len[slot] = DIRECTED_Q[n];
      item_p_len[slot] = DIRECTED_P[n];
      if (DIRECTED_SAME[n]) begin
        shift = 0;
        rate  = 0;
      end
    end
    item_shift[slot] = shift;
    for (int i = 0; i < item_p_len[slot]; i++) slot_bases[slot][1][i] = 2'($urandom_range(0, 3));
    for (int i = 0; i < item_q_len[slot]; i++) begin
      if (i + shift >= 0 && i + shift < item_p_len[slot] && $urandom_range(0, 999) >= rate)
        slot_bases[slot][0][i] = slot_bases[slot][1][i+shift];
      else slot_bases[slot][0][i] = 2'($urandom_range(0, 3));
    end
  endfunction

  // FEEDER
  // Writes one item into a slot word by word with random gaps, while the
  // lanes read the other slot. The last word can be held back and written
  // in the cycle of the take.
  bit feed_busy = 0;
  bit feed_held = 0;
  logic [255:0] held_data;
  logic held_path;
  logic [3:0] held_addr;

  function automatic logic [255:0] side_word(int slot, int side, int word, int length);
    logic [255:0] data;
    data = '0;
    for (int b = 0; b < 128; b++) begin
      if (word * 128 + b < length) data[b*2+:2] = slot_bases[slot][side][word*128+b];
      else data[b*2+:2] = 2'($urandom_range(0, 3));
    end
    return data;
  endfunction

  task automatic feed_item(int slot, bit hold_last, bit force_burst);
    int words[2];
    int total;
    int written;
    bit burst;
    words[0] = (item_q_len[slot] + 127) / 128;
    words[1] = (item_p_len[slot] + 127) / 128;
    total = words[0] + words[1];
    written = 0;
    burst = force_burst || ($urandom_range(0, 2) == 0);
    for (int side = 0; side < 2; side++) begin
      for (int w = 0; w < words[side]; w++) begin
        written++;
        if (hold_last && written == total) begin
          held_data = side_word(slot, side, w, side ? item_p_len[slot] : item_q_len[slot]);
          held_path = side[0];
          held_addr = w[3:0];
          feed_held = 1;
        end else begin
          if (!burst) repeat ($urandom_range(0, 3)) @(posedge clk);
          @(posedge clk);
          sbuf_we   <= 1'b1;
          sbuf_path <= side[0];
          sbuf_slot <= slot[0];
          sbuf_addr <= w[3:0];
          sbuf_data <= side_word(slot, side, w, side ? item_p_len[slot] : item_q_len[slot]);
          @(posedge clk);
          sbuf_we <= 1'b0;
        end
      end
    end
    feed_busy = 0;
  endtask

  // PASSES
  // The main thread queues passes. The pass sequencer starts them as the row
  // would: straight from the done cycle of the previous pass, or after a
  // few cycles with or without the extend state.
  sbuf_pass pending                                                                           [$];
  sbuf_pass current;
  bit       running = 0;
  bit       overlap_q = 0;
  bit       next_ready_q = 0;
  int       start_cycle;
  int       linger;
  int       reads_in_pass = 0;
  int       reads_since_take = 0;
  int       item_slot = 0;
  bit       stale = 1;  // reads of a dropped pass or from before a reset, until the next take

  assign start = start_q || (running && overlap_q && done && extending && next_ready_q);

  task automatic check_pass(sbuf_pass p, int done_cycle);
    passes_checked++;
    for (int d = 0; d < PES; d++) begin
      if (p.got[d] != p.expected[d]) begin
        $display("FAIL: pass %0d diagonal %0d from (%0d, %0d) extended to %0d, expected %0d",
                 passes_checked, d, p.h[d], p.v[d], p.got[d], p.expected[d]);
        errors++;
      end
    end
    // A word that several sides wait for is read once, so a pass can need
    // fewer reads than its lanes would alone, never more.
    if (reads_in_pass > p.lane_reads) begin
      $display("FAIL: pass %0d made %0d lane reads, the window rule gives at most %0d",
               passes_checked, reads_in_pass, p.lane_reads);
      errors++;
    end
    design_reads += reads_in_pass;
    // Without a miss the slowest lane sets the length of the pass exactly.
    if (done_cycle - p.steps - 1 < start_cycle ||
        (p.fills == 0 && !p.first && done_cycle - start_cycle != p.steps + 1)) begin
      $display("FAIL: pass %0d took %0d cycles for %0d compare steps and %0d misses",
               passes_checked, done_cycle - start_cycle - 1, p.steps, p.fills);
      errors++;
    end
    if (p.fills == 0 && !p.first) passes_timed++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      overlap_q <= 1'b0;
      start_q <= 1'b0;
      extending <= 1'b0;
      next_ready_q <= 1'b0;
    end else begin
      next_ready_q <= (pending.size() > (start ? 1 : 0));

      // Reads: two word-0 loads after every take, then lane reads.
      if (ram_read && !stale) begin
        if (ram_addr[5] != item_slot[0]) begin
          $display("FAIL: read of slot %0d while the item is in slot %0d", ram_addr[5], item_slot);
          errors++;
        end
        if (reads_since_take < 2) begin
          if (ram_addr[3:0] != 4'd0 || ram_addr[4] != reads_since_take[0]) begin
            $display("FAIL: load read %0d of an item at address %0d", reads_since_take, ram_addr);
            errors++;
          end
        end else begin
          reads_in_pass = reads_in_pass + 1;
        end
        reads_since_take = reads_since_take + 1;
      end
      if (take) begin
        reads_since_take = 0;
        reads_in_pass = 0;
        stale = 0;
      end
      if (sbuf_we && running) writes_in_pass++;

      // Extended offsets land in the lane banks.
      if (running) begin
        for (int d = 0; d < PES; d++) begin
          if (fix[d]) begin
            if (current.got[d] != -1000000) begin
              $display("FAIL: diagonal %0d fixed twice in pass %0d", d, passes_checked + 1);
              errors++;
            end
            current.got[d] = int'($signed(fix_offset[d*16+:16]));
            lane_m[d*16+:16] <= fix_offset[d*16+:16];
          end
        end
      end

      if (running && current.abandon && cycles - start_cycle >= 1) begin
        running   <= 1'b0;
        extending <= 1'b0;
        stale = 1;
        passes_dropped++;
      end else if (running && done && extending && !start) begin
        check_pass(current, cycles);
        running <= 1'b0;
        reads_in_pass = 0;
        linger = $urandom_range(0, 2);
      end

      if (start) begin
        if (running) begin
          check_pass(current, cycles);
          reads_in_pass = 0;
        end
        current = pending.pop_front();
        running   <= 1'b1;
        start_q   <= 1'b0;
        extending <= 1'b1;
        start_cycle = cycles;
        overlap_q <= ($urandom_range(0, 2) == 0);
        for (int d = 0; d < PES; d++) begin
          lane_m[d*16+:16]     <= 16'(current.h[d]);
          lane_query[d*18+:18] <= 18'(current.v[d]);
        end
      end else if (!running && !start_q && pending.size() != 0) begin
        // Linger in the extend state, then leave it, then start.
        if (linger > 0) begin
          linger = linger - 1;
          if (linger == 0) extending <= 1'b0;
        end else begin
          extending <= ($urandom_range(0, 1) == 0) ? extending : 1'b0;
          start_q   <= 1'b1;
        end
      end else if (!running && !start_q) begin
        extending <= 1'b0;
      end
    end
  end

  // DIAGONALS OF A PASS
  int sweep;

  function automatic void place_diagonal(sbuf_pass p, int d, int mode, int anchor);
    int slot;
    int h;
    int v;
    int kind;
    slot = p.slot;
    kind = $urandom_range(0, 9);
    case (mode)
      0: h = $urandom_range(0, MAX_BASES);  // anywhere, with jumps across words
      1: h = anchor + $urandom_range(0, 16) - 8;  // close to the lane's other diagonals
      2: h = sweep + $urandom_range(0, 24) - 12;  // moving forward pass by pass
      default: h = item_p_len[slot] - $urandom_range(1, 24);  // end of the path side
    endcase
    if (h < 0) h = $urandom_range(0, 10);
    if (kind < 5) v = h - item_shift[slot];  // the matching diagonal
    else if (kind < 8) v = h + $urandom_range(0, 20) - 10;
    else if (mode == 3) v = item_q_len[slot] - $urandom_range(1, 24);
    else v = $urandom_range(0, MAX_BASES);
    if (v < 0) v = $urandom_range(0, 40);
    // Now and then a null offset or a start past an end.
    case ($urandom_range(
        0, 24
    ))
      0: h = NULL_OFFSET;
      1: h = -$urandom_range(1, 200);
      2: h = item_p_len[slot] + $urandom_range(0, 20);
      3: v = item_q_len[slot] + $urandom_range(0, 20);
      default: ;
    endcase
    p.h[d] = h;
    p.v[d] = v;
  endfunction

  function automatic sbuf_pass make_pass(int slot, bit first);
    sbuf_pass p;
    int mode;
    int anchor;
    p = new();
    p.slot = slot;
    p.first = first;
    mode = $urandom_range(0, 7);
    if (mode > 3) mode = 2;
    sweep = sweep + $urandom_range(0, 40);
    if (sweep > item_p_len[slot]) sweep = $urandom_range(0, 64);
    for (int lane = 0; lane < LANES; lane++) begin
      anchor = $urandom_range(0, MAX_BASES);
      for (int d = lane * DIAGS; d < lane * DIAGS + DIAGS; d++) place_diagonal(p, d, mode, anchor);
    end
    if (first) begin
      p.h[0] = 0;
      p.v[0] = 0;
    end
    model_pass(p);
    return p;
  endfunction

  // Takes item n from its slot, queues the next item for the feeder and
  // runs the passes. The take follows the previous cycle's edge, so after a
  // reset it comes in the first cycle.
  task automatic run_item(int n, int slot, bit more);
    sbuf_pass p;
    int passes;
    item_slot = slot;
    while (feed_busy) @(posedge clk);
    if (n != DIRECTED + ITEMS) @(posedge clk);
    take      <= 1'b1;
    read_slot <= item_slot[0];
    if (feed_held) begin
      sbuf_we   <= 1'b1;
      sbuf_path <= held_path;
      sbuf_slot <= item_slot[0];
      sbuf_addr <= held_addr;
      sbuf_data <= held_data;
      feed_held = 0;
      same_cycle_takes++;
    end
    @(posedge clk);
    take    <= 1'b0;
    sbuf_we <= 1'b0;
    q_len   <= 12'(item_q_len[item_slot]);
    p_len   <= 12'(item_p_len[item_slot]);
    for (int lane = 0; lane < LANES; lane++) begin
      model_chunk[lane][0] = 0;
      model_chunk[lane][1] = 0;
    end
    sweep = 0;

    // The next item goes into the other slot while this one extends. The
    // item after the random ones holds back its last word for the reset case,
    // so it is drawn again until it has a word.
    if (more) begin
      do make_item(1 - item_slot, n + 1);
      while (n + 1 == DIRECTED + ITEMS && item_q_len[1-item_slot] + item_p_len[1-item_slot] == 0);
      feed_busy = 1;
      fork
        feed_item(1 - item_slot, (n + 1 == DIRECTED + ITEMS) || ($urandom_range(0, 2) == 0),
                  n + 1 == BURST_ITEM);
      join_none
    end

    if (n + 1 != BURST_ITEM) repeat ($urandom_range(0, 6)) @(posedge clk);
    passes = $urandom_range(8, 40);
    for (int k = 0; k < passes; k++) begin
      p = make_pass(item_slot, k == 0);
      p.abandon = (n == DROP_ITEM) && (k == passes - 1);
      pending.push_back(p);
      while (pending.size() > 1) @(posedge clk);
    end
    while (pending.size() != 0 || running || start_q) @(posedge clk);
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  // A pass of jumps on the last random item, for the reset to cut into.
  task automatic make_reset_pass(int n);
    sbuf_pass p;
    p = make_pass(n % 2, 1'b0);
    pending.push_back(p);
  endtask

  // TEST
  initial begin
    rst_n      = 1'b0;
    sbuf_we    = 1'b0;
    sbuf_path  = 1'b0;
    sbuf_slot  = 1'b0;
    sbuf_addr  = '0;
    sbuf_data  = '0;
    read_slot  = 1'b0;
    take       = 1'b0;
    q_len      = '0;
    p_len      = '0;
    lane_m     = '0;
    lane_query = '0;
    for (int s = 0; s < 2; s++) begin
      for (int side = 0; side < 2; side++) begin
        for (int i = 0; i < MAX_BASES; i++) slot_bases[s][side][i] = 2'($urandom_range(0, 3));
      end
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // The first item is written before anything runs.
    make_item(0, 0);
    feed_busy = 1;
    feed_item(0, 1'b0, 1'b0);

    for (int n = 0; n < DIRECTED + ITEMS; n++) begin
      run_item(n, n % 2, 1'b1);
    end

    // RESET IN A REFILL
    // The row is reset while a lane waits for a read, with the next item in
    // the other slot but for its last word, which is written in the first
    // cycle after reset together with the take.
    while (feed_busy) @(posedge clk);
    if (!feed_held) begin
      $display("FAIL: the item for the reset case was not held back");
      errors++;
    end
    make_reset_pass(DIRECTED + ITEMS - 1);
    while (!running) @(posedge clk);
    while ((u_dut.u_sbuf.need_lower_q | u_dut.u_sbuf.need_upper_q | u_dut.u_sbuf.wait_q) == '0 &&
           running)
    @(posedge clk);
    rst_n <= 1'b0;
    pending.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    reset_items++;
    run_item(DIRECTED + ITEMS, (DIRECTED + ITEMS) % 2, 1'b0);

    repeat (10) @(posedge clk);
    finished = 1;
    $display(
        "pea_sbuf: %0d items, %0d passes, %0d timed exactly, %0d window misses, %0d lane reads",
        DIRECTED + ITEMS + 1, passes_checked, passes_timed, model_fills, model_reads);
    $display(
        "pea_sbuf: %0d steps, %0d two-word jumps, %0d misses at a side's end, %0d 16-base runs",
        steps_seen, jumps_two, end_reads, long_runs);
    $display("pea_sbuf: %0d takes in the cycle of the last word, %0d feeder writes during passes",
             same_cycle_takes, writes_in_pass);
    $display("pea_sbuf: %0d passes dropped by the row, %0d items taken right after a reset",
             passes_dropped, reset_items);
    $display("pea_sbuf: %0d lane reads made in checked passes, the lanes alone would make %0d",
             design_reads, model_reads);
    if (errors == 0 && passes_checked > 0 && jumps_two > 0 && steps_seen > 0 && end_reads > 0 &&
        same_cycle_takes > 1 && writes_in_pass > 0 && passes_dropped == 1 && reset_items == 1)
      $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule
