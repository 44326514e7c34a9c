// Frame synchronizer

module ftd_sync #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    ftd_csr_apply_shared,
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
    ftd_in_cap_valid,
    ftd_in_cap_first,
    ftd_in_cap_data,
    ftd_in_cap_time,
    ftd_in_cap_end,
    ftd_in_cap_slot,
    ftd_in_line,
    ftd_in_snr,
    ftd_sync_report_valid,
    ftd_sync_report_pos,
    ftd_sync_report_mag,
    ftd_sync_report_energy,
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
  `include "ftd_regs.vh"

  localparam integer BEAT_W = LANES * FTD_SYM_W;
  localparam integer CODE_SLOTS = FTD_CODE_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply_shared;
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
  input wire ftd_in_cap_valid;
  input wire ftd_in_cap_first;
  input wire [BEAT_W-1:0] ftd_in_cap_data;
  input wire [FTD_TIME_W-1:0] ftd_in_cap_time;
  input wire ftd_in_cap_end;
  input wire ftd_in_cap_slot;
  input wire [FTD_LINE_W-1:0] ftd_in_line;
  input wire [FTD_SNR_W-1:0] ftd_in_snr;
  output wire ftd_sync_report_valid;
  output wire [FTD_SYMIDX_W-1:0] ftd_sync_report_pos;
  output wire [FTD_MAG_W-1:0] ftd_sync_report_mag;
  output wire [FTD_ENERGY_W-1:0] ftd_sync_report_energy;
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

  // Boundary registers
  wire [FTD_MARKER_MAX-1:0] marker;
  wire [FTD_MARKER_LEN_W-1:0] marker_len;
  wire [CODE_SLOTS*FTD_CW_W-1:0] cw_len;
  wire [CODE_SLOTS*FTD_CW_W-1:0] frame_len;
  wire [CODE_SLOTS-1:0] slot_valid;
  wire [FTD_CW_W-1:0] acq_len;
  wire [FTD_CONF_W-1:0] conf_count;
  wire [FTD_MISS_W-1:0] miss_limit;
  wire [FTD_ACC_W-1:0] acq_thresh;
  wire [FTD_MAG_W-1:0] track_thresh;
  wire cap_valid;
  wire cap_first;
  wire [BEAT_W-1:0] cap_data;
  wire [FTD_TIME_W-1:0] cap_time;
  wire cap_end;
  wire [FTD_LINE_W-1:0] line;
  wire corr_slot;

  // Correlator to lanes
  wire corr_valid;
  wire corr_first;
  wire [FTD_CORR_VAL_W-1:0] corr_high;
  wire [FTD_CORR_VAL_W-1:0] corr_low;
  wire [FTD_ENERGY_W-1:0] corr_energy_high;
  wire [FTD_ENERGY_W-1:0] corr_energy_low;
  wire [FTD_TIME_W-1:0] corr_time;
  wire corr_flush;

  // Lanes to decisions
  wire [1:0] lane_valid;
  wire [FTD_SYMIDX_W-1:0] lane_offset;
  wire [FTD_SYMIDX_W-1:0] lane_offset_low;
  wire [2*FTD_CORR_VAL_W-1:0] lane_corr;
  wire [2*FTD_MAG_W-1:0] lane_mag;
  wire [1:0] lane_strong;
  wire [2*FTD_ENERGY_W-1:0] lane_energy;
  wire [1:0] lane_start;
  wire [1:0] lane_window;
  wire [2*FTD_WREL_W-1:0] lane_wrel;
  wire [FTD_TIME_W-1:0] lane_time;
  wire lane_flush;
  wire lane_slot;
  wire [FTD_SYMIDX_W-1:0] received;

  // Decisions to frames
  wire [FTD_MODE_W-1:0] mode;
  wire ev_lock;
  wire ev_decide;
  wire ev_located;
  wire ev_loss;
  wire [FTD_WREL_W-1:0] ev_rel;
  wire ev_early;
  wire [FTD_SYMIDX_W-1:0] ev_early_offset;
  wire ev_restart;
  wire ev_flush;
  wire [FTD_SYMIDX_W-1:0] best_offset;
  wire [FTD_ACC_MAG_W-1:0] best_mag;
  wire best_neg;
  wire [FTD_TIME_W-1:0] best_time;
  wire best_slot;
  wire best_moved;
  wire best_sampled;
  wire [FTD_MAG_W-1:0] peak_mag;
  wire peak_neg;
  wire [FTD_ENERGY_W-1:0] peak_energy;
  wire [FTD_TIME_W-1:0] peak_time;
  wire [FTD_TIME_W-1:0] center_time;
  wire window_armed;
  wire [FTD_SYMIDX_W-1:0] window_key;
  wire restart_valid;
  wire [FTD_SYMIDX_W-1:0] restart_offset;

  ftd_sync_boundary #(
      .LANES(LANES)
  ) u_boundary (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_marker(ftd_csr_marker),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_csr_cw_len(ftd_csr_cw_len),
      .ftd_csr_frame_len(ftd_csr_frame_len),
      .ftd_csr_conf_count(ftd_csr_conf_count),
      .ftd_csr_miss_limit(ftd_csr_miss_limit),
      .ftd_csr_acq_thresh(ftd_csr_acq_thresh),
      .ftd_csr_track_thresh(ftd_csr_track_thresh),
      .ftd_csr_slot_valid(ftd_csr_slot_valid),
      .ftd_in_cap_valid(ftd_in_cap_valid),
      .ftd_in_cap_first(ftd_in_cap_first),
      .ftd_in_cap_data(ftd_in_cap_data),
      .ftd_in_cap_time(ftd_in_cap_time),
      .ftd_in_cap_end(ftd_in_cap_end),
      .ftd_in_cap_slot(ftd_in_cap_slot),
      .ftd_in_line(ftd_in_line),
      .ftd_sync_mode(mode),
      .ftd_sync_ev_decide(ev_decide),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_marker(marker),
      .ftd_sync_marker_len(marker_len),
      .ftd_sync_cw_len(cw_len),
      .ftd_sync_frame_len(frame_len),
      .ftd_sync_conf_count(conf_count),
      .ftd_sync_miss_limit(miss_limit),
      .ftd_sync_acq_thresh(acq_thresh),
      .ftd_sync_track_thresh(track_thresh),
      .ftd_sync_slot_valid(slot_valid),
      .ftd_sync_acq_len(acq_len),
      .ftd_sync_cap_valid(cap_valid),
      .ftd_sync_cap_first(cap_first),
      .ftd_sync_cap_data(cap_data),
      .ftd_sync_cap_time(cap_time),
      .ftd_sync_cap_end(cap_end),
      .ftd_sync_line(line),
      .ftd_sync_corr_slot(corr_slot),
      .ftd_sync_idle(ftd_sync_idle),
      .ftd_sync_state(ftd_sync_state)
  );

  ftd_sync_corr #(
      .LANES(LANES)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_in_cap_valid(cap_valid),
      .ftd_in_cap_first(cap_first),
      .ftd_in_cap_data(cap_data),
      .ftd_in_cap_time(cap_time),
      .ftd_in_cap_end(cap_end),
      .ftd_in_line(line),
      .ftd_csr_marker(marker),
      .ftd_csr_marker_len(marker_len),
      .ftd_sync_corr_valid(corr_valid),
      .ftd_sync_corr_first(corr_first),
      .ftd_sync_corr_high(corr_high),
      .ftd_sync_corr_low(corr_low),
      .ftd_sync_corr_energy_high(corr_energy_high),
      .ftd_sync_corr_energy_low(corr_energy_low),
      .ftd_sync_corr_time(corr_time),
      .ftd_sync_corr_flush(corr_flush)
  );

  ftd_sync_prep #(
      .LANES(LANES)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
      .ftd_csr_marker_len(marker_len),
      .ftd_csr_track_thresh(track_thresh),
      .ftd_sync_corr_valid(corr_valid),
      .ftd_sync_corr_first(corr_first),
      .ftd_sync_corr_high(corr_high),
      .ftd_sync_corr_low(corr_low),
      .ftd_sync_corr_energy_high(corr_energy_high),
      .ftd_sync_corr_energy_low(corr_energy_low),
      .ftd_sync_corr_time(corr_time),
      .ftd_sync_corr_flush(corr_flush),
      .ftd_sync_corr_slot(corr_slot),
      .ftd_sync_restart_valid(restart_valid),
      .ftd_sync_restart_offset(restart_offset),
      .ftd_sync_window_armed(window_armed),
      .ftd_sync_window_key(window_key),
      .ftd_sync_lane_valid(lane_valid),
      .ftd_sync_lane_offset(lane_offset),
      .ftd_sync_lane_offset_low(lane_offset_low),
      .ftd_sync_lane_corr(lane_corr),
      .ftd_sync_lane_mag(lane_mag),
      .ftd_sync_lane_strong(lane_strong),
      .ftd_sync_lane_energy(lane_energy),
      .ftd_sync_lane_start(lane_start),
      .ftd_sync_lane_window(lane_window),
      .ftd_sync_lane_wrel(lane_wrel),
      .ftd_sync_lane_time(lane_time),
      .ftd_sync_lane_flush(lane_flush),
      .ftd_sync_lane_slot(lane_slot),
      .ftd_sync_received(received)
  );

  ftd_sync_decide #(
      .LANES(LANES)
  ) u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
      .ftd_csr_conf_count(conf_count),
      .ftd_csr_miss_limit(miss_limit),
      .ftd_csr_acq_thresh(acq_thresh),
      .ftd_sync_acq_len(acq_len),
      .ftd_sync_frame_len(frame_len),
      .ftd_sync_slot_valid(slot_valid),
      .ftd_sync_restart_valid(restart_valid),
      .ftd_sync_lane_valid(lane_valid),
      .ftd_sync_lane_offset(lane_offset),
      .ftd_sync_lane_offset_low(lane_offset_low),
      .ftd_sync_lane_corr(lane_corr),
      .ftd_sync_lane_mag(lane_mag),
      .ftd_sync_lane_strong(lane_strong),
      .ftd_sync_lane_energy(lane_energy),
      .ftd_sync_lane_start(lane_start),
      .ftd_sync_lane_window(lane_window),
      .ftd_sync_lane_wrel(lane_wrel),
      .ftd_sync_lane_time(lane_time),
      .ftd_sync_lane_flush(lane_flush),
      .ftd_sync_lane_slot(lane_slot),
      .ftd_sync_mode(mode),
      .ftd_sync_ev_lock(ev_lock),
      .ftd_sync_ev_decide(ev_decide),
      .ftd_sync_ev_located(ev_located),
      .ftd_sync_ev_loss(ev_loss),
      .ftd_sync_ev_rel(ev_rel),
      .ftd_sync_ev_early(ev_early),
      .ftd_sync_ev_early_offset(ev_early_offset),
      .ftd_sync_ev_restart(ev_restart),
      .ftd_sync_ev_flush(ev_flush),
      .ftd_sync_best_offset(best_offset),
      .ftd_sync_best_mag(best_mag),
      .ftd_sync_best_neg(best_neg),
      .ftd_sync_best_time(best_time),
      .ftd_sync_best_slot(best_slot),
      .ftd_sync_best_sampled(best_sampled),
      .ftd_sync_best_moved(best_moved),
      .ftd_sync_peak_mag(peak_mag),
      .ftd_sync_peak_neg(peak_neg),
      .ftd_sync_peak_energy(peak_energy),
      .ftd_sync_peak_time(peak_time),
      .ftd_sync_center_time(center_time)
  );

  ftd_sync_frame #(
      .LANES(LANES)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
      .ftd_csr_accept(ftd_csr_accept),
      .ftd_csr_marker_len(marker_len),
      .ftd_csr_cw_len(cw_len),
      .ftd_csr_frame_len(frame_len),
      .ftd_csr_slot_valid(slot_valid),
      .ftd_in_snr(ftd_in_snr),
      .ftd_sync_received(received),
      .ftd_sync_lane_valid_high(lane_valid[1]),
      .ftd_sync_lane_offset(lane_offset),
      .ftd_sync_lane_slot(lane_slot),
      .ftd_sync_ev_lock(ev_lock),
      .ftd_sync_ev_decide(ev_decide),
      .ftd_sync_ev_located(ev_located),
      .ftd_sync_ev_loss(ev_loss),
      .ftd_sync_ev_rel(ev_rel),
      .ftd_sync_ev_early(ev_early),
      .ftd_sync_ev_early_offset(ev_early_offset),
      .ftd_sync_ev_restart(ev_restart),
      .ftd_sync_ev_flush(ev_flush),
      .ftd_sync_best_offset(best_offset),
      .ftd_sync_best_mag(best_mag),
      .ftd_sync_best_neg(best_neg),
      .ftd_sync_best_time(best_time),
      .ftd_sync_best_slot(best_slot),
      .ftd_sync_best_sampled(best_sampled),
      .ftd_sync_best_moved(best_moved),
      .ftd_sync_peak_mag(peak_mag),
      .ftd_sync_peak_neg(peak_neg),
      .ftd_sync_peak_energy(peak_energy),
      .ftd_sync_peak_time(peak_time),
      .ftd_sync_center_time(center_time),
      .ftd_sync_window_armed(window_armed),
      .ftd_sync_window_key(window_key),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_desc_start(ftd_sync_desc_start),
      .ftd_sync_desc_seq(ftd_sync_desc_seq),
      .ftd_sync_desc_time(ftd_sync_desc_time),
      .ftd_sync_desc_snr(ftd_sync_desc_snr),
      .ftd_sync_desc_slip(ftd_sync_desc_slip),
      .ftd_sync_desc_flags(ftd_sync_desc_flags),
      .ftd_sync_desc_slot(ftd_sync_desc_slot),
      .ftd_sync_next_seq(ftd_sync_next_seq),
      .ftd_sync_refused(ftd_sync_refused),
      .ftd_sync_restart_valid(restart_valid),
      .ftd_sync_restart_offset(restart_offset),
      .ftd_sync_report_valid(ftd_sync_report_valid),
      .ftd_sync_report_pos(ftd_sync_report_pos),
      .ftd_sync_report_mag(ftd_sync_report_mag),
      .ftd_sync_report_energy(ftd_sync_report_energy),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_sync_miss(ftd_sync_miss),
      .ftd_sync_slip(ftd_sync_slip)
  );

endmodule
