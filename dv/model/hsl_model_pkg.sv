// Transaction-level reference model of the mapping block.
package hsl_model_pkg;

  // LIMITS
  localparam int SCORE_MAX = (1 << 23) - 1;
  localparam int LOOKBACK = 1024;
  localparam int HEAP_DEPTH = 256;
  localparam int PATH_NODES = 4096;
  localparam int PATH_MAX_VERTICES = 256;
  localparam int ITEM_MAX_BASES = 2048;
  localparam int REGION_WORDS = 128;
  localparam int PASS_WIDTH = 12;
  localparam int ED_MAX_DISTANCE = 383;
  localparam int DIST_MAX = (1 << 20) - 1;
  localparam int D_MAX = 65535;
  localparam int ROW_SPAD_BYTES = 20480;
  localparam int LINKS_PER_WORD = 4;
  localparam int ENTRIES_PER_PATH_WORD = 4;
  localparam longint INF = 64'sh0FFF_FFFF_FFFF;

  // CIGAR OPERATIONS
  localparam int OP_I = 1;
  localparam int OP_D = 2;
  localparam int OP_S = 4;
  localparam int OP_EQ = 7;
  localparam int OP_X = 8;

  // RECORD FLAGS
  localparam int FLAG_TRUNCATED = 0;
  localparam int FLAG_OVERFLOW = 1;
  localparam int FLAG_PATH_TRUNCATED = 2;
  localparam int FLAG_UNMAPPED = 3;
  localparam int FLAG_NO_SECOND = 4;

  // ITEM KINDS
  localparam int ITEM_ANCHOR = 0;
  localparam int ITEM_STEP = 1;
  localparam int ITEM_BRIDGE = 2;

  // ========================================================================
  // INPUT OBJECTS
  // ========================================================================

  class hsl_vertex_list;
    int vertices[$];
  endclass

  class hsl_vertex;
    byte unsigned bases[$];
    int edges[$];

    function int length();
      return bases.size();
    endfunction
  endclass

  class hsl_bubble;
    int entry_vertex;
    int exit_vertex;
    int first_row;
    hsl_vertex_list paths[$];

    function void add_path(int interior[$]);
      hsl_vertex_list path = new();
      path.vertices = interior;
      paths.push_back(path);
    endfunction
  endclass

  class hsl_bin_graph;
    hsl_vertex vertices[$];
    hsl_bubble bubbles[$];

    function int add_vertex(byte unsigned bases[$]);
      hsl_vertex vertex = new();
      vertex.bases = bases;
      vertices.push_back(vertex);
      return vertices.size() - 1;
    endfunction

    // Vertex of the given length with bases drawn from seed.
    function int add_random_vertex(int length, ref int unsigned seed);
      byte unsigned bases[$];
      for (int n = 0; n < length; n++) begin
        seed = seed * 1103515245 + 12345;
        bases.push_back(byte'((seed >> 16) & 3));
      end
      return add_vertex(bases);
    endfunction

    function void add_edge(int from_vertex, int to_vertex);
      vertices[from_vertex].edges.push_back(to_vertex);
    endfunction

    function hsl_bubble add_bubble(int entry_vertex, int exit_vertex, int first_row);
      hsl_bubble bubble = new();
      bubble.entry_vertex = entry_vertex;
      bubble.exit_vertex = exit_vertex;
      bubble.first_row = first_row;
      bubbles.push_back(bubble);
      return bubble;
    endfunction

    function int find_bubble(int entry_vertex, int exit_vertex);
      foreach (bubbles[n])
        if (bubbles[n].entry_vertex == entry_vertex && bubbles[n].exit_vertex == exit_vertex)
          return n;
      return -1;
    endfunction

    function int length(int vertex);
      return vertices[vertex].length();
    endfunction

    // Packed image size in bytes, header and areas each padded to 32 B. The bubble table
    // takes one word of two entries per entry vertex, and the bubble index 2 B per vertex.
    function longint image_bytes();
      longint edges = 0;
      longint bases = 0;
      longint path_words = 0;
      bit entry_vertices[int];
      foreach (vertices[n]) begin
        edges += vertices[n].edges.size();
        bases += vertices[n].length();
      end
      foreach (bubbles[n]) begin
        entry_vertices[bubbles[n].entry_vertex] = 1;
        foreach (bubbles[n].paths[p])
          path_words += 1 + (bubbles[n].paths[p].vertices.size() + 1) / 2;
      end
      return 64 + pad32(8 * vertices.size()) + pad32(4 * edges)
          + pad32(32 * entry_vertices.size()) + pad32(2 * vertices.size())
          + pad32(4 * path_words) + pad32((bases + 3) / 4);
    endfunction

    static function longint pad32(longint bytes);
      return (bytes + 31) / 32 * 32;
    endfunction
  endclass

  class hsl_anchor;
    int vertex;
    int r_end;
    longint q_end;
    int span;

    function new(int vertex = 0, int r_end = 0, longint q_end = 0, int span = 0);
      this.vertex = vertex;
      this.r_end = r_end;
      this.q_end = q_end;
      this.span = span;
    endfunction
  endclass

  class hsl_tile;
    int read_id;
    int tile_index;
    hsl_anchor anchors[$];
    byte unsigned query[$];
    int result_capacity;  // 32 B units

    function void add_anchor(int vertex, int r_end, longint q_end, int span);
      hsl_anchor anchor = new(vertex, r_end, q_end, span);
      anchors.push_back(anchor);
    endfunction
  endclass

  class hsl_job_params;
    int gamma = 'h0400;  // UQ4.12
    int max_gap = 5000;
    int x = 4;
    int o1 = 6;
    int e1 = 2;
    int o2 = 24;
    int e2 = 1;
    int k = 4;
    int kgc = 4;
    int factor = 'h20;  // UQ4.4
    int slack = 32;
    longint min_score = 0;
    int rho_c = 64;  // UQ0.8
    int rho_p = 64;
    int rows = 16;
    int job_tag = 0;
    int ir_banks = 0;  // banks per IR half, 0 leaves the IR half unchecked

    function int window();
      return 12 * rows;
    endfunction
  endclass

  // ========================================================================
  // RESULT OBJECTS
  // ========================================================================

  class hsl_anchor_result;
    int f;
    int pred;  // -1 when the start score wins
    int chain_start;
    int count;
    longint q_start;
    int r_start;
  endclass

  class hsl_chain;
    int vertex;
    int score;
    longint q_start;
    longint q_end;
    int r_start;
    int r_end;
    int count;
    int end_anchor;
  endclass

  class hsl_path;
    int vertices[$];  // v_a first, v_b last
    longint distance;
    int rank;

    function hsl_vertex_list interior();
      hsl_vertex_list list = new();
      for (int n = 1; n + 1 < vertices.size(); n++) list.vertices.push_back(vertices[n]);
      return list;
    endfunction
  endclass

  class hsl_search_result;
    hsl_path paths[$];
    bit truncated;
    int nodes;
    int heap_max;
    int pops;
  endclass

  class hsl_pair;
    int a;
    int b;
    bit bubble;
    int bubble_index;
    bit truncated;
    hsl_path paths[$];
    int edit[$];
    bit edit_overflow[$];
    int bridge;  // index into paths, -1 without a bridge
    longint dq;
  endclass

  class hsl_item;
    int kind;
    longint q_start;
    int q_len;
    byte unsigned path_seq[$];
    longint penalty;
    bit overflow;
  endclass

  class hsl_cigar_run;
    int op;
    longint len;

    function new(int op = 0, longint len = 0);
      this.op = op;
      this.len = len;
    endfunction
  endclass

  class hsl_record;
    int read_id;
    int tile_index;
    int job_tag;
    bit [7:0] flags;
    bit ir_overflow;  // the tile ends with a header-only IR_OVERFLOW record
    int mapq;
    int score;
    int second;
    longint query_start;
    longint query_end;
    int ref_start;
    int ref_end;
    int path[$];
    int chain_count;
    int item_count;
    longint penalty;
    hsl_item items[$];
    hsl_cigar_run cigar[$];  // the model's own CIGAR, one optimal choice
    byte unsigned path_seq[$];
    // intermediate results kept for the scoreboard
    hsl_anchor_result anchor_results[$];
    hsl_chain chains[$];
    hsl_pair pairs[$];
    int g[$];
    int gpred[$];
    int best_list[$];

    function longint bytes();
      return hsl_bin_graph::pad32(64 + 4 * path.size() + 4 * cigar.size());
    endfunction
  endclass

  class hsl_traffic;
    longint anchor_bytes;
    longint topology_bytes;
    longint record_bytes;
    longint query_bytes;

    function longint equation();
      return anchor_bytes + topology_bytes + record_bytes;
    endfunction

    function real excess(longint measured);
      return real'(measured) / real'(equation()) - 1.0;
    endfunction

    function real excess_with_query(longint measured);
      return real'(measured) / real'(equation() + query_bytes) - 1.0;
    endfunction
  endclass

  // ========================================================================
  // MODEL
  // ========================================================================

  class hsl_model;
    hsl_job_params params;
    hsl_bin_graph graph;

    function new(hsl_job_params params, hsl_bin_graph graph);
      this.params = params;
      this.graph = graph;
    endfunction

    // ---------------------------------------------------------------- SCORES

    static function int sat(longint value);
      if (value > SCORE_MAX) return SCORE_MAX;
      if (value < -SCORE_MAX) return -SCORE_MAX;
      return int'(value);
    endfunction

    static function int round_half_up(real value);
      return int'($floor(value + 0.5));
    endfunction

    static function real log2_real(real value);
      return $ln(value) / $ln(2.0);
    endfunction

    // Table value F(e, m) of the log2 approximation.
    static function int log2_table(int e, int m);
      if (e <= 6) return round_half_up(16.0 * log2_real(1.0 + real'(m) / 64.0));
      return round_half_up(16.0 * log2_real(1.0 + (real'(m) + 0.5) / 64.0));
    endfunction

    // log2(x) with 4 fraction bits, x from 1 to 65536.
    static function int log2_q4(longint x);
      int e = 0;
      int m;
      while ((x >> (e + 1)) != 0) e++;
      m = int'(((x << 6) >> e) & 63);
      return 16 * e + log2_table(e, m);
    endfunction

    // gamma*d + log2(d+1)/2, rounded once to 4 fraction bits.
    function longint penalty_q4(longint d);
      longint p = longint'(params.gamma) * d + (longint'(log2_q4(d + 1)) << 7);
      return (p + 128) >> 8;
    endfunction

    // Equation 1 in hardware arithmetic, 4 fraction bits.
    function longint lc_score(hsl_anchor j, hsl_anchor i, output bit valid);
      longint dr = longint'(i.r_end) - j.r_end;
      longint dq = i.q_end - j.q_end;
      longint d = (dr > dq) ? dr - dq : dq - dr;
      longint reward = i.span;
      valid = (i.vertex == j.vertex) && dr > 0 && dq > 0 && dr <= params.max_gap
          && dq <= params.max_gap;
      if (!valid) return 0;
      if (dr < reward) reward = dr;
      if (dq < reward) reward = dq;
      return (reward << 4) - penalty_q4(d);
    endfunction

    // Equation 1 in double precision, in bases.
    function real lc_score_real(hsl_anchor j, hsl_anchor i);
      real dr = real'(i.r_end) - real'(j.r_end);
      real dq = real'(i.q_end) - real'(j.q_end);
      real d = (dr > dq) ? dr - dq : dq - dr;
      real reward = i.span;
      if (dr < reward) reward = dr;
      if (dq < reward) reward = dq;
      return reward - real'(params.gamma) / 4096.0 * d - 0.5 * log2_real(d + 1.0);
    endfunction

    // ------------------------------------------------------- LINEAR CHAINING

    // Every predecessor of the lookback is scored, so no valid one can be hidden.
    function void linear_chain(hsl_tile tile, ref hsl_anchor_result results[$]);
      int first_of_vertex = 0;
      results.delete();
      foreach (tile.anchors[i]) begin
        hsl_anchor_result result = new();
        hsl_anchor anchor = tile.anchors[i];
        int best = anchor.span << 4;
        int pred = -1;
        int lo;
        bit valid;
        longint s;

        if (i == 0 || tile.anchors[i-1].vertex != anchor.vertex) first_of_vertex = i;
        lo = (first_of_vertex > i - LOOKBACK) ? first_of_vertex : i - LOOKBACK;

        // oldest first, so that the larger index wins a tie between predecessors
        for (int j = lo; j < i; j++) begin
          int candidate;
          s = lc_score(tile.anchors[j], anchor, valid);
          if (!valid) continue;
          candidate = sat(results[j].f + s);
          if (candidate > best || (pred >= 0 && candidate == best)) begin
            best = candidate;
            pred = j;
          end
        end

        result.f = best;
        result.pred = pred;
        if (pred < 0) begin
          result.chain_start = i;
          result.count = 1;
          result.q_start = anchor.q_end - anchor.span;
          result.r_start = anchor.r_end - anchor.span;
        end else begin
          result.chain_start = results[pred].chain_start;
          result.count = results[pred].count + 1;
          result.q_start = results[pred].q_start;
          result.r_start = results[pred].r_start;
        end
        results.push_back(result);
      end
    endfunction

    // One chain per vertex, then the minimum score filter.
    function void local_chains(hsl_tile tile, hsl_anchor_result results[$], ref hsl_chain chains[$]);
      int n = 0;
      chains.delete();
      while (n < tile.anchors.size()) begin
        int best = n;
        int m = n;
        while (m < tile.anchors.size() && tile.anchors[m].vertex == tile.anchors[n].vertex) begin
          if (results[m].f > results[best].f) best = m;
          m++;
        end
        if (longint'(results[best].f) >= params.min_score) begin
          hsl_chain chain = new();
          chain.vertex = tile.anchors[best].vertex;
          chain.score = results[best].f;
          chain.q_start = results[best].q_start;
          chain.q_end = tile.anchors[best].q_end;
          chain.r_start = results[best].r_start;
          chain.r_end = tile.anchors[best].r_end;
          chain.count = results[best].count;
          chain.end_anchor = best;
          chains.push_back(chain);
        end
        n = m;
      end
    endfunction

    // ------------------------------------------------------------ PATH SEARCH

    function longint threshold(longint estimate);
      longint t = ((longint'(params.factor) * estimate) >> 4) + params.slack;
      return (t > DIST_MAX) ? DIST_MAX : t;
    endfunction

    // Shortest-k search with the heap and node store of the path finder.
    function hsl_search_result shortest_k(int va, int r_end_a, int vb, int r_start_b,
                                          longint limit);
      hsl_search_result result = new();
      longint heap[$];
      int node_vertex[$];
      int node_parent[$];
      int settled[int];
      int paths_seen = 0;

      node_vertex.push_back(va);
      node_parent.push_back(-1);
      expand(0, va, longint'(graph.length(va)) - r_end_a, va, vb, r_start_b, limit, heap,
             result);

      while (heap.size() != 0 && paths_seen < params.k) begin
        int min_index = 0;
        longint key;
        longint distance;
        int w;
        int parent;
        for (int n = 1; n < heap.size(); n++) if (heap[n] < heap[min_index]) min_index = n;
        key = heap[min_index];
        heap.delete(min_index);
        result.pops++;
        distance = key >> 28;
        w = int'((key >> 12) & 'hFFFF);
        parent = int'(key & 'hFFF);
        if (!settled.exists(w)) settled[w] = 0;
        if (settled[w] >= params.k) continue;
        if (node_vertex.size() >= PATH_NODES) begin
          result.truncated = 1;
          break;
        end
        settled[w]++;
        node_vertex.push_back(w);
        node_parent.push_back(parent);
        if (w == vb) begin
          hsl_path path = new();
          int n = node_vertex.size() - 1;
          while (n >= 0) begin
            path.vertices.push_front(node_vertex[n]);
            n = node_parent[n];
          end
          path.distance = distance;
          path.rank = paths_seen;
          paths_seen++;
          if (path.vertices.size() > PATH_MAX_VERTICES) result.truncated = 1;
          else result.paths.push_back(path);
        end else begin
          expand(node_vertex.size() - 1, w, distance, va, vb, r_start_b, limit, heap, result);
        end
      end
      result.nodes = node_vertex.size();
      return result;
    endfunction

    function void expand(int node, int w, longint distance, int va, int vb, int r_start_b,
                         longint limit, ref longint heap[$], input hsl_search_result result);
      foreach (graph.vertices[w].edges[n]) begin
        int target = graph.vertices[w].edges[n];
        longint next;
        if (target <= va || target > vb) continue;
        next = distance + ((target == vb) ? r_start_b : graph.length(target));
        if (next > limit) continue;
        if (heap.size() >= HEAP_DEPTH) begin
          result.truncated = 1;
          continue;
        end
        heap.push_back((next << 28) | (longint'(target) << 12) | longint'(node));
        if (heap.size() > result.heap_max) result.heap_max = heap.size();
      end
    endfunction

    // Distance of a path given by its full vertex list.
    function longint path_distance(int vertices[$], int r_end_a, int r_start_b);
      longint distance = longint'(graph.length(vertices[0])) - r_end_a;
      for (int n = 1; n + 1 < vertices.size(); n++) distance += graph.length(vertices[n]);
      return distance + r_start_b;
    endfunction

    // Bases of a path between the end of chain a and the start of chain b.
    function void path_sequence(int vertices[$], int r_end_a, int r_start_b,
                                ref byte unsigned bases[$]);
      int last = vertices.size() - 1;
      bases.delete();
      for (int n = r_end_a; n < graph.length(vertices[0]); n++)
        bases.push_back(graph.vertices[vertices[0]].bases[n]);
      for (int v = 1; v < last; v++)
        foreach (graph.vertices[vertices[v]].bases[n])
          bases.push_back(graph.vertices[vertices[v]].bases[n]);
      for (int n = 0; n < r_start_b; n++) bases.push_back(graph.vertices[vertices[last]].bases[n]);
    endfunction

    // ----------------------------------------------------------- EDIT DISTANCE

    static function int edit_distance(byte unsigned a[$], byte unsigned b[$]);
      int row[$];
      for (int j = 0; j <= b.size(); j++) row.push_back(j);
      for (int i = 1; i <= a.size(); i++) begin
        int diagonal = row[0];
        row[0] = i;
        for (int j = 1; j <= b.size(); j++) begin
          int above = row[j];
          int best = diagonal + ((a[i-1] == b[j-1]) ? 0 : 1);
          if (row[j] + 1 < best) best = row[j] + 1;
          if (row[j-1] + 1 < best) best = row[j-1] + 1;
          row[j] = best;
          diagonal = above;
        end
      end
      return row[b.size()];
    endfunction

    // --------------------------------------------------------- GRAPH CHAINING

    function void graph_pairs(hsl_tile tile, hsl_chain chains[$], ref hsl_pair pairs[$]);
      pairs.delete();
      foreach (chains[b]) begin
        for (int a = b - params.kgc; a < b; a++) begin
          hsl_pair pair;
          longint estimate;
          if (a < 0) continue;
          if (chains[a].q_end > chains[b].q_start) continue;
          estimate = chains[b].q_start - chains[a].q_end;
          if (estimate > params.max_gap) continue;
          pair = new();
          pair.a = a;
          pair.b = b;
          pair.dq = estimate;
          pair.bridge = -1;
          pair.bubble_index = graph.find_bubble(chains[a].vertex, chains[b].vertex);
          pair.bubble = (pair.bubble_index >= 0);
          if (pair.bubble) begin
            hsl_bubble bubble = graph.bubbles[pair.bubble_index];
            foreach (bubble.paths[p]) begin
              hsl_path path = new();
              path.vertices = bubble.paths[p].vertices;
              path.vertices.push_front(chains[a].vertex);
              path.vertices.push_back(chains[b].vertex);
              path.distance = path_distance(path.vertices, chains[a].r_end, chains[b].r_start);
              path.rank = p;
              pair.paths.push_back(path);
            end
          end else begin
            hsl_search_result search = shortest_k(chains[a].vertex, chains[a].r_end,
                                                  chains[b].vertex, chains[b].r_start,
                                                  threshold(estimate));
            pair.paths = search.paths;
            pair.truncated = search.truncated;
          end
          select_bridge(tile, chains, pair);
          pairs.push_back(pair);
        end
      end
    endfunction

    function void select_bridge(hsl_tile tile, hsl_chain chains[$], hsl_pair pair);
      byte unsigned gap[$];
      if (pair.paths.size() == 0) return;
      if (pair.paths.size() == 1) begin
        pair.bridge = 0;
        return;
      end
      for (longint n = chains[pair.a].q_end; n < chains[pair.b].q_start; n++)
        gap.push_back(tile.query[n]);
      foreach (pair.paths[p]) begin
        byte unsigned bases[$];
        int edits;
        bit overflow;
        path_sequence(pair.paths[p].vertices, chains[pair.a].r_end, chains[pair.b].r_start,
                      bases);
        overflow = gap.size() > ITEM_MAX_BASES || bases.size() > ITEM_MAX_BASES;
        edits = overflow ? 0 : edit_distance(gap, bases);
        if (edits > ED_MAX_DISTANCE) overflow = 1;
        pair.edit.push_back(overflow ? 0 : edits);
        pair.edit_overflow.push_back(overflow);
        if (pair.bridge < 0 || bridge_before(pair, p, pair.bridge)) pair.bridge = p;
      end
    endfunction

    // True when path p of the pair ranks before path q as a bridge.
    static function bit bridge_before(hsl_pair pair, int p, int q);
      if (pair.edit_overflow[p] != pair.edit_overflow[q]) return !pair.edit_overflow[p];
      if (pair.edit[p] != pair.edit[q]) return pair.edit[p] < pair.edit[q];
      if (pair.paths[p].distance != pair.paths[q].distance) return pair.paths[p].distance < pair.paths[q].distance;
      return pair.paths[p].rank < pair.paths[q].rank;
    endfunction

    function void graph_chain(hsl_chain chains[$], hsl_pair pairs[$], ref int g[$],
                              ref int gpred[$]);
      g.delete();
      gpred.delete();
      foreach (chains[b]) begin
        int best = chains[b].score;
        int pred = -1;
        foreach (pairs[n]) begin
          longint dr;
          longint d;
          int candidate;
          if (pairs[n].b != b || pairs[n].bridge < 0) continue;
          dr = pairs[n].paths[pairs[n].bridge].distance;
          d = (dr > pairs[n].dq) ? dr - pairs[n].dq : pairs[n].dq - dr;
          if (d > D_MAX) d = D_MAX;
          candidate = sat(longint'(g[pairs[n].a]) + chains[b].score - penalty_q4(d));
          if (candidate > best || (pred >= 0 && candidate == best && pairs[n].a > pred)) begin
            best = candidate;
            pred = pairs[n].a;
          end
        end
        g.push_back(best);
        gpred.push_back(pred);
      end
    endfunction

    // ---------------------------------------------------------- MAPPING QUALITY

    static function int reciprocal(int m);
      return ((32'd1 << 24) / (256 + m) + 1) >> 1;
    endfunction

    static function int mapq(int s1, int s2);
      int e = 0;
      int m;
      longint u;
      longint q;
      if (s1 <= 0) return 0;
      if (s2 < 0) s2 = 0;
      if (s2 >= s1) return 0;
      while ((s1 >> (e + 1)) != 0) e++;
      m = int'(((longint'(s1) << 8) >> e) & 255);
      u = 60 * longint'(s2) * reciprocal(m);
      q = (u + (longint'(1) << (e + 14))) >> (e + 15);
      if (q >= 60) return 0;
      return 60 - int'(q);
    endfunction

    // -------------------------------------------------------------- ALIGNMENT

    function longint gap_cost(longint length);
      longint first;
      longint second;
      if (length == 0) return 0;
      first = params.o1 + length * params.e1;
      second = params.o2 + length * params.e2;
      return (first < second) ? first : second;
    endfunction

    // Quadratic Gotoh DP with two affine gap pairs, global, penalty only.
    function longint gotoh(byte unsigned query[$], byte unsigned path[$]);
      hsl_cigar_run runs[$];
      return gotoh_align(query, path, 0, runs);
    endfunction

    // The same DP, optionally with a traceback into CIGAR runs.
    function longint gotoh_align(byte unsigned query[$], byte unsigned path[$], bit traceback,
                                 ref hsl_cigar_run runs[$]);
      int n = query.size();
      int m = path.size();
      int width = m + 1;
      longint h[];
      longint i1[];
      longint d1[];
      longint i2[];
      longint d2[];
      longint result;
      h = new[(n + 1) * width];
      i1 = new[(n + 1) * width];
      d1 = new[(n + 1) * width];
      i2 = new[(n + 1) * width];
      d2 = new[(n + 1) * width];
      for (int i = 0; i <= n; i++) begin
        for (int j = 0; j <= m; j++) begin
          int c = i * width + j;
          longint best;
          i1[c] = INF;
          d1[c] = INF;
          i2[c] = INF;
          d2[c] = INF;
          if (i > 0) begin
            i1[c] = min2(h[c-width] + params.o1 + params.e1, i1[c-width] + params.e1);
            i2[c] = min2(h[c-width] + params.o2 + params.e2, i2[c-width] + params.e2);
          end
          if (j > 0) begin
            d1[c] = min2(h[c-1] + params.o1 + params.e1, d1[c-1] + params.e1);
            d2[c] = min2(h[c-1] + params.o2 + params.e2, d2[c-1] + params.e2);
          end
          if (i == 0 && j == 0) best = 0;
          else best = min2(min2(i1[c], i2[c]), min2(d1[c], d2[c]));
          if (i > 0 && j > 0)
            best = min2(best, h[c-width-1] + ((query[i-1] == path[j-1]) ? 0 : params.x));
          h[c] = best;
        end
      end
      result = h[n * width + m];
      if (traceback) begin
        // walk back in the state machine H, I1, D1, I2, D2
        int i = n;
        int j = m;
        int state = 0;
        runs.delete();
        while (i > 0 || j > 0) begin
          int c = i * width + j;
          if (state == 0) begin
            if (i > 0 && j > 0 && h[c] == h[c-width-1] + ((query[i-1] == path[j-1]) ? 0 : params.x)) begin
              push_run(runs, (query[i-1] == path[j-1]) ? OP_EQ : OP_X, 1);
              i--;
              j--;
            end else if (h[c] == i1[c]) state = 1;
            else if (h[c] == i2[c]) state = 3;
            else if (h[c] == d1[c]) state = 2;
            else state = 4;
          end else if (state == 1 || state == 3) begin
            longint open = (state == 1) ? params.o1 + params.e1 : params.o2 + params.e2;
            longint extend = (state == 1) ? params.e1 : params.e2;
            longint here = (state == 1) ? i1[c] : i2[c];
            longint earlier = (state == 1) ? i1[c-width] : i2[c-width];
            push_run(runs, OP_I, 1);
            i--;
            if (here == h[c-width] + open) state = 0;
            else if (here != earlier + extend) state = 0;
          end else begin
            longint open = (state == 2) ? params.o1 + params.e1 : params.o2 + params.e2;
            longint extend = (state == 2) ? params.e1 : params.e2;
            longint here = (state == 2) ? d1[c] : d2[c];
            longint earlier = (state == 2) ? d1[c-1] : d2[c-1];
            push_run(runs, OP_D, 1);
            j--;
            if (here == h[c-1] + open) state = 0;
            else if (here != earlier + extend) state = 0;
          end
        end
        reverse_runs(runs);
      end
      return result;
    endfunction

    static function longint min2(longint a, longint b);
      return (a < b) ? a : b;
    endfunction

    // Appends a run, merging with the last one of the same operation.
    static function void push_run(ref hsl_cigar_run runs[$], input int op, input longint len);
      hsl_cigar_run run;
      if (len == 0) return;
      if (runs.size() != 0 && runs[runs.size()-1].op == op) begin
        runs[runs.size()-1].len += len;
        return;
      end
      run = new(op, len);
      runs.push_back(run);
    endfunction

    static function void reverse_runs(ref hsl_cigar_run runs[$]);
      hsl_cigar_run reversed[$];
      foreach (runs[n]) reversed.push_front(runs[n]);
      runs = reversed;
    endfunction

    // Words one region needs over scores 0..final, for every region.
    function void wavefront_words(longint final_score, ref longint words[5]);
      longint lo[5][$];
      longint hi[5][$];
      bit present[5][$];
      int open[5];
      int extend[5];
      int shift[5];
      open = '{0, params.o1, params.o1, params.o2, params.o2};
      extend = '{0, params.e1, params.e1, params.e2, params.e2};
      shift = '{0, -1, 1, -1, 1};
      foreach (words[r]) words[r] = 0;
      for (longint s = 0; s <= final_score; s++) begin
        longint mlo = 0;
        longint mhi = 0;
        bit mpresent = (s == 0);
        for (int r = 1; r < 5; r++) begin
          longint glo = 0;
          longint ghi = 0;
          bit gpresent = 0;
          longint source = s - open[r] - extend[r];
          if (source >= 0 && present[0][source])
            merge(glo, ghi, gpresent, lo[0][source], hi[0][source]);
          source = s - extend[r];
          if (source >= 0 && present[r][source])
            merge(glo, ghi, gpresent, lo[r][source], hi[r][source]);
          lo[r].push_back(glo + shift[r]);
          hi[r].push_back(ghi + shift[r]);
          present[r].push_back(gpresent);
        end
        if (s - params.x >= 0 && present[0][s-params.x])
          merge(mlo, mhi, mpresent, lo[0][s-params.x], hi[0][s-params.x]);
        for (int r = 1; r < 5; r++)
          if (present[r][s]) merge(mlo, mhi, mpresent, lo[r][s], hi[r][s]);
        lo[0].push_back(mlo);
        hi[0].push_back(mhi);
        present[0].push_back(mpresent);
        for (int r = 0; r < 5; r++)
          if (present[r][s]) words[r] += (hi[r][s] - lo[r][s] + PASS_WIDTH) / PASS_WIDTH;
      end
    endfunction

    static function void merge(ref longint lo, ref longint hi, ref bit present, input longint source_lo,
                               input longint source_hi);
      if (!present || source_lo < lo) lo = source_lo;
      if (!present || source_hi > hi) hi = source_hi;
      present = 1;
    endfunction

    // Penalty and overflow of one item, and the model's own runs for it.
    function void align_item(hsl_item item, byte unsigned query[$], ref hsl_cigar_run runs[$]);
      longint words[5];
      runs.delete();
      item.overflow = item.q_len > ITEM_MAX_BASES || item.path_seq.size() > ITEM_MAX_BASES;
      if (!item.overflow) begin
        byte unsigned part[$];
        for (int n = 0; n < item.q_len; n++) part.push_back(query[item.q_start+n]);
        item.penalty = gotoh_align(part, item.path_seq, 1, runs);
        wavefront_words(item.penalty, words);
        foreach (words[r]) if (words[r] > REGION_WORDS) item.overflow = 1;
      end
      if (item.overflow) begin
        runs.delete();
        push_run(runs, OP_I, item.q_len);
        push_run(runs, OP_D, item.path_seq.size());
        item.penalty = gap_cost(item.q_len) + gap_cost(item.path_seq.size());
      end
    endfunction

    // ----------------------------------------------------------- CIGAR CHECK

    // Checks a run list against the query, the path sequence and the item list.
    // Returns an empty string when the CIGAR is correct.
    function string check_cigar(hsl_cigar_run runs[$], byte unsigned query[$], hsl_record rec,
                                output longint penalty);
      longint qpos = 0;
      longint ppos = 0;
      int item = 0;
      longint item_q_end;
      longint item_p_end;
      longint item_penalty = 0;
      longint expected;
      int last_op = 0;
      int run_index = 0;
      longint left = 0;
      int op = 0;
      penalty = 0;

      if (rec.items.size() == 0) begin
        if (runs.size() != 0) return "unmapped record has CIGAR runs";
        return "";
      end
      foreach (runs[n]) begin
        if (runs[n].len <= 0) return $sformatf("run %0d has length %0d", n, runs[n].len);
        if (runs[n].op == last_op) return $sformatf("run %0d repeats operation %0d", n, runs[n].op);
        last_op = runs[n].op;
      end

      // leading soft clip
      if (rec.query_start > 0) begin
        if (runs.size() == 0 || runs[0].op != OP_S || runs[0].len != rec.query_start)
          return "leading soft clip does not match the query start";
        run_index = 1;
      end
      qpos = rec.query_start;
      item_q_end = qpos + rec.items[0].q_len;
      item_p_end = rec.items[0].path_seq.size();
      expected = rec.items[0].penalty;

      // walk one base at a time, cutting runs at item boundaries
      while (item < rec.items.size()) begin
        int step_op;
        while (qpos == item_q_end && ppos == item_p_end) begin
          if (item_penalty != expected)
            return $sformatf("item %0d penalty %0d, expected %0d", item, item_penalty, expected);
          penalty += item_penalty;
          item_penalty = 0;
          op = 0;
          item++;
          if (item == rec.items.size()) break;
          item_q_end += rec.items[item].q_len;
          item_p_end += rec.items[item].path_seq.size();
          expected = rec.items[item].penalty;
        end
        if (item == rec.items.size()) break;
        if (left == 0) begin
          if (run_index >= runs.size()) return "runs end before the aligned range";
          left = runs[run_index].len;
          step_op = runs[run_index].op;
          run_index++;
        end else step_op = runs[run_index-1].op;
        if (step_op == OP_S) return "soft clip inside the aligned range";
        if ((step_op == OP_I || step_op == OP_EQ || step_op == OP_X) && qpos >= item_q_end)
          return $sformatf("item %0d: query consumed past its end", item);
        if ((step_op == OP_D || step_op == OP_EQ || step_op == OP_X) && ppos >= item_p_end)
          return $sformatf("item %0d: path consumed past its end", item);
        case (step_op)
          OP_EQ, OP_X: begin
            bit equal = query[qpos] == rec.path_seq[ppos];
            if (equal != (step_op == OP_EQ))
              return $sformatf("operation %0d wrong at query %0d path %0d", step_op, qpos, ppos);
            if (step_op == OP_X) item_penalty += params.x;
            qpos++;
            ppos++;
          end
          OP_I: begin
            if (op != OP_I) item_penalty += gap_cost(min2(left, item_q_end - qpos));
            qpos++;
          end
          OP_D: begin
            if (op != OP_D) item_penalty += gap_cost(min2(left, item_p_end - ppos));
            ppos++;
          end
          default: return $sformatf("unknown operation %0d", step_op);
        endcase
        op = step_op;
        left--;
      end
      if (left != 0) return "a run crosses the end of the aligned range";
      if (ppos != rec.path_seq.size()) return "path sequence not consumed exactly";

      // trailing soft clip
      if (qpos < query.size()) begin
        if (run_index != runs.size() - 1 || runs[run_index].op != OP_S
            || runs[run_index].len != query.size() - qpos)
          return "trailing soft clip does not match the query end";
      end else if (run_index != runs.size()) return "runs after the aligned range";
      return "";
    endfunction

    // ----------------------------------------------------------- WHOLE TILE

    function hsl_record map_tile(hsl_tile tile);
      hsl_record rec = new();
      int best;
      bit on_list[int];
      rec.read_id = tile.read_id;
      rec.tile_index = tile.tile_index;
      rec.job_tag = params.job_tag;

      linear_chain(tile, rec.anchor_results);
      local_chains(tile, rec.anchor_results, rec.chains);
      if (rec.chains.size() == 0) begin
        rec.flags[FLAG_UNMAPPED] = 1;
        return rec;
      end
      graph_pairs(tile, rec.chains, rec.pairs);
      if (ir_overflows(tile, rec)) begin
        rec.ir_overflow = 1;
        return rec;
      end
      foreach (rec.pairs[n]) if (rec.pairs[n].truncated) rec.flags[FLAG_PATH_TRUNCATED] = 1;
      graph_chain(rec.chains, rec.pairs, rec.g, rec.gpred);

      // best and second best
      best = 0;
      foreach (rec.g[n]) if (rec.g[n] > rec.g[best]) best = n;
      for (int c = best; c >= 0; c = rec.gpred[c]) begin
        rec.best_list.push_front(c);
        on_list[c] = 1;
      end
      rec.score = rec.g[best];
      rec.second = 0;
      rec.flags[FLAG_NO_SECOND] = 1;
      foreach (rec.g[n]) begin
        if (on_list.exists(n)) continue;
        if (rec.flags[FLAG_NO_SECOND] || rec.g[n] > rec.second) rec.second = rec.g[n];
        rec.flags[FLAG_NO_SECOND] = 0;
      end
      rec.mapq = mapq(rec.score, rec.second);

      build_items(tile, rec);
      if (record_area_full(tile, rec)) rec.ir_overflow = 1;
      return rec;
    endfunction

    // The lower half of the IR half holds the anchor links, then the chain table upward and
    // the pair list downward from its top, one word per kept chain and per pair result
    // (pairs that fail the gap rule included). The upper half holds the path records, a
    // header word and four entries per word, one entry per path vertex.
    function bit ir_overflows(hsl_tile tile, hsl_record rec);
      longint ir_words;
      longint lower;
      longint upper;
      longint pair_results = 0;
      longint record_words = 0;
      if (params.ir_banks == 0) return 0;
      ir_words = longint'(params.ir_banks) * ((params.rows == 16) ? 1024 : 256);
      lower = ir_words / 2;
      upper = ir_words - lower;
      foreach (rec.chains[b]) pair_results += (b < params.kgc) ? b : params.kgc;
      if ((tile.anchors.size() + LINKS_PER_WORD - 1) / LINKS_PER_WORD + rec.chains.size()
          + pair_results > lower)
        return 1;
      foreach (rec.pairs[n])
        foreach (rec.pairs[n].paths[p])
          record_words += 1 + (rec.pairs[n].paths[p].vertices.size() + ENTRIES_PER_PATH_WORD - 1)
              / ENTRIES_PER_PATH_WORD;
      return record_words > upper;
    endfunction

    // After graph chaining the record is assembled in the lower half from the word past the
    // chain table up to the middle: two header words, then the path entries and the CIGAR
    // runs, eight per word. It counts the model's own runs, so a design that picks another
    // optimal alignment can decide a tile at the edge differently.
    function bit record_area_full(hsl_tile tile, hsl_record rec);
      longint lower;
      if (params.ir_banks == 0) return 0;
      lower = longint'(params.ir_banks) * ((params.rows == 16) ? 1024 : 256) / 2;
      return record_area_words(tile, rec) > lower;
    endfunction

    // Lower-half words up to the end of the record area.
    function longint record_area_words(hsl_tile tile, hsl_record rec);
      return (tile.anchors.size() + LINKS_PER_WORD - 1) / LINKS_PER_WORD + rec.chains.size() + 2
          + (rec.path.size() + rec.cigar.size() + 7) / 8;
    endfunction

    // Alignment items, record path, path sequence and the model's CIGAR.
    function void build_items(hsl_tile tile, hsl_record rec);
      hsl_chain first = rec.chains[rec.best_list[0]];
      hsl_chain last = rec.chains[rec.best_list[rec.best_list.size()-1]];
      rec.chain_count = rec.best_list.size();
      rec.query_start = first.q_start;
      rec.query_end = last.q_end;
      rec.ref_start = first.r_start;
      rec.ref_end = last.r_end;
      rec.cigar.delete();
      push_run(rec.cigar, OP_S, first.q_start);

      foreach (rec.best_list[n]) begin
        hsl_chain chain = rec.chains[rec.best_list[n]];
        int anchors[$];

        // bridge from the previous chain
        if (n > 0) begin
          hsl_chain previous = rec.chains[rec.best_list[n-1]];
          hsl_pair pair = find_pair(rec, rec.best_list[n-1], rec.best_list[n]);
          hsl_path bridge = pair.paths[pair.bridge];
          hsl_item item = new();
          item.kind = ITEM_BRIDGE;
          item.q_start = previous.q_end;
          item.q_len = int'(chain.q_start - previous.q_end);
          path_sequence(bridge.vertices, previous.r_end, chain.r_start, item.path_seq);
          for (int v = 1; v + 1 < bridge.vertices.size(); v++) rec.path.push_back(bridge.vertices[v]);
          add_item(tile, rec, item);
        end
        rec.path.push_back(chain.vertex);

        // anchors of the chain, first to last
        for (int a = chain.end_anchor; a >= 0; a = rec.anchor_results[a].pred) anchors.push_front(a);
        foreach (anchors[m]) begin
          hsl_anchor anchor = tile.anchors[anchors[m]];
          hsl_item item = new();
          int r_from;
          if (m == 0) begin
            item.kind = ITEM_ANCHOR;
            item.q_start = anchor.q_end - anchor.span;
            item.q_len = anchor.span;
            r_from = anchor.r_end - anchor.span;
          end else begin
            hsl_anchor previous_anchor = tile.anchors[anchors[m-1]];
            item.kind = ITEM_STEP;
            item.q_start = previous_anchor.q_end;
            item.q_len = int'(anchor.q_end - previous_anchor.q_end);
            r_from = previous_anchor.r_end;
          end
          for (int b = r_from; b < anchor.r_end; b++)
            item.path_seq.push_back(graph.vertices[chain.vertex].bases[b]);
          add_item(tile, rec, item);
        end
      end
      push_run(rec.cigar, OP_S, tile.query.size() - last.q_end);
      rec.item_count = rec.items.size();
    endfunction

    function void add_item(hsl_tile tile, hsl_record rec, hsl_item item);
      hsl_cigar_run runs[$];
      if (item.q_len == 0 && item.path_seq.size() == 0) return;
      align_item(item, tile.query, runs);
      if (item.overflow) rec.flags[FLAG_OVERFLOW] = 1;
      rec.penalty += item.penalty;
      foreach (runs[n]) push_run(rec.cigar, runs[n].op, runs[n].len);
      foreach (item.path_seq[n]) rec.path_seq.push_back(item.path_seq[n]);
      rec.items.push_back(item);
    endfunction

    function hsl_pair find_pair(hsl_record rec, int a, int b);
      foreach (rec.pairs[n]) if (rec.pairs[n].a == a && rec.pairs[n].b == b) return rec.pairs[n];
      return null;
    endfunction

    // ------------------------------------------------- TILE CHECKS

    // Anchors must be nondecreasing in vertex, then r_end, then q_end. Equal keys pass.
    static function bit anchors_in_order(hsl_tile tile);
      for (int n = 1; n < tile.anchors.size(); n++) begin
        hsl_anchor earlier = tile.anchors[n-1];
        hsl_anchor anchor = tile.anchors[n];
        if (anchor.vertex != earlier.vertex) begin
          if (anchor.vertex < earlier.vertex) return 0;
        end else if (anchor.r_end != earlier.r_end) begin
          if (anchor.r_end < earlier.r_end) return 0;
        end else if (anchor.q_end < earlier.q_end) return 0;
      end
      return 1;
    endfunction

    // ------------------------------------------------- CAPACITY AND TRAFFIC

    // Equation 6 per logical bank. Bank counts are per half.
    function bit capacity_ok(hsl_tile tile, int anchor_banks, int ir_banks, int seq_banks,
                             int topo_banks, longint bank_bytes, longint image_bytes);
      longint t = tile.anchors.size();
      longint q = tile.query.size();
      longint ir = 8 * t + (((32 * params.rho_c + 64 * params.rho_p) * t + 255) >> 8);
      if (16 * t > anchor_banks * bank_bytes) return 0;
      if (32 * ((q + 127) / 128) > seq_banks * bank_bytes) return 0;
      if (ir > ir_banks * bank_bytes) return 0;
      if (image_bytes > topo_banks * bank_bytes) return 0;
      return 1;
    endfunction

    // Equation 5 over one job.
    static function hsl_traffic traffic(hsl_tile tiles[$], hsl_record records[$],
                                        longint image_bytes_loaded);
      hsl_traffic result = new();
      result.topology_bytes = image_bytes_loaded;
      foreach (tiles[n]) begin
        result.anchor_bytes += 16 * tiles[n].anchors.size();
        result.query_bytes += 32 * ((tiles[n].query.size() + 127) / 128);
      end
      foreach (records[n]) result.record_bytes += records[n].bytes();
      return result;
    endfunction
  endclass

  // ========================================================================
  // EXHAUSTIVE PATH ENUMERATOR
  // ========================================================================

  // Lists every path of a small graph and sorts it, as a check of the search.
  class hsl_path_enumerator;
    hsl_bin_graph graph;
    hsl_path found[$];
    int stack[$];

    function new(hsl_bin_graph graph);
      this.graph = graph;
    endfunction

    function void enumerate(int va, int r_end_a, int vb, int r_start_b, longint limit, int k,
                            ref hsl_path paths[$]);
      found.delete();
      stack.delete();
      stack.push_back(va);
      walk(va, vb, r_end_a, r_start_b, limit);
      sort_found();
      paths.delete();
      foreach (found[n]) begin
        if (n >= k) break;
        found[n].rank = n;
        paths.push_back(found[n]);
      end
    endfunction

    function void walk(int va, int vb, int r_end_a, int r_start_b, longint limit);
      int here = stack[stack.size()-1];
      if (here == vb) begin
        hsl_path path = new();
        path.vertices = stack;
        path.distance = longint'(graph.length(va)) - r_end_a + r_start_b;
        for (int n = 1; n + 1 < stack.size(); n++) path.distance += graph.length(stack[n]);
        if (path.distance <= limit) found.push_back(path);
        return;
      end
      foreach (graph.vertices[here].edges[n]) begin
        int next = graph.vertices[here].edges[n];
        if (next <= va || next > vb) continue;
        stack.push_back(next);
        walk(va, vb, r_end_a, r_start_b, limit);
        void'(stack.pop_back());
      end
    endfunction

    // Distance first, then vertex lists compared backward from the target.
    static function bit ranks_before(hsl_path p, hsl_path q);
      int i = p.vertices.size() - 1;
      int j = q.vertices.size() - 1;
      if (p.distance != q.distance) return p.distance < q.distance;
      while (i >= 0 && j >= 0) begin
        if (p.vertices[i] != q.vertices[j]) return p.vertices[i] < q.vertices[j];
        i--;
        j--;
      end
      return i < j;
    endfunction

    function void sort_found();
      for (int n = 1; n < found.size(); n++) begin
        hsl_path moving = found[n];
        int m = n - 1;
        while (m >= 0 && ranks_before(moving, found[m])) begin
          found[m+1] = found[m];
          m--;
        end
        found[m+1] = moving;
      end
    endfunction
  endclass

endpackage
