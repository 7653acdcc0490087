// Scratchpad slice of one PE row: five region banks, the row's ring and its traceback port.
module hsl_spad_slice (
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
    tbk_spad_region,
    tbk_spad_addr,
    spad_tbk_rdata,
    tbk_spad_free_valid,
    tbk_spad_free_words
);

  `include "hsl_defs.vh"

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer DW = HSL_SPAD_WORD_W;
  localparam integer REGIONS = HSL_SPAD_REGIONS;
  localparam integer REGION_W = HSL_SPAD_REGION_SEL_W;
  localparam integer RING = HSL_SPAD_REGION_WORDS;

  input wire clk;
  input wire rst_n;

  // ROW ACCESS
  input wire pea_spad_req;
  input wire pea_spad_we;
  input wire [REGIONS-1:0] pea_spad_en;
  input wire [REGIONS*AW-1:0] pea_spad_addr;
  input wire [REGIONS*DW-1:0] pea_spad_wdata;
  output wire spad_pea_gnt;
  output wire spad_pea_rvalid;
  output wire [REGIONS*DW-1:0] spad_pea_rdata;

  // RING ALLOCATION
  input wire pea_spad_alloc_valid;
  input wire pea_spad_alloc_first;
  input wire [HSL_SPAD_ALLOC_W-1:0] pea_spad_alloc_words;
  output wire spad_pea_alloc_ready;
  output wire spad_pea_overflow;
  output wire [AW-1:0] spad_pea_alloc_base;

  // TRACEBACK ACCESS, ALREADY DECODED FOR THIS ROW
  input wire tbk_spad_req;
  input wire [REGION_W-1:0] tbk_spad_region;
  input wire [AW-1:0] tbk_spad_addr;
  output wire [DW-1:0] spad_tbk_rdata;  // two cycles after the request stage
  input wire tbk_spad_free_valid;
  input wire [HSL_SPAD_ALLOC_W-1:0] tbk_spad_free_words;

  // REQUEST STAGE
  // Traceback requests come from the far side of the die, so they are
  // registered here before they reach a bank.
  reg                        tbk_req_q;
  reg [        REGION_W-1:0] tbk_region_q;
  reg [              AW-1:0] tbk_addr_q;
  reg                        free_valid_q;
  reg [HSL_SPAD_ALLOC_W-1:0] free_words_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbk_req_q    <= 1'b0;
      tbk_region_q <= {REGION_W{1'b0}};
      free_valid_q <= 1'b0;
      free_words_q <= {HSL_SPAD_ALLOC_W{1'b0}};
    end else begin
      tbk_req_q    <= tbk_spad_req;
      free_valid_q <= tbk_spad_free_valid;
      if (tbk_spad_req) begin
        tbk_region_q <= tbk_spad_region;
      end
      if (tbk_spad_free_valid) begin
        free_words_q <= tbk_spad_free_words;
      end
    end
  end

  always @(posedge clk) begin
    if (tbk_spad_req) begin
      tbk_addr_q <= tbk_spad_addr;
    end
  end

  // BANK SCHEDULE
  // A registered traceback read takes the cycle and the row waits.
  wire                row_gnt;
  reg                 row_rvalid_q;
  reg                 tbk_read_q;
  reg  [REGION_W-1:0] tbk_pick_q;
  wire [      DW-1:0] bank_rdata   [0:REGIONS-1];

  assign row_gnt = pea_spad_req && !tbk_req_q;

  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_bank
      wire          bank_en;
      wire          bank_we;
      wire [AW-1:0] bank_addr;

      assign bank_en   = tbk_req_q ? (tbk_region_q == region) : (row_gnt && pea_spad_en[region]);
      assign bank_we   = !tbk_req_q && pea_spad_we;
      assign bank_addr = tbk_req_q ? tbk_addr_q : pea_spad_addr[region*AW+:AW];

      hsl_ram_1p #(
          .WIDTH(DW),
          .DEPTH(RING)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(pea_spad_wdata[region*DW+:DW]),
          .rdata(bank_rdata[region])
      );

      assign spad_pea_rdata[region*DW+:DW] = bank_rdata[region];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_rvalid_q <= 1'b0;
      tbk_read_q   <= 1'b0;
      tbk_pick_q   <= {REGION_W{1'b0}};
    end else begin
      row_rvalid_q <= row_gnt && !pea_spad_we;
      tbk_read_q   <= tbk_req_q;
      if (tbk_req_q) begin
        tbk_pick_q <= tbk_region_q;
      end
    end
  end

  assign spad_pea_gnt    = row_gnt;
  assign spad_pea_rvalid = row_rvalid_q;

  // TRACEBACK WORD STAGE
  // The word is taken off the bank in its read cycle, because the row's own
  // next read can replace the bank output a cycle later.
  reg     [DW-1:0] tbk_data;
  reg     [DW-1:0] tbk_data_q;
  integer          pick;

  always @(*) begin
    tbk_data = {DW{1'b0}};
    for (pick = 0; pick < REGIONS; pick = pick + 1) begin
      if (tbk_pick_q == pick[REGION_W-1:0]) begin
        tbk_data = bank_rdata[pick];
      end
    end
  end

  always @(posedge clk) begin
    if (tbk_read_q) begin
      tbk_data_q <= tbk_data;
    end
  end

  assign spad_tbk_rdata = tbk_data_q;

  // RING
  hsl_spad_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(pea_spad_alloc_valid),
      .alloc_first(pea_spad_alloc_first),
      .alloc_words(pea_spad_alloc_words),
      .alloc_ready(spad_pea_alloc_ready),
      .alloc_overflow(spad_pea_overflow),
      .alloc_base(spad_pea_alloc_base),
      .free_valid(free_valid_q),
      .free_words(free_words_q)
  );

endmodule
