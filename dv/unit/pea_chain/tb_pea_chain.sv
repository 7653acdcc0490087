// Linear and graph chaining through hsl_pea_chain and hsl_rmq against a reference model of the recurrence.
`timescale 1ns / 1ps

interface hsl_pea_chain_if (
    input logic clk
);
  logic          rst_n;
  logic [1583:0] cmd_job_ctx;
  logic [ 251:0] seq_xcmd;
  logic          seq_pea_cmd_valid;
  logic          pea_seq_cmd_ready;
  logic          pea_seq_done_valid;
  logic          seq_pea_done_ready;
  logic [   2:0] pea_seq_done_op;
  logic          glb_req;
  logic          glb_we;
  logic [  15:0] glb_addr;
  logic          glb_gnt;
  logic          glb_rvalid;
  logic [ 255:0] glb_rdata;
  logic          anchor_valid;
  logic          anchor_ready;
  logic [ 112:0] anchor;
  logic          chain_valid;
  logic          chain_ready;
  logic [ 160:0] chain;
  logic          lc_last;
  logic          gc_valid;
  logic          gc_ready;
  logic [ 172:0] gc;
  logic          gcr_valid;
  logic          gcr_ready;
  logic [  40:0] gcr;
  logic          lc_anchor;
endinterface

typedef struct {
  int vertex;
  int r_end;
  longint q_end;
  int span;
} anchor_t;

typedef struct {
  int score;
  bit pred_valid;
  int pred;
  int chain_start;
  int count;
  longint q_start;
  int r_start;
} anchor_result_t;

// EQUATION 1
class chain_math;
  static function int log_fraction(int e, int m);
    real value;
    if (e <= 6) value = 16.0 * $ln(1.0 + m / 64.0) / $ln(2.0);
    else value = 16.0 * $ln(1.0 + (m + 0.5) / 64.0) / $ln(2.0);
    return int'($floor(value + 0.5));
  endfunction

  // Penalty gamma*d + 0.5 log2(d + 1) with 4 fraction bits.
  static function longint penalty(int gamma, int d);
    longint x;
    int e;
    int m;
    longint p;
    x = d + 1;
    e = 0;
    while ((64'(1) << (e + 1)) <= x) e++;
    m = int'(((x << 6) >> e) & 63);
    p = longint'(gamma) * d + (longint'(16 * e + log_fraction(e, m)) << 7);
    return (p + 128) >>> 8;
  endfunction

  static function int sat(longint value);
    if (value > 8388607) return 8388607;
    if (value < -8388607) return -8388607;
    return int'(value);
  endfunction

  static function real exact(int span, longint dr, longint dq, int gamma, int d);
    longint low;
    low = (dr < dq) ? dr : dq;
    if (span < low) low = span;
    return real'(low) - (real'(gamma) / 4096.0) * d - 0.5 * $ln(d + 1.0) / $ln(2.0);
  endfunction
endclass

// One tile of anchors with its job parameters.
class chain_tile;
  rand int unsigned size_class;
  rand int unsigned run_class;
  rand int unsigned gap_class;
  rand int unsigned gamma_class;
  constraint c_shape {
    size_class inside {[0 : 3]};
    run_class inside {[0 : 3]};
    gap_class inside {[0 : 2]};
    gamma_class inside {[0 : 3]};
  }

  anchor_t anchors [];
  int      gamma;
  int      max_gap;

  function void post_randomize();
    int count;
    int run;
    case (size_class)
      0: count = $urandom_range(8, 1);
      1: count = $urandom_range(300, 9);
      2: count = $urandom_range(1500, 301);
      default: count = $urandom_range(4096, 1501);
    endcase
    case (run_class)
      0: run = 1;
      1: run = 8;
      2: run = 60;
      default: run = 800;
    endcase
    case (gap_class)
      0: max_gap = $urandom_range(400, 20);
      1: max_gap = $urandom_range(5000, 401);
      default: max_gap = 65535;
    endcase
    case (gamma_class)
      0: gamma = 0;
      1: gamma = $urandom_range(200, 1);
      2: gamma = $urandom_range(8192, 201);
      default: gamma = 65535;
    endcase
    build(count, run);
  endfunction

  // Diagonal runs on one vertex separated by more than a window of weak
  // anchors far off the diagonal, so the range candidate carries the chain.
  function void build_range(int window, int rounds);
    anchor_t a;
    int r;
    anchors = new[rounds * (window + 30)];
    r = 10;
    for (int k = 0; k < rounds; k++) begin
      for (int i = 0; i < 20; i++) begin
        r += 30;
        a.vertex = 7;
        a.r_end = r;
        a.q_end = 1000 + r + k;
        a.span = 30;
        anchors[k*(window+30)+i] = a;
      end
      for (int i = 20; i < window + 30; i++) begin
        r += 1;
        a.vertex = 7;
        a.r_end = r;
        a.q_end = 900000 - 3 * i - 200 * k + 2 * (i % 2) * 100;
        a.span = 1;
        anchors[k*(window+30)+i] = a;
      end
    end
    anchors.sort() with ({item.vertex, item.r_end, item.q_end});
  endfunction

  // A short chain, then more than a window of anchors with higher scores
  // that lie beyond it on the query, then anchors that can follow only the
  // short chain. A range maximum would return one of the strong anchors,
  // which is invalid, and hide the short chain.
  function void build_hidden(int window, int rounds);
    anchor_t a;
    int n;
    int r;
    anchors = new[rounds * (window + 40)];
    n = 0;
    r = 100;
    for (int k = 0; k < rounds; k++) begin
      for (int i = 0; i < 5; i++) begin
        r += 10;
        a.vertex = 3 + k;
        a.r_end = r;
        a.q_end = 100 + r;
        a.span = 10;
        anchors[n++] = a;
      end
      for (int i = 0; i < window + 30; i++) begin
        r += 1;
        a.vertex = 3 + k;
        a.r_end = r;
        a.q_end = 60000 + r + 7 * i;
        a.span = (i == 0) ? 200 : 20;
        anchors[n++] = a;
      end
      for (int i = 0; i < 5; i++) begin
        r += 3;
        a.vertex = 3 + k;
        a.r_end = r;
        a.q_end = 100 + r + 4 * i;
        a.span = 12;
        anchors[n++] = a;
      end
      r = 100;
    end
    anchors.sort() with ({item.vertex, item.r_end, item.q_end});
  endfunction

  // A strong chain on anchors 0 to 79, then 1,020 anchors that lie beyond
  // it on the query, then anchor 1,100, whose best predecessor is anchor 79.
  // Anchor 79 sits in the upper lanes of the far store row that also holds
  // anchors 1,088 to 1,099.
  function void build_split_row();
    anchor_t a;
    anchors = new[1101];
    for (int k = 0; k < 80; k++) begin
      a.vertex = 4;
      a.r_end = 20 + 20 * k;
      a.q_end = 20 + 20 * k;
      a.span = 20;
      anchors[k] = a;
    end
    for (int k = 0; k < 1020; k++) begin
      a.vertex = 4;
      a.r_end = 1601 + k;
      a.q_end = 100000 + k;
      a.span = 1;
      anchors[80+k] = a;
    end
    a.vertex = 4;
    a.r_end = 2625;
    a.q_end = 2630;
    a.span = 20;
    anchors[1100] = a;
    anchors.sort() with ({item.vertex, item.r_end, item.q_end});
  endfunction

  // One anchor per base along one diagonal, so every transition gains one
  // base and the far range holds only anchors that the window beats.
  function void build_dense(int count, int span);
    anchor_t a;
    anchors = new[count];
    for (int k = 0; k < count; k++) begin
      a.vertex = 2;
      a.r_end = 100 + k;
      a.q_end = 5000 + k;
      a.span = span;
      anchors[k] = a;
    end
  endfunction

  // A read through a tandem repeat of the given period on one long vertex.
  // Every k-mer of the read matches every copy, so most anchors have many
  // predecessors with higher scores that lie ahead of them on the query.
  function void build_repeat(int count, int period, int copies);
    anchor_t a;
    int n;
    int q;
    anchors = new[count];
    n = 0;
    q = 20;
    while (n < count) begin
      for (int c = 0; c < copies && n < count; c++) begin
        a.vertex = 9;
        a.r_end = 300 + q + c * period;
        if (a.r_end > 65000) a.r_end = 65000 - $urandom_range(100);
        a.q_end = q + $urandom_range(2);
        a.span = 15;
        if ($urandom_range(9) == 0) a.q_end = $urandom_range(4000, 15);
        anchors[n++] = a;
      end
      q += 1 + $urandom_range(period / 2);
    end
    anchors.sort() with ({item.vertex, item.r_end, item.q_end});
  endfunction

  // Anchors follow noisy diagonals on each vertex, with repeats and jumps
  // close to the maximum gap.
  function void build(int count, int run);
    int vertex;
    int left;
    int r;
    longint q;
    anchor_t a;
    anchors = new[count];
    vertex = $urandom_range(20);
    left = 0;
    r = 0;
    q = 0;
    for (int i = 0; i < count; i++) begin
      if (left == 0) begin
        vertex += 1 + $urandom_range(3);
        left = 1 + $urandom_range(2 * run);
        r = $urandom_range(300);
        q = $urandom_range(100000);
      end
      left--;
      a.vertex = vertex;
      case ($urandom_range(
          9
      ))
        0: ;
        1: begin
          r += max_gap - 3 + $urandom_range(6);
          q += max_gap - 3 + $urandom_range(6);
        end
        2: begin
          r += $urandom_range(40);
          q += $urandom_range(4000);
        end
        default: begin
          r += 1 + $urandom_range(30);
          q += $urandom_range(36) - 3;
        end
      endcase
      if (r > 65000) r = 65000 - $urandom_range(1000);
      if (q < 0) q = 0;
      a.span = ($urandom_range(7) == 0) ? 255 : 1 + $urandom_range(40);
      a.r_end = r;
      a.q_end = q;
      anchors[i] = a;
    end
    anchors.sort() with ({item.vertex, item.r_end, item.q_end});
  endfunction
endclass

// Reference model of linear chaining over the whole lookback of every anchor.
class chain_model;
  int window;
  anchor_result_t result[];
  int first[];
  logic [160:0] chains[$];
  int transitions;
  int bound_errors;
  int near_preds;  // distance up to 16, folded late
  int far_preds;  // through the window tree
  int range_preds;  // older than the window

  function new(int window);
    this.window = window;
  endfunction

  function void score_candidate(chain_tile tile, int i, int j, inout anchor_result_t best);
    anchor_t ai;
    anchor_t aj;
    longint dr;
    longint dq;
    int d;
    longint s;
    int value;
    ai = tile.anchors[i];
    aj = tile.anchors[j];
    if (ai.vertex != aj.vertex) return;
    dr = ai.r_end - aj.r_end;
    dq = ai.q_end - aj.q_end;
    if (dr <= 0 || dq <= 0 || dr > tile.max_gap || dq > tile.max_gap) return;
    d = int'((dr > dq) ? dr - dq : dq - dr);
    s = (longint'((dr < dq) ? ((dr < ai.span) ? dr : ai.span) : ((dq < ai.span) ? dq : ai.span)) << 4) -
        chain_math::penalty(tile.gamma, d);
    value = chain_math::sat(result[j].score + s);
    if (value > best.score) begin
      best.score = value;
      best.pred_valid = 1;
      best.pred = j;
      best.chain_start = result[j].chain_start;
      best.count = result[j].count + 1;
      best.q_start = result[j].q_start;
      best.r_start = result[j].r_start;
    end
  endfunction

  function void run(chain_tile tile);
    int count;
    int lo;
    anchor_result_t best;
    count  = tile.anchors.size();
    result = new[count];
    first  = new[count];
    chains.delete();
    for (int i = 0; i < count; i++) begin
      first[i] = (i > 0 && tile.anchors[i].vertex == tile.anchors[i-1].vertex) ? first[i-1] : i;
      best.score = tile.anchors[i].span << 4;
      best.pred_valid = 0;
      best.pred = 0;
      best.chain_start = i;
      best.count = 1;
      best.q_start = tile.anchors[i].q_end - tile.anchors[i].span;
      best.r_start = tile.anchors[i].r_end - tile.anchors[i].span;

      // Every predecessor of the lookback from the nearest, so a later
      // candidate must be strictly better and the start score wins a tie.
      lo = first[i];
      if (i - 1024 > lo) lo = i - 1024;
      for (int j = i - 1; j >= lo; j--) score_candidate(tile, i, j, best);
      result[i] = best;
      if (best.pred_valid && i - best.pred <= 16) near_preds++;
      else if (best.pred_valid && i - best.pred <= window) far_preds++;
      else if (best.pred_valid) range_preds++;
    end
    build_chains(tile);
    check_bound(tile);
  endfunction

  function void build_chains(chain_tile tile);
    int best;
    logic [160:0] chain;
    best = 0;
    for (int i = 0; i <= tile.anchors.size(); i++) begin
      if (i == tile.anchors.size() || tile.anchors[i].vertex != tile.anchors[best].vertex) begin
        chain = '0;
        chain[15:0] = 16'(tile.anchors[best].vertex);
        chain[39:16] = 24'(result[best].score);
        chain[71:40] = 32'(result[best].q_start);
        chain[103:72] = 32'(tile.anchors[best].q_end);
        chain[119:104] = 16'(result[best].r_start);
        chain[135:120] = 16'(tile.anchors[best].r_end);
        chain[148:136] = 13'(result[best].count);
        chain[160:149] = 12'(best);
        chains.push_back(chain);
        best = i;
      end else if (result[i].score > result[best].score) begin
        best = i;
      end
    end
  endfunction

  // Every chosen transition against equation 1 in double precision.
  function void check_bound(chain_tile tile);
    anchor_t ai;
    anchor_t aj;
    int j;
    int d;
    real hw;
    real exact;
    foreach (result[i]) begin
      if (!result[i].pred_valid || result[i].score == 8388607) continue;
      j = result[i].pred;
      ai = tile.anchors[i];
      aj = tile.anchors[j];
      d = int'((ai.r_end - aj.r_end > ai.q_end - aj.q_end) ? (ai.r_end - aj.r_end) - (ai.q_end - aj.q_end) :
               (ai.q_end - aj.q_end) - (ai.r_end - aj.r_end));
      hw = (result[i].score - result[j].score) / 16.0;
      exact = chain_math::exact(ai.span, ai.r_end - aj.r_end, ai.q_end - aj.q_end, tile.gamma, d);
      transitions++;
      if (hw - exact > 0.0625 || exact - hw > 0.0625) begin
        $display("FAIL: transition %0d -> %0d scores %f, equation 1 gives %f", j, i, hw, exact);
        bound_errors++;
      end
    end
  endfunction
endclass

// Graph chaining items and their reference results.
class gc_batch;
  rand int unsigned size_class;
  rand int unsigned score_class;
  constraint c_shape {
    size_class inside {[0 : 2]};
    score_class inside {[0 : 2]};
  }

  logic [172:0] items   [];
  logic [ 40:0] expected[];
  int           gamma;

  function void post_randomize();
    int count;
    case (size_class)
      0: count = $urandom_range(3, 1);
      1: count = $urandom_range(60, 4);
      default: count = $urandom_range(700, 61);
    endcase
    gamma = $urandom_range(6000);
    build(count);
  endfunction

  function void build(int count);
    int g[];
    int best;
    int best_p;
    int score;
    int d;
    longint value;
    logic valid;
    items = new[count];
    expected = new[count];
    g = new[count];
    for (int b = 0; b < count; b++) begin
      case (score_class)
        0: score = $urandom_range(4000, 16);
        1: score = ($urandom_range(3) == 0) ? 8388607 : $urandom_range(8388607);
        default: score = 16 * $urandom_range(3);
      endcase
      items[b] = '0;
      items[b][11:0] = 12'(b);
      items[b][35:12] = 24'(score);
      items[b][36] = (b == count - 1);
      best = score;
      best_p = -1;
      for (int p = 0; p < 8; p++) begin
        valid = (b - 1 - p >= 0) && ($urandom_range(3) != 0);
        case ($urandom_range(
            5
        ))
          0: d = 0;
          1: d = 65535;
          2: d = $urandom_range(65535);
          default: d = $urandom_range(40);
        endcase
        items[b][37+p*17] = valid;
        items[b][38+p*17+:16] = 16'(d);
        if (!valid) continue;
        value = chain_math::sat(longint'(g[b-1-p]) + score - chain_math::penalty(gamma, d));
        if (value > best) begin
          best   = int'(value);
          best_p = p;
        end
      end
      g[b] = best;
      expected[b] = '0;
      expected[b][11:0] = 12'(b);
      expected[b][35:12] = 24'(best);
      expected[b][36] = (best_p >= 0);
      expected[b][39:37] = (best_p >= 0) ? 3'(best_p) : 3'd0;
      expected[b][40] = (b == count - 1);
    end
  endfunction
endclass

module tb_pea_chain #(
    parameter int ROWS = 4
);
  localparam int WINDOW = 12 * ROWS;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int JCTX_W = 528;
  localparam int OP_LC = 0;
  localparam int OP_GC = 1;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_pea_chain_if bus (.clk(clk));

  logic         rmq_clear;
  logic         rmq_upd_valid;
  logic [ 11:0] rmq_upd_index;
  logic [ 73:0] rmq_upd_key;
  logic         rmq_qry_valid;
  logic [ 11:0] rmq_qry_index;
  logic [ 11:0] rmq_qry_first;
  logic         rmq_res_valid;
  logic         rmq_res_found;
  logic [ 73:0] rmq_res_key;
  logic [255:0] glb_wdata;

  hsl_pea_chain #(
      .ROWS(ROWS)
  ) dut (
      .clk                 (clk),
      .rst_n               (bus.rst_n),
      .cmd_job_ctx         (bus.cmd_job_ctx),
      .seq_xcmd            (bus.seq_xcmd),
      .seq_pea_cmd_valid   (bus.seq_pea_cmd_valid),
      .pea_seq_cmd_ready   (bus.pea_seq_cmd_ready),
      .pea_seq_done_valid  (bus.pea_seq_done_valid),
      .seq_pea_done_ready  (bus.seq_pea_done_ready),
      .pea_seq_done_op     (bus.pea_seq_done_op),
      .seq_pea_mode        (2'd0),
      .glb_req             (bus.glb_req),
      .glb_we              (bus.glb_we),
      .glb_addr            (bus.glb_addr),
      .glb_wdata           (glb_wdata),
      .glb_gnt             (bus.glb_gnt),
      .glb_rvalid          (bus.glb_rvalid),
      .glb_rdata           (bus.glb_rdata),
      .pea_rmq_clear       (rmq_clear),
      .pea_rmq_upd_valid   (rmq_upd_valid),
      .pea_rmq_upd_index   (rmq_upd_index),
      .pea_rmq_upd_key     (rmq_upd_key),
      .pea_rmq_qry_valid   (rmq_qry_valid),
      .pea_rmq_qry_index   (rmq_qry_index),
      .pea_rmq_qry_first   (rmq_qry_first),
      .rmq_pea_res_valid   (rmq_res_valid),
      .rmq_pea_res_found   (rmq_res_found),
      .rmq_pea_res_key     (rmq_res_key),
      .pea_flt_anchor_valid(bus.anchor_valid),
      .flt_pea_anchor_ready(bus.anchor_ready),
      .pea_flt_anchor      (bus.anchor),
      .pea_flt_chain_valid (bus.chain_valid),
      .flt_pea_chain_ready (bus.chain_ready),
      .pea_flt_chain       (bus.chain),
      .pea_flt_lc_last     (bus.lc_last),
      .flt_pea_gc_valid    (bus.gc_valid),
      .pea_flt_gc_ready    (bus.gc_ready),
      .flt_pea_gc          (bus.gc),
      .pea_flt_gcr_valid   (bus.gcr_valid),
      .flt_pea_gcr_ready   (bus.gcr_ready),
      .pea_flt_gcr         (bus.gcr),
      .pea_prf_lc_anchor   (bus.lc_anchor)
  );

  hsl_rmq #(
      .WINDOW(WINDOW)
  ) u_rmq (
      .clk      (clk),
      .rst_n    (bus.rst_n),
      .clear    (rmq_clear),
      .upd_valid(rmq_upd_valid),
      .upd_index(rmq_upd_index),
      .upd_key  (rmq_upd_key),
      .qry_valid(rmq_qry_valid),
      .qry_index(rmq_qry_index),
      .qry_first(rmq_qry_first),
      .res_valid(rmq_res_valid),
      .res_found(rmq_res_found),
      .res_key  (rmq_res_key)
  );

  chain_model model;
  int cycle = 0;
  int errors = 0;
  int grant_pct = 100;
  int ready_pct = 100;
  int gc_pct = 100;
  logic [255:0] memory[int];
  logic [112:0] expect_anchor[$];
  logic [161:0] expect_chain[$];
  logic [40:0] expect_gcr[$];
  int anchors_checked = 0;
  int chains_checked = 0;
  int gcr_checked = 0;
  int issue_first = -1;
  int issue_last = -1;
  int issued = 0;
  int rescans = 0;
  int rescan_rows = 0;
  int hold_cycles = 0;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // BUFFER MODEL
  // Port 2 is granted at random, and read data returns one cycle after the grant.
  logic        grant_next;
  logic        read_pending;
  logic [15:0] read_addr;

  always @(negedge clk) grant_next = ($urandom_range(99) < grant_pct);
  assign bus.glb_gnt = bus.glb_req && grant_next;

  always @(posedge clk or negedge bus.rst_n) begin
    if (!bus.rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= bus.glb_req && bus.glb_gnt;
      read_addr    <= bus.glb_addr;
      if (bus.glb_req && bus.glb_gnt && bus.glb_we) begin
        $display("FAIL: write on the anchor port");
        errors++;
      end
    end
  end

  assign bus.glb_rvalid = read_pending;

  always_comb begin
    if (memory.exists(int'(read_addr))) bus.glb_rdata = memory[int'(read_addr)];
    else bus.glb_rdata = '0;
  end

  // FLT SINK
  always @(negedge clk) begin
    bus.anchor_ready = ($urandom_range(99) < ready_pct);
    bus.chain_ready  = ($urandom_range(99) < ready_pct);
    bus.gcr_ready    = ($urandom_range(99) < ready_pct);
  end

  // MONITOR
  always @(posedge clk) begin
    if (bus.rst_n) begin
      if (dut.rescan_start) rescans++;
      if (dut.u_rescan.read_en) rescan_rows++;
      if (dut.hold) hold_cycles++;
      if (bus.lc_anchor) begin
        if (issue_first < 0) issue_first = cycle;
        issue_last = cycle;
        issued++;
      end
      if (bus.anchor_valid && bus.anchor_ready) begin
        anchors_checked++;
        if (expect_anchor.size() == 0) begin
          $display("FAIL: unexpected anchor result %h", bus.anchor);
          errors++;
        end else if (bus.anchor !== expect_anchor[0]) begin
          $display("FAIL: anchor %0d gave score %0d pred %0b/%0d, expected %0d pred %0b/%0d",
                   expect_anchor[0][11:0], bus.anchor[35:12], bus.anchor[36], bus.anchor[48:37],
                   expect_anchor[0][35:12], expect_anchor[0][36], expect_anchor[0][48:37]);
          errors++;
          void'(expect_anchor.pop_front());
        end else begin
          void'(expect_anchor.pop_front());
        end
      end
      if (bus.chain_valid && bus.chain_ready) begin
        chains_checked++;
        if (expect_chain.size() == 0 || {bus.lc_last, bus.chain} !== expect_chain[0]) begin
          $display("FAIL: chain %h last %0b, expected %h", bus.chain, bus.lc_last,
                   (expect_chain.size() != 0) ? expect_chain[0] : '0);
          errors++;
        end
        if (expect_chain.size() != 0) void'(expect_chain.pop_front());
      end
      if (bus.gcr_valid && bus.gcr_ready) begin
        gcr_checked++;
        if (expect_gcr.size() == 0 || bus.gcr !== expect_gcr[0]) begin
          $display("FAIL: graph chain result %h, expected %h", bus.gcr,
                   (expect_gcr.size() != 0) ? expect_gcr[0] : '0);
          errors++;
        end
        if (expect_gcr.size() != 0) void'(expect_gcr.pop_front());
      end
    end
  end

  // SEQUENCER DRIVER
  task automatic apply_reset();
    bus.rst_n = 1'b0;
    bus.seq_pea_cmd_valid = 1'b0;
    bus.seq_pea_done_ready = 1'b0;
    bus.gc_valid = 1'b0;
    bus.gc = '0;
    bus.seq_xcmd = '0;
    bus.cmd_job_ctx = '0;
    repeat (3) @(posedge clk);
    expect_anchor.delete();
    expect_chain.delete();
    expect_gcr.delete();
    @(negedge clk);
    bus.rst_n = 1'b1;
  endtask

  task automatic issue_command(int op, int slot, int anchors, int base, int gamma, int max_gap);
    logic [JCTX_W-1:0] job;
    bus.cmd_job_ctx = {1584{1'b1}};
    job = {JCTX_W{1'b1}};
    job[288+:16] = 16'(gamma);
    job[304+:16] = 16'(max_gap);
    bus.cmd_job_ctx[slot*JCTX_W+:JCTX_W] = job;
    bus.seq_xcmd = {252{1'b1}};
    bus.seq_xcmd[2:0] = 3'(op);
    bus.seq_xcmd[3+0+:2] = 2'(slot);
    bus.seq_xcmd[3+50+:13] = 13'(anchors);
    bus.seq_xcmd[3+159+:16] = 16'(base);
    bus.seq_pea_cmd_valid = 1'b1;
    do @(posedge clk); while (!bus.pea_seq_cmd_ready);
    @(negedge clk);
    bus.seq_pea_cmd_valid = 1'b0;
    bus.seq_xcmd = {252{1'b1}};
  endtask

  task automatic wait_done(int op);
    do begin
      @(negedge clk);
      bus.seq_pea_done_ready = ($urandom_range(3) != 0);
      @(posedge clk);
    end while (!(bus.pea_seq_done_valid && bus.seq_pea_done_ready));
    if (bus.pea_seq_done_op != 3'(op)) begin
      $display("FAIL: done for operation %0d, expected %0d", bus.pea_seq_done_op, op);
      errors++;
    end
    @(negedge clk);
    bus.seq_pea_done_ready = 1'b0;
  endtask

  task automatic run_tile(chain_tile tile);
    int base;
    int count;
    logic [112:0] result;
    count = tile.anchors.size();
    base  = $urandom_range(1000);
    memory.delete();
    for (int i = 0; i < count; i++) begin
      logic [127:0] word;
      word = '0;
      word[15:0] = 16'(tile.anchors[i].vertex);
      word[31:16] = 16'(tile.anchors[i].r_end);
      word[63:32] = 32'(tile.anchors[i].q_end);
      word[71:64] = 8'(tile.anchors[i].span);
      word[79:72] = 8'($urandom);
      word[127:80] = {$urandom(), 16'($urandom())};
      if (!memory.exists(base + i / 2))
        memory[base+i/2] = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
      memory[base+i/2][(i%2)*128+:128] = word;
    end
    model.run(tile);
    foreach (model.result[i]) begin
      result = '0;
      result[11:0] = 12'(i);
      result[35:12] = 24'(model.result[i].score);
      result[36] = model.result[i].pred_valid;
      result[48:37] = model.result[i].pred_valid ? 12'(model.result[i].pred) : 12'd0;
      result[64:49] = 16'(tile.anchors[i].vertex);
      result[80:65] = 16'(tile.anchors[i].r_end);
      result[112:81] = 32'(tile.anchors[i].q_end);
      expect_anchor.push_back(result);
    end
    foreach (model.chains[i])
      expect_chain.push_back({(i == model.chains.size() - 1), model.chains[i]});
    issue_first = -1;
    issued = 0;
    rescans = 0;
    rescan_rows = 0;
    hold_cycles = 0;
    issue_command(OP_LC, $urandom_range(2), count, base, tile.gamma, tile.max_gap);
    wait_done(OP_LC);
    if (expect_anchor.size() != 0 || expect_chain.size() != 0) begin
      $display("FAIL: %0d anchor results and %0d chains missing", expect_anchor.size(),
               expect_chain.size());
      errors++;
      expect_anchor.delete();
      expect_chain.delete();
    end
  endtask

  task automatic run_gc(gc_batch batch);
    int sent;
    bit taken;
    foreach (batch.expected[i]) expect_gcr.push_back(batch.expected[i]);
    issue_command(OP_GC, $urandom_range(2), 0, 0, batch.gamma, 0);
    sent = 0;
    while (sent < batch.items.size()) begin
      if (!bus.gc_valid) bus.gc_valid = ($urandom_range(99) < gc_pct);
      bus.gc = batch.items[sent];
      @(posedge clk);
      taken = bus.gc_valid && bus.gc_ready;
      @(negedge clk);
      if (taken) begin
        sent++;
        bus.gc_valid = 1'b0;
      end
    end
    bus.gc_valid = 1'b0;
    wait_done(OP_GC);
    if (expect_gcr.size() != 0) begin
      $display("FAIL: %0d graph chain results missing", expect_gcr.size());
      errors++;
      expect_gcr.delete();
    end
  endtask

  function automatic real report_rate(string name);
    real rate;
    rate = real'(issued) / real'(issue_last - issue_first + 1);
    $display("INFO: %s: %0d anchors at %0.3f anchors per cycle, %0d rescans of %0d rows in %0d held cycles",
             name, issued, rate, rescans, rescan_rows, hold_cycles);
    return rate;
  endfunction

  task automatic set_rates(int grant, int ready, int gc);
    grant_pct = grant;
    ready_pct = ready;
    gc_pct = gc;
  endtask

  initial begin
    chain_tile tile;
    gc_batch batch;
    real rate;
    int hidden_before;
    model = new(WINDOW);
    tile  = new();
    batch = new();
    set_rates(100, 100, 100);
    apply_reset();

    // DIRECTED LINEAR CHAINING
    tile.gamma   = 410;
    tile.max_gap = 5000;
    tile.build(1, 1);
    run_tile(tile);
    tile.build(2 * WINDOW + 40, 4096);
    run_tile(tile);
    tile.max_gap = 65535;
    tile.gamma   = 0;
    tile.build(3000, 4096);
    run_tile(tile);
    tile.gamma   = 100;
    tile.max_gap = 20000;
    tile.build_range(WINDOW, 12);
    run_tile(tile);

    // HIDDEN AND REPEATED PREDECESSORS
    hidden_before = model.range_preds;
    tile.build_hidden(WINDOW, 3);
    run_tile(tile);
    if (model.range_preds - hidden_before < 3) begin
      $display("FAIL: the hidden tile took %0d predecessors from beyond the window",
               model.range_preds - hidden_before);
      errors++;
    end
    hidden_before = model.range_preds;
    tile.build_split_row();
    run_tile(tile);
    if (model.result[1100].pred !== 79) begin
      $display("FAIL: the split row tile chained anchor 1100 to %0d", model.result[1100].pred);
      errors++;
    end
    tile.gamma   = 40;
    tile.max_gap = 5000;
    tile.build_repeat(2000, 11, 6);
    run_tile(tile);
    report_rate("tandem repeat, period 11, 6 copies");
    tile.gamma = 600;
    tile.build_repeat(900, 37, 3);
    run_tile(tile);
    report_rate("tandem repeat, period 37, 3 copies");

    // DENSE COLINEAR CHAIN
    tile.gamma   = 100;
    tile.max_gap = 5000;
    tile.build_dense(2000, 63);
    run_tile(tile);
    rate = report_rate("dense colinear chain, span 63");
    if (rate < 0.9) begin
      $display("FAIL: dense colinear chain issued at %0.3f anchors per cycle", rate);
      errors++;
    end

    // THROUGHPUT
    tile.gamma   = 820;
    tile.max_gap = 2000;
    tile.build(2000, 30);
    run_tile(tile);
    rate = report_rate("2000-anchor tile");
    if (issued != 2000 || rate < 0.9) begin
      $display("FAIL: issue rate %0.3f below 0.9", rate);
      errors++;
    end

    // RANDOM LINEAR CHAINING
    repeat (14) begin
      if (!tile.randomize()) errors++;
      set_rates($urandom_range(100, 20), $urandom_range(100, 10), 100);
      run_tile(tile);
    end
    set_rates(100, 100, 100);

    // GRAPH CHAINING
    batch.gamma = 4096;
    batch.score_class = 1;
    batch.build(1);
    run_gc(batch);
    batch.build(40);
    run_gc(batch);
    repeat (8) begin
      if (!batch.randomize()) errors++;
      set_rates(100, $urandom_range(100, 10), $urandom_range(100, 10));
      run_gc(batch);
    end
    set_rates(100, 100, 100);

    // RESET UNDER TRAFFIC
    tile.gamma   = 100;
    tile.max_gap = 3000;
    tile.build(1500, 20);
    fork
      run_tile(tile);
    join_none
    repeat (700) @(posedge clk);
    disable fork;
    apply_reset();
    tile.build(700, 10);
    run_tile(tile);

    errors += model.bound_errors;
    $display("INFO: predecessors %0d near, %0d far in the window, %0d from the range",
             model.near_preds, model.far_preds, model.range_preds);
    if (anchors_checked < 10000 || chains_checked < 100 || gcr_checked < 200 ||
        model.transitions < 1000 || model.far_preds < 20 || model.range_preds < 10) begin
      $display("FAIL: only %0d anchors, %0d chains, %0d graph results, %0d transitions checked",
               anchors_checked, chains_checked, gcr_checked, model.transitions);
      errors++;
    end
    if (errors == 0)
      $display(
          "PASS: tb_pea_chain, %0d anchors, %0d chains, %0d graph results, %0d transitions",
          anchors_checked,
          chains_checked,
          gcr_checked,
          model.transitions
      );
    else $display("FAIL: tb_pea_chain with %0d errors", errors);
    $finish;
  end
endmodule
