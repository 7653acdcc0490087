// Pair results and path records of hsl_gpf on generated bins, checked by two references.
`timescale 1ns / 1ps

package tb_hsl_gpf_pkg;

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"

  localparam int HEAP_ENTRIES = 256;
  localparam int NODE_ENTRIES = 4096;
  localparam int MAX_PATH_VERTICES = 256;
  localparam int ENUM_LIMIT = 4000;

  // ==========================================================================
  // GRAPH BIN
  // ==========================================================================

  class gpf_bubble;
    int entry_vertex;
    int exit_vertex;
    int first_row;
    int paths[$][$];  // interior vertices of each listed path
  endclass

  class gpf_graph;
    int length[$];
    int edges[$][$];
    gpf_bubble bubbles[$];

    function int add_vertex(int bases);
      int none[$];
      length.push_back(bases);
      edges.push_back(none);
      return length.size() - 1;
    endfunction

    function void add_edge(int from_vertex, int to_vertex);
      edges[from_vertex].push_back(to_vertex);
    endfunction

    function int seq_base(int vertex);
      int base = 0;
      for (int n = 0; n < vertex; n++) base += length[n];
      return base;
    endfunction

    function int find_bubble(int entry_vertex, int exit_vertex);
      foreach (bubbles[n])
      if (bubbles[n].entry_vertex == entry_vertex && bubbles[n].exit_vertex == exit_vertex)
        return n;
      return -1;
    endfunction

    // Adjacency order is the order the search expands, so it is shuffled.
    function void shuffle_edges();
      foreach (edges[v]) edges[v].shuffle();
    endfunction

    // Bubbles sorted by entry, then exit.
    function void sort_bubbles();
      bubbles.sort() with (item.entry_vertex * 65536 + item.exit_vertex);
    endfunction
  endclass

  // Backbone of sequential vertices with SNP, indel, nested, multi-allele and
  // empty-allele bubbles. Vertex IDs are given in topological order.
  class gpf_graph_gen;
    int unsigned max_len  = 24;
    int unsigned segments = 6;
    int unsigned list_pct = 70;

    function int rand_len(int low, int high);
      return $urandom_range(high, low);
    endfunction

    function void bubble_paths(gpf_graph g, int entry_vertex, ref int tails[$],
                               ref int alleles[$][$], input int depth);
      int kind = $urandom_range(4, 0);
      int count;
      if (depth > 0 && kind == 3) kind = 1;
      case (kind)
        0: count = 2;  // SNP
        1: count = 2;  // indel with an empty allele
        2: count = $urandom_range(5, 3);  // multi-allele
        3: count = 2;  // nested
        default: count = 2;
      endcase
      for (int a = 0; a < count; a++) begin
        int interior[$];
        if (kind == 1 && a == 1) begin
          alleles.push_back(interior);
          tails.push_back(entry_vertex);
          continue;
        end
        if (kind == 3 && a == 0) begin
          // An allele holding its own bubble.
          int inner_entry = g.add_vertex(rand_len(1, max_len));
          int inner_tails[$];
          int inner_alleles[$][$];
          int inner_exit;
          g.add_edge(entry_vertex, inner_entry);
          bubble_paths(g, inner_entry, inner_tails, inner_alleles, depth + 1);
          inner_exit = g.add_vertex(rand_len(1, max_len));
          foreach (inner_tails[t]) g.add_edge(inner_tails[t], inner_exit);
          foreach (inner_alleles[i]) begin
            int full[$];
            full.push_back(inner_entry);
            for (int n = 0; n < inner_alleles[i].size(); n++) full.push_back(inner_alleles[i][n]);
            full.push_back(inner_exit);
            alleles.push_back(full);
          end
          if ($urandom_range(99) < list_pct) add_listing(g, inner_entry, inner_exit, inner_alleles);
          tails.push_back(inner_exit);
          continue;
        end
        begin
          int steps = (kind == 0) ? 1 : $urandom_range(2, 1);
          int previous = entry_vertex;
          for (int s = 0; s < steps; s++) begin
            int v = g.add_vertex((kind == 0) ? 1 : rand_len(1, max_len));
            g.add_edge(previous, v);
            interior.push_back(v);
            previous = v;
          end
          alleles.push_back(interior);
          tails.push_back(previous);
        end
      end
    endfunction

    function void add_listing(gpf_graph g, int entry_vertex, int exit_vertex, int alleles[$][$]);
      gpf_bubble bubble = new();
      bubble.entry_vertex = entry_vertex;
      bubble.exit_vertex = exit_vertex;
      bubble.first_row = $urandom_range(15, 0);
      foreach (alleles[a]) bubble.paths.push_back(alleles[a]);
      g.bubbles.push_back(bubble);
    endfunction

    function gpf_graph build();
      gpf_graph g = new();
      int previous = g.add_vertex(rand_len(4, max_len));
      for (int s = 0; s < segments; s++) begin
        int tails[$];
        int alleles[$][$];
        int exit_vertex;
        bubble_paths(g, previous, tails, alleles, 0);
        exit_vertex = g.add_vertex(rand_len(4, max_len));
        foreach (tails[t]) g.add_edge(tails[t], exit_vertex);
        if ($urandom_range(99) < list_pct) add_listing(g, previous, exit_vertex, alleles);
        previous = exit_vertex;
        // Sequential run after the bubble
        if ($urandom_range(1, 0) == 1) begin
          int v = g.add_vertex(rand_len(4, max_len));
          g.add_edge(previous, v);
          previous = v;
        end
      end
      // A few skip edges make the graph less regular.
      repeat ($urandom_range(
          3, 0
      )) begin
        int from_vertex = $urandom_range(g.length.size() - 3, 0);
        int to_vertex = $urandom_range(g.length.size() - 1, from_vertex + 2);
        bit exists = 0;
        for (int e = 0; e < g.edges[from_vertex].size(); e++)
        if (g.edges[from_vertex][e] == to_vertex) exists = 1;
        if (!exists) g.add_edge(from_vertex, to_vertex);
      end
      g.shuffle_edges();
      g.sort_bubbles();
      return g;
    endfunction
  endclass

  // ==========================================================================
  // CHAINS, PATHS AND PAIRS
  // ==========================================================================

  class gpf_chain;
    int index;
    int vertex;
    longint q_start;
    longint q_end;
    int r_start;
    int r_end;
  endclass

  class gpf_path;
    int vertices[$];
    longint distance;
    int rank;
    bit truncated;  // the search had truncated when this path was found
    int addr;  // word address of its record
  endclass

  class gpf_pair;
    int a;
    int b;
    bit bubble;
    int first_row;
    bit truncated;
    bit last;
    bit overflow;  // the tile's IR half is full, the pair goes without paths
    gpf_path paths[$];
  endclass

  class gpf_job;
    int k = 4;
    int kgc = 4;
    int max_gap = 5000;
    int factor = 'h20;
    int slack = 32;
  endclass

  // Path record space of the tile, filled in order.
  class gpf_region;
    int next_free;
    int region_end;
    bit overflow;
    int overflows   = 0;  // pairs that found the region full

    function bit take(int vertices, output int addr);
      int words = 1 + (vertices + 3) / 4;
      if (next_free + words > region_end) return 0;
      addr = next_free;
      next_free += words;
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // REFERENCES
  // ==========================================================================

  // Path order of the specification: distance, then the vertex lists compared
  // backward from the target.
  function automatic bit path_before(gpf_path x, gpf_path y);
    int i;
    int j;
    if (x.distance != y.distance) return x.distance < y.distance;
    i = x.vertices.size() - 1;
    j = y.vertices.size() - 1;
    while (i >= 0 && j >= 0) begin
      if (x.vertices[i] != y.vertices[j]) return x.vertices[i] < y.vertices[j];
      i--;
      j--;
    end
    return i < j;
  endfunction

  function automatic longint path_distance(gpf_graph g, int vertices[$], int r_end_a,
                                           int r_start_b);
    longint distance = (g.length[vertices[0]] > r_end_a) ? g.length[vertices[0]] - r_end_a : 0;
    for (int n = 1; n + 1 < vertices.size(); n++) distance += g.length[vertices[n]];
    return distance + r_start_b;
  endfunction

  // Shortest-k search written from the algorithm text: a list searched for
  // its minimum key, a node list and a settlement count per vertex.
  class gpf_search_ref;
    gpf_graph g;
    longint keys[$];
    int node_vertex[$];
    int node_parent[$];
    int settled[int];
    bit truncated;
    int heap_peak;
    int store_full = 0;  // searches ended by a full node store
    int heap_drops = 0;

    function new(gpf_graph g);
      this.g = g;
    endfunction

    function void expand(int node, int w, longint distance, int va, int vb, int r_start_b,
                         longint limit);
      for (int e = 0; e < g.edges[w].size(); e++) begin
        int x = g.edges[w][e];
        longint next;
        if (x <= va || x > vb) continue;
        next = distance + ((x == vb) ? r_start_b : g.length[x]);
        if (next > limit) continue;
        if (keys.size() >= HEAP_ENTRIES) begin
          truncated = 1;
          heap_drops++;
          continue;
        end
        keys.push_back((next << 28) | (longint'(x) << 12) | longint'(node));
        if (keys.size() > heap_peak) heap_peak = keys.size();
      end
    endfunction

    function void run(gpf_chain ca, gpf_chain cb, gpf_job job, longint limit, gpf_pair pair,
                      gpf_region region);
      int found = 0;
      int va = ca.vertex;
      int vb = cb.vertex;
      keys.delete();
      node_vertex.delete();
      node_parent.delete();
      settled.delete();
      truncated = 0;
      heap_peak = 0;
      node_vertex.push_back(va);
      node_parent.push_back(-1);
      expand(0, va, (g.length[va] > ca.r_end) ? g.length[va] - ca.r_end : 0, va, vb, cb.r_start,
             limit);
      while (keys.size() != 0 && found < job.k) begin
        int best = 0;
        longint key;
        longint distance;
        int w;
        int parent;
        foreach (keys[n]) if (keys[n] < keys[best]) best = n;
        key = keys[best];
        keys.delete(best);
        distance = key >> 28;
        w = int'((key >> 12) & 'hFFFF);
        parent = int'(key & 'hFFF);
        if (!settled.exists(w)) settled[w] = 0;
        if (settled[w] >= job.k) continue;
        if (node_vertex.size() >= NODE_ENTRIES) begin
          truncated = 1;
          store_full++;
          break;
        end
        settled[w]++;
        node_vertex.push_back(w);
        node_parent.push_back(parent);
        if (w == vb) begin
          gpf_path path = new();
          int n = node_vertex.size() - 1;
          int addr;
          while (n >= 0) begin
            path.vertices.push_front(node_vertex[n]);
            n = node_parent[n];
          end
          path.distance = distance;
          path.rank = found;
          found++;
          if (path.vertices.size() > MAX_PATH_VERTICES) begin
            truncated = 1;
          end else if (!region.take(path.vertices.size(), addr)) begin
            region.overflow = 1;
            break;
          end else begin
            path.addr = addr;
            path.truncated = truncated;
            pair.paths.push_back(path);
          end
        end else begin
          expand(node_vertex.size() - 1, w, distance, va, vb, cb.r_start, limit);
        end
      end
      pair.truncated = truncated;
    endfunction
  endclass

  // Every path of a small graph from v_a to v_b within the threshold, sorted.
  class gpf_enumerator;
    gpf_graph g;
    gpf_path found[$];
    int stack[$];
    bit overflow;

    function new(gpf_graph g);
      this.g = g;
    endfunction

    function void walk(int v, int vb, longint distance, longint limit, int r_start_b);
      if (overflow) return;
      stack.push_back(v);
      if (v == vb) begin
        gpf_path path = new();
        path.vertices = stack;
        path.distance = distance;
        found.push_back(path);
        if (found.size() > ENUM_LIMIT) overflow = 1;
      end else begin
        for (int e = 0; e < g.edges[v].size(); e++) begin
          int x = g.edges[v][e];
          longint next;
          if (x <= stack[0] || x > vb) continue;
          next = distance + ((x == vb) ? r_start_b : g.length[x]);
          if (next <= limit) walk(x, vb, next, limit, r_start_b);
        end
      end
      void'(stack.pop_back());
    endfunction

    // Returns 0 when the graph has too many paths to list.
    function bit run(gpf_chain ca, gpf_chain cb, longint limit, ref gpf_path sorted[$]);
      found.delete();
      stack.delete();
      overflow = 0;
      walk(ca.vertex, cb.vertex,
           (g.length[ca.vertex] > ca.r_end) ? g.length[ca.vertex] - ca.r_end : 0, limit,
           cb.r_start);
      if (overflow) return 0;
      sorted.delete();
      foreach (found[n]) begin
        int at = sorted.size();
        for (int m = 0; m < sorted.size(); m++)
        if (path_before(found[n], sorted[m])) begin
          at = m;
          break;
        end
        sorted.insert(at, found[n]);
      end
      return 1;
    endfunction
  endclass

  // Expected pair results of one tile, in the order the unit emits them.
  class gpf_tile_model;
    gpf_graph g;
    gpf_job job;
    gpf_chain chains[$];
    gpf_pair pairs[$];
    gpf_region region;
    gpf_search_ref search;
    gpf_enumerator enumerator;
    int enum_checked = 0;
    int enum_skipped = 0;
    int errors = 0;

    function new(gpf_graph g, gpf_job job, int region_start, int region_end);
      this.g = g;
      this.job = job;
      region = new();
      region.next_free = region_start;
      region.region_end = region_end;
      search = new(g);
      enumerator = new(g);
    endfunction

    function longint limit(longint estimate);
      longint t = ((longint'(job.factor) * estimate) >> 4) + job.slack;
      return (t > (1 << 20) - 1) ? (1 << 20) - 1 : t;
    endfunction

    function void build();
      foreach (chains[b]) begin
        int count = (b < job.kgc) ? b : job.kgc;
        for (int p = 0; p < count; p++) begin
          gpf_chain ca = chains[b-1-p];
          gpf_chain cb = chains[b];
          gpf_pair  pair = new();
          longint   estimate = cb.q_start - ca.q_end;
          pair.a = ca.index;
          pair.b = cb.index;
          pairs.push_back(pair);
          if (region.overflow) begin
            pair.overflow = 1;
            continue;
          end
          if (estimate < 0 || estimate > job.max_gap) continue;
          begin
            int listed = g.find_bubble(ca.vertex, cb.vertex);
            if (listed >= 0) begin
              gpf_bubble bubble = g.bubbles[listed];
              pair.bubble = 1;
              pair.first_row = bubble.first_row;
              foreach (bubble.paths[r]) begin
                gpf_path path = new();
                int addr;
                path.vertices.push_back(ca.vertex);
                for (int n = 0; n < bubble.paths[r].size(); n++)
                path.vertices.push_back(bubble.paths[r][n]);
                path.vertices.push_back(cb.vertex);
                path.distance = path_distance(g, path.vertices, ca.r_end, cb.r_start);
                path.rank = r;
                if (region.take(path.vertices.size(), addr)) begin
                  path.addr = addr;
                  path.truncated = pair.truncated;
                  pair.paths.push_back(path);
                end else begin
                  region.overflow = 1;
                  break;
                end
              end
            end else begin
              gpf_path sorted[$];
              search.run(ca, cb, job, limit(estimate), pair, region);
              // The enumerator confirms order and completeness when nothing was cut.
              if (!pair.truncated && !region.overflow) begin
                if (enumerator.run(ca, cb, limit(estimate), sorted)) begin
                  int expected = (sorted.size() < job.k) ? sorted.size() : job.k;
                  enum_checked++;
                  if (pair.paths.size() != expected) begin
                    $display("FAIL: pair (%0d,%0d) search gives %0d paths, enumeration %0d",
                             pair.a, pair.b, pair.paths.size(), expected);
                    errors++;
                  end else begin
                    foreach (pair.paths[n])
                    if (pair.paths[n].vertices != sorted[n].vertices ||
                          pair.paths[n].distance != sorted[n].distance) begin
                      $display("FAIL: pair (%0d,%0d) path %0d differs from enumeration", pair.a,
                               pair.b, n);
                      errors++;
                    end
                  end
                end else begin
                  enum_skipped++;
                end
              end
            end
          end
          if (region.overflow) begin
            pair.overflow = 1;
            pair.paths.delete();
            pair.truncated = 0;
            pair.bubble = 0;
            pair.first_row = 0;
            region.overflows++;
          end
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // BIN IMAGE
  // ==========================================================================

  class gpf_image;
    bit [255:0] words[int];
    int base;  // word address of the image in the buffer
    int vertex_off;
    int edge_off;
    int bubble_off;
    int paths_off;
    int index_off;
    int seq_off;

    function void put(longint byte_addr, int bytes, longint unsigned value);
      for (int n = 0; n < bytes; n++) begin
        longint at = byte_addr + n;
        int word_addr = base + int'(at / 32);
        if (!words.exists(word_addr)) words[word_addr] = '0;
        words[word_addr][(at%32)*8+:8] = value[n*8+:8];
      end
    endfunction

    static function int pad32(int bytes);
      return (bytes + 31) / 32 * 32;
    endfunction

    function void build(gpf_graph g, int base_word);
      int edge_count = 0;
      int bases = 0;
      int path_bytes = 0;
      int edge_index = 0;
      int path_at;
      int slots[$];  // bubble of each table entry, -1 for padding
      int index_of[int];  // entry vertex to bubble table word
      base = base_word;
      words.delete();
      foreach (g.length[v]) begin
        edge_count += g.edges[v].size();
        bases += g.length[v];
      end
      foreach (g.bubbles[b])
      foreach (g.bubbles[b].paths[p])
      path_bytes += 4 + 4 * ((g.bubbles[b].paths[p].size() + 1) / 2);
      // Bubbles of one entry vertex share a table word, padded where needed.
      foreach (g.bubbles[b]) begin
        int entry_vertex = g.bubbles[b].entry_vertex;
        int group = 0;
        if (index_of.exists(entry_vertex)) continue;
        foreach (g.bubbles[c]) if (g.bubbles[c].entry_vertex == entry_vertex) group++;
        if (group > 2) $fatal(1, "vertex %0d is the entry of %0d bubbles", entry_vertex, group);
        if (group == 2 && slots.size() % 2 == 1) slots.push_back(-1);
        index_of[entry_vertex] = slots.size() / 2;
        foreach (g.bubbles[c]) if (g.bubbles[c].entry_vertex == entry_vertex) slots.push_back(c);
      end
      vertex_off = 64;
      edge_off = vertex_off + pad32(8 * g.length.size());
      bubble_off = edge_off + pad32(4 * edge_count);
      paths_off = bubble_off + pad32(16 * slots.size());
      index_off = paths_off + pad32(path_bytes);
      seq_off = index_off + pad32(2 * g.length.size());
      put(0, 4, HSL_BIN_MAGIC);
      put(4, 2, g.length.size());
      put(6, 2, slots.size());
      put(8, 4, edge_count);
      put(12, 4, vertex_off);
      put(16, 4, edge_off);
      put(20, 4, bubble_off);
      put(24, 4, paths_off);
      put(28, 4, seq_off);
      put(32, 4, index_off);
      foreach (g.length[v]) begin
        put(vertex_off + 8 * v, 3, g.seq_base(v));
        put(vertex_off + 8 * v + 3, 1, g.edges[v].size());
        put(vertex_off + 8 * v + 4, 2, g.length[v]);
        put(vertex_off + 8 * v + 6, 2, edge_index);
        for (int e = 0; e < g.edges[v].size(); e++) begin
          put(edge_off + 4 * edge_index, 2, g.edges[v][e]);
          put(edge_off + 4 * edge_index + 2, 2, g.length[g.edges[v][e]]);
          edge_index++;
        end
        put(index_off + 2 * v, 2, index_of.exists(v) ? index_of[v] + 1 : 0);
      end
      path_at = 0;
      foreach (slots[n]) begin
        gpf_bubble bubble;
        if (slots[n] < 0) continue;
        bubble = g.bubbles[slots[n]];
        put(bubble_off + 16 * n, 2, bubble.entry_vertex);
        put(bubble_off + 16 * n + 2, 2, bubble.exit_vertex);
        put(bubble_off + 16 * n + 4, 1, bubble.paths.size());
        put(bubble_off + 16 * n + 5, 1, bubble.first_row);
        put(bubble_off + 16 * n + 8, 4, path_at);
        foreach (bubble.paths[p]) begin
          put(paths_off + path_at, 4, bubble.paths[p].size());
          for (int m = 0; m < bubble.paths[p].size(); m++)
          put(paths_off + path_at + 4 + 2 * m, 2, bubble.paths[p][m]);
          path_at += 4 + 4 * ((bubble.paths[p].size() + 1) / 2);
        end
      end
    endfunction
  endclass

endpackage

interface hsl_gpf_if (
    input logic clk
);
  logic          rst_n;
  logic [1583:0] cmd_job_ctx;
  logic [ 251:0] seq_xcmd;
  logic          seq_gpf_cmd_valid;
  logic          gpf_seq_cmd_ready;
  logic          gpf_seq_done_valid;
  logic          seq_gpf_done_ready;
  logic          seq_gpf_swap;
  logic          glb_req;
  logic          glb_we;
  logic [  15:0] glb_addr;
  logic [ 255:0] glb_wdata;
  logic          glb_gnt;
  logic          glb_rvalid;
  logic [ 255:0] glb_rdata;
  logic [  12:0] flt_gpf_chain_count;
  logic          flt_gpf_chain_closed;
  logic          flt_gpf_overflow;
  logic          gpf_flt_pair_valid;
  logic          flt_gpf_pair_ready;
  logic [ 175:0] gpf_flt_pair;
  logic [   8:0] gpf_prf_heap_occ;
  logic          gpf_prf_heap_full;
  logic          gpf_flt_overflow;
endinterface

import tb_hsl_gpf_pkg::*;

// Global buffer port with random grants. A read returns the word as it stood
// at its grant, HSL_GLB_RD_LAT cycles after the grant.
class gpf_buffer;
  virtual hsl_gpf_if vif;
  bit [255:0] words[int];
  int unsigned grant_pct = 70;
  bit read_valid[HSL_GLB_RD_LAT];
  bit [255:0] read_data[HSL_GLB_RD_LAT];
  int writes = 0;
  int reads = 0;

  function new(virtual hsl_gpf_if vif);
    this.vif = vif;
  endfunction

  function void load(gpf_image image);
    foreach (image.words[addr]) words[addr] = image.words[addr];
  endfunction

  function void flush();
    foreach (read_valid[n]) read_valid[n] = 0;
  endfunction

  function void sample ();
    for (int n = HSL_GLB_RD_LAT - 1; n > 0; n--) begin
      read_valid[n] = read_valid[n-1];
      read_data[n]  = read_data[n-1];
    end
    read_valid[0] = 0;
    if (vif.glb_req && vif.glb_gnt) begin
      if (vif.glb_we) begin
        words[int'(vif.glb_addr)] = vif.glb_wdata;
        writes++;
      end else begin
        read_valid[0] = 1;
        read_data[0]  = word(int'(vif.glb_addr));
        reads++;
      end
    end
  endfunction

  function void drive();
    vif.glb_rvalid = read_valid[HSL_GLB_RD_LAT-1];
    vif.glb_rdata  = read_valid[HSL_GLB_RD_LAT-1] ? read_data[HSL_GLB_RD_LAT-1] : '0;
    vif.glb_gnt    = vif.glb_req && ($urandom_range(99) < grant_pct);
  endfunction

  function bit [255:0] word(int addr);
    return words.exists(addr) ? words[addr] : '0;
  endfunction
endclass

// Writes the chains of a tile into the chain table as the filter would and
// publishes the count of written words, the closing and the filter's
// overflow. The previous tile's values stay until the unit accepts LC.
class gpf_chain_driver;
  virtual hsl_gpf_if vif;
  gpf_buffer buffer;
  bit [255:0] words[$];
  int chain_base;
  int count;
  bit closed;
  bit overflow;
  bit active;
  int gap_pct = 30;
  bit whole_table;  // every chain is written before the unit starts
  int close_wait;  // cycles between the last word and the closing
  int overflow_count = -1;  // chains written when the overflow rises, -1 for none
  bit overflow_armed;  // the overflow rises in the middle of a search
  int pair_ready_pct = 70;

  function new(virtual hsl_gpf_if vif, gpf_buffer buffer);
    this.vif = vif;
    this.buffer = buffer;
  endfunction

  function void load(gpf_chain chains[$], int base);
    words.delete();
    chain_base = base;
    foreach (chains[n]) begin
      bit [255:0] entry;
      for (int w = 0; w < 8; w++) entry[w*32+:32] = $urandom();
      entry[HSL_CHAIN_VERTEX_LSB+:16] = chains[n].vertex;
      entry[HSL_CHAIN_Q_START_LSB+:32] = chains[n].q_start;
      entry[HSL_CHAIN_Q_END_LSB+:32] = chains[n].q_end;
      entry[HSL_CHAIN_R_START_LSB+:16] = chains[n].r_start;
      entry[HSL_CHAIN_R_END_LSB+:16] = chains[n].r_end;
      entry[HSL_CHAIN_COUNT_LSB+:13] = 1 + $urandom_range(20, 0);
      words.push_back(entry);
      buffer.words[base+n] = ~entry;
    end
    active = 0;
    whole_table = 0;
    close_wait = 0;
    overflow_count = -1;
    overflow_armed = 0;
  endfunction

  // In the cycle after the unit accepts LC.
  function void begin_tile();
    active = 1;
    count = 0;
    closed = 0;
    overflow = 0;
    if (whole_table) begin
      foreach (words[n]) buffer.words[chain_base+n] = words[n];
      count = words.size();
    end
  endfunction

  function void clear();
    active = 0;
    count = 0;
    closed = 0;
    overflow = 0;
  endfunction

  function bit all_counted();
    return count == ((overflow_count >= 0) ? overflow_count : words.size());
  endfunction

  function void drive();
    if (active) begin
      if (!all_counted() && $urandom_range(99) >= gap_pct) begin
        buffer.words[chain_base+count] = words[count];
        count++;
      end else if (all_counted() && !closed) begin
        if (close_wait > 0) close_wait--;
        else closed = 1;
      end
      if (overflow_count >= 0 && count == overflow_count && !overflow_armed) overflow = 1;
    end
    vif.flt_gpf_chain_count = count;
    vif.flt_gpf_chain_closed = closed;
    vif.flt_gpf_overflow = overflow;
    vif.flt_gpf_pair_ready = ($urandom_range(99) < pair_ready_pct);
    vif.seq_gpf_done_ready = ($urandom_range(99) < 50);
  endfunction
endclass

// Compares every pair result and the records it points at with the model.
class gpf_scoreboard;
  gpf_buffer buffer;
  gpf_tile_model model;
  gpf_pair expected[$];
  int errors = 0;
  int pairs_checked = 0;
  int paths_checked = 0;
  int bubble_pairs = 0;
  int truncated_pairs = 0;
  int search_paths = 0;

  function new(gpf_buffer buffer);
    this.buffer = buffer;
  endfunction

  function void error(string text);
    $display("FAIL: %s", text);
    errors++;
  endfunction

  // After the filter's overflow the pair in work finishes as usual, so a
  // pair answered with zero fields is accepted from then on, and every pair
  // after it must be answered so too.
  bit filter_full;
  bit zero_answers;
  int zero_pairs = 0;

  function void start_tile(gpf_tile_model model);
    this.model   = model;
    expected     = model.pairs;
    filter_full  = 0;
    zero_answers = 0;
  endfunction

  function gpf_chain chain_of(int index);
    foreach (model.chains[n]) if (model.chains[n].index == index) return model.chains[n];
    return null;
  endfunction

  function void check_record(gpf_pair pair, gpf_path path, int addr);
    bit [255:0] header = buffer.word(addr);
    gpf_chain ca = chain_of(pair.a);
    gpf_chain cb = chain_of(pair.b);
    int count = path.vertices.size();
    string where = $sformatf("pair (%0d,%0d) rank %0d at %h", pair.a, pair.b, path.rank, addr);
    if (header[HSL_PREC_DIST_LSB+:20] != path.distance)
      error($sformatf(
            "%s: distance %0d, expected %0d", where, header[HSL_PREC_DIST_LSB+:20], path.distance));
    if (header[HSL_PREC_VERTICES_LSB+:16] != count)
      error($sformatf(
            "%s: %0d vertices, expected %0d", where, header[HSL_PREC_VERTICES_LSB+:16], count));
    if (header[HSL_PREC_RANK_LSB+:5] != path.rank)
      error($sformatf("%s: rank %0d", where, header[HSL_PREC_RANK_LSB+:5]));
    if (header[HSL_PREC_A_LSB+:12] != pair.a || header[HSL_PREC_B_LSB+:12] != pair.b)
      error($sformatf(
            "%s: chains (%0d,%0d)", where, header[HSL_PREC_A_LSB+:12], header[HSL_PREC_B_LSB+:12]));
    if (header[HSL_PREC_TRUNC_BIT] != path.truncated)
      error($sformatf("%s: truncation bit %0b", where, header[HSL_PREC_TRUNC_BIT]));
    if (header[HSL_PREC_NEXT_LSB+:16] != addr + 1 + (count + 3) / 4)
      error($sformatf("%s: next %h", where, header[HSL_PREC_NEXT_LSB+:16]));
    for (int n = 0; n < count; n++) begin
      bit [63:0] entry = buffer.word(addr + 1 + n / 4) [(n%4)*64+:64];
      int v = path.vertices[n];
      int base = model.g.seq_base(v);
      int length = model.g.length[v];
      if (n == 0) begin
        base += ca.r_end;
        length = (length > ca.r_end) ? length - ca.r_end : 0;
      end else if (n == count - 1) begin
        length = cb.r_start;
      end
      if (entry[HSL_PENT_VERTEX_LSB+:16] != v || entry[HSL_PENT_SEQ_BASE_LSB+:24] != base ||
          entry[HSL_PENT_SEQ_LEN_LSB+:16] != length)
        error($sformatf(
              "%s: entry %0d is (%0d, %0d, %0d), expected (%0d, %0d, %0d)",
              where,
              n,
              entry[HSL_PENT_VERTEX_LSB+:16],
              entry[HSL_PENT_SEQ_BASE_LSB+:24],
              entry[HSL_PENT_SEQ_LEN_LSB+:16],
              v,
              base,
              length
              ));
    end
    paths_checked++;
  endfunction

  function void check_pair(bit [HSL_PAIR_W-1:0] result, bit overflow);
    gpf_pair pair;
    int paths;
    if (expected.size() == 0) begin
      error($sformatf("unexpected pair result %h", result));
      return;
    end
    pair  = expected.pop_front();
    paths = result[HSL_PAIR_PATHS_LSB+:HSL_PAIR_PATHS_W];
    pairs_checked++;
    if (result[HSL_PAIR_A_LSB+:12] != pair.a || result[HSL_PAIR_B_LSB+:12] != pair.b) begin
      error($sformatf(
            "pair (%0d,%0d) arrived, expected (%0d,%0d)",
            result[HSL_PAIR_A_LSB+:12],
            result[HSL_PAIR_B_LSB+:12],
            pair.a,
            pair.b
            ));
      return;
    end
    if (result[HSL_PAIR_Q_END_A_LSB+:32] != model.chains[pair.a].q_end[31:0] ||
        result[HSL_PAIR_Q_START_B_LSB+:32] != model.chains[pair.b].q_start[31:0])
      error($sformatf("pair (%0d,%0d): query end of a %0d, query start of b %0d", pair.a, pair.b,
                      result[HSL_PAIR_Q_END_A_LSB+:32], result[HSL_PAIR_Q_START_B_LSB+:32]));
    if (filter_full && result[71:24] == '0) begin
      zero_answers = 1;
      zero_pairs++;
      return;
    end
    if (zero_answers)
      error($sformatf("pair (%0d,%0d): answered with a search after zero answers", pair.a, pair.b
            ));
    if (paths != pair.paths.size())
      error($sformatf(
            "pair (%0d,%0d): %0d paths, expected %0d", pair.a, pair.b, paths, pair.paths.size()));
    if (result[HSL_PAIR_TRUNC_BIT] != pair.truncated)
      error($sformatf(
            "pair (%0d,%0d): truncation %0b, expected %0b",
            pair.a,
            pair.b,
            result[HSL_PAIR_TRUNC_BIT],
            pair.truncated
            ));
    if (result[HSL_PAIR_BUBBLE_BIT] != pair.bubble)
      error($sformatf("pair (%0d,%0d): bubble %0b", pair.a, pair.b, result[HSL_PAIR_BUBBLE_BIT]));
    if (pair.bubble && result[HSL_PAIR_FIRST_ROW_LSB+:4] != pair.first_row[3:0])
      error($sformatf(
            "pair (%0d,%0d): first row %0d", pair.a, pair.b, result[HSL_PAIR_FIRST_ROW_LSB+:4]));
    if (overflow != pair.overflow)
      error($sformatf(
            "pair (%0d,%0d): overflow %0b, expected %0b", pair.a, pair.b, overflow, pair.overflow));
    if (pair.overflow && (result[HSL_PAIR_REC_ADDR_LSB+:16] != 0 ||
                          result[HSL_PAIR_DIST_LSB+:20] != 0 ||
                          result[HSL_PAIR_FIRST_ROW_LSB+:4] != 0))
      error($sformatf("pair (%0d,%0d): fields not zero after the overflow", pair.a, pair.b));
    if (pair.bubble) bubble_pairs++;
    if (pair.truncated) truncated_pairs++;
    if (!pair.bubble) search_paths += pair.paths.size();
    if (paths != pair.paths.size()) return;
    if (paths != 0) begin
      if (result[HSL_PAIR_REC_ADDR_LSB+:16] != pair.paths[0].addr)
        error($sformatf(
              "pair (%0d,%0d): records at %h, expected %h",
              pair.a,
              pair.b,
              result[HSL_PAIR_REC_ADDR_LSB+:16],
              pair.paths[0].addr
              ));
      if (result[HSL_PAIR_DIST_LSB+:20] != pair.paths[0].distance)
        error($sformatf(
              "pair (%0d,%0d): distance %0d, expected %0d",
              pair.a,
              pair.b,
              result[HSL_PAIR_DIST_LSB+:20],
              pair.paths[0].distance
              ));
    end
    // Search paths come out in nondecreasing distance.
    for (int n = 1; n < pair.paths.size(); n++)
    if (!pair.bubble && pair.paths[n].distance < pair.paths[n-1].distance)
      error($sformatf("pair (%0d,%0d): distances decrease", pair.a, pair.b));
    foreach (pair.paths[n]) check_record(pair, pair.paths[n], pair.paths[n].addr);
    check_codes(pair, result);
  endfunction

  // Record words less 2, by record number: records 0 to 3 in the pair result, and in record n
  // of a pair of more than four paths the codes of records 4 to n - 1.
  function void check_codes(gpf_pair pair, bit [HSL_PAIR_W-1:0] result);
    bit [HSL_PAIR_CODES*HSL_PREC_CODE_W-1:0] words = '0;
    int last = 0;
    foreach (pair.paths[n]) begin
      int code = (pair.paths[n].vertices.size() + 3) / 4 - 1;
      bit [255:0] header = buffer.word(pair.paths[n].addr);
      if (n < HSL_PAIR_CODES) words[n*HSL_PREC_CODE_W+:HSL_PREC_CODE_W] = code;
      for (int r = 0; r < HSL_PREC_CODES; r++) begin
        int expected = (HSL_PAIR_CODES + r < n) ?
            (pair.paths[HSL_PAIR_CODES+r].vertices.size() + 3) / 4 - 1 : 0;
        if (header[HSL_PREC_WORDS_LSB+r*HSL_PREC_CODE_W+:HSL_PREC_CODE_W] != expected)
          error($sformatf("pair (%0d,%0d) record %0d: code of record %0d is %0d, expected %0d",
                          pair.a, pair.b, n, HSL_PAIR_CODES + r,
                          header[HSL_PREC_WORDS_LSB+r*HSL_PREC_CODE_W+:HSL_PREC_CODE_W], expected));
      end
    end
    if (pair.paths.size() > HSL_PAIR_CODES) last = pair.paths[pair.paths.size()-1].addr;
    if (result[HSL_PAIR_WORDS_LSB+:HSL_PAIR_CODES*HSL_PREC_CODE_W] != words)
      error($sformatf("pair (%0d,%0d): record codes %h, expected %h", pair.a, pair.b,
                      result[HSL_PAIR_WORDS_LSB+:HSL_PAIR_CODES*HSL_PREC_CODE_W], words));
    if (result[HSL_PAIR_LAST_ADDR_LSB+:16] != last)
      error($sformatf("pair (%0d,%0d): last record at %h, expected %h", pair.a, pair.b,
                      result[HSL_PAIR_LAST_ADDR_LSB+:16], last));
  endfunction
endclass

module tb_hsl_gpf #(
    parameter int SELECT = 0,  // 0 every case, 1 bubble paths, 2 swap, 3 limits, 4 random, 5 rates
    parameter int RANDOM_TILES = 12,
    parameter int ROWS = 16
);
  import tb_hsl_gpf_pkg::*;

  localparam int CASE_ALL = 0;
  localparam int CASE_BUBBLE = 1;
  localparam int CASE_SWAP = 2;
  localparam int CASE_LIMITS = 3;
  localparam int CASE_RANDOM = 4;
  localparam int CASE_RATES = 5;
  localparam int RATE_OCCUPANCY = 192;
  localparam int RATE_MIN_INTERVALS = 64;
  localparam int RATE_PACE_CYCLES = 9;  // search cycles per extract-min on the dense bin

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int TILE_CYCLES = 400000;
  localparam int IR_BASE = 'h2000;
  localparam int IR_WORDS = 'h2000;
  localparam int TOPO_BASE = 'h6000;
  localparam int MIN_ENUM_CHECKS = 40;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hsl_gpf_if gpf_if (.clk(clk));

  hsl_gpf #(
      .ROWS(ROWS)
  ) dut (
      .clk                (clk),
      .rst_n              (gpf_if.rst_n),
      .cmd_job_ctx        (gpf_if.cmd_job_ctx),
      .seq_xcmd           (gpf_if.seq_xcmd),
      .seq_gpf_cmd_valid  (gpf_if.seq_gpf_cmd_valid),
      .gpf_seq_cmd_ready  (gpf_if.gpf_seq_cmd_ready),
      .gpf_seq_done_valid (gpf_if.gpf_seq_done_valid),
      .seq_gpf_done_ready (gpf_if.seq_gpf_done_ready),
      .seq_gpf_swap       (gpf_if.seq_gpf_swap),
      .glb_req            (gpf_if.glb_req),
      .glb_we             (gpf_if.glb_we),
      .glb_addr           (gpf_if.glb_addr),
      .glb_wdata          (gpf_if.glb_wdata),
      .glb_gnt            (gpf_if.glb_gnt),
      .glb_rvalid         (gpf_if.glb_rvalid),
      .glb_rdata          (gpf_if.glb_rdata),
      .flt_gpf_chain_count (gpf_if.flt_gpf_chain_count),
      .flt_gpf_chain_closed(gpf_if.flt_gpf_chain_closed),
      .flt_gpf_overflow    (gpf_if.flt_gpf_overflow),
      .gpf_flt_pair_valid (gpf_if.gpf_flt_pair_valid),
      .flt_gpf_pair_ready (gpf_if.flt_gpf_pair_ready),
      .gpf_flt_pair       (gpf_if.gpf_flt_pair),
      .gpf_prf_heap_occ   (gpf_if.gpf_prf_heap_occ),
      .gpf_prf_heap_full  (gpf_if.gpf_prf_heap_full),
      .gpf_flt_overflow   (gpf_if.gpf_flt_overflow)
  );

  gpf_buffer buffer;
  gpf_chain_driver driver;
  gpf_scoreboard scoreboard;
  gpf_graph_gen generator;
  gpf_tile_model last_model;
  int ir_words = IR_WORDS;
  int swap_noise_permille = 0;
  int pairs_before_tile = 0;
  // filter behaviour of the next tile
  bit whole_table = 0;
  int close_wait = 0;
  int overflow_count = -1;
  bit overflow_armed = 0;
  bit overflow_seen = 0;
  int cycle = 0;
  int errors = 0;
  int tiles = 0;
  int enum_checked = 0;
  int enum_skipped = 0;
  int heap_peak = 0;
  int store_full = 0;
  int heap_drops = 0;
  bit cmd_fire;
  bit done_fire;

  // HEAP RATES
  // Every accepted heap request is measured when it was already presented in
  // the first cycle the issue rule allowed (2 cycles after the previous
  // accepted request for an insert, 3 for an extract-min).
  bit rate_enable = 0;
  int rate_last = -1;
  bit rate_valid_at[1:3];
  bit rate_extract_at[1:3];
  int rate_measured[2];  // index 0 insert, 1 extract-min
  int rate_accepted[2];
  int rate_worst[2];
  int rate_wrong = 0;
  int rate_busy_cycles = 0;
  int rate_cycles = 0;

  always @(posedge clk) begin
    automatic bit valid = dut.u_search.u_heap.req_valid;
    automatic bit ready = dut.u_search.u_heap.req_ready;
    automatic bit extract = dut.u_search.u_heap.req_extract;
    automatic int occupancy = dut.u_search.u_heap.occupancy;
    automatic int since = (rate_last < 0) ? 0 : cycle - rate_last;
    if (rate_enable && gpf_if.rst_n && !dut.u_search.u_heap.clear) begin
      if (occupancy >= RATE_OCCUPANCY) rate_cycles++;
      if (since >= 1 && since <= 3) begin
        rate_valid_at[since]   = valid;
        rate_extract_at[since] = extract;
      end
      if (valid && ready) begin
        automatic int kind = extract ? 1 : 0;
        automatic int first = extract ? 3 : 2;
        if (occupancy >= RATE_OCCUPANCY && rate_last >= 0) begin
          rate_accepted[kind]++;
          rate_busy_cycles += first;
          if (rate_valid_at[first] && rate_extract_at[first] == extract) begin
            rate_measured[kind]++;
            if (since > rate_worst[kind]) rate_worst[kind] = since;
            if (since != first) begin
              $display("FAIL: heap took a waiting %s after %0d cycles",
                       extract ? "extract-min" : "insert", since);
              rate_wrong++;
            end
          end
        end
        rate_last = cycle;
        rate_valid_at = '{0, 0, 0};
      end
    end else begin
      rate_last = -1;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (gpf_if.gpf_prf_heap_occ > heap_peak) heap_peak = gpf_if.gpf_prf_heap_occ;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic step();
    @(posedge clk);
    cmd_fire  = gpf_if.seq_gpf_cmd_valid && gpf_if.gpf_seq_cmd_ready;
    done_fire = gpf_if.gpf_seq_done_valid && gpf_if.seq_gpf_done_ready;
    buffer.sample();
    if (cmd_fire && gpf_if.seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] == HSL_OP_LC) driver.begin_tile();
    if (driver.overflow_armed && !driver.overflow && dut.state_q == 6'd15 &&
        scoreboard.pairs_checked > pairs_before_tile)
      driver.overflow = 1;
    scoreboard.filter_full = driver.overflow;
    if (gpf_if.gpf_flt_pair_valid && gpf_if.flt_gpf_pair_ready)
      scoreboard.check_pair(gpf_if.gpf_flt_pair, gpf_if.gpf_flt_overflow);
    if (gpf_if.glb_req && gpf_if.glb_gnt && gpf_if.glb_we &&
        (gpf_if.glb_addr < IR_BASE + ir_words / 2 || gpf_if.glb_addr >= IR_BASE + ir_words)) begin
      $display("FAIL: write to %h outside the path record region", gpf_if.glb_addr);
      errors++;
    end
    @(negedge clk);
    buffer.drive();
    driver.drive();
    // The operation bus is shared, so it carries other units' commands while
    // this unit's valid is low.
    if (cmd_fire) begin
      gpf_if.seq_gpf_cmd_valid = 1'b0;
      gpf_if.seq_xcmd = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      gpf_if.seq_xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] = 3'($urandom_range(HSL_OP_RELEASE, HSL_OP_EDIT));
    end
    // Extra swaps with the same bin loaded only cost refills.
    gpf_if.seq_gpf_swap = ($urandom_range(999) < swap_noise_permille);
  endtask

  function automatic bit [251:0] command(int op, int slot, int anchors = 0);
    bit [251:0] xcmd = '0;
    bit [HSL_TCTX_W-1:0] tctx = '0;
    tctx[HSL_TCTX_SLOT_LSB+:2] = slot;
    tctx[HSL_TCTX_ANCHORS_LSB+:13] = anchors;
    tctx[HSL_TCTX_IR_BASE_LSB+:16] = IR_BASE;
    tctx[HSL_TCTX_IR_WORDS_LSB+:16] = ir_words;
    tctx[HSL_TCTX_TOPO_BASE_LSB+:16] = TOPO_BASE;
    tctx[HSL_TCTX_READ_ID_LSB+:32] = $urandom();
    xcmd[HSL_XCMD_OP_LSB+:HSL_OP_W] = op;
    xcmd[HSL_XCMD_TCTX_LSB+:HSL_TCTX_W] = tctx;
    return xcmd;
  endfunction

  // Fills every slot with noise and the tile's slot with the job.
  function automatic void set_job(gpf_job job, int slot);
    for (int s = 0; s < HSL_NUM_SLOTS; s++) begin
      bit [HSL_JCTX_W-1:0] ctx;
      for (int n = 0; n < HSL_JCTX_W; n += 32) ctx[n+:32] = $urandom();
      if (s == slot) begin
        ctx[HSL_JD_K_LSB+:8] = job.k;
        ctx[HSL_JD_KGC_LSB+:8] = job.kgc;
        ctx[HSL_JD_MAX_GAP_LSB+:16] = job.max_gap;
        ctx[HSL_JD_THRESH_LSB+:8] = job.factor;
        ctx[HSL_JD_SLACK_LSB+:16] = job.slack;
      end
      gpf_if.cmd_job_ctx[s*HSL_JCTX_W+:HSL_JCTX_W] = ctx;
    end
  endfunction

  // Chains along a random haplotype, with some chains off it.
  function automatic void make_chains(gpf_graph g, int keep_pct, int off_pct,
                                      ref gpf_chain chains[$]);
    int hap[$];
    longint hap_q[int];
    longint q = $urandom_range(50, 0);
    int v = 0;
    bit used[int];
    forever begin
      hap.push_back(v);
      hap_q[v] = q;
      q += g.length[v] + $urandom_range(2, 0);
      if (g.edges[v].size() == 0) break;
      v = g.edges[v][$urandom_range(g.edges[v].size()-1, 0)];
    end
    chains.delete();
    for (int u = 0; u < g.length.size(); u++) begin
      bit on_hap = hap_q.exists(u);
      longint base_q;
      gpf_chain chain;
      if (on_hap && $urandom_range(99) >= keep_pct) continue;
      if (!on_hap && $urandom_range(99) >= off_pct) continue;
      if (on_hap) begin
        base_q = hap_q[u];
      end else begin
        base_q = 0;
        foreach (hap[n]) if (hap[n] < u) base_q = hap_q[hap[n]] + $urandom_range(8, 0);
      end
      chain = new();
      chain.vertex = u;
      chain.r_start = $urandom_range(g.length[u] - 1, 0);
      chain.r_end = $urandom_range(g.length[u], chain.r_start + 1);
      chain.q_start = base_q + chain.r_start;
      chain.q_end = base_q + chain.r_end;
      chains.push_back(chain);
    end
    foreach (chains[n]) chains[n].index = n;
  endfunction

  // Resets the unit and the testbench side of every port.
  task automatic reset_unit(int cycles);
    @(negedge clk);
    gpf_if.rst_n = 1'b0;
    gpf_if.seq_gpf_cmd_valid = 1'b0;
    gpf_if.glb_rvalid = 1'b0;
    buffer.flush();
    driver.clear();
    scoreboard.expected.delete();
    repeat (cycles) begin
      @(posedge clk);
      if (gpf_if.gpf_seq_cmd_ready || gpf_if.gpf_flt_pair_valid ||
          gpf_if.gpf_seq_done_valid || gpf_if.glb_req) begin
        $display("FAIL: a handshake is open during reset");
        errors++;
      end
    end
    @(negedge clk);
    gpf_if.rst_n = 1'b1;
  endtask

  // With reset_after set, the unit is reset that many cycles into the tile
  // and nothing of the tile is checked.
  task automatic run_tile(gpf_graph g, gpf_job job, gpf_chain chains[$], bit swap, string name,
                          int reset_after = 0);
    gpf_image image = new();
    gpf_tile_model model;
    int slot = $urandom_range(2, 0);
    int start = cycle;
    bit done = 0;
    int room = ir_words / 2 - chains.size();
    int anchors = (room > 0) ? $urandom_range((room > 1024) ? 4096 : 4 * room, 0) : 0;
    if (room < 0) begin
      $display("FAIL: tile %s: the chain table does not fit below the record region", name);
      errors++;
    end
    image.build(g, TOPO_BASE);
    buffer.load(image);
    model = new(g, job, IR_BASE + ir_words / 2, IR_BASE + ir_words);
    model.chains = chains;
    model.build();
    last_model = model;
    errors += model.errors;
    enum_checked += model.enum_checked;
    enum_skipped += model.enum_skipped;
    store_full += model.search.store_full;
    heap_drops += model.search.heap_drops;
    scoreboard.start_tile(model);
    pairs_before_tile = scoreboard.pairs_checked;
    driver.load(chains, IR_BASE + (anchors + 3) / 4);
    driver.whole_table = whole_table;
    driver.close_wait = close_wait;
    driver.overflow_count = overflow_count;
    driver.overflow_armed = overflow_armed;
    set_job(job, slot);
    if (swap) gpf_if.seq_gpf_swap = 1'b1;
    // Idle cycles between commands, with other units' commands on the bus.
    repeat ($urandom_range(3)) step();
    gpf_if.seq_xcmd = command(HSL_OP_LC, slot, anchors);
    gpf_if.seq_gpf_cmd_valid = 1'b1;
    while (!done) begin
      step();
      if (done_fire) done = 1;
      if (reset_after != 0 && cycle - start == reset_after) begin
        reset_unit(3);
        $display("tile %s: reset after %0d cycles", name, reset_after);
        return;
      end
      if (cycle - start > TILE_CYCLES) begin
        $display("FAIL: tile %s not done after %0d cycles", name, TILE_CYCLES);
        errors++;
        done = 1;
      end
    end
    if (scoreboard.expected.size() != 0) begin
      $display("FAIL: tile %s done with %0d pair results missing", name,
               scoreboard.expected.size());
      errors++;
    end
    if (!driver.closed) begin
      $display("FAIL: tile %s done before the chain table was closed", name);
      errors++;
    end
    if (overflow_armed && driver.overflow) overflow_seen = 1;
    whole_table = 0;
    close_wait = 0;
    overflow_count = -1;
    overflow_armed = 0;
    tiles++;
    $display("tile %s: %0d chains, %0d pairs, %0d cycles", name, chains.size(), model.pairs.size(),
             cycle - start);
  endtask

  // An operation other than linear chaining is answered at once.
  task automatic run_other_op();
    int start = cycle;
    bit done = 0;
    repeat ($urandom_range(3)) step();
    gpf_if.seq_xcmd = command(HSL_OP_EDIT, 0);
    gpf_if.seq_gpf_cmd_valid = 1'b1;
    while (!done && cycle - start < 100) begin
      step();
      if (done_fire) done = 1;
    end
    if (!done) begin
      $display("FAIL: no done for an EDIT command");
      errors++;
    end
  endtask

  // DIRECTED GRAPHS

  function automatic gpf_chain chain_at(gpf_graph g, int vertex, longint q_at, int r_start,
                                        int r_end);
    gpf_chain chain = new();
    chain.vertex  = vertex;
    chain.r_start = r_start;
    chain.r_end   = r_end;
    chain.q_start = q_at + r_start;
    chain.q_end   = q_at + r_end;
    return chain;
  endfunction

  // Three-path bubble of the reference paper (Fig. 6, Section IV-E) and the
  // two single-base diamonds after it.
  task automatic test_three_path_bubble();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_bubble bubble = new();
    gpf_chain chains[$];
    int lengths[17] = '{40, 25, 25, 20, 20, 20, 60, 60, 60, 40, 50, 1, 1, 50, 1, 1, 50};
    foreach (lengths[n]) void'(g.add_vertex(lengths[n]));
    g.add_edge(0, 1);
    g.add_edge(0, 3);
    g.add_edge(0, 6);
    g.add_edge(1, 2);
    g.add_edge(2, 9);
    g.add_edge(3, 4);
    g.add_edge(4, 5);
    g.add_edge(5, 9);
    g.add_edge(6, 7);
    g.add_edge(7, 8);
    g.add_edge(8, 9);
    g.add_edge(9, 10);
    g.add_edge(10, 11);
    g.add_edge(10, 12);
    g.add_edge(11, 13);
    g.add_edge(12, 13);
    g.add_edge(13, 14);
    g.add_edge(13, 15);
    g.add_edge(14, 16);
    g.add_edge(15, 16);
    bubble.entry_vertex = 0;
    bubble.exit_vertex = 9;
    bubble.first_row = 0;
    bubble.paths.push_back('{1, 2});
    bubble.paths.push_back('{3, 4, 5});
    bubble.paths.push_back('{6, 7, 8});
    g.bubbles.push_back(bubble);
    // The read follows S3, then the second allele of each diamond.
    chains.push_back(chain_at(g, 0, 0, 4, 40));
    chains.push_back(chain_at(g, 9, 220, 0, 40));
    chains.push_back(chain_at(g, 10, 260, 0, 50));
    chains.push_back(chain_at(g, 13, 311, 0, 50));
    chains.push_back(chain_at(g, 16, 362, 0, 48));
    foreach (chains[n]) chains[n].index = n;
    job.k   = 4;
    job.kgc = 4;
    run_tile(g, job, chains, 1, "three_path_bubble");
    // The case only means something if the pairs look as in the paper.
    foreach (last_model.pairs[n]) begin
      gpf_pair pair = last_model.pairs[n];
      int wanted = -1;
      if (pair.a == 0 && pair.b == 1) wanted = 3;
      if ((pair.a == 2 && pair.b == 3) || (pair.a == 3 && pair.b == 4)) wanted = 2;
      if (ir_words == IR_WORDS && wanted >= 0 && pair.paths.size() != wanted) begin
        $display("FAIL: three-path case: pair (%0d,%0d) has %0d paths, expected %0d", pair.a,
                 pair.b, pair.paths.size(), wanted);
        errors++;
      end
    end
  endtask

  // More listed alleles than PE rows.
  task automatic test_many_alleles();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_bubble bubble = new();
    gpf_chain chains[$];
    void'(g.add_vertex(30));
    for (int a = 1; a <= 20; a++) begin
      void'(g.add_vertex(a));
      g.add_edge(0, a);
    end
    void'(g.add_vertex(30));
    for (int a = 1; a <= 20; a++) g.add_edge(a, 21);
    bubble.entry_vertex = 0;
    bubble.exit_vertex = 21;
    bubble.first_row = 3;
    for (int a = 20; a >= 1; a--) bubble.paths.push_back('{a});
    g.bubbles.push_back(bubble);
    chains.push_back(chain_at(g, 0, 10, 2, 30));
    chains.push_back(chain_at(g, 21, 50, 1, 25));
    foreach (chains[n]) chains[n].index = n;
    job.k = 2;
    run_tile(g, job, chains, 1, "many_alleles");
  endtask

  // Alleles of 2, 4, 2, 3, 2 and 2 record words in a region of five words:
  // the second allele finds the region full, so the tile ends with the
  // overflow flag and the pair is answered without a path, although the
  // third allele would still fit.
  task automatic test_region_gap();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_bubble bubble = new();
    gpf_chain chains[$];
    int interior[6] = '{1, 9, 0, 6, 1, 2};
    int entry_vertex = g.add_vertex(30);
    int exit_vertex;
    bubble.entry_vertex = entry_vertex;
    bubble.first_row = 5;
    foreach (interior[a]) begin
      int path[$];
      for (int n = 0; n < interior[a]; n++) path.push_back(g.add_vertex(2 + (a + n) % 5));
      bubble.paths.push_back(path);
    end
    exit_vertex = g.add_vertex(30);
    foreach (bubble.paths[a]) begin
      int previous = entry_vertex;
      foreach (bubble.paths[a][n]) begin
        g.add_edge(previous, bubble.paths[a][n]);
        previous = bubble.paths[a][n];
      end
      g.add_edge(previous, exit_vertex);
    end
    bubble.exit_vertex = exit_vertex;
    g.bubbles.push_back(bubble);
    chains.push_back(chain_at(g, entry_vertex, 10, 2, 30));
    chains.push_back(chain_at(g, exit_vertex, 70, 1, 25));
    foreach (chains[n]) chains[n].index = n;
    ir_words = 10;
    run_tile(g, job, chains, 1, "region_gap");
    ir_words = IR_WORDS;
    if (last_model.pairs.size() != 1 || last_model.pairs[0].paths.size() != 0 ||
        !last_model.pairs[0].overflow) begin
      $display("FAIL: region gap case does not end the tile at the first allele that misses");
      errors++;
    end
  endtask

  // Seven bubbles in a row, six of them listed, and a listed bubble over the
  // second and third. Chains on every backbone vertex make pairs that hit
  // table entries on both sides of the first probe, including two with the
  // same entry, and pairs that miss.
  task automatic test_bubble_table();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_chain chains[$];
    int backbone[$];
    int alleles[$][$][$];
    longint q_at[$];
    longint q = 0;
    int wanted = 0;
    int got = 0;
    backbone.push_back(g.add_vertex(20));
    for (int i = 0; i < 7; i++) begin
      int paths[$][$];
      int shape[$];
      int exit_vertex;
      case (i % 3)
        0: shape = '{1, 1};
        1: shape = '{1, 2, 0};
        default: shape = '{2, 1};
      endcase
      foreach (shape[a]) begin
        int path[$];
        int previous = backbone[i];
        for (int n = 0; n < shape[a]; n++) begin
          int v = g.add_vertex(1 + (3 * i + a + n) % 6);
          g.add_edge(previous, v);
          path.push_back(v);
          previous = v;
        end
        paths.push_back(path);
      end
      exit_vertex = g.add_vertex(20 + i);
      foreach (paths[a]) begin
        if (paths[a].size() == 0) g.add_edge(backbone[i], exit_vertex);
        else g.add_edge(paths[a][paths[a].size()-1], exit_vertex);
      end
      alleles.push_back(paths);
      backbone.push_back(exit_vertex);
    end
    for (int i = 0; i < 7; i++) begin
      gpf_bubble bubble;
      if (i == 5) continue;
      bubble = new();
      bubble.entry_vertex = backbone[i];
      bubble.exit_vertex = backbone[i+1];
      bubble.first_row = i;
      foreach (alleles[i][a]) bubble.paths.push_back(alleles[i][a]);
      g.bubbles.push_back(bubble);
    end
    begin
      gpf_bubble span = new();
      span.entry_vertex = backbone[1];
      span.exit_vertex = backbone[3];
      span.first_row = 9;
      for (int a = 0; a < 2; a++) begin
        int path[$];
        foreach (alleles[1][a][n]) path.push_back(alleles[1][a][n]);
        path.push_back(backbone[2]);
        foreach (alleles[2][a][n]) path.push_back(alleles[2][a][n]);
        span.paths.push_back(path);
      end
      g.bubbles.push_back(span);
    end
    g.shuffle_edges();
    g.sort_bubbles();

    // The read follows the first allele of every bubble.
    foreach (backbone[i]) begin
      q_at.push_back(q);
      q += g.length[backbone[i]];
      if (i < 7) foreach (alleles[i][0][n]) q += g.length[alleles[i][0][n]];
    end
    foreach (backbone[i])
      chains.push_back(chain_at(g, backbone[i], q_at[i], 1, g.length[backbone[i]] - 1));
    foreach (chains[n]) chains[n].index = n;
    job.k   = 2;
    job.kgc = 2;
    run_tile(g, job, chains, 1, "bubble_table");
    foreach (last_model.pairs[n]) begin
      gpf_pair pair = last_model.pairs[n];
      if (g.find_bubble(chains[pair.a].vertex, chains[pair.b].vertex) >= 0) wanted++;
      if (pair.bubble) got++;
    end
    if (wanted != 7 || got != 7) begin
      $display("FAIL: bubble table case hits %0d listed bubbles, expected 7", got);
      errors++;
    end
  endtask

  // Four diamonds of four paths each, searched by pairs of chains on their
  // ends. The region takes three records of two words, so the fourth path
  // of the first pair misses it and the later pairs go without paths.
  task automatic test_region_search();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_chain chains[$];
    int hub = g.add_vertex(12);
    longint q = 0;
    chains.push_back(chain_at(g, hub, q, 2, 10));
    for (int d = 0; d < 4; d++) begin
      int sink;
      int middle[4];
      foreach (middle[m]) middle[m] = g.add_vertex(3 + m);
      sink = g.add_vertex(12);
      foreach (middle[m]) begin
        g.add_edge(hub, middle[m]);
        g.add_edge(middle[m], sink);
      end
      q += 20;
      chains.push_back(chain_at(g, sink, q, 1, 9));
      hub = sink;
    end
    foreach (chains[n]) chains[n].index = n;
    job.k = 4;
    job.kgc = 1;
    ir_words = 12;
    run_tile(g, job, chains, 1, "region_search");
    ir_words = IR_WORDS;
    if (last_model.pairs.size() != 4 || last_model.pairs[0].paths.size() != 0 ||
        !last_model.pairs[0].overflow || !last_model.pairs[3].overflow) begin
      $display("FAIL: region search case does not end the tile in the first search");
      errors++;
    end
  endtask

  // A record region too small for every path ends the tile with the
  // overflow flag.
  task automatic test_region_full();
    ir_words = 24;
    test_many_alleles();
    ir_words = 40;
    test_three_path_bubble();
    ir_words = IR_WORDS;
    test_region_gap();
    test_region_search();
  endtask

  // A wide fan fills the heap in the middle of the search.
  task automatic test_heap_overflow();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_chain chains[$];
    int first_layer = 200;
    int second_layer = 60;
    int sink;
    void'(g.add_vertex(10));
    for (int n = 0; n < first_layer; n++) begin
      void'(g.add_vertex($urandom_range(6, 1)));
      g.add_edge(0, 1 + n);
    end
    for (int n = 0; n < second_layer; n++) void'(g.add_vertex($urandom_range(6, 1)));
    sink = g.add_vertex(20);
    for (int n = 0; n < first_layer; n++)
      for (int e = 0; e < 3; e++)
        g.add_edge(1 + n, 1 + first_layer + ((n * 7 + e * 13) % second_layer));
    for (int n = 0; n < second_layer; n++) g.add_edge(1 + first_layer + n, sink);
    g.shuffle_edges();
    chains.push_back(chain_at(g, 0, 0, 1, 10));
    chains.push_back(chain_at(g, sink, 30, 5, 20));
    foreach (chains[n]) chains[n].index = n;
    job.k = 4;
    job.factor = 'hFF;
    job.slack = 'hFFFF;
    run_tile(g, job, chains, 1, "heap_overflow");
    if (heap_peak != 256) begin
      $display("FAIL: heap peaked at %0d, the overflow case never filled it", heap_peak);
      errors++;
    end
  endtask

  // Two bins with the same vertex IDs and lengths but other edges, loaded at
  // the same place with a swap between them.
  task automatic test_swap_invalidate();
    gpf_graph first = new();
    gpf_graph second = new();
    gpf_job job = new();
    gpf_chain chains[$];
    int lengths[4] = '{12, 7, 9, 15};
    foreach (lengths[n]) begin
      void'(first.add_vertex(lengths[n]));
      void'(second.add_vertex(lengths[n]));
    end
    first.add_edge(0, 1);
    first.add_edge(0, 2);
    first.add_edge(1, 3);
    first.add_edge(2, 3);
    second.add_edge(0, 3);
    second.add_edge(0, 1);
    second.add_edge(1, 2);
    second.add_edge(2, 3);
    chains.push_back(chain_at(first, 0, 0, 2, 12));
    chains.push_back(chain_at(first, 3, 30, 4, 15));
    foreach (chains[n]) chains[n].index = n;
    run_tile(first, job, chains, 1, "swap_first_bin");
    run_tile(second, job, chains, 1, "swap_second_bin");
    run_tile(first, job, chains, 1, "swap_first_bin_again");
  endtask

  // A missed figure of the requirements is tagged with the target's name, so
  // that dv/known_failures.list can allow that miss alone for its row.
  function automatic void target(bit met, string target_name, string message);
    if (met) return;
    $display("FAIL: TARGET-MISS %s: %s", target_name, message);
    errors++;
  endfunction

  // Eight layers of 64 vertices, each vertex with 2 to 4 edges into the next
  // two layers, keep the heap above 192 entries through most of the search.
  task automatic test_rates();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_chain chains[$];
    int layers = 8;
    int width = 64;
    int sink;
    void'(g.add_vertex(5));
    for (int l = 0; l < layers; l++)
      for (int n = 0; n < width; n++) void'(g.add_vertex($urandom_range(6, 1)));
    sink = g.add_vertex(20);
    for (int n = 0; n < width; n++) g.add_edge(0, 1 + n);
    for (int l = 0; l < layers; l++) begin
      for (int n = 0; n < width; n++) begin
        int from_vertex = 1 + l * width + n;
        if (l == layers - 1) begin
          g.add_edge(from_vertex, sink);
        end else begin
          int degree = $urandom_range(4, 2);
          bit used[int];
          for (int e = 0; e < degree; e++) begin
            int next_layer = (l + 2 < layers && e == degree - 1) ? l + 2 : l + 1;
            int to_vertex = 1 + next_layer * width + $urandom_range(width - 1, 0);
            if (used.exists(to_vertex)) continue;
            used[to_vertex] = 1;
            g.add_edge(from_vertex, to_vertex);
          end
        end
      end
    end
    chains.push_back(chain_at(g, 0, 0, 1, 4));
    chains.push_back(chain_at(g, sink, 200, 5, 20));
    foreach (chains[n]) chains[n].index = n;
    job.k = 4;
    job.factor = 'hFF;
    job.slack = 'hFFFF;
    rate_enable = 1;
    run_tile(g, job, chains, 1, "rates");
    rate_enable = 0;
    $display(
        "gpf rates: %0d of %0d inserts and %0d of %0d extract-mins measured with %0d or more entries",
        rate_measured[0], rate_accepted[0], rate_measured[1], rate_accepted[1], RATE_OCCUPANCY);
    $display(
        "gpf rates: largest measured interval %0d (insert) and %0d (extract-min), heap busy %0d of %0d cycles",
        rate_worst[0], rate_worst[1], rate_busy_cycles, rate_cycles);
    if (rate_accepted[1] != 0)
      $display("gpf rates: %.2f cycles per extract-min with %0d or more entries",
               real'(rate_cycles) / rate_accepted[1], RATE_OCCUPANCY);
    if (rate_accepted[1] == 0) begin
      $display("FAIL: no extract-min measured with %0d or more entries", RATE_OCCUPANCY);
      errors++;
    end else begin
      target(rate_cycles <= RATE_PACE_CYCLES * rate_accepted[1], "search_pace", $sformatf(
             "%.2f search cycles per extract-min, target %0d",
             real'(rate_cycles) / rate_accepted[1], RATE_PACE_CYCLES));
    end
    if (rate_measured[0] < RATE_MIN_INTERVALS || rate_measured[1] < RATE_MIN_INTERVALS) begin
      $display("FAIL: fewer than %0d measured intervals of a kind", RATE_MIN_INTERVALS);
      errors++;
    end
    errors += rate_wrong;
  endtask

  // A vertex popped again after its k settlements must not expand: here a
  // second expansion of the hub would overflow the heap.
  task automatic test_settle_limit();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_chain chains[$];
    int hub;
    int target;
    void'(g.add_vertex(8));
    for (int n = 0; n < 40; n++) begin
      void'(g.add_vertex(1 + n % 3));
      g.add_edge(0, 1 + n);
    end
    hub = g.add_vertex(2);
    for (int n = 0; n < 40; n++) g.add_edge(1 + n, hub);
    for (int n = 0; n < 150; n++) begin
      void'(g.add_vertex(5 + n % 7));
      g.add_edge(hub, hub + 1 + n);
    end
    target = g.add_vertex(30);
    for (int n = 0; n < 150; n++) g.add_edge(hub + 1 + n, target);
    chains.push_back(chain_at(g, 0, 0, 2, 8));
    chains.push_back(chain_at(g, target, 40, 10, 30));
    foreach (chains[n]) chains[n].index = n;
    job.k = 1;
    job.factor = 'h40;
    job.slack = 'h100;
    run_tile(g, job, chains, 1, "settle_limit");
  endtask

  // Layers of eight vertices, each joined to every vertex of the next, fill
  // the path-node store before the target is reached.
  task automatic test_node_store_full();
    gpf_graph g = new();
    gpf_job job = new();
    gpf_chain chains[$];
    int width = 8;
    int layers = 130;
    int target;
    void'(g.add_vertex(5));
    for (int l = 0; l < layers; l++)
      for (int w = 0; w < width; w++) void'(g.add_vertex(1 + (l + w) % 4));
    target = g.add_vertex(9);
    for (int w = 0; w < width; w++) g.add_edge(0, 1 + w);
    for (int l = 0; l + 1 < layers; l++)
      for (int w = 0; w < width; w++)
        for (int x = 0; x < width; x++) g.add_edge(1 + l * width + w, 1 + (l + 1) * width + x);
    for (int w = 0; w < width; w++) g.add_edge(1 + (layers - 1) * width + w, target);
    chains.push_back(chain_at(g, 0, 0, 1, 5));
    chains.push_back(chain_at(g, target, 400, 3, 9));
    foreach (chains[n]) chains[n].index = n;
    job.k = 4;
    job.factor = 'hFF;
    job.slack = 'hFFFF;
    run_tile(g, job, chains, 1, "node_store_full");
  endtask

  // Tiles with no chain and with one chain.
  task automatic test_small_tiles();
    gpf_graph g = generator.build();
    gpf_job job = new();
    gpf_chain chains[$];
    run_tile(g, job, chains, 1, "no_chain");
    close_wait = 40;
    run_tile(g, job, chains, 0, "no_chain_late_close");
    chains.push_back(chain_at(g, 1, 5, 0, 1));
    chains[0].index = 0;
    run_tile(g, job, chains, 0, "one_chain");
    whole_table = 1;
    run_tile(g, job, chains, 0, "one_chain_whole_table");
  endtask

  // The filter's side of the chain table: the whole table written before
  // the unit starts, a last chain closed long after its pairs are answered,
  // and the filter's overflow raised in the middle of a search with chains
  // not yet taken, or with the count stopped short.
  task automatic test_chain_intake();
    gpf_graph g;
    gpf_job job = new();
    gpf_chain chains[$];
    gpf_chain prefix[$];
    generator.segments = 10;
    generator.max_len = 12;
    g = generator.build();
    job.k = 3;
    job.kgc = 4;
    make_chains(g, 90, 10, chains);
    whole_table = 1;
    run_tile(g, job, chains, 1, "whole_table");
    close_wait = 200;
    run_tile(g, job, chains, 0, "last_chain_late_close");
    for (int t = 0; t < 4 && !overflow_seen; t++) begin
      make_chains(g, 90, 10, chains);
      whole_table = 1;
      overflow_armed = 1;
      run_tile(g, job, chains, 0, $sformatf("filter_overflow_%0d", t));
    end
    make_chains(g, 90, 10, chains);
    for (int n = 0; n < (chains.size() + 1) / 2; n++) prefix.push_back(chains[n]);
    overflow_count = prefix.size();
    run_tile(g, job, prefix, 0, "filter_overflow_count");
    if (scoreboard.zero_pairs == 0) begin
      $display("FAIL: no pair was answered at once after the filter's overflow");
      errors++;
    end
  endtask

  // Reset in the middle of a search, then a tile offered in the first cycle
  // after reset.
  task automatic test_reset();
    for (int t = 0; t < 3; t++) begin
      gpf_graph g;
      gpf_job job = new();
      gpf_chain chains[$];
      generator.segments = 8;
      generator.max_len = 12;
      g = generator.build();
      make_chains(g, 80, 10, chains);
      run_tile(g, job, chains, 1, $sformatf("reset_%0d", t), $urandom_range(600, 40));
      make_chains(g, 80, 10, chains);
      run_tile(g, job, chains, 0, $sformatf("after_reset_%0d", t));
    end
  endtask

  task automatic test_random(int count);
    for (int t = 0; t < count; t++) begin
      gpf_graph g;
      gpf_job job = new();
      gpf_chain chains[$];
      generator.segments = $urandom_range(12, 3);
      generator.max_len = $urandom_range(30, 3);
      g = generator.build();
      job.k = $urandom_range(4, 1);
      job.kgc = $urandom_range(8, 1);
      job.max_gap = ($urandom_range(3, 0) == 0) ? $urandom_range(200, 10) : 5000;
      job.factor = $urandom_range('h40, 'h10);
      job.slack = $urandom_range(64, 0);
      make_chains(g, 70, 15, chains);
      swap_noise_permille = (t % 2 == 1) ? 20 : 0;
      // Some tiles reuse the loaded bin without a swap.
      whole_table = ($urandom_range(3, 0) == 0);
      close_wait = $urandom_range(40, 0);
      run_tile(g, job, chains, 1, $sformatf("random_%0d", t));
      if ($urandom_range(2, 0) == 0) begin
        job.k = $urandom_range(4, 1);
        make_chains(g, 60, 20, chains);
        run_tile(g, job, chains, 0, $sformatf("random_%0d_again", t));
      end
      swap_noise_permille = 0;
    end
  endtask

  initial begin
    buffer = new(gpf_if);
    driver = new(gpf_if, buffer);
    scoreboard = new(buffer);
    generator = new();
    gpf_if.rst_n = 1'b0;
    gpf_if.seq_gpf_cmd_valid = 1'b0;
    gpf_if.seq_xcmd = '0;
    gpf_if.cmd_job_ctx = '0;
    gpf_if.seq_gpf_swap = 1'b0;
    gpf_if.flt_gpf_chain_count = '0;
    gpf_if.flt_gpf_chain_closed = 1'b0;
    gpf_if.flt_gpf_overflow = 1'b0;
    gpf_if.flt_gpf_pair_ready = 1'b0;
    gpf_if.seq_gpf_done_ready = 1'b0;
    gpf_if.glb_gnt = 1'b0;
    gpf_if.glb_rvalid = 1'b0;
    gpf_if.glb_rdata = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    gpf_if.rst_n = 1'b1;

    if (SELECT == CASE_ALL) run_other_op();
    if (SELECT == CASE_ALL || SELECT == CASE_BUBBLE) begin
      test_three_path_bubble();
      test_many_alleles();
      test_bubble_table();
    end
    if (SELECT == CASE_ALL || SELECT == CASE_SWAP) test_swap_invalidate();
    if (SELECT == CASE_ALL) test_small_tiles();
    if (SELECT == CASE_ALL || SELECT == CASE_LIMITS) begin
      test_chain_intake();
      if (!overflow_seen) begin
        $display("FAIL: no search was in work to raise the filter's overflow in");
        errors++;
      end
    end
    if (SELECT == CASE_ALL || SELECT == CASE_LIMITS) begin
      test_heap_overflow();
      test_region_full();
      test_settle_limit();
      test_node_store_full();
    end
    if (SELECT == CASE_ALL || SELECT == CASE_RANDOM) test_random(RANDOM_TILES);
    if (SELECT == CASE_RATES) test_rates();
    if (SELECT == CASE_ALL) test_reset();

    errors += scoreboard.errors;
    $display("gpf: %0d tiles, %0d pairs, %0d paths checked, %0d bubble pairs, %0d truncated pairs",
             tiles, scoreboard.pairs_checked, scoreboard.paths_checked, scoreboard.bubble_pairs,
             scoreboard.truncated_pairs);
    $display(
        "gpf: %0d searches confirmed by enumeration, %0d too large to enumerate, heap peak %0d",
        enum_checked, enum_skipped, heap_peak);
    $display("gpf: %0d inserts dropped at a full heap, %0d searches ended by a full node store",
             heap_drops, store_full);
    if ((SELECT == CASE_ALL || SELECT == CASE_LIMITS) && (heap_drops == 0 || store_full == 0)) begin
      $display("FAIL: the heap overflow or the node store limit was never reached");
      errors++;
    end
    if ((SELECT == CASE_ALL || SELECT == CASE_RANDOM) && enum_checked < MIN_ENUM_CHECKS) begin
      $display("FAIL: only %0d searches were confirmed by enumeration", enum_checked);
      errors++;
    end
    if (SELECT == CASE_ALL && (scoreboard.bubble_pairs < 3 || scoreboard.search_paths < 20)) begin
      $display("FAIL: the run did not reach enough bubble and search cases");
      errors++;
    end
    if (SELECT == CASE_BUBBLE && scoreboard.bubble_pairs != 9) begin
      $display("FAIL: %0d bubble pairs, expected 9", scoreboard.bubble_pairs);
      errors++;
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end
endmodule
