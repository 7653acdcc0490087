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

  task automatic run();
    hsl_tb_bin_knobs knobs = new();
    hsl_tb_job_knobs job_knobs = new();
    hsl_tb_cases cases;
    hsl_tb_case walk_case;
    hsl_job_params default_params;
    int reads = 0;
    int mapped = 0;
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
    if (hsl_tb_log::errors == 0 && hsl_tb_log::checks > 0) $display("PASS top_gen_selftest");
    else
      $display(
          "FAIL top_gen_selftest: %0d of %0d checks failed", hsl_tb_log::errors, hsl_tb_log::checks
      );
    $finish;
  endtask

  initial run();

endmodule
