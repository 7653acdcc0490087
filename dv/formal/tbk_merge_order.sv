// Proof harness for hsl_tbk_merge: items are taken and their runs leave in item order.
module tbk_merge_order #(
    parameter integer WALKERS = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   discard,
    input wire                   clear,
    input wire [    WALKERS-1:0] in_valid,
    input wire [ WALKERS*49-1:0] in_runs,
    input wire [ WALKERS*16-1:0] in_item,
    input wire [    WALKERS-1:0] in_last,
    input wire [ WALKERS*49-1:0] in_pen,
    input wire                   run_ready,
    input wire                   pen_ready
);

  localparam integer ENTRY_W = 49;
  localparam integer ID_W = 16;
  localparam integer CRUN_W = 50;
  localparam integer ITEM_LSB = 32;
  localparam integer LEN_LSB = 4;
  localparam integer LEN_FIRST_LSB = 0;
  localparam integer LEN_SECOND_LSB = 24;

  wire [   WALKERS-1:0] in_ready;
  wire                  tile_end;
  wire                  run_valid;
  wire [ 2*CRUN_W-1:0] run;
  wire                  pen_valid;
  wire [          48:0] pen;

  hsl_tbk_merge #(
      .WALKERS(WALKERS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .discard  (discard),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_runs  (in_runs),
      .in_item  (in_item),
      .in_last  (in_last),
      .in_pen   (in_pen),
      .tile_end (tile_end),
      .run_valid(run_valid),
      .run_ready(run_ready),
      .run      (run),
      .pen_valid(pen_valid),
      .pen_ready(pen_ready),
      .pen      (pen)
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

  integer w;
  integer v;

  // WALKER RULES
  // An item is held by one walker only, an entry fills its first run before
  // its second, and walkers are empty when the merger is cleared.
  always @(*) begin
    if (clear) begin
      assume (in_valid == {WALKERS{1'b0}});
    end
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (in_valid[w] && in_runs[w*ENTRY_W+LEN_FIRST_LSB+:20] == 20'd0) begin
        assume (in_runs[w*ENTRY_W+LEN_SECOND_LSB+:20] == 20'd0);
      end
      for (v = w + 1; v < WALKERS; v = v + 1) begin
        if (in_valid[w] && in_valid[v]) begin
          assume (in_item[w*ID_W+:ID_W] != in_item[v*ID_W+:ID_W]);
        end
      end
    end
  end

  // ITEM ORDER
  // The harness keeps its own next item and the item of the last run out.
  reg  [ID_W-1:0] next_q;
  reg  [ID_W-1:0] last_out_q;
  reg             taken;
  reg             taken_end;

  wire [CRUN_W-1:0] run_first = run[0+:CRUN_W];
  wire [CRUN_W-1:0] run_second = run[CRUN_W+:CRUN_W];
  wire [ID_W-1:0] first_item = run_first[ITEM_LSB+:ID_W];
  wire [ID_W-1:0] second_item = run_second[ITEM_LSB+:ID_W];
  wire second_used = (run_second[LEN_LSB+:28] != 28'd0);
  wire run_fire = run_valid && run_ready;

  always @(*) begin
    taken     = 1'b0;
    taken_end = 1'b0;
    for (w = 0; w < WALKERS; w = w + 1) begin
      if (in_ready[w]) begin
        taken     = 1'b1;
        taken_end = in_runs[w*ENTRY_W+ENTRY_W-1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      next_q     <= {ID_W{1'b0}};
      last_out_q <= {ID_W{1'b0}};
    end else begin
      if (taken && taken_end) begin
        next_q <= next_q + 1'b1;
      end
      if (run_fire) begin
        last_out_q <= second_used ? second_item : first_item;
      end
    end
  end

  // The item count does not wrap within the proof.
  always @(*) begin
    assume (next_q != {ID_W{1'b1}});
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (live_q) begin
      assert ((in_ready & ~in_valid) == {WALKERS{1'b0}});
      assert ((in_ready & (in_ready - 1'b1)) == {WALKERS{1'b0}});
      for (w = 0; w < WALKERS; w = w + 1) begin
        if (in_ready[w]) begin
          assert (in_item[w*ID_W+:ID_W] == next_q);
        end
      end
      if (run_fire) begin
        assert (first_item >= last_out_q);
        assert (first_item <= next_q);
        if (second_used) begin
          assert (second_item >= first_item);
          assert (second_item <= next_q);
        end
      end
    end
  end

endmodule
