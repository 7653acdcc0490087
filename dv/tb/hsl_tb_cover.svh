// ==========================================================================
// COVER POINTS
// ==========================================================================

// Cover points of the test plan, sampled from what the testbench sees: the
// records and completions in memory, the model's view of each tile, and the
// phase in which a test aborts or resets the block.
//
// The scoreboard and the environment only queue their samples in static
// members, and hsl_tb_cover, a module of its own, samples them. Every new
// object draws a seed from the random state of the process that creates it,
// so objects made for coverage in a test's process would change the knobs
// that the test draws later.
class hsl_tb_cover_points;
  localparam int PHASE_IDLE = -1;  // no job since the last collect
  localparam int PHASE_RUNNING = -2;  // a job submitted, its phase not followed

  static int phase = PHASE_IDLE;  // tile phase last seen by a test

  // QUEUED SAMPLES
  static int record_status[$];
  static bit [7:0] record_flags[$];
  static hsl_job_params model_params[$];
  static hsl_bin_graph model_graphs[$];
  static hsl_record model_records[$];
  static int error_classes[$];
  static bit error_jobs[$];
  static int abort_phases[$];
  static int reset_phases[$];

  static function void add_record(int status, bit [7:0] flags);
    record_status.push_back(status);
    record_flags.push_back(flags);
  endfunction

  static function void add_model(hsl_job_params params, hsl_bin_graph graph, hsl_record rec);
    model_params.push_back(params);
    model_graphs.push_back(graph);
    model_records.push_back(rec);
  endfunction

  static function void add_error(int error_class, bit whole_job);
    error_classes.push_back(error_class);
    error_jobs.push_back(whole_job);
  endfunction

  static function void add_abort();
    abort_phases.push_back(phase);
  endfunction

  static function void add_reset();
    reset_phases.push_back(phase);
    phase = PHASE_IDLE;
  endfunction

  int rows;

  // RECORD STATUS
  int status;
  bit unmapped;
  covergroup cg_record;
    cp_status: coverpoint status {
      bins ok = {0};
      bins capacity = {1};
      bins ir_overflow = {2};
      bins bus_error = {3};
      bins truncated = {5};
      bins bad_anchors = {6};
      bins bad_tile = {7};
    }
    cp_unmapped: coverpoint unmapped {bins unmapped = {1};}
  endgroup

  // MAPPING QUALITY
  int mapq;
  bit no_second;
  bit second_equal;
  covergroup cg_mapq;
    cp_mapq: coverpoint mapq {bins zero = {0}; bins between = {[1 : 59]}; bins sixty = {60};}
    cp_no_second: coverpoint no_second {bins no_second = {1};}
    cp_second_equal: coverpoint second_equal {bins equal = {1};}
  endgroup

  // BUBBLE SHAPES
  // One sample per chain pair of the model. Paths are counted against the
  // build's rows, and a listed bubble is nested when one of its paths passes
  // the entry of another listed bubble.
  int paths;
  int listed;
  int shape;  // 0 searched, 1 listed within the rows, 2 listed with more paths than rows
  bit nested;
  bit empty_allele;
  bit empty_bridge;
  bit all_overflowed;
  covergroup cg_bubble;
    cp_paths: coverpoint paths {
      bins none = {0}; bins one = {1}; bins two_to_four = {[2 : 4]}; bins more = {[5 : $]};
    }
    cp_listed: coverpoint listed {bins searched = {0}; bins listed = {1};}
    cp_rows: coverpoint shape {bins within_rows = {1}; bins more_than_rows = {2};}
    cp_nested: coverpoint nested {bins nested = {1};}
    cp_empty_allele: coverpoint empty_allele {bins empty_allele = {1};}
    cp_empty_bridge: coverpoint empty_bridge {bins bridge = {1};}
    cp_all_overflowed: coverpoint all_overflowed {bins all_overflowed = {1};}
  endgroup

  // HEAP AT OVERFLOW
  // One sample per searched pair that the model truncates, from a second run
  // of its search: the cause and the most entries the heap held.
  int cause;
  int heap_max;
  int found;
  covergroup cg_heap;
    cp_cause: coverpoint cause {
      bins heap_full = {0}; bins node_store = {1}; bins path_length = {2};
    }
    cp_heap_max: coverpoint heap_max {bins below_full = {[0 : 255]}; bins full = {256};}
    cp_found: coverpoint found {bins no_path = {0}; bins some_paths = {[1 : $]};}
  endgroup

  // FOLDING DEPTH
  // Passes of 12 diagonals that the widest M wavefront of an alignment item
  // takes at its final score.
  int kind;
  int passes;
  bit item_overflow;
  covergroup cg_fold;
    cp_kind: coverpoint kind {bins anchor = {0}; bins step = {1}; bins bridge = {2};}
    cp_passes: coverpoint passes {
      bins one = {1}; bins two = {2}; bins three = {3}; bins more = {[4 : $]};
    }
    cp_overflow: coverpoint item_overflow {bins overflow = {1};}
  endgroup

  // ERRORS BY PHASE
  // The class of the first error of a failed job or tile, as its completion
  // reports it, with the phase that the class belongs to.
  int error_class;
  bit whole_job;
  covergroup cg_error;
    cp_class: coverpoint error_class {
      bins load_tile_desc = {2};
      bins load_anchor = {3};
      bins load_query = {4};
      bins load_topology = {5};
      bins writeback_record = {6};
      bins checks = {8};
      bins compute = {9};
    }
    cp_scope: coverpoint whole_job {bins tile = {0}; bins job = {1};}
  endgroup

  // ABORT AND RESET BY PHASE
  int event_phase;
  covergroup cg_abort;
    cp_phase: coverpoint event_phase {
      bins idle = {-1};
      bins running = {-2};
      bins load = {0};
      bins chaining = {1};
      bins graph_chaining = {2};
      bins edit_distance = {3};
      bins alignment = {4};
      bins writeback = {5};
    }
  endgroup
  covergroup cg_reset;
    cp_phase: coverpoint event_phase {
      bins idle = {-1};
      bins running = {-2};
      bins load = {0};
      bins chaining = {1};
      bins graph_chaining = {2};
      bins edit_distance = {3};
      bins alignment = {4};
      bins writeback = {5};
      bins completion = {6};
    }
  endgroup

  function new(int rows);
    this.rows = rows;
    cg_record = new();
    cg_mapq   = new();
    cg_bubble = new();
    cg_heap   = new();
    cg_fold   = new();
    cg_error  = new();
    cg_abort  = new();
    cg_reset  = new();
  endfunction

  // Samples every queued event and empties the queues.
  function void sample_queued();
    while (record_status.size() > 0) begin
      status   = record_status.pop_front();
      unmapped = record_flags.pop_front() [FLAG_UNMAPPED];
      cg_record.sample();
    end
    while (model_records.size() > 0)
    sample_model(model_params.pop_front(), model_graphs.pop_front(), model_records.pop_front());
    while (error_classes.size() > 0) begin
      error_class = error_classes.pop_front();
      whole_job   = error_jobs.pop_front();
      cg_error.sample();
    end
    while (abort_phases.size() > 0) begin
      event_phase = abort_phases.pop_front();
      cg_abort.sample();
    end
    while (reset_phases.size() > 0) begin
      event_phase = reset_phases.pop_front();
      cg_reset.sample();
    end
  endfunction

  // The model's record of a mapped tile.
  function void sample_model(hsl_job_params params, hsl_bin_graph graph, hsl_record rec);
    hsl_model model;
    if (rec.flags[FLAG_UNMAPPED]) return;
    model = new(params, graph);
    mapq = rec.mapq;
    no_second = rec.flags[FLAG_NO_SECOND];
    second_equal = !no_second && rec.second == rec.score;
    cg_mapq.sample();
    foreach (rec.pairs[n]) sample_pair(model, rec, rec.pairs[n]);
    foreach (rec.items[n]) sample_item(model, rec.items[n]);
  endfunction
  function void sample_pair(hsl_model model, hsl_record rec, hsl_pair pair);
    paths = pair.paths.size();
    listed = pair.bubble;
    shape = !pair.bubble ? 0 : (paths > rows ? 2 : 1);
    nested = 0;
    empty_allele = 0;
    if (pair.bubble) begin
      hsl_bubble bubble = model.graph.bubbles[pair.bubble_index];
      foreach (bubble.paths[p]) begin
        if (bubble.paths[p].vertices.size() == 0) empty_allele = 1;
        foreach (bubble.paths[p].vertices[v])
        foreach (model.graph.bubbles[b])
        if (model.graph.bubbles[b].entry_vertex == bubble.paths[p].vertices[v]) nested = 1;
      end
    end
    empty_bridge = pair.bridge >= 0 && pair.paths[pair.bridge].vertices.size() == 2 && pair.bubble;
    all_overflowed = paths > 0 && pair.edit_overflow.size() == paths;
    foreach (pair.edit_overflow[p]) if (!pair.edit_overflow[p]) all_overflowed = 0;
    cg_bubble.sample();

    if (pair.truncated && !pair.bubble) begin
      hsl_chain a = rec.chains[pair.a];
      hsl_chain b = rec.chains[pair.b];
      hsl_search_result search = model.shortest_k(
          a.vertex, a.r_end, b.vertex, b.r_start, model.threshold(pair.dq)
      );
      if (search.nodes >= PATH_NODES) cause = 1;
      else if (search.heap_max >= HEAP_DEPTH) cause = 0;
      else cause = 2;
      heap_max = search.heap_max;
      found = search.paths.size();
      cg_heap.sample();
    end
  endfunction

  // The M wavefront's passes at the final score are the growth of its word
  // count over the score before it.
  function void sample_item(hsl_model model, hsl_item item);
    longint words  [5];
    longint earlier[5];
    kind = item.kind;
    item_overflow = item.overflow;
    passes = 0;
    if (item.overflow) begin
      cg_fold.sample();
      return;
    end
    model.wavefront_words(item.penalty, words);
    if (item.penalty > 0) model.wavefront_words(item.penalty - 1, earlier);
    else foreach (earlier[r]) earlier[r] = 0;
    passes = int'(words[0] - earlier[0]);
    cg_fold.sample();
  endfunction

endclass
