// Bound assertions for hsl_seq.
module hsl_seq_chk #(
    parameter int ROWS = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic            cmd_seq_job_valid,
    input logic            seq_cmd_job_ready,
    input logic [     1:0] cmd_seq_job_slot,
    input logic [     2:0] cmd_seq_abort,
    input logic            seq_cmd_tile_valid,
    input logic            cmd_seq_tile_ready,
    input logic [    69:0] seq_cmd_tile,
    input logic            seq_cmd_job_valid,
    input logic            cmd_seq_job_done_ready,
    input logic [    21:0] seq_cmd_job,
    input logic            seq_dma_td_req_valid,
    input logic            dma_seq_td_req_ready,
    input logic [    89:0] seq_dma_td_req,
    input logic            seq_dma_load_req_valid,
    input logic            dma_seq_load_req_ready,
    input logic [    89:0] seq_dma_load_req,
    input logic            seq_dma_pf_req_valid,
    input logic            dma_seq_pf_req_ready,
    input logic [    89:0] seq_dma_pf_req,
    input logic            glb_query_req,
    input logic            glb_query_gnt,
    input logic [    15:0] glb_query_addr,
    input logic            glb_query_we,
    input logic            glb_path_req,
    input logic            glb_path_gnt,
    input logic [    15:0] glb_path_addr,
    input logic            glb_path_we,
    input logic [   251:0] seq_xcmd,
    input logic            seq_pea_cmd_valid,
    input logic            pea_seq_cmd_ready,
    input logic            seq_gpf_cmd_valid,
    input logic            gpf_seq_cmd_ready,
    input logic            seq_flt_cmd_valid,
    input logic            flt_seq_cmd_ready,
    input logic            seq_tbk_cmd_valid,
    input logic            tbk_seq_cmd_ready,
    input logic [     1:0] seq_pea_mode,
    input logic            flt_seq_item_valid,
    input logic            seq_flt_item_ready,
    input logic [ROWS-1:0] seq_pea_item_valid,
    input logic [ROWS-1:0] pea_seq_item_ready,
    input logic [   159:0] seq_pea_item,
    input logic [ROWS-1:0] seq_pea_sbuf_we,
    input logic [     5:0] seq_prf_stall,
    input logic            seq_prf_tile_done,
    input logic            seq_gpf_swap,
    input logic [     2:0] topo_ready
);

  localparam logic [1:0] MODE_CHAIN = 2'd0;
  localparam logic [1:0] MODE_ALIGN = 2'd1;
  localparam logic [1:0] MODE_EDIT = 2'd2;
  localparam int STALL_GPF_WAIT = 0;
  localparam int STALL_MODE = 4;
  localparam int ITEM_EDIT_BIT = 16;

  // HANDSHAKES
  a_td_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dma_td_req_valid && !dma_seq_td_req_ready |=> seq_dma_td_req_valid &&
      $stable(
      seq_dma_td_req
  ));

  a_load_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dma_load_req_valid && !dma_seq_load_req_ready |=> seq_dma_load_req_valid &&
      $stable(
      seq_dma_load_req
  ));

  a_pf_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dma_pf_req_valid && !dma_seq_pf_req_ready |=> seq_dma_pf_req_valid &&
      $stable(
      seq_dma_pf_req
  ));

  a_tile_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cmd_tile_valid && !cmd_seq_tile_ready |=> seq_cmd_tile_valid && $stable(
      seq_cmd_tile
  ));

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cmd_job_valid && !cmd_seq_job_done_ready |=> seq_cmd_job_valid && $stable(
      seq_cmd_job
  ));

  a_pea_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pea_cmd_valid && !pea_seq_cmd_ready |=> seq_pea_cmd_valid && $stable(
      seq_xcmd
  ));

  a_gpf_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_gpf_cmd_valid && !gpf_seq_cmd_ready |=> seq_gpf_cmd_valid && $stable(
      seq_xcmd
  ));

  a_flt_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_flt_cmd_valid && !flt_seq_cmd_ready |=> seq_flt_cmd_valid && $stable(
      seq_xcmd
  ));

  a_tbk_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_tbk_cmd_valid && !tbk_seq_cmd_ready |=> seq_tbk_cmd_valid && $stable(
      seq_xcmd
  ));

  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_pea_item_valid & ~pea_seq_item_ready) != '0 |=>
      (seq_pea_item_valid == $past(
      seq_pea_item_valid
  )) && $stable(
      seq_pea_item
  ));

  a_query_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_query_req && !glb_query_gnt |=> glb_query_req && $stable(
      glb_query_addr
  ));

  a_path_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_path_req && !glb_path_gnt |=> glb_path_req && $stable(
      glb_path_addr
  ));

  // INVARIANTS
  a_item_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(seq_pea_item_valid));

  a_feeder_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(glb_query_req && glb_query_we) && !(glb_path_req && glb_path_we));

  a_item_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_pea_item_valid & pea_seq_item_ready) != '0 |->
      seq_pea_mode == (seq_pea_item[ITEM_EDIT_BIT] ? MODE_EDIT : MODE_ALIGN));

  a_chain_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_pea_cmd_valid && pea_seq_cmd_ready |-> seq_pea_mode == MODE_CHAIN);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        seq_cmd_job_ready,
        seq_cmd_tile_valid,
        seq_cmd_job_valid,
        seq_dma_td_req_valid,
        seq_dma_load_req_valid,
        seq_dma_pf_req_valid,
        seq_pea_cmd_valid,
        seq_gpf_cmd_valid,
        seq_flt_cmd_valid,
        seq_tbk_cmd_valid,
        seq_pea_item_valid,
        seq_pea_sbuf_we,
        glb_query_req,
        glb_path_req,
        seq_flt_item_ready,
        seq_pea_mode,
        seq_gpf_swap
      }
  ));

  // RESET
  // Checked from the second edge in reset, because a run from a random start
  // may see its first edge before any falling edge of rst_n.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !seq_cmd_tile_valid && !seq_cmd_job_valid && !seq_dma_td_req_valid &&
      !seq_dma_load_req_valid && !seq_dma_pf_req_valid && !glb_query_req && !glb_path_req &&
      !seq_pea_cmd_valid && !seq_gpf_cmd_valid && !seq_flt_cmd_valid && !seq_tbk_cmd_valid &&
      (seq_pea_item_valid == '0) && (seq_pea_sbuf_we == '0) && !seq_gpf_swap &&
      (seq_prf_stall == '0) && !seq_prf_tile_done);

  // MODE SWITCH
  // Cycles from the last old-mode issue to the first new-mode issue, less the
  // dependency stalls counted in between, are never below three. The
  // testbench measures that they are exactly three without backpressure.
  logic [1:0] last_mode_q;
  logic       seen_q;
  int         since_q;
  int         stalls_q;
  logic       issue;
  logic [1:0] issue_mode;

  assign issue = (seq_pea_cmd_valid && pea_seq_cmd_ready) ||
      ((seq_pea_item_valid & pea_seq_item_ready) != '0);
  assign issue_mode = (seq_pea_cmd_valid && pea_seq_cmd_ready) ? MODE_CHAIN :
      (seq_pea_item[ITEM_EDIT_BIT] ? MODE_EDIT : MODE_ALIGN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_mode_q <= MODE_CHAIN;
      seen_q      <= 1'b0;
      since_q     <= 0;
      stalls_q    <= 0;
    end else if (issue) begin
      last_mode_q <= issue_mode;
      seen_q      <= 1'b1;
      since_q     <= 1;
      stalls_q    <= 0;
    end else begin
      since_q  <= since_q + 1;
      stalls_q <= stalls_q + int'(seq_prf_stall[STALL_MODE]) + int'(seq_prf_stall[STALL_GPF_WAIT]);
    end
  end

  a_mode_switch_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && seen_q && (issue_mode != last_mode_q) |-> since_q >= 3);

  a_mode_switch_stalls :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && seen_q && (issue_mode != last_mode_q) |-> since_q - stalls_q >= 3);

  // ABORTED JOBS
  // A request that is new in this cycle was decided in the last one, when
  // the abort of its job was already in.
  localparam int REQ_SLOT_LSB = 68;

  logic [3:0] abort_q;
  logic [2:0] req_open_q;
  logic [2:0] req_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q    <= '0;
      req_open_q <= '0;
    end else begin
      abort_q    <= {1'b0, cmd_seq_abort};
      req_open_q <= {
        seq_dma_pf_req_valid && !dma_seq_pf_req_ready,
        seq_dma_load_req_valid && !dma_seq_load_req_ready,
        seq_dma_td_req_valid && !dma_seq_td_req_ready
      };
    end
  end

  assign req_new = {seq_dma_pf_req_valid, seq_dma_load_req_valid, seq_dma_td_req_valid} &
      ~req_open_q;

  a_no_td_req_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_new[0] |-> !abort_q[seq_dma_td_req[REQ_SLOT_LSB+:2]]);

  a_no_load_req_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_new[1] |-> !abort_q[seq_dma_load_req[REQ_SLOT_LSB+:2]]);

  a_no_pf_req_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_new[2] |-> !abort_q[seq_dma_pf_req[REQ_SLOT_LSB+:2]]);

  // COVERAGE
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) seq_gpf_swap);

  c_multicast :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(seq_pea_sbuf_we));

  c_mode_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && seen_q && (issue_mode != last_mode_q));

  // IMAGE BEFORE RESULTS
  // No tile of a job reports before its image is in, so a failed image
  // leaves its job without tile results.
  a_tile_after_image :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cmd_tile_valid |-> topo_ready[seq_cmd_tile[1:0]]);

