// Row scheduler intake and row states in edit-distance mode.

package hsl_tb_sched_pkg;
  // All tallies count edit-distance cycles or row-cycles only.
  longint cycles;
  longint intake_held;  // an item at the intake and not taken
  longint intake_path_full;  // held because the path's block row queue is full
  longint intake_path_full_idle;  // the same, with at least one row idle
  longint intake_open_full;  // held because the shared queue is full
  longint intake_none;  // no item at the intake
  longint row_running;  // row-cycles with the row computing
  longint row_idle_empty;  // idle and nothing waits in the scheduler
  longint row_idle_waiting;  // idle while a path or item waits in a queue
  longint row_feed_wait;  // placed, waiting for a feed command
  longint row_feed_flight;  // placed, a feed in flight
  longint row_handover;  // placed and fed, waiting for its hand-over
  longint takes;  // take-overs of a queued path
  longint moves;  // take-overs of an item in a second slot
  longint busy_rows[17];  // cycles by the number of rows computing
  longint wait_path_only;  // row-cycles waiting for a path feed command, query done or in flight
  longint query_held;  // cycles with a query feed command offered and not taken
  longint path_held;  // cycles with a path feed command offered and not taken
  longint query_fires;
  longint path_fires;
  longint lane_state[8];  // path lane cycles by walk state
  longint lane_grant_wait;  // path lane cycles with a buffer read waiting for its grant
  longint lane_reads;  // path lane buffer reads granted

  // Cycles in which each row had an item placed and not yet taken, on the count of
  // hsl_tb_row_pkg::cycle, in all modes. An open interval ends at -1.
  longint placed_from[16][$];
  longint placed_to[16][$];

  // True when the row had an item placed within a cycle of the given one. The two
  // probes count the same edge in either order, hence the cycle of slack.
  function automatic bit row_placed(int row, longint cycle);
    for (int n = 0; n < placed_from[row].size(); n++) begin
      automatic longint taken_at = placed_to[row][n];
      if (placed_from[row][n] <= cycle + 1 && (taken_at < 0 || taken_at + 1 >= cycle)) return 1;
    end
    return 0;
  endfunction

  // The cycle the item that the row took at the given cycle was placed on it, or -1.
  function automatic longint placed_at(int row, longint taken);
    for (int n = placed_to[row].size() - 1; n >= 0; n--) begin
      automatic longint ended = placed_to[row][n];
      if (ended >= 0 && ended <= taken + 1 && ended + 1 >= taken) return placed_from[row][n];
    end
    return -1;
  endfunction
endpackage

