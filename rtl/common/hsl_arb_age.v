// Aging arbiter that grants the least recently served requester.
module hsl_arb_age #(
    parameter integer N = 7
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  localparam integer PAIRS = N * (N - 1) / 2;

  // ORDER MATRIX
  // One bit per pair i < j is stored, set when requester i has waited longer
  // than requester j. Reset order is by index, so requester 0 starts oldest.
  reg  [PAIRS-1:0] older_q;
  wire [  N*N-1:0] older;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_order_row
      for (j = 0; j < N; j = j + 1) begin : g_order_col
        if (i < j) begin : g_upper
          localparam integer PAIR = i * (2 * N - i - 1) / 2 + (j - i - 1);
          assign older[i*N+j] = older_q[PAIR];
        end else if (i > j) begin : g_lower
          localparam integer PAIR = j * (2 * N - j - 1) / 2 + (i - j - 1);
          assign older[i*N+j] = !older_q[PAIR];
        end else begin : g_self
          assign older[i*N+j] = 1'b0;
        end
      end
    end
  endgenerate

  // GRANT
  generate
    for (i = 0; i < N; i = i + 1) begin : g_grant
      wire [N-1:0] blocked_by;
      for (j = 0; j < N; j = j + 1) begin : g_block
        assign blocked_by[j] = req[j] && older[j*N+i];
      end
      assign grant[i] = req[i] && !(|blocked_by);
    end
  endgenerate

  // UPDATE
  // The winner moves behind every other requester.
  generate
    for (i = 0; i < N; i = i + 1) begin : g_update_row
      for (j = i + 1; j < N; j = j + 1) begin : g_update_col
        localparam integer PAIR = i * (2 * N - i - 1) / 2 + (j - i - 1);
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            older_q[PAIR] <= 1'b1;
          end else if (advance && grant[i]) begin
            older_q[PAIR] <= 1'b0;
          end else if (advance && grant[j]) begin
            older_q[PAIR] <= 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
