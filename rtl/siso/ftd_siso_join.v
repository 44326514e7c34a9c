// Recursion core join

module ftd_siso_join #(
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
    alpha_read_en,
    alpha_write_en,
    alpha_write,
    alpha_read,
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
    ftd_siso_out_last
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  localparam integer STEPS = RADIX / 2;
  localparam integer ENTRY_W = STEPS * FTD_SISO_ENTRY_W;
  localparam integer ALPHA_W = STEPS * FTD_SM_VEC_W;

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // The hold and the single flags are read at radix-4 only
  input wire ftd_eng_hold;
  input wire bwd_single_s1;
  input wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s1;
  input wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s3;
  input wire bwd_capture_mid_s3;
  input wire [FTD_SM_VEC_W-1:0] acq0_next_mid;
  input wire [FTD_SM_VEC_W-1:0] acq1_next_mid;
  input wire [FTD_SM_VEC_W-1:0] bwd_next_mid;
  input wire [FTD_SM_VEC_W-1:0] fwd_next_mid;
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
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire tick;
  input wire half_c2;
  input wire accept_open;
  input wire write_en;
  output wire entry_valid;
  output wire entry_accept;
  output wire [ENTRY_W-1:0] write_data;
  // verilator lint_off UNUSEDSIGNAL
  // Only the backward reader's entry is carried to the output here
  input wire [FTD_SISO_READERS*ENTRY_W-1:0] read_data_s1;
  // verilator lint_on UNUSEDSIGNAL
  output wire [FTD_SISO_ENTRY_W-1:0] bwd_first_entry_s1;
  output wire [FTD_SISO_ENTRY_W-1:0] acq0_first_entry_s1;
  output wire [FTD_SISO_ENTRY_W-1:0] acq1_first_entry_s1;
  output wire [FTD_LABELS_W-1:0] labels;
  input wire [FTD_SM_VEC_W-1:0] term_metrics_c1;
  input wire [FTD_SM_VEC_W-1:0] term_metrics_c2;
  output wire [FTD_SM_VEC_W-1:0] term_metrics;
  input wire [FTD_SISO_SRC_W-1:0] bwd_source_s2;
  input wire [FTD_SM_VEC_W-1:0] start_metrics;
  input wire [FTD_SM_VEC_W-1:0] acq0_next;
  input wire [FTD_SM_VEC_W-1:0] acq1_next;
  output reg [FTD_SM_VEC_W-1:0] bwd_start;
  input wire bwd_run_s3;
  input wire bwd_capture_s3;
  input wire [FTD_SM_VEC_W-1:0] bwd_next;
  output wire seed_capture;
  output wire [FTD_SM_VEC_W-1:0] capture_metrics;
  input wire fwd_run_s3;
  input wire [FTD_SM_VEC_W-1:0] fwd_metrics;
  input wire bwd_alpha_read_s2;
  output wire alpha_read_en;
  output wire alpha_write_en;
  output wire [ALPHA_W-1:0] alpha_write;
  input wire [ALPHA_W-1:0] alpha_read;
  input wire bwd_first_s3;
  input wire bwd_single_s3;
  input wire bwd_last_s3;
  input wire [FTD_N_W-1:0] bwd_step_s3;
  input wire [FTD_SM_VEC_W-1:0] bwd_metrics;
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

  wire enable;
  wire fifo_in_ready;
  wire [ENTRY_W-1:0] in_entry;
  wire [ENTRY_W-1:0] bwd_entry_s1;
  // verilator lint_off UNUSEDSIGNAL
  // The fill level of the input stage is not needed
  wire [FTD_SISO_IN_COUNT_W-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [ALPHA_W-1:0] out_beta;

  // Keep every register while the engine is held
  assign enable = (RADIX == 4) ? !ftd_eng_hold : 1'b1;

  // Pack each step, the address in constituent-2 entries and rs, tx otherwise
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_pack
      wire [FTD_SISO_SIDE_W-1:0] side;

      assign side = half_c2 ? ftd_siso_in_addr[step*FTD_N_W+:FTD_N_W] : {
        {FTD_SISO_SIDE_PAD_W{1'b0}},
        ftd_siso_in_tx[step*FTD_SISO_TX_W+:FTD_SISO_TX_W],
        ftd_siso_in_rs[step*FTD_LLR_W+:FTD_LLR_W]
      };
      assign in_entry[step*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W] = {
        side,
        ftd_siso_in_r3[step*FTD_LLR_W+:FTD_LLR_W],
        ftd_siso_in_r2[step*FTD_LLR_W+:FTD_LLR_W],
        ftd_siso_in_r1[step*FTD_LLR_W+:FTD_LLR_W],
        ftd_siso_in_apri[step*FTD_EXT_W+:FTD_EXT_W]
      };
    end
  endgenerate

  // Input stage
  assign ftd_siso_in_ready = enable && accept_open && fifo_in_ready;
  assign entry_accept = ftd_siso_in_valid && ftd_siso_in_ready;

  ftd_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FTD_SISO_IN_DEPTH),
      .COUNT_WIDTH(FTD_SISO_IN_COUNT_W)
  ) u_in_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(entry_accept),
      .in_ready(fifo_in_ready),
      .in_data(in_entry),
      .out_valid(entry_valid),
      .out_ready(tick && write_en),
      .out_data(write_data),
      .count(fifo_count)
  );

  // Select the labels and end metrics of the current constituent
  assign labels = half_c2 ? ftd_csr_labels_b : ftd_csr_labels_a;
  assign term_metrics = half_c2 ? term_metrics_c2 : term_metrics_c1;

  assign bwd_entry_s1 = read_data_s1[FTD_SISO_READ_BWD*ENTRY_W+:ENTRY_W];
  assign seed_capture = tick && bwd_run_s3 && bwd_capture_s3;

  generate
    if (RADIX == 4) begin : g_radix4
      wire [ENTRY_W-1:0] acq0_entry_s1;
      wire [ENTRY_W-1:0] acq1_entry_s1;

      assign acq0_entry_s1 = read_data_s1[FTD_SISO_READ_ACQ0*ENTRY_W+:ENTRY_W];
      assign acq1_entry_s1 = read_data_s1[FTD_SISO_READ_ACQ1*ENTRY_W+:ENTRY_W];

      // Split each reader's pair into the steps of its two levels
      // The backward and acquisition units take step 2j + 1 first, or step 2j
      // alone in a single pair.
      assign bwd_first_entry_s1 = bwd_single_s1 ? bwd_entry_s1[FTD_SISO_ENTRY_W-1:0] :
          bwd_entry_s1[FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W];
      assign acq0_first_entry_s1 = acq_single_s1[0] ? acq0_entry_s1[FTD_SISO_ENTRY_W-1:0] :
          acq0_entry_s1[FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W];
      assign acq1_first_entry_s1 = acq_single_s1[1] ? acq1_entry_s1[FTD_SISO_ENTRY_W-1:0] :
          acq1_entry_s1[FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W];

      // Start the backward unit from an acquisition unit or a start vector
      // An acquisition of one step ends on a single pair, so its result is
      // the first level's.
      always @(*) begin
        case (bwd_source_s2)
          FTD_SISO_SRC_ACQ0: bwd_start = acq_single_s3[0] ? acq0_next_mid : acq0_next;
          FTD_SISO_SRC_ACQ1: bwd_start = acq_single_s3[1] ? acq1_next_mid : acq1_next;
          default: bwd_start = start_metrics;
        endcase
      end

      // Seed from the first level at odd positions and in single pairs
      assign capture_metrics = bwd_capture_mid_s3 ? bwd_next_mid : bwd_next;

      // Store alpha of step 2j low and 2j + 1 high
      assign alpha_write = {fwd_next_mid, fwd_metrics};

      // Output beta_{2j+1} low and beta_{2j+2} high
      // A single pair holds step N - 1, whose beta_N is the register itself.
      assign out_beta = {bwd_metrics, bwd_single_s3 ? bwd_metrics : bwd_next_mid};
    end else begin : g_radix2
      assign bwd_first_entry_s1  = bwd_entry_s1;
      assign acq0_first_entry_s1 = read_data_s1[FTD_SISO_READ_ACQ0*ENTRY_W+:ENTRY_W];
      assign acq1_first_entry_s1 = read_data_s1[FTD_SISO_READ_ACQ1*ENTRY_W+:ENTRY_W];

      // Start the backward unit from an acquisition unit or a start vector
      always @(*) begin
        case (bwd_source_s2)
          FTD_SISO_SRC_ACQ0: bwd_start = acq0_next;
          FTD_SISO_SRC_ACQ1: bwd_start = acq1_next;
          default: bwd_start = start_metrics;
        endcase
      end

      assign capture_metrics = bwd_next;
      assign alpha_write = fwd_metrics;
      assign out_beta = bwd_metrics;
    end
  endgenerate

  // Alpha buffer ports
  // The first backward entry of a window takes its alpha from a bypass
  // register, because the forward unit rewrites that entry in the same cycle.
  reg  [ALPHA_W-1:0] alpha_bypass;
  wire [ALPHA_W-1:0] alpha_s3;

  assign alpha_read_en  = tick && bwd_alpha_read_s2;
  assign alpha_write_en = tick && fwd_run_s3;

  always @(posedge clk) begin
    if (tick && fwd_run_s3) begin
      alpha_bypass <= alpha_write;
    end
  end

  assign alpha_s3 = bwd_first_s3 ? alpha_bypass : alpha_read;

  // Carry the backward entry to the output
  reg [ENTRY_W-1:0] bwd_entry_s2;
  reg [ENTRY_W-1:0] bwd_entry_s3;

  always @(posedge clk) begin
    if (tick) begin
      bwd_entry_s2 <= bwd_entry_s1;
      bwd_entry_s3 <= bwd_entry_s2;
    end
  end

  // Output register, kept while the engine is held
  wire out_valid;
  reg  single_q;

  assign out_valid = tick && bwd_run_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_siso_out_valid <= 1'b0;
      ftd_siso_out_last <= 1'b0;
      single_q <= 1'b0;
    end else if (enable) begin
      ftd_siso_out_valid <= out_valid;
      ftd_siso_out_last <= out_valid && bwd_last_s3;
      single_q <= out_valid && bwd_single_s3;
    end
  end

  assign ftd_siso_out_single = single_q;

  always @(posedge clk) begin
    if (out_valid) begin
      ftd_siso_out_k <= bwd_step_s3;
      ftd_siso_out_alpha <= alpha_s3;
      ftd_siso_out_beta <= out_beta;
    end
  end

  // Unpack the stored inputs of each step
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_unpack
      localparam [FTD_N_W-1:0] STEP_OFFSET = step;
      wire [FTD_SISO_ENTRY_W-1:0] entry;
      wire [ FTD_SISO_SIDE_W-1:0] side;

      assign entry = bwd_entry_s3[step*FTD_SISO_ENTRY_W+:FTD_SISO_ENTRY_W];
      assign side  = entry[FTD_SISO_SIDE_LSB+:FTD_SISO_SIDE_W];

      always @(posedge clk) begin
        if (out_valid) begin
          ftd_siso_out_apri[step*FTD_EXT_W+:FTD_EXT_W] <= entry[FTD_SISO_APRI_LSB+:FTD_EXT_W];
          ftd_siso_out_r1[step*FTD_LLR_W+:FTD_LLR_W] <= entry[FTD_SISO_R1_LSB+:FTD_LLR_W];
          ftd_siso_out_r2[step*FTD_LLR_W+:FTD_LLR_W] <= entry[FTD_SISO_R2_LSB+:FTD_LLR_W];
          ftd_siso_out_r3[step*FTD_LLR_W+:FTD_LLR_W] <= entry[FTD_SISO_R3_LSB+:FTD_LLR_W];
          ftd_siso_out_rs[step*FTD_LLR_W+:FTD_LLR_W] <= half_c2 ? {FTD_LLR_W{1'b0}} :
              side[FTD_SISO_SIDE_RS_LSB+:FTD_LLR_W];
          ftd_siso_out_tx[step*FTD_SISO_TX_W+:FTD_SISO_TX_W] <= half_c2 ? {FTD_SISO_TX_W{1'b0}} :
              side[FTD_SISO_SIDE_TX_LSB+:FTD_SISO_TX_W];
          ftd_siso_out_addr[step*FTD_N_W+:FTD_N_W] <= half_c2 ? side : bwd_step_s3 | STEP_OFFSET;
        end
      end
    end
  endgenerate

endmodule
