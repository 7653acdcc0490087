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
  int spurious = 2;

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

    // exact k-mer matches along the true path, one per k bases of a clean run
    for (int q = 0; q < read.tile.query.size();) begin
      int run = 0;
      while (q + run < read.tile.query.size() && query_vertex[q+run] >= 0
             && query_vertex[q+run] == query_vertex[q]
             && query_offset[q+run] == query_offset[q] + run)
      run++;
      if (run == 0) begin
        q++;
        continue;
      end
      for (int a = 0; a + kmer <= run; a += kmer) begin
        hsl_anchor anchor = new(query_vertex[q], query_offset[q] + a + kmer, q + a + kmer, kmer);
        anchors.push_back(anchor);
      end
      q += run;
    end
    read.true_anchors = anchors.size();

    // spurious hits anywhere in the bin
    for (int n = 0; n < spurious || anchors.size() == 0; n++) begin
      int vertex = random.below(graph.vertices.size());
      int span = (graph.length(vertex) < kmer) ? graph.length(vertex) : kmer;
      hsl_anchor anchor;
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
