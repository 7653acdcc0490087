// ==========================================================================
// KNOBS
// ==========================================================================

// Shape of one generated bin. Drawn once per bin, so randomize() stays rare.
class hsl_tb_bin_knobs;
  rand int bubbles;
  rand int snp_weight;
  rand int indel_weight;
  rand int empty_weight;
  rand int nested_weight;
  rand int allele_weight;
  rand int listed_percent;

  constraint c_shape {
    bubbles inside {[1 : 12]};
    snp_weight inside {[0 : 4]};
    indel_weight inside {[0 : 4]};
    empty_weight inside {[0 : 4]};
    nested_weight inside {[0 : 3]};
    allele_weight inside {[0 : 4]};
    snp_weight + indel_weight + empty_weight + nested_weight + allele_weight > 0;
    listed_percent inside {[0 : 100]};
  }
endclass

// Penalties and search settings of one job.
class hsl_tb_job_knobs;
  rand int gamma;
  rand int x;
  rand int o1;
  rand int e1;
  rand int o2;
  rand int e2;
  rand int k;
  rand int kgc;
  rand int factor;
  rand int slack;

  constraint c_values {
    gamma inside {[32'h0080 : 32'h0800]};
    x inside {[2 : 8]};
    o1 inside {[2 : 10]};
    e1 inside {[1 : 4]};
    o2 inside {[12 : 30]};
    e2 inside {[1 : 2]};
    e2 <= e1;
    k inside {[1 : 4]};
    kgc inside {[1 : 8]};
    factor inside {[32'h18 : 32'h30]};
    slack inside {[4 : 64]};
  }

  function void apply(hsl_job_params params);
    params.gamma = gamma;
    params.x = x;
    params.o1 = o1;
    params.e1 = e1;
    params.o2 = o2;
    params.e2 = e2;
    params.k = k;
    params.kgc = kgc;
    params.factor = factor;
    params.slack = slack;
  endfunction
endclass

// Shape of a bubble-dense bin. A unit is a listed bubble or a sequential vertex.
class hsl_tb_dense_knobs;
  int units = 40;
  int bubble_percent = 90;
  int sequential_min = 20;
  int sequential_max = 80;
  int allele_min = 50;
  int allele_max = 160;
  int max_allele_vertices = 2;
  int max_alleles = 4;
  int snp_percent = 20;
  int nested_per_alleles = 7;  // one allele in this many holds a nested bubble
  int empty_percent = 25;  // zero-length allele beside two or more drawn alleles
endclass

// ==========================================================================
// PANGENOME BINS
// ==========================================================================

