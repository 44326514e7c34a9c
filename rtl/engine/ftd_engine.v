// Decoding engine

module ftd_engine #(
    parameter LOGMAP = 1,
    parameter RADIX  = 2
) (
    clk,
    rst_n,
    ftd_csr_apply,
    ftd_csr_apply_slot,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_tail_mask,
    ftd_csr_reg_len,
    ftd_csr_derand_en,
    ftd_csr_derand_taps,
    ftd_csr_derand_seed,
    ftd_csr_derand_len,
    ftd_csr_kappa,
    ftd_csr_acq_len,
    ftd_csr_stop_mode,
    ftd_csr_theta,
    ftd_csr_crc_en,
    ftd_csr_crc_wide,
    ftd_csr_crc_poly,
    ftd_csr_crc_init,
    ftd_csr_corr,
    ftd_ring_copy_valid,
    ftd_ring_copy_data,
    ftd_ring_copy_first,
    ftd_ring_copy_last,
    ftd_ring_copy_engine,
    ftd_ctl_bound,
    ftd_ctl_slot,
    ftd_ctl_cap,
    ftd_pi_addr_valid,
    ftd_pi_addr_ready,
    ftd_pi_addr_data,
    ftd_pi_addr_err,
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
    ftd_out_dec_addr,
    ftd_out_dec_bank,
    ftd_eng_dec_data,
    ftd_eng_free,
    ftd_eng_setup_busy,
    ftd_eng_idle,
    ftd_eng_slot
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam integer STEPS = RADIX / 2;
  localparam integer COPY_W = STEPS * FTD_RING_WORD_W;
  localparam integer SLOTS = FTD_ENG_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply;
  input wire ftd_csr_apply_slot;
  input wire [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  input wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire [SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [SLOTS*FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire [SLOTS*FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  input wire [SLOTS*FTD_CW_W-1:0] ftd_csr_reg_len;
  input wire [SLOTS-1:0] ftd_csr_derand_en;
  input wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  input wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  input wire [SLOTS*FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  input wire [SLOTS*FTD_KAPPA_W-1:0] ftd_csr_kappa;
  input wire [SLOTS*FTD_ACQ_W-1:0] ftd_csr_acq_len;
  input wire [SLOTS*2-1:0] ftd_csr_stop_mode;
  input wire [SLOTS*FTD_THETA_W-1:0] ftd_csr_theta;
  input wire [SLOTS-1:0] ftd_csr_crc_en;
  input wire [SLOTS-1:0] ftd_csr_crc_wide;
  input wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_poly;
  input wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_init;
  input wire [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  input wire ftd_ring_copy_valid;
  input wire [COPY_W-1:0] ftd_ring_copy_data;
  input wire ftd_ring_copy_first;
  input wire ftd_ring_copy_last;
  input wire ftd_ring_copy_engine;
  input wire [FTD_ITER_W-1:0] ftd_ctl_bound;
  input wire ftd_ctl_slot;
  input wire [FTD_ITER_W-1:0] ftd_ctl_cap;
  input wire ftd_pi_addr_valid;
  output wire ftd_pi_addr_ready;
  input wire [STEPS*FTD_PI_ENTRY_W-1:0] ftd_pi_addr_data;
  input wire [STEPS-1:0] ftd_pi_addr_err;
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
  input wire [FTD_DEC_ADDR_W-1:0] ftd_out_dec_addr;
  input wire ftd_out_dec_bank;
  output wire [FTD_DEC_WORD_W-1:0] ftd_eng_dec_data;
  output wire ftd_eng_free;
  output wire [SLOTS-1:0] ftd_eng_setup_busy;
  output wire ftd_eng_idle;
  output wire ftd_eng_slot;

  // Slot selections
  wire ftd_seq_copy_slot;
  wire ftd_seq_decode_slot;
  wire [SLOTS-1:0] ftd_bm_setup_busy;

  // Decode slot profile
  wire [FTD_N_W-1:0] ftd_eng_n;
  wire [FTD_LABELS_W-1:0] ftd_eng_labels_a;
  wire [FTD_LABELS_W-1:0] ftd_eng_labels_b;
  wire [FTD_BM_MASKS_W-1:0] ftd_eng_punct_masks;
  wire [FTD_BM_PERIOD_W-1:0] ftd_eng_punct_period;
  wire [FTD_KAPPA_W-1:0] ftd_eng_kappa;
  wire [FTD_ACQ_W-1:0] ftd_eng_acq_len;
  wire [1:0] ftd_eng_stop_mode;
  wire [FTD_THETA_W-1:0] ftd_eng_theta;
  wire ftd_eng_crc_en;
  wire ftd_eng_crc_wide;
  wire [FTD_CRC_W-1:0] ftd_eng_crc_poly;
  wire [FTD_CRC_W-1:0] ftd_eng_crc_init;

  // Sequencer controls
  wire ftd_seq_term_start;
  wire ftd_seq_half_start;
  wire ftd_seq_half_c2;
  wire ftd_seq_half_first;
  wire ftd_seq_dec_bank;
  wire [FTD_ITER_W-1:0] ftd_seq_iter;
  wire [FTD_ITER_W-1:0] ftd_seq_bound;
  wire ftd_eng_table_err;

  // Channel memory
  wire ftd_bm_load_done;
  wire [FTD_BM_TAIL_W-1:0] ftd_bm_tail;
  wire ftd_bm_ch_en;
  wire ftd_bm_ch_we;
  wire [FTD_CH_ADDR_W-1:0] ftd_bm_ch_addr;
  wire [FTD_RING_WORD_W-1:0] ftd_bm_ch_wdata;
  wire [FTD_RING_WORD_W-1:0] ftd_eng_ch_rdata;
  wire ftd_bm_step_valid;
  wire ftd_bm_step_ready;
  wire [FTD_LLR_W-1:0] ftd_bm_step_rs;
  wire [FTD_LLR_W-1:0] ftd_bm_step_r1;
  wire [FTD_LLR_W-1:0] ftd_bm_step_r2;
  wire [FTD_LLR_W-1:0] ftd_bm_step_r3;
  wire [FTD_BM_TX_W-1:0] ftd_bm_step_tx;
  wire [FTD_N_W-1:0] ftd_bm_step_k;
  wire ftd_bm_step_last;
  wire ftd_bm_busy;
  wire ftd_bm_read_done;

  // Pair stream at radix-4
  wire ftd_bm_pair_valid;
  wire ftd_bm_pair_ready;
  wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_rs;
  wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r1;
  wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r2;
  wire [FTD_R4_PAIR_LLR_W-1:0] ftd_bm_pair_r3;
  wire [FTD_R4_PAIR_TX_W-1:0] ftd_bm_pair_tx;
  wire [FTD_N_W-1:0] ftd_bm_pair_k;
  wire ftd_bm_pair_single;
  wire ftd_bm_pair_last;

  // Step join
  // verilator lint_off UNDRIVEN
  // verilator lint_off UNUSEDSIGNAL
  // The radix-2 join alone drives these, and the checker reads them.
  wire ftd_eng_join_valid_s1;
  wire [FTD_N_W-1:0] ftd_eng_join_addr_s1;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on UNDRIVEN
  wire ftd_eng_abandoned;
  wire ftd_eng_join_in_ready;

  // Extrinsic RAM ports
  wire ftd_eng_xr_valid;
  wire [FTD_N_W-1:0] ftd_eng_xr_addr;
  wire [STEPS-1:0] ftd_eng_xw_valid;

  // Engine stall and end of a half at radix-4
  wire ftd_eng_hold;
  wire ftd_eng_starve;
  wire ftd_pi_starve;
  wire ftd_pi_xw_done;

  // Core and output stage
  wire ftd_siso_in_valid;
  wire ftd_siso_in_ready;
  wire [STEPS*FTD_EXT_W-1:0] ftd_siso_in_apri;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_rs;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r1;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r2;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r3;
  wire [STEPS*FTD_BM_TX_W-1:0] ftd_siso_in_tx;
  wire [STEPS*FTD_N_W-1:0] ftd_siso_in_addr;
  wire ftd_siso_in_single;
  wire ftd_siso_term_done;
  wire ftd_siso_half_done;
  wire ftd_siso_out_valid;
  wire [FTD_N_W-1:0] ftd_siso_out_k;
  wire [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_alpha;
  wire [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_beta;
  wire [STEPS*FTD_EXT_W-1:0] ftd_siso_out_apri;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_rs;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r1;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r2;
  wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r3;
  wire [STEPS*FTD_BM_TX_W-1:0] ftd_siso_out_tx;
  wire [STEPS*FTD_N_W-1:0] ftd_siso_out_addr;
  wire ftd_siso_out_single;
  wire ftd_siso_out_last;
  wire [STEPS-1:0] ftd_llr_xw_valid;
  wire [STEPS*FTD_N_W-1:0] ftd_llr_xw_addr;
  wire [STEPS*FTD_EXT_W-1:0] ftd_llr_xw_data;
  wire ftd_llr_half_done;
  wire [FTD_SEQ_MIN_W-1:0] ftd_llr_min_abs;
  wire ftd_llr_crc_pass;
  wire [FTD_SEQ_ERR_W-1:0] ftd_llr_errors;
  wire unused_engine;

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

  assign ftd_eng_slot = ftd_seq_decode_slot;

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

  // Channel memory write and step stream
  ftd_bm #(
      .RADIX(RADIX)
  ) u_bm (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply(ftd_csr_apply),
      .ftd_csr_apply_slot(ftd_csr_apply_slot),
      .ftd_csr_n(ftd_csr_n),
      .ftd_csr_punct_masks(ftd_csr_punct_masks),
      .ftd_csr_punct_period(ftd_csr_punct_period),
      .ftd_csr_tail_mask(ftd_csr_tail_mask),
      .ftd_csr_reg_len(ftd_csr_reg_len),
      .ftd_csr_derand_en(ftd_csr_derand_en),
      .ftd_csr_derand_taps(ftd_csr_derand_taps),
      .ftd_csr_derand_seed(ftd_csr_derand_seed),
      .ftd_csr_derand_len(ftd_csr_derand_len),
      .ftd_ring_copy_valid(ftd_ring_copy_valid),
      .ftd_ring_copy_data(ftd_ring_copy_data),
      .ftd_ring_copy_first(ftd_ring_copy_first),
      .ftd_ring_copy_last(ftd_ring_copy_last),
      .ftd_ring_copy_engine(ftd_ring_copy_engine),
      .ftd_seq_copy_slot(ftd_seq_copy_slot),
      .ftd_seq_decode_slot(ftd_seq_decode_slot),
      .ftd_bm_setup_busy(ftd_bm_setup_busy),
      .ftd_bm_load_done(ftd_bm_load_done),
      .ftd_bm_tail(ftd_bm_tail),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_seq_half_c2(ftd_seq_half_c2),
      .ftd_bm_ch_en(ftd_bm_ch_en),
      .ftd_bm_ch_we(ftd_bm_ch_we),
      .ftd_bm_ch_addr(ftd_bm_ch_addr),
      .ftd_bm_ch_wdata(ftd_bm_ch_wdata),
      .ftd_eng_ch_rdata(ftd_eng_ch_rdata),
      .ftd_bm_step_valid(ftd_bm_step_valid),
      .ftd_bm_step_ready(ftd_bm_step_ready),
      .ftd_bm_step_rs(ftd_bm_step_rs),
      .ftd_bm_step_r1(ftd_bm_step_r1),
      .ftd_bm_step_r2(ftd_bm_step_r2),
      .ftd_bm_step_r3(ftd_bm_step_r3),
      .ftd_bm_step_tx(ftd_bm_step_tx),
      .ftd_bm_step_k(ftd_bm_step_k),
      .ftd_bm_step_last(ftd_bm_step_last),
      .ftd_bm_pair_valid(ftd_bm_pair_valid),
      .ftd_bm_pair_ready(ftd_bm_pair_ready),
      .ftd_bm_pair_rs(ftd_bm_pair_rs),
      .ftd_bm_pair_r1(ftd_bm_pair_r1),
      .ftd_bm_pair_r2(ftd_bm_pair_r2),
      .ftd_bm_pair_r3(ftd_bm_pair_r3),
      .ftd_bm_pair_tx(ftd_bm_pair_tx),
      .ftd_bm_pair_k(ftd_bm_pair_k),
      .ftd_bm_pair_single(ftd_bm_pair_single),
      .ftd_bm_pair_last(ftd_bm_pair_last),
      .ftd_bm_read_done(ftd_bm_read_done),
      .ftd_bm_busy(ftd_bm_busy)
  );

  // Output stage drops the writes of an abandoned frame
  assign ftd_eng_xw_valid = ftd_llr_xw_valid;

  generate
    if (RADIX == 2) begin : g_radix2
      ftd_ram_sp #(
          .WIDTH(FTD_RING_WORD_W),
          .DEPTH(FTD_CH_WORDS),
          .ADDR_WIDTH(FTD_CH_ADDR_W)
      ) u_channel (
          .clk(clk),
          .en(ftd_bm_ch_en),
          .we(ftd_bm_ch_we),
          .addr(ftd_bm_ch_addr),
          .wdata(ftd_bm_ch_wdata),
          .rdata(ftd_eng_ch_rdata)
      );

      wire [FTD_EXT_W-1:0] ftd_pi_xr_data;

      // Step and address join
      ftd_engine_join u_engine_join (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_seq_half_c2(ftd_seq_half_c2),
          .ftd_seq_half_first(ftd_seq_half_first),
          .ftd_bm_step_valid(ftd_bm_step_valid),
          .ftd_bm_step_ready(ftd_bm_step_ready),
          .ftd_bm_step_rs(ftd_bm_step_rs),
          .ftd_bm_step_r1(ftd_bm_step_r1),
          .ftd_bm_step_r2(ftd_bm_step_r2),
          .ftd_bm_step_r3(ftd_bm_step_r3),
          .ftd_bm_step_tx(ftd_bm_step_tx),
          .ftd_bm_step_k(ftd_bm_step_k),
          .ftd_pi_addr_valid(ftd_pi_addr_valid),
          .ftd_pi_addr_ready(ftd_pi_addr_ready),
          .ftd_pi_addr_data(ftd_pi_addr_data),
          .ftd_pi_addr_err(ftd_pi_addr_err),
          .ftd_eng_table_err(ftd_eng_table_err),
          .ftd_eng_abandoned(ftd_eng_abandoned),
          .ftd_eng_xr_valid(ftd_eng_xr_valid),
          .ftd_eng_xr_addr(ftd_eng_xr_addr),
          .ftd_pi_xr_data(ftd_pi_xr_data),
          .ftd_eng_join_valid_s1(ftd_eng_join_valid_s1),
          .ftd_eng_join_addr_s1(ftd_eng_join_addr_s1),
          .ftd_eng_join_in_ready(ftd_eng_join_in_ready),
          .ftd_siso_in_valid(ftd_siso_in_valid),
          .ftd_siso_in_ready(ftd_siso_in_ready),
          .ftd_siso_in_apri(ftd_siso_in_apri),
          .ftd_siso_in_rs(ftd_siso_in_rs),
          .ftd_siso_in_r1(ftd_siso_in_r1),
          .ftd_siso_in_r2(ftd_siso_in_r2),
          .ftd_siso_in_r3(ftd_siso_in_r3),
          .ftd_siso_in_tx(ftd_siso_in_tx),
          .ftd_siso_in_addr(ftd_siso_in_addr)
      );

      ftd_pi_xram u_xram (
          .clk(clk),
          .ftd_eng_xr_valid(ftd_eng_xr_valid),
          .ftd_eng_xr_addr(ftd_eng_xr_addr),
          .ftd_pi_xr_data(ftd_pi_xr_data),
          .ftd_eng_xw_valid(ftd_eng_xw_valid),
          .ftd_llr_xw_addr(ftd_llr_xw_addr),
          .ftd_llr_xw_data(ftd_llr_xw_data)
      );

      // Radix-4 signals at rest
      assign ftd_eng_hold = 1'b0;
      assign ftd_pi_starve = 1'b0;
      assign ftd_pi_xw_done = 1'b0;
      assign ftd_siso_in_single = 1'b0;
      assign ftd_bm_pair_ready = 1'b0;
    end else begin : g_radix4
      wire unused_radix2;

      // Extrinsic banks, pair join and write queues
      ftd_pi_xbank u_xbank (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_csr_n(ftd_eng_n),
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_seq_half_c2(ftd_seq_half_c2),
          .ftd_seq_half_first(ftd_seq_half_first),
          .ftd_bm_pair_valid(ftd_bm_pair_valid),
          .ftd_bm_pair_ready(ftd_bm_pair_ready),
          .ftd_bm_pair_rs(ftd_bm_pair_rs),
          .ftd_bm_pair_r1(ftd_bm_pair_r1),
          .ftd_bm_pair_r2(ftd_bm_pair_r2),
          .ftd_bm_pair_r3(ftd_bm_pair_r3),
          .ftd_bm_pair_tx(ftd_bm_pair_tx),
          .ftd_bm_pair_k(ftd_bm_pair_k),
          .ftd_bm_pair_single(ftd_bm_pair_single),
          .ftd_bm_pair_last(ftd_bm_pair_last),
          .ftd_pi_addr_valid(ftd_pi_addr_valid),
          .ftd_pi_addr_ready(ftd_pi_addr_ready),
          .ftd_pi_addr_data(ftd_pi_addr_data),
          .ftd_pi_addr_err(ftd_pi_addr_err),
          .ftd_siso_in_valid(ftd_siso_in_valid),
          .ftd_siso_in_ready(ftd_siso_in_ready),
          .ftd_siso_in_apri(ftd_siso_in_apri),
          .ftd_siso_in_rs(ftd_siso_in_rs),
          .ftd_siso_in_r1(ftd_siso_in_r1),
          .ftd_siso_in_r2(ftd_siso_in_r2),
          .ftd_siso_in_r3(ftd_siso_in_r3),
          .ftd_siso_in_tx(ftd_siso_in_tx),
          .ftd_siso_in_addr(ftd_siso_in_addr),
          .ftd_siso_in_single(ftd_siso_in_single),
          .ftd_llr_xw_valid(ftd_eng_xw_valid),
          .ftd_llr_xw_addr(ftd_llr_xw_addr),
          .ftd_llr_xw_data(ftd_llr_xw_data),
          .ftd_llr_half_done(ftd_llr_half_done),
          .ftd_eng_hold(ftd_eng_hold),
          .ftd_eng_starve(ftd_pi_starve),
          .ftd_pi_xw_done(ftd_pi_xw_done),
          .ftd_eng_abandoned(ftd_eng_abandoned),
          .ftd_eng_table_err(ftd_eng_table_err)
      );

      // Radix-2 signals at rest
      // The channel banks sit inside ftd_bm at radix-4.
      assign ftd_eng_ch_rdata = {FTD_RING_WORD_W{1'b0}};
      assign ftd_bm_step_ready = 1'b0;
      assign ftd_eng_xr_valid = 1'b0;
      assign ftd_eng_xr_addr = {FTD_N_W{1'b0}};
      assign ftd_eng_join_in_ready = 1'b0;
      assign unused_radix2 = ^{ftd_bm_ch_en, ftd_bm_ch_we, ftd_bm_ch_addr, ftd_bm_ch_wdata, ftd_bm_step_valid,
                               ftd_bm_step_rs, ftd_bm_step_r1, ftd_bm_step_r2, ftd_bm_step_r3, ftd_bm_step_tx,
                               ftd_bm_step_k, ftd_eng_xr_valid, ftd_eng_xr_addr};
    end
  endgenerate

  // Recursion core
  ftd_siso #(
      .LOGMAP(LOGMAP),
      .RADIX (RADIX)
  ) u_siso (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n(ftd_eng_n),
      .ftd_csr_labels_a(ftd_eng_labels_a),
      .ftd_csr_labels_b(ftd_eng_labels_b),
      .ftd_csr_corr(ftd_csr_corr),
      .ftd_csr_acq_len(ftd_eng_acq_len),
      .ftd_seq_term_start(ftd_seq_term_start),
      .ftd_bm_tail(ftd_bm_tail),
      .ftd_siso_term_done(ftd_siso_term_done),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_seq_half_c2(ftd_seq_half_c2),
      .ftd_seq_half_first(ftd_seq_half_first),
      .ftd_siso_in_valid(ftd_siso_in_valid),
      .ftd_siso_in_ready(ftd_siso_in_ready),
      .ftd_siso_in_apri(ftd_siso_in_apri),
      .ftd_siso_in_rs(ftd_siso_in_rs),
      .ftd_siso_in_r1(ftd_siso_in_r1),
      .ftd_siso_in_r2(ftd_siso_in_r2),
      .ftd_siso_in_r3(ftd_siso_in_r3),
      .ftd_siso_in_tx(ftd_siso_in_tx),
      .ftd_siso_in_addr(ftd_siso_in_addr),
      .ftd_siso_in_single(ftd_siso_in_single),
      .ftd_eng_hold(ftd_eng_hold),
      .ftd_eng_starve(ftd_eng_starve),
      .ftd_siso_half_done(ftd_siso_half_done),
      .ftd_siso_out_valid(ftd_siso_out_valid),
      .ftd_siso_out_k(ftd_siso_out_k),
      .ftd_siso_out_alpha(ftd_siso_out_alpha),
      .ftd_siso_out_beta(ftd_siso_out_beta),
      .ftd_siso_out_apri(ftd_siso_out_apri),
      .ftd_siso_out_rs(ftd_siso_out_rs),
      .ftd_siso_out_r1(ftd_siso_out_r1),
      .ftd_siso_out_r2(ftd_siso_out_r2),
      .ftd_siso_out_r3(ftd_siso_out_r3),
      .ftd_siso_out_tx(ftd_siso_out_tx),
      .ftd_siso_out_addr(ftd_siso_out_addr),
      .ftd_siso_out_single(ftd_siso_out_single),
      .ftd_siso_out_last(ftd_siso_out_last)
  );

  // Lambda, extrinsic, stopping sums and decisions
  ftd_llr #(
      .LOGMAP(LOGMAP),
      .RADIX (RADIX)
  ) u_llr (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n(ftd_eng_n),
      .ftd_csr_labels_a(ftd_eng_labels_a),
      .ftd_csr_labels_b(ftd_eng_labels_b),
      .ftd_csr_corr(ftd_csr_corr),
      .ftd_csr_kappa(ftd_eng_kappa),
      .ftd_csr_punct_masks(ftd_eng_punct_masks),
      .ftd_csr_punct_period(ftd_eng_punct_period),
      .ftd_csr_crc_en(ftd_eng_crc_en),
      .ftd_csr_crc_wide(ftd_eng_crc_wide),
      .ftd_csr_crc_poly(ftd_eng_crc_poly),
      .ftd_csr_crc_init(ftd_eng_crc_init),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_seq_half_c2(ftd_seq_half_c2),
      .ftd_seq_dec_bank(ftd_seq_dec_bank),
      .ftd_eng_abandoned(ftd_eng_abandoned),
      .ftd_eng_hold(ftd_eng_hold),
      .ftd_siso_out_valid(ftd_siso_out_valid),
      .ftd_siso_out_k(ftd_siso_out_k),
      .ftd_siso_out_alpha(ftd_siso_out_alpha),
      .ftd_siso_out_beta(ftd_siso_out_beta),
      .ftd_siso_out_apri(ftd_siso_out_apri),
      .ftd_siso_out_rs(ftd_siso_out_rs),
      .ftd_siso_out_r1(ftd_siso_out_r1),
      .ftd_siso_out_r2(ftd_siso_out_r2),
      .ftd_siso_out_r3(ftd_siso_out_r3),
      .ftd_siso_out_tx(ftd_siso_out_tx),
      .ftd_siso_out_addr(ftd_siso_out_addr),
      .ftd_siso_out_single(ftd_siso_out_single),
      .ftd_siso_out_last(ftd_siso_out_last),
      .ftd_llr_xw_valid(ftd_llr_xw_valid),
      .ftd_llr_xw_addr(ftd_llr_xw_addr),
      .ftd_llr_xw_data(ftd_llr_xw_data),
      .ftd_llr_half_done(ftd_llr_half_done),
      .ftd_llr_min_abs(ftd_llr_min_abs),
      .ftd_llr_crc_pass(ftd_llr_crc_pass),
      .ftd_llr_errors(ftd_llr_errors),
      .ftd_out_dec_addr(ftd_out_dec_addr),
      .ftd_out_dec_bank(ftd_out_dec_bank),
      .ftd_eng_dec_data(ftd_eng_dec_data)
  );

  // Report each slot's set-up to the scheduler
  assign ftd_eng_setup_busy = ftd_bm_setup_busy;

  // Status the shell itself does not use
  assign unused_engine = ^{ftd_bm_step_last, ftd_bm_busy, ftd_siso_half_done, ftd_eng_join_in_ready,
                           ftd_seq_iter, ftd_seq_bound, ftd_eng_starve, ftd_pi_starve, ftd_bm_pair_valid, ftd_bm_pair_rs,
                           ftd_bm_pair_r1, ftd_bm_pair_r2, ftd_bm_pair_r3, ftd_bm_pair_tx, ftd_bm_pair_k,
                           ftd_bm_pair_single, ftd_bm_pair_last};

endmodule
