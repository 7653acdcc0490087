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

  // Anchor result word that the datapath should send for anchor i after run().
  function logic [112:0] anchor_word(chain_tile tile, int i);
    logic [112:0] word;
    word = '0;
    word[11:0] = 12'(i);
    word[35:12] = 24'(result[i].score);
    word[36] = result[i].pred_valid;
    word[48:37] = result[i].pred_valid ? 12'(result[i].pred) : 12'd0;
    word[64:49] = 16'(tile.anchors[i].vertex);
    word[80:65] = 16'(tile.anchors[i].r_end);
    word[112:81] = 32'(tile.anchors[i].q_end);
    return word;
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
