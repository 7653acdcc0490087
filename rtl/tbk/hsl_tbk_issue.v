// Source location of one traceback read from the side fields of the current word.
module hsl_tbk_issue (
    m_step,
    gap_is_delete,
    comp,
    index,
    side,
    base,
    pass,
    lane,
    issue_ok,
    issue_region,
    issue_base,
    issue_pass,
    issue_lane,
    issue_addr
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_spad_word.vh"

  localparam integer AW = HSL_SPAD_WORD_ADDR_W;
  localparam integer PASS_W = HSL_STRAIL_PASS_W;
  localparam integer LANE_W = HSL_STRAIL_LANE_W;
  localparam integer SIDE_W = HSL_SPAD_WORD_W - HSL_SWORD_OFFSETS_W;
  localparam integer REGION_W = HSL_SPAD_REGION_SEL_W;

  // CURRENT CELL
  input wire m_step;
  input wire gap_is_delete;
  input wire [REGION_W-1:0] comp;
  input wire [HSL_TBK_READ_SEL_W-1:0] index;
  input wire [SIDE_W-1:0] side;
  input wire [AW-1:0] base;
  input wire [PASS_W-1:0] pass;
  input wire [LANE_W-1:0] lane;

  // READ
  output reg issue_ok;
  output reg [REGION_W-1:0] issue_region;
  output reg [AW-1:0] issue_base;
  output reg [PASS_W-1:0] issue_pass;
  output reg [LANE_W-1:0] issue_lane;
  output reg [AW-1:0] issue_addr;  // issue_base + issue_pass

  // SOURCE LOCATION
  // Moves a lane position onto the grid of a linked source score and
  // shifts it by one diagonal for gap sources.
  function [AW+PASS_W+LANE_W:0] locate;
    input [HSL_SLINK_W-1:0] source;
    input [PASS_W-1:0] pass_now;
    input [LANE_W-1:0] lane_now;
    input signed [1:0] delta;
    reg signed [5:0] lane_sum;
    reg signed [9:0] pass_sum;
    reg [LANE_W-1:0] lane_next;
    reg signed [9:0] dq;
    begin
      dq = {
        {2{source[HSL_SLINK_DQ_LSB+HSL_SLINK_DQ_W-1]}}, source[HSL_SLINK_DQ_LSB+:HSL_SLINK_DQ_W]
      };
      lane_sum = $signed({2'b00, lane_now}) -
          $signed({2'b00, source[HSL_SLINK_DR_LSB+:HSL_SLINK_DR_W]}) + {{4{delta[1]}}, delta};
      if (lane_sum < 0) begin
        lane_next = lane_sum[LANE_W-1:0] + 4'd12;
        pass_sum  = $signed({2'b00, pass_now}) - dq - 10'sd1;
      end else if (lane_sum >= 6'sd12) begin
        lane_next = lane_sum[LANE_W-1:0] - 4'd12;
        pass_sum  = $signed({2'b00, pass_now}) - dq + 10'sd1;
      end else begin
        lane_next = lane_sum[LANE_W-1:0];
        pass_sum  = $signed({2'b00, pass_now}) - dq;
      end
      locate = {
        source[HSL_SLINK_VALID_BIT] && (pass_sum >= 0) && (pass_sum < $signed(
            {2'b00, source[HSL_SLINK_WORDS_LSB+:HSL_SLINK_WORDS_W]}
        )),
        source[HSL_SLINK_BASE_LSB+:AW],
        pass_sum[PASS_W-1:0],
        lane_next
      };
    end
  endfunction

  function [REGION_W-1:0] comp_region;
    input [REGION_W-1:0] comp_now;
    begin
      case (comp_now)
        HSL_SPAD_REGION_I1[REGION_W-1:0]: comp_region = HSL_SPAD_REGION_I1[REGION_W-1:0];
        HSL_SPAD_REGION_D1[REGION_W-1:0]: comp_region = HSL_SPAD_REGION_D1[REGION_W-1:0];
        HSL_SPAD_REGION_I2[REGION_W-1:0]: comp_region = HSL_SPAD_REGION_I2[REGION_W-1:0];
        HSL_SPAD_REGION_D2[REGION_W-1:0]: comp_region = HSL_SPAD_REGION_D2[REGION_W-1:0];
        default: comp_region = HSL_SPAD_REGION_M[REGION_W-1:0];
      endcase
    end
  endfunction

  // READ ISSUE
  // The three linked sources are located side by side, with their word
  // addresses, and the read index only picks among them, because the index
  // decode fans out to every field.
  localparam integer LOC_W = AW + PASS_W + LANE_W + 1;

  wire signed [      1:0] gap_delta;
  wire        [LOC_W-1:0] loc_mis;
  wire        [LOC_W-1:0] loc_ext;
  wire        [LOC_W-1:0] loc_open;
  wire        [   AW-1:0] addr_here;
  wire        [   AW-1:0] addr_mis;
  wire        [   AW-1:0] addr_ext;
  wire        [   AW-1:0] addr_open;

  assign gap_delta = gap_is_delete ? -2'sd1 : 2'sd1;
  assign loc_mis = locate(
      side[HSL_SWORD_MIS_LSB-HSL_SWORD_OFFSETS_W+:HSL_SLINK_W], pass, lane, 2'sd0
  );
  assign loc_ext = locate(
      side[HSL_SWORD_EXT_LSB-HSL_SWORD_OFFSETS_W+:HSL_SLINK_W], pass, lane, gap_delta
  );
  assign loc_open = locate(
      side[HSL_SWORD_OPEN_LSB-HSL_SWORD_OFFSETS_W+:HSL_SLINK_W], pass, lane, gap_delta
  );
  assign addr_here = base + pass[AW-1:0];
  assign addr_mis = loc_mis[LANE_W+PASS_W+:AW] + loc_mis[LANE_W+:AW];
  assign addr_ext = loc_ext[LANE_W+PASS_W+:AW] + loc_ext[LANE_W+:AW];
  assign addr_open = loc_open[LANE_W+PASS_W+:AW] + loc_open[LANE_W+:AW];

  always @(*) begin
    issue_ok     = 1'b0;
    issue_base   = base;
    issue_pass   = pass;
    issue_lane   = lane;
    issue_addr   = addr_here;
    issue_region = HSL_SPAD_REGION_M[REGION_W-1:0];
    if (m_step) begin
      case (index)
        3'd0: begin
          {issue_ok, issue_base, issue_pass, issue_lane} = loc_mis;
          issue_addr = addr_mis;
        end
        3'd1: begin
          issue_ok     = side[HSL_SWORD_G1_BIT-HSL_SWORD_OFFSETS_W];
          issue_region = HSL_SPAD_REGION_I1[REGION_W-1:0];
        end
        3'd2: begin
          issue_ok     = side[HSL_SWORD_G1_BIT-HSL_SWORD_OFFSETS_W];
          issue_region = HSL_SPAD_REGION_D1[REGION_W-1:0];
        end
        3'd3: begin
          issue_ok     = side[HSL_SWORD_G2_BIT-HSL_SWORD_OFFSETS_W];
          issue_region = HSL_SPAD_REGION_I2[REGION_W-1:0];
        end
        default: begin
          issue_ok     = side[HSL_SWORD_G2_BIT-HSL_SWORD_OFFSETS_W];
          issue_region = HSL_SPAD_REGION_D2[REGION_W-1:0];
        end
      endcase
    end else if (index == 3'd0) begin
      // Read 0 is the same gap at s-e, read 1 is M at s-o-e.
      {issue_ok, issue_base, issue_pass, issue_lane} = loc_ext;
      issue_addr = addr_ext;
      issue_region = comp_region(comp);
    end else begin
      {issue_ok, issue_base, issue_pass, issue_lane} = loc_open;
      issue_addr = addr_open;
    end
  end

endmodule