endmodule

// Bound assertions for the image header check of the topology halves.
module hsl_seq_topo_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pf_done_valid,
    input logic       done_error,
    input logic       done_format,
    input logic       header_ok,
    input logic       pf_half_q,
    input logic [1:0] valid_q
);

  a_format_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_format |-> pf_done_valid && !done_error);

  a_valid_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_done_valid && !header_ok |=> !valid_q[$past(pf_half_q)]);

  c_bad_magic :
  cover property (@(posedge clk) disable iff (!rst_n) done_format);

endmodule

bind hsl_seq_topo hsl_seq_topo_chk u_hsl_seq_topo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pf_done_valid(pf_done_valid),
    .done_error   (done_error),
    .done_format  (done_format),
    .header_ok    (header_ok),
    .pf_half_q    (pf_half_q),
    .valid_q      (valid_q)
);

bind hsl_seq hsl_seq_chk #(
    .ROWS(ROWS)
) u_hsl_seq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_seq_job_valid     (cmd_seq_job_valid),
    .seq_cmd_job_ready     (seq_cmd_job_ready),
    .cmd_seq_job_slot      (cmd_seq_job_slot),
    .cmd_seq_abort         (cmd_seq_abort),
    .seq_cmd_tile_valid    (seq_cmd_tile_valid),
    .cmd_seq_tile_ready    (cmd_seq_tile_ready),
    .seq_cmd_tile          (seq_cmd_tile),
    .seq_cmd_job_valid     (seq_cmd_job_valid),
    .cmd_seq_job_done_ready(cmd_seq_job_done_ready),
    .seq_cmd_job           (seq_cmd_job),
    .seq_dma_td_req_valid  (seq_dma_td_req_valid),
    .dma_seq_td_req_ready  (dma_seq_td_req_ready),
    .seq_dma_td_req        (seq_dma_td_req),
    .seq_dma_load_req_valid(seq_dma_load_req_valid),
    .dma_seq_load_req_ready(dma_seq_load_req_ready),
    .seq_dma_load_req      (seq_dma_load_req),
    .seq_dma_pf_req_valid  (seq_dma_pf_req_valid),
    .dma_seq_pf_req_ready  (dma_seq_pf_req_ready),
    .seq_dma_pf_req        (seq_dma_pf_req),
    .glb_query_req         (glb_query_req),
    .glb_query_gnt         (glb_query_gnt),
    .glb_query_addr        (glb_query_addr),
    .glb_query_we          (glb_query_we),
    .glb_path_req          (glb_path_req),
    .glb_path_gnt          (glb_path_gnt),
    .glb_path_addr         (glb_path_addr),
    .glb_path_we           (glb_path_we),
    .seq_xcmd              (seq_xcmd),
    .seq_pea_cmd_valid     (seq_pea_cmd_valid),
    .pea_seq_cmd_ready     (pea_seq_cmd_ready),
    .seq_gpf_cmd_valid     (seq_gpf_cmd_valid),
    .gpf_seq_cmd_ready     (gpf_seq_cmd_ready),
    .seq_flt_cmd_valid     (seq_flt_cmd_valid),
    .flt_seq_cmd_ready     (flt_seq_cmd_ready),
    .seq_tbk_cmd_valid     (seq_tbk_cmd_valid),
    .tbk_seq_cmd_ready     (tbk_seq_cmd_ready),
    .seq_pea_mode          (seq_pea_mode),
    .flt_seq_item_valid    (flt_seq_item_valid),
    .seq_flt_item_ready    (seq_flt_item_ready),
    .seq_pea_item_valid    (seq_pea_item_valid),
    .pea_seq_item_ready    (pea_seq_item_ready),
    .seq_pea_item          (seq_pea_item),
    .seq_pea_sbuf_we       (seq_pea_sbuf_we),
    .seq_prf_stall         (seq_prf_stall),
    .seq_prf_tile_done     (seq_prf_tile_done),
    .seq_gpf_swap          (seq_gpf_swap),
    .topo_ready            (topo_ready)
);

// The reservation register of the tile descriptor fetch against the queue
// count and the beats still requested.
module hsl_seq_jobs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] queue_count,
    input logic [3:0] beats_out_q,
    input logic [4:0] reserved_q,
    input logic [3:0] queue_free_q
);

  a_reserved_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_q == 5'(queue_count) + 5'(beats_out_q));

  a_free_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_free_q == ((reserved_q >= 5'd8) ? 4'd0 : 4'(5'd8 - reserved_q)));

endmodule

bind hsl_seq_jobs hsl_seq_jobs_chk u_hsl_seq_jobs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .queue_count (queue_count),
    .beats_out_q (beats_out_q),
    .reserved_q  (reserved_q),
    .queue_free_q(queue_free_q)
);
