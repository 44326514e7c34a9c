// Engine testbench top

module tb_engine_top #(
    parameter int LOGMAP = 1,
    parameter int RADIX  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic apply,
    input logic apply_slot,
    input logic [2*14-1:0] n,
    input logic [2*128-1:0] labels_a,
    input logic [2*128-1:0] labels_b,
    input logic [2*28-1:0] punct_masks,
    input logic [2*2-1:0] punct_period,
    input logic [2*8-1:0] tail_mask,
    input logic [2*16-1:0] reg_len,
    input logic [1:0] derand_en,
    input logic [2*24-1:0] derand_taps,
    input logic [2*24-1:0] derand_seed,
    input logic [2*5-1:0] derand_len,
    input logic [2*6-1:0] kappa,
    input logic [2*8-1:0] acq_len,
    input logic [2*2-1:0] stop_mode,
    input logic [2*12-1:0] theta,
    input logic [1:0] crc_en,
    input logic [1:0] crc_wide,
    input logic [2*32-1:0] crc_poly,
    input logic [2*32-1:0] crc_init,
    input logic [31:0] corr,
    input logic pi_load_valid,
    input logic [13:0] pi_load_index,
    input logic [13:0] pi_load_data,
    input logic pi_commit,
    input logic [17:0] pi_inject,
    output logic pi_load_done,
    output logic ecc_corr,
    output logic ecc_uncorr,
    input logic copy_valid,
    input logic [RADIX/2*48-1:0] copy_data,
    input logic copy_first,
    input logic copy_last,
    input logic copy_engine,
    input logic [5:0] bound,
    input logic slot,
    input logic [5:0] cap,
    output logic done,
    output logic done_bank,
    output logic [5:0] done_iter,
    output logic [5:0] done_bound,
    output logic [3:0] done_reason,
    output logic [1:0] done_crc,
    output logic [15:0] done_errors,
    output logic done_slot,
    output logic next_bank,
    input logic release_valid,
    input logic release_bank,
    input logic [9:0] dec_addr,
    input logic dec_bank,
    output logic [31:0] dec_data,
    output logic free,
    output logic idle,
    output logic eng_slot,
    output logic copy_slot,
    output logic [1:0] setup_busy,
    output logic in_half,
    output logic hold,
    output logic starve,
    output logic join_starve
);

  localparam int STEPS = RADIX / 2;

  logic rd_done;
  logic [13:0] rd_data;
  logic [1:0] rd_flags;
  logic restart;
  logic flush;
  logic addr_valid;
  logic addr_ready;
  logic [STEPS*14-1:0] addr_data;
  logic [STEPS-1:0] addr_err;
  ftd_pi #(
      .ENGINES(1),
      .RADIX  (RADIX)
  ) u_pi (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n(n),
      .ftd_csr_pi_base(22'd0),
      .ftd_eng_slot(eng_slot),
      .ftd_csr_pi_load_valid(pi_load_valid),
      .ftd_csr_pi_load_index(pi_load_index),
      .ftd_csr_pi_load_data(pi_load_data),
      .ftd_csr_pi_commit(pi_commit),
      .ftd_pi_load_done(pi_load_done),
      .ftd_csr_pi_inject(pi_inject),
      .ftd_csr_pi_rd_valid(1'b0),
      .ftd_csr_pi_rd_index(14'd0),
      .ftd_pi_rd_done(rd_done),
      .ftd_pi_rd_data(rd_data),
      .ftd_pi_rd_flags(rd_flags),
      .ftd_seq_pi_restart(restart),
      .ftd_seq_pi_flush(flush),
      .ftd_pi_addr_valid(addr_valid),
      .ftd_pi_addr_ready(addr_ready),
      .ftd_pi_addr_data(addr_data),
      .ftd_pi_addr_err(addr_err),
      .ftd_pi_ecc_corr(ecc_corr),
      .ftd_pi_ecc_uncorr(ecc_uncorr)
  );

  ftd_engine #(
      .LOGMAP(LOGMAP),
      .RADIX (RADIX)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply(apply),
      .ftd_csr_apply_slot(apply_slot),
      .ftd_csr_n(n),
      .ftd_csr_labels_a(labels_a),
      .ftd_csr_labels_b(labels_b),
      .ftd_csr_punct_masks(punct_masks),
      .ftd_csr_punct_period(punct_period),
      .ftd_csr_tail_mask(tail_mask),
      .ftd_csr_reg_len(reg_len),
      .ftd_csr_derand_en(derand_en),
      .ftd_csr_derand_taps(derand_taps),
      .ftd_csr_derand_seed(derand_seed),
      .ftd_csr_derand_len(derand_len),
      .ftd_csr_kappa(kappa),
      .ftd_csr_acq_len(acq_len),
      .ftd_csr_stop_mode(stop_mode),
      .ftd_csr_theta(theta),
      .ftd_csr_crc_en(crc_en),
      .ftd_csr_crc_wide(crc_wide),
      .ftd_csr_crc_poly(crc_poly),
      .ftd_csr_crc_init(crc_init),
      .ftd_csr_corr(corr),
      .ftd_ring_copy_valid(copy_valid),
      .ftd_ring_copy_data(copy_data),
      .ftd_ring_copy_first(copy_first),
      .ftd_ring_copy_last(copy_last),
      .ftd_ring_copy_engine(copy_engine),
      .ftd_ctl_bound(bound),
      .ftd_ctl_slot(slot),
      .ftd_ctl_cap(cap),
      .ftd_pi_addr_valid(addr_valid),
      .ftd_pi_addr_ready(addr_ready),
      .ftd_pi_addr_data(addr_data),
      .ftd_pi_addr_err(addr_err),
      .ftd_seq_pi_restart(restart),
      .ftd_seq_pi_flush(flush),
      .ftd_eng_done(done),
      .ftd_eng_done_bank(done_bank),
      .ftd_eng_done_iter(done_iter),
      .ftd_eng_done_bound(done_bound),
      .ftd_eng_done_reason(done_reason),
      .ftd_eng_done_crc(done_crc),
      .ftd_eng_done_errors(done_errors),
      .ftd_eng_done_slot(done_slot),
      .ftd_eng_next_bank(next_bank),
      .ftd_out_release(release_valid),
      .ftd_out_release_bank(release_bank),
      .ftd_out_dec_addr(dec_addr),
      .ftd_out_dec_bank(dec_bank),
      .ftd_eng_dec_data(dec_data),
      .ftd_eng_free(free),
      .ftd_eng_setup_busy(setup_busy),
      .ftd_eng_idle(idle),
      .ftd_eng_slot(eng_slot)
  );

  // Stall cycles for the report
  assign hold = u_engine.ftd_eng_hold;
  assign starve = u_engine.ftd_eng_starve;
  assign join_starve = u_engine.ftd_pi_starve;
  assign copy_slot = u_engine.ftd_seq_copy_slot;
  assign in_half = u_engine.u_seq.state == 3'd3;

  // Register reads are not used here
  logic unused_read;
  assign unused_read = ^{rd_done, rd_data, rd_flags};

endmodule
