// ==========================================================================
// MEMORY IMAGES
// ==========================================================================

// Little-endian packing of the interface formats into byte queues.
class hsl_tb_image;
  static function void put(ref byte unsigned bytes[$], input longint offset,
                           input longint unsigned value, input int count);
    while (bytes.size() < offset + count) bytes.push_back(8'h00);
    for (int n = 0; n < count; n++) bytes[offset+n] = byte'(value >> (8 * n));
  endfunction

  static function void pad(ref byte unsigned bytes[$]);
    while (bytes.size() % 32 != 0) bytes.push_back(8'h00);
  endfunction

  // 2 bits per base, base n in bits 2(n mod 128)+1 : 2(n mod 128) of word n/128.
  static function void pack_bases(byte unsigned bases[$], ref byte unsigned bytes[$]);
    bytes.delete();
    for (int n = 0; n < (bases.size() + 3) / 4; n++) bytes.push_back(8'h00);
    foreach (bases[n]) bytes[n/4] |= byte'(bases[n] << (2 * (n % 4)));
    pad(bytes);
  endfunction

  // Bubble table words: the one or two bubbles of each entry vertex share a word, and a
  // lone bubble gets a padding entry (index -1) beside it.
  static function void bubble_words(hsl_bin_graph graph, ref int entries[$], ref int word_of[int]);
    entries.delete();
    word_of.delete();
    foreach (graph.bubbles[b]) begin
      int entry_vertex = graph.bubbles[b].entry_vertex;
      if (word_of.exists(entry_vertex)) begin
        int slot = 2 * word_of[entry_vertex] + 1;
        if (entries[slot] >= 0)
          $fatal(1, "more than two bubbles start at vertex %0d", entry_vertex);
        entries[slot] = b;
      end else begin
        word_of[entry_vertex] = entries.size() / 2;
        entries.push_back(b);
        entries.push_back(-1);
      end
    end
  endfunction

  static function void encode_bin(hsl_bin_graph graph, ref byte unsigned bytes[$]);
    longint vertex_offset = 64;
    longint edge_offset;
    longint bubble_offset;
    longint index_offset;
    longint path_offset;
    longint sequence_offset;
    int edges = 0;
    int bases = 0;
    longint path_bytes = 0;
    byte unsigned area[$];
    int entries[$];
    int word_of[int];
    bytes.delete();

    bubble_words(graph, entries, word_of);
    foreach (graph.vertices[v]) edges += graph.vertices[v].edges.size();
    edge_offset   = vertex_offset + hsl_bin_graph::pad32(8 * graph.vertices.size());
    bubble_offset = edge_offset + hsl_bin_graph::pad32(4 * edges);
    index_offset  = bubble_offset + hsl_bin_graph::pad32(16 * entries.size());
    path_offset   = index_offset + hsl_bin_graph::pad32(2 * graph.vertices.size());

    // bubble table and paths, a padding entry left at zero
    foreach (entries[e]) begin
      hsl_bubble bubble;
      put(bytes, bubble_offset + 16 * e + 15, 0, 1);
      if (entries[e] < 0) continue;
      bubble = graph.bubbles[entries[e]];
      put(bytes, bubble_offset + 16 * e, bubble.entry_vertex, 2);
      put(bytes, bubble_offset + 16 * e + 2, bubble.exit_vertex, 2);
      put(bytes, bubble_offset + 16 * e + 4, bubble.paths.size(), 1);
      put(bytes, bubble_offset + 16 * e + 5, bubble.first_row, 1);
      put(bytes, bubble_offset + 16 * e + 8, path_bytes, 4);
      foreach (bubble.paths[p]) begin
        int count = bubble.paths[p].vertices.size();
        put(area, path_bytes, count, 4);
        foreach (bubble.paths[p].vertices[n])
        put(area, path_bytes + 4 + 2 * n, bubble.paths[p].vertices[n], 2);
        path_bytes += 4 + 4 * ((count + 1) / 2);
        // pad an odd vertex count only, or the last ID's high byte is cleared
        if (count % 2 == 1) put(area, path_bytes - 1, 0, 1);
      end
    end
    sequence_offset = path_offset + hsl_bin_graph::pad32(path_bytes);

    // header
    put(bytes, 0, 32'h424C_5348, 4);
    put(bytes, 4, graph.vertices.size(), 2);
    put(bytes, 6, entries.size(), 2);
    put(bytes, 8, edges, 4);
    put(bytes, 12, vertex_offset, 4);
    put(bytes, 16, edge_offset, 4);
    put(bytes, 20, bubble_offset, 4);
    put(bytes, 24, path_offset, 4);
    put(bytes, 28, sequence_offset, 4);
    put(bytes, 32, index_offset, 4);
    put(bytes, 63, 0, 1);

    // vertices, edges with the destination length, and the bubble index
    edges = 0;
    foreach (graph.vertices[v]) begin
      hsl_vertex vertex = graph.vertices[v];
      put(bytes, vertex_offset + 8 * v, bases, 3);
      put(bytes, vertex_offset + 8 * v + 3, vertex.edges.size(), 1);
      put(bytes, vertex_offset + 8 * v + 4, vertex.length(), 2);
      put(bytes, vertex_offset + 8 * v + 6, edges, 2);
      foreach (vertex.edges[e]) begin
        put(bytes, edge_offset + 4 * (edges + e), vertex.edges[e], 2);
        put(bytes, edge_offset + 4 * (edges + e) + 2, graph.length(vertex.edges[e]), 2);
      end
      edges += vertex.edges.size();
      bases += vertex.length();
      put(bytes, index_offset + 2 * v, word_of.exists(v) ? word_of[v] + 1 : 0, 2);
    end

    // path list and packed sequences
    foreach (area[n]) put(bytes, path_offset + n, area[n], 1);
    begin
      byte unsigned all_bases[$];
      byte unsigned packed_bytes[$];
      foreach (graph.vertices[v])
      foreach (graph.vertices[v].bases[n]) all_bases.push_back(graph.vertices[v].bases[n]);
      pack_bases(all_bases, packed_bytes);
      foreach (packed_bytes[n]) put(bytes, sequence_offset + n, packed_bytes[n], 1);
    end
    pad(bytes);
  endfunction

  static function void encode_anchors(hsl_tile tile, ref byte unsigned bytes[$]);
    bytes.delete();
    foreach (tile.anchors[n]) begin
      put(bytes, 16 * n, tile.anchors[n].vertex, 2);
      put(bytes, 16 * n + 2, tile.anchors[n].r_end, 2);
      put(bytes, 16 * n + 4, tile.anchors[n].q_end, 4);
      put(bytes, 16 * n + 8, tile.anchors[n].span, 1);
      put(bytes, 16 * n + 15, 0, 1);
    end
    pad(bytes);
  endfunction
endclass
