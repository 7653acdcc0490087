// Owner of the PE array between the chaining control and the rows.
module hsl_pea_owner_chk #(
    parameter int ROWS = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic            cmd_fire,
    input logic [ROWS-1:0] row_busy,
    input logic [ROWS-1:0] item_take,
    input logic            owner_chain,
    input logic            chain_pe_last
);

  a_cmd_rows_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_fire |-> row_busy == '0 && item_take == '0);

  a_no_item_while_chaining :
  assert property (@(posedge clk) disable iff (!rst_n) item_take != '0 |-> !owner_chain);

  a_release_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) chain_pe_last |-> ##3 !owner_chain);

  // The array registers gamma once more per row, so its copy must already
  // hold the job's value when an operation enters the chaining pipeline.
  for (genvar row = 0; row < ROWS; row++) begin : g_gamma
    a_array_gamma :
    assert property (@(posedge clk) disable iff (!rst_n)
        hsl_pea.u_chain.op_valid_q[0] |->
        hsl_pea.u_array.g_row[row].gamma_q == hsl_pea.u_chain.gamma_q);
  end

endmodule

bind hsl_pea hsl_pea_owner_chk #(
    .ROWS(ROWS)
) u_hsl_pea_owner_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_fire     (cmd_fire),
    .row_busy     (row_busy),
    .item_take    (seq_pea_item_valid & pea_seq_item_ready),
    .owner_chain  (owner_chain_q),
    .chain_pe_last(chain_pe_last)
);
