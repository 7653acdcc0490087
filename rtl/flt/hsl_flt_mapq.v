// Mapping quality from the best and second-best graph chain scores, with a reciprocal table.
module hsl_flt_mapq (
    clk,
    rst_n,
    in_valid,
    best,
    second,
    out_valid,
    mapq
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire [HSL_SCORE_W-1:0] best;
  input wire [HSL_SCORE_W-1:0] second;
  output wire out_valid;
  output wire [HSL_MAPQ_W-1:0] mapq;

  localparam integer STAGES = 6;
  localparam [6:0] MAPQ_MAX = 7'd60;

  // NORMALIZE
  // The leading one of a positive 23-bit score is found and the next eight
  // bits index the reciprocal table.
  reg     [ 4:0] lead;
  // only the eight bits after the leading one index the table
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [22:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  integer        b;

  always @(*) begin
    lead = 5'd0;
    for (b = 0; b < 23; b = b + 1) begin
      if (best[b]) begin
        lead = b[4:0];
      end
    end
  end

  always @(*) begin
    shifted = best[22:0] << (5'd22 - lead);
  end

  reg  [STAGES-1:0] valid_q;
  reg               zero_q        [0:STAGES-1];
  reg  [       4:0] lead_q        [       0:3];
  reg  [       7:0] frac_q;
  reg  [      22:0] second_q;
  reg  [      15:0] recip_q;
  reg  [      29:0] times_q;
  reg  [      30:0] high_q;
  reg  [      30:0] low_q;
  // bits below the rounding position never matter
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      45:0] product_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      31:0] scaled_q;
  reg  [       6:0] mapq_q;

  wire              best_positive;
  wire              second_zero;
  wire              no_gap;

  assign best_positive = !best[HSL_SCORE_W-1] && (best != {HSL_SCORE_W{1'b0}});
  assign second_zero = second[HSL_SCORE_W-1];
  assign no_gap = !second_zero && ($signed(second) >= $signed(best));

  // RECIPROCAL TABLE
  // R[m] = ((2^24 / (256 + m)) + 1) >> 1.
  reg [15:0] recip_m;

  always @(*) begin
    case (frac_q)
      8'd0: recip_m = 16'd32768;
      8'd1: recip_m = 16'd32640;
      8'd2: recip_m = 16'd32514;
      8'd3: recip_m = 16'd32388;
      8'd4: recip_m = 16'd32264;
      8'd5: recip_m = 16'd32140;
      8'd6: recip_m = 16'd32018;
      8'd7: recip_m = 16'd31896;
      8'd8: recip_m = 16'd31775;
      8'd9: recip_m = 16'd31655;
      8'd10: recip_m = 16'd31536;
      8'd11: recip_m = 16'd31418;
      8'd12: recip_m = 16'd31301;
      8'd13: recip_m = 16'd31184;
      8'd14: recip_m = 16'd31069;
      8'd15: recip_m = 16'd30954;
      8'd16: recip_m = 16'd30840;
      8'd17: recip_m = 16'd30728;
      8'd18: recip_m = 16'd30615;
      8'd19: recip_m = 16'd30504;
      8'd20: recip_m = 16'd30394;
      8'd21: recip_m = 16'd30284;
      8'd22: recip_m = 16'd30175;
      8'd23: recip_m = 16'd30067;
      8'd24: recip_m = 16'd29959;
      8'd25: recip_m = 16'd29853;
      8'd26: recip_m = 16'd29747;
      8'd27: recip_m = 16'd29642;
      8'd28: recip_m = 16'd29537;
      8'd29: recip_m = 16'd29434;
      8'd30: recip_m = 16'd29331;
      8'd31: recip_m = 16'd29229;
      8'd32: recip_m = 16'd29127;
      8'd33: recip_m = 16'd29026;
      8'd34: recip_m = 16'd28926;
      8'd35: recip_m = 16'd28827;
      8'd36: recip_m = 16'd28728;
      8'd37: recip_m = 16'd28630;
      8'd38: recip_m = 16'd28533;
      8'd39: recip_m = 16'd28436;
      8'd40: recip_m = 16'd28340;
      8'd41: recip_m = 16'd28244;
      8'd42: recip_m = 16'd28150;
      8'd43: recip_m = 16'd28056;
      8'd44: recip_m = 16'd27962;
      8'd45: recip_m = 16'd27869;
      8'd46: recip_m = 16'd27777;
      8'd47: recip_m = 16'd27685;
      8'd48: recip_m = 16'd27594;
      8'd49: recip_m = 16'd27504;
      8'd50: recip_m = 16'd27414;
      8'd51: recip_m = 16'd27324;
      8'd52: recip_m = 16'd27236;
      8'd53: recip_m = 16'd27148;
      8'd54: recip_m = 16'd27060;
      8'd55: recip_m = 16'd26973;
      8'd56: recip_m = 16'd26887;
      8'd57: recip_m = 16'd26801;
      8'd58: recip_m = 16'd26715;
      8'd59: recip_m = 16'd26631;
      8'd60: recip_m = 16'd26546;
      8'd61: recip_m = 16'd26462;
      8'd62: recip_m = 16'd26379;
      8'd63: recip_m = 16'd26297;
      8'd64: recip_m = 16'd26214;
      8'd65: recip_m = 16'd26133;
      8'd66: recip_m = 16'd26052;
      8'd67: recip_m = 16'd25971;
      8'd68: recip_m = 16'd25891;
      8'd69: recip_m = 16'd25811;
      8'd70: recip_m = 16'd25732;
      8'd71: recip_m = 16'd25653;
      8'd72: recip_m = 16'd25575;
      8'd73: recip_m = 16'd25497;
      8'd74: recip_m = 16'd25420;
      8'd75: recip_m = 16'd25343;
      8'd76: recip_m = 16'd25267;
      8'd77: recip_m = 16'd25191;
      8'd78: recip_m = 16'd25116;
      8'd79: recip_m = 16'd25041;
      8'd80: recip_m = 16'd24966;
      8'd81: recip_m = 16'd24892;
      8'd82: recip_m = 16'd24818;
      8'd83: recip_m = 16'd24745;
      8'd84: recip_m = 16'd24672;
      8'd85: recip_m = 16'd24600;
      8'd86: recip_m = 16'd24528;
      8'd87: recip_m = 16'd24457;
      8'd88: recip_m = 16'd24385;
      8'd89: recip_m = 16'd24315;
      8'd90: recip_m = 16'd24245;
      8'd91: recip_m = 16'd24175;
      8'd92: recip_m = 16'd24105;
      8'd93: recip_m = 16'd24036;
      8'd94: recip_m = 16'd23967;
      8'd95: recip_m = 16'd23899;
      8'd96: recip_m = 16'd23831;
      8'd97: recip_m = 16'd23764;
      8'd98: recip_m = 16'd23697;
      8'd99: recip_m = 16'd23630;
      8'd100: recip_m = 16'd23564;
      8'd101: recip_m = 16'd23498;
      8'd102: recip_m = 16'd23432;
      8'd103: recip_m = 16'd23367;
      8'd104: recip_m = 16'd23302;
      8'd105: recip_m = 16'd23237;
      8'd106: recip_m = 16'd23173;
      8'd107: recip_m = 16'd23109;
      8'd108: recip_m = 16'd23046;
      8'd109: recip_m = 16'd22982;
      8'd110: recip_m = 16'd22920;
      8'd111: recip_m = 16'd22857;
      8'd112: recip_m = 16'd22795;
      8'd113: recip_m = 16'd22733;
      8'd114: recip_m = 16'd22672;
      8'd115: recip_m = 16'd22611;
      8'd116: recip_m = 16'd22550;
      8'd117: recip_m = 16'd22490;
      8'd118: recip_m = 16'd22429;
      8'd119: recip_m = 16'd22370;
      8'd120: recip_m = 16'd22310;
      8'd121: recip_m = 16'd22251;
      8'd122: recip_m = 16'd22192;
      8'd123: recip_m = 16'd22134;
      8'd124: recip_m = 16'd22075;
      8'd125: recip_m = 16'd22017;
      8'd126: recip_m = 16'd21960;
      8'd127: recip_m = 16'd21902;
      8'd128: recip_m = 16'd21845;
      8'd129: recip_m = 16'd21789;
      8'd130: recip_m = 16'd21732;
      8'd131: recip_m = 16'd21676;
      8'd132: recip_m = 16'd21620;
      8'd133: recip_m = 16'd21565;
      8'd134: recip_m = 16'd21509;
      8'd135: recip_m = 16'd21454;
      8'd136: recip_m = 16'd21400;
      8'd137: recip_m = 16'd21345;
      8'd138: recip_m = 16'd21291;
      8'd139: recip_m = 16'd21237;
      8'd140: recip_m = 16'd21183;
      8'd141: recip_m = 16'd21130;
      8'd142: recip_m = 16'd21077;
      8'd143: recip_m = 16'd21024;
      8'd144: recip_m = 16'd20972;
      8'd145: recip_m = 16'd20919;
      8'd146: recip_m = 16'd20867;
      8'd147: recip_m = 16'd20815;
      8'd148: recip_m = 16'd20764;
      8'd149: recip_m = 16'd20713;
      8'd150: recip_m = 16'd20662;
      8'd151: recip_m = 16'd20611;
      8'd152: recip_m = 16'd20560;
      8'd153: recip_m = 16'd20510;
      8'd154: recip_m = 16'd20460;
      8'd155: recip_m = 16'd20410;
      8'd156: recip_m = 16'd20361;
      8'd157: recip_m = 16'd20311;
      8'd158: recip_m = 16'd20262;
      8'd159: recip_m = 16'd20214;
      8'd160: recip_m = 16'd20165;
      8'd161: recip_m = 16'd20117;
      8'd162: recip_m = 16'd20068;
      8'd163: recip_m = 16'd20021;
      8'd164: recip_m = 16'd19973;
      8'd165: recip_m = 16'd19925;
      8'd166: recip_m = 16'd19878;
      8'd167: recip_m = 16'd19831;
      8'd168: recip_m = 16'd19784;
      8'd169: recip_m = 16'd19738;
      8'd170: recip_m = 16'd19692;
      8'd171: recip_m = 16'd19645;
      8'd172: recip_m = 16'd19600;
      8'd173: recip_m = 16'd19554;
      8'd174: recip_m = 16'd19508;
      8'd175: recip_m = 16'd19463;
      8'd176: recip_m = 16'd19418;
      8'd177: recip_m = 16'd19373;
      8'd178: recip_m = 16'd19329;
      8'd179: recip_m = 16'd19284;
      8'd180: recip_m = 16'd19240;
      8'd181: recip_m = 16'd19196;
      8'd182: recip_m = 16'd19152;
      8'd183: recip_m = 16'd19108;
      8'd184: recip_m = 16'd19065;
      8'd185: recip_m = 16'd19022;
      8'd186: recip_m = 16'd18979;
      8'd187: recip_m = 16'd18936;
      8'd188: recip_m = 16'd18893;
      8'd189: recip_m = 16'd18851;
      8'd190: recip_m = 16'd18809;
      8'd191: recip_m = 16'd18766;
      8'd192: recip_m = 16'd18725;
      8'd193: recip_m = 16'd18683;
      8'd194: recip_m = 16'd18641;
      8'd195: recip_m = 16'd18600;
      8'd196: recip_m = 16'd18559;
      8'd197: recip_m = 16'd18518;
      8'd198: recip_m = 16'd18477;
      8'd199: recip_m = 16'd18437;
      8'd200: recip_m = 16'd18396;
      8'd201: recip_m = 16'd18356;
      8'd202: recip_m = 16'd18316;
      8'd203: recip_m = 16'd18276;
      8'd204: recip_m = 16'd18236;
      8'd205: recip_m = 16'd18197;
      8'd206: recip_m = 16'd18157;
      8'd207: recip_m = 16'd18118;
      8'd208: recip_m = 16'd18079;
      8'd209: recip_m = 16'd18040;
      8'd210: recip_m = 16'd18001;
      8'd211: recip_m = 16'd17963;
      8'd212: recip_m = 16'd17924;
      8'd213: recip_m = 16'd17886;
      8'd214: recip_m = 16'd17848;
      8'd215: recip_m = 16'd17810;
      8'd216: recip_m = 16'd17772;
      8'd217: recip_m = 16'd17735;
      8'd218: recip_m = 16'd17697;
      8'd219: recip_m = 16'd17660;
      8'd220: recip_m = 16'd17623;
      8'd221: recip_m = 16'd17586;
      8'd222: recip_m = 16'd17549;
      8'd223: recip_m = 16'd17513;
      8'd224: recip_m = 16'd17476;
      8'd225: recip_m = 16'd17440;
      8'd226: recip_m = 16'd17404;
      8'd227: recip_m = 16'd17368;
      8'd228: recip_m = 16'd17332;
      8'd229: recip_m = 16'd17296;
      8'd230: recip_m = 16'd17261;
      8'd231: recip_m = 16'd17225;
      8'd232: recip_m = 16'd17190;
      8'd233: recip_m = 16'd17155;
      8'd234: recip_m = 16'd17120;
      8'd235: recip_m = 16'd17085;
      8'd236: recip_m = 16'd17050;
      8'd237: recip_m = 16'd17015;
      8'd238: recip_m = 16'd16981;
      8'd239: recip_m = 16'd16947;
      8'd240: recip_m = 16'd16913;
      8'd241: recip_m = 16'd16878;
      8'd242: recip_m = 16'd16845;
      8'd243: recip_m = 16'd16811;
      8'd244: recip_m = 16'd16777;
      8'd245: recip_m = 16'd16744;
      8'd246: recip_m = 16'd16710;
      8'd247: recip_m = 16'd16677;
      8'd248: recip_m = 16'd16644;
      8'd249: recip_m = 16'd16611;
      8'd250: recip_m = 16'd16578;
      8'd251: recip_m = 16'd16546;
      8'd252: recip_m = 16'd16513;
      8'd253: recip_m = 16'd16481;
      8'd254: recip_m = 16'd16448;
      8'd255: recip_m = 16'd16416;
      default: recip_m = 16'd0;
    endcase
  end

  // the rounded value is below 60 when used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] scaled_round;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scaled_round = (scaled_q[7:0] + 8'd1) >> 1;

  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= {STAGES{1'b0}};
      frac_q    <= 8'd0;
      second_q  <= 23'd0;
      recip_q   <= 16'd0;
      times_q   <= 30'd0;
      high_q    <= 31'd0;
      low_q     <= 31'd0;
      product_q <= 46'd0;
      scaled_q  <= 32'd0;
      mapq_q    <= 7'd0;
      for (s = 0; s < STAGES; s = s + 1) begin
        zero_q[s] <= 1'b0;
      end
      for (s = 0; s < 4; s = s + 1) begin
        lead_q[s] <= 5'd0;
      end
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      for (s = 1; s < STAGES; s = s + 1) begin
        zero_q[s] <= zero_q[s-1];
      end
      lead_q[1] <= lead_q[0];
      lead_q[2] <= lead_q[1];
      lead_q[3] <= lead_q[2];

      // stage 1: normalize
      zero_q[0] <= !best_positive || no_gap;
      lead_q[0] <= lead;
      frac_q    <= shifted[21:14];
      second_q  <= second_zero ? 23'd0 : second[22:0];

      // stage 2: table and 60 * s2
      recip_q <= recip_m;
      times_q <= {1'b0, second_q, 6'd0} - {5'd0, second_q, 2'd0};

      // stage 3: two narrow products
      high_q <= times_q[29:15] * recip_q;
      low_q  <= times_q[14:0] * recip_q;

      // stage 4: sum of the products
      product_q <= {high_q + {15'd0, low_q[30:15]}, low_q[14:0]};

      // stage 5: shift to the rounding position
      scaled_q <= product_q[45:14] >> lead_q[3];

      // stage 6: round and subtract from 60
      if (zero_q[4] || (((scaled_q + 32'd1) >> 1) >= {25'd0, MAPQ_MAX})) begin
        mapq_q <= 7'd0;
      end else begin
        mapq_q <= MAPQ_MAX - scaled_round[6:0];
      end
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign mapq = {1'b0, mapq_q};

endmodule
