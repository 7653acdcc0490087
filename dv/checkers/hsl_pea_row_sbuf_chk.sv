// Bound assertions for the sequence buffer of a PE row and its lane windows.
module hsl_pea_row_sbuf_chk #(
    parameter int LANES = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                sbuf_we,
    input logic                take,
    input logic [        11:0] q_len,
    input logic [        11:0] p_len,
    input logic [   LANES-1:0] want,
    input logic [LANES*11-1:0] path_pos,
    input logic [LANES*11-1:0] query_pos,
    input logic [   LANES-1:0] ready,
    input logic                read_load,
    input logic                read_lane,
    input logic [         2:0] pick_side,
    input logic                pick_lower,
    input logic [         4:0] chunk_q     [2*LANES],
    input logic [         5:0] upper_q     [2*LANES],
    input logic [ 2*LANES-1:0] need_lower_q,
    input logic [ 2*LANES-1:0] need_upper_q,
    input logic [ 2*LANES-1:0] wait_q,
    input logic [ 2*LANES-1:0] side_fill,
    input logic [         1:0] load_pend_q,
    input logic [         1:0] load_wait_q,
    input logic                ret_valid_q,
    input logic                ret_load_q,
    input logic [         2:0] ret_side_q,
    input logic [ 2*LANES-1:0] side_req,
    input logic [         2:0] turn_q
);

  localparam int SIDES = 2 * LANES;
  localparam int GRANT_BOUND = 39;  // one item of feeder writes and the seven other sides

  // READ PORT
  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) sbuf_we |-> !read_load && !read_lane);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_load && read_lane));

  a_load_first :
  assert property (@(posedge clk) disable iff (!rst_n) read_lane |-> load_pend_q == 2'b00);

  // A lane read never fetches a chunk at or past the end of its side. A
  // side that misses asks for its first chunk in the cycle of the miss.
  logic [SIDES*6-1:0] first_chunk;
  int                 read_chunk;
  int                 read_len;

  always_comb begin
    if (side_fill[pick_side]) read_chunk = int'(first_chunk[pick_side*6+:6]);
    else read_chunk = pick_lower ? int'(chunk_q[pick_side]) : int'(upper_q[pick_side]);
    read_len = pick_side[0] ? int'(p_len) : int'(q_len);
  end

  a_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n) read_lane |-> read_chunk * 64 < read_len);

  // Lane reads go to the first asking side from the round-robin pointer.
  int first_side;

  always_comb begin
    first_side = -1;
    for (int offset = SIDES - 1; offset >= 0; offset--) begin
      if (side_req[(int'(turn_q)+offset)%SIDES]) first_side = (int'(turn_q) + offset) % SIDES;
    end
  end

  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_lane |-> int'(pick_side) == first_side);

  // WINDOWS
  for (genvar side = 0; side < SIDES; side++) begin : g_side
    int position;
    int length;
    int lower;
    int target;
    int reads;
    bit covered;

    always_comb begin
      position = (side % 2) ? int'(path_pos[(side/2)*11+:11]) : int'(query_pos[(side/2)*11+:11]);
      length = (side % 2) ? int'(p_len) : int'(q_len);
      lower = int'(chunk_q[side]);
      target = position / 64;
      // The upper chunk serves any start when the side ends before the chunk after it.
      covered = position >= lower * 64 &&
          (position <= lower * 64 + 112 || (position < lower * 64 + 128 && (lower + 2) * 64 >= length));
      // Step: one read of the next chunk. Jump: the word of the lower chunk,
      // and the next word when the pair straddles two words.
      if (target == lower + 1) reads = ((target + 1) * 64 < length) ? 1 : 0;
      else if (target % 2 == 0) reads = 1;
      else reads = ((target + 1) * 64 < length) ? 2 : 1;
    end

    assign first_chunk[side*6+:6] = 6'((target == lower + 1) ? target + 1 : target);

    // Every request is granted within the bound.
    int waited;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waited <= 0;
      else if (!side_req[side] || (read_lane && int'(pick_side) == side)) waited <= 0;
      else waited <= waited + 1;
    end

    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= GRANT_BOUND);

    // No compare is served before the side's word 0 of the item is in.
    a_valid_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        want[side/2] && ready[side/2] |->
        !load_wait_q[side%2] || (ret_valid_q && ret_load_q && int'(ret_side_q[0]) == side % 2));

    a_upper_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(upper_q[side]) == int'(chunk_q[side]) + 1);

    a_served_in_window :
    assert property (@(posedge clk) disable iff (!rst_n) want[side/2] && ready[side/2] |-> covered);

    a_miss_fills :
    assert property (@(posedge clk) disable iff (!rst_n) side_fill[side] |-> !covered);

    // The reads a miss leaves pending, with the one issued in its own cycle.
    logic fill_q;
    int   reads_q;
    int   target_q;

    always_ff @(posedge clk) begin
      fill_q   <= side_fill[side] && !take;
      reads_q  <= reads;
      target_q <= target;
    end

    a_fill_reads :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_q |->
        int'(need_lower_q[side]) + int'(need_upper_q[side]) + int'(wait_q[side]) == reads_q &&
        int'(chunk_q[side]) == target_q);
  end

endmodule

bind hsl_pea_row_sbuf hsl_pea_row_sbuf_chk #(
    .LANES(LANES)
) u_hsl_pea_row_sbuf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sbuf_we     (sbuf_we),
    .take        (take),
    .q_len       (q_len),
    .p_len       (p_len),
    .want        (want),
    .path_pos    (path_pos),
    .query_pos   (query_pos),
    .ready       (ready),
    .read_load   (read_load),
    .read_lane   (read_lane),
    .pick_side   (pick_side),
    .pick_lower  (pick_lower),
    .chunk_q     (chunk_q),
    .upper_q     (upper_q),
    .need_lower_q(need_lower_q),
    .need_upper_q(need_upper_q),
    .wait_q      (wait_q),
    .side_fill   (side_fill),
    .load_pend_q (load_pend_q),
    .load_wait_q (load_wait_q),
    .ret_valid_q (ret_valid_q),
    .ret_load_q  (ret_load_q),
    .ret_side_q  (ret_side_q),
    .side_req    (side_req),
    .turn_q      (turn_q)
);
