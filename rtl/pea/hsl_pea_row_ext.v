// Extension lanes of a PE row: runs of equal bases along the diagonals of a pass.
module hsl_pea_row_ext (
    clk,
    rst_n,
    sbuf_we,
    sbuf_path,
    sbuf_slot,
    sbuf_addr,
    sbuf_data,
    read_slot,
    take,
    q_len,
    p_len,
    start,
    extending,
    lane_m,
    lane_query,
    done,
    fix,
    fix_offset
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_pea_sbuf.vh"

  localparam integer PES = HSL_PE_PER_ROW;
  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer LEN_W = HSL_ITEM_ROW_LEN_W;
  localparam integer POS_W = HSL_PE_POS_W;
  localparam integer SPOS_W = HSL_SBUF_POS_W;
  localparam integer CMP_W = HSL_EXT_BITS;
  localparam integer RUN_W = HSL_EXT_RUN_W;
  localparam integer EXT_LANES = 4;
  localparam integer DIAGS_PER_LANE = PES / EXT_LANES;
  localparam [1:0] LANE_DIAGS = DIAGS_PER_LANE[1:0];
  localparam [RUN_W-1:0] FULL_RUN = HSL_EXT_BASES[RUN_W-1:0];
  localparam signed [POS_W-1:0] LAST_LEFT = HSL_EXT_BASES[POS_W-1:0];

  input wire clk;
  input wire rst_n;

  // SEQUENCE BUFFER WRITE
  input wire sbuf_we;
  input wire sbuf_path;
  input wire sbuf_slot;
  input wire [HSL_SBUF_ADDR_W-1:0] sbuf_addr;
  input wire [HSL_DATA_W-1:0] sbuf_data;
  input wire read_slot;
  input wire take;  // the row takes an item, so the lane windows load word 0

  // PASS
  input wire [LEN_W-1:0] q_len;
  input wire [LEN_W-1:0] p_len;
  input wire start;  // the lane banks take a new pass
  input wire extending;
  input wire [OFF_W*PES-1:0] lane_m;
  input wire [POS_W*PES-1:0] lane_query;
  output wire done;
  output wire [PES-1:0] fix;
  output wire [OFF_W*PES-1:0] fix_offset;

  // LANE STATE
  reg         [          1:0] ext_count_q     [0:EXT_LANES-1];
  reg         [      PES-1:0] ext_sel_q;
  reg                         ext_first_q;
  reg signed  [    OFF_W-1:0] ext_h_q         [0:EXT_LANES-1];
  reg signed  [    POS_W-1:0] ext_v_q         [0:EXT_LANES-1];
  reg signed  [    POS_W-1:0] ext_path_left_q [0:EXT_LANES-1];
  reg signed  [    POS_W-1:0] ext_query_left_q[0:EXT_LANES-1];
  reg         [EXT_LANES-1:0] fix_valid_q;
  reg         [      PES-1:0] fix_sel_q;
  reg signed  [    OFF_W-1:0] fix_h_q         [0:EXT_LANES-1];
  reg         [    RUN_W-1:0] fix_run_q       [0:EXT_LANES-1];
  integer                     i;

  wire signed [    OFF_W-1:0] lane_m_of       [      0:PES-1];
  wire signed [    POS_W-1:0] lane_v_of       [      0:PES-1];

  genvar pe;
  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_lane_in
      assign lane_m_of[pe] = lane_m[pe*OFF_W+:OFF_W];
      assign lane_v_of[pe] = lane_query[pe*POS_W+:POS_W];
    end
  endgenerate

  // EXTEND LANES
  wire [EXT_LANES*SPOS_W-1:0] ext_path_pos;
  wire [EXT_LANES*SPOS_W-1:0] ext_query_pos;
  wire [ EXT_LANES*CMP_W-1:0] ext_path_bases;
  wire [ EXT_LANES*CMP_W-1:0] ext_query_bases;
  wire [       EXT_LANES-1:0] ext_active;
  wire [       EXT_LANES-1:0] ext_skip;
  wire [       EXT_LANES-1:0] ext_want;
  wire [       EXT_LANES-1:0] ext_ready;
  wire [       EXT_LANES-1:0] ext_stall;
  wire [       EXT_LANES-1:0] ext_move;
  wire [ EXT_LANES*RUN_W-1:0] ext_run;
  wire [ EXT_LANES*OFF_W-1:0] ext_h;
  wire [ EXT_LANES*POS_W-1:0] ext_v;
  wire [ EXT_LANES*POS_W-1:0] ext_path_left;
  wire [ EXT_LANES*POS_W-1:0] ext_query_left;
  wire [ EXT_LANES*OFF_W-1:0] ext_next_h;
  wire [ EXT_LANES*POS_W-1:0] ext_next_v;
  wire [ EXT_LANES*POS_W-1:0] ext_next_path_left;
  wire [ EXT_LANES*POS_W-1:0] ext_next_query_left;
  wire [ EXT_LANES*OFF_W-1:0] ext_step_h;
  wire [ EXT_LANES*POS_W-1:0] ext_step_v;
  wire [ EXT_LANES*POS_W-1:0] ext_step_path_left;
  wire [ EXT_LANES*POS_W-1:0] ext_step_query_left;

  genvar lane;
  generate
    for (lane = 0; lane < EXT_LANES; lane = lane + 1) begin : g_ext
      localparam integer LANE_FIRST_INT = lane * DIAGS_PER_LANE;

      wire signed [        OFF_W-1:0] h;
      wire signed [        POS_W-1:0] v;
      wire signed [        POS_W-1:0] path_left;
      wire signed [        POS_W-1:0] query_left;
      wire        [HSL_EXT_BASES-1:0] equal;
      wire                            first_skip;
      wire                            next_skip;
      wire signed [        POS_W-1:0] first_path_left;
      wire signed [        POS_W-1:0] first_query_left;
      wire        [HSL_EXT_BASES-1:0] path_room;  // path_left above the base
      wire        [HSL_EXT_BASES-1:0] query_room;
      wire                            path_last;
      wire                            query_last;
      reg         [        RUN_W-1:0] run;
      reg signed  [        OFF_W-1:0] next_h;
      reg signed  [        POS_W-1:0] next_v;
      integer                         b;
      integer                         d;

      // The first compare of a pass reads its lane registers directly. Its
      // lengths left and their compares are formed from the lane registers
      // beside those of the later compares, and ext_first_q picks among the
      // results, so the pick is not in front of the subtractions.
      assign h = ext_first_q ? lane_m_of[LANE_FIRST_INT] : ext_h_q[lane];
      assign v = ext_first_q ? lane_v_of[LANE_FIRST_INT] : ext_v_q[lane];
      assign first_path_left = $signed(
          {6'd0, p_len}
      ) - {{2{lane_m_of[LANE_FIRST_INT][OFF_W-1]}}, lane_m_of[LANE_FIRST_INT]};
      assign first_query_left = $signed({6'd0, q_len}) - lane_v_of[LANE_FIRST_INT];
      assign path_left = ext_first_q ? first_path_left : ext_path_left_q[lane];
      assign query_left = ext_first_q ? first_query_left : ext_query_left_q[lane];

      for (genvar base = 0; base < HSL_EXT_BASES; base = base + 1) begin : g_room
        assign path_room[base] = ext_first_q ? (first_path_left > base) :
            (ext_path_left_q[lane] > base);
        assign query_room[base] = ext_first_q ? (first_query_left > base) :
            (ext_query_left_q[lane] > base);
      end

      assign path_last = ext_first_q ? (first_path_left <= LAST_LEFT) :
          (ext_path_left_q[lane] <= LAST_LEFT);
      assign query_last = ext_first_q ? (first_query_left <= LAST_LEFT) :
          (ext_query_left_q[lane] <= LAST_LEFT);

      // A lane whose window does not hold both positions waits for its refill.
      // The skip test of the first compare compares the lane registers with
      // the lengths directly, because the subtraction would sit in front of
      // the sequence buffer's read address.
      assign first_skip = (lane_m_of[LANE_FIRST_INT] < 0) ||
          ($signed({{2{lane_m_of[LANE_FIRST_INT][OFF_W-1]}}, lane_m_of[LANE_FIRST_INT]}) >=
           $signed({6'd0, p_len})) ||
          (lane_v_of[LANE_FIRST_INT] >= $signed({6'd0, q_len}));
      assign next_skip = (ext_h_q[lane] < 0) || (ext_path_left_q[lane] <= 0) ||
          (ext_query_left_q[lane] <= 0);
      assign ext_active[lane] = (ext_count_q[lane] != LANE_DIAGS);
      assign ext_skip[lane] = ext_first_q ? first_skip : next_skip;
      assign ext_want[lane] = extending && ext_active[lane] && !ext_skip[lane];
      assign ext_stall[lane] = !ext_skip[lane] && !ext_ready[lane];
      // A run that reaches the end of a side ends with its compare, so no
      // compare is issued at a side's length.
      assign ext_move[lane] = ext_active[lane] && !ext_stall[lane] &&
          (ext_skip[lane] || run != FULL_RUN || path_last || query_last);
      assign ext_path_pos[lane*SPOS_W+:SPOS_W] = h[SPOS_W-1:0];
      assign ext_query_pos[lane*SPOS_W+:SPOS_W] = v[SPOS_W-1:0];

      for (genvar base = 0; base < HSL_EXT_BASES; base = base + 1) begin : g_cmp
        assign equal[base] = (ext_path_bases[lane*CMP_W+base*HSL_SBUF_BASE_W+:HSL_SBUF_BASE_W] ==
            ext_query_bases[lane*CMP_W+base*HSL_SBUF_BASE_W+:HSL_SBUF_BASE_W]) &&
            path_room[base] && query_room[base];
      end

      // Leading run of equal bases.
      always @(*) begin
        run = FULL_RUN;
        for (b = HSL_EXT_BASES - 1; b >= 0; b = b - 1) begin
          if (!equal[b]) begin
            run = b[RUN_W-1:0];
          end
        end
      end

      // Start of the following diagonal, read from its lane registers.
      always @(*) begin
        next_h = {OFF_W{1'b0}};
        next_v = {POS_W{1'b0}};
        for (d = LANE_FIRST_INT; d < LANE_FIRST_INT + DIAGS_PER_LANE - 1; d = d + 1) begin
          next_h = next_h | ({OFF_W{ext_sel_q[d]}} & lane_m_of[d+1]);
          next_v = next_v | ({POS_W{ext_sel_q[d]}} & lane_v_of[d+1]);
        end
      end

      assign ext_run[lane*RUN_W+:RUN_W] = ext_skip[lane] ? {RUN_W{1'b0}} : run;
      assign ext_h[lane*OFF_W+:OFF_W] = h;
      assign ext_v[lane*POS_W+:POS_W] = v;
      assign ext_path_left[lane*POS_W+:POS_W] = path_left;
      assign ext_query_left[lane*POS_W+:POS_W] = query_left;
      assign ext_next_h[lane*OFF_W+:OFF_W] = next_h;
      assign ext_next_v[lane*POS_W+:POS_W] = next_v;
      assign ext_next_path_left[lane*POS_W+:POS_W] = $signed(
          {6'd0, p_len}
      ) - {{2{next_h[OFF_W-1]}}, next_h};
      assign ext_next_query_left[lane*POS_W+:POS_W] = $signed({6'd0, q_len}) - next_v;
      assign ext_step_h[lane*OFF_W+:OFF_W] = h + 16'sd16;
      assign ext_step_v[lane*POS_W+:POS_W] = v + 18'sd16;
      assign ext_step_path_left[lane*POS_W+:POS_W] = path_left - 18'sd16;
      assign ext_step_query_left[lane*POS_W+:POS_W] = query_left - 18'sd16;
    end
  endgenerate

  hsl_pea_row_sbuf #(
      .LANES(EXT_LANES)
  ) u_sbuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .sbuf_we    (sbuf_we),
      .sbuf_path  (sbuf_path),
      .sbuf_slot  (sbuf_slot),
      .sbuf_addr  (sbuf_addr),
      .sbuf_data  (sbuf_data),
      .read_slot  (read_slot),
      .take       (take),
      .q_len      (q_len),
      .p_len      (p_len),
      .want       (ext_want),
      .path_pos   (ext_path_pos),
      .query_pos  (ext_query_pos),
      .ready      (ext_ready),
      .path_bases (ext_path_bases),
      .query_bases(ext_query_bases)
  );

  // EXTENDED OFFSETS
  // The run of a finished diagonal lands one cycle after its last compare.
  generate
    for (pe = 0; pe < PES; pe = pe + 1) begin : g_fix
      localparam integer LANE = pe / DIAGS_PER_LANE;

      assign fix[pe] = fix_valid_q[LANE] && fix_sel_q[pe];
      assign fix_offset[pe*OFF_W+:OFF_W] = fix_h_q[LANE] + $signed({11'd0, fix_run_q[LANE]});
    end
  endgenerate

  // EXTEND REGISTERS
  // A stalled lane holds its position, which on the first compare of a pass
  // is still the lane bank's.
  always @(posedge clk) begin
    for (i = 0; i < EXT_LANES; i = i + 1) begin
      fix_h_q[i]   <= ext_h[i*OFF_W+:OFF_W];
      fix_run_q[i] <= ext_run[i*RUN_W+:RUN_W];
      if (ext_move[i]) begin
        ext_h_q[i]          <= ext_next_h[i*OFF_W+:OFF_W];
        ext_v_q[i]          <= ext_next_v[i*POS_W+:POS_W];
        ext_path_left_q[i]  <= ext_next_path_left[i*POS_W+:POS_W];
        ext_query_left_q[i] <= ext_next_query_left[i*POS_W+:POS_W];
      end else if (ext_stall[i]) begin
        ext_h_q[i]          <= ext_h[i*OFF_W+:OFF_W];
        ext_v_q[i]          <= ext_v[i*POS_W+:POS_W];
        ext_path_left_q[i]  <= ext_path_left[i*POS_W+:POS_W];
        ext_query_left_q[i] <= ext_query_left[i*POS_W+:POS_W];
      end else begin
        ext_h_q[i]          <= ext_step_h[i*OFF_W+:OFF_W];
        ext_v_q[i]          <= ext_step_v[i*POS_W+:POS_W];
        ext_path_left_q[i]  <= ext_step_path_left[i*POS_W+:POS_W];
        ext_query_left_q[i] <= ext_step_query_left[i*POS_W+:POS_W];
      end
    end
  end

  // LANE CONTROL
  // A new pass resets every lane to its first diagonal.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < EXT_LANES; i = i + 1) begin
        ext_count_q[i] <= 2'd0;
      end
      ext_sel_q   <= {PES{1'b0}};
      ext_first_q <= 1'b0;
      fix_valid_q <= {EXT_LANES{1'b0}};
      fix_sel_q   <= {PES{1'b0}};
    end else begin
      ext_first_q <= start;
      fix_valid_q <= extending ? ext_move : {EXT_LANES{1'b0}};
      fix_sel_q   <= ext_sel_q;
      for (i = 0; i < EXT_LANES; i = i + 1) begin
        if (start) begin
          ext_count_q[i] <= 2'd0;
          ext_sel_q[i*DIAGS_PER_LANE+:DIAGS_PER_LANE] <= {{(DIAGS_PER_LANE - 1) {1'b0}}, 1'b1};
        end else if (extending && ext_move[i]) begin
          ext_count_q[i] <= ext_count_q[i] + 2'd1;
          ext_sel_q[i*DIAGS_PER_LANE+:DIAGS_PER_LANE] <= {
            ext_sel_q[i*DIAGS_PER_LANE+:DIAGS_PER_LANE-1], 1'b0
          };
        end
      end
    end
  end

  assign done = (ext_active == {EXT_LANES{1'b0}});

endmodule
