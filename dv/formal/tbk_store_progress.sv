// Proof harness for hsl_tbk: the merger's item, once ended, is merged within a bound, with a full store.
module tbk_store_progress (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] assign_row,  // row that takes the next item, 3 for none
    input wire [2:0] end_pick     // rows that offer their oldest item's end
);

  localparam integer ROWS = 3;
  localparam integer WALKERS = 2;
  localparam integer ID_W = 16;
  localparam integer AEND_W = 78;
  localparam integer ROW_LSB = 16;
  localparam integer ROW_ITEMS = 2;  // items on a row, one computing and one in the second slot
  localparam integer BOUND = 14;

  // RESET ONCE, THEN ALIGN
  reg started_q = 1'b0;
  reg live_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    live_q    <= started_q;
  end

  always @(*) begin
    assume (rst_n == started_q);
  end

  wire          cmd_ready;
  wire          done_valid;
  reg           align_sent_q;
  wire          cmd_valid = live_q && !align_sent_q;
  wire [ 251:0] xcmd = {249'd0, 3'd3};

  always @(posedge clk) begin
    if (!rst_n) begin
      align_sent_q <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      align_sent_q <= 1'b1;
    end
  end

  // ROWS
  // Items go to the rows in ID order. A row holds up to two items, one
  // computing and one in its second slot, and offers the end of the older
  // one when the solver picks, held until taken.
  reg  [       ID_W-1:0] assign_next_q;
  reg  [ROWS*ID_W-1:0] row_first_q;
  reg  [ROWS*ID_W-1:0] row_second_q;
  reg  [       ROWS-1:0] row_has_first_q;
  reg  [       ROWS-1:0] row_has_second_q;
  reg  [       ROWS-1:0] row_offer_q;
  reg  [       ROWS-1:0] end_taken;
  reg  [       ROWS-1:0] row_add;
  wire [       ROWS-1:0] end_ready;
  wire [AEND_W*ROWS-1:0] end_data;
  integer                r;

  genvar g;
  generate
    for (g = 0; g < ROWS; g = g + 1) begin : g_row
      assign end_data[g*AEND_W+:AEND_W] = {
        {(AEND_W - ROW_LSB - 4) {1'b0}}, g[3:0], row_first_q[g*ID_W+:ID_W]
      };
    end
  endgenerate

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      end_taken[r] = row_offer_q[r] && end_ready[r];
      row_add[r] = align_sent_q && (assign_row == r) && !row_has_second_q[r];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assign_next_q    <= {ID_W{1'b0}};
      row_has_first_q  <= {ROWS{1'b0}};
      row_has_second_q <= {ROWS{1'b0}};
      row_offer_q      <= {ROWS{1'b0}};
    end else begin
      if (row_add != {ROWS{1'b0}}) begin
        assign_next_q <= assign_next_q + 1'b1;
      end
      for (r = 0; r < ROWS; r = r + 1) begin
        if (end_taken[r]) begin
          row_first_q[r*ID_W+:ID_W] <= row_add[r] ? assign_next_q : row_second_q[r*ID_W+:ID_W];
          row_has_first_q[r]        <= row_has_second_q[r] || row_add[r];
          row_has_second_q[r]       <= row_has_second_q[r] && row_add[r];
          if (row_has_second_q[r] && row_add[r]) begin
            row_second_q[r*ID_W+:ID_W] <= assign_next_q;
          end
        end else if (row_add[r]) begin
          if (row_has_first_q[r]) begin
            row_second_q[r*ID_W+:ID_W] <= assign_next_q;
            row_has_second_q[r]        <= 1'b1;
          end else begin
            row_first_q[r*ID_W+:ID_W] <= assign_next_q;
            row_has_first_q[r]        <= 1'b1;
          end
        end
        if (end_taken[r]) begin
          row_offer_q[r] <= 1'b0;
        end else if (row_has_first_q[r] && end_pick[r]) begin
          row_offer_q[r] <= 1'b1;
        end
      end
    end
  end

  // TRACEBACK
  wire        run_valid;
  wire [99:0] run;
  wire        pen_valid;
  wire [48:0] pen;

  hsl_tbk #(
      .ROWS   (ROWS),
      .WALKERS(WALKERS)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_job_ctx        ({3 * 528{1'b0}}),
      .seq_xcmd           (xcmd),
      .seq_tbk_cmd_valid  (cmd_valid),
      .tbk_seq_cmd_ready  (cmd_ready),
      .tbk_seq_done_valid (done_valid),
      .seq_tbk_done_ready (1'b1),
      .pea_tbk_end_valid  (row_offer_q),
      .tbk_pea_end_ready  (end_ready),
      .pea_tbk_end        (end_data),
      .pea_tbk_row_busy   ({ROWS{1'b0}}),
      .tbk_spad_req       (),
      .tbk_spad_row       (),
      .tbk_spad_region    (),
      .tbk_spad_addr      (),
      .spad_tbk_rvalid    ({WALKERS{1'b0}}),
      .spad_tbk_rdata     ({WALKERS * 256{1'b0}}),
      .tbk_spad_free_valid(),
      .tbk_spad_free_row  (),
      .tbk_spad_free_words(),
      .tbk_flt_run_valid  (run_valid),
      .flt_tbk_run_ready  (1'b1),
      .tbk_flt_run        (run),
      .tbk_flt_pen_valid  (pen_valid),
      .flt_tbk_pen_ready  (1'b1),
      .tbk_flt_pen        (pen)
  );

  // PROGRESS
  // The merger's item is the count of penalties out, because the filter
  // takes every one. Cycles in which that item's row has offered its end
  // are counted until its penalty leaves.
  reg  [ID_W-1:0] next_id_q;
  reg  [    63:0] ended_q;
  reg  [     5:0] wait_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_id_q <= {ID_W{1'b0}};
      ended_q   <= 64'd0;
      wait_q    <= 6'd0;
    end else begin
      for (r = 0; r < ROWS; r = r + 1) begin
        if (row_offer_q[r]) ended_q[row_first_q[r*ID_W+:6]] <= 1'b1;
      end
      if (pen_valid) begin
        next_id_q <= next_id_q + 1'b1;
        wait_q    <= 6'd0;
      end else if (ended_q[next_id_q[5:0]]) begin
        wait_q <= wait_q + 6'd1;
      end
    end
  end

  // Items stay inside the ended map.
  always @(*) begin
    assume (assign_next_q < 16'd60);
  end

  always @(posedge clk) begin
    if (live_q) begin
      assert (wait_q < BOUND);
    end
  end

endmodule
