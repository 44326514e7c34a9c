// Recursion core checkers

module ftd_siso_sva #(
    parameter int STATES = 16,
    parameter int METRIC_W = 12,
    parameter int N_W = 14,
    parameter int READERS = 4,
    parameter int BANK_W = 3,
    parameter int BANKS = 6,
    parameter int WINDOW = 64,
    parameter int ACQ_W = 8,
    parameter int ACQ_MAX = 128,
    parameter int N_MIN = 256,
    parameter int N_MAX = 8920,
    parameter int RADIX = 2
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic tick,
    input logic busy,
    input logic term_busy,
    input logic [READERS-1:0] read_en,
    input logic [READERS*BANK_W-1:0] read_bank,
    input logic fwd_run_s3,
    input logic bwd_run_s3,
    input logic [1:0] acq_run_s3,
    input logic [STATES*METRIC_W-1:0] fwd_metrics,
    input logic [STATES*METRIC_W-1:0] bwd_metrics,
    input logic [STATES*METRIC_W-1:0] acq0_metrics,
    input logic [STATES*METRIC_W-1:0] acq1_metrics,
    input logic [N_W-1:0] ftd_csr_n,
    input logic [ACQ_W-1:0] ftd_csr_acq_len,
    input logic ftd_seq_half_start,
    input logic ftd_seq_term_start,
    input logic ftd_siso_half_done,
    input logic ftd_siso_term_done,
    input logic ftd_siso_in_valid,
    input logic ftd_siso_in_ready,
    input logic ftd_siso_out_valid,
    input logic [N_W-1:0] ftd_siso_out_k,
    input logic ftd_siso_out_single,
    input logic ftd_siso_out_last
);

  localparam int HALF_MODULUS = 1 << (METRIC_W - 1);
  localparam int STEPS = RADIX / 2;

  // The radix-4 core keeps every register while the engine is held, so only
  // cycles with the hold low count
  logic enable;
  assign enable = (RADIX == 4) ? !hold : 1'b1;

  // Spread of a modulo metric vector, taken relative to state 0
  function automatic int spread(input logic [STATES*METRIC_W-1:0] metrics);
    logic [METRIC_W-1:0] difference;
    int relative;
    int low;
    int high;
    low  = 0;
    high = 0;
    for (int state = 1; state < STATES; state++) begin
      difference = metrics[state*METRIC_W+:METRIC_W] - metrics[METRIC_W-1:0];
      relative = int'($signed(difference));
      low = (relative < low) ? relative : low;
      high = (relative > high) ? relative : high;
    end
    return high - low;
  endfunction

  // Two readers never share a bank
  for (genvar first = 0; first < READERS; first++) begin : g_first
    a_bank_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        tick && read_en[first] |-> int'(read_bank[first*BANK_W+:BANK_W]) < BANKS);
    for (genvar second = first + 1; second < READERS; second++) begin : g_second
      a_bank_conflict :
      assert property (@(posedge clk) disable iff (!rst_n)
          tick && read_en[first] && read_en[second]
          |-> read_bank[first*BANK_W+:BANK_W] != read_bank[second*BANK_W+:BANK_W]);
    end
  end

  // State-metric spread under half the modulus on every step
  a_spread_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) tick && fwd_run_s3 |-> spread(
      fwd_metrics
  ) < HALF_MODULUS);
  a_spread_bwd :
  assert property (@(posedge clk) disable iff (!rst_n) tick && bwd_run_s3 |-> spread(
      bwd_metrics
  ) < HALF_MODULUS);
  a_spread_acq0 :
  assert property (@(posedge clk) disable iff (!rst_n) tick && acq_run_s3[0] |-> spread(
      acq0_metrics
  ) < HALF_MODULUS);
  a_spread_acq1 :
  assert property (@(posedge clk) disable iff (!rst_n) tick && acq_run_s3[1] |-> spread(
      acq1_metrics
  ) < HALF_MODULUS);

  // Track the output order, windows ascending and steps descending
  // At radix-4 a pair is named by its low step
  logic active;
  logic idle;
  int   expect_k;
  int   out_count;
  int   out_total;

  function automatic int window_top(input int base, input int n);
    int top;
    top = (base + WINDOW - 1 < n) ? base + WINDOW - 1 : n - 1;
    return top - top % STEPS;
  endfunction

  assign out_total = (int'(ftd_csr_n) + STEPS - 1) / STEPS;

  // A half may start in the cycle that reports the end of the previous one
  assign idle = !active || (ftd_siso_half_done && enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      expect_k <= 0;
      out_count <= 0;
    end else begin
      if (ftd_siso_half_done && enable) begin
        active <= 1'b0;
      end
      if (ftd_seq_half_start && idle) begin
        active <= 1'b1;
        expect_k <= window_top(0, int'(ftd_csr_n));
        out_count <= 0;
      end
      if (ftd_siso_out_valid && enable) begin
        out_count <= out_count + 1;
        if (expect_k % WINDOW == 0) begin
          expect_k <= window_top(expect_k + WINDOW, int'(ftd_csr_n));
        end else begin
          expect_k <= expect_k - STEPS;
        end
      end
    end
  end

  // Every step of a half is output exactly once and in order
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid && enable |-> active && int'(ftd_siso_out_k) == expect_k &&
      out_count < out_total);
  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid && enable |-> ftd_siso_out_last == (out_count == out_total - 1));
  a_out_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid && enable |-> ftd_siso_out_single ==
      (RADIX == 4 && int'(ftd_siso_out_k) + 1 == int'(ftd_csr_n)));
  a_half_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_half_done && enable |-> active && out_count == out_total);

  // Profile within the range the schedule is built for
  a_profile_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_seq_half_start |-> int'(ftd_csr_acq_len) <= ACQ_MAX &&
      int'(ftd_csr_n) >= N_MIN && int'(ftd_csr_n) <= N_MAX);

  // Handshake sanity
  a_last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_siso_out_last |-> ftd_siso_out_valid);
  a_ready_in_half :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_siso_in_ready |-> busy);
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ftd_siso_in_ready);
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_in_valid && !ftd_siso_in_ready |=> ftd_siso_in_valid);
  a_half_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start |-> idle && !term_busy);
  a_term_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_seq_term_start |-> idle && !term_busy);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_half_done && enable |=> !ftd_siso_half_done);
  a_term_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_siso_term_done |=> !ftd_siso_term_done);

endmodule

bind ftd_siso ftd_siso_sva #(
    .RADIX(RADIX)
) u_siso_sva (
    .clk(clk),
    .rst_n(rst_n),
    .hold(ftd_eng_hold),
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
    .acq1_metrics(acq1_metrics),
    .ftd_csr_n(ftd_csr_n),
    .ftd_csr_acq_len(ftd_csr_acq_len),
    .ftd_seq_half_start(ftd_seq_half_start),
    .ftd_seq_term_start(ftd_seq_term_start),
    .ftd_siso_half_done(ftd_siso_half_done),
    .ftd_siso_term_done(ftd_siso_term_done),
    .ftd_siso_in_valid(ftd_siso_in_valid),
    .ftd_siso_in_ready(ftd_siso_in_ready),
    .ftd_siso_out_valid(ftd_siso_out_valid),
    .ftd_siso_out_k(ftd_siso_out_k),
    .ftd_siso_out_single(ftd_siso_out_single),
    .ftd_siso_out_last(ftd_siso_out_last)
);
