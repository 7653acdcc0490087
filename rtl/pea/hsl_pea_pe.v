// One wavefront processing element: the five components of one diagonal.
module hsl_pea_pe #(
    parameter integer OFF_W  = 16,
    parameter integer DIAG_W = 14,
    parameter integer LEN_W  = 12
) (
    input  wire signed [ OFF_W-1:0] mis_src,     // M at s-x, diagonal k
    input  wire signed [ OFF_W-1:0] open1_up,    // M at s-o1-e1, diagonal k+1
    input  wire signed [ OFF_W-1:0] open1_down,  // M at s-o1-e1, diagonal k-1
    input  wire signed [ OFF_W-1:0] ins1_src,    // I1 at s-e1, diagonal k+1
    input  wire signed [ OFF_W-1:0] del1_src,    // D1 at s-e1, diagonal k-1
    input  wire signed [ OFF_W-1:0] open2_up,
    input  wire signed [ OFF_W-1:0] open2_down,
    input  wire signed [ OFF_W-1:0] ins2_src,
    input  wire signed [ OFF_W-1:0] del2_src,
    input  wire signed [DIAG_W-1:0] diag,
    input  wire        [ LEN_W-1:0] q_len,
    input  wire        [ LEN_W-1:0] p_len,
    input  wire                     lane_on,
    input  wire                     origin,
    output wire signed [ OFF_W-1:0] m_out,
    output wire signed [ OFF_W-1:0] ins1_out,
    output wire signed [ OFF_W-1:0] del1_out,
    output wire signed [ OFF_W-1:0] ins2_out,
    output wire signed [ OFF_W-1:0] del2_out
);

  localparam signed [OFF_W-1:0] NULL_OFFSET = -(1 <<< (OFF_W - 2));
  localparam signed [OFF_W-1:0] ONE = 1;

  function signed [OFF_W-1:0] max2;
    input signed [OFF_W-1:0] a;
    input signed [OFF_W-1:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // An offset is kept only if both its path and query positions fall inside the item.
  function signed [OFF_W-1:0] bound;
    input signed [OFF_W-1:0] h;
    input signed [DIAG_W-1:0] k;
    input [LEN_W-1:0] path_len;
    input [LEN_W-1:0] query_len;
    reg signed [OFF_W+1:0] v;
    begin
      v = {{2{h[OFF_W-1]}}, h} - {{(OFF_W + 2 - DIAG_W) {k[DIAG_W-1]}}, k};
      if (h < 0 || h > $signed(
              {{(OFF_W - LEN_W) {1'b0}}, path_len}
          ) || v < 0 || v > $signed(
              {{(OFF_W + 2 - LEN_W) {1'b0}}, query_len}
          )) begin
        bound = NULL_OFFSET;
      end else begin
        bound = h;
      end
    end
  endfunction

  // GAP COMPONENTS
  wire signed [OFF_W-1:0] ins1_raw;
  wire signed [OFF_W-1:0] del1_raw;
  wire signed [OFF_W-1:0] ins2_raw;
  wire signed [OFF_W-1:0] del2_raw;
  wire signed [OFF_W-1:0] mis_raw;
  wire signed [OFF_W-1:0] ins1_ok;
  wire signed [OFF_W-1:0] del1_ok;
  wire signed [OFF_W-1:0] ins2_ok;
  wire signed [OFF_W-1:0] del2_ok;
  wire signed [OFF_W-1:0] mis_ok;
  wire signed [OFF_W-1:0] m_best;

  assign ins1_raw = max2(open1_up, ins1_src);
  assign del1_raw = max2(open1_down, del1_src) + ONE;
  assign ins2_raw = max2(open2_up, ins2_src);
  assign del2_raw = max2(open2_down, del2_src) + ONE;
  assign mis_raw  = mis_src + ONE;

  assign ins1_ok  = bound(ins1_raw, diag, p_len, q_len);
  assign del1_ok  = bound(del1_raw, diag, p_len, q_len);
  assign ins2_ok  = bound(ins2_raw, diag, p_len, q_len);
  assign del2_ok  = bound(del2_raw, diag, p_len, q_len);
  assign mis_ok   = bound(mis_raw, diag, p_len, q_len);

  // MATCH COMPONENT
  assign m_best   = max2(max2(mis_ok, max2(ins1_ok, del1_ok)), max2(ins2_ok, del2_ok));

  assign m_out    = !lane_on ? NULL_OFFSET : origin ? {OFF_W{1'b0}} : m_best;
  assign ins1_out = (lane_on && !origin) ? ins1_ok : NULL_OFFSET;
  assign del1_out = (lane_on && !origin) ? del1_ok : NULL_OFFSET;
  assign ins2_out = (lane_on && !origin) ? ins2_ok : NULL_OFFSET;
  assign del2_out = (lane_on && !origin) ? del2_ok : NULL_OFFSET;

endmodule
