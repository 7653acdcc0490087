// Base word address and size of each logical half of the global buffer.
module hsl_glb_map #(
    parameter integer GLB_ROW_W = 10
) (
    anchor_banks,
    ir_banks,
    seq_banks,
    topo_banks,
    half,
    anchor_base,
    anchor_words,
    ir_base,
    ir_words,
    seq_base,
    seq_words,
    topo_base,
    topo_words,
    split_error
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"

  input wire [HSL_JD_BANKS_W-1:0] anchor_banks;
  input wire [HSL_JD_BANKS_W-1:0] ir_banks;
  input wire [HSL_JD_BANKS_W-1:0] seq_banks;
  input wire [HSL_JD_BANKS_W-1:0] topo_banks;
  input wire half;
  output wire [HSL_GLB_ADDR_W-1:0] anchor_base;
  output wire [HSL_GLB_ADDR_W-1:0] anchor_words;
  output wire [HSL_GLB_ADDR_W-1:0] ir_base;
  output wire [HSL_GLB_ADDR_W-1:0] ir_words;
  output wire [HSL_GLB_ADDR_W-1:0] seq_base;
  output wire [HSL_GLB_ADDR_W-1:0] seq_words;
  output wire [HSL_GLB_ADDR_W-1:0] topo_base;
  output wire [HSL_GLB_ADDR_W-1:0] topo_words;
  output wire split_error;

  localparam integer BANK_W = HSL_GLB_BANK_W;
  localparam integer ADDR_W = HSL_GLB_ADDR_W;
  localparam integer SUM_W = 10;
  localparam integer BANKS_PER_HALF = HSL_GLB_BANKS / 2;
  localparam [SUM_W-1:0] HALF_TOTAL = BANKS_PER_HALF[SUM_W-1:0];

  // FIRST BANK OF EACH LOGICAL BANK
  wire [SUM_W-1:0] anchor_count;
  wire [SUM_W-1:0] ir_count;
  wire [SUM_W-1:0] seq_count;
  wire [SUM_W-1:0] topo_count;
  wire [SUM_W-1:0] ir_first;
  wire [SUM_W-1:0] seq_first;
  wire [SUM_W-1:0] topo_first;
  wire [SUM_W-1:0] total;

  assign anchor_count = {2'b00, anchor_banks};
  assign ir_count     = {2'b00, ir_banks};
  assign seq_count    = {2'b00, seq_banks};
  assign topo_count   = {2'b00, topo_banks};

  assign ir_first     = {anchor_count[SUM_W-2:0], 1'b0};
  assign seq_first    = ir_first + {ir_count[SUM_W-2:0], 1'b0};
  assign topo_first   = seq_first + {seq_count[SUM_W-2:0], 1'b0};
  assign total        = anchor_count + ir_count + seq_count + topo_count;

  // SELECTED HALF
  // Bank numbers above 31 only occur with a bad split, so the upper bits are
  // dropped and split_error tells the user.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] anchor_bank;
  wire [SUM_W-1:0] ir_bank;
  wire [SUM_W-1:0] seq_bank;
  wire [SUM_W-1:0] topo_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  assign anchor_bank = half ? anchor_count : {SUM_W{1'b0}};
  assign ir_bank = half ? ir_first + ir_count : ir_first;
  assign seq_bank = half ? seq_first + seq_count : seq_first;
  assign topo_bank = half ? topo_first + topo_count : topo_first;

  // WORD ADDRESSES
  assign anchor_base = {
    {(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, anchor_bank[BANK_W-1:0], {GLB_ROW_W{1'b0}}
  };
  assign ir_base = {{(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, ir_bank[BANK_W-1:0], {GLB_ROW_W{1'b0}}};
  assign seq_base = {
    {(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, seq_bank[BANK_W-1:0], {GLB_ROW_W{1'b0}}
  };
  assign topo_base = {
    {(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, topo_bank[BANK_W-1:0], {GLB_ROW_W{1'b0}}
  };

  assign anchor_words = {
    {(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, anchor_banks[BANK_W-1:0], {GLB_ROW_W{1'b0}}
  };
  assign ir_words = {
    {(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, ir_banks[BANK_W-1:0], {GLB_ROW_W{1'b0}}
  };
  assign seq_words = {
    {(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, seq_banks[BANK_W-1:0], {GLB_ROW_W{1'b0}}
  };
  assign topo_words = {
    {(ADDR_W - BANK_W - GLB_ROW_W) {1'b0}}, topo_banks[BANK_W-1:0], {GLB_ROW_W{1'b0}}
  };

  // SPLIT CHECK
  assign split_error = (anchor_banks == 8'd0) || (ir_banks == 8'd0) || (seq_banks == 8'd0) ||
      (topo_banks == 8'd0) || (total != HALF_TOTAL);

endmodule
