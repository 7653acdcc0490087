// Single-port RAM with one cycle of read latency, as flops or ASAP7 macros.
module hsl_ram_1p #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // MACRO TABLE
  localparam integer MACRO_COUNT = 15;

  localparam integer M7_256X256 = 0;
  localparam integer M7_64X256 = 1;
  localparam integer M7_2048X39 = 2;
  localparam integer M7_128X64 = 3;
  localparam integer M7_256X32 = 4;
  localparam integer M7_256X34 = 5;
  localparam integer M7_64X21 = 6;
  localparam integer M7_64X25 = 7;
  localparam integer M7_64X28 = 8;
  localparam integer M_256X128 = 9;
  localparam integer M_256X64 = 10;
  localparam integer M_512X8 = 11;
  localparam integer M_32X46 = 12;
  localparam integer M_64X20 = 13;
  localparam integer M_64X22 = 14;
  localparam integer NO_MACRO = MACRO_COUNT;

  function integer macro_words;
    input integer index;
    begin
      case (index)
        M7_256X256: macro_words = 256;
        M7_64X256:  macro_words = 64;
        M7_2048X39: macro_words = 2048;
        M7_128X64:  macro_words = 128;
        M7_256X32:  macro_words = 256;
        M7_256X34:  macro_words = 256;
        M7_64X21:   macro_words = 64;
        M7_64X25:   macro_words = 64;
        M7_64X28:   macro_words = 64;
        M_256X128:  macro_words = 256;
        M_256X64:   macro_words = 256;
        M_512X8:    macro_words = 512;
        M_32X46:    macro_words = 32;
        M_64X20:    macro_words = 64;
        M_64X22:    macro_words = 64;
        default:    macro_words = 1;
      endcase
    end
  endfunction

  function integer macro_bits;
    input integer index;
    begin
      case (index)
        M7_256X256: macro_bits = 256;
        M7_64X256:  macro_bits = 256;
        M7_2048X39: macro_bits = 39;
        M7_128X64:  macro_bits = 64;
        M7_256X32:  macro_bits = 32;
        M7_256X34:  macro_bits = 34;
        M7_64X21:   macro_bits = 21;
        M7_64X25:   macro_bits = 25;
        M7_64X28:   macro_bits = 28;
        M_256X128:  macro_bits = 128;
        M_256X64:   macro_bits = 64;
        M_512X8:    macro_bits = 8;
        M_32X46:    macro_bits = 46;
        M_64X20:    macro_bits = 20;
        M_64X22:    macro_bits = 22;
        default:    macro_bits = 1;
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
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem_q[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          rdata_q <= mem_q[addr];
        end
      end

      assign rdata = rdata_q;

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

      wire [       PAD_W-1:0] wdata_pad;
      wire [      FULL_W-1:0] addr_full;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] row_sel;
      wire [       PAD_W-1:0] row_rdata  [0:ROWS-1];
      reg  [       ROW_W-1:0] row_sel_q;

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      if (ADDR_W >= FULL_W) begin : g_addr_cut
        assign addr_full = addr[FULL_W-1:0];
      end else begin : g_addr_extend
        assign addr_full = {{(FULL_W - ADDR_W) {1'b0}}, addr};
      end

      assign macro_addr = addr_full[MACRO_ADDR_W-1:0];

      if (ROWS > 1) begin : g_rows
        assign row_sel = addr_full[FULL_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign row_sel = {ROW_W{1'b0}};
      end

      // Only the row select is held, because the macro keeps its own read data.
      always @(posedge clk) begin
        if (en && !we) begin
          row_sel_q <= row_sel;
        end
      end

      // Row mux as an AND-OR, so a row count that is not a power of two
      // leaves no read past the end of the array.
      wire [PAD_W-1:0] row_pick[0:ROWS];

      assign row_pick[0] = {PAD_W{1'b0}};

      genvar pick;
      for (pick = 0; pick < ROWS; pick = pick + 1) begin : g_pick
        localparam [ROW_W-1:0] INDEX = pick;
        assign row_pick[pick+1] = row_pick[pick] | ({PAD_W{row_sel_q == INDEX}} & row_rdata[pick]);
      end

      assign rdata = row_pick[ROWS][WIDTH-1:0];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ce;
        assign row_ce = en && (row_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [BITS-1:0] col_wdata;
          wire [BITS-1:0] col_rdata;

          assign col_wdata = wdata_pad[col*BITS+:BITS];
          assign row_rdata[row][col*BITS+:BITS] = col_rdata;

          case (MACRO)
            M7_256X256: begin : g_m
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_64X256: begin : g_m
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_2048X39: begin : g_m
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_128X64: begin : g_m
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_256X32: begin : g_m
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_256X34: begin : g_m
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_64X21: begin : g_m
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_64X25: begin : g_m
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M7_64X28: begin : g_m
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M_256X128: begin : g_m
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M_256X64: begin : g_m
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M_512X8: begin : g_m
              fakeram_512x8 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M_32X46: begin : g_m
              fakeram_32x46 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M_64X20: begin : g_m
              fakeram_64x20 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
            M_64X22: begin : g_m
              fakeram_64x22 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (col_wdata),
                  .rd_out (col_rdata)
              );
            end
          endcase
        end
      end

    end
  endgenerate

endmodule
