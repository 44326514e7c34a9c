// Ingress and synchronizer test top

module tb_front_top #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tuser,
    time_in,
    ftd_csr_apply,
    ftd_csr_accept,
    ftd_csr_marker,
    ftd_csr_marker_len,
    ftd_csr_cw_len,
    ftd_csr_frame_len,
    ftd_csr_conf_count,
    ftd_csr_miss_limit,
    ftd_csr_acq_thresh,
    ftd_csr_track_thresh,
    ftd_csr_slot_valid,
    ftd_csr_slot_source,
    ftd_csr_slot_select,
    ftd_csr_gain_scale,
    ftd_csr_gain_fixed,
    ftd_csr_gain_default,
    ftd_csr_gain_avg,
    ftd_csr_flush,
    ftd_csr_flush_idle,
    ftd_in_symbols,
    ftd_in_snr,
    ftd_in_flushing,
    ftd_in_flush_done,
    ftd_in_llr_valid,
    ftd_in_llr_data,
    ftd_in_llr_index,
    ftd_sync_desc_valid,
    ftd_sync_desc_start,
    ftd_sync_desc_seq,
    ftd_sync_desc_time,
    ftd_sync_desc_snr,
    ftd_sync_desc_slip,
    ftd_sync_desc_flags,
    ftd_sync_desc_slot,
    ftd_sync_refused,
    ftd_sync_idle,
    ftd_sync_next_seq,
    ftd_sync_state,
    ftd_sync_polarity,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_sync_miss,
    ftd_sync_slip
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam integer BEAT_W = LANES * FTD_SYM_W;
  localparam integer LLRS_W = LANES * FTD_LLR_W;
  localparam integer CODE_SLOTS = FTD_CODE_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire [BEAT_W-1:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire [FTD_TIME_W-1:0] time_in;
  input wire ftd_csr_apply;
  input wire [CODE_SLOTS-1:0] ftd_csr_accept;
  input wire [FTD_MARKER_MAX-1:0] ftd_csr_marker;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  input wire [CODE_SLOTS*FTD_CW_W-1:0] ftd_csr_cw_len;
  input wire [CODE_SLOTS*FTD_CW_W-1:0] ftd_csr_frame_len;
  input wire [FTD_CONF_W-1:0] ftd_csr_conf_count;
  input wire [FTD_MISS_W-1:0] ftd_csr_miss_limit;
  input wire [FTD_ACC_W-1:0] ftd_csr_acq_thresh;
  input wire [FTD_MAG_W-1:0] ftd_csr_track_thresh;
  input wire [CODE_SLOTS-1:0] ftd_csr_slot_valid;
  input wire ftd_csr_slot_source;
  input wire ftd_csr_slot_select;
  input wire [FTD_SCALE_W-1:0] ftd_csr_gain_scale;
  input wire ftd_csr_gain_fixed;
  input wire [FTD_GAIN_W-1:0] ftd_csr_gain_default;
  input wire [FTD_AVG_W-1:0] ftd_csr_gain_avg;
  input wire ftd_csr_flush;
  input wire [FTD_IDLE_W-1:0] ftd_csr_flush_idle;
  output wire [FTD_SYMIDX_W-1:0] ftd_in_symbols;
  output wire [FTD_SNR_W-1:0] ftd_in_snr;
  output wire ftd_in_flushing;
  output wire ftd_in_flush_done;
  output wire ftd_in_llr_valid;
  output wire [LLRS_W-1:0] ftd_in_llr_data;
  output wire [FTD_SYMIDX_W-1:0] ftd_in_llr_index;
  output wire ftd_sync_desc_valid;
  output wire [FTD_SYMIDX_W-1:0] ftd_sync_desc_start;
  output wire [FTD_SEQ_W-1:0] ftd_sync_desc_seq;
  output wire [FTD_TIME_W-1:0] ftd_sync_desc_time;
  output wire [FTD_SNR_W-1:0] ftd_sync_desc_snr;
  output wire [FTD_SLIP_W-1:0] ftd_sync_desc_slip;
  output wire [FTD_FLAGS_W-1:0] ftd_sync_desc_flags;
  output wire ftd_sync_desc_slot;
  output wire ftd_sync_refused;
  output wire ftd_sync_idle;
  output wire [FTD_SEQ_W-1:0] ftd_sync_next_seq;
  output wire [FTD_SYNC_STATE_W-1:0] ftd_sync_state;
  output wire ftd_sync_polarity;
  output wire ftd_sync_lock;
  output wire ftd_sync_loss;
  output wire ftd_sync_miss;
  output wire ftd_sync_slip;

  // Ingress to synchronizer
  wire cap_valid;
  wire cap_first;
  wire [BEAT_W-1:0] cap_data;
  wire [FTD_TIME_W-1:0] cap_time;
  wire cap_slot;
  wire [FTD_LINE_W-1:0] line;
  wire report_valid;
  wire [FTD_SYMIDX_W-1:0] report_pos;
  wire cap_end;
  wire [FTD_MAG_W-1:0] report_mag;
  wire [FTD_ENERGY_W-1:0] report_energy;

  ftd_in #(
      .LANES(LANES)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .time_in(time_in),
      .ftd_csr_apply_shared(ftd_csr_apply),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_csr_gain_scale(ftd_csr_gain_scale),
      .ftd_csr_gain_fixed(ftd_csr_gain_fixed),
      .ftd_csr_gain_default(ftd_csr_gain_default),
      .ftd_csr_flush(ftd_csr_flush),
      .ftd_csr_flush_idle(ftd_csr_flush_idle),
      .ftd_csr_gain_avg(ftd_csr_gain_avg),
      .ftd_csr_slot_source(ftd_csr_slot_source),
      .ftd_csr_slot_select(ftd_csr_slot_select),
      .ftd_sync_report_valid(report_valid),
      .ftd_sync_report_pos(report_pos),
      .ftd_sync_report_mag(report_mag),
      .ftd_sync_report_energy(report_energy),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_in_cap_valid(cap_valid),
      .ftd_in_cap_first(cap_first),
      .ftd_in_cap_data(cap_data),
      .ftd_in_cap_time(cap_time),
      .ftd_in_cap_slot(cap_slot),
      .ftd_in_line(line),
      .ftd_in_symbols(ftd_in_symbols),
      .ftd_in_snr(ftd_in_snr),
      .ftd_in_llr_valid(ftd_in_llr_valid),
      .ftd_in_llr_data(ftd_in_llr_data),
      .ftd_in_llr_index(ftd_in_llr_index),
      .ftd_in_flushing(ftd_in_flushing),
      .ftd_in_cap_end(cap_end),
      .ftd_in_flush_done(ftd_in_flush_done)
  );

  ftd_sync #(
      .LANES(LANES)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply_shared(ftd_csr_apply),
      .ftd_csr_accept(ftd_csr_accept),
      .ftd_csr_marker(ftd_csr_marker),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_csr_cw_len(ftd_csr_cw_len),
      .ftd_csr_frame_len(ftd_csr_frame_len),
      .ftd_csr_conf_count(ftd_csr_conf_count),
      .ftd_csr_miss_limit(ftd_csr_miss_limit),
      .ftd_csr_acq_thresh(ftd_csr_acq_thresh),
      .ftd_csr_track_thresh(ftd_csr_track_thresh),
      .ftd_csr_slot_valid(ftd_csr_slot_valid),
      .ftd_in_cap_valid(cap_valid),
      .ftd_in_cap_first(cap_first),
      .ftd_in_cap_data(cap_data),
      .ftd_in_cap_time(cap_time),
      .ftd_in_cap_end(cap_end),
      .ftd_in_cap_slot(cap_slot),
      .ftd_in_line(line),
      .ftd_in_snr(ftd_in_snr),
      .ftd_sync_report_valid(report_valid),
      .ftd_sync_report_pos(report_pos),
      .ftd_sync_report_mag(report_mag),
      .ftd_sync_report_energy(report_energy),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_desc_start(ftd_sync_desc_start),
      .ftd_sync_desc_seq(ftd_sync_desc_seq),
      .ftd_sync_desc_time(ftd_sync_desc_time),
      .ftd_sync_desc_snr(ftd_sync_desc_snr),
      .ftd_sync_desc_slip(ftd_sync_desc_slip),
      .ftd_sync_desc_flags(ftd_sync_desc_flags),
      .ftd_sync_desc_slot(ftd_sync_desc_slot),
      .ftd_sync_refused(ftd_sync_refused),
      .ftd_sync_idle(ftd_sync_idle),
      .ftd_sync_next_seq(ftd_sync_next_seq),
      .ftd_sync_state(ftd_sync_state),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_sync_miss(ftd_sync_miss),
      .ftd_sync_slip(ftd_sync_slip)
  );

endmodule
