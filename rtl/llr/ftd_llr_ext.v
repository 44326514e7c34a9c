// Extrinsic and decision

module ftd_llr_ext #(
    parameter LOGMAP = 1
) (
    clk,
    rst_n,
    ftd_eng_hold,
    ftd_llr_c2,
    ftd_csr_kappa,
    ftd_seq_half_start,
    ftd_llr_lam_valid,
    ftd_llr_lam_zero,
    ftd_llr_lam_one,
    ftd_llr_lam_k,
    ftd_llr_lam_addr,
    ftd_llr_lam_apri,
    ftd_llr_lam_rs,
    ftd_llr_lam_hard,
    ftd_llr_lam_last,
    ftd_llr_hd_valid,
    ftd_llr_hd_k,
    ftd_llr_hd_data,
    ftd_llr_xw_valid,
    ftd_llr_xw_addr,
    ftd_llr_xw_data,
    ftd_llr_xw_last,
    ftd_llr_min_abs
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_eng_hold;
  input wire ftd_llr_c2;
  input wire [FTD_KAPPA_W-1:0] ftd_csr_kappa;
  input wire ftd_seq_half_start;
  input wire ftd_llr_lam_valid;
  input wire [FTD_LAMBDA_W-1:0] ftd_llr_lam_zero;
  input wire [FTD_LAMBDA_W-1:0] ftd_llr_lam_one;
  input wire [FTD_N_W-1:0] ftd_llr_lam_k;
  input wire [FTD_N_W-1:0] ftd_llr_lam_addr;
  input wire [FTD_EXT_W-1:0] ftd_llr_lam_apri;
  input wire [FTD_LLR_W-1:0] ftd_llr_lam_rs;
  input wire [FTD_LLR_HARD_W-1:0] ftd_llr_lam_hard;
  input wire ftd_llr_lam_last;
  output wire ftd_llr_hd_valid;
  output wire [FTD_N_W-1:0] ftd_llr_hd_k;
  output wire [FTD_LLR_RO_W-1:0] ftd_llr_hd_data;
  output wire ftd_llr_xw_valid;
  output wire [FTD_N_W-1:0] ftd_llr_xw_addr;
  output wire [FTD_EXT_W-1:0] ftd_llr_xw_data;
  output wire ftd_llr_xw_last;
  output wire [FTD_LLR_MIN_W-1:0] ftd_llr_min_abs;

  // Stages from s7 follow the trees, and max-log adds three for the scaling
  localparam integer FIRST = 7;
  localparam integer LAST = (LOGMAP != 0) ? 10 : 13;
  localparam integer TAG_W = 1 + FTD_N_W;
  localparam integer HALF_STAGE = 8;
  localparam integer ABS_STAGE = 9;
  localparam integer SCALE_STAGE = 11;
  localparam integer RS_LAST = (LOGMAP != 0) ? HALF_STAGE : SCALE_STAGE;
  localparam [FTD_LLR_MIN_W-1:0] MIN_START = {FTD_LLR_MIN_W{1'b1}};

  // Step fields, stage s at slice s - FIRST
  reg [LAST:FIRST] valid_pipe;
  reg [TAG_W*(LAST-FIRST+1)-1:0] tag_pipe;
  reg [FTD_LLR_W*(RS_LAST-FIRST+1)-1:0] rs_pipe;
  reg [FTD_EXT_W-1:0] apri_s7;
  reg [FTD_EXT_W-1:0] apri_s8;
  wire [FTD_LLR_W-1:0] rs_s8;

  reg [FTD_DELTA_W-1:0] delta_s7;
  reg [FTD_N_W-1:0] k_s7;
  reg [FTD_LLR_HARD_W-1:0] hard_s7;
  reg [FTD_LLR_L_W-1:0] llr_s8;
  reg [FTD_LLR_EXT_W-1:0] ext_s9;
  reg [FTD_LLR_MIN_W-1:0] abs_s9;
  reg [FTD_LLR_MIN_W-1:0] min_abs;
  wire [FTD_LLR_EXT_W-1:0] ext_clip;
  reg [FTD_EXT_W-1:0] write_last;

  wire [FTD_DELTA_W-1:0] delta_next;
  wire [FTD_LLR_L_W-1:0] halved_s7;
  wire [FTD_LLR_EXT_W-1:0] llr_wide_s8;
  wire [FTD_LLR_EXT_W-1:0] apri_wide_s8;
  wire [FTD_LLR_EXT_W-1:0] rs_wide_s8;
  wire [FTD_LLR_EXT_W-1:0] rs_term_s8;
  wire [FTD_LLR_EXT_W-1:0] ext_next;
  wire [FTD_LLR_MIN_W-1:0] abs_next;
  wire [FTD_LLR_EXT_W-1:0] kappa_pos;
  wire [FTD_LLR_EXT_W-1:0] kappa_neg;
  wire over;
  wire under;
  wire [FTD_EXT_W-1:0] write_next;

  // Carry the step fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(LAST - FIRST + 1) {1'b0}};
    end else if (!ftd_eng_hold) begin
      valid_pipe <= {valid_pipe[LAST-1:FIRST], ftd_llr_lam_valid};
    end
  end

  always @(posedge clk) begin
    if (!ftd_eng_hold) begin
      tag_pipe <= {tag_pipe[TAG_W*(LAST-FIRST)-1:0], ftd_llr_lam_last, ftd_llr_lam_addr};
      rs_pipe  <= {rs_pipe[FTD_LLR_W*(RS_LAST-FIRST)-1:0], ftd_llr_lam_rs};
      apri_s7  <= ftd_llr_lam_apri;
      apri_s8  <= apri_s7;
    end
  end

  assign rs_s8 = rs_pipe[FTD_LLR_W*(HALF_STAGE-FIRST)+:FTD_LLR_W];

  // Subtract the two lambdas
  assign delta_next = {ftd_llr_lam_zero[FTD_LAMBDA_W-1], ftd_llr_lam_zero} -
      {ftd_llr_lam_one[FTD_LAMBDA_W-1], ftd_llr_lam_one};

  always @(posedge clk) begin
    if (!ftd_eng_hold) begin
      delta_s7 <= delta_next;
      k_s7 <= ftd_llr_lam_k;
      hard_s7 <= ftd_llr_lam_hard;
    end
  end

  // Decide, zero counting as a one
  assign ftd_llr_hd_valid = valid_pipe[FIRST];
  assign ftd_llr_hd_k = k_s7;
  assign ftd_llr_hd_data = {delta_s7[FTD_DELTA_W-1] || (delta_s7 == {FTD_DELTA_W{1'b0}}), hard_s7};

  // Halve toward zero by correcting the floor of odd negative values
  assign halved_s7 = delta_s7[FTD_DELTA_W-1:1] +
      {{(FTD_LLR_L_W - 1) {1'b0}}, delta_s7[FTD_DELTA_W-1] & delta_s7[0]};

  always @(posedge clk) begin
    if (!ftd_eng_hold) begin
      llr_s8 <= halved_s7;
    end
  end

  // Remove the a-priori, and in max-log constituent 1 the systematic LLR too
  assign llr_wide_s8 = {llr_s8[FTD_LLR_L_W-1], llr_s8};
  assign apri_wide_s8 = {{(FTD_LLR_EXT_W - FTD_EXT_W) {apri_s8[FTD_EXT_W-1]}}, apri_s8};
  assign rs_wide_s8 = {{(FTD_LLR_EXT_W - FTD_LLR_W) {rs_s8[FTD_LLR_W-1]}}, rs_s8};
  assign rs_term_s8 = (LOGMAP == 0 && !ftd_llr_c2) ? rs_wide_s8 : {FTD_LLR_EXT_W{1'b0}};
  assign ext_next = llr_wide_s8 - apri_wide_s8 - rs_term_s8;
  assign abs_next = llr_s8[FTD_LLR_L_W-1] ? -llr_s8 : llr_s8;

  always @(posedge clk) begin
    if (!ftd_eng_hold) begin
      ext_s9 <= ext_next;
      abs_s9 <= abs_next;
    end
  end

  // Track the smallest magnitude of the half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_abs <= MIN_START;
    end else if (ftd_seq_half_start) begin
      min_abs <= MIN_START;
    end else if (!ftd_eng_hold && valid_pipe[ABS_STAGE] && abs_s9 < min_abs) begin
      min_abs <= abs_s9;
    end
  end

  assign ftd_llr_min_abs = min_abs;

  generate
    if (LOGMAP == 0) begin : g_scale
      reg negative_s10;
      reg [FTD_LLR_MAG_W-1:0] magnitude_s10;
      reg negative_s11;
      reg [FTD_LLR_MAG_W-1:0] scaled_s11;
      wire [FTD_LLR_MAG_W-1:0] magnitude_next;
      wire [FTD_LLR_EXT_W:0] triple_next;
      wire [1:0] unused_fraction;
      wire [FTD_LLR_EXT_W-1:0] scaled_wide;
      wire [FTD_LLR_EXT_W-1:0] base;
      wire [FTD_LLR_W-1:0] rs_s11;
      reg [FTD_LLR_EXT_W-1:0] ext_s12;
      localparam [FTD_LLR_EXT_W:0] ROUND_HALF = 2;

      // Scale the magnitude by three quarters, rounding half away from zero
      assign magnitude_next = ext_s9[FTD_LLR_EXT_W-1] ? -ext_s9[FTD_LLR_MAG_W-1:0] :
          ext_s9[FTD_LLR_MAG_W-1:0];
      assign triple_next = {1'b0, magnitude_s10, 1'b0} + {2'b00, magnitude_s10} + ROUND_HALF;

      assign unused_fraction = triple_next[1:0];

      always @(posedge clk) begin
        if (!ftd_eng_hold) begin
          negative_s10 <= ext_s9[FTD_LLR_EXT_W-1];
          magnitude_s10 <= magnitude_next;
          negative_s11 <= negative_s10;
          scaled_s11 <= triple_next[FTD_LLR_MAG_W+1:2];
        end
      end

      // Restore the sign and add back the systematic LLR
      assign rs_s11 = rs_pipe[FTD_LLR_W*(SCALE_STAGE-FIRST)+:FTD_LLR_W];
      assign scaled_wide = {1'b0, scaled_s11};
      assign base = ftd_llr_c2 ? {FTD_LLR_EXT_W{1'b0}} :
          {{(FTD_LLR_EXT_W - FTD_LLR_W) {rs_s11[FTD_LLR_W-1]}}, rs_s11};

      always @(posedge clk) begin
        if (!ftd_eng_hold) begin
          ext_s12 <= negative_s11 ? base - scaled_wide : base + scaled_wide;
        end
      end

      assign ext_clip = ext_s12;
    end else begin : g_plain
      assign ext_clip = ext_s9;
    end
  endgenerate

  // Clip to kappa
  assign kappa_pos = {{(FTD_LLR_EXT_W - FTD_KAPPA_W) {1'b0}}, ftd_csr_kappa};
  assign kappa_neg = -kappa_pos;
  assign over = $signed(ext_clip) > $signed(kappa_pos);
  assign under = $signed(ext_clip) < $signed(kappa_neg);
  assign write_next = over ? kappa_pos[FTD_EXT_W-1:0] :
      under ? kappa_neg[FTD_EXT_W-1:0] : ext_clip[FTD_EXT_W-1:0];

  always @(posedge clk) begin
    if (!ftd_eng_hold) begin
      write_last <= write_next;
    end
  end

  assign ftd_llr_xw_valid = valid_pipe[LAST];
  assign ftd_llr_xw_addr  = tag_pipe[TAG_W*(LAST-FIRST)+:FTD_N_W];
  assign ftd_llr_xw_data  = write_last;
  assign ftd_llr_xw_last  = valid_pipe[LAST] && tag_pipe[TAG_W*(LAST-FIRST)+FTD_N_W];

endmodule
