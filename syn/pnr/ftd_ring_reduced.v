// Staging ring at reduced depth for layout

module ftd_ring_reduced #(
    parameter ENGINES = 4,
    parameter LANES   = 2
) (
    clk,
    rst_n,
    ftd_in_llr_valid,
    ftd_in_llr_data,
    ftd_in_llr_index,
    ftd_in_flush_done,
    ftd_sync_desc_valid,
    ftd_sync_desc_start,
    ftd_sync_desc_time,
    ftd_sync_desc_snr,
    ftd_sync_desc_slip,
    ftd_sync_desc_flags,
    ftd_sync_desc_slot,
    ftd_csr_cw_len,
    ftd_ctl_assign,
    ftd_ctl_assign_engine,
    ftd_ring_head_ready,
    ftd_ring_head_time,
    ftd_ring_head_snr,
    ftd_ring_head_slip,
    ftd_ring_head_flags,
    ftd_ring_head_slot,
    ftd_ring_drop_valid,
    ftd_ring_drop_time,
    ftd_ring_drop_slot,
    ftd_ring_copy_valid,
    ftd_ring_copy_data,
    ftd_ring_copy_first,
    ftd_ring_copy_last,
    ftd_ring_copy_engine,
    ftd_ring_fill,
    ftd_ring_idle
);

  `include "ftd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_in_llr_valid;
  input wire [LANES*FTD_LLR_W-1:0] ftd_in_llr_data;
  input wire [FTD_SYMIDX_W-1:0] ftd_in_llr_index;
  input wire ftd_in_flush_done;
  input wire ftd_sync_desc_valid;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_desc_start;
  input wire [FTD_TIME_W-1:0] ftd_sync_desc_time;
  input wire [FTD_SNR_W-1:0] ftd_sync_desc_snr;
  input wire [FTD_SLIP_W-1:0] ftd_sync_desc_slip;
  input wire [FTD_FLAGS_W-1:0] ftd_sync_desc_flags;
  input wire ftd_sync_desc_slot;
  input wire [2*FTD_CW_W-1:0] ftd_csr_cw_len;
  input wire ftd_ctl_assign;
  input wire [ENGINES-1:0] ftd_ctl_assign_engine;
  output wire ftd_ring_head_ready;
  output wire [FTD_TIME_W-1:0] ftd_ring_head_time;
  output wire [FTD_SNR_W-1:0] ftd_ring_head_snr;
  output wire [FTD_SLIP_W-1:0] ftd_ring_head_slip;
  output wire [FTD_FLAGS_W-1:0] ftd_ring_head_flags;
  output wire ftd_ring_head_slot;
  output wire ftd_ring_drop_valid;
  output wire [FTD_TIME_W-1:0] ftd_ring_drop_time;
  output wire ftd_ring_drop_slot;
  output wire ftd_ring_copy_valid;
  output wire [FTD_RING_WORD_W-1:0] ftd_ring_copy_data;
  output wire ftd_ring_copy_first;
  output wire ftd_ring_copy_last;
  output wire [ENGINES-1:0] ftd_ring_copy_engine;
  output wire [FTD_FILL_W-1:0] ftd_ring_fill;
  output wire ftd_ring_idle;

  // Eight full macro rows, the half row and the depth tail
  // The ring is laid out at about a third of its depth with the same macro
  // shapes, columns, half row of fakeregfile_64x64 and 122-word depth tail
  // as the full ring. Its logic is
  // the radix-2 ring of the build that ENGINES and LANES select, at that
  // depth.
  ftd_ring #(
      .ENGINES(ENGINES),
      .LANES  (LANES),
      .RADIX  (2),
      .SYMBOLS(35792)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_in_llr_valid(ftd_in_llr_valid),
      .ftd_in_llr_data(ftd_in_llr_data),
      .ftd_in_llr_index(ftd_in_llr_index),
      .ftd_in_flush_done(ftd_in_flush_done),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_desc_start(ftd_sync_desc_start),
      .ftd_sync_desc_time(ftd_sync_desc_time),
      .ftd_sync_desc_snr(ftd_sync_desc_snr),
      .ftd_sync_desc_slip(ftd_sync_desc_slip),
      .ftd_sync_desc_flags(ftd_sync_desc_flags),
      .ftd_sync_desc_slot(ftd_sync_desc_slot),
      .ftd_csr_cw_len(ftd_csr_cw_len),
      .ftd_ctl_assign(ftd_ctl_assign),
      .ftd_ctl_assign_engine(ftd_ctl_assign_engine),
      .ftd_ring_head_ready(ftd_ring_head_ready),
      .ftd_ring_head_time(ftd_ring_head_time),
      .ftd_ring_head_snr(ftd_ring_head_snr),
      .ftd_ring_head_slip(ftd_ring_head_slip),
      .ftd_ring_head_flags(ftd_ring_head_flags),
      .ftd_ring_head_slot(ftd_ring_head_slot),
      .ftd_ring_drop_valid(ftd_ring_drop_valid),
      .ftd_ring_drop_time(ftd_ring_drop_time),
      .ftd_ring_drop_slot(ftd_ring_drop_slot),
      .ftd_ring_copy_valid(ftd_ring_copy_valid),
      .ftd_ring_copy_data(ftd_ring_copy_data),
      .ftd_ring_copy_first(ftd_ring_copy_first),
      .ftd_ring_copy_last(ftd_ring_copy_last),
      .ftd_ring_copy_engine(ftd_ring_copy_engine),
      .ftd_ring_fill(ftd_ring_fill),
      .ftd_ring_idle(ftd_ring_idle)
  );

endmodule
