// End-to-end tests of early tile ends, late prefetch bursts, long path records and shared predecessors.
package hsl_top_review_tests_pkg;
  import hsl_model_pkg::*;
  import hsl_tb_pkg::*;
  import hsl_top_tests_pkg::*;
  import hsl_top_path_tests_pkg::single_job;
  import hsl_top_path_tests_pkg::model_record;
  import hsl_top_error_tests_pkg::abort;
  import hsl_top_error_tests_pkg::copy_params;
  import hsl_top_error_tests_pkg::roomy_split;
  import hsl_top_error_tests_pkg::reads_job;
  import hsl_top_item_tests_pkg::add_line;

  localparam int MODE_ALIGN = 1;
  localparam int MODE_EDIT = 2;
  localparam int JOB_ABORTED = 4;
  localparam int ERR_ABORTED = 8'h30;
  localparam int CLASS_NONE = 0;

  // ==========================================================================
  // SHARED STEPS
  // ==========================================================================

  // Edit-distance items the filter hands over for a tile: every path of every pair of more
  // than one path, none for a tile that overflows its IR half.
  function automatic int edit_items(hsl_record rec);
    int count = 0;
    if (rec.ir_overflow) return 0;
    foreach (rec.pairs[p]) if (rec.pairs[p].paths.size() > 1) count += rec.pairs[p].paths.size();
    return count;
  endfunction

  function automatic int intake(int mode);
    return (mode == MODE_EDIT) ? hsl_tb_row_pkg::edit_intake.size() :
        hsl_tb_row_pkg::align_intake.size();
  endfunction

  function automatic string mode_name(int mode);
    return (mode == MODE_EDIT) ? "edit distance" : "alignment";
  endfunction

  // A job of one tile on the placed image of another job, with its split and settings.
  function automatic hsl_tb_job image_job(hsl_tb_env env, hsl_tb_job image, hsl_tile tile);
    hsl_tb_job job = env.new_job(copy_params(image.params), image.graph);
    tile.read_id = 32'h5EED_0000 + job.tag;
    job.add_tile(tile);
    job.bin_address = image.bin_address;
    job.bin_size = image.bin_size;
    job.generation = image.generation;
    job.anchor_banks = image.anchor_banks;
    job.ir_banks = image.ir_banks;
    job.seq_banks = image.seq_banks;
    job.topo_banks = image.topo_banks;
    void'(model_record(job, 0));
    job.place(env.mem, env.alloc, env.monitor, 1);
    return job;
  endfunction

  // ==========================================================================
  // EARLY TILE ENDS
  // ==========================================================================

  // Tiles that end while the filter's item sources have reads in flight, each followed by a
  // normal tile that must equal the model: an abort in the middle of alignment mode and in the
  // middle of edit-distance mode, a record area that fills while alignment items are still
  // being handed over, and path records that overflow the IR half after pairs of several
  // paths were written, so that the tile gets no edit-distance item.
  class top_early_end extends hsl_tb_test;
    int half_words;

    function new();
      super.new("top_early_end");
      watchdog_cycles = 8_000_000;
    endfunction

    // Listed bubbles of two to four short alleles, read end to end with 15-mer anchors, so
    // that both modes have many short items.
    function hsl_bin_graph short_bin(hsl_tb_env env, int bubbles);
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      return graph_gen.build_short(bubbles, 24, 40, 1, 14);
    endfunction

    function hsl_tile short_read(hsl_tb_env env, hsl_bin_graph graph, int length, int read_id);
      hsl_tb_read_gen read_gen = new(env.random);
      hsl_tb_read read;
      read_gen.kmer = 15;
      read = read_gen.sample(graph, length, read_id);
      return read.tile;
    endfunction

    // Waits until the array is in the mode with at least a quarter of the tile's items of
    // that mode handed over, then aborts the job. The abort counts as landed in the mode only
    // if the register write completed before the filter had handed over the last item.
    task abort_in_mode(hsl_tb_env env, hsl_tb_job job, int mode, int items, string where);
      int first = intake(mode);
      int handed_before;
      int handed_after;
      longint start = env.ctrl.cycle;
      bit reached = 0;
      while (!reached && env.ctrl.cycle - start < 1_000_000) begin
        @(posedge env.ctrl.clk);
        reached = hsl_tb_row_pkg::current_mode == mode && intake(mode) - first >= (items + 3) / 4;
      end
      hsl_tb_log::check(
          reached, $sformatf(
          "%s: a quarter of the %0d %s items never handed over", where, items, mode_name(mode)));
      handed_before = intake(mode) - first;
      abort(env, job.sq_index);
      handed_after = intake(mode) - first;
      $display("%s: abort written with %0d of %0d items handed over, done with %0d, mode %0d",
               where, handed_before, items, handed_after, hsl_tb_row_pkg::current_mode);
      hsl_tb_log::check(
          handed_after < items, $sformatf(
          "%s: every %s item was handed over before the abort landed", where, mode_name(mode)));
    endtask

    // Abort of a job of one short-bubble tile in the given mode, then a job of one normal tile.
    task abort_case(hsl_tb_env env, hsl_tb_job image, int mode);
      string where = $sformatf("%s (abort in %s)", name, mode_name(mode));
      hsl_tb_job victim = image_job(env, image, short_read(env, image.graph, 1500, 0));
      hsl_tb_job after = image_job(env, image, short_read(env, image.graph, 600, 0));
      hsl_record rec = model_record(victim, 0);
      int items = (mode == MODE_EDIT) ? edit_items(rec) : rec.items.size();
      $display("%s: %0d edit-distance and %0d alignment items in the aborted tile", where,
               edit_items(rec), rec.items.size());
      hsl_tb_log::check(!rec.ir_overflow && items >= 40, $sformatf(
                        "%s: the aborted tile has %0d items of the mode", where, items));
      env.submit('{victim});
      abort_in_mode(env, victim, mode, items, where);
      victim.expect_job(JOB_ABORTED, ERR_ABORTED, CLASS_NONE, 0);
      env.submit('{after});
      env.collect('{victim, after}, where, 2_000_000);
    endtask

    // Read along a line with a substitution every six bases, as in the record area test.
    function hsl_tile line_read(hsl_tb_env env, hsl_bin_graph graph, int substitutions,
                                int read_id);
      hsl_tb_cases cases = new(env.random);
      bit substituted[int];
      bit anchored[int];
      int walk[$];
      hsl_tile tile;
      foreach (graph.vertices[v]) begin
        walk.push_back(v);
        anchored[v] = 1;
      end
      for (int n = 0; n < substitutions; n++) substituted[6*n+5] = 1;
      tile = cases.read_along(graph, walk, substituted, 4, 25, anchored);
      tile.read_id = read_id;
      return tile;
    endfunction

    // The first item whose runs take the record past the middle of the IR half, by the model's
    // own runs, or -1.
    function int filling_item(hsl_tb_job job, hsl_tile tile, hsl_record rec);
      hsl_model model = new(job.params, job.graph);
      hsl_cigar_run runs[$];
      longint fixed = (tile.anchors.size() + LINKS_PER_WORD - 1) / LINKS_PER_WORD
          + rec.chains.size() + 2;
      model.push_run(runs, OP_S, rec.chains[rec.best_list[0]].q_start);
      foreach (rec.items[n]) begin
        hsl_cigar_run item_runs[$];
        model.align_item(rec.items[n], tile.query, item_runs);
        foreach (item_runs[m]) model.push_run(runs, item_runs[m].op, item_runs[m].len);
        if (fixed + (rec.path.size() + runs.size() + 7) / 8 > half_words) return n;
      end
      return -1;
    endfunction

    // A record area that fills about halfway through the tile's alignment items, then a tile
    // whose record fits. The runs of the filling item follow its end on the row's end stream,
    // so the filter must still have items to hand over when that end is taken.
    task record_area_case(hsl_tb_env env);
      string where = {name, " (record area)"};
      hsl_bin_graph graph = new();
      int lengths[$];
      hsl_tb_job job;
      hsl_record rec;
      int filling;
      int first;
      int tile_end;
      longint filled_at = -1;
      int handed = 0;
      repeat ((env.rows == 16) ? 8 : 2) lengths.push_back(1000);
      void'(add_line(env.random, graph, lengths));
      job = single_job(env, graph,
                       line_read(env, graph, lengths.size() * 1000 / 6 - 1, 32'h5245_0000), 1, 1);
      job.params.rho_c = 0;
      job.params.rho_p = 0;
      job.anchor_banks = 4;
      job.ir_banks = 1;
      job.seq_banks = 2;
      job.topo_banks = 9;
      half_words = ((env.rows == 16) ? 1024 : 256) / 2;
      job.add_tile(line_read(env, graph, 10, 32'h5245_0001));
      rec = model_record(job, 0);
      void'(model_record(job, 1));
      filling = filling_item(job, job.tiles[0], rec);
      $display("%s: item %0d of %0d fills the record area", where, filling, rec.items.size());
      hsl_tb_log::check(
          rec.ir_overflow && filling > 0 && filling < rec.items.size() * 6 / 10, $sformatf(
          "%s: the model fills the record area at item %0d of %0d", where, filling, rec.items.size()
          ));
      first = hsl_tb_row_pkg::align_intake.size();
      env.submit('{job});
      env.collect('{job}, where, 4_000_000);

      // the filling item's end against the items handed over by then
      tile_end = hsl_tb_row_pkg::align_intake.size();
      for (int n = first + 1; n < hsl_tb_row_pkg::align_intake.size(); n++)
        if (hsl_tb_row_pkg::align_intake_id[n] == 0) begin
          tile_end = n;
          break;
        end
      foreach (hsl_tb_row_pkg::items[n]) begin
        hsl_tb_row_pkg::hsl_tb_row_item item = hsl_tb_row_pkg::items[n];
        if (!item.edit && item.id == filling && item.taken >= hsl_tb_row_pkg::align_intake[first]
            && filled_at < 0)
          filled_at = item.ended;
      end
      for (int n = first; n < tile_end; n++)
        if (hsl_tb_row_pkg::align_intake[n] <= filled_at) handed++;
      $display("%s: item %0d ended at cycle %0d with %0d of %0d items handed over", where, filling,
               filled_at, handed, tile_end - first);
      hsl_tb_log::equal(tile_end - first, rec.items.size(), {
                        where, ": alignment items handed over for the filling tile"});
      hsl_tb_log::check(filled_at >= 0 && handed + 8 <= rec.items.size(), $sformatf(
                        "%s: %0d of %0d items were handed over when the record area filled",
                        where,
                        handed,
                        rec.items.size()
                        ));
    endtask

    // Path records of listed bubbles that overflow the upper half of a one-bank IR half, then a
    // short tile. Only the second tile may hand over edit-distance items.
    task path_record_case(hsl_tb_env env);
      string where = {name, " (path records)"};
      hsl_bin_graph graph = short_bin(env, (env.rows == 16) ? 120 : 40);
      hsl_tb_job job;
      hsl_record rec;
      hsl_record next_rec;
      int first;
      int before_overflow = 0;
      job = single_job(env, graph, short_read(env, graph, 20_000, 32'h5245_0002), 4, 1);
      job.params.rho_c = 0;
      job.params.rho_p = 0;
      job.anchor_banks = 4;
      job.ir_banks = 1;
      job.seq_banks = 2;
      job.topo_banks = 9;
      job.add_tile(short_read(env, graph, 300, 32'h5245_0003));
      rec = model_record(job, 0);
      next_rec = model_record(job, 1);
      foreach (rec.pairs[p]) if (rec.pairs[p].paths.size() > 1) before_overflow++;
      $display(
          "%s: %0d pairs of several paths in the overflowing tile, %0d edit-distance items in the next",
          where, before_overflow, edit_items(next_rec));
      hsl_tb_log::check(
          rec.ir_overflow && before_overflow > 0, {
          where, ": the model does not overflow the path records after pairs of several paths"});
      hsl_tb_log::check(!next_rec.ir_overflow && edit_items(next_rec) > 0, {
                        where, ": the next tile has no edit-distance item"});
      first = hsl_tb_row_pkg::edit_intake.size();
      env.submit('{job});
      env.collect('{job}, where, 2_000_000);
      hsl_tb_log::equal(hsl_tb_row_pkg::edit_intake.size() - first, edit_items(next_rec), {
                        where, ": edit-distance items handed over in the job"});
    endtask

    task body(hsl_tb_env env);
      hsl_bin_graph graph = short_bin(env, 40);
      hsl_tb_job image = single_job(env, graph, short_read(env, graph, 600, 32'h5245_00FF), 4, 2);
      image.anchor_banks = 2;
      image.ir_banks = 8;
      image.seq_banks = 1;
      image.topo_banks = 5;
      env.setup(2'b00, 6, 6);
      env.submit('{image});
      env.collect('{image}, {name, " (image)"}, 1_000_000);

      abort_case(env, image, MODE_ALIGN);
      abort_case(env, image, MODE_EDIT);
      record_area_case(env);
      path_record_case(env);
    endtask
  endclass

  // ==========================================================================
  // LATE PREFETCH BURST
  // ==========================================================================

  // The next job's image is prefetched while the current job of one tile computes. Reads are
  // delivered in issue order, so a held burst also holds every later load, and the next job is
  // submitted only once the current tile's loads are in. The memory holds back
  // the burst that carries the first adjacency entries that the next job's first search reads,
  // a burst in the middle of the image, until every other burst of the image has returned and
  // the current job's last record header is issued.
  class top_prefetch_late extends hsl_tb_test;
    localparam int HOLD_CYCLES = 100_000;

    function new();
      super.new("top_prefetch_late");
      watchdog_cycles = 4_000_000;
    endfunction

    // Byte offset in the image of the first edge entry of a vertex.
    static function longint edge_entry(hsl_bin_graph graph, int vertex);
      longint edges = 0;
      for (int v = 0; v < vertex; v++) edges += graph.vertices[v].edges.size();
      return 64 + hsl_bin_graph::pad32(8 * graph.vertices.size()) + 4 * edges;
    endfunction

    // The start vertex of the first searched pair of the model's record, or -1.
    static function int first_search(hsl_record rec);
      foreach (rec.pairs[p])
      if (!rec.pairs[p].bubble && rec.pairs[p].paths.size() > 0)
        return rec.pairs[p].paths[0].vertices[0];
      return -1;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_bin_knobs knobs = new();
      hsl_tb_graph_gen graph_gen = new(env.random, env.rows);
      hsl_tb_job current = random_job(env, 1, 400, 600);
      hsl_tb_job next;
      hsl_record rec;
      int vertex = -1;
      longint offset;
      longint last_burst;
      longint start;
      longint held_at = -1;
      longint others_at = -1;
      longint completion = env.cq_base;
      bit current_done;
      bit header_seen;
      longint loads[2];  // anchor and query bytes of the current tile
      longint burst_back;
      longint chain_start;
      int progress;
      longint still;
      env.setup(2'b00);
      roomy_split(env, current);

      // next bin: searched bubbles only, and a first tile whose first search starts past
      // the first 256 B of the image
      if (!knobs.randomize()) hsl_tb_log::fail("bin knobs do not solve");
      knobs.bubbles = 40;
      knobs.listed_percent = 0;
      next = reads_job(env, current.params, graph_gen.build(knobs), 2, 300, 500);
      roomy_split(env, next);
      for (int attempt = 0; attempt < 20 && vertex < 0; attempt++) begin
        hsl_tb_read_gen read_gen = new(env.random);
        hsl_tb_read read = read_gen.sample(
            next.graph, env.random.range(300, 500), 32'h1000 * next.tag
        );
        read.tile.tile_index = 0;
        next.tiles[0] = read.tile;
        next.params.max_gap = next.max_gap;
        next.params.ir_banks = next.ir_banks;
        begin
          hsl_model model = new(next.params, next.graph);
          rec = model.map_tile(next.tiles[0]);
        end
        vertex = first_search(rec);
        if (vertex >= 0 && edge_entry(next.graph, vertex) < 256) vertex = -1;
      end
      current.place(env.mem, env.alloc, env.monitor);
      next.place(env.mem, env.alloc, env.monitor);
      begin
        byte unsigned bytes[$];
        hsl_tb_image::encode_anchors(current.tiles[0], bytes);
        loads[0] = bytes.size();
        hsl_tb_image::pack_bases(current.tiles[0].query, bytes);
        loads[1] = bytes.size();
      end
      hsl_tb_log::check(vertex >= 0, {
                        name, ": no first tile whose search starts past the first burst"});
      if (vertex < 0) return;
      offset = edge_entry(next.graph, vertex);
      last_burst = (next.bin_size - 1) / 256 * 256;
      $display("%s: first search from vertex %0d, edge entry at byte %0d of a %0d-byte image",
               name, vertex, offset, next.bin_size);
      hsl_tb_log::check(offset / 256 * 256 < last_burst, {
                        name, ": the searched entry lies in the image's last burst"});
      env.slave.hold_byte = next.bin_address + offset;
      env.slave.watch_lo  = next.bin_address;
      env.slave.watch_hi  = next.bin_address + next.bin_size;

      // the next job goes in once the current tile's anchors and query are in
      env.submit('{current});
      start = env.ctrl.cycle;
      while ((env.monitor.read_bytes[3] < loads[0] || env.monitor.read_bytes[4] < loads[1])
             && env.ctrl.cycle - start < 200_000)
        @(posedge env.ctrl.clk);
      hsl_tb_log::check(
          env.monitor.read_bytes[3] >= loads[0] && env.monitor.read_bytes[4] >= loads[1], {
          name, ": the current tile's loads never completed"});
      env.submit('{next});

      // the held burst, then every other burst of the image
      start = env.ctrl.cycle;
      while (env.slave.hold_burst == null && env.ctrl.cycle - start < 1_000_000)
        @(posedge env.ctrl.clk);
      hsl_tb_log::check(env.slave.hold_burst != null, {name, ": the held burst was never read"});
      if (env.slave.hold_burst == null) return;
      held_at = env.monitor.cycle;
      progress = env.slave.watched_beats;
      still = env.ctrl.cycle;
      while (env.slave.watched_beats + env.slave.hold_burst.len + 1 < next.bin_size / 32
             && env.ctrl.cycle - still < 20_000) begin
        @(posedge env.ctrl.clk);
        if (env.slave.watched_beats != progress) begin
          progress = env.slave.watched_beats;
          still = env.ctrl.cycle;
        end
      end
      others_at = env.monitor.cycle;

      // hold on until the current job's last record header is issued, so that the next job's
      // first tile starts as the held words arrive, at most HOLD_CYCLES more
      still = env.ctrl.cycle;
      header_seen = 0;
      while (!header_seen && env.ctrl.cycle - still < HOLD_CYCLES) begin
        @(posedge env.ctrl.clk);
        foreach (env.monitor.write_events[n])
        if (env.monitor.write_events[n].address >= current.record_address[0]
            && env.monitor.write_events[n].address < current.record_address[0] + 64)
          header_seen = 1;
      end
      current_done = 0;
      foreach (env.monitor.write_events[n])
        if (env.monitor.write_events[n].address == completion) current_done = 1;
      $display(
          "%s: burst at +%0d held from cycle %0d, the other %0d beats back by cycle %0d, released at cycle %0d %s",
          name, env.slave.hold_burst.address - next.bin_address, held_at, env.slave.watched_beats,
          others_at, env.monitor.cycle,
          header_seen ? "with the current job's last header" : "at the hold limit");
      hsl_tb_log::check(!current_done, {
                        name, ": the current job completed before the held burst was released"});
      hsl_tb_log::check(
          header_seen, {
          name, ": the current job's record header was not issued while the burst was held"});
      env.slave.release_hold();

      // the next job's first tile starts chaining only once the held burst is back
      burst_back = -1;
      chain_start = -1;
      start = env.ctrl.cycle;
      while ((burst_back < 0 || chain_start < 0) && env.ctrl.cycle - start < 200_000) begin
        @(posedge env.ctrl.clk);
        if (burst_back < 0 && env.slave.watched_address.size() > 0
            && env.slave.watched_address[$] == env.slave.hold_burst.address)
          burst_back = env.monitor.cycle;
        if (chain_start < 0 && hsl_tb_row_pkg::current_mode == 0) chain_start = env.monitor.cycle;
      end
      $display("%s: held burst back at cycle %0d, next job chaining from cycle %0d", name,
               burst_back, chain_start);
      hsl_tb_log::check(burst_back >= 0 && chain_start > burst_back, {
                        name, ": the next job chained before the held burst was back"});
      env.collect('{current, next}, name, 2_000_000);

      // the held burst returned last and was not the image's last
      hsl_tb_log::equal(env.slave.watched_beats, next.bin_size / 32, {name, ": image beats returned"
                        });
      hsl_tb_log::check(
          env.slave.watched_address.size() > 0 && env.slave.watched_address[$]
                        == env.slave.hold_burst.address,
          {name, ": the held burst was not the last of the image to return"});
      hsl_tb_log::check(
          env.slave.hold_burst.address + 32 * (env.slave.hold_burst.len + 1)
                        < next.bin_address + next.bin_size,
          {name, ": the held burst holds the image's last address"});
      env.slave.hold_byte = -1;
    endtask
  endclass

  // ==========================================================================
  // PATH RECORDS OF SEVERAL WORDS
  // ==========================================================================

  // Three anchored vertices joined by two ladders of ten SNP diamonds, searched with k = 4,
  // so that every pair has four paths of 22 or 43 vertices, whose path records take 7 or 12
  // buffer words. The read follows the last-ranked path of each ladder, so that only a whole
  // record gives that path its edit distance of zero.
  class top_path_words extends hsl_tb_test;
    localparam int DIAMONDS = 10;

    function new();
      super.new("top_path_words");
      watchdog_cycles = 2_000_000;
    endfunction

    // Diamonds of two 3-base alleles that differ in their middle base, joined by 4-base
    // vertices and closed by a new 60-base vertex, whose ID it returns. Vertex IDs stay in
    // topological order. The walk takes the first allele of every diamond.
    function int ladder(hsl_tb_cases cases, hsl_bin_graph graph, int entry, ref int walk[$]);
      for (int d = 0; d < DIAMONDS; d++) begin
        byte unsigned bases[$];
        int first;
        int second;
        int join_vertex;
        cases.add_vertices(graph, '{3});
        first = graph.vertices.size() - 1;
        bases = graph.vertices[first].bases;
        bases[1] = byte'((bases[1] + 1) % 4);
        second = graph.add_vertex(bases);
        cases.add_vertices(graph, '{(d + 1 < DIAMONDS) ? 4 : 60});
        join_vertex = graph.vertices.size() - 1;
        cases.add_edges(graph,
                        '{entry, first, entry, second, first, join_vertex, second, join_vertex});
        walk.push_back(first);
        walk.push_back(join_vertex);
        entry = join_vertex;
      end
      return entry;
    endfunction

    function hsl_tile read_of(hsl_tb_cases cases, hsl_bin_graph graph, int walk[$],
                              bit anchored[int]);
      bit none[int];
      return cases.read_along(graph, walk, none, 4, 25, anchored);
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_bin_graph graph = new();
      hsl_tb_job job;
      hsl_record rec;
      hsl_tb_item_group groups[$];
      int walk[$];
      int first;
      int several = 0;
      int longest = 0;
      int multi = 0;
      int middle;
      int last;
      bit anchored[int];
      env.setup();

      // anchored 60-base vertices joined by the two ladders, read first along the first
      // allele of every diamond, then along the model's last paths
      cases.add_vertices(graph, '{60});
      walk.push_back(0);
      middle = ladder(cases, graph, 0, walk);
      last = ladder(cases, graph, middle, walk);
      anchored[0] = 1;
      anchored[middle] = 1;
      anchored[last] = 1;
      job = single_job(env, graph, read_of(cases, graph, walk, anchored), 4, 4);
      rec = model_record(job, 0);
      walk.delete();
      foreach (rec.pairs[p])
        if (rec.pairs[p].b == rec.pairs[p].a + 1 && rec.pairs[p].paths.size() == 4) begin
          hsl_path path = rec.pairs[p].paths[3];
          foreach (path.vertices[n])
          if (n > 0 || walk.size() == 0) walk.push_back(path.vertices[n]);
        end
      if (walk.size() > 0 && walk[$] == last) begin
        job.tiles[0] = read_of(cases, graph, walk, anchored);
        job.tiles[0].read_id = 32'h5EED_0000 + job.tag;
        job.record_capacity.delete();
        rec = model_record(job, 0);
      end else hsl_tb_log::fail({name, ": the model has no four paths along both ladders"});

      // every pair has four paths whose records take several words
      foreach (rec.pairs[p]) begin
        hsl_pair pair = rec.pairs[p];
        if (pair.paths.size() > 1) multi++;
        foreach (pair.paths[n]) begin
          int words = 1 + (pair.paths[n].vertices.size() + ENTRIES_PER_PATH_WORD - 1)
              / ENTRIES_PER_PATH_WORD;
          if (words >= 3) several++;
          if (words > longest) longest = words;
        end
        hsl_tb_log::equal(pair.paths.size(), 4, $sformatf(
                          "%s: paths of the model's pair %0d", name, p));
      end
      $display(
          "%s: %0d pairs, %0d paths with records of three words or more, longest %0d words, bridges of rank %0d and %0d",
          name, rec.pairs.size(), several, longest,
          (rec.pairs.size() > 0) ? rec.pairs[0].bridge : -1,
          (rec.pairs.size() > 1) ? rec.pairs[1].bridge : -1);
      hsl_tb_log::check(
          rec.pairs.size() == 3 && several == 12 && longest >= 12, $sformatf(
          "%s: %0d pairs and %0d long path records in the model", name, rec.pairs.size(), several));

      first = hsl_tb_row_pkg::items.size();
      env.submit('{job});
      env.collect('{job}, name, 1_000_000);
      edit_groups(rec, first, name, groups);
      hsl_tb_log::equal(groups.size(), multi, {name, ": pairs streamed as edit-distance items"});
    endtask
  endclass

  // ==========================================================================
  // SHARED PREDECESSOR
  // ==========================================================================

  // Chains on which an anchor's predecessor is also the predecessor of a later anchor off the
  // chain: anchors a0 (20, 20), a1 (40, 40), a2 (40, 41) and a3 (60, 60) of 20 bases on one
  // vertex, where a1 and a2 both take a0 and the best chain is a0, a1, a3, and a chain of 99
  // anchors on a second vertex, past the 64 anchors of the walk's stack, with an anchor one
  // query base off the diagonal beside every third one.
  class top_shared_pred extends hsl_tb_test;
    localparam int SPAN = 20;

    function new();
      super.new("top_shared_pred");
      watchdog_cycles = 2_000_000;
    endfunction

    // Anchors off the best graph chain whose predecessor is on it and arrive after that
    // predecessor's successor on the chain.
    static function int shared(hsl_record rec, output int chain_anchors);
      int next_of[int];
      bit on_chain[int];
      int count = 0;
      chain_anchors = 0;
      foreach (rec.best_list[c]) begin
        int later = -1;
        for (
            int a = rec.chains[rec.best_list[c]].end_anchor; a >= 0; a = rec.anchor_results[a].pred
        ) begin
          on_chain[a] = 1;
          next_of[a] = later;
          later = a;
          chain_anchors++;
        end
      end
      foreach (rec.anchor_results[s]) begin
        int p = rec.anchor_results[s].pred;
        if (on_chain.exists(s) || p < 0 || !on_chain.exists(p)) continue;
        if (next_of[p] >= 0 && next_of[p] < s) count++;
      end
      return count;
    endfunction

    function hsl_tile vertex_read(hsl_bin_graph graph, int vertex, int points[$], int offsets[$]);
      hsl_tile tile = new();
      foreach (graph.vertices[vertex].bases[n])
      tile.query.push_back(graph.vertices[vertex].bases[n]);
      foreach (points[n]) tile.add_anchor(vertex, points[n], points[n] + offsets[n], SPAN);
      return tile;
    endfunction

    task body(hsl_tb_env env);
      hsl_tb_cases cases = new(env.random);
      hsl_bin_graph graph = new();
      hsl_tb_job job;
      int points[$];
      int offsets[$];
      int expected[2] = '{1, 20};
      env.setup();
      cases.add_vertices(graph, '{100, 2000});
      cases.add_edges(graph, '{0, 1});

      // a0, a1, a2, a3 and a fifth anchor on the diagonal
      points = '{20, 40, 40, 60, 80};
      offsets = '{0, 0, 1, 0, 0};
      job = single_job(env, graph, vertex_read(graph, 0, points, offsets), 4, 4);

      // long chain with side anchors
      points.delete();
      offsets.delete();
      for (int n = 1; n < 100; n++) begin
        points.push_back(SPAN * n);
        offsets.push_back(0);
        if (n % 3 == 2 && n < 99) begin
          points.push_back(SPAN * n);
          offsets.push_back(1);
        end
      end
      job.add_tile(vertex_read(graph, 1, points, offsets));
      job.tiles[1].read_id = job.tiles[0].read_id + 1;

      foreach (job.tiles[t]) begin
        hsl_record rec = model_record(job, t);
        int chain_anchors;
        int count = shared(rec, chain_anchors);
        $display(
            "%s: tile %0d has %0d anchors on the best chain and %0d anchors sharing a predecessor on it",
            name, t, chain_anchors, count);
        hsl_tb_log::check(
            count >= expected[t] && rec.best_list.size() == 1, $sformatf(
            "%s: tile %0d has %0d shared predecessors on the best chain", name, t, count));
        if (t == 0)
          hsl_tb_log::check(
              rec.anchor_results[1].pred == 0 && rec.anchor_results[2].pred == 0
                            && rec.anchor_results[3].pred == 1,
              {name, ": a1 and a2 do not both take a0, or a3 does not take a1"});
        else
          hsl_tb_log::check(chain_anchors > 65, $sformatf(
                            "%s: %0d anchors on the long chain", name, chain_anchors));
      end
      env.submit('{job});
      env.collect('{job}, name, 1_000_000);
    endtask
  endclass

endpackage
