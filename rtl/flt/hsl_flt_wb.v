// Record writeback: body, then the header with the final status, then the tile result.
module hsl_flt_wb (
    clk,
    rst_n,
    start,
    tctx,
    status_in,
    job_tag,
    fields,
    path_count,
    cigar_count,
    ir_overflow,
    area_base,
    idle,
    done,
    flt_dma_wr_req_valid,
    dma_flt_wr_req_ready,
    flt_dma_wr_req,
    dma_flt_wr_done_valid,
    flt_dma_wr_done_ready,
    dma_wr_done,
    flt_seq_tile_valid,
    seq_flt_tile_ready,
    flt_seq_tile,
    glb_req,
    glb_addr,
    glb_wdata,
    glb_gnt
);

  `include "hsl_defs.vh"
  `include "hsl_formats.vh"
  `include "hsl_if.vh"
  `include "hsl_flt_ir.vh"

  input wire clk;
  input wire rst_n;

  // COMMAND
  input wire start;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_TCTX_W-1:0] tctx;  // record address, capacity, slot, index and load error
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HSL_STATUS_W-1:0] status_in;
  input wire [HSL_JD_TAG_W-1:0] job_tag;
  input wire [HSL_RH_W-1:0] fields;  // header with counts, status and flags clear
  input wire [HSL_RH_COUNT_W-1:0] path_count;
  input wire [HSL_RH_COUNT_W-1:0] cigar_count;
  input wire ir_overflow;
  input wire [HSL_GLB_ADDR_W-1:0] area_base;
  output wire idle;
  output wire done;

  // DMA WRITE CLIENT
  output wire flt_dma_wr_req_valid;
  input wire dma_flt_wr_req_ready;
  output wire [HSL_DREQ_W-1:0] flt_dma_wr_req;
  input wire dma_flt_wr_done_valid;
  output wire flt_dma_wr_done_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HSL_DDONE_W-1:0] dma_wr_done;  // responses come back in request order
  /* verilator lint_on UNUSEDSIGNAL */

  // TILE RESULT
  output wire flt_seq_tile_valid;
  input wire seq_flt_tile_ready;
  output wire [HSL_TRES_W-1:0] flt_seq_tile;

  // BUFFER CLIENT
  output wire glb_req;
  output wire [HSL_GLB_ADDR_W-1:0] glb_addr;
  output wire [HSL_DATA_W-1:0] glb_wdata;
  input wire glb_gnt;

  localparam integer GA = HSL_GLB_ADDR_W;
  localparam [3:0] TAG_BODY = 4'd0;
  localparam [3:0] TAG_HEADER = 4'd1;

  // STATES
  localparam [2:0] WB_IDLE = 3'd0;
  localparam [2:0] WB_BODY = 3'd1;
  localparam [2:0] WB_BODY_WAIT = 3'd2;
  localparam [2:0] WB_HEADER_LOW = 3'd3;
  localparam [2:0] WB_HEADER_HIGH = 3'd4;
  localparam [2:0] WB_HEADER = 3'd5;
  localparam [2:0] WB_HEADER_WAIT = 3'd6;
  localparam [2:0] WB_RESULT = 3'd7;

  reg  [               2:0] state_q;
  reg  [    HSL_ADDR_W-1:0] record_addr_q;
  reg  [              23:0] body_words_q;
  reg  [            GA-1:0] area_q;
  // status and job tag are taken from their own registers
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [      HSL_RH_W-1:0] header_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [  HSL_STATUS_W-1:0] status_q;
  reg  [     HSL_ERR_W-1:0] code_q;
  reg  [   HSL_CLASS_W-1:0] class_q;
  reg  [    HSL_SLOT_W-1:0] slot_q;
  reg  [HSL_TILE_IDX_W-1:0] index_q;
  reg                       done_q;

  // SIZES
  wire [              32:0] entries;
  wire [              29:0] full_words;
  wire [              23:0] capacity;
  wire [              23:0] room;
  wire                      truncated;
  wire                      header_only;
  wire [  HSL_STATUS_W-1:0] status_start;

  assign entries = {1'b0, path_count} + {1'b0, cigar_count};
  assign full_words = entries[32:3] + {29'd0, (entries[2:0] != 3'd0)};
  assign capacity = tctx[HSL_TCTX_RESULT_CAP_LSB+:HSL_TD_RESULT_CAP_W];
  assign room = (capacity > 24'd2) ? capacity - 24'd2 : 24'd0;
  assign header_only = (status_in != HSL_REC_OK) || ir_overflow;
  assign truncated = !header_only && (full_words > {6'd0, room});
  assign status_start = (status_in != HSL_REC_OK) ? status_in :
      ir_overflow ? HSL_REC_IR_OVERFLOW : truncated ? HSL_REC_TRUNCATED : HSL_REC_OK;

  // codes of the statuses this unit reports, a load error comes with its own
  reg [  HSL_ERR_W-1:0] code_start;
  reg [HSL_CLASS_W-1:0] class_start;

  always @(*) begin
    case (status_start)
      HSL_REC_CAPACITY: begin
        code_start  = HSL_ERR_CAPACITY;
        class_start = HSL_CLASS_COMPUTE;
      end
      HSL_REC_IR_OVERFLOW: begin
        code_start  = HSL_ERR_IR_OVERFLOW;
        class_start = HSL_CLASS_COMPUTE;
      end
      HSL_REC_BUS_ERROR: begin
        code_start  = tctx[HSL_TCTX_LOAD_CODE_LSB+:HSL_ERR_W];
        class_start = tctx[HSL_TCTX_LOAD_CLASS_LSB+:HSL_CLASS_W];
      end
      HSL_REC_TRUNCATED: begin
        code_start  = HSL_ERR_TRUNCATED;
        class_start = HSL_CLASS_RECORD;
      end
      HSL_REC_BAD_ANCHORS: begin
        code_start  = HSL_ERR_ANCHOR_ORDER;
        class_start = HSL_CLASS_CHECK;
      end
      HSL_REC_BAD_TILE: begin
        code_start  = HSL_ERR_ANCHOR_COUNT;
        class_start = HSL_CLASS_CHECK;
      end
      default: begin
        code_start  = HSL_ERR_NONE;
        class_start = HSL_CLASS_NONE;
      end
    endcase
  end

  // HEADER-ONLY FIELDS
  reg [HSL_RH_W-1:0] bare_fields;

  always @(*) begin
    bare_fields = {HSL_RH_W{1'b0}};
    bare_fields[HSL_RH_READ_ID_LSB+:32] = tctx[HSL_TCTX_READ_ID_LSB+:32];
    bare_fields[HSL_RH_TILE_INDEX_LSB+:HSL_TILE_IDX_W] = tctx[HSL_TCTX_INDEX_LSB+:HSL_TILE_IDX_W];
  end

  // RESPONSES
  wire [1:0] done_resp;
  wire       resp_error;

  assign done_resp  = dma_wr_done[HSL_DDONE_RESP_LSB+:2];
  assign resp_error = done_resp[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= WB_IDLE;
      record_addr_q <= {HSL_ADDR_W{1'b0}};
      body_words_q  <= 24'd0;
      area_q        <= {GA{1'b0}};
      header_q      <= {HSL_RH_W{1'b0}};
      status_q      <= HSL_REC_OK;
      code_q        <= HSL_ERR_NONE;
      class_q       <= HSL_CLASS_NONE;
      slot_q        <= {HSL_SLOT_W{1'b0}};
      index_q       <= {HSL_TILE_IDX_W{1'b0}};
      done_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        WB_IDLE: begin
          if (start) begin
            record_addr_q <= tctx[HSL_TCTX_RESULT_ADDR_LSB+:HSL_ADDR_W];
            body_words_q  <= header_only ? 24'd0 : truncated ? room : full_words[23:0];
            area_q        <= area_base;
            header_q      <= header_only ? bare_fields : fields;
            status_q      <= status_start;
            code_q        <= code_start;
            class_q       <= class_start;
            slot_q        <= tctx[HSL_TCTX_SLOT_LSB+:HSL_SLOT_W];
            index_q       <= tctx[HSL_TCTX_INDEX_LSB+:HSL_TILE_IDX_W];
            if (!header_only && ((truncated ? room : full_words[23:0]) != 24'd0)) begin
              state_q <= WB_BODY;
            end else begin
              state_q <= WB_HEADER_LOW;
            end
          end
        end
        WB_BODY: begin
          if (dma_flt_wr_req_ready) begin
            state_q <= WB_BODY_WAIT;
          end
        end
        WB_BODY_WAIT: begin
          if (dma_flt_wr_done_valid) begin
            if (resp_error) begin
              status_q <= HSL_REC_BUS_ERROR;
              code_q   <= (done_resp == HSL_RESP_DECERR) ? HSL_ERR_WR_DECERR : HSL_ERR_WR_SLVERR;
              class_q  <= HSL_CLASS_RECORD;
            end
            state_q <= WB_HEADER_LOW;
          end
        end
        WB_HEADER_LOW: begin
          if (glb_gnt) begin
            state_q <= WB_HEADER_HIGH;
          end
        end
        WB_HEADER_HIGH: begin
          if (glb_gnt) begin
            state_q <= WB_HEADER;
          end
        end
        WB_HEADER: begin
          if (dma_flt_wr_req_ready) begin
            state_q <= WB_HEADER_WAIT;
          end
        end
        WB_HEADER_WAIT: begin
          if (dma_flt_wr_done_valid) begin
            // A failed header write is seen only in the tile result.
            if (resp_error && (status_q != HSL_REC_BUS_ERROR)) begin
              status_q <= HSL_REC_BUS_ERROR;
              code_q   <= (done_resp == HSL_RESP_DECERR) ? HSL_ERR_WR_DECERR : HSL_ERR_WR_SLVERR;
              class_q  <= HSL_CLASS_RECORD;
            end
            state_q <= WB_RESULT;
          end
        end
        default: begin
          if (seq_flt_tile_ready) begin
            done_q  <= 1'b1;
            state_q <= WB_IDLE;
          end
        end
      endcase
    end
  end

  reg  [        31:0] job_tag_q;

  // HEADER
  wire [HSL_RH_W-1:0] header;
  reg  [         7:0] flags;

  always @(*) begin
    flags = header_q[HSL_RH_FLAGS_LSB+:8];
    flags[HSL_RFLAG_TRUNCATED] = (status_q == HSL_REC_TRUNCATED);
  end

  assign header = {
    header_q[HSL_RH_W-1:HSL_RH_JOB_TAG_LSB+32],
    job_tag_q,
    header_q[HSL_RH_JOB_TAG_LSB-1:HSL_RH_MAPQ_LSB],
    flags,
    status_q,
    header_q[HSL_RH_STATUS_LSB-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_tag_q <= 32'd0;
    end else if (start && (state_q == WB_IDLE)) begin
      job_tag_q <= job_tag;
    end
  end

  assign glb_req = (state_q == WB_HEADER_LOW) || (state_q == WB_HEADER_HIGH);
  assign glb_addr = area_q + {{(GA - 1) {1'b0}}, (state_q == WB_HEADER_HIGH)};
  assign glb_wdata = (state_q == WB_HEADER_HIGH) ? header[HSL_DATA_W+:HSL_DATA_W] :
      header[0+:HSL_DATA_W];

  // DMA REQUEST
  wire [HSL_ADDR_W-1:0] req_addr;
  wire [HSL_DREQ_BYTES_W-1:0] req_bytes;
  wire [GA-1:0] req_glb;
  wire req_body;

  assign req_body = (state_q == WB_BODY);
  assign req_addr = req_body ? record_addr_q + 40'd64 : record_addr_q;
  assign req_bytes = req_body ? {body_words_q[18:0], 5'd0} : 24'd64;
  assign req_glb = req_body ? area_q + 16'd2 : area_q;

  assign flt_dma_wr_req_valid = (state_q == WB_BODY) || (state_q == WB_HEADER);
  assign flt_dma_wr_req = {
    req_glb, req_body ? TAG_BODY : TAG_HEADER, slot_q, HSL_CLASS_RECORD, req_bytes, req_addr
  };
  assign flt_dma_wr_done_ready = (state_q == WB_BODY_WAIT) || (state_q == WB_HEADER_WAIT);

  // TILE RESULT
  wire [31:0] record_bytes;

  assign record_bytes = {3'd0, body_words_q, 5'd0} + 32'd64;
  assign flt_seq_tile_valid = (state_q == WB_RESULT);
  assign flt_seq_tile = {record_bytes, class_q, code_q, status_q, index_q, slot_q};

  assign idle = (state_q == WB_IDLE);
  assign done = done_q;

endmodule
