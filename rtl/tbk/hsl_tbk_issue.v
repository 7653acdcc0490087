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
    issue_lane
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
  reg [AW+PASS_W+LANE_W:0] issue_loc;
  reg [HSL_SLINK_W-1:0] issue_link;

  always @(*) begin
    issue_ok     = 1'b0;
    issue_base   = base;
    issue_pass   = pass;
    issue_lane   = lane;
    issue_region = HSL_SPAD_REGION_M[REGION_W-1:0];
    issue_link   = {HSL_SLINK_W{1'b0}};
    issue_loc    = {(AW + PASS_W + LANE_W + 1) {1'b0}};
    if (m_step) begin
      case (index)
        3'd0: begin
          issue_link = side[HSL_SWORD_MIS_LSB-HSL_SWORD_OFFSETS_W+:HSL_SLINK_W];
          issue_loc = locate(issue_link, pass, lane, 2'sd0);
          {issue_ok, issue_base, issue_pass, issue_lane} = issue_loc;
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
    end else begin
      // Read 0 is the same gap at s-e, read 1 is M at s-o-e.
      if (index == 3'd0) begin
        issue_link   = side[HSL_SWORD_EXT_LSB-HSL_SWORD_OFFSETS_W+:HSL_SLINK_W];
        issue_region = comp_region(comp);
      end else begin
        issue_link = side[HSL_SWORD_OPEN_LSB-HSL_SWORD_OFFSETS_W+:HSL_SLINK_W];
      end
      issue_loc = locate(issue_link, pass, lane, gap_is_delete ? -2'sd1 : 2'sd1);
      {issue_ok, issue_base, issue_pass, issue_lane} = issue_loc;
    end
  end

endmodule