// Builds a backbone with bubbles. Vertex IDs are given in topological order.
class hsl_tb_graph_gen;
  localparam int SEQUENTIAL_MEAN = 50;
  localparam int BUBBLE_MEAN = 108;
  localparam int MAX_LENGTH = 1024;

  hsl_tb_random random;
  int rows;
  hsl_bin_graph graph;
  int snps;
  int indels;
  int empties;
  int nested;
  int multi;

  function new(hsl_tb_random random, int rows);
    this.random = random;
    this.rows   = rows;
  endfunction

  function int random_vertex(int length);
    byte unsigned bases[$];
    for (int n = 0; n < length; n++) bases.push_back(random.base());
    return graph.add_vertex(bases);
  endfunction

  // Copy of a vertex with a few substitutions, so that reads fit both alleles.
  function int variant_vertex(int source);
    byte unsigned bases[$] = graph.vertices[source].bases;
    int changes = 1 + bases.size() / 40;
    for (int n = 0; n < changes; n++) begin
      int position = random.below(bases.size());
      bases[position] = byte'((bases[position] + 1 + random.below(3)) % 4);
    end
    return graph.add_vertex(bases);
  endfunction

  static function hsl_vertex_list list_of(int count, int first = 0, int second = 0, int third = 0);
    hsl_vertex_list list = new();
    if (count > 0) list.vertices.push_back(first);
    if (count > 1) list.vertices.push_back(second);
    if (count > 2) list.vertices.push_back(third);
    return list;
  endfunction

  function int backbone_vertex();
    return random_vertex(random.around(SEQUENTIAL_MEAN, MAX_LENGTH));
  endfunction

  function void maybe_list(int entry, int exit_vertex, hsl_vertex_list paths[$],
                           int listed_percent);
    hsl_bubble bubble;
    if (!random.chance(listed_percent)) return;
    bubble = graph.add_bubble(entry, exit_vertex, random.below(rows));
    foreach (paths[p]) bubble.add_path(paths[p].vertices);
  endfunction

  function hsl_bin_graph build(hsl_tb_bin_knobs knobs);
    int entry;
    int total;
    graph = new();
    entry = backbone_vertex();
    total = knobs.snp_weight + knobs.indel_weight + knobs.empty_weight + knobs.nested_weight
        + knobs.allele_weight;
    for (int b = 0; b < knobs.bubbles; b++) begin
      int pick = random.below(total);
      hsl_vertex_list paths[$];
      int exit_vertex;
      if ((pick -= knobs.snp_weight) < 0) begin
        // SNP: two single-base alleles
        int first = random_vertex(1);
        int second = graph.add_vertex('{byte'((graph.vertices[first].bases[0] + 1) % 4)});
        exit_vertex = backbone_vertex();
        graph.add_edge(entry, first);
        graph.add_edge(entry, second);
        graph.add_edge(first, exit_vertex);
        graph.add_edge(second, exit_vertex);
        paths = '{list_of(1, first), list_of(1, second)};
        snps++;
      end else if ((pick -= knobs.indel_weight) < 0) begin
        // indel: short and long allele
        int short_allele = random_vertex(random.range(1, 4));
        int long_allele = random_vertex(random.range(6, 30));
        exit_vertex = backbone_vertex();
        graph.add_edge(entry, short_allele);
        graph.add_edge(entry, long_allele);
        graph.add_edge(short_allele, exit_vertex);
        graph.add_edge(long_allele, exit_vertex);
        paths = '{list_of(1, short_allele), list_of(1, long_allele)};
        indels++;
      end else if ((pick -= knobs.empty_weight) < 0) begin
        // zero-length allele beside an insertion
        int inserted = random_vertex(random.range(1, 20));
        exit_vertex = backbone_vertex();
        graph.add_edge(entry, inserted);
        graph.add_edge(entry, exit_vertex);
        graph.add_edge(inserted, exit_vertex);
        paths = '{list_of(1, inserted), list_of(0)};
        empties++;
      end else if ((pick -= knobs.nested_weight) < 0) begin
        // SNP bubble inside one allele of a larger bubble
        int head = random_vertex(random.around(SEQUENTIAL_MEAN, MAX_LENGTH));
        int inner_first = random_vertex(1);
        int inner_second = graph.add_vertex(
            '{byte'((graph.vertices[inner_first].bases[0] + 2) % 4)}
        );
        int tail = random_vertex(random.around(SEQUENTIAL_MEAN, MAX_LENGTH));
        int other = random_vertex(random.around(BUBBLE_MEAN, MAX_LENGTH));
        exit_vertex = backbone_vertex();
        graph.add_edge(entry, head);
        graph.add_edge(entry, other);
        graph.add_edge(head, inner_first);
        graph.add_edge(head, inner_second);
        graph.add_edge(inner_first, tail);
        graph.add_edge(inner_second, tail);
        graph.add_edge(tail, exit_vertex);
        graph.add_edge(other, exit_vertex);
        paths = '{list_of(1, inner_first), list_of(1, inner_second)};
        maybe_list(head, tail, paths, knobs.listed_percent);
        paths = '{
            list_of(3, head, inner_first, tail),
            list_of(3, head, inner_second, tail),
            list_of(1, other)
        };
        nested++;
      end else begin
        // two to four long alleles of one ancestral sequence
        int count = random.range(2, 4);
        int first = random_vertex(random.around(BUBBLE_MEAN, MAX_LENGTH));
        paths.push_back(list_of(1, first));
        for (int n = 1; n < count; n++) paths.push_back(list_of(1, variant_vertex(first)));
        exit_vertex = backbone_vertex();
        foreach (paths[p]) begin
          graph.add_edge(entry, paths[p].vertices[0]);
          graph.add_edge(paths[p].vertices[0], exit_vertex);
        end
        multi++;
      end
      maybe_list(entry, exit_vertex, paths, knobs.listed_percent);
      entry = exit_vertex;
    end
    return graph;
  endfunction

  // Copy of a vertex with one substitution, one base removed or one base inserted.
  function int near_allele(int source);
    byte unsigned bases[$] = graph.vertices[source].bases;
    int change = random.below(3);
    if (change == 0) return variant_vertex(source);
    if (change == 1 && bases.size() > 1) bases.delete(random.below(bases.size()));
    else bases.insert(random.below(bases.size() + 1), random.base());
    return graph.add_vertex(bases);
  endfunction

  // Listed bubbles of two to four short alleles between short backbone vertices. Every allele
  // has at most allele_max bases, so reads seeded with longer k-mers carry no anchor on it and
  // every bubble becomes one pair with one short edit-distance item per path.
  function hsl_bin_graph build_short(int bubbles, int backbone_min, int backbone_max,
                                     int allele_min, int allele_max);
    int entry;
    graph = new();
    entry = random_vertex(random.range(backbone_min, backbone_max));
    for (int b = 0; b < bubbles; b++) begin
      hsl_vertex_list paths[$];
      int count = random.range(2, 4);
      int first = random_vertex(random.range(allele_min, allele_max - 1));
      int exit_vertex = random_vertex(random.range(backbone_min, backbone_max));
      bit empty_taken = 0;
      paths.push_back(list_of(1, first));
      for (int n = 1; n < count; n++) begin
        if (!empty_taken && graph.length(first) == 1 && random.chance(30)) begin
          paths.push_back(list_of(0));
          empty_taken = 1;
        end else begin
          paths.push_back(list_of(1, near_allele(first)));
        end
      end

      // edges
      foreach (paths[p]) begin
        if (paths[p].vertices.size() == 0) begin
          graph.add_edge(entry, exit_vertex);
        end else begin
          graph.add_edge(entry, paths[p].vertices[0]);
          graph.add_edge(paths[p].vertices[0], exit_vertex);
        end
      end
      maybe_list(entry, exit_vertex, paths, 100);
      multi++;
      entry = exit_vertex;
    end
    return graph;
  endfunction

  static function void edge_once(hsl_bin_graph graph, int from_vertex, int to_vertex);
    foreach (graph.vertices[from_vertex].edges[n])
    if (graph.vertices[from_vertex].edges[n] == to_vertex) return;
    graph.add_edge(from_vertex, to_vertex);
  endfunction

  // An allele of one or more vertices of allele_min to allele_max bases in a line. One allele
  // in nested_per_alleles is two vertices around a listed bubble of two one-base alleles, and
  // gives the outer bubble both of its paths.
  function void dense_allele(hsl_tb_dense_knobs knobs, ref hsl_vertex_list paths[$]);
    if (random.below(knobs.nested_per_alleles) == 0) begin
      int head = random_vertex(random.range(knobs.allele_min, knobs.allele_max));
      int inner_first = random_vertex(1);
      int inner_second = graph.add_vertex(
          '{byte'((graph.vertices[inner_first].bases[0] + 1 + random.below(3)) % 4)}
      );
      int tail = random_vertex(random.range(knobs.allele_min, knobs.allele_max));
      hsl_vertex_list inner[$] = '{list_of(1, inner_first), list_of(1, inner_second)};
      graph.add_edge(head, inner_first);
      graph.add_edge(head, inner_second);
      graph.add_edge(inner_first, tail);
      graph.add_edge(inner_second, tail);
      maybe_list(head, tail, inner, 100);
      paths.push_back(list_of(3, head, inner_first, tail));
      paths.push_back(list_of(3, head, inner_second, tail));
      nested++;
    end else begin
      hsl_vertex_list path = new();
      int count = random.range(1, knobs.max_allele_vertices);
      for (int n = 0; n < count; n++) begin
        path.vertices.push_back(random_vertex(random.range(knobs.allele_min, knobs.allele_max)));
        if (n > 0) graph.add_edge(path.vertices[n-1], path.vertices[n]);
      end
      paths.push_back(path);
    end
  endfunction

  // Listed bubbles between sequential vertices, with a sequential vertex in place of a bubble
  // now and then. Allele bases are drawn afresh, so the alleles of a bubble are unrelated. A
  // bubble of one drawn allele also gets a zero-length allele, so every listed bubble has two
  // paths or more.
  function hsl_bin_graph build_dense(hsl_tb_dense_knobs knobs);
    int entry;
    graph = new();
    entry = random_vertex(random.range(knobs.sequential_min, knobs.sequential_max));
    for (int u = 0; u < knobs.units; u++) begin
      hsl_vertex_list paths[$];
      int exit_vertex;
      if (!random.chance(knobs.bubble_percent)) begin
        exit_vertex = random_vertex(random.range(knobs.sequential_min, knobs.sequential_max));
        graph.add_edge(entry, exit_vertex);
        entry = exit_vertex;
        continue;
      end

      if (random.chance(knobs.snp_percent)) begin
        // SNP: two to four alleles of distinct single bases
        byte unsigned bases[4] = '{0, 1, 2, 3};
        int count = random.range(2, (knobs.max_alleles < 4) ? knobs.max_alleles : 4);
        for (int n = 0; n < count; n++) begin
          int pick = n + random.below(4 - n);
          byte unsigned keep = bases[n];
          bases[n] = bases[pick];
          bases[pick] = keep;
          paths.push_back(list_of(1, graph.add_vertex('{bases[n]})));
        end
        snps++;
      end else begin
        int count = random.range(1, knobs.max_alleles);
        bit empty = (count == 1) || random.chance(knobs.empty_percent);
        for (int n = 0; n < count; n++) dense_allele(knobs, paths);
        if (empty) begin
          paths.push_back(list_of(0));
          empties++;
        end
        multi++;
      end

      // edges, once for the two paths of a nested allele
      exit_vertex = random_vertex(random.range(knobs.sequential_min, knobs.sequential_max));
      foreach (paths[p]) begin
        int path_vertices[$] = paths[p].vertices;
        if (path_vertices.size() == 0) begin
          edge_once(graph, entry, exit_vertex);
        end else begin
          edge_once(graph, entry, path_vertices[0]);
          edge_once(graph, path_vertices[path_vertices.size()-1], exit_vertex);
        end
      end
      maybe_list(entry, exit_vertex, paths, 100);
      entry = exit_vertex;
    end
    return graph;
  endfunction

endclass

// ==========================================================================
// READS AND SEEDS
// ==========================================================================

// A read sampled along one haplotype, with its true path kept for reports.
class hsl_tb_read;
  hsl_tile tile;
  int haplotype[$];
  int true_anchors;
  int spurious_anchors;
endclass

class hsl_tb_read_gen;
  hsl_tb_random random;
  int substitution_per_mille = 10;
  int insertion_per_mille = 3;
  int deletion_per_mille = 3;
  int kmer = 17;
  int kmer_max = 0;  // anchor length drawn from kmer to kmer_max when larger than kmer
  int stride = 0;  // bases between anchors of a clean run, kmer when 0
  int stride_max = 0;  // spacing drawn from stride to stride_max when larger than stride
  int spurious = 2;
  int spurious_percent = 0;  // spurious anchors per hundred true ones when nonzero

  function new(hsl_tb_random random);
    this.random = random;
  endfunction

  // Sorts anchors by vertex, r_end and q_end and drops duplicates.
  static function void sort_anchors(hsl_anchor anchors[$], ref hsl_anchor sorted[$]);
    longint unsigned keys[$];
    int span[longint unsigned];
    sorted.delete();
    foreach (anchors[n]) begin
      longint unsigned key = {
        anchors[n].vertex[15:0], anchors[n].r_end[15:0], anchors[n].q_end[31:0]
      };
      if (span.exists(key)) continue;
      span[key] = anchors[n].span;
      keys.push_back(key);
    end
    keys.sort();
    foreach (keys[n]) begin
      hsl_anchor anchor = new(
          int'(keys[n][63:48]), int'(keys[n][47:32]), longint'(keys[n][31:0]), span[keys[n]]
      );
      sorted.push_back(anchor);
    end
  endfunction

  function int anchor_length();
    return (kmer_max > kmer) ? random.range(kmer, kmer_max) : kmer;
  endfunction

  // Random walk from vertex 0 to a sink.
  function void haplotype(hsl_bin_graph graph, ref int walk[$]);
    int vertex = 0;
    walk.delete();
    walk.push_back(vertex);
    while (graph.vertices[vertex].edges.size() > 0) begin
      vertex = graph.vertices[vertex].edges[random.below(graph.vertices[vertex].edges.size())];
      walk.push_back(vertex);
    end
  endfunction

  function hsl_tb_read sample (hsl_bin_graph graph, int read_length, int read_id);
    hsl_tb_read read = new();
    byte unsigned bases[$];
    int origin_vertex[$];
    int origin_offset[$];
    int query_vertex[$];
    int query_offset[$];
    int start;
    int stop;
    int spurious_count = spurious;
    hsl_anchor anchors[$];

    // haplotype sequence with the origin of every base
    haplotype(graph, read.haplotype);
    foreach (read.haplotype[n]) begin
      int vertex = read.haplotype[n];
      foreach (graph.vertices[vertex].bases[m]) begin
        bases.push_back(graph.vertices[vertex].bases[m]);
        origin_vertex.push_back(vertex);
        origin_offset.push_back(m);
      end
    end
    if (read_length > bases.size()) read_length = bases.size();
    start = random.below(bases.size() - read_length + 1);
    stop = start + read_length;

    // sequencing errors; an error base has no origin
    read.tile = new();
    read.tile.read_id = read_id;
    for (int p = start; p < stop; p++) begin
      int draw = random.below(1000);
      if (draw < substitution_per_mille) begin
        read.tile.query.push_back(byte'((bases[p] + 1 + random.below(3)) % 4));
        query_vertex.push_back(-1);
        query_offset.push_back(0);
      end else if (draw < substitution_per_mille + insertion_per_mille) begin
        read.tile.query.push_back(random.base());
        query_vertex.push_back(-1);
        query_offset.push_back(0);
        read.tile.query.push_back(bases[p]);
        query_vertex.push_back(origin_vertex[p]);
        query_offset.push_back(origin_offset[p]);
      end else if (draw >= substitution_per_mille + insertion_per_mille + deletion_per_mille) begin
        read.tile.query.push_back(bases[p]);
        query_vertex.push_back(origin_vertex[p]);
        query_offset.push_back(origin_offset[p]);
      end
    end
    if (read.tile.query.size() == 0) begin
      read.tile.query.push_back(bases[start]);
      query_vertex.push_back(origin_vertex[start]);
      query_offset.push_back(origin_offset[start]);
    end

    // exact matches along the true path, spaced along every clean run
    for (int q = 0; q < read.tile.query.size();) begin
      int run = 0;
      int a = 0;
      int last_end = 0;
      while (q + run < read.tile.query.size() && query_vertex[q+run] >= 0
             && query_vertex[q+run] == query_vertex[q]
             && query_offset[q+run] == query_offset[q] + run)
      run++;
      if (run == 0) begin
        q++;
        continue;
      end
      forever begin
        int span = anchor_length();
        hsl_anchor anchor;
        // a drawn length can end where the anchor before ends, and the tile keeps one of the two
        if (a + span <= last_end) span = last_end - a + 1;
        if (a + span > run) break;
        last_end = a + span;
        anchor = new(query_vertex[q], query_offset[q] + a + span, q + a + span, span);
        anchors.push_back(anchor);
        if (stride_max > stride) a += random.range((stride > 0) ? stride : 1, stride_max);
        else a += (stride > 0) ? stride : kmer;
      end
      q += run;
    end
    read.true_anchors = anchors.size();
    if (spurious_percent > 0) begin
      spurious_count = (read.true_anchors * spurious_percent + 50) / 100;
      if (spurious_count < 1) spurious_count = 1;
    end

    // spurious hits anywhere in the bin
    for (int n = 0; n < spurious_count || anchors.size() == 0; n++) begin
      int vertex = random.below(graph.vertices.size());
      int span = anchor_length();
      hsl_anchor anchor;
      if (span > graph.length(vertex)) span = graph.length(vertex);
      if (span > read.tile.query.size()) span = read.tile.query.size();
      anchor = new(
          vertex,
          random.range(
              span, graph.length(vertex)
          ),
          random.range(
              span, read.tile.query.size()
          ),
          span
      );
      anchors.push_back(anchor);
      read.spurious_anchors++;
    end

    sort_anchors(anchors, read.tile.anchors);
    return read;
  endfunction
endclass

// ==========================================================================
// SMALL SEARCH TILES
// ==========================================================================

// Hubs of random bases joined by small DAGs of poly-A vertices. The read carries a
// poly-A gap between hubs, so the edit distance of a path is the difference between its
// length and the gap, and paths of one length tie until distance and rank decide.
class hsl_tb_hub_gen;
  hsl_tb_random random;
  int hubs[$];
  int gaps[$];  // poly-A bases of the read between hub n and hub n+1

  function new(hsl_tb_random random);
    this.random = random;
  endfunction

  function int poly_a(hsl_bin_graph graph, int length);
    byte unsigned bases[$];
    repeat (length) bases.push_back(0);
    return graph.add_vertex(bases);
  endfunction

  function int hub(hsl_bin_graph graph);
    byte unsigned bases[$];
    repeat (random.range(40, 60)) bases.push_back(random.base());
    return graph.add_vertex(bases);
  endfunction

  // Every interior vertex has an edge in from the hub or an earlier interior vertex and
  // an edge out to a later one or the next hub. Edge order is shuffled per vertex.
  function hsl_bin_graph build(int hub_count, int max_interior, int max_length);
    hsl_bin_graph graph = new();
    hubs.delete();
    hubs.push_back(hub(graph));
    for (int h = 1; h < hub_count; h++) begin
      int first = graph.vertices.size();
      int count = random.range(1, max_interior);
      int next_hub;
      for (int n = 0; n < count; n++) void'(poly_a(graph, random.range(1, max_length)));
      next_hub = hub(graph);
      hubs.push_back(next_hub);
      for (int n = 0; n < count; n++) begin
        int vertex = first + n;
        if (n == 0 || random.chance(50)) hsl_tb_graph_gen::edge_once(graph, hubs[h-1], vertex);
        else hsl_tb_graph_gen::edge_once(graph, first + random.below(n), vertex);
        for (int m = n + 1; m < count; m++)
        if (random.chance(40)) hsl_tb_graph_gen::edge_once(graph, vertex, first + m);
        if (n + 1 == count || random.chance(50))
          hsl_tb_graph_gen::edge_once(graph, vertex, next_hub);
        else
          hsl_tb_graph_gen::edge_once(graph, vertex, vertex + 1 + random.below(count - n - 1));
      end
      if (random.chance(30)) hsl_tb_graph_gen::edge_once(graph, hubs[h-1], next_hub);
    end
    foreach (graph.vertices[v]) begin
      int edges[$] = graph.vertices[v].edges;
      for (int n = edges.size() - 1; n > 0; n--) begin
        int m = random.below(n + 1);
        int keep = edges[n];
        edges[n] = edges[m];
        edges[m] = keep;
      end
      graph.vertices[v].edges = edges;
    end
    return graph;
  endfunction

  // Hubs in order with a poly-A gap of 0 to max_gap bases between them. Each hub has
  // one anchor over bases [1, len-1), so a gap also holds a hub's last and first base.
  function hsl_tile read(hsl_bin_graph graph, int max_gap);
    hsl_tile tile = new();
    gaps.delete();
    foreach (hubs[h]) begin
      int vertex = hubs[h];
      if (h > 0) begin
        gaps.push_back(random.range(0, max_gap));
        repeat (gaps[h-1]) tile.query.push_back(0);
      end
      foreach (graph.vertices[vertex].bases[n])
      tile.query.push_back(graph.vertices[vertex].bases[n]);
      tile.add_anchor(vertex, graph.length(vertex) - 1, tile.query.size() - 1, graph.length(vertex
                      ) - 2);
    end
    return tile;
  endfunction
endclass

// ==========================================================================
// REPEATS
// ==========================================================================

// Tandem repeats and the anchors a seeder finds in them: every exact k-mer match of a
// query k-mer on the vertex the read came from, not just the true one.
class hsl_tb_repeat_gen;
  hsl_tb_random random;

  function new(hsl_tb_random random);
    this.random = random;
  endfunction

  function void unit_bases(int length, ref byte unsigned bases[$]);
    bases.delete();
    repeat (length) bases.push_back(random.base());
  endfunction

  function int repeat_vertex(hsl_bin_graph graph, byte unsigned unit[$], int copies);
    byte unsigned bases[$];
    repeat (copies) foreach (unit[n]) bases.push_back(unit[n]);
    return graph.add_vertex(bases);
  endfunction

  // A line of vertices where every other one is a tandem repeat, with SNP bubbles.
  function hsl_bin_graph build(int segments);
    hsl_bin_graph graph = new();
    int last = -1;
    for (int n = 0; n < segments; n++) begin
      byte unsigned unit[$];
      int vertex;
      if (n % 2 == 1) begin
        int unit_length = random.range(2, 40);
        unit_bases(unit_length, unit);
        vertex = repeat_vertex(graph, unit, random.range(4, 1000 / unit_length));
      end else begin
        unit_bases(random.range(30, 90), unit);
        vertex = graph.add_vertex(unit);
      end
      if (last >= 0) graph.add_edge(last, vertex);
      if (n % 4 == 2) begin
        int first = graph.add_vertex('{0});
        int second = graph.add_vertex('{2});
        int after;
        unit_bases(random.range(30, 60), unit);
        after = graph.add_vertex(unit);
        graph.add_edge(vertex, first);
        graph.add_edge(vertex, second);
        graph.add_edge(first, after);
        graph.add_edge(second, after);
        vertex = after;
      end
      last = vertex;
    end
    return graph;
  endfunction

  // Adds, for every anchor, the other exact match_ends of its k-mer on its vertex, up to
  // the tile limit, and sorts the anchors again.
  function void add_repeat_hits(hsl_bin_graph graph, hsl_tile tile, int kmer, int limit);
    hsl_anchor found[$];
    int positions[longint][$];  // vertex and k-mer to the r_end of every match
    bit indexed[int];
    foreach (tile.anchors[n]) begin
      hsl_anchor anchor = tile.anchors[n];
      longint key = longint'(anchor.vertex) << 40;
      if (!indexed.exists(anchor.vertex)) begin
        byte unsigned bases[$] = graph.vertices[anchor.vertex].bases;
        indexed[anchor.vertex] = 1;
        for (int p = 0; p + kmer <= bases.size(); p++) begin
          longint value = longint'(anchor.vertex) << 40;
          for (int m = 0; m < kmer; m++) value = value | (longint'(bases[p+m]) << (2 * m));
          positions[value].push_back(p + kmer);
        end
      end
      found.push_back(anchor);
      if (anchor.span != kmer) continue;
      for (int m = 0; m < kmer; m++)
      key = key | (longint'(tile.query[anchor.q_end-kmer+m]) << (2 * m));
      if (!positions.exists(key)) continue;
      begin
        int match_ends[$] = positions[key];
        foreach (match_ends[p]) begin
          hsl_anchor hit;
          if (match_ends[p] == anchor.r_end) continue;
          hit = new(anchor.vertex, match_ends[p], anchor.q_end, kmer);
          found.push_back(hit);
        end
      end
    end
    while (found.size() > limit) found.delete(random.below(found.size()));
    hsl_tb_read_gen::sort_anchors(found, tile.anchors);
  endfunction
endclass
