// Round-robin merge of per-row result streams into one registered stream.
module hsl_pea_merge #(
    parameter integer N     = 16,
    parameter integer WIDTH = 32
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] in_valid,
    output wire [      N-1:0] in_ready,
    input  wire [N*WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data
);

  wire    [    N-1:0] grant;
  wire    [    N-1:0] request;
  wire                pick_valid;
  wire                pick_ready;
  reg     [WIDTH-1:0] pick_data;
  reg                 stalled_q;
  reg     [    N-1:0] held_q;
  integer             i;

  // The arbiter favours the stream served longest ago, so a stream that
  // raises its valid while the skid is full could take the grant from the
  // one on offer. The choice is held while the skid refuses it, so that the
  // skid input keeps its valid and data until it is taken.
  assign request = stalled_q ? (held_q & in_valid) : in_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      held_q    <= {N{1'b0}};
    end else begin
      stalled_q <= pick_valid && !pick_ready;
      held_q    <= grant;
    end
  end

  hsl_arb_age #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (request),
      .advance(pick_valid && pick_ready),
      .grant  (grant)
  );

  always @(*) begin
    pick_data = {WIDTH{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        pick_data = in_data[i*WIDTH+:WIDTH];
      end
    end
  end

  assign pick_valid = |request;
  assign in_ready   = grant & {N{pick_ready}};

  hsl_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_valid),
      .in_ready (pick_ready),
      .in_data  (pick_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

endmodule