module hsl_tb_sched_probe #(
    parameter int ROWS = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic            in_ready,
    input logic            in_fixed,
    input logic [ROWS-1:0] fixed_room,
    input logic [ROWS-1:0] fixed_valid,
    input logic [     3:0] in_row,
    input logic            open_valid,
    input logic [ROWS-1:0] pend_q,
    input logic [ROWS-1:0] pea_seq_row_busy,
    input logic [ROWS-1:0] query_need_q,
    input logic [ROWS-1:0] query_busy_q,
    input logic [ROWS-1:0] path_need_q,
    input logic [ROWS-1:0] path_busy_q,
    input logic            steal_fire,
    input logic            query_cmd_valid,
    input logic            query_cmd_ready,
    input logic            path_cmd_valid,
    input logic            path_cmd_ready,
    input logic            move_fire
);
  always @(posedge clk)
    if (rst_n)
      for (int r = 0; r < ROWS; r++) begin
        automatic int last = hsl_tb_sched_pkg::placed_to[r].size() - 1;
        automatic bit still = (last >= 0) && (hsl_tb_sched_pkg::placed_to[r][last] < 0);
        if (pend_q[r] && !still) begin
          hsl_tb_sched_pkg::placed_from[r].push_back(hsl_tb_row_pkg::cycle);
          hsl_tb_sched_pkg::placed_to[r].push_back(-1);
        end else if (!pend_q[r] && still) begin
          hsl_tb_sched_pkg::placed_to[r][last] = hsl_tb_row_pkg::cycle;
        end
      end

  always @(posedge clk)
    if (rst_n && hsl_tb_row_pkg::current_mode == 2) begin
      automatic bit any_idle = ((~pend_q & ~pea_seq_row_busy) != '0);
      automatic bit waiting = (fixed_valid != '0) || open_valid || in_valid;
      hsl_tb_sched_pkg::cycles++;
      hsl_tb_sched_pkg::busy_rows[$countones(pea_seq_row_busy)]++;
      hsl_tb_sched_pkg::takes += steal_fire;
      hsl_tb_sched_pkg::moves += move_fire;
      hsl_tb_sched_pkg::query_held += query_cmd_valid && !query_cmd_ready;
      hsl_tb_sched_pkg::path_held += path_cmd_valid && !path_cmd_ready;
      hsl_tb_sched_pkg::query_fires += query_cmd_valid && query_cmd_ready;
      hsl_tb_sched_pkg::path_fires += path_cmd_valid && path_cmd_ready;
      if (!in_valid) hsl_tb_sched_pkg::intake_none++;
      else if (!in_ready) begin
        hsl_tb_sched_pkg::intake_held++;
        if (in_fixed && !fixed_room[in_row]) begin
          hsl_tb_sched_pkg::intake_path_full++;
          if (any_idle) hsl_tb_sched_pkg::intake_path_full_idle++;
        end
        if (!in_fixed) hsl_tb_sched_pkg::intake_open_full++;
      end
      for (int r = 0; r < ROWS; r++) begin
        if (pea_seq_row_busy[r]) hsl_tb_sched_pkg::row_running++;
        else if (!pend_q[r]) begin
          if (waiting) hsl_tb_sched_pkg::row_idle_waiting++;
          else hsl_tb_sched_pkg::row_idle_empty++;
        end else if (query_busy_q[r] || path_busy_q[r]) hsl_tb_sched_pkg::row_feed_flight++;
        else if (query_need_q[r] || path_need_q[r]) begin
          hsl_tb_sched_pkg::row_feed_wait++;
          if (!(query_need_q[r] && !query_busy_q[r])) hsl_tb_sched_pkg::wait_path_only++;
        end else hsl_tb_sched_pkg::row_handover++;
      end
    end

  final
    if (hsl_tb_sched_pkg::cycles != 0) begin
      $display(
          "sched probe: %0d edit-distance cycles, intake held %0d (path row queue full %0d, %0d of them with a row idle, shared queue full %0d), no item %0d",
          hsl_tb_sched_pkg::cycles, hsl_tb_sched_pkg::intake_held,
          hsl_tb_sched_pkg::intake_path_full, hsl_tb_sched_pkg::intake_path_full_idle,
          hsl_tb_sched_pkg::intake_open_full, hsl_tb_sched_pkg::intake_none);
      $display(
          "sched probe: row-cycles computing %0d, idle with nothing waiting %0d, idle while items wait %0d, waiting for a feed command %0d, feed in flight %0d, waiting for hand-over %0d",
          hsl_tb_sched_pkg::row_running, hsl_tb_sched_pkg::row_idle_empty,
          hsl_tb_sched_pkg::row_idle_waiting, hsl_tb_sched_pkg::row_feed_wait,
          hsl_tb_sched_pkg::row_feed_flight, hsl_tb_sched_pkg::row_handover);
      $display(
          "sched probe: %0d row-cycles waiting for the path command alone, query commands %0d taken and %0d cycles held, path commands %0d taken and %0d cycles held",
          hsl_tb_sched_pkg::wait_path_only, hsl_tb_sched_pkg::query_fires,
          hsl_tb_sched_pkg::query_held, hsl_tb_sched_pkg::path_fires, hsl_tb_sched_pkg::path_held);
      $display("sched probe: %0d path take-overs, %0d second-slot take-overs",
               hsl_tb_sched_pkg::takes, hsl_tb_sched_pkg::moves);
      $display(
          "sched probe: path lanes %0d reads, %0d cycles waiting for a grant, walk cycles idle %0d, waiting for an entry word %0d, held by the slot %0d, end %0d, stepping %0d",
          hsl_tb_sched_pkg::lane_reads, hsl_tb_sched_pkg::lane_grant_wait,
          hsl_tb_sched_pkg::lane_state[0], hsl_tb_sched_pkg::lane_state[1],
          hsl_tb_sched_pkg::lane_state[2], hsl_tb_sched_pkg::lane_state[3],
          hsl_tb_sched_pkg::lane_state[4]);
      for (int n = 0; n <= 16; n++)
      if (hsl_tb_sched_pkg::busy_rows[n] != 0)
        $display(
            "sched probe: %0d rows computing in %0d cycles", n, hsl_tb_sched_pkg::busy_rows[n]
        );
    end
endmodule

bind hsl_seq_sched hsl_tb_sched_probe #(
    .ROWS(ROWS)
) u_hsl_tb_sched_probe (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_fixed        (in_fixed),
    .fixed_room      (fixed_room),
    .fixed_valid     (fixed_valid),
    .in_row          (4'(in_row)),
    .open_valid      (open_valid),
    .pend_q          (pend_q),
    .pea_seq_row_busy(pea_seq_row_busy),
    .query_need_q    (query_need_q),
    .query_busy_q    (query_busy_q),
    .path_need_q     (path_need_q),
    .path_busy_q     (path_busy_q),
    .steal_fire      (steal_fire),
    .move_fire       (move_fire),
    .query_cmd_valid (query_cmd_valid),
    .query_cmd_ready (query_cmd_ready),
    .path_cmd_valid  (path_cmd_valid),
    .path_cmd_ready  (path_cmd_ready)
);

// Walk states and buffer reads of the feeder's path lanes in edit-distance mode.
module hsl_tb_feed_lane_probe (
    input logic clk,
    input logic rst_n,
    input logic cmd_topo,
    input logic walk_busy_q,
    input logic walk_wait_q,
    input logic walk_end_q,
    input logic slot_free,
    input logic glb_req,
    input logic glb_gnt
);
  always @(posedge clk)
    if (rst_n && cmd_topo && hsl_tb_row_pkg::current_mode == 2) begin
      automatic
      int
      state = !walk_busy_q ? 0 : walk_wait_q ? 1 : !slot_free ? 2 : walk_end_q ? 3 : 4;
      hsl_tb_sched_pkg::lane_state[state]++;
      hsl_tb_sched_pkg::lane_grant_wait += glb_req && !glb_gnt;
      hsl_tb_sched_pkg::lane_reads += glb_req && glb_gnt;
    end
endmodule

bind hsl_seq_feed_lane hsl_tb_feed_lane_probe u_hsl_tb_feed_lane_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_topo   (cmd_topo),
    .walk_busy_q(walk_busy_q),
    .walk_wait_q(walk_wait_q),
    .walk_end_q (walk_end_q),
    .slot_free  (slot_free),
    .glb_req    (glb_req),
    .glb_gnt    (glb_gnt)
);
