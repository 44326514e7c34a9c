// Radix-4 ACS equivalence proof

module ftd_siso_acs_radix4_formal #(
    // Parameter sets 2 * FORWARD + LOGMAP
    parameter int FIRST_SET = 0,
    parameter int LAST_SET = 3,
    parameter int PROOF = 0
) (
    metrics,
    first_branch_0,
    first_branch_1,
    first_branch_diff,
    second_branch_0,
    second_branch_1,
    second_branch_diff,
    corr_table
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  // Proof kinds
  localparam int PROOF_FIRST = 0;
  localparam int PROOF_FACTS = 1;
  localparam int PROOF_SECOND = 2;

  localparam int OUTCOMES = 4;
  localparam int HALF = FTD_STATES / 2;
  localparam int NEAR_W = FTD_SM_W - 1 - FTD_SISO_NEAR_LSB;

  // Step facts of one second-level state
  localparam int OUTCOME_FORMS = 7;
  localparam int COMPARE_FORMS = 8;
  localparam int STEP_FIRST_0 = 0;
  localparam int STEP_FIRST_1 = 1;
  localparam int STEP_UNIT_OUTCOME = 2;
  localparam int STEP_SIGN = 3;
  localparam int STEP_NEAR = 4;
  localparam int STEP_INDEX = 5;
  localparam int STEP_SUM_0 = 6;
  localparam int STEP_SUM_1 = 7;
  localparam int STEP_COMPARE = 8;
  localparam int STEPS = STEP_COMPARE + COMPARE_FORMS - 1;

  input logic [FTD_SM_VEC_W-1:0] metrics;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_0;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] first_branch_1;
  input logic [FTD_SISO_GDIFF_VEC_W-1:0] first_branch_diff;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_0;
  input logic [FTD_SISO_BRANCH_VEC_W-1:0] second_branch_1;
  input logic [FTD_SISO_GDIFF_VEC_W-1:0] second_branch_diff;
  input logic [FTD_CORR_TABLE_W-1:0] corr_table;

  function automatic logic [FTD_SM_W-1:0] widen_gamma(input logic [FTD_SISO_GAMMA_W-1:0] value);
    return FTD_SM_W'(signed'(value));
  endfunction

  function automatic logic [FTD_SM_W-1:0] widen_diff(input logic [FTD_SISO_GDIFF_W-1:0] value);
    return FTD_SM_W'(signed'(value));
  endfunction

  // Predecessors under the recursion rules
  // Forward state 2j + a comes from j and j + 8, backward state s from
  // 2(s mod 8) and 2(s mod 8) + 1, with the x0 candidate on port 0.
  function automatic int previous(input int forward, input int state, input int branch);
    if (forward != 0) return state / 2 + branch * HALF;
    return 2 * (state % HALF) + branch;
  endfunction

  genvar variant;
  genvar state;
  genvar outcome;
  generate
    for (variant = FIRST_SET; variant <= LAST_SET; variant = variant + 1) begin : g_variant
      localparam int FORWARD = variant / 2;
      localparam int LOGMAP = variant % 2;

      logic [FTD_SM_VEC_W-1:0] radix4_mid;
      logic [FTD_SM_VEC_W-1:0] radix4_next;
      logic [FTD_SM_VEC_W-1:0] radix2_mid;
      logic [FTD_SM_VEC_W-1:0] radix2_next;

      // Unit under proof
      ftd_siso_acs_radix4 #(
          .FORWARD(FORWARD),
          .LOGMAP (LOGMAP)
      ) u_radix4 (
          .metrics(metrics),
          .first_branch_0(first_branch_0),
          .first_branch_1(first_branch_1),
          .first_branch_diff(first_branch_diff),
          .second_branch_0(second_branch_0),
          .second_branch_1(second_branch_1),
          .second_branch_diff(second_branch_diff),
          .corr_table(corr_table),
          .mid_metrics(radix4_mid),
          .next_metrics(radix4_next)
      );

      // Two radix-2 steps
      for (state = 0; state < FTD_STATES; state = state + 1) begin : g_radix2
        localparam int PREV_0 = previous(FORWARD, state, 0);
        localparam int PREV_1 = previous(FORWARD, state, 1);

        ftd_siso_acs #(
            .LOGMAP(LOGMAP)
        ) u_first (
            .metric_0(metrics[PREV_0*FTD_SM_W+:FTD_SM_W]),
            .metric_1(metrics[PREV_1*FTD_SM_W+:FTD_SM_W]),
            .branch_0(first_branch_0[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_1(first_branch_1[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_diff(first_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]),
            .corr_table(corr_table),
            .metric_out(radix2_mid[state*FTD_SM_W+:FTD_SM_W])
        );

        ftd_siso_acs #(
            .LOGMAP(LOGMAP)
        ) u_second (
            .metric_0(radix2_mid[PREV_0*FTD_SM_W+:FTD_SM_W]),
            .metric_1(radix2_mid[PREV_1*FTD_SM_W+:FTD_SM_W]),
            .branch_0(second_branch_0[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_1(second_branch_1[state*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]),
            .branch_diff(second_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]),
            .corr_table(corr_table),
            .metric_out(radix2_next[state*FTD_SM_W+:FTD_SM_W])
        );
      end

      // Step facts, one set per second-level state
      // A single query over the second level does not decide, so the facts
      // proofs check these small facts over free inputs one at a time and
      // the second-level proof takes them as assumptions. Each chain
      // rewrites one word into the next by a single regrouping of modulo sums.
      for (state = 0; state < FTD_STATES; state = state + 1) begin : g_steps
        localparam int MID_0 = previous(FORWARD, state, 0);
        localparam int MID_1 = previous(FORWARD, state, 1);
        localparam int SOURCE_00 = previous(FORWARD, MID_0, 0);
        localparam int SOURCE_01 = previous(FORWARD, MID_0, 1);
        localparam int SOURCE_10 = previous(FORWARD, MID_1, 0);
        localparam int SOURCE_11 = previous(FORWARD, MID_1, 1);

        logic [FTD_SM_W-1:0] metric_00;
        logic [FTD_SM_W-1:0] metric_01;
        logic [FTD_SM_W-1:0] metric_10;
        logic [FTD_SM_W-1:0] metric_11;
        logic [FTD_SM_W-1:0] gamma_00;
        logic [FTD_SM_W-1:0] gamma_01;
        logic [FTD_SM_W-1:0] gamma_10;
        logic [FTD_SM_W-1:0] gamma_11;
        logic [FTD_SM_W-1:0] second_diff;
        logic [OUTCOMES*FTD_SM_W-1:0] candidate_diff;
        logic pick_0;
        logic pick_1;
        logic [FTD_CORR_W-1:0] corr_0;
        logic [FTD_CORR_W-1:0] corr_1;
        logic [FTD_SM_W-1:0] winner_0;
        logic [FTD_SM_W-1:0] winner_1;
        logic [FTD_SM_W-1:0] offset_0;
        logic [FTD_SM_W-1:0] offset_1;
        logic [FTD_SM_W-1:0] picked_diff;
        logic [FTD_SM_W-1:0] expected_compare;
        logic [FTD_SM_W-1:0] compare_form[COMPARE_FORMS];
        logic [1:0] unit_outcome;
        logic [FTD_SM_W-1:0] unit_compare;
        logic unit_sign;
        logic [STEPS-1:0] steps_hold;

        // Name the step-k metrics and first-step branch metrics
        assign metric_00 = metrics[SOURCE_00*FTD_SM_W+:FTD_SM_W];
        assign metric_01 = metrics[SOURCE_01*FTD_SM_W+:FTD_SM_W];
        assign metric_10 = metrics[SOURCE_10*FTD_SM_W+:FTD_SM_W];
        assign metric_11 = metrics[SOURCE_11*FTD_SM_W+:FTD_SM_W];
        assign gamma_00 = widen_gamma(first_branch_0[MID_0*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
        assign gamma_01 = widen_gamma(first_branch_1[MID_0*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
        assign gamma_10 = widen_gamma(first_branch_0[MID_1*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
        assign gamma_11 = widen_gamma(first_branch_1[MID_1*FTD_SISO_GAMMA_W+:FTD_SISO_GAMMA_W]);
        assign second_diff = widen_diff(
            second_branch_diff[state*FTD_SISO_GDIFF_W+:FTD_SISO_GDIFF_W]
        );

        // Tie every outcome compare of the unit to the radix-2 difference
        for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin : g_outcome
          logic [FTD_SM_W-1:0] metric_a;
          logic [FTD_SM_W-1:0] metric_b;
          logic [FTD_SM_W-1:0] gamma_a;
          logic [FTD_SM_W-1:0] gamma_b;
          logic [FTD_SM_W-1:0] form[OUTCOME_FORMS];

          assign metric_a = outcome / 2 != 0 ? metric_01 : metric_00;
          assign metric_b = outcome % 2 != 0 ? metric_11 : metric_10;
          assign gamma_a = outcome / 2 != 0 ? gamma_01 : gamma_00;
          assign gamma_b = outcome % 2 != 0 ? gamma_11 : gamma_10;

          assign form[0] = u_radix4.g_second[state].compare_vec[outcome*FTD_SM_W+:FTD_SM_W];
          assign form[1] = (metric_a - metric_b) +
              u_radix4.g_second[state].g_outcome[outcome].branch_terms;
          assign form[2] = (metric_a - metric_b) + ((gamma_a - gamma_b) + second_diff);
          assign form[3] = ((metric_a - metric_b) + (gamma_a - gamma_b)) + second_diff;
          assign form[4] = (((metric_a - metric_b) + gamma_a) - gamma_b) + second_diff;
          assign form[5] = (((metric_a + gamma_a) - metric_b) - gamma_b) + second_diff;
          assign form[6] = ((metric_a + gamma_a) - (metric_b + gamma_b)) + second_diff;

          for (genvar link = 0; link < OUTCOME_FORMS - 1; link++) begin : g_link
            always_comb begin
              if (PROOF == PROOF_SECOND) begin
                assume (form[link] == form[link+1]);
              end else if (PROOF == PROOF_FACTS) begin
                assert (form[link] == form[link+1]);
              end
            end
          end

          assign candidate_diff[outcome*FTD_SM_W+:FTD_SM_W] = form[OUTCOME_FORMS-1];
        end

        // Take the first-level decisions and corrections of the radix-2 steps
        assign pick_0 = g_radix2[MID_0].u_first.pick_1;
        assign pick_1 = g_radix2[MID_1].u_first.pick_1;
        if (LOGMAP != 0) begin : g_logmap
          assign corr_0 = g_radix2[MID_0].u_first.g_logmap.correction;
          assign corr_1 = g_radix2[MID_1].u_first.g_logmap.correction;
        end else begin : g_maxlog
          assign corr_0 = '0;
          assign corr_1 = '0;
        end
        assign winner_0 = pick_0 ? metric_01 + gamma_01 : metric_00 + gamma_00;
        assign winner_1 = pick_1 ? metric_11 + gamma_11 : metric_10 + gamma_10;
        assign offset_0 = FTD_SM_W'(corr_0);
        assign offset_1 = FTD_SM_W'(corr_1);

        // Compare value that both units must see
        assign picked_diff = candidate_diff[{pick_0, pick_1}*FTD_SM_W+:FTD_SM_W];
        assign expected_compare = (picked_diff + offset_0) - offset_1;

        // Tie the radix-2 second compare to the expected value
        assign compare_form[0] = g_radix2[state].u_second.compare;
        assign compare_form[1] = (radix2_mid[MID_0*FTD_SM_W+:FTD_SM_W] -
            radix2_mid[MID_1*FTD_SM_W+:FTD_SM_W]) + second_diff;
        assign compare_form[2] = ((winner_0 + offset_0) - (winner_1 + offset_1)) + second_diff;
        assign compare_form[3] = (((winner_0 + offset_0) - winner_1) - offset_1) + second_diff;
        assign compare_form[4] = (((winner_0 - winner_1) + offset_0) - offset_1) + second_diff;
        assign compare_form[5] = (((winner_0 - winner_1) + offset_0) + second_diff) - offset_1;
        assign compare_form[6] = (((winner_0 - winner_1) + second_diff) + offset_0) - offset_1;
        assign compare_form[7] = expected_compare;

        for (genvar link = 0; link < COMPARE_FORMS - 1; link++) begin : g_compare_link
          assign steps_hold[STEP_COMPARE+link] = compare_form[link] == compare_form[link+1];
        end

        // First levels agree on decisions, winners and corrections
        assign steps_hold[STEP_FIRST_0] = u_radix4.first_pick[MID_0] == pick_0 &&
            u_radix4.first_selected[MID_0*FTD_SM_W+:FTD_SM_W] == winner_0 &&
            u_radix4.first_corr[MID_0*FTD_CORR_W+:FTD_CORR_W] == corr_0 &&
            radix2_mid[MID_0*FTD_SM_W+:FTD_SM_W] == winner_0 + offset_0;
        assign steps_hold[STEP_FIRST_1] = u_radix4.first_pick[MID_1] == pick_1 &&
            u_radix4.first_selected[MID_1*FTD_SM_W+:FTD_SM_W] == winner_1 &&
            u_radix4.first_corr[MID_1*FTD_CORR_W+:FTD_CORR_W] == corr_1 &&
            radix2_mid[MID_1*FTD_SM_W+:FTD_SM_W] == winner_1 + offset_1;

        // Radix-4 second level decodes its own picked compare value
        assign unit_outcome = u_radix4.g_second[state].outcome;
        assign unit_compare = (
            u_radix4.g_second[state].compare_vec[unit_outcome*FTD_SM_W+:FTD_SM_W] +
            FTD_SM_W'(u_radix4.first_corr[MID_0*FTD_CORR_W+:FTD_CORR_W])) -
            FTD_SM_W'(u_radix4.first_corr[MID_1*FTD_CORR_W+:FTD_CORR_W]);
        assign unit_sign = unit_compare[FTD_SM_W-1];
        assign steps_hold[STEP_UNIT_OUTCOME] = unit_outcome == {pick_0, pick_1};
        if (LOGMAP != 0) begin : g_logmap_decode
          assign steps_hold[STEP_SIGN] = u_radix4.g_second[state].g_logmap.sign == unit_sign;
          assign steps_hold[STEP_NEAR] = u_radix4.g_second[state].g_logmap.near == (unit_sign ?
              &unit_compare[FTD_SM_W-2-:NEAR_W] : ~|unit_compare[FTD_SM_W-2-:NEAR_W]);
          assign steps_hold[STEP_INDEX] = u_radix4.g_second[state].g_logmap.index ==
              (unit_compare[FTD_SISO_CORR_LSB+:FTD_SISO_CORR_IDX_W] ^
              {FTD_SISO_CORR_IDX_W{unit_sign}});
          assign steps_hold[STEP_SUM_0] = u_radix4.g_second[state].g_logmap.corrected_0 ==
              g_radix2[state].u_second.path_0;
          assign steps_hold[STEP_SUM_1] = u_radix4.g_second[state].g_logmap.corrected_1 ==
              g_radix2[state].u_second.path_1;
        end else begin : g_maxlog_decode
          assign steps_hold[STEP_SIGN]  = u_radix4.g_second[state].g_maxlog.sign == unit_sign;
          assign steps_hold[STEP_NEAR]  = 1'b1;
          assign steps_hold[STEP_INDEX] = 1'b1;
          assign steps_hold[STEP_SUM_0] = 1'b1;
          assign steps_hold[STEP_SUM_1] = 1'b1;
        end

        // Check the facts one by one, or take them as proved
        for (genvar step = 0; step < STEPS; step++) begin : g_check
          always_comb begin
            if (PROOF == PROOF_SECOND) begin
              assume (steps_hold[step]);
            end else if (PROOF == PROOF_FACTS) begin
              assert (steps_hold[step]);
            end
          end
        end
      end

      // Compare both levels bit for bit
      always_comb begin
        assert (radix4_mid == radix2_mid);
        if (PROOF == PROOF_SECOND) begin
          assert (radix4_next == radix2_next);
        end
      end
    end
  endgenerate

endmodule
