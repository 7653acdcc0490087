// Settlement counts per vertex with a per-word search epoch, so searches never clear it.
module hsl_gpf_dist #(
    parameter integer VERTICES = 65536
) (
    clk,
    rst_n,
    start_valid,
    start_ready,
    check_valid,
    check_ready,
    check_vertex,
    check_limit,
    check_done,
    check_settled
);

  `include "hsl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start_valid;
  output wire start_ready;
  input wire check_valid;
  output wire check_ready;
  input wire [HSL_VERTEX_W-1:0] check_vertex;
  input wire [HSL_K_W-1:0] check_limit;
  output wire check_done;
  output wire check_settled;

  // WORD LAYOUT
  // One word holds the counts of 64 vertices and the epoch that wrote it. A
  // word with another epoch reads as all zero counts.
  localparam integer SLOTS = 64;
  localparam integer SLOT_SHIFT = 6;
  localparam integer CNT_W = 3;
  localparam integer EPOCH_W = 16;
  localparam integer COUNTS_W = SLOTS * CNT_W;
  localparam integer USED_W = COUNTS_W + EPOCH_W;
  localparam integer WORD_W = 256;  // padded so the table maps to 256x256 macros, not 52 narrow ones
  localparam integer PAD_W = WORD_W - USED_W;
  localparam integer WORDS = VERTICES / SLOTS;
  localparam integer ADDR_W = $clog2(WORDS);
  localparam [ADDR_W-1:0] LAST_WORD = {ADDR_W{1'b1}};

  // STATES
  localparam [2:0] ST_SWEEP = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_EVAL = 3'd3;
  localparam [2:0] ST_UPDATE = 3'd4;

  reg  [           2:0] state_q;
  reg  [   EPOCH_W-1:0] epoch_q;
  reg  [    ADDR_W-1:0] sweep_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [          15:0] vertex_q;  // upper bits unused in a table of fewer vertices
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [           2:0] limit_q;
  reg                   settled_q;
  reg                   current_q;
  reg  [     CNT_W-1:0] old_count_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [    WORD_W-1:0] ram_rdata;  // padding unused
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    WORD_W-1:0] ram_wdata;
  wire [    ADDR_W-1:0] ram_addr;
  wire                  ram_en;
  wire                  ram_we;

  // COUNT UPDATE
  // The check takes two cycles after the read: the slot's count is looked
  // up first and the word is rebuilt from the held read data next, which
  // keeps the macro output off the compare and the increment.
  wire                  word_current;
  wire [     CNT_W-1:0] old_count;
  wire [  COUNTS_W-1:0] new_counts;
  wire [SLOT_SHIFT-1:0] slot;

  assign slot         = vertex_q[SLOT_SHIFT-1:0];
  assign word_current = (ram_rdata[USED_W-1:COUNTS_W] == epoch_q);
  assign old_count    = word_current ? ram_rdata[slot*CNT_W+:CNT_W] : {CNT_W{1'b0}};

  genvar index;
  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_slot
      assign new_counts[index*CNT_W+:CNT_W] = (index == slot) ?
          old_count_q + {{(CNT_W - 1) {1'b0}}, 1'b1} :
          (current_q ? ram_rdata[index*CNT_W+:CNT_W] : {CNT_W{1'b0}});
    end
  endgenerate

  // MEMORY
  // A check reads the table in the cycle it is taken.
  wire start_accept;
  wire check_accept;

  assign ram_en = (state_q == ST_SWEEP) || check_accept || ((state_q == ST_UPDATE) && settled_q);
  assign ram_we = (state_q == ST_SWEEP) || (state_q == ST_UPDATE);
  assign ram_addr = (state_q == ST_SWEEP) ? sweep_addr_q :
      check_accept ? check_vertex[SLOT_SHIFT+ADDR_W-1:SLOT_SHIFT] :
      vertex_q[SLOT_SHIFT+ADDR_W-1:SLOT_SHIFT];
  assign ram_wdata = (state_q == ST_SWEEP) ? {{PAD_W{1'b0}}, epoch_q, {COUNTS_W{1'b0}}} :
      {{PAD_W{1'b0}}, epoch_q, new_counts};

  hsl_ram_1p #(
      .WIDTH (WORD_W),
      .DEPTH (WORDS),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // CONTROL
  // The table is swept after reset and whenever the epoch wraps, because
  // words left from 65,536 searches ago would otherwise match again.
  assign start_accept = start_valid && (state_q == ST_IDLE);
  assign check_accept = check_valid && (state_q == ST_IDLE) && !start_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_SWEEP;
      epoch_q      <= {EPOCH_W{1'b0}};
      sweep_addr_q <= {ADDR_W{1'b0}};
      vertex_q     <= 16'd0;
      limit_q      <= 3'd0;
      settled_q    <= 1'b0;
      current_q    <= 1'b0;
      old_count_q  <= {CNT_W{1'b0}};
    end else begin
      case (state_q)
        ST_SWEEP: begin
          sweep_addr_q <= sweep_addr_q + {{(ADDR_W - 1) {1'b0}}, 1'b1};
          if (sweep_addr_q == LAST_WORD) begin
            state_q <= ST_IDLE;
          end
        end
        ST_IDLE: begin
          if (start_accept) begin
            epoch_q <= epoch_q + {{(EPOCH_W - 1) {1'b0}}, 1'b1};
            if (epoch_q == {EPOCH_W{1'b1}}) begin
              state_q <= ST_SWEEP;
            end
          end else if (check_accept) begin
            vertex_q <= check_vertex;
            limit_q  <= check_limit;
            state_q  <= ST_EVAL;
          end
        end
        ST_EVAL: begin
          current_q   <= word_current;
          old_count_q <= old_count;
          settled_q   <= (old_count < limit_q);
          state_q     <= ST_UPDATE;
        end
        ST_UPDATE: begin
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign start_ready   = (state_q == ST_IDLE);
  assign check_ready   = (state_q == ST_IDLE) && !start_valid;
  assign check_done    = (state_q == ST_UPDATE);
  assign check_settled = settled_q;

endmodule
