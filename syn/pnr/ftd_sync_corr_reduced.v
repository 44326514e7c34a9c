// Marker correlator at reduced size for layout

module ftd_sync_corr_reduced #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    ftd_in_cap_valid,
    ftd_in_cap_first,
    ftd_in_cap_data,
    ftd_in_cap_time,
    ftd_in_cap_end,
    ftd_in_line,
    ftd_csr_marker,
    ftd_csr_marker_len,
    ftd_sync_corr_valid,
    ftd_sync_corr_first,
    ftd_sync_corr_high,
    ftd_sync_corr_low,
    ftd_sync_corr_energy_high,
    ftd_sync_corr_energy_low,
    ftd_sync_corr_time,
    ftd_sync_corr_flush
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  // Two of the three blocks of 64 taps
  // The full correlator did not finish its detailed route on this machine, so
  // it is also laid out with a largest marker of 128 symbols. Its groups,
  // blocks and pipeline are those of the large build.
  localparam integer MARKER_LIMIT = 128;

  input wire clk;
  input wire rst_n;
  input wire ftd_in_cap_valid;
  input wire ftd_in_cap_first;
  input wire [LANES*FTD_SYM_W-1:0] ftd_in_cap_data;
  input wire [FTD_TIME_W-1:0] ftd_in_cap_time;
  input wire ftd_in_cap_end;
  input wire [MARKER_LIMIT*FTD_SYM_W-1:0] ftd_in_line;
  input wire [MARKER_LIMIT-1:0] ftd_csr_marker;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  output wire ftd_sync_corr_valid;
  output wire ftd_sync_corr_first;
  output wire [FTD_CORR_VAL_W-1:0] ftd_sync_corr_high;
  output wire [FTD_CORR_VAL_W-1:0] ftd_sync_corr_low;
  output wire [FTD_ENERGY_W-1:0] ftd_sync_corr_energy_high;
  output wire [FTD_ENERGY_W-1:0] ftd_sync_corr_energy_low;
  output wire [FTD_TIME_W-1:0] ftd_sync_corr_time;
  output wire ftd_sync_corr_flush;

  ftd_sync_corr #(
      .LANES(LANES),
      .MARKER_LIMIT(MARKER_LIMIT)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_in_cap_valid(ftd_in_cap_valid),
      .ftd_in_cap_first(ftd_in_cap_first),
      .ftd_in_cap_data(ftd_in_cap_data),
      .ftd_in_cap_time(ftd_in_cap_time),
      .ftd_in_cap_end(ftd_in_cap_end),
      .ftd_in_line(ftd_in_line),
      .ftd_csr_marker(ftd_csr_marker),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_sync_corr_valid(ftd_sync_corr_valid),
      .ftd_sync_corr_first(ftd_sync_corr_first),
      .ftd_sync_corr_high(ftd_sync_corr_high),
      .ftd_sync_corr_low(ftd_sync_corr_low),
      .ftd_sync_corr_energy_high(ftd_sync_corr_energy_high),
      .ftd_sync_corr_energy_low(ftd_sync_corr_energy_low),
      .ftd_sync_corr_time(ftd_sync_corr_time),
      .ftd_sync_corr_flush(ftd_sync_corr_flush)
  );

endmodule
