// Candidate pick of one traceback step from the source values read back.
module hsl_tbk_pick (
    rd_ok,
    rd_value,
    cell_value,
    front,
    part,
    gap_is_delete,
    max_first,
    max_third,
    max_front,
    max_all,
    last_wins,
    cand_pick,
    gap_target,
    gap_ext,
    gap_open
);

  `include "hsl_defs.vh"

  localparam integer OFF_W = HSL_OFFSET_W;
  localparam integer READS = HSL_TBK_READS;

  // SOURCES OF THE CURRENT CELL
  input wire [READS-1:0] rd_ok;
  input wire [READS*OFF_W-1:0] rd_value;  // read n in slice n
  input wire [OFF_W:0] cell_value;  // signed, as are the other offsets here
  input wire [OFF_W:0] front;  // largest of reads 0 to 3, registered
  input wire [OFF_W:0] part;  // largest of the reads back so far, registered
  input wire gap_is_delete;

  // PICKS
  output wire [OFF_W:0] max_first;  // largest of reads 0 and 1
  output wire [OFF_W:0] max_third;  // part and read 2
  output wire [OFF_W:0] max_front;  // part and read 3
  output wire [OFF_W:0] max_all;
  output wire last_wins;  // max_all is read 4, not front
  output reg [READS-1:0] cand_pick;  // first candidate equal to max_all
  output wire [OFF_W:0] gap_target;
  output wire gap_ext;
  output wire gap_open;

  integer i;

  // Signed copies, because the ports carry no sign.
  wire signed [OFF_W:0] value_s;
  wire signed [OFF_W:0] front_s;
  wire signed [OFF_W:0] part_s;
  reg signed [OFF_W:0] first_max;
  reg signed [OFF_W:0] third_max;
  reg signed [OFF_W:0] front_max;
  reg signed [OFF_W:0] all_max;
  reg last_max;
  wire signed [OFF_W:0] target_s;

  assign value_s = cell_value;
  assign front_s = front;
  assign part_s  = part;

  // M CANDIDATES
  // A candidate past the matrix edge is larger than the cell itself, so
  // keeping only candidates at or below the cell value drops it. The reads
  // come back one per cycle, so their maximum is built as they arrive: reads
  // 0 and 1 at the last issue, read 2 a cycle later and read 3 into front.
  // Only read 4 meets front in the cycle of the pick.
  reg signed [  OFF_W:0] cand    [0:READS-1];
  reg        [READS-1:0] cand_on;

  always @(*) begin
    for (i = 0; i < READS; i = i + 1) begin
      cand[i] = {rd_value[i*OFF_W+OFF_W-1], rd_value[i*OFF_W+:OFF_W]} +
          ((i == 0) ? 17'sd1 : 17'sd0);
      cand_on[i] = rd_ok[i] && !rd_value[i*OFF_W+OFF_W-1] && (cand[i] <= value_s);
    end
    first_max = cand_on[0] ? cand[0] : -17'sd1;
    if (cand_on[1] && cand[1] > first_max) first_max = cand[1];
    third_max = (cand_on[2] && cand[2] > part_s) ? cand[2] : part_s;
    front_max = (cand_on[3] && cand[3] > part_s) ? cand[3] : part_s;
    last_max  = cand_on[4] && (cand[4] > front_s);
    all_max   = last_max ? cand[4] : front_s;
    // Read 4 is larger than front when it wins, so it is then the only
    // candidate equal to the maximum. Otherwise the candidates are matched
    // against front, which is a register.
    cand_pick = {READS{1'b0}};
    for (i = READS - 1; i >= 0; i = i - 1) begin
      if (cand_on[i] && cand[i] == front_s) begin
        cand_pick = {{(READS - 1) {1'b0}}, 1'b1} << i;
      end
    end
    if (last_max) begin
      cand_pick = {1'b1, {(READS - 1) {1'b0}}};
    end
  end

  // GAP CANDIDATES
  assign target_s = gap_is_delete ? (value_s - 17'sd1) : value_s;
  assign gap_ext = rd_ok[0] && ({rd_value[OFF_W-1], rd_value[0+:OFF_W]} == target_s);
  assign gap_open = rd_ok[1] && ({rd_value[2*OFF_W-1], rd_value[OFF_W+:OFF_W]} == target_s);

  assign max_first = first_max;
  assign max_third = third_max;
  assign max_front = front_max;
  assign max_all = all_max;
  assign last_wins = last_max;
  assign gap_target = target_s;

endmodule
