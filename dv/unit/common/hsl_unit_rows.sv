// Row controllers on their own array rows, sharing one scratchpad with the traceback walkers.
module hsl_unit_rows
  import hsl_unit_pkg::*;
#(
    parameter int ROWS = 1,
    parameter int WALKERS = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [         1583:0] cmd_job_ctx,
    input  logic [       ROWS-1:0] item_valid,
    output logic [       ROWS-1:0] item_ready,
    input  logic [HSL_ITEM_W*ROWS-1:0] item,
    input  logic [       ROWS-1:0] sbuf_we,
    input  logic [       ROWS-1:0] sbuf_path,
    input  logic [       ROWS-1:0] sbuf_slot,
    input  logic [     4*ROWS-1:0] sbuf_addr,
    input  logic [   256*ROWS-1:0] sbuf_data,
    output logic [       ROWS-1:0] busy,
    output logic [       ROWS-1:0] ed_valid,
    input  logic [       ROWS-1:0] ed_ready,
    output logic [    50*ROWS-1:0] ed,
    output logic [       ROWS-1:0] end_valid,
    input  logic [       ROWS-1:0] end_ready,
    output logic [HSL_AEND_W*ROWS-1:0] end_data,
    output logic [       ROWS-1:0] alloc_valid,
    output logic [       ROWS-1:0] alloc_ready,
    output logic [       ROWS-1:0] alloc_overflow,
    output logic [     8*ROWS-1:0] alloc_words,
    output logic [       ROWS-1:0] m_write,         // M region written by the row
    output logic [       ROWS-1:0] slot_lost,       // bank slot requested and not granted
    input  logic [    WALKERS-1:0] tbk_req,
    input  logic [  4*WALKERS-1:0] tbk_row,
    input  logic [  3*WALKERS-1:0] tbk_region,
    input  logic [  7*WALKERS-1:0] tbk_addr,
    output logic [    WALKERS-1:0] tbk_rvalid,
    output logic [256*WALKERS-1:0] tbk_rdata,
    input  logic [    WALKERS-1:0] free_valid,
    input  logic [  4*WALKERS-1:0] free_row,
    input  logic [  9*WALKERS-1:0] free_words
);
  // SCRATCHPAD SIDE OF THE ROWS
  logic [     ROWS-1:0] spad_req;
  logic [     ROWS-1:0] spad_we;
  logic [   5*ROWS-1:0] spad_en;
  logic [  35*ROWS-1:0] spad_addr;
  logic [1280*ROWS-1:0] spad_wdata;
  logic [     ROWS-1:0] spad_gnt;
  logic [     ROWS-1:0] spad_rvalid;
  logic [1280*ROWS-1:0] spad_rdata;
  logic [     ROWS-1:0] alloc_first;
  logic [   7*ROWS-1:0] alloc_base;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    pea_row_unit #(
        .ROW_INDEX(r)
    ) u_row (
        .clk           (clk),
        .rst_n         (rst_n),
        .cmd_job_ctx   (cmd_job_ctx),
        .item_valid    (item_valid[r]),
        .item_ready    (item_ready[r]),
        .item          (item[r*HSL_ITEM_W+:HSL_ITEM_W]),
        .sbuf_we       (sbuf_we[r]),
        .sbuf_path     (sbuf_path[r]),
        .sbuf_slot     (sbuf_slot[r]),
        .sbuf_addr     (sbuf_addr[r*4+:4]),
        .sbuf_data     (sbuf_data[r*256+:256]),
        .busy          (busy[r]),
        .spad_req      (spad_req[r]),
        .spad_we       (spad_we[r]),
        .spad_en       (spad_en[r*5+:5]),
        .spad_addr     (spad_addr[r*35+:35]),
        .spad_wdata    (spad_wdata[r*1280+:1280]),
        .spad_gnt      (spad_gnt[r]),
        .spad_rvalid   (spad_rvalid[r]),
        .spad_rdata    (spad_rdata[r*1280+:1280]),
        .alloc_valid   (alloc_valid[r]),
        .alloc_first   (alloc_first[r]),
        .alloc_words   (alloc_words[r*8+:8]),
        .alloc_ready   (alloc_ready[r]),
        .alloc_overflow(alloc_overflow[r]),
        .alloc_base    (alloc_base[r*7+:7]),
        .ed_valid      (ed_valid[r]),
        .ed_ready      (ed_ready[r]),
        .ed            (ed[r*50+:50]),
        .end_valid     (end_valid[r]),
        .end_ready     (end_ready[r]),
        .end_data      (end_data[r*HSL_AEND_W+:HSL_AEND_W])
    );
    assign m_write[r]   = spad_req[r] && spad_we[r] && spad_gnt[r] && spad_en[r*5];
    assign slot_lost[r] = spad_req[r] && !spad_gnt[r];
  end

  hsl_spad #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) u_spad (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pea_spad_req        (spad_req),
      .pea_spad_we         (spad_we),
      .pea_spad_en         (spad_en),
      .pea_spad_addr       (spad_addr),
      .pea_spad_wdata      (spad_wdata),
      .spad_pea_gnt        (spad_gnt),
      .spad_pea_rvalid     (spad_rvalid),
      .spad_pea_rdata      (spad_rdata),
      .pea_spad_alloc_valid(alloc_valid),
      .pea_spad_alloc_first(alloc_first),
      .pea_spad_alloc_words(alloc_words),
      .spad_pea_alloc_ready(alloc_ready),
      .spad_pea_overflow   (alloc_overflow),
      .spad_pea_alloc_base (alloc_base),
      .tbk_spad_req        (tbk_req),
      .tbk_spad_row        (tbk_row),
      .tbk_spad_region     (tbk_region),
      .tbk_spad_addr       (tbk_addr),
      .spad_tbk_rvalid     (tbk_rvalid),
      .spad_tbk_rdata      (tbk_rdata),
      .tbk_spad_free_valid (free_valid),
      .tbk_spad_free_row   (free_row),
      .tbk_spad_free_words (free_words),
      .spad_prf_ring_wait  ()
  );
endmodule
