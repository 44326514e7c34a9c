// Radix-4 add-compare-select

module ftd_siso_acs_radix4 #(
    parameter FORWARD = 1,
    parameter LOGMAP  = 1
) (
    metrics,
    first_branch_0,
    first_branch_1,
    first_branch_diff,
    second_branch_0,
    second_branch_1,
    second_branch_diff,
    corr_table,
    mid_metrics,
    next_metrics
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  // Compare value split at the near range
  localparam integer LOW_W = FTD_SISO_NEAR_LSB;
  localparam integer HIGH_W = FTD_SM_W - LOW_W;
  localparam integer SUM_W = LOW_W + 2;

  // First-level outcomes and carries into the high part
  localparam integer OUTCOMES = 4;
  localparam integer CARRIES = 3;
  localparam integer CARRY_DOWN = 0;
  localparam integer CARRY_NONE = 1;
  localparam integer CARRY_UP = 2;

  input wire [FTD_SM_VEC_W-1:0] metrics;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_0;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_1;
  input wire [FTD_SISO_GDIFF_VEC_W-1:0] first_branch_diff;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_0;
  input wire [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_1;
  input wire [FTD_SISO_GDIFF_VEC_W-1:0] second_branch_diff;
  // verilator lint_off UNUSEDSIGNAL
  // The max-log build takes no correction
  input wire [FTD_CORR_TABLE_W-1:0] corr_table;
  // verilator lint_on UNUSEDSIGNAL
  output wire [FTD_SM_VEC_W-1:0] mid_metrics;
  output wire [FTD_SM_VEC_W-1:0] next_metrics;

  // Widen to the metric width
  function [FTD_SM_W-1:0] widen_gamma;
    input [FTD_SISO_GAMMA_W-1:0] value;
    widen_gamma = {{(FTD_SM_W - FTD_SISO_GAMMA_W) {value[FTD_SISO_GAMMA_W-1]}}, value};
  endfunction

  function [FTD_SM_W-1:0] widen_diff;
    input [FTD_SISO_GDIFF_W-1:0] value;
    widen_diff = {{(FTD_SM_W - FTD_SISO_GDIFF_W) {value[FTD_SISO_GDIFF_W-1]}}, value};
  endfunction

  function [FTD_SM_W-1:0] widen_corr;
    input [FTD_CORR_W-1:0] value;
    widen_corr = {{(FTD_SM_W - FTD_CORR_W) {1'b0}}, value};
  endfunction

  wire [FTD_STATES-1:0] first_pick;
  wire [FTD_SM_VEC_W-1:0] first_selected;
  // verilator lint_off UNUSEDSIGNAL
  // Max-log has no corrections to pass on
  wire [FTD_STATES*FTD_CORR_W-1:0] first_corr;
  // verilator lint_on UNUSEDSIGNAL

  // First level into the intermediate states
  genvar state;
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_first
      localparam integer SOURCE_0 = FORWARD ? state / 2 : 2 * (state % (FTD_STATES / 2));
      localparam integer SOURCE_1 = FORWARD ? state / 2 + FTD_STATES / 2 : SOURCE_0 + 1;
      wire [FTD_SM_W-1:0] metric_0;
      wire [FTD_SM_W-1:0] metric_1;
      wire [FTD_SM_W-1:0] branch_0;
      wire [FTD_SM_W-1:0] branch_1;
      wire [FTD_SM_W-1:0] branch_diff;
      wire [FTD_SM_W-1:0] metric_1_inv;
      wire [FTD_SM_W-1:0] csa_sum;
      wire [FTD_SM_W-2:0] csa_carry;
      wire [FTD_SM_W-1:0] compare;
      wire [FTD_SM_W-1:0] path_0;
      wire [FTD_SM_W-1:0] path_1;
      wire pick_1;
      wire [FTD_SM_W-1:0] selected;
      wire [FTD_CORR_W-1:0] correction;

      assign metric_0 = metrics[SOURCE_0*FTD_SM_W+:FTD_SM_W];
      assign metric_1 = metrics[SOURCE_1*FTD_SM_W+:FTD_SM_W];
      assign branch_0 = widen_gamma(first_branch_0[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign branch_1 = widen_gamma(first_branch_1[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign branch_diff = widen_diff(first_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]);

      // Compare m0 - m1 + (g0 - g1) through a 3:2 compressor
      assign metric_1_inv = ~metric_1;
      assign csa_sum = metric_0 ^ metric_1_inv ^ branch_diff;
      assign csa_carry = (metric_0[FTD_SM_W-2:0] & metric_1_inv[FTD_SM_W-2:0]) |
          (metric_0[FTD_SM_W-2:0] & branch_diff[FTD_SM_W-2:0]) |
          (metric_1_inv[FTD_SM_W-2:0] & branch_diff[FTD_SM_W-2:0]);
      assign compare = csa_sum + {csa_carry, 1'b1};

      // Path sums and select
      assign path_0 = metric_0 + branch_0;
      assign path_1 = metric_1 + branch_1;
      assign pick_1 = compare[FTD_SM_W-1];
      assign selected = pick_1 ? path_1 : path_0;

      if (LOGMAP != 0) begin : g_logmap
        wire near;
        wire [FTD_SISO_CORR_IDX_W-1:0] index;

        // Look up the correction of the winning sign
        assign near = pick_1 ? &compare[FTD_SM_W-2:LOW_W] : ~|compare[FTD_SM_W-2:LOW_W];
        assign index = compare[FTD_SISO_CORR_LSB+:FTD_SISO_CORR_IDX_W] ^
            {FTD_SISO_CORR_IDX_W{pick_1}};
        assign correction = near ? corr_table[index*FTD_CORR_W+:FTD_CORR_W] : {FTD_CORR_W{1'b0}};
      end else begin : g_maxlog
        assign correction = {FTD_CORR_W{1'b0}};
      end

      assign first_pick[state] = pick_1;
      assign first_selected[state*FTD_SM_W+:FTD_SM_W] = selected;
      assign first_corr[state*FTD_CORR_W+:FTD_CORR_W] = correction;
      assign mid_metrics[state*FTD_SM_W+:FTD_SM_W] = selected + widen_corr(correction);
    end
  endgenerate

  // Second level into the final states
  // The compare value of each of the four first-level outcomes is formed from
  // the step-k metrics in parallel with the first level and picked by its
  // decisions, so the second compare does not wait for the intermediate
  // metrics. It still sees the same two intermediate path sums as two radix-2
  // steps, because every sum is taken modulo 2^12.
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_second
      localparam integer MID_0 = FORWARD ? state / 2 : 2 * (state % (FTD_STATES / 2));
      localparam integer MID_1 = FORWARD ? state / 2 + FTD_STATES / 2 : MID_0 + 1;
      localparam integer SOURCE_00 = FORWARD ? MID_0 / 2 : 2 * (MID_0 % (FTD_STATES / 2));
      localparam integer SOURCE_01 = FORWARD ? MID_0 / 2 + FTD_STATES / 2 : SOURCE_00 + 1;
      localparam integer SOURCE_10 = FORWARD ? MID_1 / 2 : 2 * (MID_1 % (FTD_STATES / 2));
      localparam integer SOURCE_11 = FORWARD ? MID_1 / 2 + FTD_STATES / 2 : SOURCE_10 + 1;
      wire [FTD_SM_W-1:0] metric_00;
      wire [FTD_SM_W-1:0] metric_01;
      wire [FTD_SM_W-1:0] metric_10;
      wire [FTD_SM_W-1:0] metric_11;
      wire [FTD_SM_W-1:0] first_00;
      wire [FTD_SM_W-1:0] first_01;
      wire [FTD_SM_W-1:0] first_10;
      wire [FTD_SM_W-1:0] first_11;
      wire [FTD_SM_W-1:0] second_0;
      wire [FTD_SM_W-1:0] second_1;
      wire [FTD_SM_W-1:0] second_diff;
      // verilator lint_off UNUSEDSIGNAL
      // Max-log reads only the sign bits
      wire [OUTCOMES*FTD_SM_W-1:0] compare_vec;
      // verilator lint_on UNUSEDSIGNAL
      wire decision_0;
      wire decision_1;
      wire [1:0] outcome;
      wire [FTD_SM_W-1:0] selected_0;
      wire [FTD_SM_W-1:0] selected_1;

      assign metric_00 = metrics[SOURCE_00*FTD_SM_W+:FTD_SM_W];
      assign metric_01 = metrics[SOURCE_01*FTD_SM_W+:FTD_SM_W];
      assign metric_10 = metrics[SOURCE_10*FTD_SM_W+:FTD_SM_W];
      assign metric_11 = metrics[SOURCE_11*FTD_SM_W+:FTD_SM_W];

      // Widen the branch metrics of both steps
      assign first_00 = widen_gamma(first_branch_0[MID_0*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign first_01 = widen_gamma(first_branch_1[MID_0*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign first_10 = widen_gamma(first_branch_0[MID_1*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign first_11 = widen_gamma(first_branch_1[MID_1*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign second_0 = widen_gamma(second_branch_0[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign second_1 = widen_gamma(second_branch_1[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
      assign second_diff = widen_diff(second_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]);

      // Form the compare value of every first-level outcome
      // Outcome 2 * i + j means intermediate state MID_0 took its source i and
      // MID_1 its source j.
      genvar outcome_index;
      for (
          outcome_index = 0; outcome_index < OUTCOMES; outcome_index = outcome_index + 1
      ) begin : g_outcome
        wire [FTD_SM_W-1:0] metric_a;
        wire [FTD_SM_W-1:0] metric_b_inv;
        wire [FTD_SM_W-1:0] branch_terms;
        wire [FTD_SM_W-1:0] csa_sum;
        wire [FTD_SM_W-2:0] csa_carry;

        // Sum the branch terms off the loop
        assign branch_terms = (outcome_index / 2 != 0 ? first_01 : first_00) -
            (outcome_index % 2 != 0 ? first_11 : first_10) + second_diff;

        assign metric_a = outcome_index / 2 != 0 ? metric_01 : metric_00;
        assign metric_b_inv = ~(outcome_index % 2 != 0 ? metric_11 : metric_10);
        assign csa_sum = metric_a ^ metric_b_inv ^ branch_terms;
        assign csa_carry = (metric_a[FTD_SM_W-2:0] & metric_b_inv[FTD_SM_W-2:0]) |
            (metric_a[FTD_SM_W-2:0] & branch_terms[FTD_SM_W-2:0]) |
            (metric_b_inv[FTD_SM_W-2:0] & branch_terms[FTD_SM_W-2:0]);
        assign compare_vec[outcome_index*FTD_SM_W+:FTD_SM_W] = csa_sum + {csa_carry, 1'b1};
      end

      // Pick by the first-level decisions
      assign decision_0 = first_pick[MID_0];
      assign decision_1 = first_pick[MID_1];
      assign outcome = {decision_0, decision_1};
      assign selected_0 = first_selected[MID_0*FTD_SM_W+:FTD_SM_W];
      assign selected_1 = first_selected[MID_1*FTD_SM_W+:FTD_SM_W];

      if (LOGMAP != 0) begin : g_logmap
        wire [FTD_CORR_W-1:0] corr_0;
        wire [FTD_CORR_W-1:0] corr_1;
        wire [OUTCOMES*LOW_W-1:0] low_vec;
        wire [OUTCOMES*CARRIES-1:0] sign_vec;
        wire [OUTCOMES*CARRIES-1:0] near_vec;
        wire [LOW_W-1:0] low;
        wire [CARRIES-1:0] sign_opt;
        wire [CARRIES-1:0] near_opt;
        wire [SUM_W-1:0] low_sum;
        wire carry_down;
        wire carry_up;
        wire sign;
        wire near;
        wire [FTD_SISO_CORR_IDX_W-1:0] index;
        wire [FTD_CORR_W-1:0] correction;
        wire [FTD_SM_W-1:0] corrected_0;
        wire [FTD_SM_W-1:0] corrected_1;

        assign corr_0 = first_corr[MID_0*FTD_CORR_W+:FTD_CORR_W];
        assign corr_1 = first_corr[MID_1*FTD_CORR_W+:FTD_CORR_W];

        // Decode sign and near flags for every outcome and carry
        // The first-level corrections move the compare value by at most 15,
        // so they change the part above the near range by at most one.
        genvar outcome_flag;
        for (
            outcome_flag = 0; outcome_flag < OUTCOMES; outcome_flag = outcome_flag + 1
        ) begin : g_flags
          wire [FTD_SM_W-1:0] value;
          wire [  HIGH_W-1:0] high;
          wire [  HIGH_W-1:0] high_down;
          wire [  HIGH_W-1:0] high_up;

          assign value = compare_vec[outcome_flag*FTD_SM_W+:FTD_SM_W];
          assign high = value[FTD_SM_W-1:LOW_W];
          assign high_down = high - 1'b1;
          assign high_up = high + 1'b1;
          assign low_vec[outcome_flag*LOW_W+:LOW_W] = value[LOW_W-1:0];
          assign sign_vec[outcome_flag*CARRIES+:CARRIES] = {
            high_up[HIGH_W-1], high[HIGH_W-1], high_down[HIGH_W-1]
          };
          assign near_vec[outcome_flag*CARRIES+:CARRIES] = {
            high_up[HIGH_W-1] ? &high_up[HIGH_W-2:0] : ~|high_up[HIGH_W-2:0],
            high[HIGH_W-1] ? &high[HIGH_W-2:0] : ~|high[HIGH_W-2:0],
            high_down[HIGH_W-1] ? &high_down[HIGH_W-2:0] : ~|high_down[HIGH_W-2:0]
          };
        end

        assign low = low_vec[outcome*LOW_W+:LOW_W];
        assign sign_opt = sign_vec[outcome*CARRIES+:CARRIES];
        assign near_opt = near_vec[outcome*CARRIES+:CARRIES];

        // Add the difference of the first-level corrections to the low part
        assign low_sum = {{(SUM_W - LOW_W) {1'b0}}, low} +
            {{(SUM_W - FTD_CORR_W) {1'b0}}, corr_0} - {{(SUM_W - FTD_CORR_W) {1'b0}}, corr_1};

        // Pick the flags by the carry into the high part
        // The two top bits of the sum are decoded into a three-way select, so
        // no value of them reads outside the three flags.
        assign carry_down = low_sum[SUM_W-1];
        assign carry_up = !low_sum[SUM_W-1] && low_sum[SUM_W-2];
        assign sign = carry_down ? sign_opt[CARRY_DOWN] :
            (carry_up ? sign_opt[CARRY_UP] : sign_opt[CARRY_NONE]);
        assign near = carry_down ? near_opt[CARRY_DOWN] :
            (carry_up ? near_opt[CARRY_UP] : near_opt[CARRY_NONE]);

        // Second lookup
        assign index = low_sum[FTD_SISO_CORR_LSB+:FTD_SISO_CORR_IDX_W] ^
            {FTD_SISO_CORR_IDX_W{sign}};
        assign correction = near ? corr_table[index*FTD_CORR_W+:FTD_CORR_W] : {FTD_CORR_W{1'b0}};

        // Add the second branch and the first correction to both paths
        assign corrected_0 = selected_0 + second_0 + widen_corr(corr_0);
        assign corrected_1 = selected_1 + second_1 + widen_corr(corr_1);
        assign next_metrics[state*FTD_SM_W+:FTD_SM_W] = (sign ? corrected_1 : corrected_0) +
            widen_corr(
            correction
        );
      end else begin : g_maxlog
        wire sign;

        assign sign = compare_vec[outcome*FTD_SM_W+FTD_SM_W-1];
        assign next_metrics[state*FTD_SM_W+:FTD_SM_W] = sign ? selected_1 + second_1 :
            selected_0 + second_0;
      end
    end
  endgenerate

endmodule
