// Two-slot sequence buffer of a PE row with three extend read lanes.
module hsl_pea_row_sbuf #(
    parameter integer LANES = 3
) (
    input  wire                clk,
    input  wire                sbuf_we,
    input  wire                sbuf_path,
    input  wire                sbuf_slot,
    input  wire [         3:0] sbuf_addr,
    input  wire [       255:0] sbuf_data,
    input  wire                read_slot,
    input  wire [LANES*11-1:0] path_pos,
    input  wire [LANES*11-1:0] query_pos,
    output wire [LANES*32-1:0] path_bases,
    output wire [LANES*32-1:0] query_bases
);

  localparam integer WORDS = 16;
  localparam integer WORD_W = 256;
  localparam integer SIDE_W = WORDS * WORD_W;

  // STORAGE
  // Four arrays of 2,048 bases (slot by side), flops because every lane reads
  // an unaligned 16-base window in the same cycle.
  reg [SIDE_W-1:0] query_slot0_q;
  reg [SIDE_W-1:0] query_slot1_q;
  reg [SIDE_W-1:0] path_slot0_q;
  reg [SIDE_W-1:0] path_slot1_q;

  always @(posedge clk) begin
    if (sbuf_we) begin
      case ({
        sbuf_slot, sbuf_path
      })
        2'b00:   query_slot0_q[sbuf_addr*WORD_W+:WORD_W] <= sbuf_data;
        2'b01:   path_slot0_q[sbuf_addr*WORD_W+:WORD_W] <= sbuf_data;
        2'b10:   query_slot1_q[sbuf_addr*WORD_W+:WORD_W] <= sbuf_data;
        default: path_slot1_q[sbuf_addr*WORD_W+:WORD_W] <= sbuf_data;
      endcase
    end
  end

  // READ LANES
  wire [SIDE_W-1:0] query_side;
  wire [SIDE_W-1:0] path_side;

  assign query_side = read_slot ? query_slot1_q : query_slot0_q;
  assign path_side  = read_slot ? path_slot1_q : path_slot0_q;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SIDE_W+31:0] query_ext;
      wire [SIDE_W+31:0] path_ext;

      assign query_ext = {32'd0, query_side};
      assign path_ext = {32'd0, path_side};
      assign query_bases[lane*32+:32] = query_ext[{1'b0, query_pos[lane*11+:11], 1'b0}+:32];
      assign path_bases[lane*32+:32] = path_ext[{1'b0, path_pos[lane*11+:11], 1'b0}+:32];
    end
  endgenerate

endmodule
