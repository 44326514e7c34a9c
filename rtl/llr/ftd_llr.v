// Engine output stage

module ftd_llr #(
    parameter LOGMAP = 1,
    parameter RADIX  = 2
) (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_csr_corr,
    ftd_csr_kappa,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_crc_en,
    ftd_csr_crc_wide,
    ftd_csr_crc_poly,
    ftd_csr_crc_init,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_dec_bank,
    ftd_eng_abandoned,
    ftd_eng_hold,
    ftd_siso_out_valid,
    ftd_siso_out_k,
    ftd_siso_out_alpha,
    ftd_siso_out_beta,
    ftd_siso_out_apri,
    ftd_siso_out_rs,
    ftd_siso_out_r1,
    ftd_siso_out_r2,
    ftd_siso_out_r3,
    ftd_siso_out_tx,
    ftd_siso_out_addr,
    ftd_siso_out_single,
    ftd_siso_out_last,
    ftd_llr_xw_valid,
    ftd_llr_xw_addr,
    ftd_llr_xw_data,
    ftd_llr_half_done,
    ftd_llr_min_abs,
    ftd_llr_crc_pass,
    ftd_llr_errors,
    ftd_out_dec_addr,
    ftd_out_dec_bank,
    ftd_eng_dec_data
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  localparam integer STEPS = RADIX / 2;

  input wire clk;
  input wire rst_n;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  input wire [FTD_KAPPA_W-1:0] ftd_csr_kappa;
  input wire [FTD_PUNCT_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire ftd_csr_crc_en;
  input wire ftd_csr_crc_wide;
  input wire [FTD_CRC_W-1:0] ftd_csr_crc_poly;
  input wire [FTD_CRC_W-1:0] ftd_csr_crc_init;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  input wire ftd_seq_dec_bank;
  input wire ftd_eng_abandoned;
  input wire ftd_eng_hold;
  input wire ftd_siso_out_valid;
  input wire [FTD_N_W-1:0] ftd_siso_out_k;
  input wire [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_alpha;
  input wire [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_beta;
  input wire [STEPS*FTD_EXT_W-1:0] ftd_siso_out_apri;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_rs;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r1;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r2;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r3;
  // The transmitted flags are rebuilt from the puncture masks in natural
  // order, which keeps the reorder buffer at five bits per step. The port is
  // checked against them by the bound assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [STEPS*FTD_LLR_HARD_W-1:0] ftd_siso_out_tx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [STEPS*FTD_N_W-1:0] ftd_siso_out_addr;
  input wire ftd_siso_out_single;
  input wire ftd_siso_out_last;
  output wire [STEPS-1:0] ftd_llr_xw_valid;
  output wire [STEPS*FTD_N_W-1:0] ftd_llr_xw_addr;
  output wire [STEPS*FTD_EXT_W-1:0] ftd_llr_xw_data;
  output reg ftd_llr_half_done;
  output wire [FTD_LLR_MIN_W-1:0] ftd_llr_min_abs;
  output wire ftd_llr_crc_pass;
  output wire [FTD_LLR_ERR_W-1:0] ftd_llr_errors;
  input wire [FTD_DEC_ADDR_W-1:0] ftd_out_dec_addr;
  input wire ftd_out_dec_bank;
  output wire [FTD_DEC_WORD_W-1:0] ftd_eng_dec_data;

  // Half context
  reg ftd_llr_c2;
  reg ftd_llr_bank;
  reg ext_final;
  reg check_final;
  reg done_sent;
  wire hold;
  wire ftd_llr_ext_xw_valid;
  wire done_next;

  // Trees to extrinsic, low step of a pair
  wire ftd_llr_lam_valid;
  wire [FTD_LAMBDA_W-1:0] ftd_llr_lam_zero;
  wire [FTD_LAMBDA_W-1:0] ftd_llr_lam_one;
  wire [FTD_N_W-1:0] ftd_llr_lam_k;
  wire [FTD_N_W-1:0] ftd_llr_lam_addr;
  wire [FTD_EXT_W-1:0] ftd_llr_lam_apri;
  wire [FTD_LLR_W-1:0] ftd_llr_lam_rs;
  wire [FTD_LLR_HARD_W-1:0] ftd_llr_lam_hard;
  wire ftd_llr_lam_last;
  wire [FTD_N_W-1:0] ext_xw_addr;
  wire [FTD_EXT_W-1:0] ext_xw_data;
  wire [FTD_LLR_MIN_W-1:0] ext_min_abs;

  // Decisions, reordered and packed
  wire ftd_llr_hd_valid;
  wire [FTD_N_W-1:0] ftd_llr_hd_k;
  wire [FTD_LLR_RO_W-1:0] ftd_llr_hd_data;
  wire ftd_llr_xw_last;
  wire ftd_llr_ro_in_valid;
  wire [STEPS*FTD_LLR_RO_W-1:0] ftd_llr_ro_in_data;
  wire ftd_llr_ro_out_valid;
  wire [STEPS*FTD_LLR_RO_W-1:0] ftd_llr_ro_out_data;
  wire ftd_llr_dw_valid;
  wire [FTD_LLR_DEC_RAM_ADDR_W-1:0] ftd_llr_dw_addr;
  wire [FTD_DEC_WORD_W-1:0] ftd_llr_dw_data;
  wire ftd_llr_check_done;

  // Latch the constituent and bank of the half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_c2   <= 1'b0;
      ftd_llr_bank <= 1'b0;
    end else if (ftd_seq_half_start) begin
      ftd_llr_c2   <= ftd_seq_half_c2;
      ftd_llr_bank <= ftd_seq_dec_bank;
    end
  end

  ftd_llr_lambda #(
      .LOGMAP(LOGMAP)
  ) u_lambda (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_eng_hold(hold),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_seq_half_c2(ftd_seq_half_c2),
      .ftd_llr_c2(ftd_llr_c2),
      .ftd_csr_labels_a(ftd_csr_labels_a),
      .ftd_csr_labels_b(ftd_csr_labels_b),
      .ftd_csr_corr(ftd_csr_corr),
      .ftd_siso_out_valid(ftd_siso_out_valid),
      .ftd_siso_out_k(ftd_siso_out_k),
      .ftd_siso_out_alpha(ftd_siso_out_alpha[0+:FTD_SM_VEC_W]),
      .ftd_siso_out_beta(ftd_siso_out_beta[0+:FTD_SM_VEC_W]),
      .ftd_siso_out_apri(ftd_siso_out_apri[0+:FTD_EXT_W]),
      .ftd_siso_out_rs(ftd_siso_out_rs[0+:FTD_LLR_W]),
      .ftd_siso_out_r1(ftd_siso_out_r1[0+:FTD_LLR_W]),
      .ftd_siso_out_r2(ftd_siso_out_r2[0+:FTD_LLR_W]),
      .ftd_siso_out_r3(ftd_siso_out_r3[0+:FTD_LLR_W]),
      .ftd_siso_out_addr(ftd_siso_out_addr[0+:FTD_N_W]),
      .ftd_siso_out_last(ftd_siso_out_last),
      .ftd_llr_lam_valid(ftd_llr_lam_valid),
      .ftd_llr_lam_zero(ftd_llr_lam_zero),
      .ftd_llr_lam_one(ftd_llr_lam_one),
      .ftd_llr_lam_k(ftd_llr_lam_k),
      .ftd_llr_lam_addr(ftd_llr_lam_addr),
      .ftd_llr_lam_apri(ftd_llr_lam_apri),
      .ftd_llr_lam_rs(ftd_llr_lam_rs),
      .ftd_llr_lam_hard(ftd_llr_lam_hard),
      .ftd_llr_lam_last(ftd_llr_lam_last)
  );

  ftd_llr_ext #(
      .LOGMAP(LOGMAP)
  ) u_ext (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_eng_hold(hold),
      .ftd_llr_c2(ftd_llr_c2),
      .ftd_csr_kappa(ftd_csr_kappa),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_llr_lam_valid(ftd_llr_lam_valid),
      .ftd_llr_lam_zero(ftd_llr_lam_zero),
      .ftd_llr_lam_one(ftd_llr_lam_one),
      .ftd_llr_lam_k(ftd_llr_lam_k),
      .ftd_llr_lam_addr(ftd_llr_lam_addr),
      .ftd_llr_lam_apri(ftd_llr_lam_apri),
      .ftd_llr_lam_rs(ftd_llr_lam_rs),
      .ftd_llr_lam_hard(ftd_llr_lam_hard),
      .ftd_llr_lam_last(ftd_llr_lam_last),
      .ftd_llr_hd_valid(ftd_llr_hd_valid),
      .ftd_llr_hd_k(ftd_llr_hd_k),
      .ftd_llr_hd_data(ftd_llr_hd_data),
      .ftd_llr_xw_valid(ftd_llr_ext_xw_valid),
      .ftd_llr_xw_addr(ext_xw_addr),
      .ftd_llr_xw_data(ext_xw_data),
      .ftd_llr_xw_last(ftd_llr_xw_last),
      .ftd_llr_min_abs(ext_min_abs)
  );

  generate
    if (RADIX == 2) begin : g_radix2
      // Pair controls exist at radix-4 only
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_pair;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_pair = ftd_eng_hold ^ ftd_siso_out_single;
      assign hold = 1'b0;

      // Drop the writes of an abandoned frame
      assign ftd_llr_xw_valid = ftd_llr_ext_xw_valid && !ftd_eng_abandoned;
      assign ftd_llr_xw_addr = ext_xw_addr;
      assign ftd_llr_xw_data = ext_xw_data;
      assign ftd_llr_min_abs = ext_min_abs;

      // Reorder constituent-1 decisions only
      assign ftd_llr_ro_in_valid = ftd_llr_hd_valid && !ftd_llr_c2;
      assign ftd_llr_ro_in_data = ftd_llr_hd_data;
    end else begin : g_radix4
      wire high_valid;
      wire high_lam_valid;
      wire [FTD_LAMBDA_W-1:0] high_lam_zero;
      wire [FTD_LAMBDA_W-1:0] high_lam_one;
      wire [FTD_N_W-1:0] high_lam_k;
      wire [FTD_N_W-1:0] high_lam_addr;
      wire [FTD_EXT_W-1:0] high_lam_apri;
      wire [FTD_LLR_W-1:0] high_lam_rs;
      wire [FTD_LLR_HARD_W-1:0] high_lam_hard;
      wire high_lam_last;
      wire high_xw_valid;
      wire [FTD_N_W-1:0] high_xw_addr;
      wire [FTD_EXT_W-1:0] high_xw_data;
      wire [FTD_LLR_MIN_W-1:0] high_min_abs;
      reg [FTD_LLR_MIN_W-1:0] merged_min_abs;
      wire [FTD_LLR_RO_W-1:0] high_hd_data;
      // The low step carries the index and the last flag of the pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire high_hd_valid;
      wire [FTD_N_W-1:0] high_hd_k;
      wire high_xw_last;
      wire unused_high;
      /* verilator lint_on UNUSEDSIGNAL */

      // Hold the trees, the extrinsic stages and the write outputs
      // The reorder read, the CRC and the decision RAM run on through a hold,
      // because they feed no extrinsic write.
      assign hold = ftd_eng_hold;

      // Leave the high step out of a single pair
      assign high_valid = ftd_siso_out_valid && !ftd_siso_out_single;
      assign unused_high = ^{high_hd_valid, high_hd_k, high_xw_last};

      // Second tree and extrinsic for step 2j + 1
      ftd_llr_lambda #(
          .LOGMAP(LOGMAP)
      ) u_lambda_high (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_eng_hold(hold),
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_seq_half_c2(ftd_seq_half_c2),
          .ftd_llr_c2(ftd_llr_c2),
          .ftd_csr_labels_a(ftd_csr_labels_a),
          .ftd_csr_labels_b(ftd_csr_labels_b),
          .ftd_csr_corr(ftd_csr_corr),
          .ftd_siso_out_valid(high_valid),
          .ftd_siso_out_k(ftd_siso_out_k),
          .ftd_siso_out_alpha(ftd_siso_out_alpha[FTD_SM_VEC_W+:FTD_SM_VEC_W]),
          .ftd_siso_out_beta(ftd_siso_out_beta[FTD_SM_VEC_W+:FTD_SM_VEC_W]),
          .ftd_siso_out_apri(ftd_siso_out_apri[FTD_EXT_W+:FTD_EXT_W]),
          .ftd_siso_out_rs(ftd_siso_out_rs[FTD_LLR_W+:FTD_LLR_W]),
          .ftd_siso_out_r1(ftd_siso_out_r1[FTD_LLR_W+:FTD_LLR_W]),
          .ftd_siso_out_r2(ftd_siso_out_r2[FTD_LLR_W+:FTD_LLR_W]),
          .ftd_siso_out_r3(ftd_siso_out_r3[FTD_LLR_W+:FTD_LLR_W]),
          .ftd_siso_out_addr(ftd_siso_out_addr[FTD_N_W+:FTD_N_W]),
          .ftd_siso_out_last(1'b0),
          .ftd_llr_lam_valid(high_lam_valid),
          .ftd_llr_lam_zero(high_lam_zero),
          .ftd_llr_lam_one(high_lam_one),
          .ftd_llr_lam_k(high_lam_k),
          .ftd_llr_lam_addr(high_lam_addr),
          .ftd_llr_lam_apri(high_lam_apri),
          .ftd_llr_lam_rs(high_lam_rs),
          .ftd_llr_lam_hard(high_lam_hard),
          .ftd_llr_lam_last(high_lam_last)
      );

      ftd_llr_ext #(
          .LOGMAP(LOGMAP)
      ) u_ext_high (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_eng_hold(hold),
          .ftd_llr_c2(ftd_llr_c2),
          .ftd_csr_kappa(ftd_csr_kappa),
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_llr_lam_valid(high_lam_valid),
          .ftd_llr_lam_zero(high_lam_zero),
          .ftd_llr_lam_one(high_lam_one),
          .ftd_llr_lam_k(high_lam_k),
          .ftd_llr_lam_addr(high_lam_addr),
          .ftd_llr_lam_apri(high_lam_apri),
          .ftd_llr_lam_rs(high_lam_rs),
          .ftd_llr_lam_hard(high_lam_hard),
          .ftd_llr_lam_last(high_lam_last),
          .ftd_llr_hd_valid(high_hd_valid),
          .ftd_llr_hd_k(high_hd_k),
          .ftd_llr_hd_data(high_hd_data),
          .ftd_llr_xw_valid(high_xw_valid),
          .ftd_llr_xw_addr(high_xw_addr),
          .ftd_llr_xw_data(high_xw_data),
          .ftd_llr_xw_last(high_xw_last),
          .ftd_llr_min_abs(high_min_abs)
      );

      // Drop the writes of an abandoned frame
      assign ftd_llr_xw_valid = {high_xw_valid, ftd_llr_ext_xw_valid} & {STEPS{!ftd_eng_abandoned}};
      assign ftd_llr_xw_addr = {high_xw_addr, ext_xw_addr};
      assign ftd_llr_xw_data = {high_xw_data, ext_xw_data};

      // Merge the running minima of both steps
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          merged_min_abs <= {FTD_LLR_MIN_W{1'b1}};
        end else begin
          merged_min_abs <= (high_min_abs < ext_min_abs) ? high_min_abs : ext_min_abs;
        end
      end

      assign ftd_llr_min_abs = merged_min_abs;

      // Reorder constituent-1 pairs, once per pair
      // The decision outputs stay on while the hold is high, so the write is
      // gated here to store each pair once.
      assign ftd_llr_ro_in_valid = ftd_llr_hd_valid && !ftd_llr_c2 && !hold;
      assign ftd_llr_ro_in_data = {high_hd_data, ftd_llr_hd_data};
    end
  endgenerate

  ftd_llr_reorder #(
      .STEPS(STEPS)
  ) u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_llr_ro_in_valid(ftd_llr_ro_in_valid),
      .ftd_llr_ro_in_k(ftd_llr_hd_k),
      .ftd_llr_ro_in_data(ftd_llr_ro_in_data),
      .ftd_llr_ro_out_valid(ftd_llr_ro_out_valid),
      .ftd_llr_ro_out_data(ftd_llr_ro_out_data)
  );

  ftd_llr_check #(
      .RADIX(RADIX)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_csr_n(ftd_csr_n),
      .ftd_csr_labels_a(ftd_csr_labels_a),
      .ftd_csr_punct_masks(ftd_csr_punct_masks),
      .ftd_csr_punct_period(ftd_csr_punct_period),
      .ftd_csr_crc_en(ftd_csr_crc_en),
      .ftd_csr_crc_wide(ftd_csr_crc_wide),
      .ftd_csr_crc_poly(ftd_csr_crc_poly),
      .ftd_csr_crc_init(ftd_csr_crc_init),
      .ftd_llr_ro_out_valid(ftd_llr_ro_out_valid),
      .ftd_llr_ro_out_data(ftd_llr_ro_out_data),
      .ftd_llr_dw_valid(ftd_llr_dw_valid),
      .ftd_llr_dw_addr(ftd_llr_dw_addr),
      .ftd_llr_dw_data(ftd_llr_dw_data),
      .ftd_llr_check_done(ftd_llr_check_done),
      .ftd_llr_crc_pass(ftd_llr_crc_pass),
      .ftd_llr_errors(ftd_llr_errors)
  );

  ftd_llr_dec u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_llr_bank(ftd_llr_bank),
      .ftd_llr_dw_valid(ftd_llr_dw_valid),
      .ftd_llr_dw_addr(ftd_llr_dw_addr),
      .ftd_llr_dw_data(ftd_llr_dw_data),
      .ftd_out_dec_addr(ftd_out_dec_addr),
      .ftd_out_dec_bank(ftd_out_dec_bank),
      .ftd_eng_dec_data(ftd_eng_dec_data)
  );

  // Signal the end of the half once every result is final
  assign done_next = ext_final && (ftd_llr_c2 || check_final) && !done_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_final <= 1'b0;
      check_final <= 1'b0;
      done_sent <= 1'b0;
      ftd_llr_half_done <= 1'b0;
    end else if (ftd_seq_half_start) begin
      ext_final <= 1'b0;
      check_final <= 1'b0;
      done_sent <= 1'b0;
      ftd_llr_half_done <= 1'b0;
    end else begin
      if (ftd_llr_xw_last && !hold) begin
        ext_final <= 1'b1;
      end
      if (ftd_llr_check_done) begin
        check_final <= 1'b1;
      end
      if (done_next) begin
        done_sent <= 1'b1;
      end
      ftd_llr_half_done <= done_next;
    end
  end

endmodule
