// Source windows of a PE row and the picks that load the PE source banks.
module hsl_pea_row_pick (
    clk,
    rd_data,
    land,
    land_read,
    src_shift,
    fetch_pass,
    cur_h,
    score_zero,
    pe_src
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_pea_row.vh"

  localparam integer PES = HSL_PE_PER_ROW;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer DIAG_W = HSL_PE_DIAG_W;
  localparam integer QR_W = HSL_ROW_QR_W;
  localparam integer DR_W = HSL_ROW_DR_W;
  localparam integer PASS_W = HSL_ROW_PASS_W;
  localparam integer WORD_LANES_W = PES * OFF_W;
  localparam integer WINDOW_W = 3 * WORD_LANES_W;
  localparam integer SOURCES = HSL_ROW_SOURCES;
  localparam integer ACCESSES = HSL_ROW_ACCESSES;
  localparam signed [OFF_W-1:0] NULL_OFFSET = -(1 <<< (OFF_W - 2));

  input wire clk;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] rd_data;  // offsets fill the low 192 bits
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ACCESSES-1:0] land;  // windows that shift in this cycle
  input wire [ACCESSES-1:0] land_read;  // of those, the ones that take read data
  input wire [DR_W*SOURCES-1:0] src_shift;  // lane remainder of each source grid
  input wire [PASS_W-1:0] fetch_pass;
  input wire [QR_W-1:0] cur_h;  // value of H
  input wire score_zero;
  output wire [HSL_PE_SRC_W*PES-1:0] pe_src;

  // The window is padded to 64 lanes so that every 6-bit index stays inside it.
  function signed [OFF_W-1:0] pick;
    input [WINDOW_W-1:0] window;
    input [5:0] index;
    reg [64*OFF_W-1:0] padded;
    begin
      padded = {{(64 * OFF_W - WINDOW_W) {1'b0}}, window};
      pick   = padded[index*OFF_W+:OFF_W];
    end
  endfunction

  genvar pe;
  genvar access;
  genvar pair;

  // NULL WORD
  wire [WORD_LANES_W-1:0] null_word;

  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_null
      assign null_word[pe*OFF_W+:OFF_W] = NULL_OFFSET;
    end
  endgenerate

  // WINDOW SHIFT
  // A word enters at the top of its window, so after the prologue the window
  // holds words p-dq-1 to p-dq+1 for pass p. A window whose source has no
  // word shifts in a null word instead. The M window at s-x is read through
  // its shift, because that word lands in the cycle the source bank is
  // loaded. A passed-over slot lands its null words with the next slot, so
  // the other windows are read through a null shift as well.
  wire [WINDOW_W-1:0] window[0:ACCESSES-1];

  generate
    for (access = 0; access < ACCESSES; access = access + 1) begin : g_window
      localparam integer REGION = (access == HSL_ROW_ACC_I1) ? HSL_SPAD_REGION_I1 :
          (access == HSL_ROW_ACC_D1) ? HSL_SPAD_REGION_D1 :
          (access == HSL_ROW_ACC_I2) ? HSL_SPAD_REGION_I2 :
          (access == HSL_ROW_ACC_D2) ? HSL_SPAD_REGION_D2 : HSL_SPAD_REGION_M;

      reg  [    WINDOW_W-1:0] window_q;
      wire [WORD_LANES_W-1:0] word_in;
      wire [    WINDOW_W-1:0] shifted;

      assign word_in = land_read[access] ? rd_data[REGION*HSL_SPAD_WORD_W+:WORD_LANES_W] : null_word;
      assign shifted = {word_in, window_q[WINDOW_W-1:WORD_LANES_W]};

      if (access == HSL_ROW_ACC_MIS) begin : g_bypass
        assign window[access] = land[access] ? shifted : window_q;
      end else begin : g_null_bypass
        assign window[access] = (land[access] && !land_read[access]) ?
            {null_word, window_q[WINDOW_W-1:WORD_LANES_W]} : window_q;
      end

      always @(posedge clk) begin
        if (land[access]) begin
          window_q <= shifted;
        end
      end
    end
  endgenerate

  // SOURCE GRIDS
  wire [DR_W-1:0] shift_of[0:SOURCES-1];

  generate
    for (access = 0; access < SOURCES; access = access + 1) begin : g_shift
      assign shift_of[access] = src_shift[access*DR_W+:DR_W];
    end
  endgenerate

  // PICKS
  // PE p reads lane 12 + p of its M window at s-x, and the lanes one
  // diagonal up and down of the opening and gap windows.
  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_pe
      localparam [QR_W:0] PE_INDEX = pe;
      localparam [5:0] LANE_CENTER = 12 + pe;
      localparam [5:0] LANE_UP = 13 + pe;
      localparam [5:0] LANE_DOWN = 11 + pe;

      wire        [          QR_W:0] lane_pos;
      wire signed [      DIAG_W-1:0] diag;
      wire signed [       OFF_W-1:0] mis_src;
      wire signed [       OFF_W-1:0] ins_src  [1:2];
      wire signed [       OFF_W-1:0] del_src  [1:2];
      wire        [HSL_PE_SRC_W-1:0] bank;

      assign lane_pos = {2'b00, fetch_pass, 3'b000} + {3'b000, fetch_pass, 2'b00} + PE_INDEX;
      assign diag = $signed({1'b0, lane_pos}) - $signed({2'b00, cur_h});
      assign mis_src = pick(
          window[HSL_ROW_ACC_MIS], LANE_CENTER - {2'b00, shift_of[HSL_ROW_SRC_MIS]}
      );

      // One gap pair per loop: the opening M word against the gap words.
      for (pair = 1; pair <= 2; pair = pair + 1) begin : g_pair
        localparam integer OPEN_ACCESS = (pair == 1) ? HSL_ROW_ACC_OPEN1 : HSL_ROW_ACC_OPEN2;
        localparam integer INS_ACCESS = (pair == 1) ? HSL_ROW_ACC_I1 : HSL_ROW_ACC_I2;
        localparam integer DEL_ACCESS = (pair == 1) ? HSL_ROW_ACC_D1 : HSL_ROW_ACC_D2;
        localparam integer OPEN_SOURCE = (pair == 1) ? HSL_ROW_SRC_OPEN1 : HSL_ROW_SRC_OPEN2;
        localparam integer GAP_SOURCE = (pair == 1) ? HSL_ROW_SRC_GAP1 : HSL_ROW_SRC_GAP2;

        wire signed [OFF_W-1:0] open_up;
        wire signed [OFF_W-1:0] open_down;
        wire signed [OFF_W-1:0] ins;
        wire signed [OFF_W-1:0] del;

        assign open_up = pick(window[OPEN_ACCESS], LANE_UP - {2'b00, shift_of[OPEN_SOURCE]});
        assign open_down = pick(window[OPEN_ACCESS], LANE_DOWN - {2'b00, shift_of[OPEN_SOURCE]});
        assign ins = pick(window[INS_ACCESS], LANE_UP - {2'b00, shift_of[GAP_SOURCE]});
        assign del = pick(window[DEL_ACCESS], LANE_DOWN - {2'b00, shift_of[GAP_SOURCE]});
        assign ins_src[pair] = (open_up > ins) ? open_up : ins;
        assign del_src[pair] = (open_down > del) ? open_down : del;
      end

      assign bank[HSL_PE_SRC_MIS_LSB+:OFF_W] = mis_src;
      assign bank[HSL_PE_SRC_INS1_LSB+:OFF_W] = ins_src[1];
      assign bank[HSL_PE_SRC_DEL1_LSB+:OFF_W] = del_src[1];
      assign bank[HSL_PE_SRC_INS2_LSB+:OFF_W] = ins_src[2];
      assign bank[HSL_PE_SRC_DEL2_LSB+:OFF_W] = del_src[2];
      assign bank[HSL_PE_SRC_DIAG_LSB+:DIAG_W] = diag;
      assign bank[HSL_PE_SRC_LANE_ON_BIT] = (lane_pos <= {cur_h, 1'b0});
      assign bank[HSL_PE_SRC_ORIGIN_BIT] = score_zero && (diag == 0);

      assign pe_src[pe*HSL_PE_SRC_W+:HSL_PE_SRC_W] = bank;
    end
  endgenerate

endmodule
