// Bound assertions for hsl_gpf, its heap, arc cache and search.
module hsl_gpf_heap_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        req_valid,
    input logic        req_ready,
    input logic        req_extract,
    input logic [47:0] req_key,
    input logic [47:0] top_key,
    input logic [47:0] level1_key,
    input logic [ 8:0] level1_count,
    input logic [47:0] second_key,
    input logic        second_valid,
    input logic [ 8:0] occupancy,
    input logic        empty,
    input logic        full,
    input logic        drop
);

  logic accept;
  assign accept = req_valid && req_ready;

  // REQUEST HANDSHAKE
  // A clear cancels the request on offer, so a request refused in a clear cycle
  // may be withdrawn. The antecedent tests clear itself, because disable iff
  // sees only current values from the attempt's start, when a one-cycle abort
  // clear has already fallen.
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      req_valid && !req_ready && !clear |=> req_valid && $stable(
      req_extract
  ) && $stable(
      req_key
  ));

  a_no_extract_empty :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_extract |-> !empty);

  // ISSUE SPACING
  a_insert_gap :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !accept);

  a_extract_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |=> !(req_valid && req_ready && req_extract) [* 2]);

  // Cycles since the last accept, held at 3. A request is taken as soon as
  // its gap (2 for an insert, 3 for an extract) has passed.
  logic [1:0] since_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept <= 2'd3;
    end else if (clear) begin
      since_accept <= 2'd3;
    end else if (accept) begin
      since_accept <= 2'd1;
    end else if (since_accept != 2'd3) begin
      since_accept <= since_accept + 2'd1;
    end
  end

  a_ready_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && since_accept >= (req_extract ? 2'd3 : 2'd2) |-> req_ready);

  // OCCUPANCY
  a_occupancy_range :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 9'd256);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty == (occupancy == 9'd0)) && (full == (occupancy == 9'd256)));

  a_occupancy_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      clear
  ) |-> occupancy == $past(
      occupancy
  ) + (($past(
      accept
  ) && !$past(
      req_extract
  ) && !$past(
      full
  )) ? 1 : 0) - (($past(
      accept
  ) && $past(
      req_extract
  )) ? 1 : 0));

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> empty);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop == (accept && !req_extract && full));

  // HEAP ORDER AT THE TOP
  a_root_below_child :
  assert property (@(posedge clk) disable iff (!rst_n)
      (level1_count != 0) |-> top_key <= level1_key);

  // The second key feeds the prefetch, so it must be known whenever it is
  // offered, including in the first search after reset.
  a_second_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_valid |-> level1_count != 0 && second_key == level1_key && !$isunknown(
      second_key
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_ready, occupancy, empty, full, drop}
  ));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && accept && !req_extract);

endmodule

