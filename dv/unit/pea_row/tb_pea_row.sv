// Random alignment and edit-distance items through one PE row and the scratchpad.
`timescale 1ns / 1ps

interface pea_row_if (
    input logic clk
);
  logic         rst_n;
  logic [527:0] job_ctx                                           [3];
  logic         item_valid;
  logic         item_ready;
  logic [159:0] item;
  logic         sbuf_we;
  logic         sbuf_path;
  logic         sbuf_slot;
  logic [  3:0] sbuf_addr;
  logic [255:0] sbuf_data;
  logic         busy;
  logic         ed_valid;
  logic         ed_ready;
  logic [ 49:0] ed;
  logic         end_valid;
  logic         end_ready;
  logic [ 77:0] end_data;
  logic         tbk_req;
  logic [  2:0] tbk_region;
  logic [  6:0] tbk_addr;
  logic         free_valid;
  logic [  8:0] free_words;
  logic         alloc_valid;
  logic         alloc_ready;
  logic         alloc_overflow;
  logic [  7:0] alloc_words;
  logic         m_write;
endinterface

`include "pea_row_ref.svh"

// Writes the sequence slots and presents items in order.
class row_driver;
  virtual pea_row_if vif;

  function new(virtual pea_row_if vif);
    this.vif = vif;
  endfunction

  task write_side(bit slot, bit is_path, byte unsigned bases[$]);
    for (int w = 0; w < hsl_unit_pkg::sbuf_words(bases.size()); w++) begin
      @(posedge vif.clk);
      vif.sbuf_we   <= 1'b1;
      vif.sbuf_path <= is_path;
      vif.sbuf_slot <= slot;
      vif.sbuf_addr <= w[3:0];
      vif.sbuf_data <= hsl_unit_pkg::sbuf_word(bases, w);
    end
    @(posedge vif.clk);
    vif.sbuf_we <= 1'b0;
  endtask

  // Rank and pair come back with an edit-distance result, so both carry the ID.
  task send(row_item item, bit slot);
    write_side(slot, 1'b0, item.query);
    write_side(slot, 1'b1, item.path);
    @(posedge vif.clk);
    vif.item_valid <= 1'b1;
    vif.item <= hsl_unit_pkg::item_word(
        item.id, item.edit, item.query.size(), item.path.size(), item.slot, item.id[0]
    );
    do @(posedge vif.clk); while (!vif.item_ready);
    vif.item_valid <= 1'b0;
  endtask
endclass

// Checks every result against the expected queue and frees ring words like traceback would.
class row_scoreboard;
  virtual pea_row_if vif;
  row_expect expected[$];
  int errors = 0;
  int checked = 0;
  int overflows = 0;
  int item_words = 0;
  int last_words = 0;

  function new(virtual pea_row_if vif);
    this.vif = vif;
  endfunction

  function void check_ed(logic [49:0] ed);
    row_expect e;
    int id = ed[hsl_unit_pkg::HSL_EDR_ID_LSB+:16];
    int distance = ed[hsl_unit_pkg::HSL_EDR_DIST_LSB+:16];
    bit overflow = ed[hsl_unit_pkg::HSL_EDR_OVERFLOW_BIT];
    if (expected.size() == 0) begin
      $display("FAIL: unexpected edit-distance result");
      errors++;
      return;
    end
    e = expected.pop_front();
    checked++;
    if (!e.edit || id != e.id[15:0] || overflow != e.overflow ||
        (!e.overflow && distance != e.score)) begin
      $display("FAIL: item %0d edit result dist %0d ovf %0d, expected dist %0d ovf %0d", e.id,
               distance, overflow, e.score, e.overflow);
      errors++;
    end
    if (e.overflow) overflows++;
  endfunction

  function void check_end(logic [77:0] data);
    row_expect e;
    int id = data[hsl_unit_pkg::HSL_AEND_ID_LSB+:16];
    int score = data[hsl_unit_pkg::HSL_AEND_SCORE_LSB+:16];
    bit overflow = data[hsl_unit_pkg::HSL_AEND_OVERFLOW_BIT];
    int q_len = data[hsl_unit_pkg::HSL_AEND_Q_LEN_LSB+:hsl_unit_pkg::HSL_ITEM_LEN_W];
    int p_len = data[hsl_unit_pkg::HSL_AEND_P_LEN_LSB+:hsl_unit_pkg::HSL_ITEM_LEN_W];
    if (expected.size() == 0) begin
      $display("FAIL: unexpected alignment end");
      errors++;
      return;
    end
    e = expected.pop_front();
    checked++;
    if (e.edit || id != e.id[15:0] || overflow != e.overflow ||
        (!e.overflow && score != e.score) || q_len != e.q_len || p_len != e.p_len) begin
      $display("FAIL: item %0d end score %0d ovf %0d, expected score %0d ovf %0d", e.id, score,
               overflow, e.score, e.overflow);
      errors++;
    end
    if (e.overflow) overflows++;
    last_words = item_words;
  endfunction
endclass

module tb_pea_row #(
    parameter int PATH_END = 0,
    parameter int STEAL = 0,
    parameter int ROUND = 0
);
  timeunit 1ns; timeprecision 1ps;

  localparam int ITEMS = ROUND ? 0 : PATH_END ? 40 : 120;
  localparam int WATCHDOG = 4000000;

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  pea_row_if vif (.clk(clk));

  // DUT
  logic slot_lost;

  hsl_unit_rows #(
      .ROWS   (1),
      .WALKERS(1)
  ) u_rows (
      .clk           (clk),
      .rst_n         (vif.rst_n),
      .cmd_job_ctx   ({vif.job_ctx[2], vif.job_ctx[1], vif.job_ctx[0]}),
      .item_valid    (vif.item_valid),
      .item_ready    (vif.item_ready),
      .item          (vif.item),
      .sbuf_we       (vif.sbuf_we),
      .sbuf_path     (vif.sbuf_path),
      .sbuf_slot     (vif.sbuf_slot),
      .sbuf_addr     (vif.sbuf_addr),
      .sbuf_data     (vif.sbuf_data),
      .busy          (vif.busy),
      .ed_valid      (vif.ed_valid),
      .ed_ready      (vif.ed_ready),
      .ed            (vif.ed),
      .end_valid     (vif.end_valid),
      .end_ready     (vif.end_ready),
      .end_data      (vif.end_data),
      .alloc_valid   (vif.alloc_valid),
      .alloc_ready   (vif.alloc_ready),
      .alloc_overflow(vif.alloc_overflow),
      .alloc_words   (vif.alloc_words),
      .m_write       (vif.m_write),
      .slot_lost     (slot_lost),
      .tbk_req       (vif.tbk_req),
      .tbk_row       (4'd0),
      .tbk_region    (vif.tbk_region),
      .tbk_addr      (vif.tbk_addr),
      .tbk_rvalid    (),
      .tbk_rdata     (),
      .free_valid    (vif.free_valid),
      .free_row      (4'd0),
      .free_words    (vif.free_words)
  );

  // TEST
  penalties      pens      [3];
  row_driver     driver;
  row_scoreboard scoreboard;
  int            cycles = 0;
  int            busy_cycles = 0;
  int            passes = 0;
  int            words_item = 0;
  bit            done = 0;
  int            last_write = 0;
  int            steady_passes = 0;
  int            steady_cycles = 0;
  int            stolen = 0;
  int            steady_stolen = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (vif.rst_n && vif.busy) busy_cycles <= busy_cycles + 1;
    // Cycles in which a traceback read took the row's bank slot.
    if (vif.rst_n && slot_lost) stolen <= stolen + 1;
    if (vif.rst_n && vif.m_write) begin
      passes <= passes + 1;
      last_write <= cycles;
      stolen <= 0;
      // Pass-to-pass interval inside one score, the row's steady rate.
      if (u_rows.g_row[0].u_row.u_row.wpass_q != 0) begin
        steady_passes <= steady_passes + 1;
        steady_cycles <= steady_cycles + (cycles - last_write);
        steady_stolen <= steady_stolen + stolen;
      end
    end
  end

  hsl_unit_watchdog #(
      .LIMIT(WATCHDOG)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b0),
      .done    (done)
  );

  // TRACEBACK READS
  // With STEAL set, each compute of the row starts a burst of up to three
  // traceback reads in one of the five cycles after it, so every cycle of a
  // round and the first of the next one lose their slot in turn.
  int since_compute = 0;
  int burst_at = 0;
  int burst_len = 0;

  function automatic bit steal_now();
    if (ROUND) return 1'b0;
    if (!STEAL) return ($urandom_range(0, 9) == 0);
    return (since_compute >= burst_at) && (since_compute < burst_at + burst_len);
  endfunction

  // SECOND-TO-LAST PASSES
  // Counts the passes that end a score but one, in scores of two or three
  // passes, whose extension ran past the shortest one seen, so a long run
  // met the write of the pass before the last (review case RR-1).
  int extend_cycles = 0;
  int shortest_extend = 1000;
  int late_long_runs = 0;
  bit extending = 0;

  // Results, ring frees and traceback-priority stalls.
  always @(posedge clk) begin
    if (STEAL && u_rows.g_row[0].u_row.row_compute) begin
      since_compute = 1;
      burst_at      = $urandom_range(1, 5);
      burst_len     = $urandom_range(0, 3);
    end else begin
      since_compute = since_compute + 1;
    end
    if (vif.rst_n && scoreboard != null) begin
      vif.free_valid <= 1'b0;
      if (vif.alloc_valid && vif.alloc_ready && !vif.alloc_overflow) begin
        words_item = words_item + vif.alloc_words;
      end
      if (vif.ed_valid && vif.ed_ready) scoreboard.check_ed(vif.ed);
      if (vif.end_valid && vif.end_ready) begin
        scoreboard.check_end(vif.end_data);
        vif.free_valid <= 1'b1;
        vif.free_words <= words_item[8:0];
        words_item = 0;
      end
      vif.ed_ready   <= ($urandom_range(0, 3) != 0);
      vif.end_ready  <= ($urandom_range(0, 3) != 0);
      vif.tbk_req    <= steal_now();
      vif.tbk_region <= $urandom_range(0, 4);
      vif.tbk_addr   <= $urandom_range(0, 127);
    end
  end

  // PATH END CASES
  // One side ends inside a compare window while the other runs on with base
  // A, which is what the zero fill past the written bases reads as. A lane
  // that gets the remaining length of the short side wrong runs past its end.
  localparam int END_LENGTHS[8] = '{17, 20, 31, 33, 47, 100, 130, 200};
  localparam int END_TAILS[4] = '{1, 5, 14, 30};

  localparam int ROUND_ITEMS = 12;

  function automatic int directed_count();
    return ROUND ? ROUND_ITEMS : PATH_END ? 2 * 8 * 4 : 0;
  endfunction

  // ROUND ITEMS
  // Substitutions every few bases with one long match, in both modes. The
  // scores grow through one, two and three passes, and the long match lies
  // on the main diagonal, which is in the second-to-last pass of a score of
  // two or three passes (review case RR-1). Sides stay within 128 bases, so
  // no lane misses, and no traceback read is made. Job slot 1 has random
  // penalties, so it is left out.

  function automatic void round_item(row_item item, int n);
    int spacing;
    int run;
    int run_at;
    item.edit = n[0];
    item.slot = 2 * ((n / 2) % 2);
    spacing = item.edit ? 4 + (n / 2) % 3 : 8 + 2 * ((n / 2) % 3);
    run = 24 + 16 * ((n / 2) % 4);
    run_at = (n % 4 < 2) ? 8 : 120 - run - 4;
    item.path.delete();
    item.query.delete();
    for (int i = 0; i < 120; i++) item.path.push_back($urandom_range(0, 3));
    for (int i = 0; i < 120; i++) begin
      bit in_run;
      in_run = (i >= run_at) && (i < run_at + run);
      if (!in_run && (i % spacing == spacing - 1)) item.query.push_back((item.path[i] + 1) % 4);
      else item.query.push_back(item.path[i]);
    end
  endfunction

  // ROUND CHECK
  // Each compute is matched with the model's pass list of the item, and the
  // cycles to the next compute of the same score must equal the round length.
  row_rounds rounds;
  int compute_at[$];
  int round_checks[2][3];  // per mode, scores of 2, 3 and more passes
  int round_long_second_last[2];
  int round_errors = 0;

  always @(posedge clk) begin
    if (ROUND && vif.rst_n && u_rows.g_row[0].u_row.row_compute) compute_at.push_back(cycles);
  end

  function automatic void check_rounds(int id, bit edit);
    if (compute_at.size() != rounds.round.size()) begin
      $display("FAIL: item %0d computed %0d passes, the model gives %0d", id, compute_at.size(),
               rounds.round.size());
      round_errors++;
      return;
    end
    for (int i = 0; i + 1 < compute_at.size(); i++) begin
      int seen;
      int bucket;
      if (rounds.round[i] == 0) continue;
      seen = compute_at[i+1] - compute_at[i];
      bucket = (rounds.passes_of[i] > 3) ? 2 : rounds.passes_of[i] - 2;
      round_checks[edit][bucket]++;
      if (rounds.pass_of[i] == rounds.passes_of[i] - 2 && rounds.round[i] > 4 && bucket < 2)
        round_long_second_last[edit]++;
      if (seen != rounds.round[i]) begin
        $display("FAIL: item %0d pass %0d of %0d round %0d cycles, expected %0d (largest lane %0d)",
                 id, rounds.pass_of[i], rounds.passes_of[i], seen, rounds.round[i],
                 rounds.lane_cycles[i]);
        round_errors++;
      end
    end
  endfunction

  function automatic void path_end_item(row_item item, int n);
    int length;
    int tail;
    bit path_short;
    length = END_LENGTHS[(n / 4) % 8];
    tail = END_TAILS[n % 4];
    path_short = (n < 32) || (n % 2 == 0);
    item.edit = n[0] ^ n[3];
    item.slot = n % 3;
    item.path.delete();
    item.query.delete();
    for (int i = 0; i < length; i++) begin
      // No A in the shared part, so the tail is never a shifted match.
      item.path.push_back($urandom_range(1, 3));
      item.query.push_back(item.path[i]);
    end
    for (int i = 0; i < tail; i++) begin
      if (path_short) item.query.push_back(0);
      else item.path.push_back(0);
    end
  endfunction

  function automatic logic [527:0] context_word(penalties pen);
    return hsl_unit_pkg::job_context(pen.x, pen.o1, pen.e1, pen.o2, pen.e2);
  endfunction

  initial begin
    row_item   item;
    row_expect e;
    int        seed_words;

    pens[0] = new(4, 6, 2, 24, 1);
    pens[1] = new($urandom_range(1, 8), $urandom_range(0, 10), $urandom_range(1, 4),
                  $urandom_range(10, 30), 1);
    pens[2] = new(2, 4, 2, 12, 1);
    for (int s = 0; s < 3; s++) vif.job_ctx[s] = context_word(pens[s]);

    driver         = new(vif);
    scoreboard     = new(vif);
    vif.rst_n      = 1'b0;
    vif.item_valid = 1'b0;
    vif.item       = '0;
    vif.sbuf_we    = 1'b0;
    vif.sbuf_path  = 1'b0;
    vif.sbuf_slot  = 1'b0;
    vif.sbuf_addr  = '0;
    vif.sbuf_data  = '0;
    vif.ed_ready   = 1'b1;
    vif.end_ready  = 1'b1;
    vif.tbk_req    = 1'b0;
    vif.tbk_region = '0;
    vif.tbk_addr   = '0;
    vif.free_valid = 1'b0;
    vif.free_words = '0;
    repeat (5) @(posedge clk);
    vif.rst_n = 1'b1;

    item = new();
    for (int n = 0; n < ITEMS + directed_count(); n++) begin
      if (ROUND) begin
        round_item(item, n);
      end else if (n < directed_count()) begin
        path_end_item(item, n);
      end else if (!item.randomize()) begin
        $display("FAIL: randomize");
      end
      item.id = n;
      e = new();
      e.id    = n;
      e.edit  = item.edit;
      e.q_len = item.query.size();
      e.p_len = item.path.size();
      if (item.edit) begin
        e.score    = row_model::levenshtein(item.query, item.path);
        e.overflow = (e.score >= 384);
      end else begin
        e.score    = row_model::gotoh(item.query, item.path, pens[item.slot]);
        e.overflow = (row_model::max_region_words(pens[item.slot], e.score) > 128);
      end
      scoreboard.expected.push_back(e);
      if (ROUND) begin
        rounds = new();
        rounds.build(item.query, item.path, pens[item.slot], item.edit);
        if (rounds.final_score != e.score) begin
          $display("FAIL: item %0d round model ends at score %0d, the DP gives %0d", n,
                   rounds.final_score, e.score);
          round_errors++;
        end
        compute_at.delete();
      end
      driver.send(item, n[0]);
      if (ROUND) begin
        while (scoreboard.expected.size() != 0) @(posedge clk);
        repeat (4) @(posedge clk);
        check_rounds(n, item.edit);
      end
    end

    while (scoreboard.expected.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    done = 1;
    $display("pea_row: %0d items, %0d overflowed, %0d passes, %0.2f busy cycles per pass",
             scoreboard.checked, scoreboard.overflows, passes,
             (passes == 0) ? 0.0 : real'(busy_cycles) / real'(passes));
    $display("pea_row: %0d passes after the first of their score, %0.2f cycles apart (%0.2f without the cycles taken by traceback reads), target 4",
             steady_passes,
             (steady_passes == 0) ? 0.0 : real'(steady_cycles) / real'(steady_passes),
             (steady_passes == 0) ? 0.0 :
             real'(steady_cycles - steady_stolen) / real'(steady_passes));
    $display("pea_row: %0d second-to-last passes of scores of two or three passes extended for more than %0d cycles",
             late_long_runs, shortest_extend);
    if (ROUND) begin
      for (int mode = 0; mode < 2; mode++) begin
        $display("pea_row: %s rounds checked in scores of 2, 3 and more passes: %0d, %0d, %0d, long runs on a second-to-last pass %0d",
                 mode ? "edit-distance" : "alignment", round_checks[mode][0], round_checks[mode][1],
                 round_checks[mode][2], round_long_second_last[mode]);
        if (round_checks[mode][0] == 0 || round_checks[mode][1] == 0 ||
            round_long_second_last[mode] == 0)
          $display("FAIL: %s rounds miss a case", mode ? "edit-distance" : "alignment");
      end
      if (round_errors != 0) scoreboard.errors += round_errors;
    end else if (late_long_runs == 0) begin
      $display("FAIL: no long run on a second-to-last pass");
    end
    if (scoreboard.errors == 0 && scoreboard.checked == ITEMS + directed_count()) $display("PASS");
    else $display("FAIL: %0d errors", scoreboard.errors);
    $finish;
  end
  // Placed last so that the random streams of the blocks above keep their seeds.
  always @(posedge clk) begin
    if (extending) begin
      extend_cycles++;
      if (u_rows.g_row[0].u_row.u_row.ext_done) begin
        extending = 0;
        if (extend_cycles < shortest_extend) shortest_extend = extend_cycles;
        if (u_rows.g_row[0].u_row.u_row.ext_busy_q && extend_cycles > shortest_extend &&
            u_rows.g_row[0].u_row.u_row.cur_words_q inside {2, 3} &&
            u_rows.g_row[0].u_row.u_row.lane_pass_q + 2 == u_rows.g_row[0].u_row.u_row.cur_words_q)
          late_long_runs++;
      end
    end
    if (vif.rst_n && u_rows.g_row[0].u_row.row_compute) begin
      extending     = 1;
      extend_cycles = 0;
    end
  end

endmodule
