// Registered traceback network between the walkers and the scratchpad slices.
module hsl_spad_net #(
    parameter integer ROWS    = 16,
    parameter integer WALKERS = (ROWS + 3) / 4
) (
    clk,
    rst_n,
    tbk_spad_req,
    tbk_spad_row,
    tbk_spad_region,
    tbk_spad_addr,
    spad_tbk_rvalid,
    spad_tbk_rdata,
    tbk_spad_free_valid,
    tbk_spad_free_row,
    tbk_spad_free_words,
    row_tbk_req,
    row_tbk_region,
    row_tbk_addr,
    row_tbk_rdata,
    row_free_valid,
    row_free_words
);

  `include "hsl_defs.vh"

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer DW = HSL_SPAD_WORD_W;
  localparam integer REGION_W = HSL_SPAD_REGION_SEL_W;
  localparam integer ROW_W = HSL_ROW_ID_W;
  localparam integer COUNT_W = HSL_SPAD_ALLOC_W;
  localparam integer ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Stages of a read on the walker side: the request, two in the slice and
  // the word register here.
  localparam integer SLICE_STAGES = HSL_SPAD_TBK_LAT - 1;

  input wire clk;
  input wire rst_n;

  // WALKER PORTS
  input wire [WALKERS-1:0] tbk_spad_req;
  input wire [WALKERS*ROW_W-1:0] tbk_spad_row;
  input wire [WALKERS*REGION_W-1:0] tbk_spad_region;
  input wire [WALKERS*AW-1:0] tbk_spad_addr;
  output wire [WALKERS-1:0] spad_tbk_rvalid;
  output wire [WALKERS*DW-1:0] spad_tbk_rdata;
  input wire [WALKERS-1:0] tbk_spad_free_valid;
  input wire [WALKERS*ROW_W-1:0] tbk_spad_free_row;
  // A free never exceeds the 128 words of a ring, so bit 8 is spare.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WALKERS*HSL_SPAD_FREE_W-1:0] tbk_spad_free_words;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLICE PORTS
  output wire [ROWS-1:0] row_tbk_req;
  output wire [ROWS*REGION_W-1:0] row_tbk_region;
  output wire [ROWS*AW-1:0] row_tbk_addr;
  input wire [ROWS*DW-1:0] row_tbk_rdata;
  output wire [ROWS-1:0] row_free_valid;
  output wire [ROWS*COUNT_W-1:0] row_free_words;

  genvar row;
  genvar walker;
  generate

    // REQUEST DECODE
    // The dispatch rule keeps two walkers off one row, so at most one
    // walker reads or frees a row in a cycle and the fields are OR-ed.
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_ID = row;

      reg                    tbk_hit;
      reg     [REGION_W-1:0] tbk_region;
      reg     [      AW-1:0] tbk_addr;
      reg                    free_hit;
      reg     [ COUNT_W-1:0] free_count;
      integer                w;

      always @(*) begin
        tbk_hit    = 1'b0;
        tbk_region = {REGION_W{1'b0}};
        tbk_addr   = {AW{1'b0}};
        free_hit   = 1'b0;
        free_count = {COUNT_W{1'b0}};
        for (w = 0; w < WALKERS; w = w + 1) begin
          if (tbk_spad_req[w] && (tbk_spad_row[w*ROW_W+:ROW_W] == ROW_ID)) begin
            tbk_hit    = 1'b1;
            tbk_region = tbk_region | tbk_spad_region[w*REGION_W+:REGION_W];
            tbk_addr   = tbk_addr | tbk_spad_addr[w*AW+:AW];
          end
          if (tbk_spad_free_valid[w] && (tbk_spad_free_row[w*ROW_W+:ROW_W] == ROW_ID)) begin
            free_hit   = 1'b1;
            free_count = free_count | tbk_spad_free_words[w*HSL_SPAD_FREE_W+:COUNT_W];
          end
        end
      end

      assign row_tbk_req[row] = tbk_hit;
      assign row_tbk_region[row*REGION_W+:REGION_W] = tbk_region;
      assign row_tbk_addr[row*AW+:AW] = tbk_addr;
      assign row_free_valid[row] = free_hit;
      assign row_free_words[row*COUNT_W+:COUNT_W] = free_count;
    end

    // READ RETURN
    // Each walker follows its own reads down the pipe and picks its row's
    // word as the word leaves the slice.
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_walker
      reg     [SLICE_STAGES-1:0] pend_q;
      reg     [   ROW_SEL_W-1:0] pend_row_q[0:SLICE_STAGES-1];
      reg                        rvalid_q;
      reg     [          DW-1:0] rdata_q;
      integer                    stage;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_q   <= {SLICE_STAGES{1'b0}};
          rvalid_q <= 1'b0;
          for (stage = 0; stage < SLICE_STAGES; stage = stage + 1) begin
            pend_row_q[stage] <= {ROW_SEL_W{1'b0}};
          end
        end else begin
          pend_q <= {pend_q[SLICE_STAGES-2:0], tbk_spad_req[walker]};
          rvalid_q <= pend_q[SLICE_STAGES-1];
          pend_row_q[0] <= tbk_spad_row[walker*ROW_W+:ROW_SEL_W];
          for (stage = 1; stage < SLICE_STAGES; stage = stage + 1) begin
            pend_row_q[stage] <= pend_row_q[stage-1];
          end
        end
      end

      always @(posedge clk) begin
        if (pend_q[SLICE_STAGES-1]) begin
          rdata_q <= row_tbk_rdata[pend_row_q[SLICE_STAGES-1]*DW+:DW];
        end
      end

      assign spad_tbk_rvalid[walker] = rvalid_q;
      assign spad_tbk_rdata[walker*DW+:DW] = rdata_q;
    end
  endgenerate

endmodule
