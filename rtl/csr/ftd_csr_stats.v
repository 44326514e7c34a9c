// Statistics counters

module ftd_csr_stats (
    clk,
    rst_n,
    clear,
    ftd_out_frame_left,
    ftd_out_frame_iter,
    ftd_out_crc_fail,
    ftd_out_drop_left,
    ftd_out_drop_count,
    ftd_pi_ecc_corr,
    ftd_pi_ecc_uncorr,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_sync_miss,
    ftd_sync_slip,
    ftd_sync_refused,
    counters
);

  `include "ftd_defs.vh"
  `include "ftd_plumb_defs.vh"
  `include "ftd_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire ftd_out_frame_left;
  input wire [FTD_ITER_W-1:0] ftd_out_frame_iter;
  input wire ftd_out_crc_fail;
  input wire ftd_out_drop_left;
  input wire [FTD_DROP_COUNT_W-1:0] ftd_out_drop_count;
  input wire ftd_pi_ecc_corr;
  input wire ftd_pi_ecc_uncorr;
  input wire ftd_sync_lock;
  input wire ftd_sync_loss;
  input wire ftd_sync_miss;
  input wire ftd_sync_slip;
  input wire ftd_sync_refused;
  output wire [FTD_STATS*FTD_STAT_W-1:0] counters;

  wire [FTD_STAT_W-1:0] step[0:FTD_STATS-1];

  // Amount each event adds
  assign step[FTD_STAT_FRAMES] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_out_frame_left};
  assign step[FTD_STAT_DROPPED] = ftd_out_drop_left ?
      {{(FTD_STAT_W - FTD_DROP_COUNT_W) {1'b0}}, ftd_out_drop_count} : {FTD_STAT_W{1'b0}};
  assign step[FTD_STAT_CRC_FAIL] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_out_crc_fail};
  assign step[FTD_STAT_ECC_CORR] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_pi_ecc_corr};
  assign step[FTD_STAT_ECC_UNCORR] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_pi_ecc_uncorr};
  assign step[FTD_STAT_LOCKS] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_sync_lock};
  assign step[FTD_STAT_LOSSES] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_sync_loss};
  assign step[FTD_STAT_MISSES] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_sync_miss};
  assign step[FTD_STAT_SLIPS] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_sync_slip};
  assign step[FTD_STAT_ITERATIONS] = ftd_out_frame_left ?
      {{(FTD_STAT_W - FTD_ITER_W) {1'b0}}, ftd_out_frame_iter} : {FTD_STAT_W{1'b0}};
  assign step[FTD_STAT_REFUSED] = {{(FTD_STAT_W - 1) {1'b0}}, ftd_sync_refused};

  // Count, with a clear that wins over an event in the same cycle
  genvar index;
  generate
    for (index = 0; index < FTD_STATS; index = index + 1) begin : g_count
      reg [FTD_STAT_W-1:0] count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {FTD_STAT_W{1'b0}};
        end else if (clear) begin
          count <= {FTD_STAT_W{1'b0}};
        end else begin
          count <= count + step[index];
        end
      end

      assign counters[index*FTD_STAT_W+:FTD_STAT_W] = count;
    end
  endgenerate

endmodule
