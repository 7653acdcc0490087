// Source windows of a PE row and the picks that load the PE source banks.
module hsl_pea_row_pick (
    clk,
    rd_data,
    rd_valid,
    pend_mask,
    null_mask,
    src_shift,
    fetch_pass,
    cur_h,
    score_zero,
    pe_src
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"

  localparam integer PES = HSL_PE_PER_ROW;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer DIAG_W = HSL_PE_DIAG_W;
  localparam integer QR_W = 12;  // extent as {q, r} with value 12q + r
  localparam integer WORD_LANES_W = PES * OFF_W;
  localparam integer WINDOW_W = 3 * WORD_LANES_W;
  localparam integer SOURCES = 5;
  localparam integer ACCESSES = 7;
  localparam integer SRC_MIS = 0;
  localparam integer SRC_OPEN1 = 1;
  localparam integer SRC_OPEN2 = 2;
  localparam integer SRC_GAP1 = 3;
  localparam integer SRC_GAP2 = 4;
  localparam signed [OFF_W-1:0] NULL_OFFSET = -(1 <<< (OFF_W - 2));

  input wire clk;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_SPAD_REGIONS*HSL_SPAD_WORD_W-1:0] rd_data;  // offsets fill the low 192 bits
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rd_valid;
  input wire [ACCESSES-1:0] pend_mask;
  input wire [ACCESSES-1:0] null_mask;  // sources that shift in a null word
  input wire [4*SOURCES-1:0] src_shift;  // lane remainder of each source grid
  input wire [7:0] fetch_pass;
  input wire [QR_W-1:0] cur_h;  // value of H
  input wire score_zero;
  output wire [HSL_PE_SRC_W*PES-1:0] pe_src;

  reg [WINDOW_W-1:0] window_q[0:ACCESSES-1];

  wire [QR_W:0] cur_width = {cur_h, 1'b0};
  wire [QR_W-1:0] cur_h_value = cur_h;

  function [2:0] access_region;
    input [2:0] access;
    begin
      case (access)
        3'd3: access_region = HSL_SPAD_REGION_I1[2:0];
        3'd4: access_region = HSL_SPAD_REGION_D1[2:0];
        3'd5: access_region = HSL_SPAD_REGION_I2[2:0];
        3'd6: access_region = HSL_SPAD_REGION_D2[2:0];
        default: access_region = HSL_SPAD_REGION_M[2:0];
      endcase
    end
  endfunction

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

  wire [3:0] src_dr_q[0:SOURCES-1];

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_shift
      assign src_dr_q[source] = src_shift[source*4+:4];
    end
  endgenerate

  genvar pe;

  // NULL WORD
  wire [WORD_LANES_W-1:0] null_word;

  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_null
      assign null_word[pe*OFF_W+:OFF_W] = NULL_OFFSET;
    end
  endgenerate

  // PICKS
  wire signed [DIAG_W-1:0] pe_k[0:PES-1];

  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_pe
      localparam [QR_W:0] PE_INDEX = pe;
      localparam [5:0] LANE_CENTER = 12 + pe;
      localparam [5:0] LANE_UP = 13 + pe;
      localparam [5:0] LANE_DOWN = 11 + pe;
      wire [QR_W:0] lane_pos;

      // The array computes the pass whose source words are in the windows.
      assign lane_pos = {2'b00, fetch_pass, 3'b000} + {3'b000, fetch_pass, 2'b00} + PE_INDEX;
      assign pe_k[pe] = $signed({1'b0, lane_pos}) - $signed({2'b00, cur_h_value});

      wire signed [OFF_W-1:0] open1_up;
      wire signed [OFF_W-1:0] open1_down;
      wire signed [OFF_W-1:0] ins1_src;
      wire signed [OFF_W-1:0] del1_src;
      wire signed [OFF_W-1:0] open2_up;
      wire signed [OFF_W-1:0] open2_down;
      wire signed [OFF_W-1:0] ins2_src;
      wire signed [OFF_W-1:0] del2_src;
      wire signed [OFF_W-1:0] mis_src;

      assign mis_src = pick(window_q[0], LANE_CENTER - {2'b00, src_dr_q[SRC_MIS]});
      assign open1_up = pick(window_q[1], LANE_UP - {2'b00, src_dr_q[SRC_OPEN1]});
      assign open1_down = pick(window_q[1], LANE_DOWN - {2'b00, src_dr_q[SRC_OPEN1]});
      assign ins1_src = pick(window_q[3], LANE_UP - {2'b00, src_dr_q[SRC_GAP1]});
      assign del1_src = pick(window_q[4], LANE_DOWN - {2'b00, src_dr_q[SRC_GAP1]});
      assign open2_up = pick(window_q[2], LANE_UP - {2'b00, src_dr_q[SRC_OPEN2]});
      assign open2_down = pick(window_q[2], LANE_DOWN - {2'b00, src_dr_q[SRC_OPEN2]});
      assign ins2_src = pick(window_q[5], LANE_UP - {2'b00, src_dr_q[SRC_GAP2]});
      assign del2_src = pick(window_q[6], LANE_DOWN - {2'b00, src_dr_q[SRC_GAP2]});

      assign pe_src[pe*HSL_PE_SRC_W+:HSL_PE_SRC_W] = {
        score_zero && (pe_k[pe] == 0),
        lane_pos <= cur_width,
        pe_k[pe],
        (open2_down > del2_src) ? open2_down : del2_src,
        (open2_up > ins2_src) ? open2_up : ins2_src,
        (open1_down > del1_src) ? open1_down : del1_src,
        (open1_up > ins1_src) ? open1_up : ins1_src,
        mis_src
      };
    end
  endgenerate

  // WINDOW SHIFT
  genvar access;

  // A fetched word enters at the top of its source window, so after the
  // prologue the window holds words p-dq-1 to p-dq+1 for pass p.
  // Sources that are out of range in a round shift in a null word in its
  // first slot. The last read of the previous round can land in the same
  // cycle, and then its word goes in first.
  generate
    for (access = 0; access < ACCESSES; access = access + 1) begin : g_window
      localparam [2:0] ACCESS_ID = access;
      wire [WORD_LANES_W-1:0] shift_word;
      wire                    shift_null;
      wire                    shift_data;

      assign shift_word = rd_data[access_region(ACCESS_ID)*HSL_SPAD_WORD_W+:WORD_LANES_W];
      assign shift_null = null_mask[access];
      assign shift_data = rd_valid && pend_mask[access];

      always @(posedge clk) begin
        if (shift_data && shift_null) begin
          window_q[access] <= {null_word, shift_word, window_q[access][WINDOW_W-1:2*WORD_LANES_W]};
        end else if (shift_data) begin
          window_q[access] <= {shift_word, window_q[access][WINDOW_W-1:WORD_LANES_W]};
        end else if (shift_null) begin
          window_q[access] <= {null_word, window_q[access][WINDOW_W-1:WORD_LANES_W]};
        end
      end
    end
  endgenerate

endmodule
