// Scenario generator, independent references and agents of the hsl_flt unit test.
package tb_hsl_flt_pkg;

  import hsl_model_pkg::*;

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  // BUFFER PLACEMENT (word addresses, large split 4/4/4/4 banks per half)
  localparam int ANCHOR_BASE0 = 'h0000;
  localparam int ANCHOR_BASE1 = 'h1000;
  localparam int IR_BASE0 = 'h2000;
  localparam int IR_BASE1 = 'h3000;
  localparam int IR_WORDS = 'h1000;
  localparam int TOPO_BASE = 'h6000;

  // ==========================================================================
  // LOG
  // ==========================================================================

  class flt_log;
    static int errors = 0;
    static int checks = 0;

    static function void error(string text);
      errors++;
      if (errors <= 40) $display("ERROR: %s", text);
    endfunction

    static function void equal(longint got, longint expected, string what);
      checks++;
      if (got != expected) error($sformatf("%s is %0d, expected %0d", what, got, expected));
    endfunction
  endclass

  // ==========================================================================
  // INDEPENDENT REFERENCES
  // ==========================================================================

  class flt_ref;
    // F(e, m) of the log2 approximation, exact below e = 7 and midpoint above
    static
    int
    table_low[64] = '{
        0,
        0,
        1,
        1,
        1,
        2,
        2,
        2,
        3,
        3,
        3,
        4,
        4,
        4,
        5,
        5,
        5,
        5,
        6,
        6,
        6,
        7,
        7,
        7,
        7,
        8,
        8,
        8,
        8,
        9,
        9,
        9,
        9,
        10,
        10,
        10,
        10,
        11,
        11,
        11,
        11,
        11,
        12,
        12,
        12,
        12,
        13,
        13,
        13,
        13,
        13,
        14,
        14,
        14,
        14,
        14,
        15,
        15,
        15,
        15,
        15,
        15,
        16,
        16
    };
    static
    int
    table_high[64] = '{
        0,
        1,
        1,
        1,
        2,
        2,
        2,
        3,
        3,
        3,
        4,
        4,
        4,
        4,
        5,
        5,
        5,
        6,
        6,
        6,
        6,
        7,
        7,
        7,
        7,
        8,
        8,
        8,
        9,
        9,
        9,
        9,
        9,
        10,
        10,
        10,
        10,
        11,
        11,
        11,
        11,
        12,
        12,
        12,
        12,
        12,
        13,
        13,
        13,
        13,
        13,
        14,
        14,
        14,
        14,
        14,
        15,
        15,
        15,
        15,
        15,
        16,
        16,
        16
    };

    static function int saturate(longint value);
      if (value > 64'sd8388607) return 8388607;
      if (value < -64'sd8388607) return -8388607;
      return int'(value);
    endfunction

    static function longint p4(int gamma, longint d);
      longint x = d + 1;
      int e = 0;
      int m;
      longint l;
      while ((x >> (e + 1)) != 0) e++;
      m = int'(((x << 6) >> e) & 63);
      l = 16 * e + ((e <= 6) ? table_low[m] : table_high[m]);
      return (longint'(gamma) * d + (l << 7) + 128) >> 8;
    endfunction

    static function int reciprocal(int m);
      return ((1 << 24) / (256 + m) + 1) >> 1;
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
      return (q >= 60) ? 0 : 60 - int'(q);
    endfunction

    static function int gap_d(longint dr, longint dq);
      longint d = (dr > dq) ? dr - dq : dq - dr;
      return (d > 65535) ? 65535 : int'(d);
    endfunction
  endclass

  // ==========================================================================
  // SCENARIO
  // ==========================================================================

  // One pair result as the path finder reports it, in pair-list order.
  class flt_pair_slot;
    int a;
    int b;
    hsl_pair pair;  // null when the pair is no candidate
    int first_addr;
    int addr[$];  // record address per path
    int codes[$];  // record words per path
  endclass

  class flt_case;
    string name;
    int tile;
    int slot;
    int parity;
    int status_in = 0;  // non-OK asks for a header-only record
    int capacity = 200;
    int body_resp = 0;
    int header_resp = 0;
    int overflow_pct = 0;
    int ir_words = IR_WORDS;
    bit ir_overflow;  // the lower half is sized to overflow at run time
    bit area_overflow;  // the lower half is sized so that only the record area overflows
    bit lag_gpf;  // the path finder starts only after the filter's LC done
    longint record_addr;
    int load_resp = 0;  // failed load of a header-only BUS_ERROR tile
    int load_class = 0;
    int order_anchor = -1;  // anchor whose vertex is rewritten
    int order_vertex;
    bit bad_order;  // the rewritten vertex puts the anchors out of order

    hsl_job_params params;
    hsl_bin_graph graph;
    hsl_model model;
    hsl_tile tile_data;
    int seq_base[$];
    byte unsigned graph_bases[$];
    hsl_anchor_result results[$];
    hsl_chain all_chains[$];
    hsl_record rec;
    flt_pair_slot pair_list[$];
    int run_ops[$];
    longint run_lens[$];
    bit is_unmapped;

    function int anchor_base();
      return parity ? ANCHOR_BASE1 : ANCHOR_BASE0;
    endfunction

    function int ir_base();
      return parity ? IR_BASE1 : IR_BASE0;
    endfunction

    function int chain_base();
      return ir_base() + (tile_data.anchors.size() + 3) / 4;
    endfunction

    function bit in_ir_half(int addr);
      return addr >= ir_base() && addr < ir_base() + ir_words;
    endfunction

    // A tile outside the anchor rules of the algorithm specification has no defined record, so a
    // generator slip shows here and not as a wrong record. An order case is checked with the
    // vertex that it writes over one anchor.
    function string tile_problem();
      if (tile_data.query.size() == 0) return "empty query";
      if (tile_data.anchors.size() == 0 || tile_data.anchors.size() > HSL_MAX_ANCHORS)
        return $sformatf("%0d anchors", tile_data.anchors.size());
      foreach (tile_data.anchors[i]) begin
        hsl_anchor anchor = tile_data.anchors[i];
        int vertex = (i == order_anchor) ? order_vertex : anchor.vertex;
        if (vertex < 0 || vertex >= graph.vertices.size())
          return $sformatf("anchor %0d on vertex %0d of %0d", i, vertex, graph.vertices.size());
        if (anchor.span < 1 || anchor.r_end < anchor.span || anchor.r_end > graph.length(vertex) ||
            anchor.q_end < anchor.span || anchor.q_end > tile_data.query.size())
          return {
            $sformatf("anchor %0d outside its vertex of %0d or the query of %0d bases", i,
                      graph.length(vertex), tile_data.query.size()),
            $sformatf(" (r_end %0d, q_end %0d, span %0d)", anchor.r_end, anchor.q_end, anchor.span)
          };
      end
      return "";
    endfunction

    function bit header_only();
      return status_in != 0;
    endfunction

    // Room for the anchor links and a single chain, so the second kept chain
    // overflows the lower half.
    function void shrink_ir();
      ir_overflow = 1;
      ir_words = 2 * ((tile_data.anchors.size() + 3) / 4 + 1);
    endfunction

    // Body words of the record, with the runs that the traceback model will
    // send for the tile's items, joined across items as it joins them.
    function int record_body_words();
      hsl_cigar_run item_runs[$];
      int runs = 0;
      bit holding = 0;
      int held_op = 0;
      foreach (rec.items[i]) begin
        model.align_item(rec.items[i], tile_data.query, item_runs);
        foreach (item_runs[n]) begin
          if (!holding || held_op != item_runs[n].op) runs++;
          holding = 1;
          held_op = item_runs[n].op;
        end
      end
      runs += (rec.query_start != 0) + (rec.query_end != tile_data.query.size());
      return (rec.path.size() + runs + 7) / 8;
    endfunction

    // A lower half that holds the links, chains and pairs and a record of
    // body_words, less short_words. Returns 0 when the pair list would not fit.
    function bit size_record_area(int body_words, int short_words);
      int links = (tile_data.anchors.size() + 3) / 4;
      int need = links + rec.chains.size() + 2 + body_words;
      if (links + rec.chains.size() + pair_list.size() > need - short_words) return 0;
      ir_words = 2 * (need - short_words);
      area_overflow = (short_words != 0);
      return 1;
    endfunction

    function void index_graph();
      int base = 0;
      seq_base.delete();
      graph_bases.delete();
      foreach (graph.vertices[v]) begin
        seq_base.push_back(base);
        foreach (graph.vertices[v].bases[n]) graph_bases.push_back(graph.vertices[v].bases[n]);
        base += graph.length(v);
      end
    endfunction

    function bit [HSL_TCTX_W-1:0] tctx();
      bit [HSL_TCTX_W-1:0] t = '0;
      t[HSL_TCTX_SLOT_LSB+:2] = slot;
      t[HSL_TCTX_INDEX_LSB+:16] = tile;
      t[HSL_TCTX_READ_ID_LSB+:32] = tile_data.read_id;
      t[HSL_TCTX_ANCHORS_LSB+:13] = tile_data.anchors.size();
      t[HSL_TCTX_QUERY_LEN_LSB+:32] = tile_data.query.size();
      t[HSL_TCTX_RESULT_ADDR_LSB+:40] = record_addr;
      t[HSL_TCTX_RESULT_CAP_LSB+:24] = capacity;
      t[HSL_TCTX_ANCHOR_BASE_LSB+:16] = anchor_base();
      t[HSL_TCTX_IR_BASE_LSB+:16] = ir_base();
      t[HSL_TCTX_IR_WORDS_LSB+:16] = ir_words;
      t[HSL_TCTX_SEQ_BASE_LSB+:16] = 'h4000;
      t[HSL_TCTX_TOPO_BASE_LSB+:16] = TOPO_BASE;
      t[HSL_TCTX_PARITY_BIT] = parity;
      if (status_in == HSL_REC_BUS_ERROR) begin
        t[HSL_TCTX_TOPO_BASE_LSB+:16] = '0;
        t[HSL_TCTX_LOAD_CODE_LSB+:8] = (load_resp == HSL_RESP_DECERR) ? HSL_ERR_RD_DECERR :
            HSL_ERR_RD_SLVERR;
        t[HSL_TCTX_LOAD_CLASS_LSB+:4] = load_class;
      end
      return t;
    endfunction

    // Picks two neighbouring anchors, the pair inside one buffer word or
    // across two, and rewrites the vertex of the second in the anchor half
    // and in its anchor result. Kind 0 makes the vertex descend, kind 1 the r_end on a shared
    // vertex and kind 2 the q_end on a shared vertex and r_end. Kind 3 shares
    // the vertex with a rising r_end, which keeps the order. The filter sees
    // the vertex only in the anchor result, so every other result stays.
    // The moved anchor must still fit its new vertex, or the tile would have no defined outcome.
    function bit edit_order(int kind, bit across);
      for (int i = (across ? 1 : 0); i + 1 < tile_data.anchors.size(); i += 2) begin
        hsl_anchor a = tile_data.anchors[i];
        hsl_anchor b = tile_data.anchors[i+1];
        int vertex = (kind == 0) ? a.vertex - 1 : a.vertex;
        bit found;
        case (kind)
          0: found = (a.vertex > 0);
          1: found = (b.vertex > a.vertex) && (b.r_end < a.r_end);
          2: found = (b.vertex > a.vertex) && (b.r_end == a.r_end) && (b.q_end < a.q_end);
          default: found = (b.vertex > a.vertex) && (b.r_end > a.r_end);
        endcase
        if (found && b.r_end <= graph.length(vertex)) begin
          order_anchor = i + 1;
          order_vertex = vertex;
          bad_order = (kind != 3);
          return 1;
        end
      end
      return 0;
    endfunction

    function bit [HSL_JCTX_W-1:0] job();
      bit [HSL_JCTX_W-1:0] j = '0;
      j[HSL_JD_TAG_LSB+:32] = params.job_tag;
      j[HSL_JD_TILE_COUNT_LSB+:16] = 1;
      j[HSL_JD_K_LSB+:8] = params.k;
      j[HSL_JD_KGC_LSB+:8] = params.kgc;
      j[HSL_JD_GAMMA_LSB+:16] = params.gamma;
      j[HSL_JD_MAX_GAP_LSB+:16] = params.max_gap;
      j[HSL_JD_X_LSB+:8] = params.x;
      j[HSL_JD_O1_LSB+:8] = params.o1;
      j[HSL_JD_E1_LSB+:8] = params.e1;
      j[HSL_JD_O2_LSB+:8] = params.o2;
      j[HSL_JD_E2_LSB+:8] = params.e2;
      j[HSL_JD_THRESH_LSB+:8] = params.factor;
      j[HSL_JD_MIN_SCORE_LSB+:32] = params.min_score;
      j[HSL_JD_SLACK_LSB+:16] = params.slack;
      return j;
    endfunction

    function flt_pair_slot find_slot(int a, int b);
      foreach (pair_list[n]) if (pair_list[n].a == a && pair_list[n].b == b) return pair_list[n];
      return null;
    endfunction

    function int slot_index(int a, int b);
      foreach (pair_list[n]) if (pair_list[n].a == a && pair_list[n].b == b) return n;
      return -1;
    endfunction

    // Expected results of every step, built from the reference model.
    bit computed;

    // Once per tile, so that a case sized from its results keeps them.
    function void compute();
      int best;
      bit on_list[int];
      longint keep_score = params.min_score;
      if (computed) return;
      computed = 1;
      model = new(params, graph);
      index_graph();
      rec = new();
      rec.read_id = tile_data.read_id;
      rec.tile_index = tile;
      rec.job_tag = params.job_tag;
      if (header_only()) return;

      model.linear_chain(tile_data, results);
      params.min_score = -(longint'(1) << 40);
      model.local_chains(tile_data, results, all_chains);
      params.min_score   = keep_score;
      rec.anchor_results = results;
      model.local_chains(tile_data, results, rec.chains);
      if (rec.chains.size() == 0) begin
        is_unmapped = 1;
        rec.flags[FLAG_UNMAPPED] = 1;
        return;
      end

      model.graph_pairs(tile_data, rec.chains, rec.pairs);

      // overflowed edit-distance results, decided here and returned by the item sink
      foreach (rec.pairs[n]) begin
        hsl_pair pair = rec.pairs[n];
        if (pair.paths.size() < 2) continue;
        foreach (pair.paths[p]) begin
          if ($urandom_range(99) < overflow_pct) begin
            pair.edit_overflow[p] = 1;
            pair.edit[p] = 0;
          end
        end
        pair.bridge = 0;
        foreach (pair.paths[p]) if (hsl_model::bridge_before(pair, p, pair.bridge)) pair.bridge = p;
      end

      foreach (rec.pairs[n]) if (rec.pairs[n].truncated) rec.flags[FLAG_PATH_TRUNCATED] = 1;
      model.graph_chain(rec.chains, rec.pairs, rec.g, rec.gpred);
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
      rec.mapq = flt_ref::mapq(rec.score, rec.second);
      if (rec.mapq != hsl_model::mapq(rec.score, rec.second))
        flt_log::error($sformatf("%s: the two mapping quality references disagree", name));
      model.build_items(tile_data, rec);

      // pair list as the path finder reports it
      foreach (rec.chains[b]) begin
        for (int a = b - 1; a >= 0 && a >= b - params.kgc; a--) begin
          flt_pair_slot entry = new();
          entry.a = a;
          entry.b = b;
          entry.pair = model.find_pair(rec, a, b);
          pair_list.push_back(entry);
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // GENERATOR
  // ==========================================================================

  class flt_gen;
    localparam int FALLBACK_SPAN = 4;  // seed of a tile that drew none
    int rows  = 16;
    int tiles = 0;

    function byte unsigned base();
      return byte'($urandom_range(3));
    endfunction

    function int new_vertex(hsl_bin_graph g, int low, int high);
      byte unsigned bases[$];
      int length = $urandom_range(high, low);
      for (int n = 0; n < length; n++) bases.push_back(base());
      return g.add_vertex(bases);
    endfunction

    function flt_case make(string name, int segments, int anchors_pct);
      flt_case c = new();
      hsl_bin_graph g = new();
      hsl_tile t = new();
      int hap[$];
      byte unsigned hap_seq[$];
      int hap_vertex[$];
      int hap_offset[$];
      byte unsigned read[$];
      int read_map[$];
      int entry;
      int start;
      int stop;
      hsl_anchor sorted[$];
      hsl_anchor seed;

      c.name = name;
      c.tile = tiles;
      c.slot = tiles % 3;
      c.parity = tiles % 2;
      c.record_addr = 40'h20_0000 + tiles * 40'h4000;
      tiles++;

      c.params = new();
      c.params.rows = rows;
      c.params.k = $urandom_range(4, 1);
      c.params.kgc = $urandom_range(8, 1);
      c.params.gamma = $urandom_range('h0800, 'h0100);
      c.params.max_gap = $urandom_range(2) == 0 ? 60 : 5000;
      c.params.factor = $urandom_range('h30, 'h18);
      c.params.slack = $urandom_range(40, 8);
      c.params.min_score = ($urandom_range(3) == 0) ? 0 : 16 * $urandom_range(14, 4);
      c.params.job_tag = $urandom();

      // backbone of single vertices, listed bubbles and unlisted diamonds
      entry = new_vertex(g, 12, 40);
      hap.push_back(entry);
      for (int s = 0; s < segments; s++) begin
        int kind = $urandom_range(2);
        if (kind == 0) begin
          int v = new_vertex(g, 8, 40);
          g.add_edge(entry, v);
          hap.push_back(v);
          entry = v;
        end else begin
          int alleles = (kind == 1) ? $urandom_range(4, 2) : 2;
          int allele_vertices[$][$];
          int exit_vertex;
          int chosen = $urandom_range(alleles - 1);
          int empty_allele = ($urandom_range(3) == 0) ? $urandom_range(alleles - 1) : -1;
          for (int a = 0; a < alleles; a++) begin
            int list[$];
            int count = (a == empty_allele) ? 0 : $urandom_range(2, 1);
            for (int n = 0; n < count; n++) list.push_back(new_vertex(g, 1, 30));
            allele_vertices.push_back(list);
          end
          exit_vertex = new_vertex(g, 10, 40);
          for (int a = 0; a < alleles; a++) begin
            int previous = entry;
            for (int n = 0; n < allele_vertices[a].size(); n++) begin
              g.add_edge(previous, allele_vertices[a][n]);
              previous = allele_vertices[a][n];
            end
            g.add_edge(previous, exit_vertex);
          end
          if (kind == 1) begin
            hsl_bubble bubble = g.add_bubble(entry, exit_vertex, $urandom_range(rows - 1));
            for (int a = 0; a < alleles; a++) bubble.add_path(allele_vertices[a]);
          end
          for (int n = 0; n < allele_vertices[chosen].size(); n++)
          hap.push_back(allele_vertices[chosen][n]);
          hap.push_back(exit_vertex);
          entry = exit_vertex;
        end
      end
      foreach (g.vertices[v]) g.vertices[v].edges.shuffle();
      c.graph = g;

      // haplotype, then a read with substitutions and short indels
      foreach (hap[n]) begin
        foreach (g.vertices[hap[n]].bases[o]) begin
          hap_seq.push_back(g.vertices[hap[n]].bases[o]);
          hap_vertex.push_back(hap[n]);
          hap_offset.push_back(o);
        end
      end
      // A one-vertex haplotype can leave a read shorter than the fallback
      // seed, or none at all. Neither is a legal tile (an empty query fails as
      // BAD_TILE before the filter runs), so such a read is drawn again.
      do begin
        read.delete();
        read_map.delete();
        start = $urandom_range(g.length(hap[0]) / 2);
        stop  = hap_seq.size() - $urandom_range(g.length(hap[hap.size()-1]) / 2);
        for (int p = start; p < stop; p++) begin
          int roll = $urandom_range(999);
          if (roll < 25) begin
            read.push_back((hap_seq[p] + 1 + $urandom_range(2)) % 4);
            read_map.push_back(-1);
          end else if (roll < 32) begin
            continue;
          end else if (roll < 39) begin
            read.push_back(base());
            read_map.push_back(-1);
            read.push_back(hap_seq[p]);
            read_map.push_back(p);
          end else begin
            read.push_back(hap_seq[p]);
            read_map.push_back(p);
          end
        end
      end while (read.size() < FALLBACK_SPAN);
      t.query = read;
      t.read_id = $urandom();
      t.tile_index = c.tile;

      // exact seeds along the read
      for (int q = 0; q < read.size(); q++) begin
        int span;
        int target;
        if ($urandom_range(99) >= anchors_pct || read_map[q] < 0) continue;
        target = $urandom_range(18, 4);
        span   = 1;
        while (span < target && q + span < read.size() && read_map[q+span] == read_map[q] + span &&
               hap_vertex[read_map[q+span]] == hap_vertex[read_map[q]])
        span++;
        if (span < 4) continue;
        seed = new(hap_vertex[read_map[q]], hap_offset[read_map[q]] + span, q + span, span);
        sorted.push_back(seed);
        q += span + $urandom_range(6);
      end

      // a few seeds off the read's path
      for (int n = $urandom_range(4); n > 0; n--) begin
        int v = $urandom_range(g.vertices.size() - 1);
        int span = $urandom_range(6, 4);
        if (g.length(v) < span || read.size() < span) continue;
        seed = new(v, $urandom_range(g.length(v), span), $urandom_range(read.size(), span), span);
        sorted.push_back(seed);
      end
      if (sorted.size() == 0) begin
        seed = new(hap[0], FALLBACK_SPAN, FALLBACK_SPAN, FALLBACK_SPAN);
        sorted.push_back(seed);
      end
      sorted.sort() with (longint'(item.vertex) << 48 | longint'(item.r_end) << 32 | item.q_end);
      t.anchors   = sorted;
      c.tile_data = t;
      return c;
    endfunction

    // A record written for a tile that never ran.
    function flt_case header_only(string name, int status);
      flt_case c = make(name, 1, 10);
      c.status_in = status;
      return c;
    endfunction
  endclass

  // ==========================================================================
  // HANDSHAKE SOURCE
  // ==========================================================================

  class flt_source #(
      int W = 8
  );
    bit [W-1:0] queue[$];
    bit valid;
    bit [W-1:0] data;
    int pct = 80;

    // At the clock edge.
    function bit sample (bit ready);
      if (valid && ready) begin
        valid = 0;
        return 1;
      end
      return 0;
    endfunction

    // After the clock edge.
    function void drive();
      if (!valid && queue.size() != 0 && $urandom_range(99) < pct) begin
        valid = 1;
        data  = queue.pop_front();
      end
    endfunction

    function bit idle();
      return !valid && queue.size() == 0;
    endfunction
  endclass

  // ==========================================================================
  // ENVIRONMENT STATE
  // ==========================================================================

  class flt_env;
    flt_case exec;  // tile in LC to ALIGN
    bit lc_done_seen;  // the filter has answered LC of the tile in exec
    flt_case writebacks[$];  // tiles whose WRITEBACK was issued, oldest first
    int wb_busy[2];  // writebacks in flight per IR half
    int done_ops[$];
    int cycle;
    int edit_items;
    int overflowed_results;
    int bridge_items;
    int multi_chain_records;
    int second_scores;
    int released_tiles;
    int dropped_chains;
    int overlapped_writebacks;
  endclass

  // ==========================================================================
  // GLOBAL BUFFER PORT 6
  // ==========================================================================

  class flt_buffer;
    flt_env env;
    bit [255:0] mem[int];
    int gnt_pct = 70;
    bit [256:0] returns[$];  // valid and word of each cycle's read, oldest first
    bit rvalid;
    bit [255:0] rdata;
    int writes;

    function bit [255:0] word(int addr);
      return mem.exists(addr) ? mem[addr] : '0;
    endfunction

    function bit [255:0] noise();
      bit [255:0] value;
      for (int n = 0; n < 8; n++) value[n*32+:32] = $urandom();
      return value;
    endfunction

    function void scribble(int base, int words);
      for (int n = 0; n < words; n++) mem[base+n] = noise();
    endfunction

    function bit in_filter_half(int addr);
      return (addr >= IR_BASE0 && addr < IR_BASE0 + IR_WORDS / 2) ||
          (addr >= IR_BASE1 && addr < IR_BASE1 + IR_WORDS / 2);
    endfunction

    // A write belongs to the executing tile or to one whose record is written.
    function bit in_tile_half(int addr);
      if (env.exec != null && env.exec.in_ir_half(addr)) return 1;
      foreach (env.writebacks[n]) if (env.writebacks[n].in_ir_half(addr)) return 1;
      return 0;
    endfunction

    // A read takes the word of its grant cycle and returns it HSL_GLB_RD_LAT
    // cycles later.
    function void sample (bit req, bit we, int addr, bit [255:0] wdata, bit gnt);
      returns.push_back((req && gnt && !we) ? {1'b1, word(addr)} : '0);
      if (!(req && gnt)) return;
      if (we) begin
        writes++;
        if (!in_filter_half(addr))
          flt_log::error($sformatf(
                         "buffer write at %h outside the filter's half of an IR half", addr));
        if (!in_tile_half(addr))
          flt_log::error($sformatf("buffer write at %h outside the IR half of its tile", addr));
        mem[addr] = wdata;
      end
    endfunction

    function void drive();
      bit [256:0] returning = '0;
      if (returns.size() >= HSL_GLB_RD_LAT) returning = returns.pop_front();
      rvalid = returning[256];
      rdata  = rvalid ? returning[255:0] : noise();
    endfunction

    function bit grant(bit req);
      return req && ($urandom_range(99) < gnt_pct);
    endfunction

    // Anchors into the anchor half and the bin header and vertex table into the topology half.
    function void load(flt_case c);
      bit [255:0] header = noise();
      string problem = c.tile_problem();
      if (problem != "") flt_log::error({c.name, ": ill-formed tile, ", problem});
      foreach (c.tile_data.anchors[i]) begin
        hsl_anchor anchor = c.tile_data.anchors[i];
        int addr = c.anchor_base() + i / 2;
        bit [255:0] value = (i % 2 == 0) ? noise() : word(addr);
        bit [127:0] entry = '0;
        entry[HSL_AN_VERTEX_LSB+:16] = (i == c.order_anchor) ? c.order_vertex : anchor.vertex;
        entry[HSL_AN_R_END_LSB+:16] = anchor.r_end;
        entry[HSL_AN_Q_END_LSB+:32] = anchor.q_end;
        entry[HSL_AN_SPAN_LSB+:8] = anchor.span;
        value[(i%2)*128+:128] = entry;
        mem[addr] = value;
      end
      header[HSL_BH_MAGIC_LSB+:32] = HSL_BIN_MAGIC;
      header[HSL_BH_VERTEX_COUNT_LSB+:16] = c.graph.vertices.size();
      header[HSL_BH_VERTEX_OFF_LSB+:32] = 32;
      mem[TOPO_BASE] = header;
      foreach (c.graph.vertices[v]) begin
        int addr = TOPO_BASE + 1 + v / 4;
        bit [255:0] value = (v % 4 == 0) ? noise() : word(addr);
        bit [63:0] entry = '0;
        entry[HSL_VX_SEQ_BASE_LSB+:24] = c.seq_base[v];
        entry[HSL_VX_DEGREE_LSB+:8] = c.graph.vertices[v].edges.size();
        entry[HSL_VX_LENGTH_LSB+:16] = c.graph.length(v);
        entry[HSL_VX_EDGE_START_LSB+:16] = 0;
        value[(v%4)*64+:64] = entry;
        mem[addr] = value;
      end
      scribble(c.ir_base(), IR_WORDS);
    endfunction

    // Bases named by a path record, as the graph_bases feeder reads them.
    function void record_bases(flt_case c, int addr, ref byte unsigned bases[$]);
      bit [255:0] header = word(addr);
      int count = header[HSL_PREC_VERTICES_LSB+:16];
      bases.delete();
      for (int n = 0; n < count && n < HSL_PATH_MAX_VERTICES; n++) begin
        bit [63:0] entry = word(addr + 1 + n / 4) [(n%4)*64+:64];
        int first = entry[HSL_PENT_SEQ_BASE_LSB+:24];
        int length = entry[HSL_PENT_SEQ_LEN_LSB+:16];
        for (int b = 0; b < length && first + b < c.graph_bases.size(); b++)
        bases.push_back(c.graph_bases[first+b]);
      end
    endfunction
  endclass

  // READ-ONLY PORT (port 2, the edit-distance reader's reads)
  // Reads the same words as the filter's port, at the grant, and returns
  // them HSL_GLB_RD_LAT cycles later.
  class flt_read_port;
    flt_buffer buffer;
    int gnt_pct = 100;
    bit noisy_idle;  // random data while no read returns
    bit [256:0] returns[$];
    bit rvalid;
    bit [255:0] rdata;

    function void sample (bit req, int addr, bit gnt);
      returns.push_back((req && gnt) ? {1'b1, buffer.word(addr)} : '0);
    endfunction

    function void drive();
      bit [256:0] returning = '0;
      if (returns.size() >= HSL_GLB_RD_LAT) returning = returns.pop_front();
      rvalid = returning[256];
      rdata  = rvalid ? returning[255:0] : noisy_idle ? buffer.noise() : '1;
    endfunction

    // A port that grants every request draws no random number and its idle data is fixed, so
    // the other stimulus of a test stays as it was before the port existed.
    function bit grant(bit req);
      if (gnt_pct >= 100) return req;
      return req && ($urandom_range(99) < gnt_pct);
    endfunction
  endclass

  // ==========================================================================
  // ARRAY MODEL (anchor results, local chains, graph chaining)
  // ==========================================================================

  class flt_pea_model;
    flt_env env;
    flt_source #(HSL_ARES_W) ares = new();
    flt_source #(HSL_CHAIN_W + 1) chains = new();
    flt_source #(HSL_GCR_W) gcr = new();
    int gc_ready_pct = 80;
    int g_own[$];
    int gc_next;
    bit gc_marker;
    int gc_items;
    // The array advances only as items enter, so an item's result leaves once
    // its score is final in stage HSL_RMQ_LATENCY + 8, or when the last item
    // drains the pipeline.
    int gc_lag = HSL_RMQ_LATENCY + 8;
    bit [HSL_GCR_W-1:0] gc_held[$];

    static function bit [HSL_CHAIN_W-1:0] encode_chain(hsl_chain chain);
      bit [HSL_CHAIN_W-1:0] word = '0;
      word[HSL_CHAIN_VERTEX_LSB+:16] = chain.vertex;
      word[HSL_CHAIN_SCORE_LSB+:24] = chain.score;
      word[HSL_CHAIN_Q_START_LSB+:32] = chain.q_start;
      word[HSL_CHAIN_Q_END_LSB+:32] = chain.q_end;
      word[HSL_CHAIN_R_START_LSB+:16] = chain.r_start;
      word[HSL_CHAIN_R_END_LSB+:16] = chain.r_end;
      word[HSL_CHAIN_COUNT_LSB+:13] = chain.count;
      word[HSL_CHAIN_END_ANCHOR_LSB+:12] = chain.end_anchor;
      return word;
    endfunction

    function void start_lc(flt_case c);
      foreach (c.results[i]) begin
        bit [HSL_ARES_W-1:0] word = '0;
        word[HSL_ARES_INDEX_LSB+:12]  = i;
        word[HSL_ARES_SCORE_LSB+:24]  = c.results[i].f;
        word[HSL_ARES_PRED_VALID_BIT] = (c.results[i].pred >= 0);
        word[HSL_ARES_PRED_LSB+:12]   = (c.results[i].pred >= 0) ? c.results[i].pred : $urandom();
        word[HSL_ARES_VERTEX_LSB+:16] = (i == c.order_anchor) ? c.order_vertex :
            c.tile_data.anchors[i].vertex;
        word[HSL_ARES_R_END_LSB+:16]  = c.tile_data.anchors[i].r_end;
        word[HSL_ARES_Q_END_LSB+:32]  = c.tile_data.anchors[i].q_end;
        ares.queue.push_back(word);
      end
      foreach (c.all_chains[n])
      chains.queue.push_back({n == c.all_chains.size() - 1, encode_chain(c.all_chains[n])});
    endfunction

    function bit lc_idle();
      return ares.idle() && chains.idle();
    endfunction

    function void start_gc();
      g_own.delete();
      gc_next   = 0;
      gc_marker = 0;
      gc_items  = 0;
      gc_held.delete();
    endfunction

    function void release_gcr(bit [HSL_GCR_W-1:0] result);
      gc_held.push_back(result);
      while (gc_held.size() > gc_lag || (gc_held.size() != 0 && result[HSL_GCR_LAST_BIT])) begin
        gcr.queue.push_back(gc_held.pop_front());
      end
    endfunction

    // The graph chaining recurrence on what the item carries.
    function void on_gci(bit [HSL_GCI_W-1:0] item);
      flt_case c = env.exec;
      int b = item[HSL_GCI_INDEX_LSB+:12];
      int s_b = int'(signed'(item[HSL_GCI_SCORE_LSB+:24]));
      bit last = item[HSL_GCI_LAST_BIT];
      int best = s_b;
      int pred = -1;
      bit [HSL_GCR_W-1:0] result = '0;
      string where = $sformatf("%s: GC item %0d", c.name, gc_items);
      gc_items++;

      if (c.ir_overflow) begin
        // only an answer is needed, from what the item carries
        for (int s = HSL_KGC_MAX - 1; s >= 0; s--) begin
          int a = b - 1 - s;
          int base = HSL_GCI_CAND_LSB + s * HSL_GCAND_W;
          if (!item[base+HSL_GCAND_VALID_BIT] || a < 0 || a >= g_own.size()) continue;
          begin
            int candidate = flt_ref::saturate(
                longint'(g_own[a]) + s_b - flt_ref::p4(
                    c.params.gamma, item[base+HSL_GCAND_D_LSB+:16])
            );
            if (candidate > best || (pred >= 0 && candidate == best)) begin
              best = candidate;
              pred = a;
            end
          end
        end
        while (g_own.size() <= b) g_own.push_back(0);
        g_own[b] = best;
        result[HSL_GCR_INDEX_LSB+:12] = b;
        result[HSL_GCR_SCORE_LSB+:24] = best;
        result[HSL_GCR_PRED_VALID_BIT] = (pred >= 0);
        result[HSL_GCR_PRED_LSB+:3] = (pred >= 0) ? b - 1 - pred : 0;
        result[HSL_GCR_LAST_BIT] = last;
        release_gcr(result);
        return;
      end
      if (c.is_unmapped) begin
        flt_log::equal(last, 1, {where, ": marker LAST"});
        flt_log::equal(gc_marker, 0, {where, ": second marker"});
        gc_marker = 1;
        result[HSL_GCR_LAST_BIT] = 1;
        release_gcr(result);
        return;
      end
      flt_log::equal(b, gc_next, {where, ": chain index"});
      b = gc_next;
      gc_next++;
      flt_log::equal(s_b, c.rec.chains[b].score, {where, ": S_b"});
      flt_log::equal(last, b == c.rec.chains.size() - 1, {where, ": LAST"});

      for (int s = HSL_KGC_MAX - 1; s >= 0; s--) begin
        int a = b - 1 - s;
        int base = HSL_GCI_CAND_LSB + s * HSL_GCAND_W;
        bit got_valid = item[base+HSL_GCAND_VALID_BIT];
        int got_d = item[base+HSL_GCAND_D_LSB+:16];
        hsl_pair pair = null;
        bit expect_valid;
        if (a >= 0 && s < c.params.kgc) pair = c.model.find_pair(c.rec, a, b);
        expect_valid = (pair != null) && (pair.bridge >= 0);
        flt_log::equal(got_valid, expect_valid, $sformatf("%s: slot %0d valid", where, s));
        if (!expect_valid) continue;
        flt_log::equal(got_d, flt_ref::gap_d(pair.paths[pair.bridge].distance, pair.dq), $sformatf(
                       "%s: slot %0d d", where, s));
        begin
          int candidate = flt_ref::saturate(
              longint'(g_own[a]) + s_b - flt_ref::p4(c.params.gamma, got_d)
          );
          if (candidate > best || (pred >= 0 && candidate == best)) begin
            best = candidate;
            pred = a;
          end
        end
      end
      g_own.push_back(best);
      flt_log::equal(best, c.rec.g[b], {where, ": own g against the reference model"});
      flt_log::equal(pred, c.rec.gpred[b], {where, ": own predecessor against the reference model"
                     });

      result[HSL_GCR_INDEX_LSB+:12] = b;
      result[HSL_GCR_SCORE_LSB+:24] = best;
      result[HSL_GCR_PRED_VALID_BIT] = (pred >= 0);
      result[HSL_GCR_PRED_LSB+:3] = (pred >= 0) ? b - 1 - pred : 0;
      result[HSL_GCR_LAST_BIT] = last;
      release_gcr(result);
    endfunction
  endclass

  // ==========================================================================
  // PATH FINDER MODEL
  // ==========================================================================

  class flt_gpf_model;
    flt_env env;
    flt_buffer buffer;
    flt_source #(HSL_PAIR_W) pairs = new();
    int chain_ready_pct = 70;
    int next_index;
    int free_addr;
    bit got_last;
    bit hold;  // the path finder has not yet started on the tile
    bit open;  // the filter has accepted LC, so its chain signals are the tile's
    int lagged_chains;  // chains taken after the filter's LC done

    function void start(flt_case c, bit lag);
      next_index = 0;
      free_addr  = c.ir_base() + IR_WORDS / 2;
      got_last   = 0;
      hold       = lag;
      open       = 0;
    endfunction

    function bit done();
      return got_last && pairs.idle();
    endfunction

    function void write_record(flt_case c, flt_pair_slot entry, hsl_path path);
      int count = path.vertices.size();
      int next = free_addr + 1 + (count + 3) / 4;
      bit [255:0] header = '0;
      header[HSL_PREC_DIST_LSB+:20] = path.distance;
      header[HSL_PREC_VERTICES_LSB+:16] = count;
      header[HSL_PREC_RANK_LSB+:5] = path.rank;
      header[HSL_PREC_B_LSB+:12] = entry.b;
      header[HSL_PREC_A_LSB+:12] = entry.a;
      header[HSL_PREC_TRUNC_BIT] = entry.pair.truncated;
      header[HSL_PREC_NEXT_LSB+:16] = next;
      // the codes of ranks 4 and later written before this record
      for (int r = HSL_PAIR_CODES; r < entry.addr.size(); r++)
        header[HSL_PREC_WORDS_LSB+(r-HSL_PAIR_CODES)*HSL_PREC_CODE_W+:HSL_PREC_CODE_W] =
            length_code(entry.codes[r]);
      buffer.mem[free_addr] = header;
      for (int n = 0; n < count; n++) begin
        int v = path.vertices[n];
        int first = c.seq_base[v];
        int length = c.graph.length(v);
        bit [63:0] value = '0;
        if (n == 0) begin
          first += c.rec.chains[entry.a].r_end;
          length -= c.rec.chains[entry.a].r_end;
        end else if (n == count - 1) begin
          length = c.rec.chains[entry.b].r_start;
        end
        value[HSL_PENT_VERTEX_LSB+:16]   = v;
        value[HSL_PENT_SEQ_BASE_LSB+:24] = first;
        value[HSL_PENT_SEQ_LEN_LSB+:16]  = length;
        if (n % 4 == 0) buffer.mem[free_addr+1+n/4] = '0;
        buffer.mem[free_addr+1+n/4][(n%4)*64+:64] = value;
      end
      entry.addr.push_back(free_addr);
      entry.codes.push_back(next - free_addr);
      free_addr = next;
    endfunction

    // word count less 2
    static function int length_code(int words);
      return words - 2;
    endfunction

    // Once per cycle with the filter's chain table signals. The path finder
    // reads the next chain from the buffer once the count covers it and the
    // pairs of the chain before are answered.
    function void poll(int count, bit closed);
      flt_case c = env.exec;
      if (c == null || !open || got_last || hold || !pairs.idle()) return;
      if (next_index < count) begin
        if ($urandom_range(99) < chain_ready_pct) take_chain(c);
      end else if (closed) begin
        got_last = 1;
        if (!c.ir_overflow)
          flt_log::equal(count, c.is_unmapped ? 0 : c.rec.chains.size(), {
                         c.name, ": chains in the closed chain table"});
      end
    endfunction

    function void take_chain(flt_case c);
      string where = $sformatf("%s: chain %0d read by the path finder", c.name, next_index);
      bit [255:0] word = buffer.word(c.chain_base() + next_index);
      if (next_index >= c.rec.chains.size()) begin
        flt_log::error({where, ": more chains than kept by the score rule"});
        got_last = 1;
        return;
      end
      if (word[HSL_CHAIN_W-1:0] != flt_pea_model::encode_chain(c.rec.chains[next_index]))
        flt_log::error({where, ": chain table word differs from the kept chain"});
      if (env.lc_done_seen) lagged_chains++;

      foreach (c.pair_list[n]) begin
        flt_pair_slot entry = c.pair_list[n];
        bit [HSL_PAIR_W-1:0] result = '0;
        if (entry.b != next_index) continue;
        entry.first_addr = free_addr;
        if (entry.pair != null)
          foreach (entry.pair.paths[p]) write_record(c, entry, entry.pair.paths[p]);
        result[HSL_PAIR_B_LSB+:12] = entry.b;
        result[HSL_PAIR_A_LSB+:12] = entry.a;
        if (entry.pair != null) begin
          result[HSL_PAIR_PATHS_LSB+:6] = entry.pair.paths.size();
          result[HSL_PAIR_TRUNC_BIT] = entry.pair.truncated;
          result[HSL_PAIR_BUBBLE_BIT] = entry.pair.bubble;
          if (entry.pair.bubble)
            result[HSL_PAIR_FIRST_ROW_LSB+:4] = c.graph.bubbles[entry.pair.bubble_index].first_row;
          if (entry.pair.paths.size() != 0)
            result[HSL_PAIR_DIST_LSB+:20] = entry.pair.paths[0].distance;
        end
        result[HSL_PAIR_REC_ADDR_LSB+:16] = entry.first_addr;
        foreach (entry.codes[r])
          if (r < HSL_PAIR_CODES)
            result[HSL_PAIR_WORDS_LSB+r*HSL_PREC_CODE_W+:HSL_PREC_CODE_W] = length_code(entry.codes[r]);
        if (entry.addr.size() > HSL_PAIR_CODES)
          result[HSL_PAIR_LAST_ADDR_LSB+:16] = entry.addr[entry.addr.size()-1];
        result[HSL_PAIR_Q_END_A_LSB+:32] = c.rec.chains[entry.a].q_end;
        result[HSL_PAIR_Q_START_B_LSB+:32] = c.rec.chains[entry.b].q_start;
        pairs.queue.push_back(result);
      end
      next_index++;
    endfunction
  endclass

  // ==========================================================================
  // TRACEBACK MODEL
  // ==========================================================================

  class flt_tbk_model;
    flt_source #(2 * HSL_CRUN_W) runs = new();
    int pairs;  // transfers that carried two runs
    flt_source #(HSL_IPEN_W) pens = new();
    int held_op;
    longint held_len;
    int held_item;
    bit holding;

    // Traceback sends up to two runs per transfer, so a run joins the last
    // queued transfer now and then when that one is not yet on the port.
    function void emit(flt_case c, int op, longint len, int item, bit tile_end);
      bit [HSL_CRUN_W-1:0] word = '0;
      word[HSL_CRUN_OP_LSB+:4] = op;
      word[HSL_CRUN_LEN_LSB+:28] = len;
      word[HSL_CRUN_ITEM_LSB+:16] = item;
      word[HSL_CRUN_TILE_END_BIT] = tile_end;
      if (runs.queue.size() != 0 && runs.queue[$][HSL_CRUN_W+HSL_CRUN_LEN_LSB+:28] == 0 &&
          !runs.queue[$][HSL_CRUN_TILE_END_BIT] && !tile_end && $urandom_range(1)) begin
        runs.queue[$][HSL_CRUN_W+:HSL_CRUN_W] = word;
        pairs++;
      end else begin
        runs.queue.push_back({{HSL_CRUN_W{1'b0}}, word});
      end
      c.run_ops.push_back(op);
      c.run_lens.push_back(len);
    endfunction

    // Runs of one item by the reference Gotoh traceback, merged across items.
    function void on_item(flt_case c, hsl_item item, int id, bit last);
      hsl_cigar_run item_runs[$];
      bit [HSL_IPEN_W-1:0] pen = '0;
      c.model.align_item(item, c.tile_data.query, item_runs);
      pen[HSL_IPEN_ID_LSB+:16] = id;
      pen[HSL_IPEN_PENALTY_LSB+:HSL_IPEN_PENALTY_W] = item.penalty;
      pen[HSL_IPEN_OVERFLOW_BIT] = item.overflow;
      pens.queue.push_back(pen);
      foreach (item_runs[n]) begin
        if (holding && held_op == item_runs[n].op) begin
          held_len += item_runs[n].len;
        end else begin
          if (holding) emit(c, held_op, held_len, held_item, 0);
          holding   = 1;
          held_op   = item_runs[n].op;
          held_len  = item_runs[n].len;
          held_item = id;
        end
      end
      if (last && holding) begin
        emit(c, held_op, held_len, held_item, 1);
        holding = 0;
      end
    endfunction

    function bit idle();
      return runs.idle() && pens.idle() && !holding;
    endfunction
  endclass

  // ==========================================================================
  // ITEM SINK (sequencer rows and edit-distance results)
  // ==========================================================================

  class flt_sink;
    flt_env env;
    flt_buffer buffer;
    flt_tbk_model tbk;
    int rows = 16;
    int ready_pct = 75;
    int edit_expect[$][2];  // pair-list slot and path of each expected edit item
    int edit_pos;
    int align_pos;
    bit [HSL_EDR_W-1:0] edr_pending[$];
    int edr_due[$];
    bit edr_valid;
    bit [HSL_EDR_W-1:0] edr_data;
    int edr_max_delay = 40;

    // Pairs come in seven passes over the pair list: every pair with a query gap of at least 1,024
    // bases, then listed bubbles and then searched pairs, each by gap class (at least 256 and 64
    // bases, then the rest), and the paths of a pair in list order.
    static function int gap_class(longint dq);
      bit [31:0] gap = 32'(dq);
      if (gap >= 1024) return 0;
      if (gap >= 256) return 1;
      if (gap >= 64) return 2;
      return 3;
    endfunction

    static function int edit_pass(bit bubble, longint dq);
      int class_index = gap_class(dq);
      if (class_index == 0) return 0;
      return bubble ? class_index : class_index + 3;
    endfunction

    function void start_edit(flt_case c);
      edit_expect.delete();
      edit_pos = 0;
      for (int pass = 0; pass < 7; pass++)
      foreach (c.pair_list[n]) begin
        flt_pair_slot entry = c.pair_list[n];
        if (entry.pair == null || entry.pair.paths.size() < 2) continue;
        if (edit_pass(entry.pair.bubble, entry.pair.dq) != pass) continue;
        foreach (entry.pair.paths[p]) edit_expect.push_back('{n, p});
      end
    endfunction

    function void start_align();
      align_pos = 0;
    endfunction

    function void on_item(bit [HSL_ITEM_W-1:0] item);
      flt_case c = env.exec;
      if (c == null) begin
        flt_log::error("item with no tile in execution");
        return;
      end
      flt_log::equal(item[HSL_ITEM_SLOT_LSB+:2], c.slot, {c.name, ": item slot"});
      flt_log::equal(item[HSL_ITEM_PARITY_BIT], c.parity, {c.name, ": item parity"});
      if (item[HSL_ITEM_EDIT_BIT]) on_edit(c, item);
      else on_align(c, item);
    endfunction

    function void on_edit(flt_case c, bit [HSL_ITEM_W-1:0] item);
      string where = $sformatf("%s: edit item %0d", c.name, edit_pos);
      int addr = item[HSL_ITEM_PATH_ADDR_LSB+:16];
      flt_pair_slot entry;
      hsl_pair pair;
      int p = -1;

      if (c.ir_overflow) begin
        edit_pos++;
        respond_edit(c, item, where);
        return;
      end
      if (edit_pos >= edit_expect.size()) begin
        flt_log::error({where, ": more edit items than paths of multi-path pairs"});
        return;
      end
      entry = c.pair_list[edit_expect[edit_pos][0]];
      pair  = entry.pair;
      p     = edit_expect[edit_pos][1];
      edit_pos++;

      flt_log::equal(item[HSL_ITEM_ID_LSB+:16], c.slot_index(entry.a, entry.b), {where, ": ID"});
      flt_log::equal(addr, entry.addr[p], {where, ": path record address"});
      flt_log::equal(item[HSL_ITEM_Q_START_LSB+:32], c.rec.chains[entry.a].q_end, {
                     where, ": query start"});
      flt_log::equal(item[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W], pair.dq, {where, ": query length"});
      flt_log::equal(item[HSL_ITEM_P_LEN_LSB+:HSL_ITEM_LEN_W], pair.paths[p].distance, {
                     where, ": path length"});
      flt_log::equal(item[HSL_ITEM_USE_PATH_BIT], 1, {where, ": use path"});
      flt_log::equal(item[HSL_ITEM_RANK_LSB+:5], pair.paths[p].rank, {where, ": rank"});
      // the pair field names an entry of the filter's path table of 64
      if (item[HSL_ITEM_PAIR_LSB+:12] >= 64) flt_log::error({where, ": pair field"});
      flt_log::equal(item[HSL_ITEM_LAST_BIT], 0, {where, ": LAST"});
      if (pair.bubble) begin
        int first_row = c.graph.bubbles[pair.bubble_index].first_row;
        // a wave takes up to R rows from the first row and wraps past the last one
        int block = rows;
        if (pair.paths.size() < block) block = pair.paths.size();
        flt_log::equal(item[HSL_ITEM_FIRST_ROW_LSB+:4], first_row, {where, ": first row"});
        flt_log::equal(item[HSL_ITEM_ROWS_LSB+:5], block, {where, ": rows"});
      end else begin
        flt_log::equal(item[HSL_ITEM_ROWS_LSB+:5], 0, {where, ": rows of a searched pair"});
      end
      respond_edit(c, item, where);
    endfunction

    // The result follows the record the item names, as a row would.
    function void respond_edit(flt_case c, bit [HSL_ITEM_W-1:0] item, string where);
      int addr = item[HSL_ITEM_PATH_ADDR_LSB+:16];
      bit [255:0] header = buffer.word(addr);
      bit [HSL_EDR_W-1:0] edr = '0;
      byte unsigned gap[$];
      byte unsigned bases[$];
      for (
          longint q = item[HSL_ITEM_Q_START_LSB+:32];
          q < item[HSL_ITEM_Q_START_LSB+:32] +
           item[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W] && q < c.tile_data.query.size();
          q++
      )
      gap.push_back(c.tile_data.query[q]);
      buffer.record_bases(c, addr, bases);
      edr[HSL_EDR_ID_LSB+:16]   = item[HSL_ITEM_ID_LSB+:16];
      edr[HSL_EDR_PAIR_LSB+:12] = item[HSL_ITEM_PAIR_LSB+:12];
      edr[HSL_EDR_RANK_LSB+:5]  = item[HSL_ITEM_RANK_LSB+:5];
      begin
        flt_pair_slot named = c.find_slot(header[HSL_PREC_A_LSB+:12], header[HSL_PREC_B_LSB+:12]);
        int path = -1;
        if (named != null && named.pair != null)
          foreach (named.pair.paths[n])
          if (named.pair.paths[n].rank == header[HSL_PREC_RANK_LSB+:5]) path = n;
        if (path < 0) begin
          flt_log::error({where, ": the item names no path record"});
        end else if (named.pair.edit_overflow[path]) begin
          edr[HSL_EDR_OVERFLOW_BIT] = 1;
          edr[HSL_EDR_DIST_LSB+:16] = $urandom_range(3);
        end else begin
          int distance = hsl_model::edit_distance(gap, bases);
          flt_log::equal(distance, named.pair.edit[path], {where, ": edit distance of its sequences"
                         });
          edr[HSL_EDR_DIST_LSB+:16] = distance;
        end
      end
      env.edit_items++;
      if (edr[HSL_EDR_OVERFLOW_BIT]) env.overflowed_results++;
      edr_pending.push_back(edr);
      edr_due.push_back(env.cycle + $urandom_range(edr_max_delay));
    endfunction

    function void on_align(flt_case c, bit [HSL_ITEM_W-1:0] item);
      string where = $sformatf("%s: alignment item %0d", c.name, align_pos);
      hsl_item expected;
      hsl_item got = new();
      int p_len = item[HSL_ITEM_P_LEN_LSB+:HSL_ITEM_LEN_W];
      if (c.ir_overflow) begin
        got.q_start = item[HSL_ITEM_Q_START_LSB+:32];
        got.q_len   = item[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W];
        if (item[HSL_ITEM_USE_PATH_BIT]) begin
          buffer.record_bases(c, item[HSL_ITEM_PATH_ADDR_LSB+:16], got.path_seq);
        end else begin
          int first = item[HSL_ITEM_REF_BASE_LSB+:24];
          for (int n = 0; n < p_len && first + n < c.graph_bases.size(); n++)
          got.path_seq.push_back(c.graph_bases[first+n]);
        end
        while (got.q_start + got.q_len > c.tile_data.query.size() && got.q_len > 0) got.q_len--;
        tbk.on_item(c, got, align_pos, item[HSL_ITEM_LAST_BIT]);
        align_pos++;
        return;
      end
      if (align_pos >= c.rec.items.size()) begin
        flt_log::error({where, ": more alignment items than the reference"});
        return;
      end
      expected = c.rec.items[align_pos];
      flt_log::equal(item[HSL_ITEM_ID_LSB+:16], align_pos, {where, ": ID"});
      flt_log::equal(item[HSL_ITEM_Q_START_LSB+:32], expected.q_start, {where, ": query start"});
      flt_log::equal(item[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W], expected.q_len, {
                     where, ": query length"});
      flt_log::equal(p_len, expected.path_seq.size(), {where, ": path length"});
      flt_log::equal(item[HSL_ITEM_USE_PATH_BIT], expected.kind == ITEM_BRIDGE, {where, ": use path"
                     });
      flt_log::equal(item[HSL_ITEM_LAST_BIT], align_pos == c.rec.items.size() - 1, {where, ": LAST"
                     });

      got.q_start = item[HSL_ITEM_Q_START_LSB+:32];
      got.q_len   = item[HSL_ITEM_Q_LEN_LSB+:HSL_ITEM_LEN_W];
      if (item[HSL_ITEM_USE_PATH_BIT]) begin
        int addr = item[HSL_ITEM_PATH_ADDR_LSB+:16];
        bit [255:0] header = buffer.word(addr);
        flt_pair_slot entry = c.find_slot(header[HSL_PREC_A_LSB+:12], header[HSL_PREC_B_LSB+:12]);
        if (entry == null || entry.pair == null || entry.pair.bridge < 0)
          flt_log::error({where, ": bridge item names no bridge record"});
        else
          flt_log::equal(addr, entry.addr[entry.pair.bridge], {where, ": bridge record address"});
        buffer.record_bases(c, addr, got.path_seq);
      end else begin
        int first = item[HSL_ITEM_REF_BASE_LSB+:24];
        for (int n = 0; n < p_len && first + n < c.graph_bases.size(); n++)
        got.path_seq.push_back(c.graph_bases[first+n]);
      end
      if (got.path_seq != expected.path_seq) flt_log::error({where, ": path bases differ"});
      if (item[HSL_ITEM_USE_PATH_BIT]) env.bridge_items++;
      tbk.on_item(c, got, align_pos, item[HSL_ITEM_LAST_BIT]);
      align_pos++;
    endfunction

    function bit sample_edr(bit ready);
      if (edr_valid && ready) begin
        edr_valid = 0;
        return 1;
      end
      return 0;
    endfunction

    // Results leave in any order once due, as rows of different lengths finish.
    function void drive_edr();
      int pick[$];
      if (edr_valid) return;
      foreach (edr_due[n]) if (edr_due[n] <= env.cycle) pick.push_back(n);
      if (pick.size() == 0) return;
      begin
        int n = pick[$urandom_range(pick.size()-1)];
        edr_valid = 1;
        edr_data  = edr_pending[n];
        edr_pending.delete(n);
        edr_due.delete(n);
      end
    endfunction

    function bit edr_idle();
      return !edr_valid && edr_pending.size() == 0;
    endfunction
  endclass

  // ==========================================================================
  // DMA WRITE CLIENT AND MEMORY
  // ==========================================================================

  class flt_dma_model;
    flt_env env;
    flt_buffer buffer;
    flt_source #(HSL_DDONE_W) done = new();
    bit [255:0] mem[longint];
    int ready_pct = 60;
    bit [HSL_DREQ_W-1:0] pending[$];
    int due[$];
    bit is_body[$];
    int max_delay = 60;
    bit body_open;
    bit body_seen;
    bit header_seen;
    bit body_done;

    function void start_record();
      body_open   = 0;
      body_seen   = 0;
      header_seen = 0;
      body_done   = 0;
    endfunction

    function int body_words(flt_case c);
      int entries = c.rec.path.size() + c.run_ops.size() +
          ((c.rec.query_start != 0) ? 1 : 0) + ((c.rec.query_end != c.tile_data.query.size()) ? 1 : 0);
      int words = (entries + 7) / 8;
      if (c.header_only() || c.is_unmapped || c.ir_overflow || c.area_overflow || c.bad_order)
        return 0;
      return words;
    endfunction

    function bit truncated(flt_case c);
      return body_words(c) > c.capacity - 2;
    endfunction

    function void on_req(bit [HSL_DREQ_W-1:0] req);
      flt_case c = (env.writebacks.size() != 0) ? env.writebacks[0] : null;
      longint addr = req[HSL_DREQ_ADDR_LSB+:40];
      int bytes = req[HSL_DREQ_BYTES_LSB+:24];
      string where;
      if (c == null) begin
        flt_log::error("record write with no writeback in flight");
        return;
      end
      where = $sformatf("%s: record write", c.name);
      flt_log::equal(req[HSL_DREQ_CLASS_LSB+:4], HSL_CLASS_RECORD, {where, ": class"});
      flt_log::equal(req[HSL_DREQ_SLOT_LSB+:2], c.slot, {where, ": slot"});
      if (bytes == 0 || bytes % 32 != 0 || addr % 32 != 0)
        flt_log::error($sformatf("%s: %0d bytes at %h", where, bytes, addr));
      if (addr == c.record_addr + 64) begin
        int words = body_words(c);
        if (words > c.capacity - 2) words = c.capacity - 2;
        if (body_seen || header_seen)
          flt_log::error({where, ": a second body or a body after the header"});
        flt_log::equal(bytes, 32 * words, {where, ": body bytes"});
        body_seen = 1;
        body_open = 1;
        is_body.push_back(1);
      end else if (addr == c.record_addr && bytes == 64) begin
        if (header_seen) flt_log::error({where, ": a second header"});
        if (body_open) flt_log::error({where, ": header issued before the body's done"});
        if (body_words(c) != 0 && c.capacity > 2 && !body_seen)
          flt_log::error({where, ": header issued without a body"});
        header_seen = 1;
        is_body.push_back(0);
      end else begin
        flt_log::error($sformatf(
                       "%s: %0d bytes at %h, record at %h", where, bytes, addr, c.record_addr));
        is_body.push_back(0);
      end
      pending.push_back(req);
      due.push_back(env.cycle + $urandom_range(max_delay, 2));
    endfunction

    // Responses in request order. The source words are read at the end, so a
    // change to them before the done is caught.
    function void tick();
      flt_case c = (env.writebacks.size() != 0) ? env.writebacks[0] : null;
      bit [HSL_DREQ_W-1:0] req;
      bit [HSL_DDONE_W-1:0] word = '0;
      longint addr;
      int words;
      int glb;
      int resp;
      if (pending.size() == 0 || due[0] > env.cycle || c == null) return;
      req = pending.pop_front();
      void'(due.pop_front());
      addr  = req[HSL_DREQ_ADDR_LSB+:40];
      words = req[HSL_DREQ_BYTES_LSB+:24] / 32;
      glb   = req[HSL_DREQ_GLB_LSB+:16];
      for (int n = 0; n < words; n++) begin
        longint target = (addr >> 5) + n;
        if (target < (c.record_addr >> 5) || target >= (c.record_addr >> 5) + c.capacity)
          flt_log::error($sformatf("%s: record write at %h beyond the capacity", c.name, target << 5
                         ));
        mem[target] = buffer.word(glb + n);
      end
      resp = is_body.pop_front() ? c.body_resp : c.header_resp;
      if (addr == c.record_addr + 64) begin
        body_open = 0;
        body_done = 1;
      end
      word[HSL_DDONE_TAG_LSB+:4]   = req[HSL_DREQ_TAG_LSB+:4];
      word[HSL_DDONE_RESP_LSB+:2]  = resp;
      word[HSL_DDONE_CLASS_LSB+:4] = req[HSL_DREQ_CLASS_LSB+:4];
      word[HSL_DDONE_SLOT_LSB+:2]  = req[HSL_DREQ_SLOT_LSB+:2];
      done.queue.push_back(word);
    endfunction

    function bit [255:0] word(longint addr);
      return mem.exists(addr >> 5) ? mem[addr>>5] : '0;
    endfunction
  endclass

endpackage
