// Tile phases as the sequencer issues them, seen every cycle on the filter's command port.

package hsl_tb_phase_pkg;
  localparam int OPS = 8;

  // Execute commands taken by the filter since time 0, by operation. Only
  // their changes matter, so reset does not restart them.
  longint taken[OPS];
endpackage

// The filter takes every execute operation of a tile, so its command
// handshake marks the start of each phase.
module hsl_tb_phase_probe #(
    parameter int XCMD_W = 252,  // HSL_XCMD_W of the bound unit
    parameter int OP_LSB = 0,
    parameter int OP_W   = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              seq_flt_cmd_valid,
    input logic              flt_seq_cmd_ready,
    input logic [XCMD_W-1:0] seq_xcmd
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && seq_flt_cmd_valid === 1'b1 && flt_seq_cmd_ready === 1'b1 &&
        !$isunknown(seq_xcmd[OP_LSB+:OP_W]))
      hsl_tb_phase_pkg::taken[seq_xcmd[OP_LSB+:OP_W]]++;
  end
endmodule

bind hsl_flt hsl_tb_phase_probe #(
    .XCMD_W(HSL_XCMD_W),
    .OP_LSB(HSL_XCMD_OP_LSB),
    .OP_W  (HSL_OP_W)
) u_hsl_tb_phase_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_flt_cmd_valid(seq_flt_cmd_valid),
    .flt_seq_cmd_ready(flt_seq_cmd_ready),
    .seq_xcmd         (seq_xcmd)
);
