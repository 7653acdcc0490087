// Bound assertions for hsl_cmd.
module hsl_cmd_chk (
    input logic             clk,
    input logic             rst_n,
    input logic             s_axil_awready,
    input logic             s_axil_wready,
    input logic             s_axil_arready,
    input logic             s_axil_bvalid,
    input logic             s_axil_bready,
    input logic [      1:0] s_axil_bresp,
    input logic             s_axil_rvalid,
    input logic             s_axil_rready,
    input logic [     31:0] s_axil_rdata,
    input logic             irq,
    input logic             cmd_dma_rd_req_valid,
    input logic             dma_cmd_rd_req_ready,
    input logic [     89:0] cmd_dma_rd_req,
    input logic             cmd_dma_wr_req_valid,
    input logic             dma_cmd_wr_req_ready,
    input logic [     89:0] cmd_dma_wr_req,
    input logic [    255:0] cmd_dma_wr_data,
    input logic             dma_cmd_wr_done_valid,
    input logic             cmd_dma_wr_done_ready,
    input logic [3*528-1:0] cmd_job_ctx,
    input logic [      2:0] cmd_job_live,
    input logic             cmd_seq_job_valid,
    input logic             seq_cmd_job_ready,
    input logic [      1:0] cmd_seq_job_slot,
    input logic [      2:0] cmd_seq_abort,
    input logic [      5:0] cmd_prf_index,
    input logic             fatal,
    input logic [      1:0] irq_status,
    input logic [      1:0] irq_enable
);

  // RESET
  // A run from a random start can take its first edge before any falling
  // edge of rst_n, while the flops are still unreset, so the check waits for
  // the first reset edge that the flops see.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !irq && !cmd_dma_rd_req_valid &&
      !cmd_dma_wr_req_valid && !cmd_seq_job_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        irq,
        cmd_dma_rd_req_valid,
        cmd_dma_wr_req_valid,
        cmd_seq_job_valid,
        cmd_job_live,
        cmd_seq_abort,
        cmd_prf_index
      }
  ));

  // REGISTER PORT
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00);

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == |($past(
      irq_status
  ) & $past(
      irq_enable
  )));

  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $past(fatal) |-> fatal && irq_status[1]);

  // MEMORY REQUESTS
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_rd_req_valid && !dma_cmd_rd_req_ready |=>
      cmd_dma_rd_req_valid && $stable(
      cmd_dma_rd_req
  ));

  a_wr_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_wr_req_valid && !dma_cmd_wr_req_ready |=>
      cmd_dma_wr_req_valid && $stable(
      cmd_dma_wr_req
  ) && $stable(
      cmd_dma_wr_data
  ));

  a_rd_req_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_rd_req_valid |-> cmd_dma_rd_req[5:0] == 6'd0 && cmd_dma_rd_req[63:40] == 24'd64 &&
      cmd_dma_rd_req[67:64] == 4'd1);

  a_wr_req_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_wr_req_valid |-> cmd_dma_wr_req[4:0] == 5'd0 && cmd_dma_wr_req[63:40] == 24'd32 &&
      cmd_dma_wr_req[67:64] == 4'd7);

  a_no_fetch_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
      fatal && !cmd_dma_rd_req_valid |=> !cmd_dma_rd_req_valid);

  a_one_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_wr_req_valid |-> !cmd_dma_wr_done_ready);

  // JOB HAND-OVER
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_seq_job_valid && !seq_cmd_job_ready |=>
      cmd_seq_job_valid && $stable(
      cmd_seq_job_slot
  ));

  a_job_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_seq_job_valid |-> cmd_seq_job_slot < 3 && cmd_job_live[cmd_seq_job_slot]);

  for (genvar s = 0; s < 3; s++) begin : g_slot
    a_context_stable :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_job_live[s] && $past(
        cmd_job_live[s]
    ) |-> $stable(
        cmd_job_ctx[s*528+:528]
    ));

    a_abort_live :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_seq_abort[s] |-> cmd_job_live[s]);

    c_abort :
    cover property (@(posedge clk) disable iff (!rst_n) cmd_seq_abort[s]);
  end

endmodule

bind hsl_cmd hsl_cmd_chk u_hsl_cmd_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awready       (s_axil_awready),
    .s_axil_wready        (s_axil_wready),
    .s_axil_arready       (s_axil_arready),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .irq                  (irq),
    .cmd_dma_rd_req_valid (cmd_dma_rd_req_valid),
    .dma_cmd_rd_req_ready (dma_cmd_rd_req_ready),
    .cmd_dma_rd_req       (cmd_dma_rd_req),
    .cmd_dma_wr_req_valid (cmd_dma_wr_req_valid),
    .dma_cmd_wr_req_ready (dma_cmd_wr_req_ready),
    .cmd_dma_wr_req       (cmd_dma_wr_req),
    .cmd_dma_wr_data      (cmd_dma_wr_data),
    .dma_cmd_wr_done_valid(dma_cmd_wr_done_valid),
    .cmd_dma_wr_done_ready(cmd_dma_wr_done_ready),
    .cmd_job_ctx          (cmd_job_ctx),
    .cmd_job_live         (cmd_job_live),
    .cmd_seq_job_valid    (cmd_seq_job_valid),
    .seq_cmd_job_ready    (seq_cmd_job_ready),
    .cmd_seq_job_slot     (cmd_seq_job_slot),
    .cmd_seq_abort        (cmd_seq_abort),
    .cmd_prf_index        (cmd_prf_index),
    .fatal                (u_regs.fatal_q),
    .irq_status           (u_regs.irq_status_q),
    .irq_enable           (u_regs.irq_enable_q)
);

// Bound assertions for the job slots of hsl_cmd.
module hsl_cmd_jobs_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         land_valid,
    input logic [ 11:0] land_index,
    input logic         wr_req_valid,
    input logic         wr_req_ready,
    input logic [255:0] wr_data
);

  // COMPLETION ORDER
  // Completion entries carry the ring index of their job and are written in
  // the order the jobs landed.
  logic [11:0] landed_q[$];
  logic        landed_any;
  logic [11:0] landed_head;
  int          landed_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q.delete();
    end else begin
      if (wr_req_valid && wr_req_ready && landed_q.size() != 0) begin
        void'(landed_q.pop_front());
      end
      if (land_valid) begin
        landed_q.push_back(land_index);
      end
    end
    landed_count = landed_q.size();
    landed_any   = landed_q.size() != 0;
    landed_head  = landed_any ? landed_q[0] : 12'd0;
  end

  a_land_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> landed_count < 3);

  a_complete_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> landed_any && wr_data[192+:12] == landed_head);

endmodule

bind hsl_cmd_jobs hsl_cmd_jobs_chk u_hsl_cmd_jobs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .land_valid  (land_valid),
    .land_index  (land_index),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_data     (wr_data)
);
