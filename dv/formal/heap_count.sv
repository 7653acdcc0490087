// Proof harness for hsl_gpf_heap: entry count and the issue interval.
module heap_count #(
    parameter integer KEY_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             clear,
    input wire             req_valid,
    input wire             req_extract,
    input wire [KEY_W-1:0] req_key
);

  wire             req_ready;
  wire [KEY_W-1:0] top_key;
  wire [      8:0] occupancy;
  wire             empty;
  wire             full;
  wire             drop;

  hsl_gpf_heap #(
      .KEY_W(KEY_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_extract(req_extract),
      .req_key    (req_key),
      .top_key    (top_key),
      .occupancy  (occupancy),
      .empty      (empty),
      .full       (full),
      .drop       (drop)
  );

  // RESET ONCE
  reg started_q = 1'b0;
  reg live_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    live_q    <= started_q;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  // The user never extracts from an empty heap.
  always @(*) begin
    if (req_valid && req_extract) begin
      assume (!empty);
    end
  end

  // ENTRY COUNT
  wire accept = req_valid && req_ready;

  reg [8:0] held_q;
  reg [1:0] since_q;  // cycles since the last accept, held at 3

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      held_q  <= 9'd0;
      since_q <= 2'd3;
    end else begin
      if (accept && !req_extract && held_q != 9'd256) begin
        held_q <= held_q + 9'd1;
      end else if (accept && req_extract) begin
        held_q <= held_q - 9'd1;
      end
      if (accept) begin
        since_q <= 2'd1;
      end else if (since_q != 2'd3) begin
        since_q <= since_q + 2'd1;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      assert (occupancy == held_q);
      assert (empty == (held_q == 9'd0));
      assert (full == (held_q == 9'd256));
      assert (drop == (accept && !req_extract && held_q == 9'd256));
      if (!clear && since_q >= (req_extract ? 2'd3 : 2'd2)) begin
        assert (req_ready);
      end
      if (!clear && since_q < (req_extract ? 2'd3 : 2'd2)) begin
        assert (!req_ready);
      end
    end
  end

endmodule
