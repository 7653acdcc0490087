// Two-port RAM with one read and one write port, as flops or ASAP7 register files.
module hsl_ram_1r1w #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // MACRO TABLE
  localparam integer MACRO_COUNT = 3;

  localparam integer RF_128X64 = 0;
  localparam integer RF_64X64 = 1;
  localparam integer RF_32X46 = 2;
  localparam integer NO_MACRO = MACRO_COUNT;

  function integer macro_words;
    input integer index;
    begin
      case (index)
        RF_128X64: macro_words = 128;
        RF_64X64:  macro_words = 64;
        RF_32X46:  macro_words = 32;
        default:   macro_words = 1;
      endcase
    end
  endfunction

  function integer macro_bits;
    input integer index;
    begin
      case (index)
        RF_128X64: macro_bits = 64;
        RF_64X64:  macro_bits = 64;
        RF_32X46:  macro_bits = 46;
        default:   macro_bits = 1;
      endcase
    end
  endfunction

  `include "hsl_defs.vh"
  `include "hsl_ram.vh"

  localparam integer MACRO = pick_macro(DEPTH, WIDTH);

  generate
    if (MACRO == NO_MACRO) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_q[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem_q[rd_addr];
        end
      end

      assign rd_data = rd_data_q;

    end else begin : g_macro

      // TILING
      localparam integer WORDS = macro_words(MACRO);
      localparam integer BITS = macro_bits(MACRO);
      localparam integer MACRO_ADDR_W = $clog2(WORDS);
      localparam integer ROWS = (DEPTH + WORDS - 1) / WORDS;
      localparam integer COLS = (WIDTH + BITS - 1) / BITS;
      localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PAD_W = COLS * BITS;
      localparam integer FULL_W = MACRO_ADDR_W + ((ROWS > 1) ? ROW_W : 0);

      wire [ PAD_W-1:0] wr_data_pad;
      wire [FULL_W-1:0] rd_addr_full;
      wire [FULL_W-1:0] wr_addr_full;
      wire [ ROW_W-1:0] rd_row;
      wire [ ROW_W-1:0] wr_row;
      wire [ PAD_W-1:0] row_rd_data  [0:ROWS-1];
      reg  [ ROW_W-1:0] rd_row_q;

      if (PAD_W > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign wr_data_pad = wr_data;
      end

      if (ADDR_W >= FULL_W) begin : g_addr_cut
        assign rd_addr_full = rd_addr[FULL_W-1:0];
        assign wr_addr_full = wr_addr[FULL_W-1:0];
      end else begin : g_addr_extend
        assign rd_addr_full = {{(FULL_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_addr_full = {{(FULL_W - ADDR_W) {1'b0}}, wr_addr};
      end

      if (ROWS > 1) begin : g_rows
        assign rd_row = rd_addr_full[FULL_W-1:MACRO_ADDR_W];
        assign wr_row = wr_addr_full[FULL_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign rd_row = {ROW_W{1'b0}};
        assign wr_row = {ROW_W{1'b0}};
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      // Row mux as an AND-OR, so a row count that is not a power of two
      // leaves no read past the end of the array.
      wire [PAD_W-1:0] row_pick[0:ROWS];

      assign row_pick[0] = {PAD_W{1'b0}};

      genvar pick;
      for (pick = 0; pick < ROWS; pick = pick + 1) begin : g_pick
        localparam [ROW_W-1:0] INDEX = pick;
        assign row_pick[pick+1] = row_pick[pick] | ({PAD_W{rd_row_q == INDEX}} & row_rd_data[pick]);
      end

      assign rd_data = row_pick[ROWS][WIDTH-1:0];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_rd_en;
        wire row_wr_en;
        assign row_rd_en = rd_en && (rd_row == row);
        assign row_wr_en = wr_en && (wr_row == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [BITS-1:0] col_wr_data;
          wire [BITS-1:0] col_rd_data;

          assign col_wr_data = wr_data_pad[col*BITS+:BITS];
          assign row_rd_data[row][col*BITS+:BITS] = col_rd_data;

          // The write mask is tied high, because every write is a whole word.
          case (MACRO)
            RF_128X64: begin : g_m
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
                  .rdata_out(col_rd_data),
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
                  .wdata_in (col_wr_data),
                  .wmask_in ({BITS{1'b1}})
              );
            end
            RF_64X64: begin : g_m
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
                  .rdata_out(col_rd_data),
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
                  .wdata_in (col_wr_data),
                  .wmask_in ({BITS{1'b1}})
              );
            end
            RF_32X46: begin : g_m
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
                  .rdata_out(col_rd_data),
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
                  .wdata_in (col_wr_data),
                  .wmask_in ({BITS{1'b1}})
              );
            end
          endcase
        end
      end

    end
  endgenerate

endmodule
