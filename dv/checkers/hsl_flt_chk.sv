// Bound assertions for hsl_flt.
module hsl_flt_chk (
    input logic clk,
    input logic rst_n,

    // operations
    input logic         seq_flt_cmd_valid,
    input logic         flt_seq_cmd_ready,
    input logic [251:0] seq_xcmd,
    input logic         flt_seq_done_valid,
    input logic         seq_flt_done_ready,
    input logic [  2:0] flt_seq_done_op,

    // streams out
    input logic         flt_seq_item_valid,
    input logic         seq_flt_item_ready,
    input logic [159:0] flt_seq_item,
    input logic         flt_seq_tile_valid,
    input logic         seq_flt_tile_ready,
    input logic [ 69:0] flt_seq_tile,
    input logic         flt_pea_gc_valid,
    input logic         pea_flt_gc_ready,
    input logic [172:0] flt_pea_gc,
    input logic [ 12:0] flt_gpf_chain_count,
    input logic         flt_gpf_chain_closed,
    input logic         flt_gpf_overflow,
    input logic         flt_dma_wr_req_valid,
    input logic         dma_flt_wr_req_ready,
    input logic [ 89:0] flt_dma_wr_req,
    input logic         flt_dma_wr_done_ready,
    input logic         dma_flt_wr_done_valid,

    // streams in
    input logic         pea_flt_anchor_valid,
    input logic         flt_pea_anchor_ready,
    input logic [112:0] pea_flt_anchor,
    input logic         pea_flt_chain_valid,
    input logic         flt_pea_chain_ready,
    input logic [160:0] pea_flt_chain,
    input logic         pea_flt_gcr_valid,
    input logic         flt_pea_gcr_ready,
    input logic [ 40:0] pea_flt_gcr,
    input logic         pea_flt_ed_valid,
    input logic         flt_pea_ed_ready,
    input logic [ 49:0] pea_flt_ed,
    input logic         gpf_flt_pair_valid,
    input logic         flt_gpf_pair_ready,
    input logic [175:0] gpf_flt_pair,
    input logic         tbk_flt_run_valid,
    input logic         flt_tbk_run_ready,
    input logic [ 99:0] tbk_flt_run,
    input logic         tbk_flt_pen_valid,
    input logic         flt_tbk_pen_ready,

    // buffer port 6
    input logic         glb_req,
    input logic         glb_we,
    input logic [ 15:0] glb_addr,
    input logic [255:0] glb_wdata,
    input logic         glb_gnt,
    input logic         glb_rvalid,

    // internal
    input logic        edit_item_valid,
    input logic        align_item_valid,
    input logic        exec_busy_q,
    input logic        exec_done_q,
    input logic        wb_done_q,
    input logic [11:0] client_gnt,
    input logic [11:0] client_rvalid,
    input logic        align_done,
    input logic [ 7:0] mapq,
    input logic        start_lc,
    input logic [15:0] chain_base,
    input logic [15:0] region_top,
    input logic [12:0] chain_count,
    input logic [15:0] pair_count,
    input logic        pair_write_pending,
    input logic        edit_read
);

  `include "hsl_defs.vh"

  localparam logic [2:0] OP_LC = 3'd0;
  localparam logic [2:0] OP_ALIGN = 3'd3;
  localparam logic [2:0] OP_WRITEBACK = 3'd4;
  localparam logic [2:0] OP_RELEASE = 3'd5;

  // HANDSHAKES OUT
  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_item_valid && !seq_flt_item_ready |=> flt_seq_item_valid && $stable(
      flt_seq_item
  ));

  a_tile_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_tile_valid && !seq_flt_tile_ready |=> flt_seq_tile_valid && $stable(
      flt_seq_tile
  ));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_done_valid && !seq_flt_done_ready |=> flt_seq_done_valid && $stable(
      flt_seq_done_op
  ));

  a_gc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_pea_gc_valid && !pea_flt_gc_ready |=> flt_pea_gc_valid && $stable(
      flt_pea_gc
  ));

  a_dma_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_dma_wr_req_valid && !dma_flt_wr_req_ready |=>
      flt_dma_wr_req_valid && $stable(
      flt_dma_wr_req
  ));

  // BUFFER PORT
  a_glb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) glb_req && !glb_gnt |=> glb_req && $stable(
      {glb_we, glb_addr, glb_wdata}
  ));

  a_glb_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_gnt));

  a_glb_grant_follows_port :
  assert property (@(posedge clk) disable iff (!rst_n) (client_gnt != '0) == (glb_req && glb_gnt));

  // The port register never takes a client again in the cycle of its grant,
  // so one request gets one grant.
  a_glb_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n) client_gnt != '0 |=> (client_gnt & $past(
      client_gnt
  )) == '0);

  a_glb_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_req && glb_gnt && !glb_we |-> ##HSL_GLB_RD_LAT glb_rvalid && $onehot(
      client_rvalid
  ));

  a_glb_no_stray_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(glb_req && glb_gnt && !glb_we) |-> ##HSL_GLB_RD_LAT client_rvalid == '0);

  // HANDSHAKES IN (obligations of the neighbours)
  a_anchor_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_flt_anchor_valid && !flt_pea_anchor_ready |=>
      pea_flt_anchor_valid && $stable(
      pea_flt_anchor
  ));

  a_chain_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_flt_chain_valid && !flt_pea_chain_ready |=> pea_flt_chain_valid && $stable(
      pea_flt_chain
  ));

  a_gcr_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_flt_gcr_valid && !flt_pea_gcr_ready |=> pea_flt_gcr_valid && $stable(
      pea_flt_gcr
  ));

  a_ed_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pea_flt_ed_valid && !flt_pea_ed_ready |=> pea_flt_ed_valid && $stable(
      pea_flt_ed
  ));

  a_pair_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gpf_flt_pair_valid && !flt_gpf_pair_ready |=> gpf_flt_pair_valid && $stable(
      gpf_flt_pair
  ));

  a_run_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbk_flt_run_valid && !flt_tbk_run_ready |=> tbk_flt_run_valid && $stable(
      tbk_flt_run
  ));

  a_cmd_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_flt_cmd_valid && !flt_seq_cmd_ready |=> seq_flt_cmd_valid && $stable(
      seq_xcmd
  ));

  // CHAIN TABLE AND PAIR LIST
  // The path finder reads the chain table behind the count, so the count
  // only grows within a tile and is final once closed.
  a_chain_count_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start_lc |=> start_lc || flt_gpf_chain_count >= $past(
      flt_gpf_chain_count
  ));

  a_chain_count_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_gpf_chain_closed && !start_lc |=> start_lc ||
      (flt_gpf_chain_closed && $stable(
      flt_gpf_chain_count
  )));

  // Closed never rises with the count, so the last word is in the count
  // before the path finder can see the tile as closed.
  a_chain_closed_after_count :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      flt_gpf_chain_closed
  ) |-> $stable(
      flt_gpf_chain_count
  ));

  a_chain_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start_lc |-> flt_gpf_chain_count <= chain_count);

  a_tables_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start_lc && (chain_count != '0 || pair_count != '0) |->
      {1'b0, chain_base} + 17'(chain_count) <= {1'b0, region_top} - {1'b0, pair_count});

  // EDIT reads pair words that the path finder's results wrote.
  a_edit_after_pair_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      edit_read |-> !pair_write_pending && !gpf_flt_pair_valid);

  // INVARIANTS
  // Edit and alignment items share one stream, so only one side may offer.
  a_one_item_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(edit_item_valid && align_item_valid));

  a_exec_state :
  assert property (@(posedge clk) disable iff (!rst_n) !(exec_busy_q && exec_done_q));

  // RELEASE alone may arrive while ALIGN runs.
  a_exec_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_flt_cmd_valid && flt_seq_cmd_ready && seq_xcmd[2:0] != OP_WRITEBACK |->
      (!exec_busy_q || seq_xcmd[2:0] == OP_RELEASE) && !exec_done_q);

  a_done_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_done_valid && !exec_done_q |-> wb_done_q && flt_seq_done_op == OP_WRITEBACK);

  a_done_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_done_valid |-> flt_seq_done_op <= OP_RELEASE);

  a_mapq_range :
  assert property (@(posedge clk) disable iff (!rst_n) align_done |-> mapq <= 8'd60);

  a_tile_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_tile_valid |-> flt_seq_tile[25:18] <= 8'd7);

  // A tile result names the error of its status: anchors out of order are a
  // CHECK error, and a read error comes from the anchor or query load.
  a_bad_anchors_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_tile_valid && (flt_seq_tile[25:18] == 8'd6) |->
      (flt_seq_tile[33:26] == 8'h04) && (flt_seq_tile[37:34] == 4'd8));

  a_read_error_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_seq_tile_valid && (flt_seq_tile[25:18] == 8'd3) && (flt_seq_tile[33:27] == 7'h08) |->
      (flt_seq_tile[37:34] == 4'd3) || (flt_seq_tile[37:34] == 4'd4));

  a_record_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_dma_wr_req_valid |-> flt_dma_wr_req[67:64] == 4'd6);

  a_record_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_dma_wr_req_valid |-> flt_dma_wr_req[4:0] == 5'd0 && flt_dma_wr_req[44:40] == 5'd0 &&
      flt_dma_wr_req[63:40] != '0);

  a_items_edit_or_align :
  assert property (@(posedge clk) disable iff (!rst_n) flt_seq_item_valid |-> exec_busy_q);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        flt_seq_cmd_ready,
        flt_seq_done_valid,
        flt_seq_item_valid,
        flt_seq_tile_valid,
        flt_pea_gc_valid,
        flt_gpf_chain_closed,
        flt_gpf_overflow,
        flt_dma_wr_req_valid,
        flt_dma_wr_done_ready,
        glb_req,
        flt_pea_anchor_ready,
        flt_pea_chain_ready,
        flt_pea_gcr_ready,
        flt_pea_ed_ready,
        flt_gpf_pair_ready,
        flt_tbk_run_ready,
        flt_tbk_pen_ready
      }
  ));

  a_reset_quiet :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !flt_seq_done_valid && !flt_seq_item_valid && !flt_seq_tile_valid && !flt_pea_gc_valid &&
      !flt_gpf_chain_closed && !flt_dma_wr_req_valid && !glb_req);

  // COVERAGE
  c_item_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) flt_seq_item_valid && !seq_flt_item_ready);

  c_wb_during_lc :
  cover property (@(posedge clk) disable iff (!rst_n) flt_dma_wr_req_valid && exec_busy_q);

  c_align_done :
  cover property (@(posedge clk) disable iff (!rst_n) flt_seq_done_valid && flt_seq_done_op == OP_ALIGN);

  c_lc_done :
  cover property (@(posedge clk) disable iff (!rst_n) flt_seq_done_valid && flt_seq_done_op == OP_LC);

  c_done_error :
  cover property (@(posedge clk) disable iff (!rst_n) dma_flt_wr_done_valid && flt_dma_wr_done_ready);

endmodule

bind hsl_flt hsl_flt_chk u_hsl_flt_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_flt_cmd_valid    (seq_flt_cmd_valid),
    .flt_seq_cmd_ready    (flt_seq_cmd_ready),
    .seq_xcmd             (seq_xcmd),
    .flt_seq_done_valid   (flt_seq_done_valid),
    .seq_flt_done_ready   (seq_flt_done_ready),
    .flt_seq_done_op      (flt_seq_done_op),
    .flt_seq_item_valid   (flt_seq_item_valid),
    .seq_flt_item_ready   (seq_flt_item_ready),
    .flt_seq_item         (flt_seq_item),
    .flt_seq_tile_valid   (flt_seq_tile_valid),
    .seq_flt_tile_ready   (seq_flt_tile_ready),
    .flt_seq_tile         (flt_seq_tile),
    .flt_pea_gc_valid     (flt_pea_gc_valid),
    .pea_flt_gc_ready     (pea_flt_gc_ready),
    .flt_pea_gc           (flt_pea_gc),
    .flt_gpf_chain_count  (flt_gpf_chain_count),
    .flt_gpf_chain_closed (flt_gpf_chain_closed),
    .flt_gpf_overflow     (flt_gpf_overflow),
    .flt_dma_wr_req_valid (flt_dma_wr_req_valid),
    .dma_flt_wr_req_ready (dma_flt_wr_req_ready),
    .flt_dma_wr_req       (flt_dma_wr_req),
    .flt_dma_wr_done_ready(flt_dma_wr_done_ready),
    .dma_flt_wr_done_valid(dma_flt_wr_done_valid),
    .pea_flt_anchor_valid (pea_flt_anchor_valid),
    .flt_pea_anchor_ready (flt_pea_anchor_ready),
    .pea_flt_anchor       (pea_flt_anchor),
    .pea_flt_chain_valid  (pea_flt_chain_valid),
    .flt_pea_chain_ready  (flt_pea_chain_ready),
    .pea_flt_chain        (pea_flt_chain),
    .pea_flt_gcr_valid    (pea_flt_gcr_valid),
    .flt_pea_gcr_ready    (flt_pea_gcr_ready),
    .pea_flt_gcr          (pea_flt_gcr),
    .pea_flt_ed_valid     (pea_flt_ed_valid),
    .flt_pea_ed_ready     (flt_pea_ed_ready),
    .pea_flt_ed           (pea_flt_ed),
    .gpf_flt_pair_valid   (gpf_flt_pair_valid),
    .flt_gpf_pair_ready   (flt_gpf_pair_ready),
    .gpf_flt_pair         (gpf_flt_pair),
    .tbk_flt_run_valid    (tbk_flt_run_valid),
    .flt_tbk_run_ready    (flt_tbk_run_ready),
    .tbk_flt_run          (tbk_flt_run),
    .tbk_flt_pen_valid    (tbk_flt_pen_valid),
    .flt_tbk_pen_ready    (flt_tbk_pen_ready),
    .glb_req              (glb_req),
    .glb_we               (glb_we),
    .glb_addr             (glb_addr),
    .glb_wdata            (glb_wdata),
    .glb_gnt              (glb_gnt),
    .glb_rvalid           (glb_rvalid),
    .edit_item_valid      (edit_item_valid),
    .align_item_valid     (align_item_valid),
    .exec_busy_q          (exec_busy_q),
    .exec_done_q          (exec_done_q),
    .wb_done_q            (wb_done_q),
    .client_gnt           (client_gnt),
    .client_rvalid        (client_rvalid),
    .align_done           (align_done),
    .mapq                 (mapq),
    .start_lc             (start_lc_q),
    .chain_base           (chain_base),
    .region_top           (region_top),
    .chain_count          (chain_count),
    .pair_count           (pair_count),
    .pair_write_pending   (u_lc.pair_out_valid || u_lc.pair_in_valid),
    .edit_read            (glb_edit_req)
);

// Pass order, reads and returns of the edit-distance reader.
module hsl_flt_edit_chk #(
    parameter int LAT = 4,
    parameter int CREDITS = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [ 1:0] state_q,
    input logic [ 2:0] pass_q,
    input logic [ 7:0] passes_q,
    input logic        list_active_q,
    input logic        read_req,
    input logic [15:0] read_addr,
    input logic        read_gnt,
    input logic        read_rvalid,
    input logic        returned,
    input logic        tag_valid,
    input logic        tag_in_ready,
    input logic        taken_push,
    input logic        taken_in_ready,
    input logic        list_drop,
    input logic        record_push,
    input logic        record_in_ready,
    input logic        taken_pop,
    input logic [15:0] head_index,
    input logic [ 7:0] list_used_q,
    input logic [ 7:0] record_used_q,
    input logic        map_valid_q,
    input logic        map_full
);
  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_READ = 2'd2;

  // Passes run in order, each at most once per step.
  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_active_q && $past(list_active_q) && !start |-> pass_q >= $past(pass_q));

  a_pass_has_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) list_active_q |-> passes_q[pass_q]);

  a_list_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) list_active_q |-> state_q == ST_READ);

  // A request is held with its address until its grant.
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req && !read_gnt |=> read_req && $stable(read_addr));

  // Every read has its tag and returns exactly LAT cycles after its grant.
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_req && read_gnt |-> tag_in_ready);

  a_return_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_req && read_gnt |-> ##LAT returned);

  a_return_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) returned |-> tag_valid && read_rvalid);

  // Credits keep room for every returning word, and the pass map sends only
  // pair words of their pass with several paths.
  a_list_credits :
  assert property (@(posedge clk) disable iff (!rst_n) list_used_q <= CREDITS);

  a_record_credits :
  assert property (@(posedge clk) disable iff (!rst_n) record_used_q <= CREDITS);

  a_taken_room :
  assert property (@(posedge clk) disable iff (!rst_n) taken_push |-> taken_in_ready);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> record_in_ready);

  a_no_list_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !list_drop);

  a_map_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) map_valid_q |-> !map_full);

  // TILE OF EVERY RETURNED WORD
  // The checker numbers the steps and keeps the step of every read from its
  // request, so a word that returns into a later step is caught.
  logic [7:0] step_q;
  logic [7:0] request_step_q;
  logic [7:0] read_step_q[LAT];
  logic       requesting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      requesting_q <= 1'b0;
      request_step_q <= '0;
      foreach (read_step_q[n]) read_step_q[n] <= '0;
    end else begin
      if (start) step_q <= step_q + 8'd1;
      requesting_q <= read_req && !read_gnt;
      if (read_req && !requesting_q) request_step_q <= step_q;
      read_step_q[0] <= (read_req && !requesting_q) ? step_q : request_step_q;
      for (int n = 1; n < LAT; n++) read_step_q[n] <= read_step_q[n-1];
    end
  end

  a_return_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      returned |-> read_step_q[LAT-1] == step_q && state_q == ST_READ);

  // No pair is taken twice in one step.
  bit taken_seen[int];

  always_ff @(posedge clk) begin
    if (!rst_n || start) taken_seen.delete();
    else if (taken_pop) taken_seen[head_index] = 1'b1;
  end

  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) taken_pop |-> !taken_seen.exists(head_index));
endmodule

bind hsl_flt_edit hsl_flt_edit_chk #(
    .LAT    (HSL_GLB_RD_LAT),
    .CREDITS(HSL_FLT_EDIT_CREDITS)
) u_hsl_flt_edit_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .state_q        (state_q),
    .pass_q         (pass_q),
    .passes_q       (passes_q),
    .list_active_q  (list_active_q),
    .read_req       (read_req),
    .read_addr      (read_addr),
    .read_gnt       (read_gnt),
    .read_rvalid    (read_rvalid),
    .returned       (returned),
    .tag_valid      (tag_valid),
    .tag_in_ready   (tag_in_ready),
    .taken_push     (taken_push),
    .taken_in_ready (taken_in_ready),
    .list_drop      (list_drop),
    .record_push    (record_push),
    .record_in_ready(record_in_ready),
    .taken_pop      (taken_pop),
    .head_index     (head_index),
    .list_used_q    (8'(list_used_q)),
    .record_used_q  (8'(record_used_q)),
    .map_valid_q    (map_valid_q),
    .map_full       (&map_count_q)
);

// Chain and pair streams of the graph chaining sender.
module hsl_flt_gc_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] sd_state_q,
    input logic       send_rvalid,
    input logic       kind_valid,
    input logic       kind_in_ready,
    input logic       send_gnt,
    input logic       chain_back,
    input logic       chain_in_ready,
    input logic       pair_back,
    input logic       pair_in_ready,
    input logic       read_req_q,
    input logic [2:0] chain_flight_q,
    input logic [2:0] pair_flight_q,
    input logic       chain_word_valid,
    input logic       pair_word_valid
);
  localparam logic [2:0] SD_IDLE = 3'd0;

  a_stream_kind_room :
  assert property (@(posedge clk) disable iff (!rst_n) send_gnt |-> kind_in_ready);

  a_stream_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n) send_rvalid |-> kind_valid);

  a_stream_chain_room :
  assert property (@(posedge clk) disable iff (!rst_n) chain_back |-> chain_in_ready);

  a_stream_pair_room :
  assert property (@(posedge clk) disable iff (!rst_n) pair_back |-> pair_in_ready);

  // Every word read for a step is used by it, so nothing is left for the next.
  a_streams_empty_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_state_q == SD_IDLE |-> !read_req_q && chain_flight_q == '0 && pair_flight_q == '0 &&
      !chain_word_valid && !pair_word_valid);
endmodule

bind hsl_flt_gc hsl_flt_gc_chk u_hsl_flt_gc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sd_state_q      (sd_state_q),
    .send_rvalid     (send_rvalid),
    .kind_valid      (kind_valid),
    .kind_in_ready   (kind_in_ready),
    .send_gnt        (send_gnt),
    .chain_back      (chain_back),
    .chain_in_ready  (chain_in_ready),
    .pair_back       (pair_back),
    .pair_in_ready   (pair_in_ready),
    .read_req_q      (read_req_q),
    .chain_flight_q  (chain_flight_q),
    .pair_flight_q   (pair_flight_q),
    .chain_word_valid(chain_word_valid),
    .pair_word_valid (pair_word_valid)
);

// Pair table of the edit-distance result fold.
module hsl_flt_edit_fold_chk #(
    parameter int ENTRIES = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic                       alloc_valid,
    input logic                       table_room,
    input logic [        ENTRIES-1:0] used_q,
    input logic [        ENTRIES-1:0] writing_q,
    input logic [               15:0] entry_pair_q[ENTRIES],
    input logic                       head_valid,
    input logic [               15:0] head_id,
    input logic [               63:0] tag_used_q,
    input logic                       path_valid,
    input logic                       path_room,
    input logic [                5:0] head_tag,
    input logic                       fold_valid_q,
    input logic [$clog2(ENTRIES)-1:0] fold_entry_q,
    input logic [                4:0] fold_rank_q,
    input logic [        ENTRIES-1:0] best_valid_q,
    input logic [                4:0] best_rank_q [ENTRIES],
    input logic                       pair_req,
    input logic                       pair_gnt,
    input logic [               15:0] pair_addr,
    input logic                       update_req,
    input logic                       update_gnt,
    input logic [               15:0] update_addr,
    input logic                       busy
);
  logic [ENTRIES-1:0] hits;

  always_comb foreach (hits[e]) hits[e] = used_q[e] && entry_pair_q[e] == head_id;

  // Every result finds exactly one entry in use for its pair.
  a_result_entry :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> $onehot(hits));

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> table_room);

  a_writing_used :
  assert property (@(posedge clk) disable iff (!rst_n) (writing_q & ~used_q) == '0);


  // A step starts with an empty table, because EDIT is answered only once it is empty.
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // The reader writes a path entry only while one is free.
  a_path_room :
  assert property (@(posedge clk) disable iff (!rst_n) path_valid |-> path_room);

  // A pair's paths have distinct ranks and each returns one result, so a result never meets
  // its own rank as the best of its pair.
  a_rank_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fold_valid_q && best_valid_q[fold_entry_q] |-> fold_rank_q != best_rank_q[fold_entry_q]);

  // Every result names a path entry in use.
  a_result_path :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> tag_used_q[head_tag]);

  // Reads and writes are held with their addresses until their grants.
  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_req && !pair_gnt |=> pair_req && $stable(pair_addr));

  a_update_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_req && !update_gnt |=> update_req && $stable(update_addr));
endmodule

bind hsl_flt_edit_fold hsl_flt_edit_fold_chk #(
    .ENTRIES(ENTRIES)
) u_hsl_flt_edit_fold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .alloc_valid (alloc_valid),
    .table_room  (table_room),
    .used_q      (used_q),
    .writing_q   (writing_q),
    .entry_pair_q(entry_pair_q),
    .head_valid  (head_valid),
    .head_id     (head_id),
    .tag_used_q  (tag_used_q),
    .path_valid  (path_valid),
    .path_room   (path_room),
    .head_tag    (head_tag),
    .fold_valid_q(fold_valid_q),
    .fold_entry_q(fold_entry_q),
    .fold_rank_q (fold_rank_q),
    .best_valid_q(best_valid_q),
    .best_rank_q (best_rank_q),
    .pair_req    (pair_req),
    .pair_gnt    (pair_gnt),
    .pair_addr   (pair_addr),
    .update_req  (update_req),
    .update_gnt  (update_gnt),
    .update_addr (update_addr),
    .busy        (busy)
);

// A tile that ended with IR_OVERFLOW gets no edit-distance item.
module hsl_flt_overflow_chk (
    input logic clk,
    input logic rst_n,
    input logic tile_overflow,
    input logic edit_item_valid
);
  a_overflow_no_edit_item :
  assert property (@(posedge clk) disable iff (!rst_n) edit_item_valid |-> !tile_overflow);
endmodule

bind hsl_flt hsl_flt_overflow_chk u_hsl_flt_overflow_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tile_overflow  (tile_overflow),
    .edit_item_valid(edit_item_valid)
);
