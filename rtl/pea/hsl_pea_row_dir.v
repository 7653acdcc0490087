// Score directory of a PE row and the lookup of the source entries of each new score.
module hsl_pea_row_dir (
    clk,
    rst_n,
    item_take,
    item_edit,
    penalty_x,
    penalty_o1,
    penalty_e1,
    penalty_o2,
    penalty_e2,
    score,
    look,
    look_done,
    wr_en,
    wr_data,
    gap2_on,
    entries,
    cached,
    deltas
);

  `include "hsl_defs.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_pea_row.vh"

  localparam integer SOURCES = HSL_ROW_SOURCES;
  localparam integer SCORE_W = HSL_ROW_SCORE_W;
  localparam integer DELTA_W = HSL_ROW_DELTA_W;
  localparam integer ENTRY_W = HSL_ROW_DIR_W;
  localparam integer DEPTH = HSL_SPAD_REGION_WORDS;
  localparam integer PTR_W = HSL_SPAD_WORD_ADDR_W + 1;
  localparam integer SEL_W = HSL_ROW_SRC_SEL_W;

  input wire clk;
  input wire rst_n;

  // ITEM
  input wire item_take;
  input wire item_edit;
  input wire [HSL_PEN_W-1:0] penalty_x;
  input wire [HSL_PEN_W-1:0] penalty_o1;
  input wire [HSL_PEN_W-1:0] penalty_e1;
  input wire [HSL_PEN_W-1:0] penalty_o2;
  input wire [HSL_PEN_W-1:0] penalty_e2;

  // LOOKUP
  input wire [SCORE_W-1:0] score;
  input wire look;  // held for the whole lookup, low resets it
  output wire look_done;
  input wire wr_en;  // entry of the new score, once its words are allocated
  input wire [ENTRY_W-1:0] wr_data;

  // SOURCES OF THE SCORE
  output reg gap2_on;
  output wire [ENTRY_W*SOURCES-1:0] entries;
  output reg [SOURCES-1:0] cached;
  output wire [DELTA_W*SOURCES-1:0] deltas;

  // SOURCE STATE
  // Each source keeps a pointer that only moves forward, so finding the
  // entry of score s - delta costs at most one step per score.
  reg     [  PTR_W-1:0] wr_ptr_q;
  reg     [  PTR_W-1:0] ptr_q          [0:SOURCES-1];
  reg     [ENTRY_W-1:0] entry_q        [0:SOURCES-1];
  reg     [DELTA_W-1:0] delta_q        [0:SOURCES-1];
  reg     [  SEL_W-1:0] look_src_q;
  reg                   wait_q;
  integer               i;

  wire    [DELTA_W-1:0] item_delta     [0:SOURCES-1];
  wire    [SOURCES-1:0] source_enabled;

  assign item_delta[HSL_ROW_SRC_MIS]   = {1'b0, penalty_x};
  assign item_delta[HSL_ROW_SRC_OPEN1] = {1'b0, penalty_o1} + {1'b0, penalty_e1};
  assign item_delta[HSL_ROW_SRC_OPEN2] = {1'b0, penalty_o2} + {1'b0, penalty_e2};
  assign item_delta[HSL_ROW_SRC_GAP1]  = {1'b0, penalty_e1};
  assign item_delta[HSL_ROW_SRC_GAP2]  = {1'b0, penalty_e2};

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      localparam integer SECOND_PAIR = ((source == HSL_ROW_SRC_OPEN2) || (source == HSL_ROW_SRC_GAP2)) ? 1 : 0;

      assign source_enabled[source] = (SECOND_PAIR != 0) ? gap2_on : 1'b1;
      assign entries[source*ENTRY_W+:ENTRY_W] = entry_q[source];
      assign deltas[source*DELTA_W+:DELTA_W] = delta_q[source];
    end
  endgenerate

  // SOURCE UNDER LOOKUP
  reg         [DELTA_W-1:0] look_delta;
  reg         [SCORE_W-1:0] look_score;
  reg                       look_cached;
  reg         [  PTR_W-1:0] look_ptr;
  reg                       look_enabled;
  wire signed [SCORE_W+1:0] look_target;
  wire                      look_in_range;
  wire                      rd_en;
  wire        [ENTRY_W-1:0] rd_data;

  always @(*) begin
    look_delta   = {DELTA_W{1'b0}};
    look_score   = {SCORE_W{1'b0}};
    look_cached  = 1'b0;
    look_ptr     = {PTR_W{1'b0}};
    look_enabled = 1'b0;
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (look_src_q == i[SEL_W-1:0]) begin
        look_delta   = delta_q[i];
        look_score   = entry_q[i][HSL_ROW_DIR_SCORE_LSB+:SCORE_W];
        look_cached  = cached[i];
        look_ptr     = ptr_q[i];
        look_enabled = source_enabled[i];
      end
    end
  end

  assign look_done = (look_src_q == HSL_ROW_LOOK_DONE) && !wait_q;
  assign look_target = $signed(
      {2'b00, score}
  ) - $signed(
      {{(SCORE_W + 2 - DELTA_W) {1'b0}}, look_delta}
  );
  assign look_in_range = look_enabled && (look_target >= 0) && (score != {SCORE_W{1'b0}});
  assign rd_en = look && !wait_q && (look_src_q != HSL_ROW_LOOK_DONE) && look_in_range &&
      !look_cached && (look_ptr != wr_ptr_q);

  hsl_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_dir (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(look_ptr[PTR_W-2:0]),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_ptr_q[PTR_W-2:0]),
      .wr_data(wr_data)
  );

  // LOOKUP STEPS
  // A source out of range or without an older entry is passed over. A cached
  // entry below the target moves the pointer on, and a read fills the cache.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= {PTR_W{1'b0}};
      look_src_q <= {SEL_W{1'b0}};
      wait_q     <= 1'b0;
      cached     <= {SOURCES{1'b0}};
      gap2_on    <= 1'b0;
      for (i = 0; i < SOURCES; i = i + 1) begin
        ptr_q[i]   <= {PTR_W{1'b0}};
        delta_q[i] <= {{(DELTA_W - 1) {1'b0}}, 1'b1};
      end
    end else begin
      if (wr_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      if (item_take) begin
        look_src_q <= {SEL_W{1'b0}};
        wait_q     <= 1'b0;
        cached     <= {SOURCES{1'b0}};
        gap2_on    <= !item_edit;
        for (i = 0; i < SOURCES; i = i + 1) begin
          ptr_q[i]   <= wr_ptr_q;
          delta_q[i] <= item_edit ? {{(DELTA_W - 1) {1'b0}}, 1'b1} : item_delta[i];
        end
      end else if (!look) begin
        look_src_q <= {SEL_W{1'b0}};
        wait_q     <= 1'b0;
      end else if (wait_q) begin
        cached[look_src_q] <= 1'b1;
        wait_q             <= 1'b0;
      end else if (look_src_q != HSL_ROW_LOOK_DONE) begin
        if (!look_in_range) begin
          look_src_q <= look_src_q + 1'b1;
        end else if (!look_cached) begin
          if (look_ptr != wr_ptr_q) begin
            wait_q <= 1'b1;
          end else begin
            look_src_q <= look_src_q + 1'b1;
          end
        end else if ({2'b00, look_score} < look_target) begin
          ptr_q[look_src_q]  <= look_ptr + 1'b1;
          cached[look_src_q] <= 1'b0;
        end else begin
          look_src_q <= look_src_q + 1'b1;
        end
      end
    end
  end

  // Entries are data and follow the cache bits.
  always @(posedge clk) begin
    if (look && wait_q) begin
      entry_q[look_src_q] <= rd_data;
    end
  end

endmodule
