// Path feeds of hsl_seq_feed: bases against the records, and the feed rate on short bubbles.
`timescale 1ns / 1ps

module tb_hsl_seq_feed #(
    parameter int ROWS = 16,
    parameter int GLB_ROW_W = 10,
    parameter bit CHECK_RATE = 1  // the small build reuses each row after four feeds
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  localparam int GLB_RD_LAT = HSL_GLB_RD_LAT;  // buffer grant to read data
  localparam int RATE_FEEDS = 64;
  localparam real RATE_LIMIT = 3.0;  // cycles per path feed, microarchitecture: Feed rate
  localparam int TOPO_BASE = 'h2000;
  localparam int SEQ_WORDS = 256;
  localparam int IR_BASE = 'h6000;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // DUT SIGNALS
  logic [HSL_NUM_SLOTS*HSL_JCTX_W-1:0] cmd_job_ctx;
  logic query_cmd_valid;
  logic query_cmd_ready;
  logic [ROWS-1:0] query_cmd_rows;
  logic query_cmd_slot;
  logic [HSL_ITEM_W-1:0] query_cmd_item;
  logic path_cmd_valid;
  logic path_cmd_ready;
  logic [ROWS-1:0] path_cmd_rows;
  logic path_cmd_slot;
  logic [HSL_ITEM_W-1:0] path_cmd_item;
  logic query_done_valid;
  logic [ROWS-1:0] query_done_rows;
  logic path_done_valid;
  logic [ROWS-1:0] path_done_rows;
  logic [HSL_GLB_ADDR_W-1:0] topo_base;
  logic topo_clear;
  logic glb_query_req;
  logic glb_query_we;
  logic [HSL_GLB_ADDR_W-1:0] glb_query_addr;
  logic [HSL_DATA_W-1:0] glb_query_wdata;
  logic glb_query_gnt;
  logic glb_query_rvalid;
  logic [HSL_DATA_W-1:0] glb_query_rdata;
  logic glb_path_req;
  logic glb_path_we;
  logic [HSL_GLB_ADDR_W-1:0] glb_path_addr;
  logic [HSL_DATA_W-1:0] glb_path_wdata;
  logic glb_path_gnt;
  logic glb_path_rvalid;
  logic [HSL_DATA_W-1:0] glb_path_rdata;
  logic [ROWS-1:0] seq_pea_sbuf_we;
  logic seq_pea_sbuf_path;
  logic seq_pea_sbuf_slot;
  logic [HSL_SBUF_ADDR_W-1:0] seq_pea_sbuf_addr;
  logic [HSL_DATA_W-1:0] seq_pea_sbuf_data;
  logic stall_glb;

  hsl_seq_feed #(
      .ROWS     (ROWS),
      .GLB_ROW_W(GLB_ROW_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_job_ctx      (cmd_job_ctx),
      .query_cmd_valid  (query_cmd_valid),
      .query_cmd_ready  (query_cmd_ready),
      .query_cmd_rows   (query_cmd_rows),
      .query_cmd_slot   (query_cmd_slot),
      .query_cmd_item   (query_cmd_item),
      .path_cmd_valid   (path_cmd_valid),
      .path_cmd_ready   (path_cmd_ready),
      .path_cmd_rows    (path_cmd_rows),
      .path_cmd_slot    (path_cmd_slot),
      .path_cmd_item    (path_cmd_item),
      .query_done_valid (query_done_valid),
      .query_done_rows  (query_done_rows),
      .path_done_valid  (path_done_valid),
      .path_done_rows   (path_done_rows),
      .topo_base        (topo_base),
      .topo_clear       (topo_clear),
      .glb_query_req    (glb_query_req),
      .glb_query_we     (glb_query_we),
      .glb_query_addr   (glb_query_addr),
      .glb_query_wdata  (glb_query_wdata),
      .glb_query_gnt    (glb_query_gnt),
      .glb_query_rvalid (glb_query_rvalid),
      .glb_query_rdata  (glb_query_rdata),
      .glb_path_req     (glb_path_req),
      .glb_path_we      (glb_path_we),
      .glb_path_addr    (glb_path_addr),
      .glb_path_wdata   (glb_path_wdata),
      .glb_path_gnt     (glb_path_gnt),
      .glb_path_rvalid  (glb_path_rvalid),
      .glb_path_rdata   (glb_path_rdata),
      .seq_pea_sbuf_we  (seq_pea_sbuf_we),
      .seq_pea_sbuf_path(seq_pea_sbuf_path),
      .seq_pea_sbuf_slot(seq_pea_sbuf_slot),
      .seq_pea_sbuf_addr(seq_pea_sbuf_addr),
      .seq_pea_sbuf_data(seq_pea_sbuf_data),
      .stall_glb        (stall_glb)
  );

  // ---------------------------------------------------------------------
  // Buffer model
  // ---------------------------------------------------------------------
  logic [HSL_DATA_W-1:0] glb[int];
  bit read_valid[GLB_RD_LAT];
  logic [HSL_DATA_W-1:0] read_word[GLB_RD_LAT];
  int grant_percent = 100;
  int path_reads = 0;

  function automatic logic [HSL_DATA_W-1:0] glb_word(int addr);
    return glb.exists(addr) ? glb[addr] : '0;
  endfunction

  function automatic int seq_base(int position);
    logic [HSL_DATA_W-1:0] word = glb_word(TOPO_BASE + 1 + position / 128);
    return int'(word[2*(position%128)+:2]);
  endfunction

  // ---------------------------------------------------------------------
  // Feeds
  // ---------------------------------------------------------------------
  class path_feed;
    int row;
    int slot;
    int record;
    int bases[$];
    int stretch_start[$];
    int stretch_length[$];
  endclass

  path_feed pending[$];  // built, not yet issued
  path_feed open_feed[int];  // issued, by row
  int row_slot[ROWS];
  logic [HSL_DATA_W-1:0] sbuf[ROWS][2][HSL_ITEM_MAX_BASES/128];
  int errors = 0;
  int issued = 0;
  int finished = 0;
  int next_record = IR_BASE;
  int next_row = 0;
  longint cycle = 0;
  longint first_issue = -1;
  longint last_done = -1;

  // A record is a header word and four entries per word, as the path finder writes it.
  function automatic path_feed make_feed(int starts[$], int lengths[$]);
    path_feed feed = new();
    logic [HSL_DATA_W-1:0] header = '0;
    int distance = 0;
    feed.record = next_record;
    foreach (lengths[n]) begin
      logic [HSL_DATA_W-1:0] word = glb_word(feed.record + 1 + n / 4);
      word[(n%4)*HSL_PENT_W+HSL_PENT_SEQ_BASE_LSB+:24] = 24'(starts[n]);
      word[(n%4)*HSL_PENT_W+HSL_PENT_SEQ_LEN_LSB+:16] = 16'(lengths[n]);
      glb[feed.record+1+n/4] = word;
      for (int b = 0; b < lengths[n]; b++) begin
        if (feed.bases.size() < HSL_ITEM_MAX_BASES) feed.bases.push_back(seq_base(starts[n] + b));
      end
      distance += lengths[n];
    end
    header[HSL_PREC_DIST_LSB+:20] = 20'(distance);
    header[HSL_PREC_VERTICES_LSB+:16] = 16'(lengths.size());
    glb[feed.record] = header;
    next_record += 1 + (lengths.size() + 3) / 4;
    feed.stretch_start  = starts;
    feed.stretch_length = lengths;
    return feed;
  endfunction

  // A bubble of short alleles: every path is the suffix of the entry vertex, one allele and
  // the prefix of the exit vertex, each stretch inside one buffer word.
  task automatic add_short_bubble(int paths);
    int entry_end = 128 * $urandom_range(SEQ_WORDS - 4, 1) + $urandom_range(100, 40);
    int suffix = $urandom_range(40, 0);
    int allele_start = entry_end;
    for (int p = 0; p < paths; p++) begin
      int starts[$];
      int lengths[$];
      int allele = (p == paths - 1) ? 0 : $urandom_range(14, 1);
      int exit_start;
      starts.push_back(entry_end - suffix);
      lengths.push_back(suffix);
      if (allele_start % 128 + allele > 128) allele_start += 128 - allele_start % 128;
      starts.push_back(allele_start);
      lengths.push_back(allele);
      allele_start += allele;
      exit_start = 128 * ((entry_end + 127) / 128 + 1);
      starts.push_back(exit_start);
      lengths.push_back($urandom_range(50, 0) + ((p == 0) ? 1 : 0));
      pending.push_back(make_feed(starts, lengths));
    end
  endtask

  // Any path: up to nine stretches of up to 300 bases anywhere in the area, some past the
  // item limit.
  task automatic add_random_path();
    int starts[$];
    int lengths[$];
    int stretches = $urandom_range(9, 0);
    for (int n = 0; n < stretches; n++) begin
      int length = ($urandom_range(9) == 0) ? 0 : $urandom_range(300, 1);
      if ($urandom_range(19) == 0) length = $urandom_range(1200, 900);
      starts.push_back($urandom_range(128 * (SEQ_WORDS - 12), 0));
      lengths.push_back(length);
    end
    pending.push_back(make_feed(starts, lengths));
  endtask

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------
  task automatic check_feed(path_feed feed);
    int wrong = 0;
    foreach (feed.bases[b]) begin
      logic [HSL_DATA_W-1:0] word = sbuf[feed.row][feed.slot][b/128];
      if (int'(word[2*(b%128)+:2]) != feed.bases[b]) wrong++;
    end
    if (wrong != 0) begin
      $display("FAIL: path of record %0h on row %0d slot %0d: %0d of %0d bases wrong", feed.record,
               feed.row, feed.slot, wrong, feed.bases.size());
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------
  // Drive and sample
  // ---------------------------------------------------------------------
  function automatic logic [HSL_ITEM_W-1:0] item_of(path_feed feed);
    logic [HSL_ITEM_W-1:0] item = '0;
    int distance = 0;
    foreach (feed.stretch_length[n]) distance += feed.stretch_length[n];
    item[HSL_ITEM_USE_PATH_BIT] = 1'b1;
    item[HSL_ITEM_PATH_ADDR_LSB+:HSL_GLB_ADDR_W] = HSL_GLB_ADDR_W'(feed.record);
    item[HSL_ITEM_P_LEN_LSB+:HSL_ITEM_LEN_W] = HSL_ITEM_LEN_W'(distance);
    return item;
  endfunction

  // The head feed is offered to the next row in turn once that row has no feed open.
  function automatic void drive();
    path_feed head = (pending.size() > 0) ? pending[0] : null;
    path_cmd_valid = (head != null) && !open_feed.exists(next_row);
    path_cmd_rows = ROWS'(1) << next_row;
    path_cmd_slot = row_slot[next_row][0];
    path_cmd_item = (head != null) ? item_of(head) : '0;
    glb_path_gnt = glb_path_req && ($urandom_range(99) < grant_percent);
    glb_query_gnt = glb_query_req;
    glb_path_rvalid = read_valid[GLB_RD_LAT-1];
    glb_path_rdata = read_word[GLB_RD_LAT-1];
  endfunction

  task automatic sample ();
    bit fire = path_cmd_valid && path_cmd_ready;
    for (int n = GLB_RD_LAT - 1; n > 0; n--) begin
      read_valid[n] = read_valid[n-1];
      read_word[n]  = read_word[n-1];
    end
    read_valid[0] = glb_path_req && glb_path_gnt;
    read_word[0]  = read_valid[0] ? glb_word(int'(glb_path_addr)) : '0;
    path_reads += int'(read_valid[0]);
    if (glb_path_we || glb_query_req) begin
      $display("FAIL: write or query read at cycle %0d", cycle);
      errors++;
    end

    for (int r = 0; r < ROWS; r++) begin
      if (seq_pea_sbuf_we[r]) begin
        if (!seq_pea_sbuf_path) begin
          $display("FAIL: query-side write to row %0d at cycle %0d", r, cycle);
          errors++;
        end
        sbuf[r][seq_pea_sbuf_slot][seq_pea_sbuf_addr] = seq_pea_sbuf_data;
      end
    end
    if (query_done_valid) begin
      $display("FAIL: query done without a query feed at cycle %0d", cycle);
      errors++;
    end
    if (path_done_valid) begin
      for (int r = 0; r < ROWS; r++) begin
        if (!path_done_rows[r]) continue;
        if (!open_feed.exists(r)) begin
          $display("FAIL: path done for row %0d with no feed open at cycle %0d", r, cycle);
          errors++;
          continue;
        end
        check_feed(open_feed[r]);
        open_feed.delete(r);
        finished++;
        last_done = cycle;
      end
    end

    if (fire) begin
      path_feed feed = pending.pop_front();
      feed.row = next_row;
      feed.slot = row_slot[next_row];
      row_slot[next_row] = 1 - row_slot[next_row];
      open_feed[next_row] = feed;
      next_row = (next_row + 1) % ROWS;
      issued++;
      if (first_issue < 0) first_issue = cycle;
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
    sample ();
    @(negedge clk);
    drive();
  endtask

  task automatic run_pending();
    while (pending.size() > 0 || open_feed.size() > 0) step();
    repeat (10) step();
  endtask

  // A topology half: its header gives the sequence area one word past the base.
  task automatic new_half();
    logic [HSL_DATA_W-1:0] header = '0;
    header[HSL_BH_SEQ_OFF_LSB+:HSL_BH_FIELD_W] = 32'(32);
    glb.delete();
    glb[TOPO_BASE] = header;
    for (int w = 0; w < SEQ_WORDS; w++) begin
      logic [HSL_DATA_W-1:0] word;
      for (int k = 0; k < HSL_DATA_W / 32; k++) word[32*k+:32] = $urandom();
      glb[TOPO_BASE+1+w] = word;
    end
    next_record = IR_BASE;
    @(negedge clk);
    topo_clear = 1'b1;
    @(negedge clk);
    topo_clear = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    cmd_job_ctx = '0;
    query_cmd_valid = 1'b0;
    query_cmd_rows = '0;
    query_cmd_slot = 1'b0;
    query_cmd_item = '0;
    path_cmd_valid = 1'b0;
    path_cmd_rows = '0;
    path_cmd_slot = 1'b0;
    path_cmd_item = '0;
    topo_base = HSL_GLB_ADDR_W'(TOPO_BASE);
    topo_clear = 1'b0;
    glb_query_gnt = 1'b0;
    glb_query_rvalid = 1'b0;
    glb_query_rdata = '0;
    glb_path_gnt = 1'b0;
    glb_path_rvalid = 1'b0;
    glb_path_rdata = '0;
    foreach (read_valid[n]) read_valid[n] = 1'b0;
    foreach (row_slot[r]) row_slot[r] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // rate on back-to-back short bubbles, every request granted
    new_half();
    while (pending.size() < RATE_FEEDS) add_short_bubble(4);
    run_pending();
    begin
      automatic real interval = real'(last_done - first_issue + 1) / real'(finished);
      $display(
          "rate: %0d path feeds in %0d cycles, %.2f cycles per feed (limit %.1f), %0d port reads",
          finished, last_done - first_issue + 1, interval, RATE_LIMIT, path_reads);
      if (finished != RATE_FEEDS || (CHECK_RATE && interval > RATE_LIMIT)) begin
        $display("FAIL: path feed rate");
        errors++;
      end
    end

    // random paths and bubbles with random grants, over two halves
    for (int half = 0; half < 2; half++) begin
      new_half();
      grant_percent = 60;
      repeat (80) begin
        if ($urandom_range(2) == 0) add_short_bubble($urandom_range(5, 2));
        else add_random_path();
      end
      run_pending();
    end

    if (issued != finished) begin
      $display("FAIL: %0d feeds issued, %0d finished", issued, finished);
      errors++;
    end
    if (errors == 0) $display("PASS: tb_hsl_seq_feed ROWS=%0d, %0d path feeds", ROWS, finished);
    else $display("FAIL: tb_hsl_seq_feed with %0d errors", errors);
    $finish;
  end

endmodule
