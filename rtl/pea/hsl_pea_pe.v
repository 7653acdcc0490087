// One wavefront processing element: the five components of one diagonal.
module hsl_pea_pe #(
    parameter integer OFF_W  = 16,
    parameter integer DIAG_W = 14,
    parameter integer LEN_W  = 12
) (
    input  wire signed [ OFF_W-1:0] mis_src,   // M at s-x, diagonal k
    input  wire signed [ OFF_W-1:0] ins1_src,  // max of M at s-o1-e1 and I1 at s-e1, diagonal k+1
    input  wire signed [ OFF_W-1:0] del1_src,  // max of M at s-o1-e1 and D1 at s-e1, diagonal k-1
    input  wire signed [ OFF_W-1:0] ins2_src,
    input  wire signed [ OFF_W-1:0] del2_src,
    input  wire signed [DIAG_W-1:0] diag,
    input  wire        [ LEN_W-1:0] q_len,
    input  wire        [ LEN_W-1:0] p_len,
    input  wire                     lane_on,
    input  wire                     origin,
    output wire signed [ OFF_W-1:0] m_out,
    output wire signed [ OFF_W+1:0] m_query,   // query position of m_out
    output wire signed [ OFF_W-1:0] ins1_out,
    output wire signed [ OFF_W-1:0] del1_out,
    output wire signed [ OFF_W-1:0] ins2_out,
    output wire signed [ OFF_W-1:0] del2_out
);

  localparam integer POS_W = OFF_W + 2;
  localparam signed [OFF_W-1:0] NULL_OFFSET = -(1 <<< (OFF_W - 2));
  localparam signed [OFF_W-1:0] ONE = 1;

  // An offset is kept only if both its path and query positions fall inside the item.
  function signed [OFF_W-1:0] bound;
    input signed [OFF_W-1:0] h;
    input signed [POS_W-1:0] v;
    input [LEN_W-1:0] path_len;
    input [LEN_W-1:0] query_len;
    begin
      if (h < 0 || h > $signed(
              {{(OFF_W - LEN_W) {1'b0}}, path_len}
          ) || v < 0 || v > $signed(
              {{(POS_W - LEN_W) {1'b0}}, query_len}
          )) begin
        bound = NULL_OFFSET;
      end else begin
        bound = h;
      end
    end
  endfunction

  function signed [POS_W-1:0] query_pos;
    input signed [OFF_W-1:0] h;
    input signed [DIAG_W-1:0] k;
    begin
      query_pos = {{2{h[OFF_W-1]}}, h} - {{(POS_W - DIAG_W) {k[DIAG_W-1]}}, k};
    end
  endfunction

  // CANDIDATES
  wire signed [OFF_W-1:0] ins1_raw;
  wire signed [OFF_W-1:0] del1_raw;
  wire signed [OFF_W-1:0] ins2_raw;
  wire signed [OFF_W-1:0] del2_raw;
  wire signed [OFF_W-1:0] mis_raw;
  wire signed [POS_W-1:0] ins1_v;
  wire signed [POS_W-1:0] del1_v;
  wire signed [POS_W-1:0] ins2_v;
  wire signed [POS_W-1:0] del2_v;
  wire signed [POS_W-1:0] mis_v;
  wire signed [OFF_W-1:0] ins1_ok;
  wire signed [OFF_W-1:0] del1_ok;
  wire signed [OFF_W-1:0] ins2_ok;
  wire signed [OFF_W-1:0] del2_ok;
  wire signed [OFF_W-1:0] mis_ok;

  assign ins1_raw = ins1_src;
  assign del1_raw = del1_src + ONE;
  assign ins2_raw = ins2_src;
  assign del2_raw = del2_src + ONE;
  assign mis_raw  = mis_src + ONE;

  assign ins1_v   = query_pos(ins1_raw, diag);
  assign del1_v   = query_pos(del1_raw, diag);
  assign ins2_v   = query_pos(ins2_raw, diag);
  assign del2_v   = query_pos(del2_raw, diag);
  assign mis_v    = query_pos(mis_raw, diag);

  assign ins1_ok  = bound(ins1_raw, ins1_v, p_len, q_len);
  assign del1_ok  = bound(del1_raw, del1_v, p_len, q_len);
  assign ins2_ok  = bound(ins2_raw, ins2_v, p_len, q_len);
  assign del2_ok  = bound(del2_raw, del2_v, p_len, q_len);
  assign mis_ok   = bound(mis_raw, mis_v, p_len, q_len);

  // MATCH COMPONENT
  // The query position rides along the maximum tree, so the extend stage
  // never has to subtract the diagonal from a fresh offset.
  wire                    gap1_del;
  wire                    gap2_del;
  wire                    gap_two;
  wire                    best_gap;
  wire signed [OFF_W-1:0] gap1_best;
  wire signed [OFF_W-1:0] gap2_best;
  wire signed [OFF_W-1:0] gap_best;
  wire signed [OFF_W-1:0] m_best;
  wire signed [POS_W-1:0] gap1_best_v;
  wire signed [POS_W-1:0] gap2_best_v;
  wire signed [POS_W-1:0] gap_best_v;
  wire signed [POS_W-1:0] m_best_v;

  assign gap1_del    = del1_ok > ins1_ok;
  assign gap2_del    = del2_ok > ins2_ok;
  assign gap1_best   = gap1_del ? del1_ok : ins1_ok;
  assign gap2_best   = gap2_del ? del2_ok : ins2_ok;
  assign gap1_best_v = gap1_del ? del1_v : ins1_v;
  assign gap2_best_v = gap2_del ? del2_v : ins2_v;
  assign gap_two     = gap2_best > gap1_best;
  assign gap_best    = gap_two ? gap2_best : gap1_best;
  assign gap_best_v  = gap_two ? gap2_best_v : gap1_best_v;
  assign best_gap    = gap_best > mis_ok;
  assign m_best      = best_gap ? gap_best : mis_ok;
  assign m_best_v    = best_gap ? gap_best_v : mis_v;

  assign m_out       = !lane_on ? NULL_OFFSET : origin ? {OFF_W{1'b0}} : m_best;
  assign m_query     = origin ? {POS_W{1'b0}} : m_best_v;
  assign ins1_out    = (lane_on && !origin) ? ins1_ok : NULL_OFFSET;
  assign del1_out    = (lane_on && !origin) ? del1_ok : NULL_OFFSET;
  assign ins2_out    = (lane_on && !origin) ? ins2_ok : NULL_OFFSET;
  assign del2_out    = (lane_on && !origin) ? del2_ok : NULL_OFFSET;

endmodule
