// Mode switch gaps of the array, measured on the sequencer's issue handshakes.

package hsl_tb_mode_pkg;
  int gaps[$];  // cycles from the last old-mode issue to the first new-mode issue
  int stalls[$];  // dependency stall cycles counted in that gap
  int from_mode[$];
  int to_mode[$];
endpackage

module hsl_tb_mode_probe #(
    parameter int ROWS = 16,
    parameter int ITEM_W  // HSL_ITEM_W of the bound unit
) (
    input logic            clk,
    input logic            rst_n,
    input logic            seq_pea_cmd_valid,
    input logic            pea_seq_cmd_ready,
    input logic [ROWS-1:0] seq_pea_item_valid,
    input logic [ROWS-1:0] pea_seq_item_ready,
    input logic [ITEM_W-1:0] seq_pea_item,
    input logic [     5:0] seq_prf_stall
);
  localparam int MODE_CHAIN = 0;
  localparam int MODE_ALIGN = 1;
  localparam int MODE_EDIT = 2;
  localparam int ITEM_EDIT_BIT = 16;
  localparam int STALL_GPF_WAIT = 0;
  localparam int STALL_MODE = 4;

  int  last_mode;
  bit  seen;
  int  since;
  int  stall_cycles;
  bit  issue;
  int  issue_mode;

  always_comb begin
    issue = (seq_pea_cmd_valid && pea_seq_cmd_ready) || ((seq_pea_item_valid & pea_seq_item_ready)
        != '0);
    issue_mode = (seq_pea_cmd_valid && pea_seq_cmd_ready) ? MODE_CHAIN :
        (seq_pea_item[ITEM_EDIT_BIT] ? MODE_EDIT : MODE_ALIGN);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
      since <= 0;
      stall_cycles <= 0;
      last_mode <= MODE_CHAIN;
    end else if (issue) begin
      if (seen && issue_mode != last_mode) begin
        hsl_tb_mode_pkg::gaps.push_back(since);
        hsl_tb_mode_pkg::stalls.push_back(stall_cycles);
        hsl_tb_mode_pkg::from_mode.push_back(last_mode);
        hsl_tb_mode_pkg::to_mode.push_back(issue_mode);
      end
      seen <= 1'b1;
      since <= 1;
      stall_cycles <= 0;
      last_mode <= issue_mode;
    end else begin
      since <= since + 1;
      stall_cycles <= stall_cycles + int'(seq_prf_stall[STALL_MODE])
          + int'(seq_prf_stall[STALL_GPF_WAIT]);
    end
  end
endmodule

bind hsl_seq hsl_tb_mode_probe #(
    .ROWS  (ROWS),
    .ITEM_W(HSL_ITEM_W)
) u_hsl_tb_mode_probe (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_pea_cmd_valid (seq_pea_cmd_valid),
    .pea_seq_cmd_ready (pea_seq_cmd_ready),
    .seq_pea_item_valid(seq_pea_item_valid),
    .pea_seq_item_ready(pea_seq_item_ready),
    .seq_pea_item      (seq_pea_item),
    .seq_prf_stall     (seq_prf_stall)
);
