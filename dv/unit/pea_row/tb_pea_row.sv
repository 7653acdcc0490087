// Random alignment and edit-distance items through one PE row and the scratchpad.
`timescale 1ns / 1ps

interface pea_row_if (
    input logic clk
);
  logic         rst_n;
  logic [527:0] job_ctx                                           [3];
  logic         item_valid;
  logic         item_ready;
  logic [143:0] item;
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
  logic [ 61:0] end_data;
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
    int words;
    words = (bases.size() + 127) / 128;
    for (int w = 0; w < words; w++) begin
      logic [255:0] data;
      data = '0;
      for (int b = 0; b < 128; b++) begin
        if (w * 128 + b < bases.size()) data[b*2+:2] = bases[w*128+b][1:0];
      end
      @(posedge vif.clk);
      vif.sbuf_we   <= 1'b1;
      vif.sbuf_path <= is_path;
      vif.sbuf_slot <= slot;
      vif.sbuf_addr <= w[3:0];
      vif.sbuf_data <= data;
    end
    @(posedge vif.clk);
    vif.sbuf_we <= 1'b0;
  endtask

  task send(row_item item, bit slot);
    logic [143:0] word;
    write_side(slot, 1'b0, item.query);
    write_side(slot, 1'b1, item.path);
    word = '0;
    word[15:0] = item.id[15:0];
    word[16] = item.edit;
    word[60:49] = item.query.size();
    word[72:61] = item.path.size();
    word[127:123] = item.id[4:0];
    word[139:128] = item.id[11:0];
    word[141:140] = item.slot[1:0];
    word[143] = item.id[0];
    @(posedge vif.clk);
    vif.item_valid <= 1'b1;
    vif.item       <= word;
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
    if (expected.size() == 0) begin
      $display("FAIL: unexpected edit-distance result");
      errors++;
      return;
    end
    e = expected.pop_front();
    checked++;
    if (!e.edit || ed[15:0] != e.id[15:0] || ed[49] != e.overflow ||
        (!e.overflow && ed[48:33] != e.score)) begin
      $display("FAIL: item %0d edit result dist %0d ovf %0d, expected dist %0d ovf %0d",
               e.id, ed[48:33], ed[49], e.score, e.overflow);
      errors++;
    end
    if (e.overflow) overflows++;
  endfunction

  function void check_end(logic [61:0] data);
    row_expect e;
    if (expected.size() == 0) begin
      $display("FAIL: unexpected alignment end");
      errors++;
      return;
    end
    e = expected.pop_front();
    checked++;
    if (e.edit || data[15:0] != e.id[15:0] || data[36] != e.overflow ||
        (!e.overflow && data[35:20] != e.score) || data[48:37] != e.q_len ||
        data[60:49] != e.p_len) begin
      $display("FAIL: item %0d end score %0d ovf %0d, expected score %0d ovf %0d",
               e.id, data[35:20], data[36], e.score, e.overflow);
      errors++;
    end
    if (e.overflow) overflows++;
    last_words = item_words;
  endfunction
endclass

module tb_pea_row #(
    parameter int PATH_END = 0
);
  timeunit 1ns; timeprecision 1ps;

  localparam int ITEMS = PATH_END ? 40 : 120;
  localparam int WATCHDOG = 4000000;

  logic clk = 1'b0;
  always #0.87 clk = !clk;

  pea_row_if vif (.clk(clk));

  // DUT
  logic         spad_req;
  logic         spad_we;
  logic [   4:0] spad_en;
  logic [  34:0] spad_addr;
  logic [1279:0] spad_wdata;
  logic          spad_gnt;
  logic          spad_rvalid;
  logic [1279:0] spad_rdata;
  logic         alloc_first;
  logic [  6:0] alloc_base;
  logic         tbk_rvalid;
  logic [255:0] tbk_rdata;

  pea_row_unit #(
      .ROW_INDEX(0)
  ) u_row (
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
      .spad_req      (spad_req),
      .spad_we       (spad_we),
      .spad_en       (spad_en),
      .spad_addr     (spad_addr),
      .spad_wdata    (spad_wdata),
      .spad_gnt      (spad_gnt),
      .spad_rvalid   (spad_rvalid),
      .spad_rdata    (spad_rdata),
      .alloc_valid   (vif.alloc_valid),
      .alloc_first   (alloc_first),
      .alloc_words   (vif.alloc_words),
      .alloc_ready   (vif.alloc_ready),
      .alloc_overflow(vif.alloc_overflow),
      .alloc_base    (alloc_base),
      .ed_valid      (vif.ed_valid),
      .ed_ready      (vif.ed_ready),
      .ed            (vif.ed),
      .end_valid     (vif.end_valid),
      .end_ready     (vif.end_ready),
      .end_data      (vif.end_data)
  );

  hsl_spad #(
      .ROWS(1)
  ) u_spad (
      .clk                 (clk),
      .rst_n               (vif.rst_n),
      .pea_spad_req        (spad_req),
      .pea_spad_we         (spad_we),
      .pea_spad_en         (spad_en),
      .pea_spad_addr       (spad_addr),
      .pea_spad_wdata      (spad_wdata),
      .spad_pea_gnt        (spad_gnt),
      .spad_pea_rvalid     (spad_rvalid),
      .spad_pea_rdata      (spad_rdata),
      .pea_spad_alloc_valid(vif.alloc_valid),
      .pea_spad_alloc_first(alloc_first),
      .pea_spad_alloc_words(vif.alloc_words),
      .spad_pea_alloc_ready(vif.alloc_ready),
      .spad_pea_overflow   (vif.alloc_overflow),
      .spad_pea_alloc_base (alloc_base),
      .tbk_spad_req        (vif.tbk_req),
      .tbk_spad_row        (4'd0),
      .tbk_spad_region     (vif.tbk_region),
      .tbk_spad_addr       (vif.tbk_addr),
      .spad_tbk_rvalid     (tbk_rvalid),
      .spad_tbk_rdata      (tbk_rdata),
      .tbk_spad_free_valid (vif.free_valid),
      .tbk_spad_free_row   (4'd0),
      .tbk_spad_free_words (vif.free_words),
      .spad_prf_ring_wait  ()
  );

  assign vif.m_write = spad_req && spad_we && spad_gnt && spad_en[0];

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

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (vif.rst_n && vif.busy) busy_cycles <= busy_cycles + 1;
    if (vif.rst_n && vif.m_write) begin
      passes <= passes + 1;
      last_write <= cycles;
      // Pass-to-pass interval inside one score, the row's steady rate.
      if (u_row.u_row.wpass_q != 0) begin
        steady_passes <= steady_passes + 1;
        steady_cycles <= steady_cycles + (cycles - last_write);
      end
    end
    if (cycles > WATCHDOG && !done) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Results, ring frees and traceback-priority stalls.
  always @(posedge clk) begin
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
      vif.tbk_req    <= ($urandom_range(0, 9) == 0);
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

  function automatic int directed_count();
    return PATH_END ? 2 * 8 * 4 : 0;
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
    logic [527:0] word;
    word = '0;
    word[327:320] = pen.x[7:0];
    word[335:328] = pen.o1[7:0];
    word[343:336] = pen.e1[7:0];
    word[351:344] = pen.o2[7:0];
    word[359:352] = pen.e2[7:0];
    return word;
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
      if (n < directed_count()) begin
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
      driver.send(item, n[0]);
    end

    while (scoreboard.expected.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    done = 1;
    $display("pea_row: %0d items, %0d overflowed, %0d passes, %0.2f busy cycles per pass",
             scoreboard.checked, scoreboard.overflows, passes,
             (passes == 0) ? 0.0 : real'(busy_cycles) / real'(passes));
    $display("pea_row: %0d passes after the first of their score, %0.2f cycles apart",
             steady_passes,
             (steady_passes == 0) ? 0.0 : real'(steady_cycles) / real'(steady_passes));
    if (scoreboard.errors == 0 && scoreboard.checked == ITEMS + directed_count()) $display("PASS");
    else $display("FAIL: %0d errors", scoreboard.errors);
    $finish;
  end
endmodule
