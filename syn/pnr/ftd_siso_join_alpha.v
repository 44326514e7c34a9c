// Recursion core's own level with its alpha buffer for layout
module ftd_siso_join_alpha #(
    parameter RADIX = 2
) (
    clk,
    rst_n,
    ftd_eng_hold,
    ftd_siso_in_valid,
    ftd_siso_in_ready,
    ftd_siso_in_apri,
    ftd_siso_in_rs,
    ftd_siso_in_r1,
    ftd_siso_in_r2,
    ftd_siso_in_r3,
    ftd_siso_in_tx,
    ftd_siso_in_addr,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    tick,
    half_c2,
    accept_open,
    write_en,
    entry_valid,
    entry_accept,
    write_data,
    read_data_s1,
    bwd_single_s1,
    acq_single_s1,
    bwd_first_entry_s1,
    acq0_first_entry_s1,
    acq1_first_entry_s1,
    labels,
    term_metrics_c1,
    term_metrics_c2,
    term_metrics,
    bwd_source_s2,
    start_metrics,
    acq_single_s3,
    acq0_next_mid,
    acq0_next,
    acq1_next_mid,
    acq1_next,
    bwd_start,
    bwd_run_s3,
    bwd_capture_s3,
    bwd_capture_mid_s3,
    bwd_next_mid,
    bwd_next,
    seed_capture,
    capture_metrics,
    fwd_run_s3,
    fwd_metrics,
    fwd_next_mid,
    bwd_alpha_read_s2,
    bwd_first_s3,
    bwd_single_s3,
    bwd_last_s3,
    bwd_step_s3,
    bwd_metrics,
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
    bwd_alpha_addr_s2,
    fwd_alpha_addr_s3
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam integer STEPS = RADIX / 2;
  localparam integer ENTRY_W = STEPS * FTD_SISO_ENTRY_W;
  localparam integer ALPHA_W = STEPS * FTD_SM_VEC_W;
  localparam integer OFFSET_W = (RADIX == 4) ? FTD_R4_WIN_PAIR_W : FTD_WIN_W;

  input wire clk;
  input wire rst_n;
  input wire ftd_eng_hold;
  input wire ftd_siso_in_valid;
  output wire ftd_siso_in_ready;
  input wire [STEPS*FTD_EXT_W-1:0] ftd_siso_in_apri;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_rs;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r1;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r2;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r3;
  input wire [STEPS*FTD_SISO_TX_W-1:0] ftd_siso_in_tx;
  input wire [STEPS*FTD_N_W-1:0] ftd_siso_in_addr;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire tick;
  input wire half_c2;
  input wire accept_open;
  input wire write_en;
  output wire entry_valid;
  output wire entry_accept;
  output wire [ENTRY_W-1:0] write_data;
  input wire [FTD_SISO_READERS*ENTRY_W-1:0] read_data_s1;
  input wire bwd_single_s1;
  input wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s1;
  output wire [FTD_SISO_ENTRY_W-1:0] bwd_first_entry_s1;
  output wire [FTD_SISO_ENTRY_W-1:0] acq0_first_entry_s1;
  output wire [FTD_SISO_ENTRY_W-1:0] acq1_first_entry_s1;
  output wire [FTD_LABELS_W-1:0] labels;
  input wire [FTD_SM_VEC_W-1:0] term_metrics_c1;
  input wire [FTD_SM_VEC_W-1:0] term_metrics_c2;
  output wire [FTD_SM_VEC_W-1:0] term_metrics;
  input wire [FTD_SISO_SRC_W-1:0] bwd_source_s2;
  input wire [FTD_SM_VEC_W-1:0] start_metrics;
  input wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s3;
  input wire [FTD_SM_VEC_W-1:0] acq0_next_mid;
  input wire [FTD_SM_VEC_W-1:0] acq0_next;
  input wire [FTD_SM_VEC_W-1:0] acq1_next_mid;
  input wire [FTD_SM_VEC_W-1:0] acq1_next;
  output wire [FTD_SM_VEC_W-1:0] bwd_start;
  input wire bwd_run_s3;
  input wire bwd_capture_s3;
  input wire bwd_capture_mid_s3;
  input wire [FTD_SM_VEC_W-1:0] bwd_next_mid;
  input wire [FTD_SM_VEC_W-1:0] bwd_next;
  output wire seed_capture;
  output wire [FTD_SM_VEC_W-1:0] capture_metrics;
  input wire fwd_run_s3;
  input wire [FTD_SM_VEC_W-1:0] fwd_metrics;
  input wire [FTD_SM_VEC_W-1:0] fwd_next_mid;
  input wire bwd_alpha_read_s2;
  input wire bwd_first_s3;
  input wire bwd_single_s3;
  input wire bwd_last_s3;
  input wire [FTD_N_W-1:0] bwd_step_s3;
  input wire [FTD_SM_VEC_W-1:0] bwd_metrics;
  output wire ftd_siso_out_valid;
  output wire [FTD_N_W-1:0] ftd_siso_out_k;
  output wire [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_alpha;
  output wire [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_beta;
  output wire [STEPS*FTD_EXT_W-1:0] ftd_siso_out_apri;
  output wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_rs;
  output wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r1;
  output wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r2;
  output wire [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r3;
  output wire [STEPS*FTD_SISO_TX_W-1:0] ftd_siso_out_tx;
  output wire [STEPS*FTD_N_W-1:0] ftd_siso_out_addr;
  output wire ftd_siso_out_single;
  output wire ftd_siso_out_last;
  input wire [OFFSET_W-1:0] bwd_alpha_addr_s2;
  input wire [OFFSET_W-1:0] fwd_alpha_addr_s3;

  wire alpha_read_en;
  wire alpha_write_en;
  wire [ALPHA_W-1:0] alpha_write;
  wire [ALPHA_W-1:0] alpha_read;

  ftd_siso_join #(
      .RADIX(RADIX)
  ) u_join (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_eng_hold(ftd_eng_hold),
      .ftd_siso_in_valid(ftd_siso_in_valid),
      .ftd_siso_in_ready(ftd_siso_in_ready),
      .ftd_siso_in_apri(ftd_siso_in_apri),
      .ftd_siso_in_rs(ftd_siso_in_rs),
      .ftd_siso_in_r1(ftd_siso_in_r1),
      .ftd_siso_in_r2(ftd_siso_in_r2),
      .ftd_siso_in_r3(ftd_siso_in_r3),
      .ftd_siso_in_tx(ftd_siso_in_tx),
      .ftd_siso_in_addr(ftd_siso_in_addr),
      .ftd_csr_labels_a(ftd_csr_labels_a),
      .ftd_csr_labels_b(ftd_csr_labels_b),
      .tick(tick),
      .half_c2(half_c2),
      .accept_open(accept_open),
      .write_en(write_en),
      .entry_valid(entry_valid),
      .entry_accept(entry_accept),
      .write_data(write_data),
      .read_data_s1(read_data_s1),
      .bwd_single_s1(bwd_single_s1),
      .acq_single_s1(acq_single_s1),
      .bwd_first_entry_s1(bwd_first_entry_s1),
      .acq0_first_entry_s1(acq0_first_entry_s1),
      .acq1_first_entry_s1(acq1_first_entry_s1),
      .labels(labels),
      .term_metrics_c1(term_metrics_c1),
      .term_metrics_c2(term_metrics_c2),
      .term_metrics(term_metrics),
      .bwd_source_s2(bwd_source_s2),
      .start_metrics(start_metrics),
      .acq_single_s3(acq_single_s3),
      .acq0_next_mid(acq0_next_mid),
      .acq0_next(acq0_next),
      .acq1_next_mid(acq1_next_mid),
      .acq1_next(acq1_next),
      .bwd_start(bwd_start),
      .bwd_run_s3(bwd_run_s3),
      .bwd_capture_s3(bwd_capture_s3),
      .bwd_capture_mid_s3(bwd_capture_mid_s3),
      .bwd_next_mid(bwd_next_mid),
      .bwd_next(bwd_next),
      .seed_capture(seed_capture),
      .capture_metrics(capture_metrics),
      .fwd_run_s3(fwd_run_s3),
      .fwd_metrics(fwd_metrics),
      .fwd_next_mid(fwd_next_mid),
      .bwd_alpha_read_s2(bwd_alpha_read_s2),
      .alpha_read_en(alpha_read_en),
      .alpha_write_en(alpha_write_en),
      .alpha_write(alpha_write),
      .alpha_read(alpha_read),
      .bwd_first_s3(bwd_first_s3),
      .bwd_single_s3(bwd_single_s3),
      .bwd_last_s3(bwd_last_s3),
      .bwd_step_s3(bwd_step_s3),
      .bwd_metrics(bwd_metrics),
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

  ftd_siso_alpha #(
      .RADIX(RADIX)
  ) u_alpha (
      .clk(clk),
      .re(alpha_read_en),
      .raddr(bwd_alpha_addr_s2),
      .rdata(alpha_read),
      .we(alpha_write_en),
      .waddr(fwd_alpha_addr_s3),
      .wdata(alpha_write)
  );

endmodule
