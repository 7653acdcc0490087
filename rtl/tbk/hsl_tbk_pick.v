// Candidate pick of one traceback step from the source values read back.
module hsl_tbk_pick (
    rd_ok,
    rd_value,
    cell_value,
    front,
    best,
    gap_is_delete,
    max_front,
    max_all,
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
  input wire [OFF_W:0] best;
  input wire gap_is_delete;

  // PICKS
  output wire [OFF_W:0] max_front;
  output wire [OFF_W:0] max_all;
  output reg [READS-1:0] cand_pick;
  output wire [OFF_W:0] gap_target;
  output wire gap_ext;
  output wire gap_open;

  integer i;

  // Signed copies, because the ports carry no sign.
  wire signed [OFF_W:0] value_s;
  wire signed [OFF_W:0] front_s;
  wire signed [OFF_W:0] best_s;
  reg signed [OFF_W:0] front_max;
  reg signed [OFF_W:0] all_max;
  wire signed [OFF_W:0] target_s;

  assign value_s = cell_value;
  assign front_s = front;
  assign best_s  = best;

  // M CANDIDATES
  // A candidate past the matrix edge is larger than the cell itself, so
  // keeping only candidates at or below the cell value drops it. Reads 0 to 3
  // are back one cycle before the last, so their largest candidate is
  // registered (front) and only read 4 meets it in the cycle of the pick.
  reg signed [  OFF_W:0] cand     [0:READS-1];
  reg        [READS-1:0] cand_on;
  reg signed [  OFF_W:0] max_low;
  reg signed [  OFF_W:0] max_high;

  always @(*) begin
    for (i = 0; i < READS; i = i + 1) begin
      cand[i] = {rd_value[i*OFF_W+OFF_W-1], rd_value[i*OFF_W+:OFF_W]} +
          ((i == 0) ? 17'sd1 : 17'sd0);
      cand_on[i] = rd_ok[i] && !rd_value[i*OFF_W+OFF_W-1] && (cand[i] <= value_s);
    end
    max_low = cand_on[0] ? cand[0] : -17'sd1;
    if (cand_on[1] && cand[1] > max_low) max_low = cand[1];
    max_high = cand_on[2] ? cand[2] : -17'sd1;
    if (cand_on[3] && cand[3] > max_high) max_high = cand[3];
    front_max = (max_high > max_low) ? max_high : max_low;
    all_max   = (cand_on[4] && cand[4] > front_s) ? cand[4] : front_s;
    cand_pick = {READS{1'b0}};
    for (i = READS - 1; i >= 0; i = i - 1) begin
      if (cand_on[i] && cand[i] == best_s) begin
        cand_pick = {{(READS - 1) {1'b0}}, 1'b1} << i;
      end
    end
  end

  // GAP CANDIDATES
  assign target_s = gap_is_delete ? (value_s - 17'sd1) : value_s;
  assign gap_ext = rd_ok[0] && ({rd_value[OFF_W-1], rd_value[0+:OFF_W]} == target_s);
  assign gap_open = rd_ok[1] && ({rd_value[2*OFF_W-1], rd_value[OFF_W+:OFF_W]} == target_s);

  assign max_front = front_max;
  assign max_all = all_max;
  assign gap_target = target_s;

endmodule
