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

  localparam integer STEPS = RADIX / 2;

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // The hold and the single flag of the last input pair exist at radix-4 only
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
  output reg ftd_siso_out_valid;
  output reg [FTD_N_W-1:0] ftd_siso_out_k;
  output reg [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_alpha;
  output reg [STEPS*FTD_SM_VEC_W-1:0] ftd_siso_out_beta;
  output reg [STEPS*FTD_EXT_W-1:0] ftd_siso_out_apri;
  output reg [STEPS*FTD_LLR_W-1:0] ftd_siso_out_rs;
  output reg [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r1;
  output reg [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r2;
  output reg [STEPS*FTD_LLR_W-1:0] ftd_siso_out_r3;
  output reg [STEPS*FTD_SISO_TX_W-1:0] ftd_siso_out_tx;
  output reg [STEPS*FTD_N_W-1:0] ftd_siso_out_addr;
  output wire ftd_siso_out_single;
  output reg ftd_siso_out_last;

  // Signals of either core that the bound checkers read
  // verilator lint_off UNUSEDSIGNAL
  // At radix-4 these are read by the bound checker only
  wire tick;
  wire [FTD_SISO_READERS-1:0] read_en;
  wire [FTD_SISO_READERS*FTD_SISO_BANK_W-1:0] read_bank;
  wire fwd_run_s3;
  wire bwd_run_s3;
  wire [FTD_SISO_ACQ_UNITS-1:0] acq_run_s3;
  wire [FTD_SM_VEC_W-1:0] fwd_metrics;
  wire [FTD_SM_VEC_W-1:0] bwd_metrics;
  wire busy;
  wire term_busy;
  wire [FTD_SM_VEC_W-1:0] acq0_metrics;
  wire [FTD_SM_VEC_W-1:0] acq1_metrics;
  // verilator lint_on UNUSEDSIGNAL

  generate
    if (RADIX == 4) begin : g_radix4
      localparam integer PAIR_ENTRY_W = FTD_R4_STEPS * FTD_SISO_ENTRY_W;
      wire half_c2;
      wire out_pair;
      wire [FTD_N_W-1:0] out_step;
      wire out_last;
      wire out_single;
      wire [FTD_R4_PAIR_SM_W-1:0] out_alpha;
      wire [FTD_R4_PAIR_SM_W-1:0] out_beta;
      wire [PAIR_ENTRY_W-1:0] out_entry;
      reg single_q;

      // Core at two steps per cycle
      ftd_siso_radix4 #(
          .LOGMAP(LOGMAP)
      ) u_core (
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
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_seq_half_c2(ftd_seq_half_c2),
          .ftd_seq_half_first(ftd_seq_half_first),
          .ftd_seq_term_start(ftd_seq_term_start),
          .ftd_siso_term_done(ftd_siso_term_done),
          .ftd_siso_half_done(ftd_siso_half_done),
          .ftd_eng_starve(ftd_eng_starve),
          .ftd_bm_tail(ftd_bm_tail),
          .ftd_csr_n(ftd_csr_n),
          .ftd_csr_acq_len(ftd_csr_acq_len),
          .ftd_csr_labels_a(ftd_csr_labels_a),
          .ftd_csr_labels_b(ftd_csr_labels_b),
          .ftd_csr_corr(ftd_csr_corr),
          .half_c2(half_c2),
          .out_pair(out_pair),
          .out_step(out_step),
          .out_last(out_last),
          .out_single(out_single),
          .out_alpha(out_alpha),
          .out_beta(out_beta),
          .out_entry(out_entry),
          .tick(tick),
          .busy(busy),
          .term_busy(term_busy),
          .read_en(read_en),
          .read_bank(read_bank),
          .fwd_run_s3(fwd_run_s3),
          .bwd_run_s3(bwd_run_s3),
          .acq_run_s3(acq_run_s3),
          .fwd_metrics(fwd_metrics),
          .bwd_metrics(bwd_metrics),
          .acq0_metrics(acq0_metrics),
          .acq1_metrics(acq1_metrics)
      );

      // Output register, kept while the engine is held
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ftd_siso_out_valid <= 1'b0;
          ftd_siso_out_last <= 1'b0;
          single_q <= 1'b0;
        end else if (!ftd_eng_hold) begin
          ftd_siso_out_valid <= out_pair;
          ftd_siso_out_last <= out_pair && out_last;
          single_q <= out_pair && out_single;
        end
      end

      assign ftd_siso_out_single = single_q;

      always @(posedge clk) begin
        if (out_pair) begin
          ftd_siso_out_k <= out_step;
          ftd_siso_out_alpha <= out_alpha;
          ftd_siso_out_beta <= out_beta;
        end
      end

      // Unpack the stored inputs of both steps
      genvar half;
      for (half = 0; half < FTD_R4_STEPS; half = half + 1) begin : g_step
        localparam [FTD_N_W-1:0] STEP_OFFSET = half;
        wire [FTD_SISO_ENTRY_W-1:0] entry;
        wire [ FTD_SISO_SIDE_W-1:0] side;

        assign entry = out_entry[half*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W];
        assign side  = entry[FTD_SISO_SIDE_LSB+:FTD_SISO_SIDE_W];

        always @(posedge clk) begin
          if (out_pair) begin
            ftd_siso_out_apri[half*FTD_EXT_W+:FTD_EXT_W] <= entry[FTD_SISO_APRI_LSB+:FTD_EXT_W];
            ftd_siso_out_r1[half*FTD_LLR_W+:FTD_LLR_W] <= entry[FTD_SISO_R1_LSB+:FTD_LLR_W];
            ftd_siso_out_r2[half*FTD_LLR_W+:FTD_LLR_W] <= entry[FTD_SISO_R2_LSB+:FTD_LLR_W];
            ftd_siso_out_r3[half*FTD_LLR_W+:FTD_LLR_W] <= entry[FTD_SISO_R3_LSB+:FTD_LLR_W];
            ftd_siso_out_rs[half*FTD_LLR_W+:FTD_LLR_W] <= half_c2 ? {FTD_LLR_W{1'b0}} :
                side[FTD_SISO_SIDE_RS_LSB+:FTD_LLR_W];
            ftd_siso_out_tx[half*FTD_SISO_TX_W+:FTD_SISO_TX_W] <= half_c2 ?
                {FTD_SISO_TX_W{1'b0}} : side[FTD_SISO_SIDE_TX_LSB+:FTD_SISO_TX_W];
            ftd_siso_out_addr[half*FTD_N_W+:FTD_N_W] <= half_c2 ? side : out_step | STEP_OFFSET;
          end
        end
      end
    end else begin : g_radix2
      // No single pairs and no starving at radix-2
      assign ftd_siso_out_single = 1'b0;
      assign ftd_eng_starve = 1'b0;

      // Scheduler outputs
      wire half_c2;
      wire accept_open;
      wire write_en;
      wire [FTD_SISO_BANK_W-1:0] write_bank;
      wire [FTD_WIN_W-1:0] write_addr;
      wire [FTD_SISO_READERS*FTD_WIN_W-1:0] read_addr;
      wire fwd_load_s2;
      wire [FTD_WIN_W-1:0] fwd_alpha_addr_s3;
      wire bwd_load_s2;
      wire [FTD_SISO_SRC_W-1:0] bwd_source_s2;
      wire bwd_alpha_read_s2;
      wire [FTD_WIN_W-1:0] bwd_alpha_addr_s2;
      wire bwd_first_s3;
      wire [FTD_N_W-1:0] bwd_step_s3;
      wire bwd_last_s3;
      wire bwd_capture_s3;
      wire [FTD_SISO_SEED_ADDR_W-1:0] bwd_capture_addr_s3;
      wire [FTD_SISO_ACQ_UNITS-1:0] acq_load_s2;
      wire [FTD_SISO_KIND_W-1:0] start_kind_s2;
      wire seed_read;
      wire [FTD_SISO_SEED_ADDR_W-1:0] seed_read_addr;

      // Input stage
      wire fifo_in_ready;
      wire fifo_out_valid;
      wire [FTD_SISO_ENTRY_W-1:0] fifo_entry;
      wire [FTD_SISO_ENTRY_W-1:0] in_entry;
      wire [FTD_SISO_SIDE_W-1:0] in_side;
      // verilator lint_off UNUSEDSIGNAL
      // The fill level of the input stage is not needed
      wire [FTD_SISO_IN_COUNT_W-1:0] fifo_count;
      // verilator lint_on UNUSEDSIGNAL
      wire step_accept;

      // Keep the address in constituent-2 entries and rs, tx otherwise
      assign in_side = half_c2 ? ftd_siso_in_addr :
        {{FTD_SISO_SIDE_PAD_W{1'b0}}, ftd_siso_in_tx, ftd_siso_in_rs};
      assign in_entry = {in_side, ftd_siso_in_r3, ftd_siso_in_r2, ftd_siso_in_r1, ftd_siso_in_apri};
      assign ftd_siso_in_ready = accept_open && fifo_in_ready;
      assign step_accept = ftd_siso_in_valid && ftd_siso_in_ready;

      ftd_fifo #(
          .WIDTH(FTD_SISO_ENTRY_W),
          .DEPTH(FTD_SISO_IN_DEPTH),
          .COUNT_WIDTH(FTD_SISO_IN_COUNT_W)
      ) u_in_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(step_accept),
          .in_ready(fifo_in_ready),
          .in_data(in_entry),
          .out_valid(fifo_out_valid),
          .out_ready(tick && write_en),
          .out_data(fifo_entry),
          .count(fifo_count)
      );

      // Schedule
      ftd_siso_sched u_sched (
          .clk(clk),
          .rst_n(rst_n),
          .ftd_seq_half_start(ftd_seq_half_start),
          .ftd_seq_half_c2(ftd_seq_half_c2),
          .ftd_seq_half_first(ftd_seq_half_first),
          .ftd_csr_n(ftd_csr_n),
          .ftd_csr_acq_len(ftd_csr_acq_len),
          .step_valid(fifo_out_valid),
          .step_accept(step_accept),
          .tick(tick),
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
          .fwd_alpha_addr_s3(fwd_alpha_addr_s3),
          .bwd_load_s2(bwd_load_s2),
          .bwd_source_s2(bwd_source_s2),
          .bwd_alpha_read_s2(bwd_alpha_read_s2),
          .bwd_alpha_addr_s2(bwd_alpha_addr_s2),
          .bwd_run_s3(bwd_run_s3),
          .bwd_first_s3(bwd_first_s3),
          .bwd_step_s3(bwd_step_s3),
          .bwd_last_s3(bwd_last_s3),
          .bwd_capture_s3(bwd_capture_s3),
          .bwd_capture_addr_s3(bwd_capture_addr_s3),
          .acq_load_s2(acq_load_s2),
          .acq_run_s3(acq_run_s3),
          .start_kind_s2(start_kind_s2),
          .seed_read(seed_read),
          .seed_read_addr(seed_read_addr)
      );

      // Input buffer
      wire [FTD_SISO_READERS*FTD_SISO_ENTRY_W-1:0] read_data_s1;

      ftd_siso_inbuf u_inbuf (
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

      // Termination metrics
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
      wire [FTD_SM_VEC_W-1:0] bwd_next;
      wire [FTD_SM_VEC_W-1:0] start_metrics;

      ftd_siso_seed u_seed (
          .clk(clk),
          .rst_n(rst_n),
          .capture(tick && bwd_run_s3 && bwd_capture_s3),
          .capture_addr(bwd_capture_addr_s3),
          .capture_metrics(bwd_next),
          .read_en(seed_read),
          .read_addr(seed_read_addr),
          .start_kind(start_kind_s2),
          .term_metrics(half_c2 ? term_metrics_c2 : term_metrics_c1),
          .start_metrics(start_metrics)
      );

      // Labels of the current constituent
      wire [FTD_LABELS_W-1:0] labels;
      assign labels = half_c2 ? ftd_csr_labels_b : ftd_csr_labels_a;

      // Forward unit
      wire [FTD_SM_VEC_W-1:0] alpha_init;
      // verilator lint_off UNUSEDSIGNAL
      // The forward result is taken from the register, not from the ACS outputs
      wire [FTD_SM_VEC_W-1:0] fwd_next;
      // verilator lint_on UNUSEDSIGNAL
      localparam [FTD_SM_W-1:0] ALPHA_OTHER = FTD_SM_INIT_OTHER[FTD_SM_W-1:0];

      assign alpha_init = {{(FTD_STATES - 1) {ALPHA_OTHER}}, {FTD_SM_W{1'b0}}};

      ftd_siso_unit #(
          .FORWARD(1),
          .LOGMAP (LOGMAP)
      ) u_fwd (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .entry_s1(read_data_s1[FTD_SISO_READ_FWD*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W]),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(fwd_load_s2),
          .load_metrics(alpha_init),
          .run_s3(fwd_run_s3),
          .metrics(fwd_metrics),
          .next_metrics(fwd_next)
      );

      // Acquisition units
      wire [FTD_SM_VEC_W-1:0] acq0_next;
      wire [FTD_SM_VEC_W-1:0] acq1_next;

      ftd_siso_unit #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_acq0 (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .entry_s1(read_data_s1[FTD_SISO_READ_ACQ0*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W]),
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
          .entry_s1(read_data_s1[FTD_SISO_READ_ACQ1*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W]),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(acq_load_s2[1]),
          .load_metrics(start_metrics),
          .run_s3(acq_run_s3[1]),
          .metrics(acq1_metrics),
          .next_metrics(acq1_next)
      );

      // Backward unit, started from an acquisition unit or a start vector
      reg [FTD_SM_VEC_W-1:0] bwd_start;

      always @(*) begin
        case (bwd_source_s2)
          FTD_SISO_SRC_ACQ0: bwd_start = acq0_next;
          FTD_SISO_SRC_ACQ1: bwd_start = acq1_next;
          default: bwd_start = start_metrics;
        endcase
      end

      ftd_siso_unit #(
          .FORWARD(0),
          .LOGMAP (LOGMAP)
      ) u_bwd (
          .clk(clk),
          .enable(tick),
          .c2(half_c2),
          .entry_s1(read_data_s1[FTD_SISO_READ_BWD*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W]),
          .labels(labels),
          .corr_table(ftd_csr_corr),
          .load_s2(bwd_load_s2),
          .load_metrics(bwd_start),
          .run_s3(bwd_run_s3),
          .metrics(bwd_metrics),
          .next_metrics(bwd_next)
      );

      // Alpha buffer
      // The first backward step of a window takes its alpha from a bypass
      // register, because the forward unit rewrites that entry in the same cycle.
      wire [FTD_SM_VEC_W-1:0] alpha_read;
      reg  [FTD_SM_VEC_W-1:0] alpha_bypass;
      wire [FTD_SM_VEC_W-1:0] alpha_s3;

      ftd_ram_1r1w #(
          .WIDTH(FTD_SM_VEC_W),
          .DEPTH(FTD_WIN),
          .ADDR_WIDTH(FTD_WIN_W)
      ) u_alpha (
          .clk(clk),
          .re(tick && bwd_alpha_read_s2),
          .raddr(bwd_alpha_addr_s2),
          .rdata(alpha_read),
          .we(tick && fwd_run_s3),
          .waddr(fwd_alpha_addr_s3),
          .wdata(fwd_metrics)
      );

      always @(posedge clk) begin
        if (tick && fwd_run_s3) begin
          alpha_bypass <= fwd_metrics;
        end
      end

      assign alpha_s3 = bwd_first_s3 ? alpha_bypass : alpha_read;

      // Carry the backward entry to the output
      reg [FTD_SISO_ENTRY_W-1:0] bwd_entry_s2;
      reg [FTD_SISO_ENTRY_W-1:0] bwd_entry_s3;

      always @(posedge clk) begin
        if (tick) begin
          bwd_entry_s2 <= read_data_s1[FTD_SISO_READ_BWD*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W];
          bwd_entry_s3 <= bwd_entry_s2;
        end
      end

      // Output register
      wire out_step;
      wire [FTD_SISO_SIDE_W-1:0] out_side;

      assign out_step = tick && bwd_run_s3;
      assign out_side = bwd_entry_s3[FTD_SISO_SIDE_LSB+:FTD_SISO_SIDE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ftd_siso_out_valid <= 1'b0;
          ftd_siso_out_last  <= 1'b0;
        end else begin
          ftd_siso_out_valid <= out_step;
          ftd_siso_out_last  <= out_step && bwd_last_s3;
        end
      end

      always @(posedge clk) begin
        if (out_step) begin
          ftd_siso_out_k <= bwd_step_s3;
          ftd_siso_out_alpha <= alpha_s3;
          ftd_siso_out_beta <= bwd_metrics;
          ftd_siso_out_apri <= bwd_entry_s3[FTD_SISO_APRI_LSB+:FTD_EXT_W];
          ftd_siso_out_r1 <= bwd_entry_s3[FTD_SISO_R1_LSB+:FTD_LLR_W];
          ftd_siso_out_r2 <= bwd_entry_s3[FTD_SISO_R2_LSB+:FTD_LLR_W];
          ftd_siso_out_r3 <= bwd_entry_s3[FTD_SISO_R3_LSB+:FTD_LLR_W];
          ftd_siso_out_rs <= half_c2 ? {FTD_LLR_W{1'b0}} : out_side[FTD_SISO_SIDE_RS_LSB+:FTD_LLR_W];
          ftd_siso_out_tx <= half_c2 ? {FTD_SISO_TX_W{1'b0}} :
            out_side[FTD_SISO_SIDE_TX_LSB+:FTD_SISO_TX_W];
          ftd_siso_out_addr <= half_c2 ? out_side : bwd_step_s3;
        end
      end
    end
  endgenerate

endmodule
