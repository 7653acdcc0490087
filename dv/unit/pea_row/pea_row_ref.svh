// Penalty set of one job slot.
class penalties;
  int x;
  int o1;
  int e1;
  int o2;
  int e2;

  function new(int x = 4, int o1 = 6, int e1 = 2, int o2 = 24, int e2 = 1);
    this.x  = x;
    this.o1 = o1;
    this.e1 = e1;
    this.o2 = o2;
    this.e2 = e2;
  endfunction

  function int gap(int length);
    int a;
    int b;
    if (length == 0) return 0;
    a = o1 + length * e1;
    b = o2 + length * e2;
    return (a < b) ? a : b;
  endfunction
endclass

// One item: a random path and a query mutated from it.
class row_item;
  rand int unsigned path_len;
  rand int unsigned sub_pct;
  rand int unsigned indel_pct;
  rand int unsigned max_indel;
  rand bit          edit;
  rand int unsigned slot;
  rand bit          force_long_gap;
  int               id;
  byte unsigned     query       [$];
  byte unsigned     path        [$];

  constraint c_shape {
    path_len dist {
      0 := 1,
      [1 : 40] := 6,
      [41 : 200] := 6,
      [201 : 700] := 2
    };
    sub_pct inside {[0 : 12]};
    indel_pct inside {[0 : 6]};
    max_indel inside {[1 : 6]};
    slot inside {[0 : 2]};
    force_long_gap dist {
      0 := 9,
      1 := 1
    };
  }

  function void post_randomize();
    int position;
    path.delete();
    query.delete();
    for (int i = 0; i < path_len; i++) path.push_back($urandom_range(0, 3));
    position = 0;
    while (position < path_len) begin
      int roll;
      roll = $urandom_range(0, 99);
      if (roll < indel_pct) begin
        int length;
        length = $urandom_range(1, max_indel);
        if ($urandom_range(0, 1)) begin
          for (int i = 0; i < length; i++) query.push_back($urandom_range(0, 3));
        end else begin
          position += length;
        end
      end else if (roll < indel_pct + sub_pct) begin
        query.push_back((path[position] + $urandom_range(1, 3)) % 4);
        position++;
      end else begin
        query.push_back(path[position]);
        position++;
      end
    end
    if (force_long_gap) begin
      int length;
      length = $urandom_range(40, 160);
      for (int i = 0; i < length; i++) query.push_back($urandom_range(0, 3));
    end
  endfunction
endclass

