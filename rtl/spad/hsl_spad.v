// Wavefront scratchpad: one slice per PE row and the traceback network.
module hsl_spad #(
    parameter integer ROWS    = 16,
    parameter integer WALKERS = (ROWS + 3) / 4
) (
    clk,
    rst_n,
    pea_spad_req,
    pea_spad_we,
    pea_spad_en,
    pea_spad_addr,
    pea_spad_wdata,
    spad_pea_gnt,
    spad_pea_rvalid,
    spad_pea_rdata,
    pea_spad_alloc_valid,
    pea_spad_alloc_first,
    pea_spad_alloc_words,
    spad_pea_alloc_ready,
    spad_pea_overflow,
    spad_pea_alloc_base,
    tbk_spad_req,
    tbk_spad_row,
    tbk_spad_region,
    tbk_spad_addr,
    spad_tbk_rvalid,
    spad_tbk_rdata,
    tbk_spad_free_valid,
    tbk_spad_free_row,
    tbk_spad_free_words,
    spad_prf_ring_wait
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;

  // ROW ACCESS
  // Every row drives its five region banks at once.
  input wire [ROWS-1:0] pea_spad_req;
  input wire [ROWS-1:0] pea_spad_we;
  input wire [HSL_SPAD_REGIONS*ROWS-1:0] pea_spad_en;
  input wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_ADDR_W*ROWS-1:0] pea_spad_addr;
  input wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W*ROWS-1:0] pea_spad_wdata;
  output wire [ROWS-1:0] spad_pea_gnt;
  output wire [ROWS-1:0] spad_pea_rvalid;
  output wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W*ROWS-1:0] spad_pea_rdata;

  // RING ALLOCATION
  input wire [ROWS-1:0] pea_spad_alloc_valid;
  input wire [ROWS-1:0] pea_spad_alloc_first;
  input wire [HSL_SPAD_ALLOC_W*ROWS-1:0] pea_spad_alloc_words;
  output wire [ROWS-1:0] spad_pea_alloc_ready;
  output wire [ROWS-1:0] spad_pea_overflow;
  output wire [HSL_SPAD_WORD_ADDR_W*ROWS-1:0] spad_pea_alloc_base;

  // TRACEBACK ACCESS
  // A read issued in cycle t returns in t + HSL_SPAD_TBK_LAT, and a free
  // reaches the row's ring in t + 1.
  input wire [WALKERS-1:0] tbk_spad_req;
  input wire [WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_row;
  input wire [WALKERS*HSL_SPAD_REGION_SEL_W-1:0] tbk_spad_region;
  input wire [WALKERS*HSL_SPAD_WORD_ADDR_W-1:0] tbk_spad_addr;
  output wire [WALKERS-1:0] spad_tbk_rvalid;
  output wire [WALKERS*HSL_SPAD_WORD_W-1:0] spad_tbk_rdata;
  input wire [WALKERS-1:0] tbk_spad_free_valid;
  input wire [WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_free_row;
  input wire [WALKERS*HSL_SPAD_FREE_W-1:0] tbk_spad_free_words;

  // COUNTER EVENT
  output reg spad_prf_ring_wait;

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer DW = HSL_SPAD_WORD_W;
  localparam integer REGIONS = HSL_SPAD_REGIONS;
  localparam integer REGION_W = HSL_SPAD_REGION_SEL_W;
  localparam integer COUNT_W = HSL_SPAD_ALLOC_W;

  // TRACEBACK NETWORK
  wire [         ROWS-1:0] row_tbk_req;
  wire [ROWS*REGION_W-1:0] row_tbk_region;
  wire [      ROWS*AW-1:0] row_tbk_addr;
  wire [      ROWS*DW-1:0] row_tbk_rdata;
  wire [         ROWS-1:0] row_free_valid;
  wire [ ROWS*COUNT_W-1:0] row_free_words;

  hsl_spad_net #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) u_net (
      .clk                (clk),
      .rst_n              (rst_n),
      .tbk_spad_req       (tbk_spad_req),
      .tbk_spad_row       (tbk_spad_row),
      .tbk_spad_region    (tbk_spad_region),
      .tbk_spad_addr      (tbk_spad_addr),
      .spad_tbk_rvalid    (spad_tbk_rvalid),
      .spad_tbk_rdata     (spad_tbk_rdata),
      .tbk_spad_free_valid(tbk_spad_free_valid),
      .tbk_spad_free_row  (tbk_spad_free_row),
      .tbk_spad_free_words(tbk_spad_free_words),
      .row_tbk_req        (row_tbk_req),
      .row_tbk_region     (row_tbk_region),
      .row_tbk_addr       (row_tbk_addr),
      .row_tbk_rdata      (row_tbk_rdata),
      .row_free_valid     (row_free_valid),
      .row_free_words     (row_free_words)
  );

  // ROW SLICES
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      hsl_spad_slice u_slice (
          .clk                 (clk),
          .rst_n               (rst_n),
          .pea_spad_req        (pea_spad_req[row]),
          .pea_spad_we         (pea_spad_we[row]),
          .pea_spad_en         (pea_spad_en[row*REGIONS+:REGIONS]),
          .pea_spad_addr       (pea_spad_addr[row*REGIONS*AW+:REGIONS*AW]),
          .pea_spad_wdata      (pea_spad_wdata[row*REGIONS*DW+:REGIONS*DW]),
          .spad_pea_gnt        (spad_pea_gnt[row]),
          .spad_pea_rvalid     (spad_pea_rvalid[row]),
          .spad_pea_rdata      (spad_pea_rdata[row*REGIONS*DW+:REGIONS*DW]),
          .pea_spad_alloc_valid(pea_spad_alloc_valid[row]),
          .pea_spad_alloc_first(pea_spad_alloc_first[row]),
          .pea_spad_alloc_words(pea_spad_alloc_words[row*COUNT_W+:COUNT_W]),
          .spad_pea_alloc_ready(spad_pea_alloc_ready[row]),
          .spad_pea_overflow   (spad_pea_overflow[row]),
          .spad_pea_alloc_base (spad_pea_alloc_base[row*AW+:AW]),
          .tbk_spad_req        (row_tbk_req[row]),
          .tbk_spad_region     (row_tbk_region[row*REGION_W+:REGION_W]),
          .tbk_spad_addr       (row_tbk_addr[row*AW+:AW]),
          .spad_tbk_rdata      (row_tbk_rdata[row*DW+:DW]),
          .tbk_spad_free_valid (row_free_valid[row]),
          .tbk_spad_free_words (row_free_words[row*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  // RING WAIT
  // A row waits on its ring when the first allocation of an item finds too
  // few free words. A request past the item limit is an overflow, not a wait.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_prf_ring_wait <= 1'b0;
    end else begin
      spad_prf_ring_wait <= |(pea_spad_alloc_valid & pea_spad_alloc_first & ~spad_pea_alloc_ready);
    end
  end

endmodule