module hsl_gpf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [251:0] seq_xcmd,
    input logic         seq_gpf_cmd_valid,
    input logic         gpf_seq_cmd_ready,
    input logic         gpf_seq_done_valid,
    input logic         seq_gpf_done_ready,
    input logic         glb_req,
    input logic         glb_we,
    input logic [ 15:0] glb_addr,
    input logic [255:0] glb_wdata,
    input logic         glb_gnt,
    input logic         glb_rvalid,
    input logic [ 12:0] flt_gpf_chain_count,
    input logic         flt_gpf_chain_closed,
    input logic         flt_gpf_overflow,
    input logic         gpf_flt_pair_valid,
    input logic         flt_gpf_pair_ready,
    input logic [175:0] gpf_flt_pair,
    input logic [  8:0] gpf_prf_heap_occ,
    input logic         gpf_prf_heap_full,
    input logic         cache_glb_req,
    input logic         rec_glb_req,
    input logic         chain_glb_req,
    input logic [ 12:0] next_chain,
    input logic         chains_open,
    input logic [ 15:0] region_end,
    input logic [  2:0] k,
    input logic [  5:0] state
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"

  logic [HSL_GLB_RD_LAT-1:0] reads_in_flight;
  logic read_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reads_in_flight <= '0;
    else reads_in_flight <= {reads_in_flight[HSL_GLB_RD_LAT-2:0], glb_req && glb_gnt && !glb_we};
  end

  assign read_pending = reads_in_flight[HSL_GLB_RD_LAT-1];

  // RESET
  // A run from a random start can take its first edge before any falling
  // edge of rst_n, while the flops are still unreset, so the check waits for
  // the first reset edge that the flops see.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !gpf_seq_cmd_ready && !gpf_seq_done_valid &&
          !gpf_flt_pair_valid && !glb_req);

  // COMMAND AND DONE
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_gpf_cmd_valid && !gpf_seq_cmd_ready |=> seq_gpf_cmd_valid && $stable(
      seq_xcmd
  ));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_seq_done_valid && !seq_gpf_done_ready |=> gpf_seq_done_valid);

  a_done_idle_command :
  assert property (@(posedge clk) disable iff (!rst_n) gpf_seq_done_valid |-> !gpf_seq_cmd_ready);

  // Every done answers exactly one accepted command.
  logic [3:0] commands_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commands_open <= 4'd0;
    else
      commands_open <= commands_open + 4'(seq_gpf_cmd_valid && gpf_seq_cmd_ready) -
          4'(gpf_seq_done_valid && seq_gpf_done_ready);
  end

  a_done_answers_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_seq_done_valid |-> commands_open != 4'd0);

  // CHAINS IN, PAIRS OUT
  // A chain is read only once the filter has counted its word, and the
  // tile ends only on a closed count with every counted chain taken.
  a_chain_read_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_glb_req |-> chains_open && next_chain < flt_gpf_chain_count);

  a_done_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_seq_done_valid && chains_open |-> flt_gpf_chain_closed &&
      next_chain == flt_gpf_chain_count);

  a_chain_count_in_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      chains_open |-> next_chain <= flt_gpf_chain_count);

  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_flt_pair_valid && !flt_gpf_pair_ready |=> gpf_flt_pair_valid && $stable(
      gpf_flt_pair
  ));

  a_pair_paths :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_flt_pair_valid |-> gpf_flt_pair[HSL_PAIR_BUBBLE_BIT] ?
          gpf_flt_pair[HSL_PAIR_PATHS_LSB+:HSL_PAIR_PATHS_W] <= HSL_BUBBLE_PATHS_MAX :
          gpf_flt_pair[HSL_PAIR_PATHS_LSB+:HSL_PAIR_PATHS_W] <= k);

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_flt_pair_valid |-> gpf_flt_pair[HSL_PAIR_A_LSB+:12] < gpf_flt_pair[HSL_PAIR_B_LSB+:12]);

  // BUFFER PORT
  a_glb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) glb_req && !glb_gnt |=> glb_req && $stable(
      glb_we
  ) && $stable(
      glb_addr
  ) && (!glb_we || $stable(
      glb_wdata
  )));

  // Fills and record writes may be pending together, but only the record
  // writer writes.
  a_glb_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n) glb_req && glb_we |-> rec_glb_req);

  a_glb_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_req && !glb_we |-> cache_glb_req || chain_glb_req);

  a_glb_rvalid_expected :
  assert property (@(posedge clk) disable iff (!rst_n) glb_rvalid |-> read_pending);

  a_glb_write_region :
  assert property (@(posedge clk) disable iff (!rst_n) glb_req && glb_we |-> glb_addr < region_end);

  // HEAP COUNTERS
  a_heap_occ :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_prf_heap_occ <= 9'd256 && (gpf_prf_heap_full == (gpf_prf_heap_occ == 9'd256)));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        gpf_seq_cmd_ready,
        gpf_seq_done_valid,
        gpf_flt_pair_valid,
        glb_req,
        state
      }
  ));

  a_filter_known :
  assert property (@(posedge clk) disable iff (!rst_n) !chains_open || !$isunknown(
      {
        flt_gpf_chain_count,
        flt_gpf_chain_closed,
        flt_gpf_overflow
      }
  ));

  c_bubble_pair :
  cover property (@(posedge clk) disable iff (!rst_n)
      gpf_flt_pair_valid && flt_gpf_pair_ready && gpf_flt_pair[HSL_PAIR_BUBBLE_BIT]);

  c_truncated_pair :
  cover property (@(posedge clk) disable iff (!rst_n)
      gpf_flt_pair_valid && flt_gpf_pair_ready && gpf_flt_pair[HSL_PAIR_TRUNC_BIT]);

endmodule

