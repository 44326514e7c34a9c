// Recursion core

module ftd_siso #(
    parameter LOGMAP = 1,
    parameter RADIX  = 2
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
    ftd_siso_in_single,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_seq_term_start,
    ftd_siso_term_done,
    ftd_siso_half_done,
    ftd_eng_starve,
    ftd_bm_tail,
    ftd_csr_n,
    ftd_csr_acq_len,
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
    ftd_siso_out_tx,
    ftd_siso_out_addr,
    ftd_siso_out_single,
    ftd_siso_out_last
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"
  `include "ftd_radix4_defs.vh"

  // An entry of the input buffer holds one step at radix-2 and a step pair at
  // radix-4
  localparam integer STEPS = RADIX / 2;
  localparam integer ENTRY_W = STEPS * FTD_SISO_ENTRY_W;
  localparam integer ALPHA_W = STEPS * FTD_SM_VEC_W;
  localparam integer OFFSET_W = (RADIX == 4) ? FTD_R4_WIN_PAIR_W : FTD_WIN_W;
  localparam integer WINDOW_ENTRIES = (RADIX == 4) ? FTD_R4_WIN_PAIRS : FTD_WIN;

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // The hold is read at radix-4 only. The schedule finds the single pair from
  // N, so the single flag of the input is not needed.
  input wire ftd_eng_hold;
  input wire ftd_siso_in_single;
  // verilator lint_on UNUSEDSIGNAL
  input wire ftd_siso_in_valid;
  output wire ftd_siso_in_ready;
  input wire [STEPS*FTD_EXT_W-1:0] ftd_siso_in_apri;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_rs;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r1;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r2;
  input wire [STEPS*FTD_LLR_W-1:0] ftd_siso_in_r3;
  input wire [STEPS*FTD_SISO_TX_W-1:0] ftd_siso_in_tx;
  input wire [STEPS*FTD_N_W-1:0] ftd_siso_in_addr;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  input wire ftd_seq_half_first;
  input wire ftd_seq_term_start;
  output wire ftd_siso_term_done;
  output wire ftd_siso_half_done;
  output wire ftd_eng_starve;
  input wire [FTD_SISO_TAIL_BUS_W-1:0] ftd_bm_tail;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_ACQ_W-1:0] ftd_csr_acq_len;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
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

  // Read by the bound checkers only
  // verilator lint_off UNUSEDSIGNAL
  wire busy;
  wire term_busy;
  wire [FTD_SM_VEC_W-1:0] acq0_metrics;
  wire [FTD_SM_VEC_W-1:0] acq1_metrics;
  // verilator lint_on UNUSEDSIGNAL

  // Scheduler outputs
  wire tick;
  wire half_c2;
  wire accept_open;
  wire write_en;
  wire [FTD_SISO_BANK_W-1:0] write_bank;
  wire [OFFSET_W-1:0] write_addr;
  wire [FTD_SISO_READERS-1:0] read_en;
  wire [FTD_SISO_READERS*FTD_SISO_BANK_W-1:0] read_bank;
  wire [FTD_SISO_READERS*OFFSET_W-1:0] read_addr;
  wire fwd_load_s2;
  wire fwd_run_s3;
  wire [OFFSET_W-1:0] fwd_alpha_addr_s3;
  wire bwd_load_s2;
  wire [FTD_SISO_SRC_W-1:0] bwd_source_s2;
  wire bwd_alpha_read_s2;
  wire [OFFSET_W-1:0] bwd_alpha_addr_s2;
  wire bwd_run_s3;
  wire bwd_single_s3;
  wire bwd_first_s3;
  wire [FTD_N_W-1:0] bwd_step_s3;
  wire bwd_last_s3;
  wire bwd_capture_s3;
  wire [FTD_SISO_SEED_ADDR_W-1:0] bwd_capture_addr_s3;
  wire [FTD_SISO_ACQ_UNITS-1:0] acq_load_s2;
  wire [FTD_SISO_ACQ_UNITS-1:0] acq_run_s3;
  wire [FTD_SISO_KIND_W-1:0] start_kind_s2;
  wire seed_read;
  wire [FTD_SISO_SEED_ADDR_W-1:0] seed_read_addr;
  // verilator lint_off UNUSEDSIGNAL
  // The single flags of the readers are read at radix-4 only
  wire fwd_single_s3;
  wire bwd_single_s1;
  wire bwd_capture_mid_s3;
  wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s1;
  wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s3;
  // verilator lint_on UNUSEDSIGNAL

  // Join outputs
  wire fifo_out_valid;
  wire [ENTRY_W-1:0] fifo_entry;
  wire entry_accept;
  wire [FTD_SISO_ENTRY_W-1:0] bwd_first_entry_s1;
  wire [FTD_SISO_ENTRY_W-1:0] acq0_first_entry_s1;
  wire [FTD_SISO_ENTRY_W-1:0] acq1_first_entry_s1;
  wire [FTD_LABELS_W-1:0] labels;
  wire [FTD_SM_VEC_W-1:0] term_metrics;
  wire [FTD_SM_VEC_W-1:0] bwd_start;
  wire seed_capture;
  wire alpha_read_en;
  wire alpha_write_en;

  // Schedule
  ftd_siso_sched #(
      .RADIX(RADIX)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .hold(ftd_eng_hold),
      .ftd_seq_half_start(ftd_seq_half_start),
      .ftd_seq_half_c2(ftd_seq_half_c2),
      .ftd_seq_half_first(ftd_seq_half_first),
      .ftd_csr_n(ftd_csr_n),
      .ftd_csr_acq_len(ftd_csr_acq_len),
      .entry_valid(fifo_out_valid),
      .entry_accept(entry_accept),
      .tick(tick),
      .starve(ftd_eng_starve),
      .half_c2(half_c2),
      .accept_open(accept_open),
      .half_done(ftd_siso_half_done),
      .busy(busy),
      .write_en(write_en),
      .write_bank(write_bank),
      .write_addr(write_addr),
      .read_en(read_en),
      .read_bank(read_bank),
      .read_addr(read_addr),
      .fwd_load_s2(fwd_load_s2),
      .fwd_run_s3(fwd_run_s3),
      .fwd_single_s3(fwd_single_s3),
      .fwd_alpha_addr_s3(fwd_alpha_addr_s3),
      .bwd_load_s2(bwd_load_s2),
      .bwd_source_s2(bwd_source_s2),
      .bwd_alpha_read_s2(bwd_alpha_read_s2),
      .bwd_alpha_addr_s2(bwd_alpha_addr_s2),
      .bwd_single_s1(bwd_single_s1),
      .bwd_run_s3(bwd_run_s3),
      .bwd_single_s3(bwd_single_s3),
      .bwd_first_s3(bwd_first_s3),
      .bwd_step_s3(bwd_step_s3),
      .bwd_last_s3(bwd_last_s3),
      .bwd_capture_s3(bwd_capture_s3),
      .bwd_capture_mid_s3(bwd_capture_mid_s3),
      .bwd_capture_addr_s3(bwd_capture_addr_s3),
      .acq_load_s2(acq_load_s2),
      .acq_single_s1(acq_single_s1),
      .acq_run_s3(acq_run_s3),
      .acq_single_s3(acq_single_s3),
      .start_kind_s2(start_kind_s2),
      .seed_read(seed_read),
      .seed_read_addr(seed_read_addr)
  );

  // Input buffer
  wire [FTD_SISO_READERS*ENTRY_W-1:0] read_data_s1;
  wire [ENTRY_W-1:0] fwd_entry_s1;

  ftd_siso_inbuf #(
      .RADIX(RADIX)
  ) u_inbuf (
      .clk(clk),
      .tick(tick),
      .write_en(write_en),
      .write_bank(write_bank),
      .write_addr(write_addr),
      .write_data(fifo_entry),
      .read_en(read_en),
      .read_bank(read_bank),
      .read_addr(read_addr),
      .read_data_s1(read_data_s1)
  );

  assign fwd_entry_s1 = read_data_s1[FTD_SISO_READ_FWD*ENTRY_W+:ENTRY_W];

  // Termination metrics
  // The termination init runs between frames and does not follow the hold.
  wire [FTD_SM_VEC_W-1:0] term_metrics_c1;
  wire [FTD_SM_VEC_W-1:0] term_metrics_c2;

  ftd_siso_term u_term (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_seq_term_start(ftd_seq_term_start),
      .ftd_bm_tail(ftd_bm_tail),
      .ftd_csr_labels_a(ftd_csr_labels_a),
      .ftd_csr_labels_b(ftd_csr_labels_b),
      .ftd_siso_term_done(ftd_siso_term_done),
      .busy(term_busy),
      .term_metrics_c1(term_metrics_c1),
      .term_metrics_c2(term_metrics_c2)
  );

  // Seeds and start vectors
  wire [FTD_SM_VEC_W-1:0] capture_metrics;
  wire [FTD_SM_VEC_W-1:0] start_metrics;

  ftd_siso_seed u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .capture(seed_capture),
      .capture_addr(bwd_capture_addr_s3),
      .capture_metrics(capture_metrics),
      .read_en(seed_read),
      .read_addr(seed_read_addr),
      .start_kind(start_kind_s2),
      .term_metrics(term_metrics),
      .start_metrics(start_metrics)
  );

  // Start vector of the forward unit
  wire [FTD_SM_VEC_W-1:0] alpha_init;
  localparam [FTD_SM_W-1:0] ALPHA_OTHER = FTD_SM_INIT_OTHER[FTD_SM_W-1:0];

  assign alpha_init = {{(FTD_STATES - 1) {ALPHA_OTHER}}, {FTD_SM_W{1'b0}}};

  // Recursion units
  wire [FTD_SM_VEC_W-1:0] fwd_metrics;
  wire [FTD_SM_VEC_W-1:0] bwd_metrics;
  wire [FTD_SM_VEC_W-1:0] fwd_next_mid;
  wire [FTD_SM_VEC_W-1:0] acq0_next_mid;
  wire [FTD_SM_VEC_W-1:0] acq0_next;
  wire [FTD_SM_VEC_W-1:0] acq1_next_mid;
  wire [FTD_SM_VEC_W-1:0] acq1_next;
  wire [FTD_SM_VEC_W-1:0] bwd_next_mid;
  wire [FTD_SM_VEC_W-1:0] bwd_next;

  generate
    if (RADIX == 4) begin : g_radix4
      // Forward unit
      // verilator lint_off UNUSEDSIGNAL
      // The forward unit stores its metrics before the step and after the
      // first level, never after the second
      wire [FTD_SM_VEC_W-1:0] fwd_next;
      wire [FTD_SM_VEC_W-1:0] fwd_mid;
      wire [FTD_SM_VEC_W-1:0] bwd_mid;
      wire [FTD_SM_VEC_W-1:0] acq0_mid;
      wire [FTD_SM_VEC_W-1:0] acq1_mid;
      // verilator lint_on UNUSEDSIGNAL

      // The forward unit takes step 2j first
      ftd_siso_unit_radix4 #(
          .FORWARD(1),
          .LOGMAP (LOGMAP)
      ) u_fwd (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .first_entry_s1(fwd_entry_s1[FTD_SISO_ENTRY_W-1:0]),
          .second_entry_s1(fwd_entry_s1[FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W]),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(fwd_load_s2),
          .load_metrics(alpha_init),
          .run_s3(fwd_run_s3),
          .single_s3(fwd_single_s3),
          .metrics(fwd_metrics),
          .mid_metrics(fwd_mid),
          .next_mid_metrics(fwd_next_mid),
          .next_metrics(fwd_next)
      );

      // Acquisition units
      ftd_siso_unit_radix4 #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_acq0 (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .first_entry_s1(acq0_first_entry_s1),
          .second_entry_s1(read_data_s1[FTD_SISO_READ_ACQ0*ENTRY_W+:FTD_SISO_ENTRY_W]),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(acq_load_s2[0]),
          .load_metrics(start_metrics),
          .run_s3(acq_run_s3[0]),
          .single_s3(acq_single_s3[0]),
          .metrics(acq0_metrics),
          .mid_metrics(acq0_mid),
          .next_mid_metrics(acq0_next_mid),
          .next_metrics(acq0_next)
      );

      ftd_siso_unit_radix4 #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_acq1 (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .first_entry_s1(acq1_first_entry_s1),
          .second_entry_s1(read_data_s1[FTD_SISO_READ_ACQ1*ENTRY_W+:FTD_SISO_ENTRY_W]),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(acq_load_s2[1]),
          .load_metrics(start_metrics),
          .run_s3(acq_run_s3[1]),
          .single_s3(acq_single_s3[1]),
          .metrics(acq1_metrics),
          .mid_metrics(acq1_mid),
          .next_mid_metrics(acq1_next_mid),
          .next_metrics(acq1_next)
      );

      // Backward unit
      ftd_siso_unit_radix4 #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_bwd (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .first_entry_s1(bwd_first_entry_s1),
          .second_entry_s1(read_data_s1[FTD_SISO_READ_BWD*ENTRY_W+:FTD_SISO_ENTRY_W]),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(bwd_load_s2),
          .load_metrics(bwd_start),
          .run_s3(bwd_run_s3),
          .single_s3(bwd_single_s3),
          .metrics(bwd_metrics),
          .mid_metrics(bwd_mid),
          .next_mid_metrics(bwd_next_mid),
          .next_metrics(bwd_next)
      );
    end else begin : g_radix2
      // Forward unit
      // verilator lint_off UNUSEDSIGNAL
      // The forward result is taken from the register, not from the ACS outputs
      wire [FTD_SM_VEC_W-1:0] fwd_next;
      // verilator lint_on UNUSEDSIGNAL

      ftd_siso_unit #(
          .FORWARD(1),
          .LOGMAP (LOGMAP)
      ) u_fwd (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .entry_s1(fwd_entry_s1),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(fwd_load_s2),
          .load_metrics(alpha_init),
          .run_s3(fwd_run_s3),
          .metrics(fwd_metrics),
          .next_metrics(fwd_next)
      );

      // Acquisition units
      ftd_siso_unit #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_acq0 (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .entry_s1(acq0_first_entry_s1),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(acq_load_s2[0]),
          .load_metrics(start_metrics),
          .run_s3(acq_run_s3[0]),
          .metrics(acq0_metrics),
          .next_metrics(acq0_next)
      );

      ftd_siso_unit #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_acq1 (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .entry_s1(acq1_first_entry_s1),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(acq_load_s2[1]),
          .load_metrics(start_metrics),
          .run_s3(acq_run_s3[1]),
          .metrics(acq1_metrics),
          .next_metrics(acq1_next)
      );

      // Backward unit
      ftd_siso_unit #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_bwd (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .entry_s1(bwd_first_entry_s1),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(bwd_load_s2),
          .load_metrics(bwd_start),
          .run_s3(bwd_run_s3),
          .metrics(bwd_metrics),
          .next_metrics(bwd_next)
      );

      // Radix-4 metrics at rest
      assign fwd_next_mid  = {FTD_SM_VEC_W{1'b0}};
      assign acq0_next_mid = {FTD_SM_VEC_W{1'b0}};
      assign acq1_next_mid = {FTD_SM_VEC_W{1'b0}};
      assign bwd_next_mid  = {FTD_SM_VEC_W{1'b0}};
    end
  endgenerate

  // Alpha buffer
  wire [ALPHA_W-1:0] alpha_write;
  wire [ALPHA_W-1:0] alpha_read;

  ftd_ram_1r1w #(
      .WIDTH(ALPHA_W),
      .DEPTH(WINDOW_ENTRIES),
      .ADDR_WIDTH(OFFSET_W)
  ) u_alpha (
      .clk(clk),
      .re(alpha_read_en),
      .raddr(bwd_alpha_addr_s2),
      .rdata(alpha_read),
      .we(alpha_write_en),
      .waddr(fwd_alpha_addr_s3),
      .wdata(alpha_write)
  );

  // Input stage, selects between the units and output registers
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
      .entry_valid(fifo_out_valid),
      .entry_accept(entry_accept),
      .write_data(fifo_entry),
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

endmodule
