// Extents of a new score of a PE row and the grid shifts of its sources, from the directory entries.
module hsl_pea_row_extent (
    entries,
    cached,
    deltas,
    score,
    gap2_on,
    cur_h,
    src_match,
    src_on,
    new_g1,
    new_g2,
    new_hid1,
    new_hid2,
    new_m,
    new_h,
    new_words,
    align_dq,
    align_dr,
    start_words,
    cur_h_value
);

  `include "hsl_defs.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_pea_row.vh"

  localparam integer SOURCES = HSL_ROW_SOURCES;
  localparam integer SCORE_W = HSL_ROW_SCORE_W;
  localparam integer QR_W = HSL_ROW_QR_W;
  localparam integer SRC_MIS = HSL_ROW_SRC_MIS;
  localparam integer SRC_OPEN1 = HSL_ROW_SRC_OPEN1;
  localparam integer SRC_OPEN2 = HSL_ROW_SRC_OPEN2;
  localparam integer SRC_GAP1 = HSL_ROW_SRC_GAP1;
  localparam integer SRC_GAP2 = HSL_ROW_SRC_GAP2;


  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_ROW_DIR_W*SOURCES-1:0] entries;  // the word base is not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SOURCES-1:0] cached;
  input wire [9*SOURCES-1:0] deltas;
  input wire [SCORE_W-1:0] score;
  input wire gap2_on;
  input wire [QR_W-1:0] cur_h;
  output reg [SOURCES-1:0] src_match;
  output wire [SOURCES-1:0] src_on;  // sources that feed the new score
  output wire new_g1;
  output wire new_g2;
  output wire [QR_W-1:0] new_hid1;
  output wire [QR_W-1:0] new_hid2;
  output wire new_m;
  output wire [QR_W-1:0] new_h;
  output wire [HSL_SPAD_ALLOC_W-1:0] new_words;
  output wire [10*SOURCES-1:0] align_dq;
  output wire [4*SOURCES-1:0] align_dr;
  output wire [8*SOURCES-1:0] start_words;
  output wire [QR_W-1:0] cur_h_value;

  integer i;

  // EXTENT ARITHMETIC
  function [QR_W-1:0] qr_inc;
    input [QR_W-1:0] a;
    begin
      qr_inc = (a[3:0] == 4'd11) ? {a[11:4] + 8'd1, 4'd0} : {a[11:4], a[3:0] + 4'd1};
    end
  endfunction

  function [QR_W-1:0] qr_max;
    input [QR_W-1:0] a;
    input [QR_W-1:0] b;
    begin
      qr_max = (a > b) ? a : b;
    end
  endfunction

  // Words of an M extent [-H, H]: ceil((2H + 1) / 12) = 2q + 1, plus 1 when r >= 6.
  // Saturates at 255, which is past the ring and so always overflows.
  function [7:0] qr_words;
    input [QR_W-1:0] a;
    reg [9:0] wide;
    begin
      wide = {1'b0, a[11:4], 1'b0} + ((a[3:0] >= 4'd6) ? 10'd2 : 10'd1);
      qr_words = (wide > 10'd255) ? 8'd255 : wide[7:0];
    end
  endfunction

  function [QR_W-1:0] qr_value;
    input [QR_W-1:0] a;
    begin
      qr_value = {1'b0, a[11:4], 3'b000} + {2'b00, a[11:4], 2'b00} + {8'd0, a[3:0]};
    end
  endfunction


  wire [HSL_ROW_DIR_W-1:0] entry[0:SOURCES-1];

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_entry
      assign entry[source] = entries[source*HSL_ROW_DIR_W+:HSL_ROW_DIR_W];
      assign start_words[source*8+:8] = qr_words(entry[source][HSL_ROW_DIR_H_LSB+:QR_W]);
    end
  endgenerate

  // SOURCE MATCHES
  always @(*) begin
    for (i = 0; i < SOURCES; i = i + 1) begin
      src_match[i] = cached[i] && (score != 0) &&
          (((i == SRC_OPEN2) || (i == SRC_GAP2)) ? gap2_on : 1'b1) &&
          ({1'b0, score} >= {8'd0, deltas[i*9+:9]}) &&
          (entry[i][HSL_ROW_DIR_SCORE_LSB+:SCORE_W] == score - {7'd0, deltas[i*9+:9]});
    end
  end

  // EXTENTS OF THE NEW SCORE
  wire mis_on;
  wire open1_on;
  wire open2_on;
  wire ext1_on;
  wire ext2_on;

  assign mis_on = src_match[SRC_MIS];
  assign open1_on = src_match[SRC_OPEN1];
  assign open2_on = src_match[SRC_OPEN2];
  assign ext1_on = src_match[SRC_GAP1] && entry[SRC_GAP1][HSL_ROW_DIR_G1_BIT];
  assign ext2_on = src_match[SRC_GAP2] && entry[SRC_GAP2][HSL_ROW_DIR_G2_BIT];

  assign new_g1 = open1_on || ext1_on;
  assign new_g2 = open2_on || ext2_on;
  assign new_hid1 = qr_inc(
      qr_max(
          open1_on ? entry[SRC_OPEN1][HSL_ROW_DIR_H_LSB+:QR_W] : {QR_W{1'b0}},
          ext1_on ? entry[SRC_GAP1][HSL_ROW_DIR_HID1_LSB+:QR_W] : {QR_W{1'b0}})
  );
  assign new_hid2 = qr_inc(
      qr_max(
          open2_on ? entry[SRC_OPEN2][HSL_ROW_DIR_H_LSB+:QR_W] : {QR_W{1'b0}},
          ext2_on ? entry[SRC_GAP2][HSL_ROW_DIR_HID2_LSB+:QR_W] : {QR_W{1'b0}})
  );
  assign new_m = (score == 0) || mis_on || new_g1 || new_g2;
  assign new_h = qr_max(
      mis_on ? entry[SRC_MIS][HSL_ROW_DIR_H_LSB+:QR_W] : {QR_W{1'b0}},
      qr_max(
          new_g1 ? new_hid1 : {QR_W{1'b0}}, new_g2 ? new_hid2 : {QR_W{1'b0}})
  );
  assign new_words = qr_words(new_h);

  assign src_on = {ext2_on, ext1_on, open2_on, open1_on, mis_on};
  assign cur_h_value = qr_value(cur_h);

  // SOURCE ALIGNMENT
  // Sources sit on the grid of their own M extent, so each gets the offset
  // (H - H_source) split into whole words and a lane remainder.
  reg signed [     9:0] align_dq_of  [0:SOURCES-1];
  reg        [     3:0] align_dr_of  [0:SOURCES-1];
  reg signed [     4:0] align_r_diff;
  reg        [QR_W-1:0] align_src_h;

  always @(*) begin
    for (i = 0; i < SOURCES; i = i + 1) begin
      align_src_h  = entry[i][HSL_ROW_DIR_H_LSB+:QR_W];
      align_r_diff = $signed({1'b0, cur_h[3:0]}) - $signed({1'b0, align_src_h[3:0]});
      if (align_r_diff < 0) begin
        align_dr_of[i] = align_r_diff[3:0] + 4'd12;
        align_dq_of[i] = $signed({2'b00, cur_h[11:4]}) - $signed({2'b00, align_src_h[11:4]}) -
            10'sd1;
      end else begin
        align_dr_of[i] = align_r_diff[3:0];
        align_dq_of[i] = $signed({2'b00, cur_h[11:4]}) - $signed({2'b00, align_src_h[11:4]});
      end
    end
  end

  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_align
      assign align_dq[source*10+:10] = align_dq_of[source];
      assign align_dr[source*4+:4]   = align_dr_of[source];
    end
  endgenerate

endmodule
