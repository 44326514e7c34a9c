// Engine sequencer with the decode slot select for layout

module ftd_engine_seq_slot #(
    parameter RADIX = 2
) (
    clk,
    rst_n,
    ftd_ring_copy_valid,
    ftd_ring_copy_first,
    ftd_ring_copy_engine,
    ftd_ctl_bound,
    ftd_ctl_slot,
    ftd_ctl_cap,
    ftd_bm_load_done,
    ftd_seq_term_start,
    ftd_siso_term_done,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_seq_dec_bank,
    ftd_seq_iter,
    ftd_seq_bound,
    ftd_seq_copy_slot,
    ftd_seq_decode_slot,
    ftd_llr_half_done,
    ftd_llr_min_abs,
    ftd_llr_crc_pass,
    ftd_llr_errors,
    ftd_eng_table_err,
    ftd_bm_read_done,
    ftd_pi_xw_done,
    ftd_seq_pi_restart,
    ftd_seq_pi_flush,
    ftd_eng_done,
    ftd_eng_done_bank,
    ftd_eng_done_iter,
    ftd_eng_done_bound,
    ftd_eng_done_reason,
    ftd_eng_done_crc,
    ftd_eng_done_errors,
    ftd_eng_done_slot,
    ftd_eng_next_bank,
    ftd_out_release,
    ftd_out_release_bank,
    ftd_eng_free,
    ftd_eng_idle,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_kappa,
    ftd_csr_acq_len,
    ftd_csr_stop_mode,
    ftd_csr_theta,
    ftd_csr_crc_en,
    ftd_csr_crc_wide,
    ftd_csr_crc_poly,
    ftd_csr_crc_init,
    ftd_eng_n,
    ftd_eng_labels_a,
    ftd_eng_labels_b,
    ftd_eng_punct_masks,
    ftd_eng_punct_period,
    ftd_eng_kappa,
    ftd_eng_acq_len,
    ftd_eng_stop_mode,
    ftd_eng_theta,
    ftd_eng_crc_en,
    ftd_eng_crc_wide,
    ftd_eng_crc_poly,
    ftd_eng_crc_init
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam integer SLOTS = FTD_ENG_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire ftd_ring_copy_valid;
  input wire ftd_ring_copy_first;
  input wire ftd_ring_copy_engine;
  input wire [FTD_ITER_W-1:0] ftd_ctl_bound;
  input wire ftd_ctl_slot;
  input wire [FTD_ITER_W-1:0] ftd_ctl_cap;
  input wire ftd_bm_load_done;
  output wire ftd_seq_term_start;
  input wire ftd_siso_term_done;
  output wire ftd_seq_half_start;
  output wire ftd_seq_half_c2;
  output wire ftd_seq_half_first;
  output wire ftd_seq_dec_bank;
  output wire [FTD_ITER_W-1:0] ftd_seq_iter;
  output wire [FTD_ITER_W-1:0] ftd_seq_bound;
  output wire ftd_seq_copy_slot;
  output wire ftd_seq_decode_slot;
  input wire ftd_llr_half_done;
  input wire [FTD_SEQ_MIN_W-1:0] ftd_llr_min_abs;
  input wire ftd_llr_crc_pass;
  input wire [FTD_SEQ_ERR_W-1:0] ftd_llr_errors;
  input wire ftd_eng_table_err;
  input wire ftd_bm_read_done;
  input wire ftd_pi_xw_done;
  output wire ftd_seq_pi_restart;
  output wire ftd_seq_pi_flush;
  output wire ftd_eng_done;
  output wire ftd_eng_done_bank;
  output wire [FTD_ITER_W-1:0] ftd_eng_done_iter;
  output wire [FTD_ITER_W-1:0] ftd_eng_done_bound;
  output wire [FTD_REASON_W-1:0] ftd_eng_done_reason;
  output wire [FTD_CRCRES_W-1:0] ftd_eng_done_crc;
  output wire [FTD_SEQ_ERR_W-1:0] ftd_eng_done_errors;
  output wire ftd_eng_done_slot;
  output wire ftd_eng_next_bank;
  input wire ftd_out_release;
  input wire ftd_out_release_bank;
  output wire ftd_eng_free;
  output wire ftd_eng_idle;
  input wire [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  input wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire [SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [SLOTS*FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire [SLOTS*FTD_KAPPA_W-1:0] ftd_csr_kappa;
  input wire [SLOTS*FTD_ACQ_W-1:0] ftd_csr_acq_len;
  input wire [SLOTS*2-1:0] ftd_csr_stop_mode;
  input wire [SLOTS*FTD_THETA_W-1:0] ftd_csr_theta;
  input wire [SLOTS-1:0] ftd_csr_crc_en;
  input wire [SLOTS-1:0] ftd_csr_crc_wide;
  input wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_poly;
  input wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_init;
  output wire [FTD_N_W-1:0] ftd_eng_n;
  output wire [FTD_LABELS_W-1:0] ftd_eng_labels_a;
  output wire [FTD_LABELS_W-1:0] ftd_eng_labels_b;
  output wire [FTD_BM_MASKS_W-1:0] ftd_eng_punct_masks;
  output wire [FTD_BM_PERIOD_W-1:0] ftd_eng_punct_period;
  output wire [FTD_KAPPA_W-1:0] ftd_eng_kappa;
  output wire [FTD_ACQ_W-1:0] ftd_eng_acq_len;
  output wire [1:0] ftd_eng_stop_mode;
  output wire [FTD_THETA_W-1:0] ftd_eng_theta;
  output wire ftd_eng_crc_en;
  output wire ftd_eng_crc_wide;
  output wire [FTD_CRC_W-1:0] ftd_eng_crc_poly;
  output wire [FTD_CRC_W-1:0] ftd_eng_crc_init;

  // Decode slot profile
  ftd_engine_slot u_slot (
      .ftd_seq_decode_slot(ftd_seq_decode_slot),
      .ftd_csr_n(ftd_csr_n),
      .ftd_csr_labels_a(ftd_csr_labels_a),
      .ftd_csr_labels_b(ftd_csr_labels_b),
      .ftd_csr_punct_masks(ftd_csr_punct_masks),
      .ftd_csr_punct_period(ftd_csr_punct_period),
      .ftd_csr_kappa(ftd_csr_kappa),
      .ftd_csr_acq_len(ftd_csr_acq_len),
      .ftd_csr_stop_mode(ftd_csr_stop_mode),
      .ftd_csr_theta(ftd_csr_theta),
      .ftd_csr_crc_en(ftd_csr_crc_en),
      .ftd_csr_crc_wide(ftd_csr_crc_wide),
      .ftd_csr_crc_poly(ftd_csr_crc_poly),
      .ftd_csr_crc_init(ftd_csr_crc_init),
      .ftd_eng_n(ftd_eng_n),
      .ftd_eng_labels_a(ftd_eng_labels_a),
      .ftd_eng_labels_b(ftd_eng_labels_b),
      .ftd_eng_punct_masks(ftd_eng_punct_masks),
      .ftd_eng_punct_period(ftd_eng_punct_period),
      .ftd_eng_kappa(ftd_eng_kappa),
      .ftd_eng_acq_len(ftd_eng_acq_len),
      .ftd_eng_stop_mode(ftd_eng_stop_mode),
      .ftd_eng_theta(ftd_eng_theta),
      .ftd_eng_crc_en(ftd_eng_crc_en),
      .ftd_eng_crc_wide(ftd_eng_crc_wide),
      .ftd_eng_crc_poly(ftd_eng_crc_poly),
      .ftd_eng_crc_init(ftd_eng_crc_init)
  );

  // Sequencer
  ftd_ctl_seq #(
      .RADIX(RADIX)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_stop_mode(ftd_eng_stop_mode),
      .ftd_csr_theta(ftd_eng_theta),
      .ftd_csr_crc_en(ftd_eng_crc_en),
      .ftd_ring_copy_valid(ftd_ring_copy_valid),
      .ftd_ring_copy_first(ftd_ring_copy_first),
      .ftd_ring_copy_engine(ftd_ring_copy_engine),
      .ftd_ctl_bound(ftd_ctl_bound),
      .ftd_ctl_slot(ftd_ctl_slot),
      .ftd_ctl_cap(ftd_ctl_cap),
      .ftd_bm_load_done(ftd_bm_load_done),
      .ftd_seq_term_start(ftd_seq_term_start),
      .ftd_siso_term_done(ftd_siso_term_done),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_seq_half_c2(ftd_seq_half_c2),
      .ftd_seq_half_first(ftd_seq_half_first),
      .ftd_seq_dec_bank(ftd_seq_dec_bank),
      .ftd_seq_iter(ftd_seq_iter),
      .ftd_seq_bound(ftd_seq_bound),
      .ftd_seq_copy_slot(ftd_seq_copy_slot),
      .ftd_seq_decode_slot(ftd_seq_decode_slot),
      .ftd_llr_half_done(ftd_llr_half_done),
      .ftd_llr_min_abs(ftd_llr_min_abs),
      .ftd_llr_crc_pass(ftd_llr_crc_pass),
      .ftd_llr_errors(ftd_llr_errors),
      .ftd_eng_table_err(ftd_eng_table_err),
      .ftd_bm_read_done(ftd_bm_read_done),
      .ftd_pi_xw_done(ftd_pi_xw_done),
      .ftd_seq_pi_restart(ftd_seq_pi_restart),
      .ftd_seq_pi_flush(ftd_seq_pi_flush),
      .ftd_eng_done(ftd_eng_done),
      .ftd_eng_done_bank(ftd_eng_done_bank),
      .ftd_eng_done_iter(ftd_eng_done_iter),
      .ftd_eng_done_bound(ftd_eng_done_bound),
      .ftd_eng_done_reason(ftd_eng_done_reason),
      .ftd_eng_done_crc(ftd_eng_done_crc),
      .ftd_eng_done_errors(ftd_eng_done_errors),
      .ftd_eng_done_slot(ftd_eng_done_slot),
      .ftd_eng_next_bank(ftd_eng_next_bank),
      .ftd_out_release(ftd_out_release),
      .ftd_out_release_bank(ftd_out_release_bank),
      .ftd_eng_free(ftd_eng_free),
      .ftd_eng_idle(ftd_eng_idle)
  );

endmodule
