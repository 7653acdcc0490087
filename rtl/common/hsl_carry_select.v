// Carry-select add or subtract of two operands in two halves.
module hsl_carry_select #(
    parameter integer WIDTH    = 32,
    parameter integer SUBTRACT = 0,         // 1 gives a - b
    parameter integer LOW_W    = WIDTH / 2
) (
    a,
    b,
    result
);

  localparam integer HIGH_W = WIDTH - LOW_W;
  localparam [HIGH_W-1:0] HIGH_ONE = 1;

  input wire [WIDTH-1:0] a;
  input wire [WIDTH-1:0] b;
  output wire [WIDTH-1:0] result;

  // The upper half is formed for both carries beside the lower half and
  // picked by its carry. Written as one add, synthesis built ripple chains
  // that missed the clock in the whole builds.
  wire [LOW_W:0] low;
  wire [HIGH_W-1:0] high;
  wire [HIGH_W-1:0] high_carry;  // with the carry, or the borrow, of the lower half

  generate
    if (SUBTRACT != 0) begin : g_subtract
      assign low = {1'b0, a[LOW_W-1:0]} - {1'b0, b[LOW_W-1:0]};
      assign high = a[WIDTH-1:LOW_W] - b[WIDTH-1:LOW_W];
      assign high_carry = a[WIDTH-1:LOW_W] - b[WIDTH-1:LOW_W] - HIGH_ONE;
    end else begin : g_add
      assign low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
      assign high = a[WIDTH-1:LOW_W] + b[WIDTH-1:LOW_W];
      assign high_carry = a[WIDTH-1:LOW_W] + b[WIDTH-1:LOW_W] + HIGH_ONE;
    end
  endgenerate

  assign result = {low[LOW_W] ? high_carry : high, low[LOW_W-1:0]};

endmodule
