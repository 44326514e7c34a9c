// Lambda trees

module ftd_llr_lambda #(
    parameter LOGMAP = 1
) (
    clk,
    rst_n,
    ftd_eng_hold,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_llr_c2,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_csr_corr,
    ftd_siso_out_valid,
    ftd_siso_out_k,
    ftd_siso_out_alpha,
    ftd_siso_out_beta,
    ftd_siso_out_apri,
    ftd_siso_out_rs,
    ftd_siso_out_r1,
    ftd_siso_out_r2,
    ftd_siso_out_r3,
    ftd_siso_out_addr,
    ftd_siso_out_last,
    ftd_llr_lam_valid,
    ftd_llr_lam_zero,
    ftd_llr_lam_one,
    ftd_llr_lam_k,
    ftd_llr_lam_addr,
    ftd_llr_lam_apri,
    ftd_llr_lam_rs,
    ftd_llr_lam_hard,
    ftd_llr_lam_last
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_eng_hold;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  input wire ftd_llr_c2;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  input wire ftd_siso_out_valid;
  input wire [FTD_N_W-1:0] ftd_siso_out_k;
  input wire [FTD_SM_VEC_W-1:0] ftd_siso_out_alpha;
  input wire [FTD_SM_VEC_W-1:0] ftd_siso_out_beta;
  input wire [FTD_EXT_W-1:0] ftd_siso_out_apri;
  input wire [FTD_LLR_W-1:0] ftd_siso_out_rs;
  input wire [FTD_LLR_W-1:0] ftd_siso_out_r1;
  input wire [FTD_LLR_W-1:0] ftd_siso_out_r2;
  input wire [FTD_LLR_W-1:0] ftd_siso_out_r3;
  input wire [FTD_N_W-1:0] ftd_siso_out_addr;
  input wire ftd_siso_out_last;
  output wire ftd_llr_lam_valid;
  output wire [FTD_LAMBDA_W-1:0] ftd_llr_lam_zero;
  output wire [FTD_LAMBDA_W-1:0] ftd_llr_lam_one;
  output wire [FTD_N_W-1:0] ftd_llr_lam_k;
  output wire [FTD_N_W-1:0] ftd_llr_lam_addr;
  output wire [FTD_EXT_W-1:0] ftd_llr_lam_apri;
  output wire [FTD_LLR_W-1:0] ftd_llr_lam_rs;
  output wire [FTD_LLR_HARD_W-1:0] ftd_llr_lam_hard;
  output wire ftd_llr_lam_last;

  // Step fields carried beside the trees
  localparam integer SIDE_W = 1 + 2 * FTD_N_W + FTD_EXT_W + FTD_LLR_W + FTD_LLR_HARD_W;
  localparam integer STAGES = 7;
  localparam integer NODES = FTD_STATES - 1;
  localparam integer HEAP_W = (2 * FTD_STATES - 1) * FTD_LAMBDA_W;

  // Input stage
  reg valid_s0;
  reg [FTD_N_W-1:0] k_s0;
  reg [FTD_SM_VEC_W-1:0] alpha_s0;
  reg [FTD_SM_VEC_W-1:0] beta_s0;
  reg [FTD_EXT_W-1:0] apri_s0;
  reg [FTD_LLR_W-1:0] rs_s0;
  reg [FTD_LLR_W-1:0] r1_s0;
  reg [FTD_LLR_W-1:0] r2_s0;
  reg [FTD_LLR_W-1:0] r3_s0;
  reg [FTD_N_W-1:0] addr_s0;
  reg last_s0;

  // Branch stages
  reg [FTD_LABELS_W-1:0] labels;
  wire [FTD_APRI_SUM_W-1:0] apri_sum_s0;
  wire [FTD_SM_VEC_W-1:0] alpha_rel;
  wire [FTD_SM_VEC_W-1:0] beta_rel;
  wire [FTD_BM_W-1:0] u_value;
  wire [FTD_BM_W-1:0] p1_value;
  wire [FTD_BM_W-1:0] p2_value;
  wire [FTD_BM_W-1:0] p3_value;
  wire [FTD_BRANCHES*FTD_LLR_AB_W-1:0] ab_next;
  wire [FTD_BRANCHES*FTD_BM_W-1:0] gamma_next;
  reg [FTD_BRANCHES*FTD_LLR_AB_W-1:0] ab_s1;
  reg [FTD_BRANCHES*FTD_BM_W-1:0] gamma_s1;
  wire [FTD_STATES*FTD_LAMBDA_W-1:0] leaf_zero_next;
  wire [FTD_STATES*FTD_LAMBDA_W-1:0] leaf_one_next;

  // Trees, root at node 0 and state s at leaf NODES + s
  reg [HEAP_W-1:0] heap_zero;
  reg [HEAP_W-1:0] heap_one;
  wire [NODES*FTD_LAMBDA_W-1:0] node_zero_next;
  wire [NODES*FTD_LAMBDA_W-1:0] node_one_next;

  // Side band, stage s at slice s - 1
  reg [STAGES-1:1] valid_pipe;
  reg [SIDE_W*(STAGES-1)-1:0] side_pipe;
  wire [SIDE_W-1:0] side_s0;
  wire [FTD_LLR_HARD_W-1:0] hard_s0;

  // Capture the step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else if (!ftd_eng_hold) begin
      valid_s0 <= ftd_siso_out_valid;
    end
  end

  always @(posedge clk) begin
    if (ftd_siso_out_valid && !ftd_eng_hold) begin
      k_s0 <= ftd_siso_out_k;
      alpha_s0 <= ftd_siso_out_alpha;
      beta_s0 <= ftd_siso_out_beta;
      apri_s0 <= ftd_siso_out_apri;
      rs_s0 <= ftd_siso_out_rs;
      r1_s0 <= ftd_siso_out_r1;
      r2_s0 <= ftd_siso_out_r2;
      r3_s0 <= ftd_siso_out_r3;
      addr_s0 <= ftd_siso_out_addr;
      last_s0 <= ftd_siso_out_last;
    end
  end

  // Hold the labels of the half's constituent
  // A register here keeps the constituent select off the 32 branch metrics.
  always @(posedge clk) begin
    if (ftd_seq_half_start) begin
      labels <= ftd_seq_half_c2 ? ftd_csr_labels_b : ftd_csr_labels_a;
    end
  end

  // Add the systematic LLR in constituent 1 only
  assign apri_sum_s0 = {apri_s0[FTD_EXT_W-1], apri_s0} +
      (ftd_llr_c2 ? {FTD_APRI_SUM_W{1'b0}} :
                    {{(FTD_APRI_SUM_W - FTD_LLR_W) {rs_s0[FTD_LLR_W-1]}}, rs_s0});

  // Sign-extend the step values once
  assign u_value = {{(FTD_BM_W - FTD_APRI_SUM_W) {apri_sum_s0[FTD_APRI_SUM_W-1]}}, apri_sum_s0};
  assign p1_value = {{(FTD_BM_W - FTD_LLR_W) {r1_s0[FTD_LLR_W-1]}}, r1_s0};
  assign p2_value = {{(FTD_BM_W - FTD_LLR_W) {r2_s0[FTD_LLR_W-1]}}, r2_s0};
  assign p3_value = {{(FTD_BM_W - FTD_LLR_W) {r3_s0[FTD_LLR_W-1]}}, r3_s0};

  genvar state;
  genvar branch;
  genvar node;
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_state
      // Take both metrics relative to state 0
      assign alpha_rel[FTD_SM_W*state+:FTD_SM_W] =
          alpha_s0[FTD_SM_W*state+:FTD_SM_W] - alpha_s0[0+:FTD_SM_W];
      assign beta_rel[FTD_SM_W*state+:FTD_SM_W] =
          beta_s0[FTD_SM_W*state+:FTD_SM_W] - beta_s0[0+:FTD_SM_W];
    end

    for (branch = 0; branch < FTD_BRANCHES; branch = branch + 1) begin : g_branch
      localparam integer SOURCE = branch / 2;
      localparam integer TARGET = (2 * SOURCE) % FTD_STATES + branch % 2;
      wire [FTD_LABEL_W-1:0] label;
      wire [FTD_SM_W-1:0] alpha_source;
      wire [FTD_SM_W-1:0] beta_target;
      wire [FTD_BM_W-1:0] term_u;
      wire [FTD_BM_W-1:0] term_p1;
      wire [FTD_BM_W-1:0] term_p2;
      wire [FTD_BM_W-1:0] term_p3;

      // Add the two relative metrics of the branch
      assign alpha_source = alpha_rel[FTD_SM_W*SOURCE+:FTD_SM_W];
      assign beta_target = beta_rel[FTD_SM_W*TARGET+:FTD_SM_W];
      assign ab_next[FTD_LLR_AB_W*branch+:FTD_LLR_AB_W] =
          {alpha_source[FTD_SM_W-1], alpha_source} + {beta_target[FTD_SM_W-1], beta_target};

      // Sign each term by its label bit
      assign label = labels[FTD_LABEL_W*branch+:FTD_LABEL_W];
      assign term_u = label[FTD_LABEL_U] ? -u_value : u_value;
      assign term_p1 = label[FTD_LABEL_P1] ? -p1_value : p1_value;
      assign term_p2 = label[FTD_LABEL_P2] ? -p2_value : p2_value;
      assign term_p3 = label[FTD_LABEL_P3] ? -p3_value : p3_value;
      assign gamma_next[FTD_BM_W*branch+:FTD_BM_W] = term_u + term_p1 + term_p2 + term_p3;
    end

    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_leaf
      wire [FTD_LLR_AB_W-1:0] ab_zero;
      wire [FTD_LLR_AB_W-1:0] ab_one;
      wire [FTD_BM_W-1:0] gamma_zero;
      wire [FTD_BM_W-1:0] gamma_one;
      wire [FTD_LAMBDA_W-1:0] z_zero;
      wire [FTD_LAMBDA_W-1:0] z_one;
      wire swap;

      assign ab_zero = ab_s1[FTD_LLR_AB_W*(2*state)+:FTD_LLR_AB_W];
      assign ab_one = ab_s1[FTD_LLR_AB_W*(2*state+1)+:FTD_LLR_AB_W];
      assign gamma_zero = gamma_s1[FTD_BM_W*(2*state)+:FTD_BM_W];
      assign gamma_one = gamma_s1[FTD_BM_W*(2*state+1)+:FTD_BM_W];

      // Form the branch sums
      assign z_zero = {ab_zero[FTD_LLR_AB_W-1], ab_zero} +
          {{(FTD_LAMBDA_W - FTD_BM_W) {gamma_zero[FTD_BM_W-1]}}, gamma_zero};
      assign z_one = {ab_one[FTD_LLR_AB_W-1], ab_one} +
          {{(FTD_LAMBDA_W - FTD_BM_W) {gamma_one[FTD_BM_W-1]}}, gamma_one};

      // Sort the two branches of the state by input bit
      assign swap = labels[FTD_LABEL_W*(2*state)+FTD_LABEL_U];
      assign leaf_zero_next[FTD_LAMBDA_W*state+:FTD_LAMBDA_W] = swap ? z_one : z_zero;
      assign leaf_one_next[FTD_LAMBDA_W*state+:FTD_LAMBDA_W] = swap ? z_zero : z_one;
    end

    for (node = 0; node < NODES; node = node + 1) begin : g_node
      ftd_llr_maxstar #(
          .LOGMAP(LOGMAP)
      ) u_zero (
          .ftd_csr_corr(ftd_csr_corr),
          .x0(heap_zero[FTD_LAMBDA_W*(2*node+1)+:FTD_LAMBDA_W]),
          .x1(heap_zero[FTD_LAMBDA_W*(2*node+2)+:FTD_LAMBDA_W]),
          .result(node_zero_next[FTD_LAMBDA_W*node+:FTD_LAMBDA_W])
      );

      ftd_llr_maxstar #(
          .LOGMAP(LOGMAP)
      ) u_one (
          .ftd_csr_corr(ftd_csr_corr),
          .x0(heap_one[FTD_LAMBDA_W*(2*node+1)+:FTD_LAMBDA_W]),
          .x1(heap_one[FTD_LAMBDA_W*(2*node+2)+:FTD_LAMBDA_W]),
          .result(node_one_next[FTD_LAMBDA_W*node+:FTD_LAMBDA_W])
      );
    end
  endgenerate

  // Register branch sums, leaves and tree levels
  always @(posedge clk) begin
    if (!ftd_eng_hold) begin
      ab_s1 <= ab_next;
      gamma_s1 <= gamma_next;
      heap_zero <= {leaf_zero_next, node_zero_next};
      heap_one <= {leaf_one_next, node_one_next};
    end
  end

  // Carry the step fields
  assign hard_s0 = {rs_s0[FTD_LLR_W-1], r1_s0[FTD_LLR_W-1], r2_s0[FTD_LLR_W-1], r3_s0[FTD_LLR_W-1]};
  assign side_s0 = {last_s0, k_s0, addr_s0, apri_s0, rs_s0, hard_s0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(STAGES - 1) {1'b0}};
    end else if (!ftd_eng_hold) begin
      valid_pipe <= {valid_pipe[STAGES-2:1], valid_s0};
    end
  end

  always @(posedge clk) begin
    if (!ftd_eng_hold) begin
      side_pipe <= {side_pipe[SIDE_W*(STAGES-2)-1:0], side_s0};
    end
  end

  assign ftd_llr_lam_valid = valid_pipe[STAGES-1];
  assign ftd_llr_lam_zero = heap_zero[0+:FTD_LAMBDA_W];
  assign ftd_llr_lam_one = heap_one[0+:FTD_LAMBDA_W];
  assign {ftd_llr_lam_last, ftd_llr_lam_k, ftd_llr_lam_addr, ftd_llr_lam_apri, ftd_llr_lam_rs,
          ftd_llr_lam_hard} = side_pipe[SIDE_W*(STAGES-2)+:SIDE_W];

endmodule
