// Bound assertions for one feeder lane of hsl_seq.
module hsl_seq_feed_lane_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        align_valid_q,
    input logic        align_end_q,
    input logic        push,
    input logic        fifo_in_ready,
    input logic        word_push,
    input logic        word_in_ready,
    input logic        glb_req,
    input logic [15:0] glb_addr,
    input logic        glb_gnt,
    input logic        glb_rvalid,
    input logic        read_due,
    input logic        data_due,
    input logic        data_read,
    input logic        walk_busy_q,
    input logic        walk_wait_q,
    input logic        walk_entry_need_q
);

  // RESET
  // The alignment stage holds no word in reset, so nothing is pushed. The
  // first edge is skipped, because flops that start from random values see
  // no falling reset edge.
  a_align_empty_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !align_valid_q && !align_end_q);

  a_no_push_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !push);

  // QUEUES
  // Every slot in flight has a place in the output queue, and every fetched
  // entry word a place in the word queue.
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_in_ready);

  a_word_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_push |-> word_in_ready);

  // PORT
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      glb_req && !glb_gnt |=> glb_req && $stable(glb_addr));

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) read_due |-> glb_rvalid);

  // A slot that read its word meets that read at the end of the delay.
  a_slot_meets_read :
  assert property (@(posedge clk) disable iff (!rst_n) data_due |-> data_read);

  // An entry word is asked for only while the walk waits for it.
  a_entry_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_entry_need_q |-> walk_busy_q && walk_wait_q);

endmodule

bind hsl_seq_feed_lane hsl_seq_feed_lane_chk u_hsl_seq_feed_lane_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .align_valid_q    (align_valid_q),
    .align_end_q      (align_end_q),
    .push             (push),
    .fifo_in_ready    (fifo_in_ready),
    .word_push        (word_push),
    .word_in_ready    (word_in_ready),
    .glb_req          (glb_req),
    .glb_addr         (glb_addr),
    .glb_gnt          (glb_gnt),
    .glb_rvalid       (glb_rvalid),
    .read_due         (rd_valid_q[HSL_GLB_RD_LAT-1]),
    .data_due         (slot_here && !sl_end_q[HSL_GLB_RD_LAT-1] && !sl_hit_q[HSL_GLB_RD_LAT-1]),
    .data_read        (rd_valid_q[HSL_GLB_RD_LAT-1] && (rd_kind == 2'd3)),
    .walk_busy_q      (walk_busy_q),
    .walk_wait_q      (walk_wait_q),
    .walk_entry_need_q(walk_entry_need_q)
);
