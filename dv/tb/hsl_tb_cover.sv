// Cover points of the test plan seen at the record writeback of hsl_flt.

module hsl_tb_record_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input logic [  7:0] status_in,
    input logic [511:0] fields,
    input logic         ir_overflow,
    input logic         flt_seq_tile_valid,
    input logic         seq_flt_tile_ready,
    input logic [ 69:0] flt_seq_tile
);
  localparam int TILE_STATUS_LSB = 18;
  localparam int MAPQ_LSB = 48;
  localparam int SCORE_LSB = 64;
  localparam int SECOND_LSB = 96;

  logic [ 7:0] tile_status;
  logic [ 7:0] mapq;
  logic [31:0] score;
  logic [31:0] second;

  // RECORD STATUS
  covergroup cg_record_status;
    cp_status: coverpoint tile_status {
      bins ok = {0};
      bins capacity = {1};
      bins ir_overflow = {2};
      bins bus_error = {3};
      bins aborted = {4};
      bins truncated = {5};
      bins bad_anchors = {6};
      bins bad_tile = {7};
    }
  endgroup

  // MAPPING QUALITY
  covergroup cg_mapq;
    cp_mapq: coverpoint mapq {bins zero = {0}; bins between = {[1 : 59]}; bins sixty = {60};}
    cp_second_equal: coverpoint (score == second) {bins equal = {1};}
    cp_ir_overflow: coverpoint ir_overflow {bins overflow = {1};}
  endgroup

  cg_record_status record_status = new();
  cg_mapq record_mapq = new();

  always @(posedge clk) begin
    if (rst_n && flt_seq_tile_valid && seq_flt_tile_ready) begin
      tile_status = flt_seq_tile[TILE_STATUS_LSB+:8];
      record_status.sample();
    end
    if (rst_n && start && status_in == 0) begin
      mapq   = fields[MAPQ_LSB+:8];
      score  = fields[SCORE_LSB+:32];
      second = fields[SECOND_LSB+:32];
      record_mapq.sample();
    end
  end
endmodule

bind hsl_flt_wb hsl_tb_record_cover u_hsl_tb_record_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .start             (start),
    .status_in         (status_in),
    .fields            (fields),
    .ir_overflow       (ir_overflow),
    .flt_seq_tile_valid(flt_seq_tile_valid),
    .seq_flt_tile_ready(seq_flt_tile_ready),
    .flt_seq_tile      (flt_seq_tile)
);
