// Engine step join

module ftd_engine_join (
    clk,
    rst_n,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_bm_step_valid,
    ftd_bm_step_ready,
    ftd_bm_step_rs,
    ftd_bm_step_r1,
    ftd_bm_step_r2,
    ftd_bm_step_r3,
    ftd_bm_step_tx,
    ftd_bm_step_k,
    ftd_pi_addr_valid,
    ftd_pi_addr_ready,
    ftd_pi_addr_data,
    ftd_pi_addr_err,
    ftd_eng_table_err,
    ftd_eng_abandoned,
    ftd_eng_xr_valid,
    ftd_eng_xr_addr,
    ftd_pi_xr_data,
    ftd_eng_join_valid_s1,
    ftd_eng_join_addr_s1,
    ftd_eng_join_in_ready,
    ftd_siso_in_valid,
    ftd_siso_in_ready,
    ftd_siso_in_apri,
    ftd_siso_in_rs,
    ftd_siso_in_r1,
    ftd_siso_in_r2,
    ftd_siso_in_r3,
    ftd_siso_in_tx,
    ftd_siso_in_addr
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam [FTD_ENG_JOIN_COUNT_W:0] JOIN_DEPTH = FTD_ENG_JOIN_DEPTH[FTD_ENG_JOIN_COUNT_W:0];

  input wire clk;
  input wire rst_n;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  input wire ftd_seq_half_first;
  input wire ftd_bm_step_valid;
  output wire ftd_bm_step_ready;
  input wire [FTD_LLR_W-1:0] ftd_bm_step_rs;
  input wire [FTD_LLR_W-1:0] ftd_bm_step_r1;
  input wire [FTD_LLR_W-1:0] ftd_bm_step_r2;
  input wire [FTD_LLR_W-1:0] ftd_bm_step_r3;
  input wire [FTD_BM_TX_W-1:0] ftd_bm_step_tx;
  input wire [FTD_N_W-1:0] ftd_bm_step_k;
  input wire ftd_pi_addr_valid;
  output wire ftd_pi_addr_ready;
  input wire [FTD_PI_ENTRY_W-1:0] ftd_pi_addr_data;
  input wire ftd_pi_addr_err;
  output wire ftd_eng_table_err;
  output wire ftd_eng_abandoned;
  output wire ftd_eng_xr_valid;
  output wire [FTD_N_W-1:0] ftd_eng_xr_addr;
  input wire [FTD_EXT_W-1:0] ftd_pi_xr_data;
  output reg ftd_eng_join_valid_s1;
  output reg [FTD_N_W-1:0] ftd_eng_join_addr_s1;
  output wire ftd_eng_join_in_ready;
  output wire ftd_siso_in_valid;
  input wire ftd_siso_in_ready;
  output wire [FTD_EXT_W-1:0] ftd_siso_in_apri;
  output wire [FTD_LLR_W-1:0] ftd_siso_in_rs;
  output wire [FTD_LLR_W-1:0] ftd_siso_in_r1;
  output wire [FTD_LLR_W-1:0] ftd_siso_in_r2;
  output wire [FTD_LLR_W-1:0] ftd_siso_in_r3;
  output wire [FTD_BM_TX_W-1:0] ftd_siso_in_tx;
  output wire [FTD_N_W-1:0] ftd_siso_in_addr;

  reg abandoned;
  reg ftd_eng_join_zero_s1;
  reg [FTD_LLR_W-1:0] ftd_eng_join_rs_s1;
  reg [FTD_LLR_W-1:0] ftd_eng_join_r1_s1;
  reg [FTD_LLR_W-1:0] ftd_eng_join_r2_s1;
  reg [FTD_LLR_W-1:0] ftd_eng_join_r3_s1;
  reg [FTD_BM_TX_W-1:0] ftd_eng_join_tx_s1;
  wire ftd_eng_pi_needed;
  wire ftd_eng_pi_bad;
  wire ftd_eng_dummy;
  wire ftd_eng_credit;
  wire ftd_eng_issue;
  wire [FTD_N_W-1:0] ftd_eng_join_addr;
  wire [FTD_EXT_W-1:0] ftd_eng_join_apri_s1;
  wire [FTD_ENG_JOIN_COUNT_W-1:0] ftd_eng_join_count;
  wire [FTD_ENG_STEP_W-1:0] ftd_eng_join_out;

  // Pair each step with its address
  // After an entry from an uncorrectable word the half is run out on its
  // own step index with a zero a-priori and no extrinsic access, so the core
  // and the output stage drain normally and the frame is then abandoned.
  assign ftd_eng_pi_needed = ftd_seq_half_c2 && !ftd_eng_abandoned;
  assign ftd_eng_pi_bad = ftd_eng_pi_needed && ftd_pi_addr_valid && ftd_pi_addr_err;
  assign ftd_eng_dummy = ftd_seq_half_c2 && (ftd_eng_abandoned || ftd_pi_addr_err);
  assign ftd_eng_credit = ({1'b0, ftd_eng_join_count} + {{FTD_ENG_JOIN_COUNT_W{1'b0}}, ftd_eng_join_valid_s1}) <
      JOIN_DEPTH;
  assign ftd_eng_issue = ftd_bm_step_valid && (!ftd_eng_pi_needed || ftd_pi_addr_valid) && ftd_eng_credit;
  assign ftd_bm_step_ready = ftd_eng_issue;
  assign ftd_pi_addr_ready = ftd_eng_issue && ftd_eng_pi_needed && !ftd_pi_addr_err;
  assign ftd_eng_join_addr = (ftd_seq_half_c2 && !ftd_eng_dummy) ? ftd_pi_addr_data : ftd_bm_step_k;
  assign ftd_eng_table_err = ftd_eng_issue && ftd_eng_pi_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned <= 1'b0;
    end else if (ftd_seq_half_start) begin
      abandoned <= 1'b0;
    end else if (ftd_eng_issue && ftd_eng_pi_bad) begin
      abandoned <= 1'b1;
    end
  end

  assign ftd_eng_abandoned = abandoned;

  // Read the a-priori value
  assign ftd_eng_xr_valid  = ftd_eng_issue && !ftd_eng_dummy;
  assign ftd_eng_xr_addr   = ftd_eng_join_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_eng_join_valid_s1 <= 1'b0;
    end else begin
      ftd_eng_join_valid_s1 <= ftd_eng_issue;
    end
  end

  always @(posedge clk) begin
    if (ftd_eng_issue) begin
      ftd_eng_join_zero_s1 <= (ftd_seq_half_c2 && ftd_seq_half_first) || ftd_eng_dummy;
      ftd_eng_join_rs_s1   <= ftd_bm_step_rs;
      ftd_eng_join_r1_s1   <= ftd_bm_step_r1;
      ftd_eng_join_r2_s1   <= ftd_bm_step_r2;
      ftd_eng_join_r3_s1   <= ftd_bm_step_r3;
      ftd_eng_join_tx_s1   <= ftd_bm_step_tx;
      ftd_eng_join_addr_s1 <= ftd_eng_join_addr;
    end
  end

  // Zero the a-priori in the first half, whatever the RAM holds
  assign ftd_eng_join_apri_s1 = ftd_eng_join_zero_s1 ? {FTD_EXT_W{1'b0}} : ftd_pi_xr_data;

  ftd_fifo #(
      .WIDTH(FTD_ENG_STEP_W),
      .DEPTH(FTD_ENG_JOIN_DEPTH),
      .COUNT_WIDTH(FTD_ENG_JOIN_COUNT_W)
  ) u_join (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ftd_eng_join_valid_s1),
      .in_ready(ftd_eng_join_in_ready),
      .in_data({
        ftd_eng_join_apri_s1,
        ftd_eng_join_rs_s1,
        ftd_eng_join_r1_s1,
        ftd_eng_join_r2_s1,
        ftd_eng_join_r3_s1,
        ftd_eng_join_tx_s1,
        ftd_eng_join_addr_s1
      }),
      .out_valid(ftd_siso_in_valid),
      .out_ready(ftd_siso_in_ready),
      .out_data(ftd_eng_join_out),
      .count(ftd_eng_join_count)
  );

  assign {ftd_siso_in_apri, ftd_siso_in_rs, ftd_siso_in_r1, ftd_siso_in_r2, ftd_siso_in_r3, ftd_siso_in_tx,
          ftd_siso_in_addr} = ftd_eng_join_out;

endmodule
