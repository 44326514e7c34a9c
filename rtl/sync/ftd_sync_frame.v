// Frame descriptors and marker reports

module ftd_sync_frame #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    ftd_csr_apply,
    ftd_csr_accept,
    ftd_csr_marker_len,
    ftd_csr_cw_len,
    ftd_csr_frame_len,
    ftd_in_snr,
    ftd_sync_received,
    ftd_sync_ev_lock,
    ftd_sync_ev_decide,
    ftd_sync_ev_located,
    ftd_sync_ev_loss,
    ftd_sync_ev_rel,
    ftd_sync_ev_early,
    ftd_sync_ev_early_offset,
    ftd_sync_ev_restart,
    ftd_sync_ev_flush,
    ftd_sync_best_offset,
    ftd_sync_best_mag,
    ftd_sync_best_neg,
    ftd_sync_best_time,
    ftd_sync_peak_mag,
    ftd_sync_peak_neg,
    ftd_sync_peak_energy,
    ftd_sync_peak_time,
    ftd_sync_center_time,
    ftd_sync_window_armed,
    ftd_sync_window_key,
    ftd_sync_desc_valid,
    ftd_sync_desc_start,
    ftd_sync_desc_seq,
    ftd_sync_desc_time,
    ftd_sync_desc_snr,
    ftd_sync_desc_slip,
    ftd_sync_desc_flags,
    ftd_sync_next_seq,
    ftd_sync_report_valid,
    ftd_sync_report_pos,
    ftd_sync_report_mag,
    ftd_sync_report_energy,
    ftd_sync_polarity,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_sync_miss,
    ftd_sync_slip
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam integer WINDOW_STEP_W = FTD_CW_W + 1;
  localparam integer KEY_STEP_W = FTD_CW_W + 2;
  localparam integer KEY_BACK_VALUE = FTD_TRACK_HALF + LANES;
  localparam [WINDOW_STEP_W-1:0] WINDOW_BACK = FTD_TRACK_HALF[WINDOW_STEP_W-1:0];
  localparam [KEY_STEP_W-1:0] KEY_BACK = KEY_BACK_VALUE[KEY_STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply;
  input wire ftd_csr_accept;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  input wire [FTD_CW_W-1:0] ftd_csr_cw_len;
  input wire [FTD_CW_W-1:0] ftd_csr_frame_len;
  input wire [FTD_SNR_W-1:0] ftd_in_snr;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_received;
  input wire ftd_sync_ev_lock;
  input wire ftd_sync_ev_decide;
  input wire ftd_sync_ev_located;
  input wire ftd_sync_ev_loss;
  input wire [FTD_WREL_W-1:0] ftd_sync_ev_rel;
  input wire ftd_sync_ev_early;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_ev_early_offset;
  input wire ftd_sync_ev_restart;
  input wire ftd_sync_ev_flush;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_best_offset;
  input wire [FTD_ACC_MAG_W-1:0] ftd_sync_best_mag;
  input wire ftd_sync_best_neg;
  input wire [FTD_TIME_W-1:0] ftd_sync_best_time;
  input wire [FTD_MAG_W-1:0] ftd_sync_peak_mag;
  input wire ftd_sync_peak_neg;
  input wire [FTD_ENERGY_W-1:0] ftd_sync_peak_energy;
  input wire [FTD_TIME_W-1:0] ftd_sync_peak_time;
  input wire [FTD_TIME_W-1:0] ftd_sync_center_time;
  output reg ftd_sync_window_armed;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_window_key;
  output reg ftd_sync_desc_valid;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_desc_start;
  output reg [FTD_SEQ_W-1:0] ftd_sync_desc_seq;
  output reg [FTD_TIME_W-1:0] ftd_sync_desc_time;
  output reg [FTD_SNR_W-1:0] ftd_sync_desc_snr;
  output reg [FTD_SLIP_W-1:0] ftd_sync_desc_slip;
  output reg [FTD_FLAGS_W-1:0] ftd_sync_desc_flags;
  output reg [FTD_SEQ_W-1:0] ftd_sync_next_seq;
  output reg ftd_sync_report_valid;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_report_pos;
  output reg [FTD_MAG_W-1:0] ftd_sync_report_mag;
  output reg [FTD_ENERGY_W-1:0] ftd_sync_report_energy;
  output reg ftd_sync_polarity;
  output reg ftd_sync_lock;
  output reg ftd_sync_loss;
  output reg ftd_sync_miss;
  output reg ftd_sync_slip;

  // Window start and the leading marker
  reg [FTD_SYMIDX_W-1:0] window_start;
  reg [FTD_SYMIDX_W-1:0] lead_offset;
  reg [FTD_ACC_MAG_W-1:0] lead_strength;
  reg lead_neg;
  reg lead_predicted;
  reg [FTD_TIME_W-1:0] lead_time;
  reg first_after_acq;

  wire [FTD_SYMIDX_W-1:0] len;
  wire [FTD_SYMIDX_W-1:0] cw_len;
  wire [FTD_SYMIDX_W-1:0] frame_len;
  reg [WINDOW_STEP_W-1:0] window_offset;
  reg [KEY_STEP_W-1:0] key_offset;
  wire [FTD_SYMIDX_W-1:0] window_step;
  wire [FTD_SYMIDX_W-1:0] key_step;
  wire [FTD_SYMIDX_W-1:0] base;
  wire [FTD_SYMIDX_W-1:0] rel_step;
  wire move_window;
  wire frame_close;
  reg [FTD_SYMIDX_W-1:0] lead_gap;
  wire received_whole;
  wire frame_take;

  // Trailing marker and frame
  wire [FTD_SYMIDX_W-1:0] trail_offset;
  wire [FTD_ACC_MAG_W-1:0] trail_strength;
  wire trail_neg;
  wire [FTD_TIME_W-1:0] trail_time;
  wire left;
  wire inverted;
  wire [FTD_SYMIDX_W-1:0] start;
  wire [FTD_SLIP_W-1:0] slip;
  wire [FTD_FLAGS_W-1:0] flags;

  assign len = {{(FTD_SYMIDX_W - FTD_MARKER_LEN_W) {1'b0}}, ftd_csr_marker_len};
  assign cw_len = {{(FTD_SYMIDX_W - FTD_CW_W) {1'b0}}, ftd_csr_cw_len};
  assign frame_len = {{(FTD_SYMIDX_W - FTD_CW_W) {1'b0}}, ftd_csr_frame_len};

  // Hold the window and key steps in two's complement. They follow the
  // profile every cycle, so they need no reset.
  always @(posedge clk) begin
    window_offset <= {1'b0, ftd_csr_frame_len} - WINDOW_BACK;
    key_offset <= {2'b00, ftd_csr_frame_len} +
        {{(KEY_STEP_W - FTD_MARKER_LEN_W) {1'b0}}, ftd_csr_marker_len} - KEY_BACK;
  end

  assign window_step = {
    {(FTD_SYMIDX_W - WINDOW_STEP_W) {window_offset[WINDOW_STEP_W-1]}}, window_offset
  };
  assign key_step = {{(FTD_SYMIDX_W - KEY_STEP_W) {key_offset[KEY_STEP_W-1]}}, key_offset};

  // Next window starts B - 16 after the marker it follows
  assign frame_close = ftd_sync_ev_decide && !ftd_sync_ev_loss;
  assign move_window = ftd_sync_ev_early || ftd_sync_ev_lock || frame_close;
  assign base = ftd_sync_ev_early ? ftd_sync_ev_early_offset :
      (ftd_sync_ev_lock ? ftd_sync_best_offset : window_start);
  assign rel_step = (ftd_sync_ev_early || ftd_sync_ev_lock) ? {FTD_SYMIDX_W{1'b0}} :
      {{(FTD_SYMIDX_W - FTD_WREL_W) {1'b0}}, ftd_sync_ev_rel};

  // Close the frame between the two markers
  assign trail_offset = window_start + {{(FTD_SYMIDX_W - FTD_WREL_W) {1'b0}}, ftd_sync_ev_rel};
  assign trail_strength = ftd_sync_ev_located ?
      {{(FTD_ACC_MAG_W - FTD_MAG_W) {1'b0}}, ftd_sync_peak_mag} : {FTD_ACC_MAG_W{1'b0}};
  assign trail_neg = ftd_sync_ev_located ? ftd_sync_peak_neg : ftd_sync_polarity;
  assign trail_time = ftd_sync_ev_located ? ftd_sync_peak_time : ftd_sync_center_time;
  assign left = lead_strength >= trail_strength;
  assign inverted = left ? lead_neg : trail_neg;
  assign start = left ? lead_offset + len : trail_offset - cw_len;
  assign slip = trail_offset[FTD_SLIP_W-1:0] - lead_offset[FTD_SLIP_W-1:0] -
      frame_len[FTD_SLIP_W-1:0];
  assign flags = {
    {(FTD_FLAGS_W - FTD_FLAG_FIRST_AFTER_ACQ - 1) {1'b0}},
    first_after_acq,
    !left,
    !ftd_sync_ev_located,
    lead_predicted,
    inverted
  };

  // Take a frame cut short by a flush only if its codeword was received
  // A right-justified frame ends before its located trailing marker, which
  // was received whole.
  always @(posedge clk) begin
    lead_gap <= ftd_sync_received - lead_offset;
  end

  assign received_whole = !left || lead_gap >= frame_len;
  assign frame_take = frame_close && ftd_csr_accept && (!ftd_sync_ev_flush || received_whole);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_sync_window_armed <= 1'b0;
      ftd_sync_polarity <= 1'b0;
      first_after_acq <= 1'b0;
      ftd_sync_next_seq <= {FTD_SEQ_W{1'b0}};
      ftd_sync_desc_valid <= 1'b0;
      ftd_sync_report_valid <= 1'b0;
      ftd_sync_lock <= 1'b0;
      ftd_sync_loss <= 1'b0;
      ftd_sync_miss <= 1'b0;
      ftd_sync_slip <= 1'b0;
    end else if (ftd_csr_apply) begin
      ftd_sync_window_armed <= 1'b0;
      ftd_sync_polarity <= 1'b0;
      first_after_acq <= 1'b0;
      ftd_sync_desc_valid <= 1'b0;
      ftd_sync_report_valid <= 1'b0;
      ftd_sync_lock <= 1'b0;
      ftd_sync_loss <= 1'b0;
      ftd_sync_miss <= 1'b0;
      ftd_sync_slip <= 1'b0;
    end else begin
      if (ftd_sync_ev_flush) ftd_sync_window_armed <= 1'b0;
      else if (move_window) ftd_sync_window_armed <= 1'b1;
      else if (ftd_sync_ev_restart) ftd_sync_window_armed <= 1'b0;

      if (ftd_sync_ev_lock) ftd_sync_polarity <= ftd_sync_best_neg;
      else if (frame_close) ftd_sync_polarity <= trail_neg;

      if (ftd_sync_ev_lock) first_after_acq <= 1'b1;
      else if (ftd_sync_ev_decide || ftd_sync_ev_flush) first_after_acq <= 1'b0;

      // Issue the descriptor only while frames are accepted
      ftd_sync_desc_valid <= frame_take;
      if (frame_take) ftd_sync_next_seq <= ftd_sync_next_seq + 1'b1;

      ftd_sync_report_valid <= frame_close && ftd_sync_ev_located;
      ftd_sync_lock <= ftd_sync_ev_lock;
      ftd_sync_loss <= ftd_sync_ev_loss;
      ftd_sync_miss <= ftd_sync_ev_decide && !ftd_sync_ev_located;
      ftd_sync_slip <= frame_take && slip != {FTD_SLIP_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (move_window) begin
      window_start <= base + rel_step + window_step;
      ftd_sync_window_key <= base + rel_step + key_step;
    end

    if (ftd_sync_ev_lock) begin
      lead_offset <= ftd_sync_best_offset;
      lead_strength <= ftd_sync_best_mag;
      lead_neg <= ftd_sync_best_neg;
      lead_predicted <= 1'b0;
      lead_time <= ftd_sync_best_time;
    end else if (frame_close) begin
      lead_offset <= trail_offset;
      lead_strength <= trail_strength;
      lead_neg <= trail_neg;
      lead_predicted <= !ftd_sync_ev_located;
      lead_time <= trail_time;
    end

    if (frame_close) begin
      ftd_sync_desc_start <= start;
      ftd_sync_desc_seq <= ftd_sync_next_seq;
      ftd_sync_desc_time <= lead_time;
      ftd_sync_desc_snr <= ftd_in_snr;
      ftd_sync_desc_slip <= slip;
      ftd_sync_desc_flags <= flags;
      ftd_sync_report_pos <= trail_offset;
      ftd_sync_report_mag <= ftd_sync_peak_mag;
      ftd_sync_report_energy <= ftd_sync_peak_energy;
    end
  end

endmodule
