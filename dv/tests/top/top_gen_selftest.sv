// Generators and image encoders against an independent decoder and the model.
module top_gen_selftest;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;

  hsl_tb_random random;

  function automatic longint field(byte unsigned bytes[$], longint offset, int count);
    longint value = 0;
    for (int n = count - 1; n >= 0; n--) value = (value << 8) | bytes[offset+n];
    return value;
  endfunction

  function automatic byte unsigned packed_base(byte unsigned bytes[$], longint area, longint n);
    byte unsigned word_byte = bytes[area+32*(n/128)+(2*(n%128))/8];
    return byte'((word_byte >> ((2 * (n % 128)) % 8)) & 3);
  endfunction

  // Reads the image back field by field and compares it with the graph.
  function automatic void check_image(hsl_bin_graph graph, string name);
    byte unsigned bytes[$];
    longint vertex_area;
    longint edge_area;
    longint bubble_area;
    longint path_area;
    longint base_area;
    longint index_area;
    int entries;
    int listed = 0;
    hsl_tb_image::encode_bin(graph, bytes);
    hsl_tb_log::equal(bytes.size(), graph.image_bytes(), {name, ": image size"});
    hsl_tb_log::equal(bytes.size() % 32, 0, {name, ": image padded"});
    hsl_tb_log::equal(field(bytes, 0, 4), 32'h424C_5348, {name, ": magic"});
    hsl_tb_log::equal(field(bytes, 4, 2), graph.vertices.size(), {name, ": vertex count"});
    entries     = int'(field(bytes, 6, 2));
    vertex_area = field(bytes, 12, 4);
    edge_area   = field(bytes, 16, 4);
    bubble_area = field(bytes, 20, 4);
    path_area   = field(bytes, 24, 4);
    base_area   = field(bytes, 28, 4);
    index_area  = field(bytes, 32, 4);
    for (int n = 36; n < 64; n++) hsl_tb_log::equal(bytes[n], 0, {name, ": reserved header byte"});
    hsl_tb_log::equal(entries % 2, 0, {name, ": bubble entries fill whole words"});
    hsl_tb_log::check(
        vertex_area % 32 == 0 && edge_area % 32 == 0 && bubble_area % 32 == 0
                      && path_area % 32 == 0 && base_area % 32 == 0 && index_area % 32 == 0
                      && vertex_area >= 64 && edge_area >= 64 && bubble_area >= 64
                      && path_area >= 64 && base_area >= 64 && index_area >= 64,
        {name, ": area alignment"});
    foreach (graph.vertices[v]) begin
      longint entry = vertex_area + 8 * v;
      longint first_base = field(bytes, entry, 3);
      int degree = int'(field(bytes, entry + 3, 1));
      int length = int'(field(bytes, entry + 4, 2));
      longint first_edge = field(bytes, entry + 6, 2);
      int index = int'(field(bytes, index_area + 2 * v, 2));
      hsl_tb_log::equal(length, graph.length(v), $sformatf("%s: vertex %0d length", name, v));
      hsl_tb_log::check(length >= 1 && length <= 1024, $sformatf(
                        "%s: vertex %0d length %0d", name, v, length));
      hsl_tb_log::equal(degree, graph.vertices[v].edges.size(), $sformatf(
                        "%s: vertex %0d degree", name, v));
      for (int e = 0; e < degree; e++) begin
        int target = int'(field(bytes, edge_area + 4 * (first_edge + e), 2));
        hsl_tb_log::equal(target, graph.vertices[v].edges[e], $sformatf(
                          "%s: edge %0d.%0d", name, v, e));
        hsl_tb_log::equal(field(bytes, edge_area + 4 * (first_edge + e) + 2, 2), graph.length(target
                          ), $sformatf("%s: edge %0d.%0d destination length", name, v, e));
        hsl_tb_log::check(target > v, $sformatf("%s: edge %0d->%0d not topological", name, v, target
                          ));
      end
      for (int n = 0; n < length; n++)
      if (packed_base(bytes, base_area, first_base + n) != graph.vertices[v].bases[n]) begin
        hsl_tb_log::fail($sformatf("%s: vertex %0d base %0d", name, v, n));
        break;
      end

      // every bubble of the graph that starts here is in the word the index names
      foreach (graph.bubbles[b]) begin
        hsl_bubble bubble = graph.bubbles[b];
        longint entry_address;
        longint path;
        if (bubble.entry_vertex != v) continue;
        listed++;
        hsl_tb_log::check(index > 0 && 2 * index <= entries, $sformatf(
                          "%s: bubble index of vertex %0d is %0d", name, v, index));
        if (index == 0 || 2 * index > entries) continue;
        entry_address = bubble_area + 32 * (index - 1);
        if (field(
                bytes, entry_address + 2, 2
            ) != bubble.exit_vertex || field(
                bytes, entry_address + 4, 1
            ) == 0)
          entry_address += 16;
        hsl_tb_log::equal(field(bytes, entry_address, 2), bubble.entry_vertex, {
                          name, ": bubble entry"});
        hsl_tb_log::equal(field(bytes, entry_address + 2, 2), bubble.exit_vertex, {
                          name, ": bubble exit"});
        hsl_tb_log::equal(field(bytes, entry_address + 4, 1), bubble.paths.size(), {
                          name, ": bubble paths"});
        hsl_tb_log::equal(field(bytes, entry_address + 5, 1), bubble.first_row, {
                          name, ": bubble row"});
        path = path_area + field(bytes, entry_address + 8, 4);
        foreach (bubble.paths[p]) begin
          int count = int'(field(bytes, path, 2));
          hsl_tb_log::equal(count, bubble.paths[p].vertices.size(), {name, ": path length"});
          for (int n = 0; n < count; n++)
          hsl_tb_log::equal(field(bytes, path + 4 + 2 * n, 2), bubble.paths[p].vertices[n], {
                            name, ": path vertex"});
          path += 4 + 4 * ((count + 1) / 2);
        end
      end
      if (index == 0) continue;
      for (int e = 0; e < 2; e++) begin
        longint entry_address = bubble_area + 32 * (index - 1) + 16 * e;
        if (field(bytes, entry_address + 4, 1) != 0)
          hsl_tb_log::equal(field(bytes, entry_address, 2), v, $sformatf(
                            "%s: word of vertex %0d holds a bubble of another entry", name, v));
      end
    end
    hsl_tb_log::equal(listed, graph.bubbles.size(), {name, ": bubbles found through the index"});
  endfunction

  // Anchors well formed, sorted, and exact where they came from the true path.
  function automatic void check_read(hsl_bin_graph graph, hsl_tb_read read, string name);
    hsl_tile tile = read.tile;
    int exact = 0;
    hsl_tb_log::check(tile.anchors.size() >= 1 && tile.anchors.size() <= 4096, {
                      name, ": anchor count"});
    foreach (tile.anchors[n]) begin
      hsl_anchor anchor = tile.anchors[n];
      bit exact_match = 1;
      hsl_tb_log::check(
          anchor.span >= 1 && anchor.span <= 255 && anchor.span <= anchor.r_end
                        && anchor.r_end <= graph.length(
          anchor.vertex) && anchor.span <= anchor.q_end && anchor.q_end <= tile.query.size(),
          $sformatf("%s: anchor %0d malformed", name, n));
      if (n > 0) begin
        hsl_anchor previous = tile.anchors[n-1];
        hsl_tb_log::check(
            previous.vertex < anchor.vertex || (previous.vertex == anchor.vertex
            && (previous.r_end < anchor.r_end || (previous.r_end == anchor.r_end
            && previous.q_end < anchor.q_end))),
            $sformatf("%s: anchor %0d out of order", name, n));
      end
      for (int m = 0; m < anchor.span; m++)
      if (tile.query[anchor.q_end-anchor.span+m] != graph.vertices[anchor.vertex].bases[anchor.r_end-anchor.span+m])
        exact_match = 0;
      exact += exact_match;
    end
    hsl_tb_log::check(exact >= read.true_anchors, $sformatf(
                      "%s: %0d exact anchors, %0d seeded", name, exact, read.true_anchors));
  endfunction

  // The model's record must pass its own checks and the transition bound.
  function automatic hsl_record check_model(hsl_bin_graph graph, hsl_tile tile,
                                            hsl_job_params params, string name);
    hsl_model model = new(params, graph);
    hsl_record rec = model.map_tile(tile);
    hsl_tb_mem mem = new();
    hsl_tb_scoreboard scoreboard = new(mem, params.rows);
    hsl_tb_job job = new(params, graph, 1);
    longint penalty;
    string error = model.check_cigar(rec.cigar, tile.query, rec, penalty);
    hsl_tb_log::check(error == "", {name, ": model CIGAR ", error});
    hsl_tb_log::equal(penalty, rec.penalty, {name, ": model CIGAR penalty"});
    for (int n = 1; n < rec.path.size(); n++) begin
      bit is_edge = 0;
      foreach (graph.vertices[rec.path[n-1]].edges[e])
      if (graph.vertices[rec.path[n-1]].edges[e] == rec.path[n]) is_edge = 1;
      hsl_tb_log::check(is_edge, $sformatf(
                        "%s: record path %0d->%0d is not an edge", name, rec.path[n-1], rec.path[n]
                        ));
    end
    if (!rec.flags[FLAG_UNMAPPED]) scoreboard.check_transitions(job, rec, tile, name);
    return rec;
  endfunction

  function automatic void check_path(hsl_record rec, int expected[$], string name);
    string got = "";
    string want = "";
    foreach (rec.path[n]) got = {got, $sformatf(" %0d", rec.path[n])};
    foreach (expected[n]) want = {want, $sformatf(" %0d", expected[n])};
    hsl_tb_log::check(got == want, {name, ": path", got, ", expected", want});
  endfunction

  // Writes the record the model expects, as the block would, and its completion.
  function automatic longint write_record(hsl_tb_mem mem, hsl_tb_job job, int t, hsl_record rec);
    longint address = job.record_address[t];
    bit [511:0] header = '0;
    longint bytes;
    header[31:0] = job.tiles[t].read_id;
    header[47:40] = rec.flags;
    header[55:48] = rec.mapq;
    header[95:64] = rec.score;
    header[127:96] = rec.second;
    header[159:128] = rec.query_start;
    header[191:160] = rec.query_end;
    header[223:192] = rec.path.size();
    header[255:224] = rec.cigar.size();
    header[287:256] = rec.penalty;
    header[303:288] = rec.chain_count;
    header[319:304] = rec.item_count;
    header[335:320] = rec.ref_start;
    header[351:336] = rec.ref_end;
    header[383:352] = job.tag;
    header[399:384] = t;
    mem.write_word(address, header[255:0], '1);
    mem.write_word(address + 32, header[511:256], '1);
    foreach (rec.path[n]) mem.write32(address + 64 + 4 * n, rec.path[n]);
    foreach (rec.cigar[n])
    mem.write32(address + 64 + 4 * (rec.path.size() + n), {
                rec.cigar[n].len[27:0], rec.cigar[n].op[3:0]});
    bytes = rec.bytes();
    for (longint n = 64 + 4 * (rec.path.size() + rec.cigar.size()); n < bytes; n++)
    mem.write_byte(address + n, 0);
    return bytes;
  endfunction

  // The scoreboard passes a record written from the model and catches faults in one.
  task automatic check_scoreboard(hsl_tb_random random);
    hsl_tb_mem mem = new();
    hsl_tb_alloc alloc = new(40'h10_0000);
    hsl_tb_scoreboard scoreboard = new(mem, 16);
    hsl_tb_bin_knobs knobs = new();
    hsl_tb_graph_gen graph_gen = new(random, 16);
    hsl_tb_read_gen read_gen = new(random);
    hsl_job_params params = new();
    hsl_tb_job job;
    hsl_tb_completion entry = new();
    hsl_record records[$];
    int caught = 0;
    if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
    job = new(params, graph_gen.build(knobs), 32'h51);
    for (int t = 0; t < 3; t++) job.add_tile(read_gen.sample(job.graph, 400, t).tile);
    job.sq_index = 5;
    job.place(mem, alloc, null);
    entry.bits = '0;
    entry.bits[31:0] = job.tag;
    entry.bits[56] = 1;
    entry.bits[95:64] = 32'hFFFF_FFFF;
    entry.bits[207:192] = 5;
    foreach (job.tiles[t]) begin
      hsl_tb_expect expected = scoreboard.expect_tile(job, t);
      records.push_back(expected.rec);
      entry.bits[191:160] += write_record(mem, job, t, expected.rec);
      entry.bits[127:96] += 1;
    end
    scoreboard.check_job(job, entry, 1, "scoreboard");

    // each fault alone must be caught
    for (int fault = 0; fault < 6; fault++) begin
      longint address = job.record_address[1];
      bit [255:0] saved = mem.read_word(address);
      bit [255:0] saved_body = mem.read_word(address + 64);
      bit [255:0] saved_entry = entry.bits;
      longint end_address = address + records[1].bytes();
      byte unsigned saved_byte = mem.read_byte(end_address);
      case (fault)
        0: mem.write32(address + 8, mem.read32(address + 8) + 1);  // score
        1: mem.write_byte(address + 6, mem.read_byte(address + 6) + 1);  // mapq
        2: mem.write32(address + 64, mem.read32(address + 64) ^ 1);  // first path vertex
        3: entry.bits[56] = 0;  // phase
        4: mem.write_byte(end_address, 8'h00);  // write past the record
        5:
        mem.write32(address + 64 + 4 * records[1].path.size(), mem.read32(
                    address + 64 + 4 * records[1].path.size()) + 16);  // first run longer
      endcase
      hsl_tb_log::quiet = 1;
      hsl_tb_log::quiet_errors = 0;
      scoreboard.check_job(job, entry, 1, "scoreboard fault");
      hsl_tb_log::quiet = 0;
      hsl_tb_log::check(hsl_tb_log::quiet_errors > 0, $sformatf("scoreboard missed fault %0d", fault
                        ));
      mem.write_word(address, saved, '1);
      mem.write_word(address + 64, saved_body, '1);
      mem.write_byte(end_address, saved_byte);
      entry.bits = saved_entry;
    end
  endtask

  // ========================================================================
  // BUBBLE-DENSE BINS AND READS
  // ========================================================================

  // Shape of the sweep's bins and reads
  localparam int DENSE_BINS = 200;
  localparam int DENSE_UNITS = 40;
  localparam int SEQUENTIAL_MIN = 20;
  localparam int SEQUENTIAL_MAX = 80;
  localparam int ALLELE_MIN = 50;
  localparam int ALLELE_MAX = 160;
  localparam int KMER_MIN = 11;
  localparam int KMER_MAX = 31;
  localparam int STRIDE_MIN = 3;
  localparam int STRIDE_MAX = 12;
  localparam int SPURIOUS_PERCENT = 2;
  localparam int READ_MIN = 1600;
  localparam int READ_MAX = 1800;
  localparam real LISTED_SHARE = 0.90;
  localparam real SNP_SHARE = 0.20;
  localparam real NESTED_SHARE = 1.0 / 7.0;
  localparam real EMPTY_SHARE = 0.25;
  localparam real BASE_MATCH_SHARE = 0.25;
  localparam real INDEL_RATE = 0.006;  // insertions plus deletions per base

  // Tallies over every dense bin
  int dense_units;
  int dense_listed;
  int dense_snp;
  int dense_snp_by_alleles[5];
  int dense_other_by_alleles[5];
  int dense_empty_by_alleles[5];
  int dense_alleles;
  int dense_nested;
  int dense_inner_listed;
  int dense_by_vertices[3];  // plain alleles by vertex count
  int dense_allele_min = 1 << 30;
  int dense_allele_max = 0;
  int dense_backbone_min = 1 << 30;
  int dense_backbone_max = 0;
  longint dense_compared;
  longint dense_same;

  // Tallies over every dense read
  int dense_reads;
  int dense_true;
  int dense_spurious;
  int dense_rounding;  // hundredths of an anchor that rounding may add or take, over all reads
  int dense_span_min = 1 << 30;
  int dense_span_max = 0;
  int dense_stride_min = 1 << 30;
  int dense_stride_max = 0;
  int dense_strides;
  int dense_coincident;  // reads with a spurious anchor on their alignment
  longint dense_read_bases;
  longint dense_drift;

  function automatic bit in_range(longint value, longint low, longint high);
    return value >= low && value <= high;
  endfunction

  function automatic int edge_count(hsl_bin_graph graph, int from_vertex, int to_vertex);
    int count = 0;
    foreach (graph.vertices[from_vertex].edges[e])
    if (graph.vertices[from_vertex].edges[e] == to_vertex) count++;
    return count;
  endfunction

  function automatic string path_text(int vertices[$]);
    string text = "";
    foreach (vertices[n]) text = {text, $sformatf(" %0d", vertices[n])};
    return text;
  endfunction

  // A share over all bins must lie within four standard deviations of the binomial around
  // its expected value, so each share check fails a correct generator about once in 16,000 runs.
  function automatic void check_share(string what, longint hits, longint total, real expected);
    real seen;
    real tolerance;
    if (total == 0) begin
      hsl_tb_log::fail({"dense share ", what, ": nothing counted"});
      return;
    end
    seen = real'(hits) / real'(total);
    tolerance = 4.0 * $sqrt(expected * (1.0 - expected) / real'(total));
    $display("dense share %s: %0d of %0d, %.4f against %.4f within %.4f", what, hits, total,
             seen, expected, tolerance);
    hsl_tb_log::check(seen >= expected - tolerance && seen <= expected + tolerance, $sformatf(
                      "dense share %s: %0d of %0d is %.4f, expected %.4f within %.4f", what, hits,
                      total, seen, expected, tolerance));
  endfunction

  function automatic void allele_length(hsl_bin_graph graph, int vertex, string where);
    int length = graph.length(vertex);
    hsl_tb_log::check(in_range(length, ALLELE_MIN, ALLELE_MAX), $sformatf(
                      "%s: allele vertex %0d has %0d bases", where, vertex, length));
    if (length < dense_allele_min) dense_allele_min = length;
    if (length > dense_allele_max) dense_allele_max = length;
  endfunction

  // One listed bubble that spans the unit between two backbone vertices.
  function automatic void check_dense_bubble(hsl_bin_graph graph, int index, string name,
                                             ref bit accounted[int]);
    hsl_bubble bubble = graph.bubbles[index];
    int entry = bubble.entry_vertex;
    int exit_vertex = bubble.exit_vertex;
    string where = $sformatf("%s bubble %0d->%0d", name, entry, exit_vertex);
    string routes[int][$];  // interior of every route from the entry, by its last vertex
    bit listed[string];
    int by_first[int][$];
    int owner[int];
    int firsts[$];
    int empties = 0;
    int one_base = 0;
    int alleles;
    accounted[index] = 1;

    // every route through the unit
    routes[entry].push_back("");
    for (int v = entry; v < exit_vertex; v++) begin
      if (!routes.exists(v)) continue;
      foreach (graph.vertices[v].edges[e]) begin
        int target = graph.vertices[v].edges[e];
        foreach (routes[v][r])
        routes[target].push_back(
            target == exit_vertex ? routes[v][r] : {routes[v][r], $sformatf(" %0d", target)});
        if (routes[target].size() > 64) begin
          hsl_tb_log::fail({where, ": more than 64 routes"});
          return;
        end
      end
    end

    // listed paths are real, distinct and exactly the routes
    hsl_tb_log::check(in_range(bubble.paths.size(), 1, 32), $sformatf(
                      "%s: %0d paths", where, bubble.paths.size()));
    foreach (bubble.paths[p]) begin
      int interior[$] = bubble.paths[p].vertices;
      string text = path_text(interior);
      int from_vertex = entry;
      bit real_path = 1;
      hsl_tb_log::check(interior.size() <= 254, {where, ": path too long:", text});
      hsl_tb_log::check(!listed.exists(text), {where, ": path listed twice:", text});
      listed[text] = 1;
      foreach (interior[n]) begin
        if (interior[n] <= from_vertex || interior[n] >= exit_vertex
            || edge_count(graph, from_vertex, interior[n]) != 1) begin
          real_path = 0;
          break;
        end
        from_vertex = interior[n];
      end
      if (real_path && edge_count(graph, from_vertex, exit_vertex) != 1) real_path = 0;
      hsl_tb_log::check(real_path, {where, ": path is not a route of the graph:", text});
      if (!real_path) return;
      if (interior.size() == 1 && graph.length(interior[0]) == 1) one_base++;
    end
    hsl_tb_log::equal(listed.size(), routes[exit_vertex].size(), {where, ": routes listed"});
    foreach (routes[exit_vertex][r])
    hsl_tb_log::check(listed.exists(routes[exit_vertex][r]), {
                      where, ": route not listed:", routes[exit_vertex][r]});

    // SNP bubble
    if (one_base > 0) begin
      byte unsigned bases[$];
      hsl_tb_log::equal(one_base, bubble.paths.size(), {where, ": SNP bubble with a longer allele"});
      hsl_tb_log::check(in_range(bubble.paths.size(), 2, 4), $sformatf(
                        "%s: SNP bubble of %0d alleles", where, bubble.paths.size()));
      foreach (bubble.paths[p]) begin
        byte unsigned base;
        if (bubble.paths[p].vertices.size() != 1) continue;
        base = graph.vertices[bubble.paths[p].vertices[0]].bases[0];
        foreach (bases[n])
        hsl_tb_log::check(bases[n] != base, $sformatf("%s: SNP alleles %0d and %0d are equal",
                                                       where, n, p));
        bases.push_back(base);
      end
      dense_snp++;
      if (in_range(bubble.paths.size(), 2, 4)) dense_snp_by_alleles[bubble.paths.size()]++;
      return;
    end

    // alleles of other bubbles, by first vertex
    foreach (bubble.paths[p]) begin
      if (bubble.paths[p].vertices.size() == 0) empties++;
      else by_first[bubble.paths[p].vertices[0]].push_back(p);
    end
    alleles = by_first.size();
    hsl_tb_log::check(empties <= 1, $sformatf("%s: %0d zero-length paths", where, empties));
    hsl_tb_log::check(in_range(alleles, 1, 4), $sformatf("%s: %0d alleles", where, alleles));
    if (alleles == 1)
      hsl_tb_log::equal(empties, 1, {where, ": zero-length paths beside a single allele"});
    foreach (by_first[first]) begin
      int group[$] = by_first[first];
      int members[$];
      firsts.push_back(first);
      if (group.size() == 1) begin
        int interior[$] = bubble.paths[group[0]].vertices;
        hsl_tb_log::check(interior.size() <= 2, $sformatf(
                          "%s: allele of %0d vertices", where, interior.size()));
        foreach (interior[n]) allele_length(graph, interior[n], where);
        if (interior.size() <= 2) dense_by_vertices[interior.size()]++;
        members = interior;
      end else begin
        int one[$] = bubble.paths[group[0]].vertices;
        int two[$] = bubble.paths[group[1]].vertices;
        bit nested = group.size() == 2 && one.size() == 3 && two.size() == 3
            && one[2] == two[2] && one[1] != two[1];
        hsl_tb_log::check(nested, $sformatf(
                          "%s: allele at vertex %0d is not a nested two-allele bubble", where,
                          first));
        if (nested) begin
          int inner;
          allele_length(graph, one[0], where);
          allele_length(graph, one[2], where);
          hsl_tb_log::check(graph.length(one[1]) == 1 && graph.length(two[1]) == 1, $sformatf(
                            "%s: nested alleles %0d and %0d are not single bases", where, one[1],
                            two[1]));
          if (graph.length(one[1]) == 1 && graph.length(two[1]) == 1)
            hsl_tb_log::check(graph.vertices[one[1]].bases[0] != graph.vertices[two[1]].bases[0],
                              $sformatf("%s: nested alleles %0d and %0d are equal", where, one[1],
                                        two[1]));
          members = '{one[0], one[1], two[1], one[2]};
          dense_nested++;

          // the inner bubble may be listed as well
          inner = graph.find_bubble(one[0], one[2]);
          if (inner >= 0) begin
            hsl_bubble listed_inner = graph.bubbles[inner];
            accounted[inner] = 1;
            dense_inner_listed++;
            hsl_tb_log::check(
                listed_inner.paths.size() == 2
                && listed_inner.paths[0].vertices.size() == 1
                && listed_inner.paths[1].vertices.size() == 1
                && listed_inner.paths[0].vertices[0] + listed_inner.paths[1].vertices[0]
                   == one[1] + two[1]
                && listed_inner.paths[0].vertices[0] != listed_inner.paths[1].vertices[0]
                && (listed_inner.paths[0].vertices[0] == one[1]
                    || listed_inner.paths[0].vertices[0] == two[1]),
                $sformatf("%s: inner bubble %0d->%0d paths", where, one[0], one[2]));
          end
        end
      end
      foreach (members[n]) begin
        hsl_tb_log::check(!owner.exists(members[n]), $sformatf(
                          "%s: vertex %0d in two alleles", where, members[n]));
        owner[members[n]] = first;
      end
      dense_alleles++;
    end
    if (in_range(alleles, 1, 4)) begin
      dense_other_by_alleles[alleles]++;
      if (empties > 0) dense_empty_by_alleles[alleles]++;
    end

    // first vertices of two alleles agree at one position in four when drawn apart
    foreach (firsts[i])
    for (int j = i + 1; j < firsts.size(); j++) begin
      byte unsigned one[$] = graph.vertices[firsts[i]].bases;
      byte unsigned two[$] = graph.vertices[firsts[j]].bases;
      for (int n = 0; n < one.size() && n < two.size(); n++) begin
        dense_compared++;
        dense_same += one[n] == two[n];
      end
    end
  endfunction

  // A dense bin against its description and the bin image rules of the interface
  // specification (Memory formats, Bin image) and the algorithm specification (Bubble table and
  // Shortest-k search).
  function automatic void check_dense_bin(hsl_bin_graph graph, string name);
    int count = graph.vertices.size();
    int errors = hsl_tb_log::errors;
    int incoming[$];
    int backbone[$];
    int reach = 0;
    int sources = 0;
    int sinks = 0;
    longint bases = 0;
    longint edges = 0;
    bit accounted[int];
    int entries[int];

    // vertices and edges
    hsl_tb_log::check(in_range(count, 2, 65536), $sformatf("%s: %0d vertices", name, count));
    repeat (count) incoming.push_back(0);
    foreach (graph.vertices[v]) begin
      int length = graph.length(v);
      hsl_tb_log::check(in_range(length, 1, 1024), $sformatf(
                        "%s: vertex %0d has %0d bases", name, v, length));
      hsl_tb_log::check(graph.vertices[v].edges.size() <= 255, $sformatf(
                        "%s: vertex %0d out-degree", name, v));
      foreach (graph.vertices[v].bases[n])
      if (graph.vertices[v].bases[n] > 3) begin
        hsl_tb_log::fail($sformatf("%s: vertex %0d base %0d is not a base", name, v, n));
        break;
      end
      foreach (graph.vertices[v].edges[e]) begin
        int target = graph.vertices[v].edges[e];
        hsl_tb_log::check(target > v && target < count, $sformatf(
                          "%s: edge %0d->%0d not topological", name, v, target));
        if (target > v && target < count) incoming[target]++;
        hsl_tb_log::equal(edge_count(graph, v, target), 1, $sformatf(
                          "%s: copies of edge %0d->%0d", name, v, target));
      end
      bases += length;
      edges += graph.vertices[v].edges.size();
      sinks += graph.vertices[v].edges.size() == 0;
    end
    hsl_tb_log::check(bases < (1 << 24), $sformatf("%s: %0d bases", name, bases));
    hsl_tb_log::check(edges <= 65536, $sformatf("%s: %0d edges", name, edges));
    foreach (incoming[v]) sources += incoming[v] == 0;
    hsl_tb_log::check(sources == 1 && incoming[0] == 0, $sformatf("%s: %0d sources", name, sources
                      ));
    hsl_tb_log::equal(sinks, 1, {name, ": sinks"});
    if (hsl_tb_log::errors != errors) return;

    // backbone: vertices that no edge passes over
    foreach (graph.vertices[v]) begin
      if (reach <= v) backbone.push_back(v);
      foreach (graph.vertices[v].edges[e])
      if (graph.vertices[v].edges[e] > reach) reach = graph.vertices[v].edges[e];
    end
    hsl_tb_log::equal(backbone.size() - 1, DENSE_UNITS, {name, ": units"});
    foreach (backbone[n]) begin
      int length = graph.length(backbone[n]);
      hsl_tb_log::check(in_range(length, SEQUENTIAL_MIN, SEQUENTIAL_MAX), $sformatf(
                        "%s: backbone vertex %0d has %0d bases", name, backbone[n], length));
      if (length < dense_backbone_min) dense_backbone_min = length;
      if (length > dense_backbone_max) dense_backbone_max = length;
    end

    // units
    for (int n = 0; n + 1 < backbone.size(); n++) begin
      int entry = backbone[n];
      int exit_vertex = backbone[n+1];
      int index;
      dense_units++;
      if (exit_vertex == entry + 1 && graph.vertices[entry].edges.size() == 1) continue;
      index = graph.find_bubble(entry, exit_vertex);
      hsl_tb_log::check(index >= 0, $sformatf(
                        "%s: unit %0d->%0d is not a listed bubble", name, entry, exit_vertex));
      if (index < 0) continue;
      dense_listed++;
      check_dense_bubble(graph, index, name, accounted);
    end

    // bubble table
    foreach (graph.bubbles[b]) begin
      hsl_bubble bubble = graph.bubbles[b];
      hsl_tb_log::check(accounted.exists(b), $sformatf(
                        "%s: bubble %0d->%0d is neither a unit nor a nested bubble", name,
                        bubble.entry_vertex, bubble.exit_vertex));
      hsl_tb_log::equal(graph.find_bubble(bubble.entry_vertex, bubble.exit_vertex), b, $sformatf(
                        "%s: first bubble %0d->%0d", name, bubble.entry_vertex,
                        bubble.exit_vertex));
      hsl_tb_log::check(in_range(bubble.first_row, 0, 255), $sformatf(
                        "%s: bubble row %0d", name, bubble.first_row));
      if (!entries.exists(bubble.entry_vertex)) entries[bubble.entry_vertex] = 0;
      entries[bubble.entry_vertex]++;
    end
    foreach (entries[v])
    hsl_tb_log::check(entries[v] <= 2, $sformatf("%s: %0d bubbles start at vertex %0d", name,
                                                  entries[v], v));
    check_image(graph, name);
  endfunction

  // A read of the sweep against its haplotype, the description of its anchors and the tile
  // rules of the interface specification (Memory formats, Tile descriptor and Anchor).
  function automatic void check_dense_read(hsl_bin_graph graph, hsl_tb_read read, int read_length,
                                           string name);
    hsl_tile tile = read.tile;
    int count = graph.vertices.size();
    int start_of[int];  // haplotype offset of each vertex on it
    int walked = 0;
    int expected_length;
    real bound;
    bit formed[$];
    bit found[$];
    bit is_true[$];
    longint long_q[$];
    longint long_diagonal[$];
    longint starts[string][$];  // start and span of true anchors by vertex and diagonal
    longint last_q = -1;
    longint last_end = -1;  // haplotype offset past the last true anchor
    int true_count = 0;
    int spurious_count;
    int close_starts = 0;
    int hundredths;
    int low;
    int high;

    // haplotype from the source to the sink
    hsl_tb_log::check(read.haplotype.size() > 0 && read.haplotype[0] == 0, {
                      name, ": haplotype does not start at the source"});
    foreach (read.haplotype[n]) begin
      int vertex = read.haplotype[n];
      if (!in_range(vertex, 0, count - 1)) begin
        hsl_tb_log::fail($sformatf("%s: haplotype vertex %0d", name, vertex));
        return;
      end
      if (n > 0)
        hsl_tb_log::equal(edge_count(graph, read.haplotype[n-1], vertex), 1, $sformatf(
                          "%s: haplotype step %0d->%0d", name, read.haplotype[n-1], vertex));
      start_of[vertex] = walked;
      walked += graph.length(vertex);
    end
    if (read.haplotype.size() > 0)
      hsl_tb_log::equal(graph.vertices[read.haplotype[$]].edges.size(), 0, {
                        name, ": haplotype ends before the sink"});
    hsl_tb_log::check(walked >= read_length, $sformatf(
                      "%s: haplotype of %0d bases is shorter than the read", name, walked));

    // query length within five standard deviations of the indel drift, which 200 reads pass
    // together with a chance of about 1e-4
    expected_length = read_length < walked ? read_length : walked;
    bound = 5.0 * $sqrt(INDEL_RATE * expected_length);
    hsl_tb_log::check(tile.query.size() >= 1 && (tile.query.size() - expected_length) <= bound
                      && (expected_length - tile.query.size()) <= bound, $sformatf(
                      "%s: query of %0d bases for a read of %0d, bound %.1f", name,
                      tile.query.size(), expected_length, bound));
    dense_read_bases += expected_length;
    dense_drift += tile.query.size() - expected_length;
    foreach (tile.query[n])
    if (tile.query[n] > 3) begin
      hsl_tb_log::fail($sformatf("%s: query base %0d is not a base", name, n));
      break;
    end

    // anchor limits, order and exactness
    hsl_tb_log::check(in_range(tile.anchors.size(), 1, 4096), $sformatf(
                      "%s: %0d anchors", name, tile.anchors.size()));
    foreach (tile.anchors[n]) begin
      hsl_anchor anchor = tile.anchors[n];
      bit well = in_range(anchor.vertex, 0, count - 1) && in_range(anchor.span, 1, 255)
          && anchor.r_end <= 65535 && anchor.q_end <= tile.query.size() && anchor.span <= anchor.q_end;
      bit exact = 0;
      if (well) well = anchor.span <= anchor.r_end && anchor.r_end <= graph.length(anchor.vertex);
      hsl_tb_log::check(well, $sformatf("%s: anchor %0d malformed", name, n));
      if (n > 0) begin
        hsl_anchor previous = tile.anchors[n-1];
        hsl_tb_log::check(
            previous.vertex < anchor.vertex || (previous.vertex == anchor.vertex
            && (previous.r_end < anchor.r_end || (previous.r_end == anchor.r_end
            && previous.q_end <= anchor.q_end))),
            $sformatf("%s: anchor %0d out of order", name, n));
      end
      if (well) begin
        exact = 1;
        for (int m = 0; m < anchor.span; m++)
        if (tile.query[anchor.q_end-anchor.span+m]
            != graph.vertices[anchor.vertex].bases[anchor.r_end-anchor.span+m]) begin
          exact = 0;
          break;
        end
      end
      formed.push_back(well);
      found.push_back(exact && start_of.exists(anchor.vertex));
      if (found[n] && anchor.span >= KMER_MIN) begin
        long_q.push_back(anchor.q_end);
        long_diagonal.push_back(start_of[anchor.vertex] + anchor.r_end - anchor.q_end);
      end
    end

    // An exact anchor shorter than a k-mer counts as true only on the diagonal of the nearest
    // long one, because a spurious anchor on a one-base vertex of the haplotype can match.
    foreach (tile.anchors[n]) begin
      hsl_anchor anchor = tile.anchors[n];
      bit keep = found[n] && anchor.span >= KMER_MIN;
      if (found[n] && !keep && long_q.size() > 0) begin
        int nearest = 0;
        longint diagonal = start_of[anchor.vertex] + anchor.r_end - anchor.q_end;
        foreach (long_q[m])
        if ((long_q[m] > anchor.q_end ? long_q[m] - anchor.q_end : anchor.q_end - long_q[m])
            < (long_q[nearest] > anchor.q_end ? long_q[nearest] - anchor.q_end
               : anchor.q_end - long_q[nearest]))
          nearest = m;
        keep = diagonal - long_diagonal[nearest] <= 8 && long_diagonal[nearest] - diagonal <= 8;
      end
      is_true.push_back(keep);
    end

    // true anchors: span, order along the haplotype and grouping by diagonal
    foreach (tile.anchors[n]) begin
      hsl_anchor anchor = tile.anchors[n];
      if (!is_true[n]) continue;
      true_count++;
      hsl_tb_log::check(in_range(anchor.span, KMER_MIN, KMER_MAX), $sformatf(
                        "%s: true anchor %0d spans %0d bases", name, n, anchor.span));
      if (anchor.span < dense_span_min) dense_span_min = anchor.span;
      if (anchor.span > dense_span_max) dense_span_max = anchor.span;
      hsl_tb_log::check(
          anchor.q_end > last_q || (anchor.q_end == last_q
          && start_of[anchor.vertex] + anchor.r_end == last_end),
          $sformatf("%s: true anchor %0d is not colinear with the one before", name, n));
      last_q = anchor.q_end;
      last_end = start_of[anchor.vertex] + anchor.r_end;
      starts[$sformatf("%0d %0d", anchor.vertex, start_of[anchor.vertex] + anchor.r_end
                       - anchor.q_end)].push_back(((anchor.q_end - anchor.span) << 8) | anchor.span);
    end

    // Starts of true anchors in one clean run are 3 to 12 apart. Two anchors on one vertex and
    // diagonal lie in one run for certain when the later one starts inside or right after the
    // bases covered so far, because an error base has no anchor over it. Where the later one
    // starts further on, an error between them can look like a match, so the pair is left out.
    foreach (starts[key]) begin
      longint sorted[$] = starts[key];
      longint covered_end = -1;
      longint previous = -1;
      sorted.sort();
      foreach (sorted[n]) begin
        longint start = sorted[n] >> 8;
        longint stop = start + (sorted[n] & 255);
        if (previous >= 0 && start <= covered_end) begin
          hsl_tb_log::check(start - previous <= STRIDE_MAX, $sformatf(
                            "%s: true anchors at query %0d and %0d in one clean run", name,
                            previous, start));
          if (start - previous < STRIDE_MIN) close_starts++;
          else if (start - previous < dense_stride_min) dense_stride_min = int'(start - previous);
          if (start - previous > dense_stride_max) dense_stride_max = int'(start - previous);
          dense_strides++;
          if (stop > covered_end) covered_end = stop;
        end else begin
          covered_end = stop;
        end
        previous = start;
      end
    end

    // spurious anchors: the percentage of the true ones, rounded, at least one
    spurious_count = tile.anchors.size() - true_count;
    hundredths = true_count * SPURIOUS_PERCENT;
    low = hundredths / 100 + (hundredths % 100 > 50);
    high = hundredths / 100 + (hundredths % 100 >= 50);
    if (low < 1) low = 1;
    if (high < 1) high = 1;

    // A spurious anchor lands on the read's own alignment with a chance of about 5e-5 (one
    // vertex in 200, one offset in 100), so about one run in 30 has one. It counts as true,
    // leaves one spurious anchor too few and may start within 3 bases of a true one. One such
    // read per run is allowed.
    if (!in_range(spurious_count, low, high) || close_starts > 0) begin
      if (in_range(spurious_count, low - 1, high) && close_starts <= 2) begin
        dense_coincident++;
        $display("%s: one spurious anchor on the alignment (%0d spurious, %0d close starts)", name,
                 spurious_count, close_starts);
      end else begin
        hsl_tb_log::check(in_range(spurious_count, low, high), $sformatf(
                          "%s: %0d spurious anchors beside %0d true ones, expected %0d", name,
                          spurious_count, true_count, low));
        hsl_tb_log::equal(close_starts, 0, {name, ": true anchors closer than 3 bases in one run"});
      end
    end
    dense_reads++;
    dense_true += true_count;
    dense_spurious += spurious_count;
    dense_rounding += (100 * high - hundredths > 50) ? 100 * high - hundredths : 50;
  endfunction

  task automatic run_dense();
    hsl_tb_dense_knobs knobs = new();
    int one_allele = 0;
    int more_alleles = 0;
    int more_empty = 0;
    real drift_bound;
    random = new($urandom());

    // knob defaults as described
    hsl_tb_log::equal(knobs.units, DENSE_UNITS, "dense knob units");
    hsl_tb_log::equal(knobs.bubble_percent, 90, "dense knob bubble_percent");
    hsl_tb_log::equal(knobs.sequential_min, SEQUENTIAL_MIN, "dense knob sequential_min");
    hsl_tb_log::equal(knobs.sequential_max, SEQUENTIAL_MAX, "dense knob sequential_max");
    hsl_tb_log::equal(knobs.allele_min, ALLELE_MIN, "dense knob allele_min");
    hsl_tb_log::equal(knobs.allele_max, ALLELE_MAX, "dense knob allele_max");
    hsl_tb_log::equal(knobs.max_allele_vertices, 2, "dense knob max_allele_vertices");
    hsl_tb_log::equal(knobs.max_alleles, 4, "dense knob max_alleles");
    hsl_tb_log::equal(knobs.snp_percent, 20, "dense knob snp_percent");
    hsl_tb_log::equal(knobs.nested_per_alleles, 7, "dense knob nested_per_alleles");
    hsl_tb_log::equal(knobs.empty_percent, 25, "dense knob empty_percent");

    // bins and one read on each
    for (int b = 0; b < DENSE_BINS; b++) begin
      hsl_tb_graph_gen graph_gen = new(random, (b % 2) ? 16 : 4);
      hsl_tb_read_gen read_gen = new(random);
      string name = $sformatf("dense bin %0d", b);
      int read_length;
      hsl_bin_graph graph;
      hsl_tb_read read;
      graph = graph_gen.build_dense(knobs);
      check_dense_bin(graph, name);
      read_length = random.range(READ_MIN, READ_MAX);
      read_gen.kmer = KMER_MIN;
      read_gen.kmer_max = KMER_MAX;
      read_gen.stride = STRIDE_MIN;
      read_gen.stride_max = STRIDE_MAX;
      read_gen.spurious_percent = SPURIOUS_PERCENT;
      read = read_gen.sample(graph, read_length, b);
      check_dense_read(graph, read, read_length, {name, " read"});
    end

    // shares over all bins
    for (int n = 2; n <= 4; n++) begin
      more_alleles += dense_other_by_alleles[n];
      more_empty += dense_empty_by_alleles[n];
    end
    one_allele = dense_other_by_alleles[1];
    check_share("listed bubbles per unit", dense_listed, dense_units, LISTED_SHARE);
    check_share("SNP bubbles per bubble", dense_snp, dense_listed, SNP_SHARE);
    check_share("nested alleles per allele", dense_nested, dense_alleles, NESTED_SHARE);
    check_share("zero-length alleles beside two or more", more_empty, more_alleles, EMPTY_SHARE);
    check_share("equal bases of two alleles", dense_same, dense_compared, BASE_MATCH_SHARE);
    hsl_tb_log::equal(dense_empty_by_alleles[1], one_allele, "zero-length alleles beside one");

    // every count and the ends of every length range are reached
    for (int n = 1; n <= 4; n++)
    hsl_tb_log::check(dense_other_by_alleles[n] > 0, $sformatf("no bubble of %0d alleles", n));
    for (int n = 2; n <= 4; n++)
    hsl_tb_log::check(dense_snp_by_alleles[n] > 0, $sformatf("no SNP bubble of %0d alleles", n));
    hsl_tb_log::check(dense_by_vertices[1] > 0 && dense_by_vertices[2] > 0, $sformatf(
                      "alleles of one and two vertices: %0d and %0d", dense_by_vertices[1],
                      dense_by_vertices[2]));
    hsl_tb_log::check(dense_inner_listed > 0, "no nested bubble listed");
    hsl_tb_log::check(dense_allele_min <= ALLELE_MIN + 2 && dense_allele_max >= ALLELE_MAX - 2,
                      $sformatf("allele vertices of %0d to %0d bases", dense_allele_min,
                                dense_allele_max));
    hsl_tb_log::check(dense_backbone_min <= SEQUENTIAL_MIN + 2
                      && dense_backbone_max >= SEQUENTIAL_MAX - 2, $sformatf(
                      "backbone vertices of %0d to %0d bases", dense_backbone_min,
                      dense_backbone_max));
    hsl_tb_log::check(dense_span_min <= KMER_MIN + 1 && dense_span_max >= KMER_MAX - 1, $sformatf(
                      "true anchors of %0d to %0d bases", dense_span_min, dense_span_max));
    hsl_tb_log::check(dense_stride_min <= STRIDE_MIN + 1 && dense_stride_max >= STRIDE_MAX - 1,
                      $sformatf("true anchors %0d to %0d bases apart", dense_stride_min,
                                dense_stride_max));

    // Insertions and deletions balance over all reads within four standard deviations, and
    // the spurious share misses 2% only by the rounding of each read.
    drift_bound = 4.0 * $sqrt(INDEL_RATE * dense_read_bases);
    hsl_tb_log::check(dense_drift <= drift_bound && -dense_drift <= drift_bound, $sformatf(
                      "query bases minus read bases %0d over %0d, bound %.1f", dense_drift,
                      dense_read_bases, drift_bound));
    hsl_tb_log::check(dense_coincident <= 1, $sformatf(
                      "%0d reads with a spurious anchor on the alignment", dense_coincident));
    hsl_tb_log::check(
        dense_true > 0
        && 100 * dense_spurious - SPURIOUS_PERCENT * dense_true <= dense_rounding
        && SPURIOUS_PERCENT * dense_true - 100 * dense_spurious <= dense_rounding,
        $sformatf("%0d spurious anchors beside %0d true ones", dense_spurious, dense_true));

    $display("dense bins: %0d units, %0d listed, %0d SNP, %0d alleles, %0d nested (%0d listed)",
             dense_units, dense_listed, dense_snp, dense_alleles, dense_nested, dense_inner_listed);
    $display("dense bins: alleles by count %0d %0d %0d %0d, with a zero-length allele %0d %0d %0d %0d",
             dense_other_by_alleles[1], dense_other_by_alleles[2], dense_other_by_alleles[3],
             dense_other_by_alleles[4], dense_empty_by_alleles[1], dense_empty_by_alleles[2],
             dense_empty_by_alleles[3], dense_empty_by_alleles[4]);
    $display("dense reads: %0d reads, %0d true and %0d spurious anchors (%.4f), %0d spacings",
             dense_reads, dense_true, dense_spurious, real'(dense_spurious) / dense_true,
             dense_strides);
    $display("dense reads: spans %0d to %0d, spacings %0d to %0d, drift %0d over %0d bases",
             dense_span_min, dense_span_max, dense_stride_min, dense_stride_max, dense_drift,
             dense_read_bases);
  endtask

  task automatic run();
    hsl_tb_bin_knobs knobs = new();
    hsl_tb_job_knobs job_knobs = new();
    hsl_tb_cases cases;
    hsl_tb_case walk_case;
    hsl_job_params default_params;
    int reads = 0;
    int mapped = 0;
    string test_name;
    if ($value$plusargs("TEST=%s", test_name) && test_name == "gen_dense") begin
      run_dense();
      report();
      return;
    end
    random = new($urandom());
    cases  = new(random);

    // random bins and reads
    for (int b = 0; b < 12; b++) begin
      hsl_tb_graph_gen graph_gen = new(random, (b % 2) ? 16 : 4);
      hsl_tb_read_gen read_gen = new(random);
      hsl_bin_graph graph;
      hsl_job_params params = new();
      string name = $sformatf("bin %0d", b);
      if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
      if (!job_knobs.randomize()) hsl_tb_log::fail("job knobs do not solve");
      job_knobs.apply(params);
      params.rows = graph_gen.rows;
      graph = graph_gen.build(knobs);
      check_image(graph, name);
      for (int r = 0; r < 4; r++) begin
        hsl_tb_read read = read_gen.sample(graph, random.range(100, 1200), 100 * b + r);
        hsl_record  rec;
        check_read(graph, read, $sformatf("%s read %0d", name, r));
        rec = check_model(graph, read.tile, params, $sformatf("%s read %0d", name, r));
        reads++;
        mapped += !rec.flags[FLAG_UNMAPPED];
      end
      $display(
          "%s: %0d vertices, %0d bubbles listed (snp %0d, indel %0d, empty %0d, nested %0d, alleles %0d)",
          name, graph.vertices.size(), graph.bubbles.size(), graph_gen.snps, graph_gen.indels,
          graph_gen.empties, graph_gen.nested, graph_gen.multi);
    end
    hsl_tb_log::check(mapped * 2 > reads, $sformatf("only %0d of %0d reads mapped", mapped, reads));

    // directed cases
    walk_case = cases.line();
    check_image(walk_case.graph, "line");
    default_params = new();
    check_path(check_model(walk_case.graph, walk_case.tile, default_params, "line"),
               walk_case.expected_path, "line");
    for (int bin = 0; bin < 2; bin++) begin
      string name = $sformatf("partition bin %0d", bin);
      walk_case = cases.partition(bin);
      check_image(walk_case.graph, name);
      hsl_tb_log::equal(walk_case.graph.vertices.size(), bin ? 10 : 6, {name, ": vertices"});
      begin
        int total = 0;
        foreach (walk_case.graph.vertices[v]) total += walk_case.graph.length(v);
        hsl_tb_log::equal(total - (bin ? 3 : 8), 35, {name, ": bases along one haplotype"});
      end
      hsl_tb_log::equal(walk_case.tile.anchors.size(), walk_case.expected_path.size(), {
                        name, ": one anchor per vertex of at least 3 bp"});
      foreach (walk_case.tile.anchors[n])
      if (n < walk_case.expected_path.size())
        hsl_tb_log::equal(walk_case.tile.anchors[n].vertex, walk_case.expected_path[n], {
                          name, ": anchored vertex"});
      check_path(check_model(walk_case.graph, walk_case.tile, default_params, name),
                 walk_case.expected_path, name);
    end
    check_scoreboard(random);
    walk_case = cases.three_path();
    check_image(walk_case.graph, "three-path bubble");
    begin
      hsl_job_params params = new();
      hsl_record rec;
      params.kgc = 4;
      rec = check_model(walk_case.graph, walk_case.tile, params, "three-path bubble");
      check_path(rec, walk_case.expected_path, "three-path bubble");
      foreach (rec.pairs[n])
      if (rec.pairs[n].bubble)
        hsl_tb_log::equal(rec.pairs[n].bridge, 2, "three-path bubble: S3 is the bridge");
    end

    $display("top_gen_selftest: %0d reads, %0d mapped, %0d checks", reads, mapped,
             hsl_tb_log::checks);
    report();
  endtask

  task automatic report();
    if (hsl_tb_log::errors == 0 && hsl_tb_log::checks > 0) $display("PASS top_gen_selftest");
    else
      $display(
          "FAIL top_gen_selftest: %0d of %0d checks failed", hsl_tb_log::errors, hsl_tb_log::checks
      );
    $finish;
  endtask

  initial run();

endmodule
