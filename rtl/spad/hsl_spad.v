// Wavefront scratchpad: five region banks and a word ring per PE row.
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
  // Traceback walker w reads and frees only the rows of its own group, so
  // the walkers never meet on a row.
  input wire [WALKERS-1:0] tbk_spad_req;
  input wire [WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_row;
  input wire [WALKERS*HSL_SPAD_REGION_SEL_W-1:0] tbk_spad_region;
  input wire [WALKERS*HSL_SPAD_WORD_ADDR_W-1:0] tbk_spad_addr;
  output wire [WALKERS-1:0] spad_tbk_rvalid;
  output wire [WALKERS*HSL_SPAD_WORD_W-1:0] spad_tbk_rdata;
  input wire [WALKERS-1:0] tbk_spad_free_valid;
  input wire [WALKERS*HSL_ROW_ID_W-1:0] tbk_spad_free_row;
  // A free never exceeds the 128 words of a ring, so bit 8 is spare.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WALKERS*HSL_SPAD_FREE_W-1:0] tbk_spad_free_words;
  /* verilator lint_on UNUSEDSIGNAL */

  // COUNTER EVENT
  output reg spad_prf_ring_wait;

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer DW = HSL_SPAD_WORD_W;
  localparam integer REGIONS = HSL_SPAD_REGIONS;
  localparam integer RING = HSL_SPAD_REGION_WORDS;

  localparam integer ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [DW-1:0] row_tbk_rdata[0:ROWS-1];

  genvar row;
  genvar region;
  genvar walker;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [HSL_ROW_ID_W-1:0] ROW_ID = row;

      // WALKER OF THIS ROW
      // Traceback keeps two walkers off one row, so at most one walker reads
      // or frees this row in a cycle and its fields are OR-ed together.
      reg                                 tbk_hit;
      reg     [HSL_SPAD_REGION_SEL_W-1:0] tbk_region;
      reg     [                   AW-1:0] tbk_addr;
      reg                                 free_hit;
      reg     [     HSL_SPAD_ALLOC_W-1:0] free_count;
      integer                             w;

      always @(*) begin
        tbk_hit    = 1'b0;
        tbk_region = {HSL_SPAD_REGION_SEL_W{1'b0}};
        tbk_addr   = {AW{1'b0}};
        free_hit   = 1'b0;
        free_count = {HSL_SPAD_ALLOC_W{1'b0}};
        for (w = 0; w < WALKERS; w = w + 1) begin
          if (tbk_spad_req[w] && (tbk_spad_row[w*HSL_ROW_ID_W+:HSL_ROW_ID_W] == ROW_ID)) begin
            tbk_hit = 1'b1;
            tbk_region = tbk_region | tbk_spad_region[w*HSL_SPAD_REGION_SEL_W+:HSL_SPAD_REGION_SEL_W];
            tbk_addr = tbk_addr | tbk_spad_addr[w*AW+:AW];
          end
          if (tbk_spad_free_valid[w] &&
              (tbk_spad_free_row[w*HSL_ROW_ID_W+:HSL_ROW_ID_W] == ROW_ID)) begin
            free_hit   = 1'b1;
            free_count = free_count | tbk_spad_free_words[w*HSL_SPAD_FREE_W+:HSL_SPAD_ALLOC_W];
          end
        end
      end

      // BANK SCHEDULE
      // A traceback read of this row takes the cycle and the row waits.
      wire          row_gnt;
      reg           row_rvalid_q;
      reg  [   2:0] tbk_region_q;
      wire [DW-1:0] bank_rdata   [0:REGIONS-1];

      assign row_gnt = pea_spad_req[row] && !tbk_hit;
      assign spad_pea_gnt[row] = row_gnt;

      for (region = 0; region < REGIONS; region = region + 1) begin : g_bank
        localparam integer PORT = row * REGIONS + region;
        wire          bank_en;
        wire          bank_we;
        wire [AW-1:0] bank_addr;

        assign bank_en   = tbk_hit ? (tbk_region == region) : (row_gnt && pea_spad_en[PORT]);
        assign bank_we   = !tbk_hit && pea_spad_we[row];
        assign bank_addr = tbk_hit ? tbk_addr : pea_spad_addr[PORT*AW+:AW];

        hsl_ram_1p #(
            .WIDTH(DW),
            .DEPTH(RING)
        ) u_bank (
            .clk  (clk),
            .en   (bank_en),
            .we   (bank_we),
            .addr (bank_addr),
            .wdata(pea_spad_wdata[PORT*DW+:DW]),
            .rdata(bank_rdata[region])
        );

        assign spad_pea_rdata[PORT*DW+:DW] = bank_rdata[region];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_rvalid_q <= 1'b0;
          tbk_region_q <= 3'd0;
        end else begin
          row_rvalid_q <= row_gnt && !pea_spad_we[row];
          if (tbk_hit) begin
            tbk_region_q <= tbk_region;
          end
        end
      end

      // TRACEBACK READ DATA
      reg [DW-1:0] tbk_data;
      integer pick;

      always @(*) begin
        tbk_data = {DW{1'b0}};
        for (pick = 0; pick < REGIONS; pick = pick + 1) begin
          if (tbk_region_q == pick[2:0]) begin
            tbk_data = bank_rdata[pick];
          end
        end
      end

      assign spad_pea_rvalid[row] = row_rvalid_q;
      assign row_tbk_rdata[row]   = tbk_data;

      // RING
      hsl_spad_ring u_ring (
          .clk(clk),
          .rst_n(rst_n),
          .alloc_valid(pea_spad_alloc_valid[row]),
          .alloc_first(pea_spad_alloc_first[row]),
          .alloc_words(pea_spad_alloc_words[row*HSL_SPAD_ALLOC_W+:HSL_SPAD_ALLOC_W]),
          .alloc_ready(spad_pea_alloc_ready[row]),
          .alloc_overflow(spad_pea_overflow[row]),
          .alloc_base(spad_pea_alloc_base[row*AW+:AW]),
          .free_valid(free_hit),
          .free_words(free_count)
      );
    end

    // TRACEBACK READ DATA
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_walker
      reg                 rvalid_q;
      reg [ROW_SEL_W-1:0] row_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rvalid_q <= 1'b0;
          row_q    <= {ROW_SEL_W{1'b0}};
        end else begin
          rvalid_q <= tbk_spad_req[walker];
          if (tbk_spad_req[walker]) begin
            row_q <= tbk_spad_row[walker*HSL_ROW_ID_W+:ROW_SEL_W];
          end
        end
      end

      assign spad_tbk_rvalid[walker] = rvalid_q;
      assign spad_tbk_rdata[walker*DW+:DW] = row_tbk_rdata[row_q];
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
