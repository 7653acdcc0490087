// Submission ring reader and job descriptor check.
module hsl_cmd_fetch #(
    parameter integer GLB_ROW_W = 10
) (
    clk,
    rst_n,
    enable,
    fatal,
    sq_base,
    sq_mask,
    sq_tail,
    slot_free,
    slot_alloc,
    sq_head,
    fetch_busy,
    fatal_event,
    rd_req_valid,
    rd_req_ready,
    rd_req,
    rd_valid,
    rd_ready,
    rd_data,
    rd_resp,
    rd_last,
    land_valid,
    land_desc,
    land_index,
    land_bad,
    land_err_code
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire fatal;
  input wire [HSL_ADDR_W-1:HSL_SQ_ENTRY_SHIFT] sq_base;
  input wire [HSL_RING_IDX_W-1:0] sq_mask;
  input wire [HSL_RING_IDX_W-1:0] sq_tail;
  input wire slot_free;
  input wire [HSL_SLOT_W-1:0] slot_alloc;
  output wire [HSL_RING_IDX_W-1:0] sq_head;
  output wire fetch_busy;
  output wire fatal_event;
  output wire rd_req_valid;
  input wire rd_req_ready;
  output wire [HSL_DREQ_W-1:0] rd_req;
  input wire rd_valid;
  output wire rd_ready;
  input wire [HSL_DATA_W-1:0] rd_data;
  input wire [HSL_AXI_RESP_W-1:0] rd_resp;
  input wire rd_last;
  output wire land_valid;
  output wire [HSL_JD_W-1:0] land_desc;
  output wire [HSL_RING_IDX_W-1:0] land_index;
  output wire land_bad;
  output wire [HSL_ERR_W-1:0] land_err_code;

  localparam integer IDX_W = HSL_RING_IDX_W;
  localparam integer BEAT_W = HSL_DATA_W;
  localparam integer ENTRY_SHIFT = HSL_SQ_ENTRY_SHIFT;
  localparam integer LO_W = 32 - ENTRY_SHIFT + 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam integer ENTRY_BYTE_COUNT = HSL_JD_W / 8;
  localparam [HSL_DREQ_BYTES_W-1:0] ENTRY_BYTES = ENTRY_BYTE_COUNT[HSL_DREQ_BYTES_W-1:0];
  localparam [HSL_DREQ_TAG_W-1:0] FETCH_TAG = 0;
  localparam [HSL_GLB_ADDR_W-1:0] NO_GLB = 0;
  localparam [7:0] K_MAX = HSL_KMAX[7:0];
  localparam [7:0] KGC_MAX = HSL_KGC_MAX[7:0];

  // States
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_ADDR = 3'd1;
  localparam [2:0] F_REQ = 3'd2;
  localparam [2:0] F_DATA = 3'd3;
  localparam [2:0] F_CHECK = 3'd4;
  localparam [2:0] F_LAND = 3'd5;
  localparam [2:0] F_HALT = 3'd6;

  reg  [         2:0] state_q;
  reg  [   IDX_W-1:0] head_q;
  reg  [    LO_W-1:0] addr_lo_q;
  reg  [        39:0] req_addr_q;
  reg                 beat_q;
  reg                 beat_error_q;
  reg  [HSL_JD_W-1:0] desc_q;

  // Check flags, in the order the first failing code is chosen
  reg                 k_bad_q;
  reg                 kgc_bad_q;
  reg                 split_bad_q;
  reg                 zero_bad_q;
  reg                 align_bad_q;
  reg                 size_bad_q;
  reg                 penalty_bad_q;

  wire                start;
  wire                beat_fire;
  wire                beat_error;

  assign start      = enable && !fatal && slot_free && (head_q != sq_tail);
  assign beat_fire  = rd_valid && (state_q == F_DATA);
  assign beat_error = rd_resp != HSL_RESP_OKAY;

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= F_IDLE;
      head_q       <= {IDX_W{1'b0}};
      beat_q       <= 1'b0;
      beat_error_q <= 1'b0;
    end else begin
      case (state_q)
        F_IDLE: begin
          if (start) begin
            state_q <= F_ADDR;
          end
        end
        F_ADDR:  state_q <= F_REQ;
        F_REQ: begin
          if (rd_req_ready) begin
            state_q      <= F_DATA;
            beat_q       <= 1'b0;
            beat_error_q <= 1'b0;
          end
        end
        F_DATA: begin
          if (beat_fire) begin
            beat_q       <= 1'b1;
            beat_error_q <= beat_error_q || beat_error;
            if (rd_last) begin
              state_q <= (beat_error_q || beat_error) ? F_HALT : F_CHECK;
            end
          end
        end
        F_CHECK: state_q <= F_LAND;
        F_LAND: begin
          state_q <= F_IDLE;
          head_q  <= (head_q + IDX_ONE) & sq_mask;
        end
        default: state_q <= F_HALT;
      endcase
    end
  end

  // ENTRY ADDRESS
  // SQ_BASE + 64 * head is added in two cycles, the low 32 bits first.
  always @(posedge clk) begin
    if (state_q == F_IDLE) begin
      addr_lo_q <= {1'b0, sq_base[31:ENTRY_SHIFT]} + {{(LO_W - IDX_W) {1'b0}}, head_q};
    end
    if (state_q == F_ADDR) begin
      req_addr_q <= {
        sq_base[39:32] + {7'd0, addr_lo_q[LO_W-1]}, addr_lo_q[LO_W-2:0], {ENTRY_SHIFT{1'b0}}
      };
    end
  end

  // DESCRIPTOR BEATS
  always @(posedge clk) begin
    if (beat_fire) begin
      if (beat_q) begin
        desc_q[BEAT_W+:BEAT_W] <= rd_data;
      end else begin
        desc_q[0+:BEAT_W] <= rd_data;
      end
    end
  end

  // DESCRIPTOR CHECK
  wire [               7:0] k_value;
  wire [               7:0] kgc_value;
  wire [              15:0] tile_count;
  wire [              31:0] bin_size;
  wire [HSL_BEAT_SHIFT-1:0] bin_addr_low;
  wire [HSL_BEAT_SHIFT-1:0] tile_table_low;
  wire                      split_error;
  wire [              15:0] topo_words;

  assign k_value    = desc_q[HSL_JD_K_LSB+:HSL_JD_K_W];
  assign kgc_value  = desc_q[HSL_JD_KGC_LSB+:HSL_JD_KGC_W];
  assign tile_count = desc_q[HSL_JD_TILE_COUNT_LSB+:HSL_JD_TILE_COUNT_W];
  assign bin_size   = desc_q[HSL_JD_BIN_SIZE_LSB+:HSL_JD_BIN_SIZE_W];
  assign bin_addr_low = desc_q[HSL_JD_BIN_ADDR_LSB+:HSL_BEAT_SHIFT];
  assign tile_table_low = desc_q[HSL_JD_TILE_TABLE_LSB+:HSL_BEAT_SHIFT];

  // Only the split check and the topology half size are used here.
  /* verilator lint_off PINCONNECTEMPTY */
  hsl_glb_map #(
      .GLB_ROW_W(GLB_ROW_W)
  ) u_map (
      .anchor_banks(desc_q[HSL_JD_ANCHOR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .ir_banks    (desc_q[HSL_JD_IR_BANKS_LSB+:HSL_JD_BANKS_W]),
      .seq_banks   (desc_q[HSL_JD_SEQ_BANKS_LSB+:HSL_JD_BANKS_W]),
      .topo_banks  (desc_q[HSL_JD_TOPO_BANKS_LSB+:HSL_JD_BANKS_W]),
      .half        (1'b0),
      .anchor_base (),
      .anchor_words(),
      .ir_base     (),
      .ir_words    (),
      .seq_base    (),
      .seq_words   (),
      .topo_base   (),
      .topo_words  (topo_words),
      .split_error (split_error)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (state_q == F_CHECK) begin
      k_bad_q <= (k_value == 8'd0) || (k_value > K_MAX);
      kgc_bad_q <= (kgc_value == 8'd0) || (kgc_value > KGC_MAX);
      split_bad_q <= split_error;
      zero_bad_q <= (tile_count == 16'd0) || (bin_size == 32'd0);
      align_bad_q <= (bin_addr_low != 0) || (tile_table_low != 0) || (bin_size[HSL_BEAT_SHIFT-1:0] != 0);
      size_bad_q <= bin_size[31:HSL_BEAT_SHIFT] > {11'd0, topo_words};
      penalty_bad_q <= (desc_q[HSL_JD_X_LSB+:HSL_PEN_W] == 0) || (desc_q[HSL_JD_E1_LSB+:HSL_PEN_W] == 0) ||
          (desc_q[HSL_JD_E2_LSB+:HSL_PEN_W] == 0);
    end
  end

  reg [7:0] err_code;

  always @(*) begin
    if (k_bad_q) begin
      err_code = HSL_ERR_K_RANGE;
    end else if (kgc_bad_q) begin
      err_code = HSL_ERR_KGC_RANGE;
    end else if (split_bad_q) begin
      err_code = HSL_ERR_SPLIT_SUM;
    end else if (zero_bad_q) begin
      err_code = HSL_ERR_ZERO_SIZE;
    end else if (penalty_bad_q) begin
      err_code = HSL_ERR_PENALTY;
    end else if (align_bad_q) begin
      err_code = HSL_ERR_ALIGN;
    end else if (size_bad_q) begin
      err_code = HSL_ERR_BIN_SIZE;
    end else begin
      err_code = HSL_ERR_NONE;
    end
  end

  // OUTPUTS
  assign sq_head = head_q;
  assign fetch_busy = (state_q != F_IDLE) && (state_q != F_HALT);
  assign fatal_event = beat_fire && rd_last && (beat_error_q || beat_error);
  assign rd_req_valid = (state_q == F_REQ);
  assign rd_ready = (state_q == F_DATA);
  assign land_valid = (state_q == F_LAND);
  assign land_desc = desc_q;
  assign land_index = head_q;
  assign land_bad = (err_code != HSL_ERR_NONE);
  assign land_err_code = err_code;

  assign rd_req[HSL_DREQ_ADDR_LSB+:HSL_ADDR_W] = req_addr_q;
  assign rd_req[HSL_DREQ_BYTES_LSB+:HSL_DREQ_BYTES_W] = ENTRY_BYTES;
  assign rd_req[HSL_DREQ_CLASS_LSB+:HSL_CLASS_W] = HSL_CLASS_JOB_DESC;
  assign rd_req[HSL_DREQ_SLOT_LSB+:HSL_SLOT_W] = slot_alloc;
  assign rd_req[HSL_DREQ_TAG_LSB+:HSL_DREQ_TAG_W] = FETCH_TAG;
  assign rd_req[HSL_DREQ_GLB_LSB+:HSL_GLB_ADDR_W] = NO_GLB;

endmodule