module hsl_gpf_cache_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        invalidate,
    input logic        req_valid,
    input logic        req_ready,
    input logic [15:0] req_addr,
    input logic        resp_valid,
    input logic        glb_req,
    input logic [15:0] glb_addr,
    input logic        glb_gnt,
    input logic        glb_rvalid,
    input logic        probe_valid,
    input logic        probe_ready,
    input logic        probe_resp_valid,
    input logic        prefetch_glb_req,
    input logic [15:0] prefetch_glb_addr,
    input logic        prefetch_glb_gnt,
    input logic        prefetch_glb_rvalid,
    input logic        prefetch_write,
    input logic        fill_done,
    input logic        accept,
    input logic        reread,
    input logic        peek,
    input logic        merging
);

  `include "hsl_defs.vh"

  logic waiting;  // a request was taken and not yet answered

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) waiting <= 1'b0;
    else if (req_valid && req_ready) waiting <= 1'b1;
    else if (resp_valid) waiting <= 1'b0;
  end

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ));

  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> waiting);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> !req_ready);

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n) glb_req && !glb_gnt |=> glb_req && $stable(
      glb_addr
  ));

  a_fill_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_req && glb_gnt |-> ##HSL_GLB_RD_LAT glb_rvalid);

  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n) resp_valid && !glb_rvalid);

  // PREFETCH
  a_prefetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_glb_req && !prefetch_glb_gnt |=> prefetch_glb_req && $stable(
      prefetch_glb_addr
  ));

  a_prefetch_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_glb_req && prefetch_glb_gnt |-> ##HSL_GLB_RD_LAT prefetch_glb_rvalid);

  a_prefetch_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch_glb_rvalid == prefetch_write);

  a_prefetch_no_demand_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(prefetch_glb_rvalid && glb_rvalid));

  // The data array takes one access per cycle.
  a_array_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {prefetch_write, fill_done, accept || reread, peek}
  ));

  a_prefetch_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {probe_ready, probe_resp_valid, prefetch_glb_req, prefetch_write, peek, merging}
  ));

  a_probe_resp_idle :
  assert property (@(posedge clk) disable iff (!rst_n) probe_resp_valid |-> !resp_valid);

  c_probe :
  cover property (@(posedge clk) disable iff (!rst_n) probe_valid && probe_ready);

  c_probe_resp :
  cover property (@(posedge clk) disable iff (!rst_n) probe_resp_valid);

  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) merging);

  c_invalidate_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n) invalidate && prefetch_glb_req);

  c_invalidate_busy :
  cover property (@(posedge clk) disable iff (!rst_n) invalidate && waiting);

endmodule

module hsl_gpf_search_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        abort,
    input logic        done,
    input logic        path_valid,
    input logic        path_taken,
    input logic [ 8:0] path_vertices,
    input logic [ 4:0] found,
    input logic [ 2:0] k,
    input logic [12:0] nodes,
    input logic        heap_drop,
    input logic        batch_dropped,
    input logic        heap_valid,
    input logic        heap_extract,
    input logic        heap_empty,
    input logic        walk_busy,
    input logic        truncated
);

  // The search count keeps the heap itself below full, so it never drops.
  a_heap_never_drops :
  assert property (@(posedge clk) disable iff (!rst_n) !heap_drop);

  a_no_extract_on_empty :
  assert property (@(posedge clk) disable iff (!rst_n) heap_valid && heap_extract |-> !heap_empty);

  a_done_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !walk_busy && !path_valid);

  a_path_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_valid && !path_taken && !abort |=> path_valid && $stable(
      path_vertices
  ));

  a_path_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_valid |-> path_vertices >= 9'd2 && path_vertices <= 9'd256);

  a_found_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> found <= {2'd0, k});

  a_node_bound :
  assert property (@(posedge clk) disable iff (!rst_n) nodes <= 13'd4096);

  a_drop_truncates :
  assert property (@(posedge clk) disable iff (!rst_n) batch_dropped |=> truncated);

  a_taken_only_offered :
  assert property (@(posedge clk) disable iff (!rst_n) path_taken |-> path_valid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !path_valid && !done);

endmodule

bind hsl_gpf_heap hsl_gpf_heap_chk u_hsl_gpf_heap_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_extract (req_extract),
    .req_key     (req_key),
    .top_key     (top_key),
    .level1_key  (level1_key),
    .level1_count(tree_count[0]),
    .second_key  (second_key),
    .second_valid(second_valid),
    .occupancy   (occupancy),
    .empty       (empty),
    .full        (full),
    .drop        (drop)
);

bind hsl_gpf hsl_gpf_chk u_hsl_gpf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_xcmd           (seq_xcmd),
    .seq_gpf_cmd_valid  (seq_gpf_cmd_valid),
    .gpf_seq_cmd_ready  (gpf_seq_cmd_ready),
    .gpf_seq_done_valid (gpf_seq_done_valid),
    .seq_gpf_done_ready (seq_gpf_done_ready),
    .glb_req            (glb_req),
    .glb_we             (glb_we),
    .glb_addr           (glb_addr),
    .glb_wdata          (glb_wdata),
    .glb_gnt            (glb_gnt),
    .glb_rvalid         (glb_rvalid),
    .flt_gpf_chain_count (flt_gpf_chain_count),
    .flt_gpf_chain_closed(flt_gpf_chain_closed),
    .flt_gpf_overflow    (flt_gpf_overflow),
    .gpf_flt_pair_valid (gpf_flt_pair_valid),
    .flt_gpf_pair_ready (flt_gpf_pair_ready),
    .gpf_flt_pair       (gpf_flt_pair),
    .gpf_prf_heap_occ   (gpf_prf_heap_occ),
    .gpf_prf_heap_full  (gpf_prf_heap_full),
    .cache_glb_req      (cache_glb_req),
    .rec_glb_req        (rec_glb_req),
    .chain_glb_req      ((state_q == ST_CHAIN) && chain_ready),
    .next_chain         (next_chain_q),
    .chains_open        (chains_open_q),
    .region_end         (region_end_q),
    .k                  (k_q),
    .state              (state_q)
);

bind hsl_gpf_cache hsl_gpf_cache_chk u_hsl_gpf_cache_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .invalidate         (invalidate),
    .req_valid          (req_valid),
    .req_ready          (req_ready),
    .req_addr           (req_addr),
    .resp_valid         (resp_valid),
    .glb_req            (glb_req),
    .glb_addr           (glb_addr),
    .glb_gnt            (glb_gnt),
    .glb_rvalid         (glb_rvalid),
    .probe_valid        (probe_valid),
    .probe_ready        (probe_ready),
    .probe_resp_valid   (probe_resp_valid),
    .prefetch_glb_req   (prefetch_glb_req),
    .prefetch_glb_addr  (prefetch_glb_addr),
    .prefetch_glb_gnt   (prefetch_glb_gnt),
    .prefetch_glb_rvalid(prefetch_glb_rvalid),
    .prefetch_write     (prefetch_write),
    .fill_done          (fill_done),
    .accept             (accept),
    .reread             (reread),
    .peek               (peek),
    .merging            (state_q == 3'd5)
);

bind hsl_gpf_search hsl_gpf_search_chk u_hsl_gpf_search_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .abort        (abort),
    .done         (done),
    .path_valid   (path_valid),
    .path_taken   (path_taken),
    .path_vertices(path_vertices),
    .found        (found),
    .k            (k_q),
    .nodes        (nodes_q),
    .heap_drop    (heap_drop),
    .batch_dropped(dropped),
    .heap_valid   (heap_valid),
    .heap_extract (heap_extract),
    .heap_empty   (heap_empty),
    .walk_busy    (walk_busy),
    .truncated    (truncated)
);

module hsl_gpf_relax_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       word_valid,
    input logic       admit,
    input logic       batch_full,
    input logic [7:0] queue_valid,
    input logic [8:0] count,
    input logic       heap_insert_accept,
    input logic       root_ok,
    input logic       heap_empty
);

  // SEARCH COUNT AND QUEUE
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 9'd256);

  a_admit_empty_queue :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> batch_full && queue_valid == 8'd0);

  a_word_into_empty_batch :
  assert property (@(posedge clk) disable iff (!rst_n || flush) word_valid |-> !batch_full);

  a_insert_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) heap_insert_accept |-> queue_valid != 8'd0);

  // Every queued entry is counted by the search.
  a_queue_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(queue_valid) <= count);

  a_root_ok_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) root_ok |-> !heap_empty);

endmodule

module hsl_gpf_walk_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       abort,
    input logic       start,
    input logic       busy,
    input logic       path_valid,
    input logic       path_taken,
    input logic [8:0] path_vertices,
    input logic       node_read,
    input logic       node_port_free
);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  a_path_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_valid && !path_taken && !abort |=> path_valid && $stable(
      path_vertices
  ));

  a_read_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) node_read |-> node_port_free);

endmodule

module hsl_gpf_port_chk (
    input logic clk,
    input logic rst_n,
    input logic main_ready,
    input logic bubble_ready,
    input logic search_ready,
    input logic rec_ready,
    input logic rec_glb_req,
    input logic rec_glb_gnt,
    input logic glb_req,
    input logic glb_gnt
);

  // One requester at a time sees the cache take its request.
  a_one_cache_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {main_ready, bubble_ready, search_ready, rec_ready}
  ));

  a_write_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rec_glb_gnt |-> rec_glb_req && glb_req && glb_gnt);

endmodule

bind hsl_gpf_relax hsl_gpf_relax_chk u_hsl_gpf_relax_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (flush),
    .word_valid        (word_valid),
    .admit             (admit),
    .batch_full        (batch_full_q),
    .queue_valid       (queue_valid_q),
    .count             (count_q),
    .heap_insert_accept(heap_insert_accept),
    .root_ok           (root_ok),
    .heap_empty        (heap_empty)
);

bind hsl_gpf_walk hsl_gpf_walk_chk u_hsl_gpf_walk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .start         (start),
    .busy          (busy),
    .path_valid    (path_valid),
    .path_taken    (path_taken),
    .path_vertices (path_vertices),
    .node_read     (node_read),
    .node_port_free(node_port_free)
);

bind hsl_gpf_port hsl_gpf_port_chk u_hsl_gpf_port_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .main_ready  (main_ready),
    .bubble_ready(bubble_ready),
    .search_ready(search_ready),
    .rec_ready   (rec_ready),
    .rec_glb_req (rec_glb_req),
    .rec_glb_gnt (rec_glb_gnt),
    .glb_req     (glb_req),
    .glb_gnt     (glb_gnt)
);
