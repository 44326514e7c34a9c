// Synchronizer boundary registers

module ftd_sync_boundary #(
    parameter LANES = 2
) (
    clk,
    rst_n,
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
    ftd_sync_mode,
    ftd_sync_ev_decide,
    ftd_sync_desc_valid,
    ftd_sync_marker,
    ftd_sync_marker_len,
    ftd_sync_cw_len,
    ftd_sync_frame_len,
    ftd_sync_conf_count,
    ftd_sync_miss_limit,
    ftd_sync_acq_thresh,
    ftd_sync_track_thresh,
    ftd_sync_slot_valid,
    ftd_sync_acq_len,
    ftd_sync_cap_valid,
    ftd_sync_cap_first,
    ftd_sync_cap_data,
    ftd_sync_cap_time,
    ftd_sync_cap_end,
    ftd_sync_line,
    ftd_sync_corr_slot,
    ftd_sync_idle,
    ftd_sync_state
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"
  `include "ftd_regs.vh"

  localparam integer BEAT_W = LANES * FTD_SYM_W;
  localparam integer CODE_SLOTS = FTD_CODE_SLOTS;
  localparam integer CORR_STAGES = 3;
  localparam [FTD_MODE_W-1:0] MODE_IDLE = FTD_MODE_IDLE[FTD_MODE_W-1:0];
  localparam [FTD_MODE_W-1:0] MODE_TRACK = FTD_MODE_TRACK[FTD_MODE_W-1:0];
  localparam [FTD_SYNC_STATE_W-1:0] STATE_IDLE = FTD_SYNC_IDLE[FTD_SYNC_STATE_W-1:0];
  localparam [FTD_SYNC_STATE_W-1:0] STATE_ACQUIRING = FTD_SYNC_ACQUIRING[FTD_SYNC_STATE_W-1:0];
  localparam [FTD_SYNC_STATE_W-1:0] STATE_LOCKED = FTD_SYNC_LOCKED[FTD_SYNC_STATE_W-1:0];

  input wire clk;
  input wire rst_n;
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
  input wire [FTD_MODE_W-1:0] ftd_sync_mode;
  input wire ftd_sync_ev_decide;
  input wire ftd_sync_desc_valid;
  output reg [FTD_MARKER_MAX-1:0] ftd_sync_marker;
  output reg [FTD_MARKER_LEN_W-1:0] ftd_sync_marker_len;
  output reg [CODE_SLOTS*FTD_CW_W-1:0] ftd_sync_cw_len;
  output reg [CODE_SLOTS*FTD_CW_W-1:0] ftd_sync_frame_len;
  output reg [FTD_CONF_W-1:0] ftd_sync_conf_count;
  output reg [FTD_MISS_W-1:0] ftd_sync_miss_limit;
  output reg [FTD_ACC_W-1:0] ftd_sync_acq_thresh;
  output reg [FTD_MAG_W-1:0] ftd_sync_track_thresh;
  output reg [CODE_SLOTS-1:0] ftd_sync_slot_valid;
  output reg [FTD_CW_W-1:0] ftd_sync_acq_len;
  output reg ftd_sync_cap_valid;
  output reg ftd_sync_cap_first;
  output reg [BEAT_W-1:0] ftd_sync_cap_data;
  output reg [FTD_TIME_W-1:0] ftd_sync_cap_time;
  output reg ftd_sync_cap_end;
  output reg [FTD_LINE_W-1:0] ftd_sync_line;
  output wire ftd_sync_corr_slot;
  output wire ftd_sync_idle;
  output wire [FTD_SYNC_STATE_W-1:0] ftd_sync_state;

  reg cap_slot;
  reg [CORR_STAGES-1:0] slot_delay;
  wire [FTD_CW_W-1:0] frame_len_low;
  wire [FTD_CW_W-1:0] frame_len_high;
  wire high_longer;

  // Register the profile
  // The copies take effect one cycle after an apply, and the constants that
  // the sub-units derive from them two cycles after it. The first beat after
  // an apply reaches the correlator a cycle later still, and acquisition
  // restarts at that beat, so no decision sees an old value.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_sync_marker <= {FTD_MARKER_MAX{1'b0}};
      ftd_sync_marker_len <= {FTD_MARKER_LEN_W{1'b0}};
      ftd_sync_cw_len <= {CODE_SLOTS * FTD_CW_W{1'b0}};
      ftd_sync_frame_len <= {CODE_SLOTS * FTD_CW_W{1'b0}};
      ftd_sync_conf_count <= FTD_PROF_SYNC_RESET[FTD_SYNC_CONF_LSB+:FTD_CONF_W];
      ftd_sync_miss_limit <= FTD_PROF_SYNC_RESET[FTD_SYNC_MISS_LSB+:FTD_MISS_W];
      ftd_sync_acq_thresh <= {FTD_ACC_W{1'b0}};
      ftd_sync_track_thresh <= {FTD_MAG_W{1'b0}};
      ftd_sync_slot_valid <= {CODE_SLOTS{1'b0}};
      ftd_sync_acq_len <= {FTD_CW_W{1'b0}};
    end else begin
      ftd_sync_marker <= ftd_csr_marker;
      ftd_sync_marker_len <= ftd_csr_marker_len;
      ftd_sync_cw_len <= ftd_csr_cw_len;
      ftd_sync_frame_len <= ftd_csr_frame_len;
      ftd_sync_conf_count <= ftd_csr_conf_count;
      ftd_sync_miss_limit <= ftd_csr_miss_limit;
      ftd_sync_acq_thresh <= ftd_csr_acq_thresh;
      ftd_sync_track_thresh <= ftd_csr_track_thresh;
      ftd_sync_slot_valid <= ftd_csr_slot_valid;
      ftd_sync_acq_len <= high_longer ? frame_len_high : frame_len_low;
    end
  end

  // Span the first search interval over the longer valid B
  assign frame_len_low = ftd_csr_frame_len[FTD_CW_W-1:0];
  assign frame_len_high = ftd_csr_frame_len[2*FTD_CW_W-1:FTD_CW_W];
  assign high_longer = ftd_csr_slot_valid[1] &&
      (!ftd_csr_slot_valid[0] || frame_len_high > frame_len_low);

  // Register the beat flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_sync_cap_valid <= 1'b0;
      ftd_sync_cap_first <= 1'b0;
      ftd_sync_cap_end   <= 1'b0;
    end else begin
      ftd_sync_cap_valid <= ftd_in_cap_valid;
      ftd_sync_cap_first <= ftd_in_cap_first;
      ftd_sync_cap_end   <= ftd_in_cap_end;
    end
  end

  // Register the beat and the line
  // They load in every cycle with no enable, to avoid a mux on each of the
  // line's flops. The correlator reads them only beside a valid beat.
  always @(posedge clk) begin
    ftd_sync_cap_data <= ftd_in_cap_data;
    ftd_sync_cap_time <= ftd_in_cap_time;
    ftd_sync_line <= ftd_in_line;
    cap_slot <= ftd_in_cap_slot;
  end

  // Delay the slot bit by the correlator's stages, so that it arrives with
  // the offsets whose newest symbol is in its beat
  always @(posedge clk) begin
    slot_delay <= {slot_delay[CORR_STAGES-2:0], cap_slot};
  end

  assign ftd_sync_corr_slot = slot_delay[CORR_STAGES-1];

  // A frame stays in flight from its decision until its descriptor is out
  assign ftd_sync_idle = !ftd_sync_ev_decide && !ftd_sync_desc_valid;

  // Report the state for the register file
  assign ftd_sync_state = ftd_sync_mode == MODE_IDLE ? STATE_IDLE :
      (ftd_sync_mode == MODE_TRACK ? STATE_LOCKED : STATE_ACQUIRING);

endmodule
