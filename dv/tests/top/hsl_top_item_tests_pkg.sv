// End-to-end tests of long alignment items, mode changes and chain-table overflow.
package hsl_top_item_tests_pkg;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;
  import hsl_top_tests_pkg::*;
  import hsl_top_path_tests_pkg::*;
  import hsl_top_error_tests_pkg::roomy_split;

  localparam int EDIT_SUB = 0;
  localparam int EDIT_INS = 1;
  localparam int EDIT_DEL = 2;
  localparam int FIRST_SPAN = 24;  // first anchor of a step tile
  localparam int STEP_SPAN = 20;  // anchor that ends each step item
  localparam int END_SPAN = 60;  // anchors on the ends of a bridge
  localparam int SLACK_MAX = 65535;

  // An edit placed by item and by path position inside the item.
  typedef struct {
    int item;
    int kind;
    int position;
    int length;
  } item_edit;

  item_edit no_edits[$];
  int no_lengths[$];

  // ==========================================================================
  // DESIGNED READS
  // ==========================================================================

  // A read along a walk of the bin with edits at haplotype positions and anchors at
  // chosen places. An insertion goes before its haplotype base.
  class hsl_tb_designed_read;
    hsl_tb_random random;
    hsl_bin_graph graph;
    int walk[$];
    int start_of[int];  // haplotype position of the first base of each walk vertex
    byte unsigned haplotype[$];
    int substituted[int];  // base added modulo 4
    int inserted[int];
    int deleted[int];
    hsl_anchor anchors[$];

    function new(hsl_tb_random random, hsl_bin_graph graph, int walk[$]);
      this.random = random;
      this.graph  = graph;
      this.walk   = walk;
      foreach (walk[w]) begin
        start_of[walk[w]] = haplotype.size();
        foreach (graph.vertices[walk[w]].bases[n])
        haplotype.push_back(graph.vertices[walk[w]].bases[n]);
      end
    endfunction

    function int position(int vertex, int offset);
      return start_of[vertex] + offset;
    endfunction

    function void edit(int kind, int at, int length = 1);
      case (kind)
        EDIT_SUB: for (int n = 0; n < length; n++) substituted[at+n] = random.range(1, 3);
        EDIT_INS: inserted[at] = length;
        default:  deleted[at] = length;
      endcase
    endfunction

    function void anchor(int vertex, int r_end, int span);
      hsl_anchor new_anchor = new(vertex, r_end, 0, span);
      anchors.push_back(new_anchor);
    endfunction

    // Applies the edits and gives each anchor its query end. An anchor whose bases are
    // not kept exactly in the query is a fault of the test.
    function hsl_tile build(int read_id);
      hsl_tile tile = new();
      int query_of[int];
      int skip = 0;
      tile.read_id = read_id;
      for (int h = 0; h <= haplotype.size(); h++) begin
        if (inserted.exists(h)) repeat (inserted[h]) tile.query.push_back(random.base());
        if (h == haplotype.size()) break;
        if (deleted.exists(h)) skip = deleted[h];
        if (skip > 0) begin
          skip--;
          continue;
        end
        query_of[h] = tile.query.size();
        tile.query.push_back(substituted.exists(h
                             ) ? byte'((haplotype[h] + substituted[h]) % 4) : haplotype[h]);
      end
      foreach (anchors[a]) begin
        int last = start_of[anchors[a].vertex] + anchors[a].r_end - 1;
        int first = last - anchors[a].span + 1;
        for (int h = first; h <= last; h++)
        if (!query_of.exists(
                h
            ) || substituted.exists(
                h
            ) || query_of[h] != query_of[first] + h - first || (h > first && inserted.exists(
                h
            )))
          $fatal(1, "read %0h: anchor %0d covers an edit at haplotype position %0d", read_id, a, h);
        tile.add_anchor(anchors[a].vertex, anchors[a].r_end, query_of[last] + 1, anchors[a].span);
      end
      return tile;
    endfunction
  endclass

  // ==========================================================================
  // SHARED STEPS
  // ==========================================================================

  function automatic void random_bases(hsl_tb_random random, int length,
                                       output byte unsigned bases[$]);
    bases.delete();
    repeat (length) bases.push_back(random.base());
  endfunction

  // A line of vertices of the given lengths, joined in order. Returns the first ID.
  function automatic int add_line(hsl_tb_random random, hsl_bin_graph graph, int lengths[$]);
    int first = graph.vertices.size();
    foreach (lengths[n]) begin
      byte unsigned bases[$];
      random_bases(random, lengths[n], bases);
      void'(graph.add_vertex(bases));
      if (n > 0) graph.add_edge(first + n - 1, first + n);
    end
    return first;
  endfunction

  // Anchor-to-anchor items on one vertex: a first anchor of FIRST_SPAN bases at its start,
  // then one item per length, each ending in an anchor of STEP_SPAN bases. Edits are
  // placed by path position in their item and must stay clear of its closing anchor.
  function automatic hsl_tile step_tile(hsl_tb_random random, hsl_bin_graph graph, int vertex,
                                        int lengths[$], item_edit edits[$], int read_id);
    int walk[$] = '{vertex};
    hsl_tb_designed_read read = new(random, graph, walk);
    int r_end = FIRST_SPAN;
    int item_start[$];
    read.anchor(vertex, FIRST_SPAN, FIRST_SPAN);
    foreach (lengths[n]) begin
      item_start.push_back(r_end);
      r_end += lengths[n];
      if (r_end > graph.length(vertex)) $fatal(1, "step items pass the end of vertex %0d", vertex);
      read.anchor(vertex, r_end, STEP_SPAN);
    end
    foreach (edits[e]) begin
      int last = edits[e].position + ((edits[e].kind == EDIT_INS) ? 0 : edits[e].length);
      if (last > lengths[edits[e].item] - STEP_SPAN)
        $fatal(1, "edit %0d reaches the anchor of item %0d", e, edits[e].item);
      read.edit(edits[e].kind, read.position(vertex, item_start[edits[e].item] + edits[e].position),
                edits[e].length);
    end
    return read.build(read_id);
  endfunction

  // A bridge component: an end vertex of END_SPAN bases, a line of interior vertices and
  // another end vertex, each end fully anchored. The bridge item is the interior line
  // against the query between the anchors, so edits are placed by position in it.
  function automatic hsl_tile bridge_tile(hsl_tb_random random, hsl_bin_graph graph,
                                          int interior[$], item_edit edits[$], int read_id);
    int lengths[$];
    int first;
    int walk[$];
    hsl_tb_designed_read read;
    lengths.push_back(END_SPAN);
    foreach (interior[n]) lengths.push_back(interior[n]);
    lengths.push_back(END_SPAN);
    first = add_line(random, graph, lengths);
    foreach (lengths[n]) walk.push_back(first + n);
    read = new(random, graph, walk);
    read.anchor(first, END_SPAN, END_SPAN);
    read.anchor(first + lengths.size() - 1, END_SPAN, END_SPAN);
    foreach (edits[e]) read.edit(edits[e].kind, END_SPAN + edits[e].position, edits[e].length);
    return read.build(read_id);
  endfunction

  // Base sequence of a listed allele and the vertex IDs it was given.
  class hsl_tb_allele;
    byte unsigned bases[$];
    int lengths[$];
    int vertices[$];
  endclass

  // A listed bubble between two end vertices of END_SPAN bases, with the alleles' bases
  // cut into vertices of the given lengths. The read takes allele carried, with edits
  // placed by position in the allele, and is anchored on both ends.
  function automatic hsl_tile bubble_tile(hsl_tb_random random, hsl_bin_graph graph,
                                          hsl_tb_allele alleles[$], int carried, int first_row,
                                          item_edit edits[$], int read_id);
    byte unsigned bases[$];
    int entry;
    int exit_vertex;
    int walk[$];
    hsl_bubble bubble;
    hsl_tb_designed_read read;
    random_bases(random, END_SPAN, bases);
    entry = graph.add_vertex(bases);
    foreach (alleles[a]) begin
      int offset = 0;
      alleles[a].vertices.delete();
      foreach (alleles[a].lengths[n]) begin
        byte unsigned piece[$];
        for (int m = 0; m < alleles[a].lengths[n]; m++) piece.push_back(alleles[a].bases[offset+m]);
        offset += alleles[a].lengths[n];
        alleles[a].vertices.push_back(graph.add_vertex(piece));
      end
    end
    random_bases(random, END_SPAN, bases);
    exit_vertex = graph.add_vertex(bases);
    bubble = graph.add_bubble(entry, exit_vertex, first_row);
    foreach (alleles[a]) begin
      int chain_of[$] = alleles[a].vertices;
      graph.add_edge(entry, chain_of[0]);
      for (int n = 0; n + 1 < chain_of.size(); n++) graph.add_edge(chain_of[n], chain_of[n+1]);
      graph.add_edge(chain_of[chain_of.size()-1], exit_vertex);
      bubble.add_path(chain_of);
    end
    walk.push_back(entry);
    foreach (alleles[carried].vertices[n]) walk.push_back(alleles[carried].vertices[n]);
    walk.push_back(exit_vertex);
    read = new(random, graph, walk);
    read.anchor(entry, END_SPAN, END_SPAN);
    read.anchor(exit_vertex, END_SPAN, END_SPAN);
    foreach (edits[e]) read.edit(edits[e].kind, END_SPAN + edits[e].position, edits[e].length);
    return read.build(read_id);
  endfunction

  // An allele cut into vertices of the given lengths, of random bases or a copy of
  // another allele's first bases with substitutions.
  function automatic hsl_tb_allele new_allele(hsl_tb_random random, int lengths[$],
                                              hsl_tb_allele source = null);
    hsl_tb_allele allele = new();
    int total = 0;
    allele.lengths = lengths;
    foreach (lengths[n]) total += lengths[n];
    if (source == null) random_bases(random, total, allele.bases);
    else for (int n = 0; n < total; n++) allele.bases.push_back(source.bases[n]);
    return allele;
  endfunction

  function automatic void substitute_allele(hsl_tb_random random, hsl_tb_allele allele,
                                            int positions[$]);
    foreach (positions[n])
    allele.bases[positions[n]] = byte'((allele.bases[positions[n]] + random.range(1, 3)) % 4);
  endfunction

  // Item sizes of the model's record, for the log.
  function automatic void report_items(hsl_tb_job job, string name);
    foreach (job.tiles[t]) begin
      hsl_record rec = model_record(job, t);
      string sizes = "";
      foreach (rec.items[n])
      sizes = {
        sizes,
        $sformatf(
            " %0d/%0d%s",
            rec.items[n].q_len,
            rec.items[n].path_seq.size(),
            rec.items[n].overflow ? "o" : ""
        )
      };
      $display("%s job %0h tile %0d: penalty %0d, flags %b, items (query/path)%s", name, job.tag,
               t, rec.penalty, rec.flags, sizes);
    end
  endfunction

  // Largest item side of the model's record and whether any item overflowed.
  function automatic int longest_item(hsl_record rec);
    int longest = 0;
    foreach (rec.items[n]) begin
      if (rec.items[n].q_len > longest) longest = rec.items[n].q_len;
      if (rec.items[n].path_seq.size() > longest) longest = rec.items[n].path_seq.size();
    end
    return longest;
  endfunction

  // True when a pair of the record sends several paths to edit-distance mode.
  function automatic bit uses_edit_mode(hsl_record rec);
    if (rec.ir_overflow) return 0;
    foreach (rec.pairs[n]) if (rec.pairs[n].paths.size() > 1) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // LONG ITEMS
  // ==========================================================================

  // Items of up to the specification's 2,048 bases per side and just past it, with long
  // exact stretches and edits at and around the 64-base chunk and 128-base word
  // boundaries, sides of very different lengths and items that end on a word end. Step
  // items run in one job, bridges in a second and long bubble alleles in a third.
  class top_long_items extends hsl_tb_test;
    function new();
      super.new("top_long_items");
      watchdog_cycles = 6_000_000;
    endfunction

    // Anchor-to-anchor items on vertices of 1,024 bases.
    function hsl_tb_job step_job(hsl_tb_env env);
      hsl_bin_graph graph = new();
      hsl_tb_job job;
      int first;
      int tile_count = 6;
      int lengths[$];
      repeat (tile_count) lengths.push_back(1024);
      first = add_line(env.random, graph, lengths);
      job   = env.new_job(env.default_params(), graph);

      // substitutions at the chunk and lane window edges
      job.add_tile(step_tile(
                   env.random,
                   graph,
                   first,
                   '{200, 200, 200, 200, 200},
                   '{
                       '{0, EDIT_SUB, 63, 1},
                       '{1, EDIT_SUB, 64, 1},
                       '{2, EDIT_SUB, 111, 1},
                       '{3, EDIT_SUB, 112, 1},
                       '{4, EDIT_SUB, 113, 1}
                   },
                   32'h4C49_0000
                   ));
      job.add_tile(step_tile(
                   env.random,
                   graph,
                   first + 1,
                   '{200, 200, 200, 200, 200},
                   '{
                       '{0, EDIT_SUB, 127, 1},
                       '{1, EDIT_SUB, 128, 1},
                       '{2, EDIT_SUB, 63, 2},
                       '{3, EDIT_SUB, 111, 3},
                       '{4, EDIT_SUB, 15, 2}
                   },
                   32'h4C49_0001
                   ));

      // indels that put the two sides on different chunks
      job.add_tile(step_tile(
                   env.random,
                   graph,
                   first + 2,
                   '{200, 200, 200, 200, 200},
                   '{
                       '{0, EDIT_DEL, 64, 1},
                       '{1, EDIT_INS, 64, 1},
                       '{2, EDIT_DEL, 112, 1},
                       '{2, EDIT_INS, 114, 1},
                       '{3, EDIT_DEL, 126, 3},
                       '{4, EDIT_INS, 127, 2}
                   },
                   32'h4C49_0002
                   ));

      // items ending on a word end, and one base either side of it
      job.add_tile(step_tile(
                   env.random,
                   graph,
                   first + 3,
                   '{128, 256, 384, 127, 105},
                   '{
                       '{0, EDIT_SUB, 100, 1},
                       '{1, EDIT_INS, 127, 1},
                       '{2, EDIT_SUB, 255, 2},
                       '{3, EDIT_SUB, 63, 1},
                       '{4, EDIT_SUB, 64, 1}
                   },
                   32'h4C49_0003
                   ));

      // one exact extension over the whole vertex, and gaps of 8 to 16 bases
      job.add_tile(step_tile(env.random, graph, first + 4, '{1000}, no_edits, 32'h4C49_0004));
      job.add_tile(step_tile(
                   env.random,
                   graph,
                   first + 5,
                   '{240, 240, 240, 240},
                   '{
                       '{0, EDIT_DEL, 60, 8},
                       '{1, EDIT_INS, 100, 8},
                       '{2, EDIT_DEL, 112, 16},
                       '{3, EDIT_INS, 127, 12}
                   },
                   32'h4C49_0005
                   ));
      return job;
    endfunction

    // Bridges of up to 2,049 bases per side across interior vertices. gamma is 0 and the
    // slack is the largest, so that sides of very different lengths are still bridged.
    function hsl_tb_job bridge_job(hsl_tb_env env);
      hsl_bin_graph graph = new();
      hsl_job_params params = env.default_params();
      hsl_tb_job job;
      hsl_tile tiles[$];
      params.gamma = 0;
      params.slack = SLACK_MAX;
      params.x = 3;
      params.o1 = 5;
      params.e1 = 2;
      params.o2 = 20;
      params.e2 = 1;

      // 2,048 bases on both sides, exact and with edits at the vertex joint and the last base
      tiles.push_back(bridge_tile(env.random, graph, '{1024, 1024}, no_edits, 32'h4C49_0100));
      tiles.push_back(bridge_tile(
                      env.random,
                      graph,
                      '{1024, 1024},
                      '{
                          '{0, EDIT_SUB, 63, 1},
                          '{0, EDIT_SUB, 1023, 2},
                          '{0, EDIT_SUB, 1087, 1},
                          '{0, EDIT_SUB, 2047, 1}
                      },
                      32'h4C49_0101
                      ));

      // one base past the limit on both sides, on the query side and on the path side
      tiles.push_back(bridge_tile(env.random, graph, '{1024, 1024, 1}, no_edits, 32'h4C49_0102));
      tiles.push_back(bridge_tile(
                      env.random, graph, '{1024, 1024}, '{'{0, EDIT_INS, 1500, 1}}, 32'h4C49_0103));
      tiles.push_back(bridge_tile(
                      env.random, graph, '{1024, 1024, 1}, '{'{0, EDIT_DEL, 700, 1}}, 32'h4C49_0104
                      ));

      // 2,047 path bases against 2,048 query bases, the extra one at the very end
      tiles.push_back(bridge_tile(
                      env.random, graph, '{1024, 1023}, '{'{0, EDIT_INS, 2047, 1}}, 32'h4C49_0105));

      // sides of very different lengths
      tiles.push_back(bridge_tile(
                      env.random, graph, '{1024, 476}, '{'{0, EDIT_DEL, 700, 100}}, 32'h4C49_0106));
      tiles.push_back(bridge_tile(
                      env.random, graph, '{300}, '{'{0, EDIT_INS, 150, 1000}}, 32'h4C49_0107));
      tiles.push_back(bridge_tile(
                      env.random, graph, '{1024, 276}, '{'{0, EDIT_DEL, 150, 1000}}, 32'h4C49_0108
                      ));
      tiles.push_back(bridge_tile(
                      env.random, graph, '{640}, '{'{0, EDIT_DEL, 64, 20}}, 32'h4C49_0109));

      // one word exactly, and one base more
      tiles.push_back(bridge_tile(env.random, graph, '{128}, '{'{0, EDIT_SUB, 64, 1}}, 32'h4C49_010A
                      ));
      tiles.push_back(bridge_tile(
                      env.random, graph, '{129}, '{'{0, EDIT_SUB, 128, 1}}, 32'h4C49_010B));

      // sides that end on a chunk end inside a word, the last base changed
      tiles.push_back(bridge_tile(env.random, graph, '{64}, '{'{0, EDIT_SUB, 63, 1}}, 32'h4C49_010F
                      ));
      tiles.push_back(bridge_tile(
                      env.random,
                      graph,
                      '{192},
                      '{'{0, EDIT_SUB, 127, 1}, '{0, EDIT_SUB, 191, 1}},
                      32'h4C49_0110
                      ));

      // an empty side against 12 bases, and 2,049 query bases against none
      tiles.push_back(bridge_tile(
                      env.random, graph, no_lengths, '{'{0, EDIT_INS, 0, 12}}, 32'h4C49_010C));
      tiles.push_back(bridge_tile(env.random, graph, '{12}, '{'{0, EDIT_DEL, 0, 12}}, 32'h4C49_010D
                      ));
      tiles.push_back(bridge_tile(
                      env.random, graph, no_lengths, '{'{0, EDIT_INS, 0, 2049}}, 32'h4C49_010E));

      job = env.new_job(params, graph);
      foreach (tiles[t]) job.add_tile(tiles[t]);
      return job;
    endfunction

    // Listed bubbles whose alleles are long edit-distance items.
    function hsl_tb_job bubble_job(hsl_tb_env env);
      hsl_bin_graph graph = new();
      hsl_job_params params = env.default_params();
      hsl_tb_job job;
      hsl_tile tiles[$];
      hsl_tb_allele alleles[$];
      hsl_tb_allele base_allele;
      params.x  = 5;
      params.o1 = 8;
      params.e1 = 3;
      params.o2 = 20;
      params.e2 = 1;

      // 2,048 bases against 2,049: the read takes the shorter, then the longer, whose
      // edit-distance items all overflow, so the path distance picks the shorter
      for (int carried = 0; carried < 2; carried++) begin
        alleles.delete();
        alleles.push_back(new_allele(env.random, '{1024, 1024}));
        alleles.push_back(new_allele(env.random, '{1024, 1024, 1}));
        tiles.push_back(bubble_tile(
                        env.random,
                        graph,
                        alleles,
                        carried,
                        carried * (env.rows - 1),
                        no_edits,
                        32'h4C49_0200 + carried
                        ));
      end

      // two alleles of 1,000 bases that differ at chunk edges, the read with one more change
      alleles.delete();
      base_allele = new_allele(env.random, '{1000});
      alleles.push_back(base_allele);
      alleles.push_back(new_allele(env.random, '{1000}, base_allele));
      substitute_allele(env.random, alleles[1], '{64, 111, 128, 500});
      tiles.push_back(bubble_tile(
                      env.random, graph, alleles, 1, 0, '{'{0, EDIT_SUB, 113, 1}}, 32'h4C49_0202));

      // prefixes of 640 and 600 bases, 360 and 400 edits away from the read's allele
      alleles.delete();
      base_allele = new_allele(env.random, '{1000});
      alleles.push_back(base_allele);
      alleles.push_back(new_allele(env.random, '{640}, base_allele));
      alleles.push_back(new_allele(env.random, '{600}, base_allele));
      tiles.push_back(bubble_tile(
                      env.random, graph, alleles, 0, env.rows / 2, no_edits, 32'h4C49_0203));

      job = env.new_job(params, graph);
      foreach (tiles[t]) job.add_tile(tiles[t]);
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      int overflowed = 0;
      int at_limit = 0;
      jobs.push_back(step_job(env));
      jobs.push_back(bridge_job(env));
      jobs.push_back(bubble_job(env));
      foreach (jobs[n]) begin
        report_items(jobs[n], name);
        foreach (jobs[n].tiles[t]) begin
          hsl_record rec = model_record(jobs[n], t);
          hsl_tb_log::check(
              !rec.flags[FLAG_UNMAPPED] && rec.chain_count >= 1, $sformatf(
              "%s job %0d tile %0d: the model does not map the designed read", name, n, t));
          if (rec.flags[FLAG_OVERFLOW]) overflowed++;
          if (longest_item(rec) == ITEM_MAX_BASES) at_limit++;
        end
      end
      $display("%s: %0d tiles with an item of exactly %0d bases, %0d tiles with an overflowed item",
               name, at_limit, ITEM_MAX_BASES, overflowed);
      hsl_tb_log::check(at_limit >= 3 && overflowed >= 3, {
                        name, ": the model does not reach and pass the item limit"});
      run_jobs(env, jobs, name, 5_000_000);
    endtask
  endclass
  // ==========================================================================
  // MODE CHANGES
  // ==========================================================================

  // One job whose tiles alternate between tiles that need edit-distance mode and tiles
  // that do not, so the array goes from chaining to edit distance, to chaining and to
  // alignment on some tiles and straight from chaining to alignment on the others, with
  // items from a few bases to 2,000. Three random jobs follow it in the same submission.
  class top_mode_mix extends hsl_tb_test;
    localparam int TRIES = 40;

    function new();
      super.new("top_mode_mix");
      watchdog_cycles = 6_000_000;
    endfunction

    // A generator read whose graph chaining needs edit-distance mode.
    function hsl_tile edit_read(hsl_tb_env env, hsl_tb_job job, hsl_tb_read_gen read_gen,
                                int min_length, int max_length, int read_id);
      job.params.ir_banks = job.ir_banks;
      for (int attempt = 0; attempt < TRIES; attempt++) begin
        hsl_tb_read read = read_gen.sample(
            job.graph, env.random.range(min_length, max_length), read_id
        );
        hsl_model model = new(job.params, job.graph);
        if (uses_edit_mode(model.map_tile(read.tile))) return read.tile;
      end
      hsl_tb_log::fail(
          $sformatf("%s: no read of %0d to %0d bases crosses a bubble", name, min_length, max_length
          ));
      return read_gen.sample(job.graph, max_length, read_id).tile;
    endfunction

    function hsl_tb_job mixed_job(hsl_tb_env env);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_bin_graph graph = dense_bin(env, 16, 80);
      hsl_tb_job job = env.new_job(env.default_params(), graph);
      hsl_tb_allele alleles[$];
      hsl_tile directed[$];
      int long_vertex;
      int lengths[$] = '{1024, 1024};
      roomy_split(env, job);

      // long components after the generator's backbone
      long_vertex = add_line(env.random, graph, lengths);
      directed.push_back(step_tile(
                         env.random,
                         graph,
                         long_vertex,
                         '{300, 300, 380},
                         '{'{0, EDIT_SUB, 63, 1}, '{1, EDIT_INS, 128, 2}, '{2, EDIT_DEL, 112, 1}},
                         32'h4D4D_0001
                         ));
      directed.push_back(bridge_tile(
                         env.random,
                         graph,
                         '{1024, 900},
                         '{'{0, EDIT_SUB, 127, 1}, '{0, EDIT_DEL, 1024, 2}},
                         32'h4D4D_0003
                         ));
      alleles.push_back(new_allele(env.random, '{700}));
      alleles.push_back(new_allele(env.random, '{700}, alleles[0]));
      substitute_allele(env.random, alleles[1], '{63, 64, 300});
      alleles.push_back(new_allele(env.random, '{12}));
      directed.push_back(bubble_tile(
                         env.random, graph, alleles, 1, env.rows - 1, no_edits, 32'h4D4D_0004));
      directed.push_back(step_tile(
                         env.random, graph, long_vertex + 1, no_lengths, no_edits, 32'h4D4D_0005));
      directed.push_back(step_tile(
                         env.random,
                         graph,
                         long_vertex + 1,
                         '{40, 900, 40},
                         '{'{1, EDIT_SUB, 111, 1}, '{1, EDIT_SUB, 640, 1}},
                         32'h4D4D_0007
                         ));

      // edit-distance tiles between the directed ones, the bubble tile among them
      job.add_tile(edit_read(env, job, read_gen, 200, 400, 32'h4D4D_0000));
      job.add_tile(directed[0]);
      job.add_tile(edit_read(env, job, read_gen, 2000, 2500, 32'h4D4D_0002));
      job.add_tile(directed[1]);
      job.add_tile(directed[2]);
      job.add_tile(directed[3]);
      job.add_tile(edit_read(env, job, read_gen, 150, 600, 32'h4D4D_0006));
      job.add_tile(directed[4]);
      job.add_tile(edit_read(env, job, read_gen, 1000, 1500, 32'h4D4D_0008));
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      int switches = 0;
      bit last_edit = 0;
      string pattern = "";
      jobs.push_back(mixed_job(env));
      foreach (jobs[0].tiles[t]) begin
        hsl_record rec = model_record(jobs[0], t);
        bit edit = uses_edit_mode(rec);
        hsl_tb_log::check(!rec.ir_overflow, $sformatf(
                          "%s: the model overflows the IR half on tile %0d", name, t));
        pattern = {pattern, edit ? " E" : " -"};
        if (t > 0 && edit != last_edit) switches++;
        last_edit = edit;
      end
      report_items(jobs[0], name);
      $display("%s: edit-distance mode by tile%s, %0d changes", name, pattern, switches);
      hsl_tb_log::check(switches >= 6, {name, ": the tiles do not alternate between the modes"});

      for (int n = 0; n < 3; n++) begin
        jobs.push_back(random_job(env, 3, 100, 3000));
        roomy_split(env, jobs[n+1]);
        foreach (jobs[n+1].tiles[t]) void'(model_record(jobs[n+1], t));
      end
      run_jobs(env, jobs, name, 5_000_000);
    endtask
  endclass

  // ==========================================================================
  // CHAIN-TABLE OVERFLOW
  // ==========================================================================

  // A line of one-anchor vertices with one IR bank per half, so that the links, the chain
  // table and the pair list fill the lower half while more than half of the chains are
  // still to come. The tile must end with IR_OVERFLOW, so the chain stream to the path
  // finder is closed, and a clean tile on the same bin follows. The first job keeps the
  // path finder idle (G = 0 and one base between the vertices in the read), the second
  // gives it a search per pair.
  class top_chain_overflow extends hsl_tb_test;
    localparam int VERTEX_BASES = 24;

    function new();
      super.new("top_chain_overflow");
      watchdog_cycles = 3_000_000;
    endfunction

    function hsl_tile line_read(hsl_tb_env env, hsl_bin_graph graph, int count, bit gapped,
                                int read_id);
      int walk[$];
      hsl_tb_designed_read read;
      for (int v = 0; v < count; v++) walk.push_back(v);
      read = new(env.random, graph, walk);
      for (int v = 0; v < count; v++) begin
        read.anchor(v, VERTEX_BASES, VERTEX_BASES);
        if (gapped && v > 0) read.edit(EDIT_INS, read.position(v, 0));
      end
      return read.build(read_id);
    endfunction

    function hsl_tb_job overflow_job(hsl_tb_env env, bit searched);
      hsl_bin_graph graph = new();
      hsl_tb_job job;
      int chains = (env.rows == 16) ? 600 : 160;
      int lengths[$];
      int lower_words = ((env.rows == 16) ? 1024 : 256) / 2;
      int first_half;
      repeat (chains) lengths.push_back(VERTEX_BASES);
      void'(add_line(env.random, graph, lengths));
      job = single_job(env, graph,
                       line_read(env, graph, chains, !searched, 32'h4346_0000 + searched), 4, 1);
      job.add_tile(line_read(env, graph, 12, !searched, 32'h4346_0010 + searched));
      job.max_gap = searched ? 5000 : 0;
      job.anchor_banks = 4;
      job.ir_banks = 1;
      job.seq_banks = 2;
      job.topo_banks = 9;

      // links, then a chain word and a pair word per chain after the first (K_gc 1)
      first_half = (chains + 3) / 4 + chains / 2 + (chains / 2 - 1);
      $display("%s: %0d chains, %0d lower-half words by the middle chain, %0d in the half", name,
               chains, first_half, lower_words);
      hsl_tb_log::check(first_half > lower_words, {
                        name, ": the lower IR half does not fill in the first half of the chains"});
      return job;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_job jobs[$];
      jobs.push_back(overflow_job(env, 0));
      jobs.push_back(overflow_job(env, 1));
      foreach (jobs[n]) begin
        hsl_record overflowed = model_record(jobs[n], 0);
        hsl_record clean = model_record(jobs[n], 1);
        hsl_tb_log::check(overflowed.ir_overflow, $sformatf(
                          "%s job %0d: the model does not overflow the IR half", name, n));
        hsl_tb_log::check(!clean.ir_overflow && clean.chain_count > 0, $sformatf(
                          "%s job %0d: the model does not map the clean tile", name, n));
      end
      run_jobs(env, jobs, name, 2_500_000);
    endtask
  endclass
endpackage
