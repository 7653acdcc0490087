// ==========================================================================
// DIRECTED CASES
// ==========================================================================

// Bins and reads of the directed tests, with the path each read should map to.
class hsl_tb_case;
  hsl_bin_graph graph;
  hsl_tile tile;
  int expected_path[$];
endclass

class hsl_tb_cases;
  hsl_tb_random random;

  function new(hsl_tb_random random);
    this.random = random;
  endfunction

  int no_vertices[$];

  function void add_vertices(hsl_bin_graph graph, int lengths[$]);
    foreach (lengths[n]) begin
      byte unsigned bases[$];
      for (int m = 0; m < lengths[n]; m++) bases.push_back(random.base());
      void'(graph.add_vertex(bases));
    end
  endfunction

  function void add_edges(hsl_bin_graph graph, int pairs[$]);
    for (int n = 0; n + 1 < pairs.size(); n += 2) graph.add_edge(pairs[n], pairs[n+1]);
  endfunction

  // Query along the walk, with one anchor of up to max_span bases per stretch of
  // exact bases of at least min_span; substituted query positions get no anchor.
  function hsl_tile read_along(hsl_bin_graph graph, int walk[$], bit substituted[int], int min_span,
                               int max_span, bit anchored[int]);
    hsl_tile tile = new();
    foreach (walk[w]) begin
      int vertex = walk[w];
      int run = 0;
      for (int n = 0; n < graph.length(vertex); n++) begin
        byte unsigned base = graph.vertices[vertex].bases[n];
        bit changed = substituted.exists(tile.query.size());
        if (changed) base = byte'((base + 1) % 4);
        tile.query.push_back(base);
        run = changed ? 0 : run + 1;
        if (anchored.exists(
                vertex
            ) && run > 0 && (n + 1 == graph.length(
                vertex
            ) || run == max_span || substituted.exists(
                tile.query.size()
            ))) begin
          if (run >= min_span) tile.add_anchor(vertex, n + 1, tile.query.size(), run);
          run = 0;
        end
      end
    end
    return tile;
  endfunction

  // Keeps the longest anchor of each vertex, the later one on a tie.
  function void longest_per_vertex(hsl_tile tile);
    hsl_anchor kept[$];
    foreach (tile.anchors[n]) begin
      if (kept.size() > 0 && kept[$].vertex == tile.anchors[n].vertex) begin
        if (tile.anchors[n].span >= kept[$].span) kept[$] = tile.anchors[n];
      end else kept.push_back(tile.anchors[n]);
    end
    tile.anchors = kept;
  endfunction

  // Line of three vertices read end to end.
  function hsl_tb_case line();
    hsl_tb_case result = new();
    bit none[int];
    bit all[int];
    result.graph = new();
    add_vertices(result.graph, '{60, 45, 70});
    add_edges(result.graph, '{0, 1, 1, 2});
    for (int v = 0; v < 3; v++) all[v] = 1;
    result.tile = read_along(result.graph, '{0, 1, 2}, none, 8, 20, all);
    result.expected_path = '{0, 1, 2};
    return result;
  endfunction

  // One bin of the eight-unit partition, read along the second allele of each
  // bubble with one substitution in the first vertex.
  function hsl_tb_case partition(int bin);
    hsl_tb_case result = new();
    bit substituted[int];
    bit anchored[int];
    hsl_bubble bubble;
    int walk[$];
    result.graph = new();
    if (bin == 0) begin
      add_vertices(result.graph, '{5, 6, 8, 8, 8, 8});
      add_edges(result.graph, '{0, 1, 1, 2, 2, 3, 2, 4, 3, 5, 4, 5});
      bubble = result.graph.add_bubble(2, 5, 0);
      bubble.add_path('{3});
      bubble.add_path('{4});
      walk = '{0, 1, 2, 4, 5};
      substituted[1] = 1;
    end else begin
      add_vertices(result.graph, '{9, 10, 3, 3, 3, 3, 3, 1, 2, 1});
      add_edges(result.graph, '{0, 1, 1, 2, 2, 3, 2, 4, 3, 5, 4, 5, 5, 6, 6, 7, 7, 8, 7, 9, 8, 9});
      bubble = result.graph.add_bubble(2, 5, 0);
      bubble.add_path('{3});
      bubble.add_path('{4});
      bubble = result.graph.add_bubble(7, 9, 0);
      bubble.add_path('{8});
      bubble.add_path(no_vertices);
      walk = '{0, 1, 2, 4, 5, 6, 7, 9};
      substituted[2] = 1;
    end
    foreach (walk[w]) if (result.graph.length(walk[w]) >= 3) anchored[walk[w]] = 1;
    result.tile = read_along(result.graph, walk, substituted, 1, 255, anchored);
    longest_per_vertex(result.tile);
    foreach (walk[w]) if (anchored.exists(walk[w])) result.expected_path.push_back(walk[w]);
    return result;
  endfunction

  // The three-path bubble followed by a sequential region with two diamonds. The read
  // takes path follow (1 to 3) of the bubble, with a substitution every 5 bases inside it.
  function hsl_tb_case three_path(int follow = 3);
    int tail_walk[$] = '{9, 10, 11, 13, 15, 16};
    hsl_tb_case result = new();
    bit substituted[int];
    bit anchored[int];
    hsl_bubble bubble;
    int interior[$];
    int walk[$];
    int position = 0;
    if (follow == 1) interior = '{1, 2};
    else if (follow == 2) interior = '{3, 4, 5};
    else interior = '{6, 7, 8};
    walk.push_back(0);
    foreach (interior[n]) walk.push_back(interior[n]);
    foreach (tail_walk[n]) walk.push_back(tail_walk[n]);
    result.graph = new();
    add_vertices(result.graph, '{40, 25, 25, 20, 20, 20, 60, 60, 60, 40, 50, 1, 1, 50, 1, 1, 50});
    // keep the single-base alleles of each diamond apart
    result.graph.vertices[12].bases[0] = byte'((result.graph.vertices[11].bases[0] + 1) % 4);
    result.graph.vertices[15].bases[0] = byte'((result.graph.vertices[14].bases[0] + 2) % 4);
    add_edges(result.graph,
              '{
                  0,
                  1,
                  0,
                  3,
                  0,
                  6,
                  1,
                  2,
                  2,
                  9,
                  3,
                  4,
                  4,
                  5,
                  5,
                  9,
                  6,
                  7,
                  7,
                  8,
                  8,
                  9,
                  9,
                  10,
                  10,
                  11,
                  10,
                  12,
                  11,
                  13,
                  12,
                  13,
                  13,
                  14,
                  13,
                  15,
                  14,
                  16,
                  15,
                  16
              });
    bubble = result.graph.add_bubble(0, 9, 0);
    bubble.add_path('{1, 2});
    bubble.add_path('{3, 4, 5});
    bubble.add_path('{6, 7, 8});
    foreach (walk[w]) begin
      if (walk[w] inside {interior})
        for (int n = 2; n < result.graph.length(walk[w]); n += 5) substituted[position+n] = 1;
      position += result.graph.length(walk[w]);
    end
    foreach (walk[w])
    if (walk[w] == 0 || walk[w] == 9 || walk[w] == 10 || walk[w] == 13 || walk[w] == 16)
      anchored[walk[w]] = 1;
    result.tile = read_along(result.graph, walk, substituted, 10, 25, anchored);
    result.expected_path = walk;
    return result;
  endfunction

  // Entry, one listed allele per length (0 for a zero-length allele) and exit. The read
  // takes the allele at index carried. substituted_ends changes the last base of the
  // entry and the first of the exit, so that the bridge item has bases on both sides.
  function hsl_tb_case listed_bubble(int lengths[$], int carried, int first_row,
                                     bit substituted_ends = 0);
    hsl_tb_case result = new();
    bit substituted[int];
    bit anchored[int];
    hsl_bubble bubble;
    int exit_vertex = lengths.size() + 1;
    int walk[$];
    int allele = -1;
    result.graph = new();
    add_vertices(result.graph, '{60});
    foreach (lengths[n]) add_vertices(result.graph, '{(lengths[n] > 0) ? lengths[n] : 1});
    add_vertices(result.graph, '{60});
    bubble = result.graph.add_bubble(0, exit_vertex, first_row);
    foreach (lengths[n]) begin
      if (lengths[n] > 0) begin
        result.graph.add_edge(0, n + 1);
        result.graph.add_edge(n + 1, exit_vertex);
        bubble.add_path('{n + 1});
      end else begin
        result.graph.add_edge(0, exit_vertex);
        bubble.add_path(no_vertices);
      end
    end
    walk.push_back(0);
    if (lengths[carried] > 0) walk.push_back(carried + 1);
    walk.push_back(exit_vertex);
    if (substituted_ends) begin
      int position = 59;
      if (lengths[carried] > 0) position += lengths[carried];
      substituted[59] = 1;
      substituted[position+1] = 1;
    end
    anchored[0] = 1;
    anchored[exit_vertex] = 1;
    result.tile = read_along(result.graph, walk, substituted, 10, 30, anchored);
    result.expected_path = walk;
    return result;
  endfunction

  // Two hubs joined through x1 (1 base) and x2 (2 bases), each with an edge to every
  // one of fan poly-A vertices, which lead to the second hub. The search inserts x1's
  // fan, pops x2 before any fan vertex and fills the heap with x2's fan, so that later
  // inserts are dropped while entries stay to be popped. A third hub follows on a
  // plain edge. The read crosses the fan on the poly-A vertex of gap_length bases.
  function hsl_tb_case heap_fan(int fan, int gap_length);
    hsl_tb_case result = new();
    int hub_b = fan + 3;
    int hub_c = fan + 4;
    int walk[$];
    byte unsigned bases[$];
    result.graph = new();
    add_vertices(result.graph, '{50});
    bases = '{0};
    void'(result.graph.add_vertex(bases));
    bases = '{0, 0};
    void'(result.graph.add_vertex(bases));
    for (int n = 0; n < fan; n++) begin
      bases.delete();
      repeat (10 + n % 12) bases.push_back(0);
      void'(result.graph.add_vertex(bases));
    end
    add_vertices(result.graph, '{50, 50});
    result.graph.add_edge(0, 1);
    result.graph.add_edge(0, 2);
    for (int n = 0; n < fan; n++) result.graph.add_edge(1, 3 + n);
    for (int n = 0; n < fan; n++) result.graph.add_edge(2, 3 + n);
    for (int n = 0; n < fan; n++) result.graph.add_edge(3 + n, hub_b);
    result.graph.add_edge(hub_b, hub_c);
    for (int n = 0; n < fan; n++)
    if (result.graph.length(3 + n) == gap_length) begin
      walk = '{0, 1, 3 + n, hub_b, hub_c};
      break;
    end
    result.tile = hub_read(result.graph, walk, '{0, hub_b, hub_c});
    result.expected_path = walk;
    return result;
  endfunction

  // Read along the walk without errors and one anchor per hub over bases [1, len-1).
  function hsl_tile hub_read(hsl_bin_graph graph, int walk[$], int hubs[$]);
    hsl_tile tile = new();
    bit is_hub[int];
    foreach (hubs[n]) is_hub[hubs[n]] = 1;
    foreach (walk[w]) begin
      int vertex = walk[w];
      foreach (graph.vertices[vertex].bases[n])
      tile.query.push_back(graph.vertices[vertex].bases[n]);
      if (is_hub.exists(vertex))
        tile.add_anchor(vertex, graph.length(vertex) - 1, tile.query.size() - 1, graph.length(vertex
                        ) - 2);
    end
    return tile;
  endfunction
endclass
