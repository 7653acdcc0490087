// One row controller on its own row of the PE array, with the chaining side of the array idle.
module pea_row_unit #(
    parameter int ROW_INDEX = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [1583:0] cmd_job_ctx,
    input  logic          item_valid,
    output logic          item_ready,
    input  logic [ 159:0] item,
    input  logic          sbuf_we,
    input  logic          sbuf_path,
    input  logic          sbuf_slot,
    input  logic [   3:0] sbuf_addr,
    input  logic [ 255:0] sbuf_data,
    output logic          busy,
    output logic          spad_req,
    output logic          spad_we,
    output logic [   4:0] spad_en,
    output logic [  34:0] spad_addr,
    output logic [1279:0] spad_wdata,
    input  logic          spad_gnt,
    input  logic          spad_rvalid,
    input  logic [1279:0] spad_rdata,
    output logic          alloc_valid,
    output logic          alloc_first,
    output logic [   7:0] alloc_words,
    input  logic          alloc_ready,
    input  logic          alloc_overflow,
    input  logic [   6:0] alloc_base,
    output logic          ed_valid,
    input  logic          ed_ready,
    output logic [  49:0] ed,
    output logic          end_valid,
    input  logic          end_ready,
    output logic [  77:0] end_data
);

  localparam int PES = 12;

  logic                row_own;
  logic                row_src_load;
  logic [  96*PES-1:0] row_src;
  logic [        11:0] row_q_len;
  logic [        11:0] row_p_len;
  logic                row_compute;
  logic                row_extend;
  logic [     PES-1:0] row_fix;
  logic [  16*PES-1:0] row_fix_offset;
  logic                row_finish;
  logic                chain_busy;
  logic [  16*PES-1:0] lane_m;
  logic [  18*PES-1:0] lane_query;
  logic [  94*PES-1:0] wbuf;

  hsl_pea_row #(
      .ROW_INDEX(ROW_INDEX)
  ) u_row (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_job_ctx   (cmd_job_ctx),
      .item_valid    (item_valid),
      .item_ready    (item_ready),
      .item          (item),
      .sbuf_we       (sbuf_we),
      .sbuf_path     (sbuf_path),
      .sbuf_slot     (sbuf_slot),
      .sbuf_addr     (sbuf_addr),
      .sbuf_data     (sbuf_data),
      .busy          (busy),
      .spad_req      (spad_req),
      .spad_we       (spad_we),
      .spad_en       (spad_en),
      .spad_addr     (spad_addr),
      .spad_wdata    (spad_wdata),
      .spad_gnt      (spad_gnt),
      .spad_rvalid   (spad_rvalid),
      .spad_rdata    (spad_rdata),
      .alloc_valid   (alloc_valid),
      .alloc_first   (alloc_first),
      .alloc_words   (alloc_words),
      .alloc_ready   (alloc_ready),
      .alloc_overflow(alloc_overflow),
      .alloc_base    (alloc_base),
      .ed_valid      (ed_valid),
      .ed_ready      (ed_ready),
      .ed            (ed),
      .end_valid     (end_valid),
      .end_ready     (end_ready),
      .end_data      (end_data),
      .allow_item    (1'b1),
      .pe_own        (row_own),
      .pe_src_load   (row_src_load),
      .pe_src        (row_src),
      .pe_q_len      (row_q_len),
      .pe_p_len      (row_p_len),
      .pe_compute    (row_compute),
      .pe_extend     (row_extend),
      .pe_fix        (row_fix),
      .pe_fix_offset (row_fix_offset),
      .pe_finish     (row_finish),
      .pe_chain_busy (chain_busy),
      .pe_lane_m     (lane_m),
      .pe_lane_query (lane_query),
      .pe_wbuf       (wbuf)
  );

  hsl_pea_array #(
      .ROWS(1)
  ) u_array (
      .clk              (clk),
      .rst_n            (rst_n),
      .chain_row_advance(1'b0),
      .chain_row_valid  (1'b0),
      .chain_row_shift  (1'b0),
      .chain_row_clear  (1'b0),
      .chain_row_gamma  (16'd0),
      .chain_row_max_gap(16'd0),
      .chain_row_anchor (65'd0),
      .chain_row_span   (8'd0),
      .chain_row_base   (24'd0),
      .chain_entry_pred (65'd0),
      .chain_gc_cand    (136'd0),
      .array_chain_valid(),
      .array_chain_score(),
      .array_chain_busy (chain_busy),
      .row_own          (row_own),
      .row_src_load     (row_src_load),
      .row_src          (row_src),
      .row_q_len        (row_q_len),
      .row_p_len        (row_p_len),
      .row_compute      (row_compute),
      .row_extend       (row_extend),
      .row_fix          (row_fix),
      .row_fix_offset   (row_fix_offset),
      .row_finish       (row_finish),
      .array_lane_m     (lane_m),
      .array_lane_query (lane_query),
      .array_wbuf       (wbuf)
  );

endmodule
