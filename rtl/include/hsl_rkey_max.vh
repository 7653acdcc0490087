// Field-wise maximum of two range keys, the first field unsigned and the
// other two signed. The including module includes hsl_if.vh first.

function [HSL_RKEY_W-1:0] rkey_max;
  input [HSL_RKEY_W-1:0] x;
  input [HSL_RKEY_W-1:0] y;
  reg [HSL_RKEY_A_W-1:0] x_a;
  reg [HSL_RKEY_A_W-1:0] y_a;
  reg signed [HSL_RKEY_BC_W-1:0] x_b;
  reg signed [HSL_RKEY_BC_W-1:0] y_b;
  reg signed [HSL_RKEY_BC_W-1:0] x_c;
  reg signed [HSL_RKEY_BC_W-1:0] y_c;
  begin
    x_a = x[HSL_RKEY_A_LSB+:HSL_RKEY_A_W];
    y_a = y[HSL_RKEY_A_LSB+:HSL_RKEY_A_W];
    x_b = x[HSL_RKEY_B_LSB+:HSL_RKEY_BC_W];
    y_b = y[HSL_RKEY_B_LSB+:HSL_RKEY_BC_W];
    x_c = x[HSL_RKEY_C_LSB+:HSL_RKEY_BC_W];
    y_c = y[HSL_RKEY_C_LSB+:HSL_RKEY_BC_W];
    rkey_max[HSL_RKEY_A_LSB+:HSL_RKEY_A_W] = (x_a > y_a) ? x_a : y_a;
    rkey_max[HSL_RKEY_B_LSB+:HSL_RKEY_BC_W] = (x_b > y_b) ? x_b : y_b;
    rkey_max[HSL_RKEY_C_LSB+:HSL_RKEY_BC_W] = (x_c > y_c) ? x_c : y_c;
  end
endfunction
