// Use of the filter's buffer port by each of its clients.

package hsl_tb_flt_pkg;
  localparam int CLIENTS = 16;
  localparam string NAMES[12] = '{
      "record write",
      "anchor read",
      "alignment vertex",
      "chain",
      "pair",
      "unused",
      "edit pair write",
      "graph send",
      "graph result",
      "alignment",
      "runs",
      "edit pair read"
  };

  // All since time 0, the edit-mode tallies over the cycles in which the array is in edit mode.
  longint port_busy[CLIENTS];  // cycles the port's request register holds the client's access
  longint port_access[CLIENTS];  // accesses granted by the buffer
  longint port_wait[CLIENTS];  // cycles the client requests without a grant
  longint edit_busy[CLIENTS];
  longint edit_access[CLIENTS];
  longint edit_wait[CLIENTS];
  longint port_idle;  // cycles with no access in the request register
  longint edit_idle;
  longint edit_cycles;
  longint item_offered;  // edit-mode cycles with an edit item offered and not taken
  longint item_none;  // edit-mode cycles with no edit item offered, the step not yet answered
  longint table_full;  // edit-mode cycles with the reader's pair table full

  function automatic string client_name(int client);
    return (client < $size(NAMES)) ? NAMES[client] : $sformatf("client %0d", client);
  endfunction
endpackage

module hsl_tb_flt_port_probe #(
    parameter int N = 11
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] client_req,
    input logic [N-1:0] client_gnt,
    input logic [N-1:0] owner_q,
    input logic         glb_req
);
  // The row probe moves the array mode after the edge, so the edit-mode tallies lag the mode by
  // one cycle.
  always @(posedge clk)
    if (rst_n) begin
      automatic bit edit = (hsl_tb_row_pkg::current_mode == 2);
      if (!glb_req) begin
        hsl_tb_flt_pkg::port_idle++;
        if (edit) hsl_tb_flt_pkg::edit_idle++;
      end
      if (edit) hsl_tb_flt_pkg::edit_cycles++;
      for (int c = 0; c < N; c++) begin
        automatic bit busy = glb_req && owner_q[c];
        automatic bit waiting = client_req[c] && !client_gnt[c];
        hsl_tb_flt_pkg::port_busy[c] += busy;
        hsl_tb_flt_pkg::port_access[c] += client_gnt[c];
        hsl_tb_flt_pkg::port_wait[c] += waiting;
        if (edit) begin
          hsl_tb_flt_pkg::edit_busy[c] += busy;
          hsl_tb_flt_pkg::edit_access[c] += client_gnt[c];
          hsl_tb_flt_pkg::edit_wait[c] += waiting;
        end
      end
    end
endmodule

bind hsl_flt_port hsl_tb_flt_port_probe #(
    .N(N)
) u_hsl_tb_flt_port_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .client_req(client_req),
    .client_gnt(client_gnt),
    .owner_q   (owner_q),
    .glb_req   (glb_req)
);

// The edit-distance item stream of the filter in edit mode.
module hsl_tb_flt_edit_probe (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state_q,
    input logic       item_valid,
    input logic       item_ready,
    input logic       table_room
);
  always @(posedge clk)
    if (rst_n && hsl_tb_row_pkg::current_mode == 2 && state_q != 2'd0) begin
      if (item_valid && !item_ready) hsl_tb_flt_pkg::item_offered++;
      if (!item_valid) hsl_tb_flt_pkg::item_none++;
      if (!table_room) hsl_tb_flt_pkg::table_full++;
    end
endmodule

bind hsl_flt_edit hsl_tb_flt_edit_probe u_hsl_tb_flt_edit_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .state_q   (state_q),
    .item_valid(item_valid),
    .item_ready(item_ready),
    .table_room(table_room)
);
