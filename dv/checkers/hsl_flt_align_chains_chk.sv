// Tile tags of the item walk's buffer reads, request holding and slot bounds.
module hsl_flt_align_chains_chk #(
    parameter int SLOTS   = 10,
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               stop,
    input logic               busy,
    input logic               chain_req,
    input logic [       15:0] chain_addr,
    input logic               chain_gnt,
    input logic               chain_rvalid,
    input logic               vertex_req,
    input logic [       15:0] vertex_addr,
    input logic               vertex_gnt,
    input logic               vertex_rvalid,
    input logic [COUNT_W-1:0] used_q,
    input logic [COUNT_W-1:0] chain_pending_q,
    input logic               pop,
    input logic               head_valid
);

  // TILE TAGS
  // Every read carries the tile of its request, and a word that the reader
  // keeps must belong to the tile in work. Words that return after a stop
  // are dropped.
  int tile_q;
  int chain_tags [$];
  int vertex_tags[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_q <= 0;
      chain_tags.delete();
      vertex_tags.delete();
    end else begin
      if (start) tile_q <= tile_q + 1;
      if (chain_req && chain_gnt) chain_tags.push_back(tile_q);
      if (vertex_req && vertex_gnt) vertex_tags.push_back(tile_q);
      if (chain_rvalid) begin
        if (chain_tags.size() == 0) $error("chain word returned with no read in flight");
        else begin
          automatic int tag = chain_tags.pop_front();
          a_chain_tile :
          assert (stop || tag == tile_q)
          else $error("chain word of tile %0d kept in tile %0d", tag, tile_q);
        end
      end
      if (vertex_rvalid) begin
        if (vertex_tags.size() == 0) $error("vertex word returned with no read in flight");
        else begin
          automatic int tag = vertex_tags.pop_front();
          a_vertex_tile :
          assert (stop || tag == tile_q)
          else $error("vertex word of tile %0d kept in tile %0d", tag, tile_q);
        end
      end
    end
  end

  // A new tile starts only with no read in flight.
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // BUFFER CLIENTS
  a_chain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_req && !chain_gnt |=> chain_req && $stable(
      chain_addr
  ));

  a_vertex_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      vertex_req && !vertex_gnt |=> vertex_req && $stable(
      vertex_addr
  ));

  // SLOTS
  a_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= COUNT_W'(SLOTS));

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  c_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) used_q == COUNT_W'(SLOTS));

  c_stop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) stop && chain_pending_q != '0);

endmodule

bind hsl_flt_align_chains hsl_flt_align_chains_chk #(
    .SLOTS  (SLOTS),
    .COUNT_W(COUNT_W)
) u_hsl_flt_align_chains_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .stop           (stop),
    .busy           (busy),
    .chain_req      (chain_req),
    .chain_addr     (chain_addr),
    .chain_gnt      (chain_gnt),
    .chain_rvalid   (chain_rvalid && (state_q != CR_IDLE)),
    .vertex_req     (vertex_req),
    .vertex_addr    (vertex_addr),
    .vertex_gnt     (vertex_gnt),
    .vertex_rvalid  (vertex_rvalid && (state_q != CR_IDLE)),
    .used_q         (used_q),
    .chain_pending_q(chain_pending_q),
    .pop            (pop),
    .head_valid     (head_valid)
);