// Independent reference: dual gap-affine Gotoh DP, Levenshtein and the word count rule.
class row_model;
  static function int gotoh(byte unsigned query[$], byte unsigned path[$], penalties pen);
    int n;
    int m;
    int inf;
    int h    [][];
    int ins1 [][];
    int del1 [][];
    int ins2 [][];
    int del2 [][];
    n   = query.size();
    m   = path.size();
    inf = 1 << 28;
    h   = new[n + 1];
    ins1 = new[n + 1];
    del1 = new[n + 1];
    ins2 = new[n + 1];
    del2 = new[n + 1];
    for (int i = 0; i <= n; i++) begin
      h[i] = new[m + 1];
      ins1[i] = new[m + 1];
      del1[i] = new[m + 1];
      ins2[i] = new[m + 1];
      del2[i] = new[m + 1];
    end
    for (int i = 0; i <= n; i++) begin
      for (int j = 0; j <= m; j++) begin
        int best;
        ins1[i][j] = inf;
        ins2[i][j] = inf;
        del1[i][j] = inf;
        del2[i][j] = inf;
        if (i > 0) begin
          ins1[i][j] = min2(ins1[i-1][j] + pen.e1, h[i-1][j] + pen.o1 + pen.e1);
          ins2[i][j] = min2(ins2[i-1][j] + pen.e2, h[i-1][j] + pen.o2 + pen.e2);
        end
        if (j > 0) begin
          del1[i][j] = min2(del1[i][j-1] + pen.e1, h[i][j-1] + pen.o1 + pen.e1);
          del2[i][j] = min2(del2[i][j-1] + pen.e2, h[i][j-1] + pen.o2 + pen.e2);
        end
        if (i == 0 && j == 0) begin
          best = 0;
        end else begin
          best = min2(min2(ins1[i][j], ins2[i][j]), min2(del1[i][j], del2[i][j]));
          if (i > 0 && j > 0) begin
            best = min2(best, h[i-1][j-1] + ((query[i-1] == path[j-1]) ? 0 : pen.x));
          end
        end
        h[i][j] = best;
      end
    end
    return h[n][m];
  endfunction

  static function int levenshtein(byte unsigned query[$], byte unsigned path[$]);
    int previous[];
    int current [];
    previous = new[path.size() + 1];
    current  = new[path.size() + 1];
    for (int j = 0; j <= path.size(); j++) previous[j] = j;
    for (int i = 1; i <= query.size(); i++) begin
      current[0] = i;
      for (int j = 1; j <= path.size(); j++) begin
        current[j] = min2(min2(previous[j] + 1, current[j-1] + 1),
                          previous[j-1] + ((query[i-1] == path[j-1]) ? 0 : 1));
      end
      previous = current;
    end
    return previous[path.size()];
  endfunction

  // Words per region through the final score, from the extent rules alone.
  static function int max_region_words(penalties pen, int final_score);
    int lo[5][];
    int hi[5][];
    bit on[5][];
    int words[5];
    for (int c = 0; c < 5; c++) begin
      lo[c] = new[final_score + 1];
      hi[c] = new[final_score + 1];
      on[c] = new[final_score + 1];
      words[c] = 0;
    end
    for (int s = 0; s <= final_score; s++) begin
      for (int g = 0; g < 2; g++) begin
        int open_s;
        int ext_s;
        int ic;
        int dc;
        bit any;
        int l;
        int h;
        open_s = s - ((g == 0) ? pen.o1 + pen.e1 : pen.o2 + pen.e2);
        ext_s  = s - ((g == 0) ? pen.e1 : pen.e2);
        ic     = 1 + 2 * g;
        dc     = 2 + 2 * g;
        any    = 0;
        l      = 0;
        h      = 0;
        if (open_s >= 0 && on[0][open_s]) begin
          l = lo[0][open_s];
          h = hi[0][open_s];
          any = 1;
        end
        if (ext_s >= 0 && on[ic][ext_s]) begin
          if (!any) begin
            l = lo[ic][ext_s];
            h = hi[ic][ext_s];
          end else begin
            l = min2(l, lo[ic][ext_s]);
            h = max2(h, hi[ic][ext_s]);
          end
          any = 1;
        end
        on[ic][s] = any;
        on[dc][s] = any;
        lo[ic][s] = l - 1;
        hi[ic][s] = h - 1;
        lo[dc][s] = -(h - 1);
        hi[dc][s] = -(l - 1);
      end
      if (s == 0) begin
        on[0][s] = 1;
        lo[0][s] = 0;
        hi[0][s] = 0;
      end else begin
        bit any;
        int l;
        int h;
        any = 0;
        l   = 0;
        h   = 0;
        if (s - pen.x >= 0 && on[0][s-pen.x]) begin
          l = lo[0][s-pen.x];
          h = hi[0][s-pen.x];
          any = 1;
        end
        for (int c = 1; c < 5; c++) begin
          if (on[c][s]) begin
            l = any ? min2(l, lo[c][s]) : lo[c][s];
            h = any ? max2(h, hi[c][s]) : hi[c][s];
            any = 1;
          end
        end
        on[0][s] = any;
        lo[0][s] = l;
        hi[0][s] = h;
      end
      for (int c = 0; c < 5; c++) begin
        if (on[c][s]) words[c] += (hi[c][s] - lo[c][s] + 1 + 11) / 12;
      end
    end
    return max2(max2(words[0], max2(words[1], words[2])), max2(words[3], words[4]));
  endfunction

  static function int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  static function int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction
endclass

// Expected result of one item.
class row_expect;
  int id;
  bit edit;
  bit overflow;
  int score;
  int q_len;
  int p_len;
endclass

