// Proof harness for hsl_cmd_jobs: completion entries are written in landing order.
module cmd_complete_order (
    input wire         clk,
    input wire         rst_n,
    input wire         land_valid,
    input wire [511:0] land_desc,
    input wire [ 11:0] land_index,
    input wire         land_bad,
    input wire [  7:0] land_err_code,
    input wire         abort_valid,
    input wire [ 11:0] abort_index,
    input wire [ 34:0] cq_base,
    input wire [ 11:0] cq_mask,
    input wire [ 11:0] cq_head,
    input wire         wr_req_ready,
    input wire         wr_done_valid,
    input wire [ 11:0] wr_done,
    input wire         seq_cmd_job_ready,
    input wire         seq_cmd_tile_valid,
    input wire [ 69:0] seq_cmd_tile,
    input wire         seq_cmd_job_valid,
    input wire [ 21:0] seq_cmd_job,
    input wire         watch_pick
);

  localparam integer SQ_INDEX_LSB = 192;

  wire            slot_free;
  wire [     1:0] slot_alloc;
  wire            abort_pending;
  wire [    11:0] abort_pending_index;
  wire [    11:0] cq_tail;
  wire            cq_full;
  wire            completion_event;
  wire            fatal_event;
  wire            jobs_busy;
  wire            wr_req_valid;
  wire [    89:0] wr_req;
  wire [   255:0] wr_data;
  wire            wr_done_ready;
  wire [3*528-1:0] cmd_job_ctx;
  wire [     2:0] cmd_job_live;
  wire            cmd_seq_job_valid;
  wire [     1:0] cmd_seq_job_slot;
  wire [     2:0] cmd_seq_abort;
  wire            cmd_seq_tile_ready;
  wire            cmd_seq_job_done_ready;
  wire            prf_job_done;
  wire            prf_cq_full;

  hsl_cmd_jobs u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .land_valid            (land_valid),
      .land_desc             (land_desc),
      .land_index            (land_index),
      .land_bad              (land_bad),
      .land_err_code         (land_err_code),
      .slot_free             (slot_free),
      .slot_alloc            (slot_alloc),
      .abort_valid           (abort_valid),
      .abort_index           (abort_index),
      .abort_write           (1'b0),
      .abort_write_index     (12'd0),
      .abort_pending         (abort_pending),
      .abort_pending_index   (abort_pending_index),
      .cq_base               (cq_base),
      .cq_mask               (cq_mask),
      .cq_head               (cq_head),
      .cq_tail               (cq_tail),
      .cq_full               (cq_full),
      .completion_event      (completion_event),
      .fatal_event           (fatal_event),
      .jobs_busy             (jobs_busy),
      .wr_req_valid          (wr_req_valid),
      .wr_req_ready          (wr_req_ready),
      .wr_req                (wr_req),
      .wr_data               (wr_data),
      .wr_done_valid         (wr_done_valid),
      .wr_done_ready         (wr_done_ready),
      .wr_done               (wr_done),
      .cmd_job_ctx           (cmd_job_ctx),
      .cmd_job_live          (cmd_job_live),
      .cmd_seq_job_valid     (cmd_seq_job_valid),
      .seq_cmd_job_ready     (seq_cmd_job_ready),
      .cmd_seq_job_slot      (cmd_seq_job_slot),
      .cmd_seq_abort         (cmd_seq_abort),
      .read_kill             (),
      .seq_cmd_tile_valid    (seq_cmd_tile_valid),
      .cmd_seq_tile_ready    (cmd_seq_tile_ready),
      .seq_cmd_tile          (seq_cmd_tile),
      .seq_cmd_job_valid     (seq_cmd_job_valid),
      .cmd_seq_job_done_ready(cmd_seq_job_done_ready),
      .seq_cmd_job           (seq_cmd_job),
      .prf_job_done          (prf_job_done),
      .prf_cq_full           (prf_cq_full)
  );

  // RESET ONCE
  reg started_q = 1'b0;
  reg live_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    live_q    <= started_q;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  // FETCH RULE
  // A job lands only into a free slot.
  always @(*) begin
    if (land_valid) begin
      assume (slot_free);
    end
  end

  // SCOREBOARD
  // Jobs landed and not yet written, and one watched job with the number of
  // jobs ahead of it.
  wire       write = wr_req_valid && wr_req_ready;

  reg  [2:0] held_q;
  reg        watching_q;
  reg [11:0] watch_index_q;
  reg  [2:0] watch_ahead_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= 3'd0;
      watching_q <= 1'b0;
    end else begin
      held_q <= held_q + land_valid - write;
      if (watching_q && write) begin
        if (watch_ahead_q == 3'd0) begin
          watching_q <= 1'b0;
        end else begin
          watch_ahead_q <= watch_ahead_q - 3'd1;
        end
      end
      if (land_valid && watch_pick && !watching_q) begin
        watching_q    <= 1'b1;
        watch_index_q <= land_index;
        watch_ahead_q <= held_q - write;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      assert (held_q <= 3'd3);
      if (write) begin
        assert (held_q != 3'd0);
      end
      if (watching_q && write && watch_ahead_q == 3'd0) begin
        assert (wr_data[SQ_INDEX_LSB+:12] == watch_index_q);
      end
    end
  end

endmodule
