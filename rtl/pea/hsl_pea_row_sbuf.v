// Sequence buffer of a PE row: one RAM for both slots, read through two-chunk lane windows.
module hsl_pea_row_sbuf #(
    parameter integer LANES = 4
) (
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
    want,
    path_pos,
    query_pos,
    ready,
    path_bases,
    query_bases
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_sbuf.vh"

  localparam integer SIDES = 2 * LANES;  // a power of two, for the round-robin wrap
  localparam integer SIDE_W = $clog2(SIDES);
  localparam integer LEN_W = HSL_ITEM_ROW_LEN_W;
  localparam integer POS_W = HSL_SBUF_POS_W;
  localparam integer CHUNK_W = HSL_SBUF_CHUNK_W;
  localparam integer CHUNK_POS_W = HSL_SBUF_CHUNK_POS_W;
  localparam integer HALF = HSL_SBUF_CHUNK_BITS;
  localparam integer WIN_W = HSL_SBUF_WINDOW_BITS;
  localparam integer OFFSET_W = HSL_SBUF_OFFSET_W;
  localparam integer CMP_W = HSL_EXT_BITS;
  localparam integer WORD_W = HSL_SBUF_ADDR_W;
  localparam [CHUNK_POS_W-1:0] UPPER_LAST = HSL_SBUF_UPPER_LAST[CHUNK_POS_W-1:0];

  input wire clk;
  input wire rst_n;

  // FEEDER WRITE
  input wire sbuf_we;
  input wire sbuf_path;
  input wire sbuf_slot;
  input wire [WORD_W-1:0] sbuf_addr;
  input wire [HSL_DATA_W-1:0] sbuf_data;

  // ITEM
  input wire read_slot;
  input wire take;  // the row takes an item from read_slot
  input wire [LEN_W-1:0] q_len;
  input wire [LEN_W-1:0] p_len;

  // LANES
  input wire [LANES-1:0] want;  // the lane compares at its positions
  input wire [LANES*POS_W-1:0] path_pos;
  input wire [LANES*POS_W-1:0] query_pos;
  output wire [LANES-1:0] ready;
  output wire [LANES*CMP_W-1:0] path_bases;
  output wire [LANES*CMP_W-1:0] query_bases;

  // WINDOW STATE
  // Side s is lane s/2, query side when s is even.
  reg [CHUNK_W-1:0] chunk_q[0:SIDES-1];  // lower chunk
  reg [CHUNK_W:0] upper_q[0:SIDES-1];  // lower chunk plus one
  reg [SIDES-1:0] need_lower_q;
  reg [SIDES-1:0] need_upper_q;
  reg [SIDES-1:0] wait_q;
  reg [1:0] load_pend_q;  // word 0 of the query and path sides
  reg [1:0] load_wait_q;

  // READ PORT
  reg [SIDE_W-1:0] turn_q;
  reg ret_valid_q;
  reg ret_load_q;
  reg ret_upper_q;
  reg [SIDE_W-1:0] ret_side_q;
  reg [WORD_W-1:0] ret_word_q;

  wire [SIDES-1:0] side_busy;
  wire [SIDES-1:0] side_take_lower;
  wire [SIDES-1:0] side_take_upper;
  wire [SIDES-1:0] side_served;
  wire [SIDES-1:0] side_fill;
  wire [SIDES-1:0] side_step;
  wire [SIDES-1:0] side_upper_on;
  wire [SIDES*CHUNK_W-1:0] side_target;
  wire [SIDES*WORD_W-1:0] side_fill_word;
  wire [SIDES*CMP_W-1:0] side_bases;
  wire [HSL_DATA_W-1:0] ram_rdata;

  integer s;
  integer k;

  // LANE SIDES
  genvar side;
  genvar lane;
  generate
    for (side = 0; side < SIDES; side = side + 1) begin : g_side
      localparam integer LANE = side / 2;
      localparam [SIDE_W-1:0] SIDE_INDEX = side;
      localparam [0:0] IS_PATH = SIDE_INDEX[0];

      wire [      POS_W-1:0] pos;
      wire [      LEN_W-1:0] len;
      wire [    CHUNK_W-1:0] pos_chunk;
      wire [      CHUNK_W:0] pos_next;
      wire                   in_lower;
      wire                   in_upper;
      wire [    CHUNK_W+1:0] past_upper;
      wire                   upper_last;
      wire [   OFFSET_W-1:0] offset;
      wire                   ret_lane;
      wire                   ret_side;
      wire                   ret_load;
      wire                   place_lower;
      wire                   place_upper;
      wire [WIN_W+CMP_W-1:0] window_ext;
      reg  [      WIN_W-1:0] window_q;
      reg  [      WIN_W-1:0] window_new;

      assign pos = IS_PATH ? path_pos[LANE*POS_W+:POS_W] : query_pos[LANE*POS_W+:POS_W];
      assign len = IS_PATH ? p_len : q_len;
      assign pos_chunk = pos[POS_W-1:CHUNK_POS_W];
      assign pos_next = {1'b0, pos_chunk} + 1'b1;

      // A compare at x is served for 64c <= x <= 64c + 112, or anywhere in
      // the upper chunk when the side ends before the chunk after it.
      assign past_upper = {1'b0, upper_q[side]} + 1'b1;
      assign upper_last = ({past_upper, {CHUNK_POS_W{1'b0}}} >= {1'b0, len});
      assign in_lower = (pos_chunk == chunk_q[side]);
      assign in_upper = ({1'b0, pos_chunk} == upper_q[side]) &&
          ((pos[CHUNK_POS_W-1:0] <= UPPER_LAST) || upper_last);
      // A returning word also serves every side of its kind that waits for
      // it, and it is compared in the cycle it returns.
      assign ret_lane = ret_valid_q && !ret_load_q && (ret_side_q == SIDE_INDEX);
      assign ret_side = ret_valid_q && !ret_load_q && (ret_side_q[0] == IS_PATH);
      assign ret_load = ret_valid_q && ret_load_q && (ret_side_q[0] == IS_PATH);
      assign side_take_lower[side] = ret_side && need_lower_q[side] &&
          (chunk_q[side][CHUNK_W-1:1] == ret_word_q);
      assign side_take_upper[side] = ret_side && need_upper_q[side] &&
          (upper_q[side][CHUNK_W-1:1] == ret_word_q);
      assign place_lower = (ret_lane && !ret_upper_q) || side_take_lower[side];
      assign place_upper = (ret_lane && ret_upper_q) || side_take_upper[side];
      assign side_busy[side] = (need_lower_q[side] && !side_take_lower[side]) ||
          (need_upper_q[side] && !side_take_upper[side]) || (wait_q[side] && !ret_lane) ||
          (load_wait_q[IS_PATH] && !ret_load);
      assign side_served[side] = (in_lower || in_upper) && !side_busy[side];
      assign side_fill[side] = want[LANE] && !side_busy[side] && !(in_lower || in_upper);
      assign side_step[side] = ({1'b0, pos_chunk} == upper_q[side]);
      assign side_upper_on[side] = ({pos_next, {CHUNK_POS_W{1'b0}}} < len);
      assign side_target[side*CHUNK_W+:CHUNK_W] = pos_chunk;
      assign side_fill_word[side*WORD_W+:WORD_W] = side_step[side] ? pos_next[CHUNK_W-1:1] :
          pos_chunk[CHUNK_W-1:1];

      assign offset = {!in_lower, pos[CHUNK_POS_W-1:0]};
      assign window_ext = {{CMP_W{1'b0}}, window_new};
      assign side_bases[side*CMP_W+:CMP_W] = window_ext[{1'b0, offset, 1'b0}+:CMP_W];

      // Window data
      always @(*) begin
        window_new = window_q;
        if (ret_load) begin
          window_new = ram_rdata;
        end else if (place_lower) begin
          if (chunk_q[side][0]) begin
            window_new[HALF-1:0] = ram_rdata[WIN_W-1:HALF];
          end else begin
            window_new = ram_rdata;
          end
        end else if (place_upper) begin
          window_new[WIN_W-1:HALF] = upper_q[side][0] ? ram_rdata[WIN_W-1:HALF] :
              ram_rdata[HALF-1:0];
        end
      end

      // A step can fall in the cycle of a load or a return, so the chunk
      // that moves down is taken after the returned word is placed.
      always @(posedge clk) begin
        if (side_fill[side] && side_step[side]) begin
          window_q[HALF-1:0] <= window_new[WIN_W-1:HALF];
        end else begin
          window_q <= window_new;
        end
      end
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign ready[lane] = side_served[2*lane] && side_served[2*lane+1];
      assign query_bases[lane*CMP_W+:CMP_W] = side_bases[2*lane*CMP_W+:CMP_W];
      assign path_bases[lane*CMP_W+:CMP_W] = side_bases[(2*lane+1)*CMP_W+:CMP_W];
    end
  endgenerate

  // READ ARBITRATION
  // The feeder's write goes first. The word 0 loads of a new item go next,
  // then the lane sides in round-robin order from turn_q. A side asks in the
  // cycle of its miss, so its first read can be issued at once.
  wire [              SIDES-1:0] side_req;
  reg                            pick_valid;
  reg  [             SIDE_W-1:0] pick_side;
  reg  [             SIDE_W-1:0] pick_index;
  wire                           read_load;
  wire                           read_lane;
  wire                           read_load_path;
  wire                           pick_fill;
  wire                           pick_lower;
  wire [             WORD_W-1:0] pick_word;
  wire [             WORD_W-1:0] read_word;
  wire                           read_path;
  wire [HSL_SBUF_RAM_ADDR_W-1:0] ram_addr;

  wire [              SIDES-1:0] need_lower;
  wire [              SIDES-1:0] need_upper;

  assign need_lower = need_lower_q & ~side_take_lower;
  assign need_upper = need_upper_q & ~side_take_upper;
  assign side_req   = need_lower | need_upper | (side_fill & (~side_step | side_upper_on));

  always @(*) begin
    pick_valid = 1'b0;
    pick_side  = {SIDE_W{1'b0}};
    pick_index = {SIDE_W{1'b0}};
    for (k = SIDES - 1; k >= 0; k = k - 1) begin
      pick_index = turn_q + k[SIDE_W-1:0];
      if (side_req[pick_index]) begin
        pick_valid = 1'b1;
        pick_side  = pick_index;
      end
    end
  end

  assign read_load = !sbuf_we && (load_pend_q != 2'b00);
  assign read_lane = !sbuf_we && (load_pend_q == 2'b00) && pick_valid;
  assign read_load_path = !load_pend_q[0];
  assign pick_fill = side_fill[pick_side];
  assign pick_lower = pick_fill ? !side_step[pick_side] : need_lower[pick_side];
  assign pick_word = pick_fill ? side_fill_word[pick_side*WORD_W+:WORD_W] :
      pick_lower ? chunk_q[pick_side][CHUNK_W-1:1] : upper_q[pick_side][CHUNK_W-1:1];
  assign read_word = read_load ? {WORD_W{1'b0}} : pick_word;
  assign read_path = read_load ? read_load_path : pick_side[0];
  assign ram_addr = sbuf_we ? {sbuf_slot, sbuf_path, sbuf_addr} : {read_slot, read_path, read_word};

  hsl_ram_1p #(
      .WIDTH(HSL_DATA_W),
      .DEPTH(HSL_SBUF_RAM_WORDS)
  ) u_ram (
      .clk  (clk),
      .en   (sbuf_we || read_load || read_lane),
      .we   (sbuf_we),
      .addr (ram_addr),
      .wdata(sbuf_data),
      .rdata(ram_rdata)
  );

  // WINDOW CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SIDES; s = s + 1) begin
        chunk_q[s] <= {CHUNK_W{1'b0}};
        upper_q[s] <= {{CHUNK_W{1'b0}}, 1'b1};
      end
      need_lower_q <= {SIDES{1'b0}};
      need_upper_q <= {SIDES{1'b0}};
      wait_q       <= {SIDES{1'b0}};
      load_pend_q  <= 2'b00;
      // No window is valid until the first item's loads return.
      load_wait_q  <= 2'b11;
      turn_q       <= {SIDE_W{1'b0}};
      ret_valid_q  <= 1'b0;
      ret_load_q   <= 1'b0;
      ret_upper_q  <= 1'b0;
      ret_side_q   <= {SIDE_W{1'b0}};
      ret_word_q   <= {WORD_W{1'b0}};
    end else begin

      // Read return
      ret_valid_q  <= read_load || read_lane;
      ret_load_q   <= read_load;
      ret_upper_q  <= !pick_lower;
      ret_side_q   <= read_load ? {{(SIDE_W - 1) {1'b0}}, read_load_path} : pick_side;
      ret_word_q   <= read_word;
      need_lower_q <= need_lower_q & ~side_take_lower;
      need_upper_q <= need_upper_q & ~side_take_upper;
      if (ret_valid_q && ret_load_q) begin
        load_wait_q[ret_side_q[0]] <= 1'b0;
      end
      if (ret_valid_q && !ret_load_q) begin
        wait_q[ret_side_q] <= 1'b0;
      end

      // Read issue
      if (read_load) begin
        load_pend_q[read_load_path] <= 1'b0;
      end
      if (read_lane) begin
        turn_q <= pick_side + 1'b1;
        wait_q[pick_side] <= 1'b1;
        if (pick_lower) begin
          need_lower_q[pick_side] <= 1'b0;
        end else begin
          need_upper_q[pick_side] <= 1'b0;
        end
      end

      // Refill on a miss. A step keeps the old upper chunk as the new lower
      // one and reads one chunk, a jump reads one word or two.
      for (s = 0; s < SIDES; s = s + 1) begin
        if (side_fill[s]) begin
          chunk_q[s] <= side_target[s*CHUNK_W+:CHUNK_W];
          upper_q[s] <= {1'b0, side_target[s*CHUNK_W+:CHUNK_W]} + 1'b1;
          need_lower_q[s] <= !side_step[s] && !(read_lane && pick_side == s[SIDE_W-1:0]);
          need_upper_q[s] <= side_upper_on[s] && (side_step[s] ?
              !(read_lane && pick_side == s[SIDE_W-1:0]) : side_target[s*CHUNK_W]);
        end
      end

      // A new item starts every window at word 0.
      if (take) begin
        for (s = 0; s < SIDES; s = s + 1) begin
          chunk_q[s] <= {CHUNK_W{1'b0}};
          upper_q[s] <= {{CHUNK_W{1'b0}}, 1'b1};
        end
        need_lower_q <= {SIDES{1'b0}};
        need_upper_q <= {SIDES{1'b0}};
        wait_q       <= {SIDES{1'b0}};
        load_pend_q  <= 2'b11;
        load_wait_q  <= 2'b11;
      end
    end
  end

endmodule