// Wavefront offsets of one item and the round length of every pass, from the
// extent rules of the algorithm specification and the round rule of the
// microarchitecture specification (Pass schedule), for items that never miss
// in the sequence buffer and see no traceback read.
class row_rounds;
  localparam int NULL = -(1 << 20);
  localparam int SPAN = 300;  // diagonals -SPAN to SPAN

  int round[$];  // expected cycles to the next compute, 0 when the score ends
  int pass_of[$];  // pass index in its score
  int passes_of[$];  // passes of that score
  int lane_cycles[$];  // largest lane's compare cycles
  int final_score;

  static function int run_cycles(int run, bit at_end);
    if (at_end) return (run == 0) ? 1 : (run + 15) / 16;
    return run / 16 + 1;
  endfunction

  function void build(byte unsigned query[$], byte unsigned path[$], penalties pen, bit edit);
    int n;
    int m;
    int x;
    int oe[2];
    int e[2];
    int gaps;
    int k_end;
    bit done;
    int lo[5][$];
    int hi[5][$];
    bit on[5][$];
    int off[5][$][];

    n = query.size();
    m = path.size();
    x = edit ? 1 : pen.x;
    oe[0] = edit ? 1 : pen.o1 + pen.e1;
    e[0] = edit ? 1 : pen.e1;
    oe[1] = pen.o2 + pen.e2;
    e[1] = pen.e2;
    gaps = edit ? 1 : 2;
    k_end = m - n;
    done = 0;
    round.delete();
    pass_of.delete();
    passes_of.delete();
    lane_cycles.delete();

    for (int s = 0; !done; s++) begin
      int l;
      int h;
      bit any;
      int words;
      int cycles[$];
      for (int c = 0; c < 5; c++) begin
        lo[c].push_back(0);
        hi[c].push_back(0);
        on[c].push_back(0);
        begin
          int fresh[];
          fresh = new[2 * SPAN + 1];
          foreach (fresh[k]) fresh[k] = NULL;
          off[c].push_back(fresh);
        end
      end

      // Gap components
      for (int g = 0; g < gaps; g++) begin
        int open_s;
        int ext_s;
        open_s = s - oe[g];
        ext_s  = s - e[g];
        for (int d = 0; d < 2; d++) begin
          int c;
          int shift;
          c = 1 + 2 * g + d;
          shift = d ? 1 : -1;
          any = 0;
          l = 0;
          h = 0;
          if (open_s >= 0 && on[0][open_s]) begin
            l = lo[0][open_s];
            h = hi[0][open_s];
            any = 1;
          end
          if (ext_s >= 0 && on[c][ext_s]) begin
            l = any ? row_model::min2(l, lo[c][ext_s]) : lo[c][ext_s];
            h = any ? row_model::max2(h, hi[c][ext_s]) : hi[c][ext_s];
            any = 1;
          end
          on[c][s] = any;
          lo[c][s] = l + shift;
          hi[c][s] = h + shift;
          if (any) begin
            for (int k = lo[c][s]; k <= hi[c][s]; k++) begin
              int best;
              best = NULL;
              if (open_s >= 0 && on[0][open_s] && k - shift >= lo[0][open_s] &&
                  k - shift <= hi[0][open_s])
                best = row_model::max2(best, off[0][open_s][k-shift+SPAN]);
              if (ext_s >= 0 && on[c][ext_s] && k - shift >= lo[c][ext_s] &&
                  k - shift <= hi[c][ext_s])
                best = row_model::max2(best, off[c][ext_s][k-shift+SPAN]);
              if (best != NULL && d) best = best + 1;
              if (best < 0 || best > m || best - k < 0 || best - k > n) best = NULL;
              off[c][s][k+SPAN] = best;
            end
          end
        end
      end

      // M: union of the sources, best candidate, then the run
      any = 0;
      l = 0;
      h = 0;
      if (s == 0) begin
        any = 1;
      end else begin
        if (s - x >= 0 && on[0][s-x]) begin
          l = lo[0][s-x];
          h = hi[0][s-x];
          any = 1;
        end
        for (int c = 1; c < 5; c++) begin
          if (on[c][s]) begin
            l = any ? row_model::min2(l, lo[c][s]) : lo[c][s];
            h = any ? row_model::max2(h, hi[c][s]) : hi[c][s];
            any = 1;
          end
        end
      end
      on[0][s] = any;
      lo[0][s] = l;
      hi[0][s] = h;
      if (!any) continue;

      words = (h - l + 1 + 11) / 12;
      for (int k = l; k <= h; k++) begin
        int best;
        int run;
        int q;
        if (s == 0) begin
          best = 0;
        end else begin
          best = NULL;
          if (s - x >= 0 && on[0][s-x] && k >= lo[0][s-x] && k <= hi[0][s-x] &&
              off[0][s-x][k+SPAN] != NULL) begin
            best = off[0][s-x][k+SPAN] + 1;
            if (best > m || best - k < 0 || best - k > n) best = NULL;
          end
          for (int c = 1; c < 5; c++) begin
            if (on[c][s] && k >= lo[c][s] && k <= hi[c][s])
              best = row_model::max2(best, off[c][s][k+SPAN]);
          end
        end
        run = 0;
        if (best != NULL) begin
          q = best - k;
          while (q + run < n && best + run < m && query[q+run] == path[best+run]) run++;
        end
        cycles.push_back((best == NULL) ? 1 :
                         run_cycles(run, !(q + run < n && best + run < m)));
        off[0][s][k+SPAN] = (best == NULL) ? NULL : best + run;
      end

      // Passes up to the one that holds the end cell
      for (int p = 0; p < words; p++) begin
        int worst;
        bit last;
        worst = 0;
        for (int lane = 0; lane < 4; lane++) begin
          int sum;
          sum = 0;
          for (int i = 0; i < 3; i++) begin
            int at;
            at = 12 * p + 3 * lane + i;
            sum += (at < cycles.size()) ? cycles[at] : 1;
          end
          worst = row_model::max2(worst, sum);
        end
        // The pass after the one that holds the end cell is computed before
        // the end pass is written, and then dropped.
        last = (p == words - 1) || done;
        if (!done && k_end >= l && k_end <= h && (k_end - l) / 12 == p &&
            off[0][s][k_end+SPAN] == m)
          done = 1;
        round.push_back(last ? 0 : row_model::max2(4, 1 + worst));
        pass_of.push_back(p);
        passes_of.push_back(words);
        lane_cycles.push_back(worst);
        if (last && done) break;
      end
      if (done) final_score = s;
      if (s > 2000) done = 1;
    end
  endfunction
endclass
