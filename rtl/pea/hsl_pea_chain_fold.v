// Late fold of the window predecessors and the far window into each anchor's final score, and the rescan decision.
module hsl_pea_chain_fold #(
    parameter integer WINDOW     = 192,
    parameter integer FINAL      = 22,
    parameter integer FOLD_FIRST = 7
) (
    clk,
    rst_n,
    advance,
    advance_hist,
    advance_far,
    lane_valid,
    lane_score,
    start_score,
    start_state,
    start_max,
    pick_index,
    final_index,
    bound_valid,
    bound,
    rescan_flag,
    rescan_load,
    rescan_score,
    rescan_pred,
    rescan_state,
    final_win
);

  `include "hsl_defs.vh"
  `include "hsl_if.vh"
  `include "hsl_pea_bank.vh"
  `include "hsl_chain.vh"

  input wire clk;
  input wire rst_n;
  input wire advance;
  input wire advance_hist;
  input wire advance_far;

  // STAGE 5 OF EVERY WINDOW LANE
  input wire [WINDOW-1:0] lane_valid;
  input wire [WINDOW*HSL_PE_SCORE_W-1:0] lane_score;

  // ANCHOR FIELDS BY STAGE
  input wire [HSL_SCORE_W-1:0] start_score;  // stage FOLD_FIRST - 1
  input wire [HSL_CHN_CST_W-1:0] start_state;
  input wire [FINAL-FOLD_FIRST:0] start_max;  // bit k: stage FOLD_FIRST + k - 1
  input wire [HSL_ANCHOR_IDX_W-1:0] pick_index;  // stage PICK - 1
  input wire [HSL_ANCHOR_IDX_W-1:0] final_index;

  // FAR RANGE BOUND AT STAGE FINAL - 2
  input wire bound_valid;
  input wire [HSL_CHN_BOUND_W-1:0] bound;
  output wire rescan_flag;  // stage FINAL - 1

  // RESCAN RESULT WHILE THE PIPELINE WAITS
  input wire rescan_load;
  input wire [HSL_SCORE_W-1:0] rescan_score;
  input wire [HSL_ANCHOR_IDX_W-1:0] rescan_pred;
  input wire [HSL_CHN_CST_W-1:0] rescan_state;

  // FINAL STAGE
  output wire [HSL_CHN_WIN_W-1:0] final_win;

  localparam integer MERGE = FINAL - 1;
  localparam integer NEAR = FINAL - FOLD_FIRST + 1;
  localparam integer FAR = WINDOW - NEAR;
  localparam integer TREE_LEVELS = $clog2(FAR);
  localparam integer PICK = FOLD_FIRST + TREE_LEVELS + 2;  // lane score and raw sum registers
  localparam integer HIST = FAR + TREE_LEVELS + 3;
  localparam integer PICK_OFFSET = TREE_LEVELS + 3;
  localparam integer CST_W = HSL_CHN_CST_W;
  localparam integer WIN_W = HSL_CHN_WIN_W;
  localparam integer HIST_W = HSL_CHN_HIST_W;
  localparam integer WIN_SCORE = HSL_CHN_WIN_SCORE;
  localparam integer WIN_PRED_VALID = HSL_CHN_WIN_PRED_VALID;
  localparam integer WIN_PRED = HSL_CHN_WIN_PRED;
  localparam integer WIN_STATE = HSL_CHN_WIN_STATE;

  wire signed [HSL_CHN_BOUND_W-1:0] bound_value = bound;

  genvar lane;
  genvar stage;

  // Chain state of an anchor that takes the given predecessor.
  function [CST_W-1:0] extend;
    input [CST_W-1:0] pred_state;
    begin
      extend = pred_state;
      extend[HSL_CHN_CST_COUNT+:13] = pred_state[HSL_CHN_CST_COUNT+:13] + 13'd1;
    end
  endfunction

  // HISTORY
  // hist_q[m] holds the score and chain state of the anchor that left stage
  // FINAL m advances ago, and hist[0] is the final stage itself.
  reg [ WIN_W-1:0] final_q;
  reg [HIST_W-1:0] hist_q  [1:HIST-1];

  // Copies of the final score, one per group of fold stages. The score
  // reaches every fold stage in the cycle it becomes final, so one register
  // would drive all of their adders. The keep attribute stops synthesis from
  // joining the copies.
  localparam integer PRED_GROUP = 2;
  localparam integer PRED_COPIES = (NEAR + PRED_GROUP - 1) / PRED_GROUP;
  wire [      23:0] pred_score       [0:PRED_COPIES-1];
  wire [      23:0] final_score_next;
  wire              final_load;
  wire [HIST_W-1:0] hist             [       0:HIST-1];

  genvar copy;
  generate
    for (copy = 0; copy < PRED_COPIES; copy = copy + 1) begin : g_pred_copy
      (* keep *)
      reg [23:0] pred_score_q;

      always @(posedge clk) begin
        if (final_load) begin
          pred_score_q <= final_score_next;
        end
      end

      assign pred_score[copy] = pred_score_q;
    end
  endgenerate

  assign hist[0] = {final_q[WIN_STATE+:CST_W], final_q[WIN_SCORE+:24]};

  generate
    for (stage = 1; stage < HIST; stage = stage + 1) begin : g_hist
      always @(posedge clk) begin
        if (advance_hist) begin
          hist_q[stage] <= hist[stage-1];
        end
      end
      assign hist[stage] = hist_q[stage];
    end
  endgenerate

  // FAR CANDIDATES
  wire [      FAR-1:0] far_lane_valid;
  wire [   FAR*26-1:0] far_lane_score;
  wire [   FAR*24-1:0] far_hist_score;
  wire [FAR*CST_W-1:0] far_pick_state;
  wire                 window_valid;
  wire [         23:0] window_score;
  wire [         11:0] window_pred;
  wire [    CST_W-1:0] window_state;

  generate
    for (lane = 0; lane < FAR; lane = lane + 1) begin : g_far_bus
      assign far_lane_valid[lane] = lane_valid[NEAR+lane];
      assign far_lane_score[lane*26+:26] = lane_score[(NEAR+lane)*26+:26];
      assign far_hist_score[lane*24+:24] = hist[lane+1][23:0];
      assign far_pick_state[lane*CST_W+:CST_W] = hist[PICK_OFFSET+lane][HIST_W-1:24];
    end
  endgenerate

  hsl_pea_chain_far #(
      .FAR   (FAR),
      .LEVELS(TREE_LEVELS),
      .NEAR  (NEAR),
      .DELAY (MERGE - PICK)
  ) u_far (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance_far),
      .lane_valid(far_lane_valid),
      .lane_score(far_lane_score),
      .hist_score(far_hist_score),
      .pick_state(far_pick_state),
      .pick_index(pick_index),
      .best_valid(window_valid),
      .best_score(window_score),
      .best_pred (window_pred),
      .best_state(window_state)
  );

  // FAR WINDOW
  reg             far_best_valid_q;
  reg [WIN_W-1:0] far_best_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_best_valid_q <= 1'b0;
    end else if (advance) begin
      far_best_valid_q <= window_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      far_best_q <= {extend(window_state), window_pred, 1'b1, window_score};
    end
  end

  // LATE FOLD
  // Stage k adds the predecessor FINAL - k + 1 places ahead, which has just
  // left stage FINAL, to its precomputed transition score. The first fold
  // stage starts from the anchor's own start score.
  wire [ WIN_W-1:0] start_win;
  wire [WIN_W-1:24] hist_win;
  reg  [ WIN_W-1:0] fold_q                                           [FOLD_FIRST:MERGE];
  wire              over_fold;  // bound above the fold of this stage

  assign start_win[WIN_SCORE+:24] = start_score;
  assign start_win[WIN_PRED_VALID] = 1'b0;
  assign start_win[WIN_PRED+:12] = 12'd0;
  assign start_win[WIN_STATE+:CST_W] = start_state;

  assign hist_win[WIN_PRED_VALID] = 1'b1;
  assign hist_win[WIN_PRED+:12] = final_index;
  assign hist_win[WIN_STATE+:CST_W] = extend(final_q[WIN_STATE+:CST_W]);

  generate
    for (stage = FOLD_FIRST; stage <= FINAL; stage = stage + 1) begin : g_fold
      localparam integer LANE = FINAL - stage;  // distance LANE + 1
      localparam integer DELAY = stage - 6;
      localparam integer COPY = LANE / PRED_GROUP;

      // Transition score of the lane, delayed until its predecessor is final.
      reg               near_valid_q[1:DELAY];
      reg signed [25:0] near_score_q[1:DELAY];
      genvar tap;

      for (tap = 1; tap <= DELAY; tap = tap + 1) begin : g_tap
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            near_valid_q[tap] <= 1'b0;
          end else if (advance) begin
            if (tap == 1) near_valid_q[tap] <= lane_valid[LANE];
            else near_valid_q[tap] <= near_valid_q[tap-1];
          end
        end

        always @(posedge clk) begin
          if (advance) begin
            if (tap == 1) near_score_q[tap] <= lane_score[LANE*26+:26];
            else near_score_q[tap] <= near_score_q[tap-1];
          end
        end
      end

      wire [WIN_W-1:0] held;
      wire             held_start_max;
      wire             near_wins;
      wire [     23:0] near_sum;
      /* verilator lint_off UNUSEDSIGNAL */
      wire             near_nonnegative;  // a winner is never below the start score
      /* verilator lint_on UNUSEDSIGNAL */
      wire             near_take;
      wire [WIN_W-1:0] near_win;

      // A predecessor must beat the start score outright and wins a tie with
      // any farther one. A graph chain's start score can sit at the
      // saturation limit, where a saturated sum only ties it, so nothing may
      // replace it there.
      assign held = (stage == FOLD_FIRST) ? start_win : fold_q[stage-1];
      assign held_start_max = start_max[stage-FOLD_FIRST] && !held[WIN_PRED_VALID];

      hsl_pea_chain_acs u_fold (
          .held       (held[WIN_SCORE+:24]),
          .strict     (!held[WIN_PRED_VALID]),
          .pred_score (pred_score[COPY]),
          .link_score (near_score_q[DELAY]),
          .wins       (near_wins),
          .nonnegative(near_nonnegative),
          .sum        (near_sum)
      );

      assign near_take = near_valid_q[DELAY] && near_wins && !held_start_max;
      assign near_win  = {hist_win[WIN_W-1:24], near_sum};

      if (stage < FINAL) begin : g_fold_stage
        always @(posedge clk) begin
          if (advance) begin
            fold_q[stage] <= near_take ? near_win : held;
          end
        end

        // The rescan decision sees this stage's result through a second
        // compare of the same sum against the bound, beside the fold.
        if (stage == MERGE) begin : g_bound_fold
          wire        sum_reaches_bound;
          /* verilator lint_off UNUSEDSIGNAL */
          wire        unused_bound_sign;  // only the compare is used
          wire [23:0] unused_bound_sum;
          /* verilator lint_on UNUSEDSIGNAL */

          hsl_pea_chain_acs u_bound (
              .held       (bound[23:0]),
              .strict     (1'b0),
              .pred_score (pred_score[COPY]),
              .link_score (near_score_q[DELAY]),
              .wins       (sum_reaches_bound),
              .nonnegative(unused_bound_sign),
              .sum        (unused_bound_sum)
          );

          assign over_fold = (bound_value >= 26'sd0) && (near_take ? !sum_reaches_bound :
              (bound_value > $signed(
              {2'b0, held[WIN_SCORE+:24]}
          )));
        end
      end else begin : g_final_stage
        // The loop closes here: the nearest predecessor, the folded
        // candidates and the far winner meet in one add-compare-select.
        wire        near_beats_far;
        wire        far_wins_held;
        wire        take_near;
        wire        take_far;
        /* verilator lint_off UNUSEDSIGNAL */
        wire        unused_far_sign;  // only the compare is used
        wire [23:0] unused_far_sum;
        /* verilator lint_on UNUSEDSIGNAL */

        hsl_pea_chain_acs u_near_far (
            .held       (far_best_q[WIN_SCORE+:24]),
            .strict     (1'b0),
            .pred_score (pred_score[COPY]),
            .link_score (near_score_q[DELAY]),
            .wins       (near_beats_far),
            .nonnegative(unused_far_sign),
            .sum        (unused_far_sum)
        );

        assign far_wins_held = far_best_valid_q && (far_best_q[WIN_SCORE+:24] > held[WIN_SCORE+:24]);
        assign take_near = near_take && (!far_best_valid_q || near_beats_far);
        assign take_far = !take_near && far_wins_held;

        wire [WIN_W-1:0] final_next;

        assign final_next = advance ? (take_near ? near_win : (take_far ? far_best_q : held)) :
            {extend(
            rescan_state
        ), rescan_pred, 1'b1, rescan_score};

        assign final_load = advance || rescan_load;
        assign final_score_next = final_next[WIN_SCORE+:24];

        always @(posedge clk) begin
          if (final_load) begin
            final_q <= final_next;
          end
        end
      end
    end
  endgenerate

  // RESCAN DECISION
  // The bound is compared with everything known one stage before the last
  // fold, which is all but the nearest predecessor. The flag is therefore
  // set at least whenever the exact test would be.
  reg  rescan_flag_q;
  wire over_window;

  assign over_window = !window_valid || (bound_value > $signed({2'b0, window_score}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rescan_flag_q <= 1'b0;
    end else if (advance) begin
      rescan_flag_q <= bound_valid && over_fold && over_window;
    end
  end

  assign rescan_flag = rescan_flag_q;

  assign final_win   = final_q;

endmodule
