// Edit-distance results folded into a pair table, with one pair word write per pair.
module hsl_flt_edit_fold #(
    parameter integer ENTRIES = 16
) (
    clk,
    rst_n,
    start,
    region_top,
    alloc_valid,
    alloc_pair,
    alloc_paths,
    alloc_first,
    table_room,
    busy,
    results,
    pea_flt_ed_valid,
    flt_pea_ed_ready,
    pea_flt_ed,
    record_req,
    record_addr,
    record_gnt,
    record_rvalid,
    pair_req,
    pair_we,
    pair_addr,
    pair_wdata,
    pair_gnt,
    pair_rvalid,
    glb_rdata
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [HSL_GLB_ADDR_W-1:0] region_top;

  // ALLOCATION
  input wire alloc_valid;
  input wire [HSL_PAIR_CNT_W-1:0] alloc_pair;
  input wire [HSL_PAIR_PATHS_W-1:0] alloc_paths;
  input wire [HSL_GLB_ADDR_W-1:0] alloc_first;
  output wire table_room;
  output wire busy;
  output wire [HSL_ITEM_ID_W-1:0] results;

  // RESULTS
  input wire pea_flt_ed_valid;
  output wire flt_pea_ed_ready;
  input wire [HSL_EDR_W-1:0] pea_flt_ed;

  // BUFFER CLIENTS (record reads, pair word update)
  output wire record_req;
  output wire [HSL_GLB_ADDR_W-1:0] record_addr;
  input wire record_gnt;
  input wire record_rvalid;
  output wire pair_req;
  output wire pair_we;
  output wire [HSL_GLB_ADDR_W-1:0] pair_addr;
  output wire [HSL_DATA_W-1:0] pair_wdata;
  input wire pair_gnt;
  input wire pair_rvalid;
  input wire [HSL_DATA_W-1:0] glb_rdata;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam integer PW = HSL_PAIR_PATHS_W;
  localparam integer IW = $clog2(ENTRIES);
  localparam integer OFFSET_W = 12;
  localparam integer EDIT_W = 16;
  localparam integer RANK_W = 5;
  localparam integer ID_W = HSL_ITEM_ID_W;

  // PAIR TABLE
  reg     [   ENTRIES-1:0] used_q;
  reg     [   ENTRIES-1:0] writing_q;
  reg     [      ID_W-1:0] entry_pair_q    [0:ENTRIES-1];
  reg     [        PW-1:0] entry_paths_q   [0:ENTRIES-1];
  reg     [        PW-1:0] entry_count_q   [0:ENTRIES-1];
  reg     [        GA-1:0] entry_first_q   [0:ENTRIES-1];
  reg     [   ENTRIES-1:0] best_valid_q;
  reg     [   ENTRIES-1:0] best_overflow_q;
  reg     [    EDIT_W-1:0] best_edit_q     [0:ENTRIES-1];
  reg     [HSL_DIST_W-1:0] best_dist_q     [0:ENTRIES-1];
  reg     [    RANK_W-1:0] best_rank_q     [0:ENTRIES-1];
  reg     [        GA-1:0] best_addr_q     [0:ENTRIES-1];

  wire    [   ENTRIES-1:0] complete;
  reg     [        IW-1:0] free_index;
  reg     [        IW-1:0] complete_index;
  reg     [        IW-1:0] match_index;
  wire    [      ID_W-1:0] head_id;
  integer                  e;

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_complete
      assign complete[g] = used_q[g] && !writing_q[g] && (entry_count_q[g] == entry_paths_q[g]);
    end
  endgenerate

  // The pickers scan flops of the table, never a RAM.
  always @(*) begin
    free_index     = {IW{1'b0}};
    complete_index = {IW{1'b0}};
    match_index    = {IW{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!used_q[e]) begin
        free_index = e[IW-1:0];
      end
      if (complete[e]) begin
        complete_index = e[IW-1:0];
      end
      if (used_q[e] && (entry_pair_q[e] == head_id)) begin
        match_index = e[IW-1:0];
      end
    end
  end

  assign table_room = (used_q != {ENTRIES{1'b1}});

  // RESULT QUEUE
  wire                 head_valid;
  wire [HSL_EDR_W-1:0] head;
  wire                 head_take;
  /* verilator lint_off PINCONNECTEMPTY */
  hsl_fifo #(
      .WIDTH(HSL_EDR_W),
      .DEPTH(2)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pea_flt_ed_valid),
      .in_ready (flt_pea_ed_ready),
      .in_data  (pea_flt_ed),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_id = head[HSL_EDR_ID_LSB+:ID_W];

  // LOOKUP
  // A result's entry is found by its pair index, and its path record lies
  // at the pair field's offset from the pair's first record.
  localparam integer INFO_W = IW + GA + RANK_W + EDIT_W + 1;

  reg                 look_valid_q;
  reg  [  INFO_W-1:0] look_info_q;
  wire                flight_room;
  wire                flight_push;
  wire [  INFO_W-1:0] head_info;
  wire [OFFSET_W-1:0] head_offset;
  wire [      GA-1:0] head_addr;

  assign head_offset = head[HSL_EDR_PAIR_LSB+:OFFSET_W];
  assign head_addr = entry_first_q[match_index] + {{(GA - OFFSET_W) {1'b0}}, head_offset};
  assign head_info = {
    match_index,
    head_addr,
    head[HSL_EDR_RANK_LSB+:RANK_W],
    head[HSL_EDR_DIST_LSB+:EDIT_W],
    head[HSL_EDR_OVERFLOW_BIT]
  };
  assign flight_push = look_valid_q && record_gnt;
  assign head_take = head_valid && (!look_valid_q || flight_push);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else if (head_take) begin
      look_valid_q <= 1'b1;
    end else if (flight_push) begin
      look_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (head_take) begin
      look_info_q <= head_info;
    end
  end

  // RECORD READ
  // A request waits for room in the flight queue before it is raised, and
  // only a grant fills that queue, so the request is held to its grant.
  wire              flight_valid;
  wire [INFO_W-1:0] flight_info;
  wire [       1:0] flight_count;

  hsl_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(2)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flight_push),
      .in_ready (flight_room),
      .in_data  (look_info_q),
      .out_valid(flight_valid),
      .out_ready(record_rvalid),
      .out_data (flight_info),
      .count    (flight_count)
  );

  assign record_req  = look_valid_q && flight_room;
  assign record_addr = look_info_q[RANK_W+EDIT_W+1+:GA];

  // FOLD
  reg                   fold_valid_q;
  reg  [    INFO_W-1:0] fold_info_q;
  reg  [HSL_DIST_W-1:0] fold_dist_q;
  reg  [      ID_W-1:0] results_q;
  wire [        IW-1:0] fold_entry;
  wire [        GA-1:0] fold_addr;
  wire [    RANK_W-1:0] fold_rank;
  wire [    EDIT_W-1:0] fold_edit;
  wire                  fold_overflow;
  reg                   better;

  assign fold_entry = fold_info_q[GA+RANK_W+EDIT_W+1+:IW];
  assign fold_addr = fold_info_q[RANK_W+EDIT_W+1+:GA];
  assign fold_rank = fold_info_q[EDIT_W+1+:RANK_W];
  assign fold_edit = fold_info_q[1+:EDIT_W];
  assign fold_overflow = fold_info_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_q <= 1'b0;
    end else begin
      fold_valid_q <= record_rvalid && flight_valid;
    end
  end

  always @(posedge clk) begin
    if (record_rvalid) begin
      fold_info_q <= flight_info;
      fold_dist_q <= glb_rdata[HSL_PREC_DIST_LSB+:HSL_DIST_W];
    end
  end

  // Bridge order: no overflow, smaller edit distance, shorter path, lower rank.
  always @(*) begin
    if (!best_valid_q[fold_entry]) begin
      better = 1'b1;
    end else if (fold_overflow != best_overflow_q[fold_entry]) begin
      better = !fold_overflow;
    end else if (!fold_overflow && (fold_edit != best_edit_q[fold_entry])) begin
      better = fold_edit < best_edit_q[fold_entry];
    end else if (fold_dist_q != best_dist_q[fold_entry]) begin
      better = fold_dist_q < best_dist_q[fold_entry];
    end else begin
      better = fold_rank < best_rank_q[fold_entry];
    end
  end

  // PAIR WRITER
  localparam [1:0] PW_IDLE = 2'd0;
  localparam [1:0] PW_READ = 2'd1;
  localparam [1:0] PW_MERGE = 2'd2;
  localparam [1:0] PW_WRITE = 2'd3;

  reg  [           1:0] pw_state_q;
  reg  [        IW-1:0] pw_entry_q;
  reg  [HSL_DATA_W-1:0] pw_word_q;
  wire                  pw_free;

  assign pw_free = (pw_state_q == PW_WRITE) && pair_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_state_q <= PW_IDLE;
      pw_entry_q <= {IW{1'b0}};
    end else begin
      case (pw_state_q)
        PW_IDLE: begin
          if (complete != {ENTRIES{1'b0}}) begin
            pw_entry_q <= complete_index;
            pw_state_q <= PW_READ;
          end
        end
        PW_READ: begin
          if (pair_gnt) begin
            pw_state_q <= PW_MERGE;
          end
        end
        PW_MERGE: begin
          if (pair_rvalid) begin
            pw_state_q <= PW_WRITE;
          end
        end
        default: begin
          if (pair_gnt) begin
            pw_state_q <= PW_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((pw_state_q == PW_MERGE) && pair_rvalid) begin
      pw_word_q <= glb_rdata;
      pw_word_q[HSL_FLT_PW_BEST_VALID_BIT] <= best_valid_q[pw_entry_q];
      pw_word_q[HSL_FLT_PW_BEST_OVERFLOW_BIT] <= best_overflow_q[pw_entry_q];
      pw_word_q[HSL_FLT_PW_BEST_EDIT_LSB+:EDIT_W] <= best_edit_q[pw_entry_q];
      pw_word_q[HSL_FLT_PW_BEST_DIST_LSB+:HSL_DIST_W] <= best_dist_q[pw_entry_q];
      pw_word_q[HSL_FLT_PW_BEST_RANK_LSB+:RANK_W] <= best_rank_q[pw_entry_q];
      pw_word_q[HSL_FLT_PW_BEST_ADDR_LSB+:GA] <= best_addr_q[pw_entry_q];
    end
  end

  assign pair_req = (pw_state_q == PW_READ) || (pw_state_q == PW_WRITE);
  assign pair_we = (pw_state_q == PW_WRITE);
  assign pair_addr = region_top - 16'd1 - entry_pair_q[pw_entry_q];
  assign pair_wdata = pw_word_q;

  // TABLE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q          <= {ENTRIES{1'b0}};
      writing_q       <= {ENTRIES{1'b0}};
      best_valid_q    <= {ENTRIES{1'b0}};
      best_overflow_q <= {ENTRIES{1'b0}};
      results_q       <= {ID_W{1'b0}};
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_count_q[e] <= {PW{1'b0}};
      end
    end else begin
      if (start) begin
        results_q <= {ID_W{1'b0}};
      end

      if (alloc_valid) begin
        used_q[free_index]        <= 1'b1;
        best_valid_q[free_index]  <= 1'b0;
        entry_count_q[free_index] <= {PW{1'b0}};
      end

      if (fold_valid_q) begin
        results_q <= results_q + 1'b1;
        entry_count_q[fold_entry] <= entry_count_q[fold_entry] + 1'b1;
        if (better) begin
          best_valid_q[fold_entry]    <= 1'b1;
          best_overflow_q[fold_entry] <= fold_overflow;
        end
      end

      if ((pw_state_q == PW_IDLE) && (complete != {ENTRIES{1'b0}})) begin
        writing_q[complete_index] <= 1'b1;
      end
      if (pw_free) begin
        used_q[pw_entry_q]    <= 1'b0;
        writing_q[pw_entry_q] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      entry_pair_q[free_index]  <= alloc_pair;
      entry_paths_q[free_index] <= alloc_paths;
      entry_first_q[free_index] <= alloc_first;
    end
    if (fold_valid_q && better) begin
      best_edit_q[fold_entry] <= fold_edit;
      best_dist_q[fold_entry] <= fold_dist_q;
      best_rank_q[fold_entry] <= fold_rank;
      best_addr_q[fold_entry] <= fold_addr;
    end
  end

  assign results = results_q;
  assign busy = (used_q != {ENTRIES{1'b0}}) || head_valid || look_valid_q ||
      (flight_count != 2'd0) || fold_valid_q;

endmodule
