// Offset and window positions

module ftd_sync_prep #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    ftd_csr_apply_shared,
    ftd_csr_marker_len,
    ftd_csr_track_thresh,
    ftd_sync_corr_valid,
    ftd_sync_corr_first,
    ftd_sync_corr_high,
    ftd_sync_corr_low,
    ftd_sync_corr_energy_high,
    ftd_sync_corr_energy_low,
    ftd_sync_corr_time,
    ftd_sync_corr_flush,
    ftd_sync_corr_slot,
    ftd_sync_restart_valid,
    ftd_sync_restart_offset,
    ftd_sync_window_armed,
    ftd_sync_window_key,
    ftd_sync_lane_valid,
    ftd_sync_lane_offset,
    ftd_sync_lane_offset_low,
    ftd_sync_lane_corr,
    ftd_sync_lane_mag,
    ftd_sync_lane_strong,
    ftd_sync_lane_energy,
    ftd_sync_lane_start,
    ftd_sync_lane_window,
    ftd_sync_lane_wrel,
    ftd_sync_lane_time,
    ftd_sync_lane_flush,
    ftd_sync_lane_slot,
    ftd_sync_received
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam [FTD_SYMIDX_W-1:0] LANE_STEP = LANES;
  localparam [FTD_SYMIDX_W-1:0] SPAN = FTD_WIN_SPAN;
  localparam [FTD_SYMIDX_W-1:0] ONE = 1;
  localparam integer LEN_STEP_W = FTD_MARKER_LEN_W + 1;
  localparam [LEN_STEP_W-1:0] LANE_COUNT = LANES;

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply_shared;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  input wire [FTD_MAG_W-1:0] ftd_csr_track_thresh;
  input wire ftd_sync_corr_valid;
  input wire ftd_sync_corr_first;
  input wire [FTD_CORR_VAL_W-1:0] ftd_sync_corr_high;
  input wire [FTD_CORR_VAL_W-1:0] ftd_sync_corr_low;
  input wire [FTD_ENERGY_W-1:0] ftd_sync_corr_energy_high;
  input wire [FTD_ENERGY_W-1:0] ftd_sync_corr_energy_low;
  input wire [FTD_TIME_W-1:0] ftd_sync_corr_time;
  input wire ftd_sync_corr_flush;
  input wire ftd_sync_corr_slot;
  input wire ftd_sync_restart_valid;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_restart_offset;
  input wire ftd_sync_window_armed;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_window_key;
  output reg [1:0] ftd_sync_lane_valid;
  output reg [FTD_SYMIDX_W-1:0] ftd_sync_lane_offset;
  output wire [FTD_SYMIDX_W-1:0] ftd_sync_lane_offset_low;
  output reg [2*FTD_CORR_VAL_W-1:0] ftd_sync_lane_corr;
  output reg [2*FTD_MAG_W-1:0] ftd_sync_lane_mag;
  output reg [1:0] ftd_sync_lane_strong;
  output reg [2*FTD_ENERGY_W-1:0] ftd_sync_lane_energy;
  output reg [1:0] ftd_sync_lane_start;
  output reg [1:0] ftd_sync_lane_window;
  output reg [2*FTD_WREL_W-1:0] ftd_sync_lane_wrel;
  output reg [FTD_TIME_W-1:0] ftd_sync_lane_time;
  output reg ftd_sync_lane_flush;
  output reg ftd_sync_lane_slot;
  output wire [FTD_SYMIDX_W-1:0] ftd_sync_received;

  // Symbols that reached this stage
  reg [FTD_SYMIDX_W-1:0] count;
  reg [FTD_SYMIDX_W-1:0] start_key;
  reg start_known;
  reg [LEN_STEP_W-1:0] len_step;
  wire [FTD_SYMIDX_W-1:0] len_less_lanes;
  wire [FTD_SYMIDX_W-1:0] window_rel;
  wire [FTD_SYMIDX_W-1:0] window_rel_low;
  wire [FTD_MAG_W-1:0] mag_high;
  wire [FTD_MAG_W-1:0] mag_low;
  wire [FTD_CORR_VAL_W-1:0] abs_high;
  wire [FTD_CORR_VAL_W-1:0] abs_low;
  wire [1:0] unused_abs_bits;

  // Hold F less the lane count in two's complement. It follows the profile
  // every cycle, so it needs no reset.
  always @(posedge clk) begin
    len_step <= {1'b0, ftd_csr_marker_len} - LANE_COUNT;
  end

  // Lane 1 is offset n - F, lane 0 the one before it
  assign len_less_lanes = {{(FTD_SYMIDX_W - LEN_STEP_W) {len_step[LEN_STEP_W-1]}}, len_step};
  assign window_rel = count - ftd_sync_window_key;
  assign window_rel_low = window_rel - ONE;
  assign abs_high = ftd_sync_corr_high[FTD_CORR_VAL_W-1] ? -ftd_sync_corr_high : ftd_sync_corr_high;
  assign abs_low = ftd_sync_corr_low[FTD_CORR_VAL_W-1] ? -ftd_sync_corr_low : ftd_sync_corr_low;
  assign mag_high = abs_high[FTD_MAG_W-1:0];
  assign mag_low = abs_low[FTD_MAG_W-1:0];
  assign unused_abs_bits = {abs_high[FTD_CORR_VAL_W-1], abs_low[FTD_CORR_VAL_W-1]};

  // Remember where acquisition starts after an apply or a flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {FTD_SYMIDX_W{1'b0}};
      start_known <= 1'b0;
      ftd_sync_lane_valid <= 2'b00;
      ftd_sync_lane_flush <= 1'b0;
    end else begin
      if (ftd_sync_corr_valid) count <= count + LANE_STEP;
      ftd_sync_lane_flush <= ftd_sync_corr_flush;
      if (ftd_csr_apply_shared || ftd_sync_corr_flush) start_known <= 1'b0;
      else if (ftd_sync_restart_valid) start_known <= 1'b1;
      else if (ftd_sync_corr_valid && ftd_sync_corr_first) start_known <= 1'b1;
      ftd_sync_lane_valid <= {ftd_sync_corr_valid, ftd_sync_corr_valid && LANES > 1};
    end
  end

  // A restart names its first offset, which the lanes have not reached yet
  always @(posedge clk) begin
    if (ftd_sync_restart_valid) begin
      start_key <= ftd_sync_restart_offset + len_less_lanes;
    end else if (ftd_sync_corr_valid && ftd_sync_corr_first) begin
      start_key <= count + len_less_lanes;
    end
  end

  // Every symbol received has passed this stage by the time the token does
  assign ftd_sync_received = count;

  // Stage both lanes
  always @(posedge clk) begin
    if (ftd_sync_corr_valid) begin
      ftd_sync_lane_offset <= count - len_less_lanes;
      ftd_sync_lane_corr <= {ftd_sync_corr_high, ftd_sync_corr_low};
      ftd_sync_lane_mag <= {mag_high, mag_low};
      ftd_sync_lane_strong <= {mag_high >= ftd_csr_track_thresh, mag_low >= ftd_csr_track_thresh};
      ftd_sync_lane_energy <= {ftd_sync_corr_energy_high, ftd_sync_corr_energy_low};
      ftd_sync_lane_start <= {
        start_known && !ftd_csr_apply_shared && count == start_key,
        LANES > 1 && start_known && !ftd_csr_apply_shared && count == start_key + ONE
      };
      ftd_sync_lane_window <= {
        ftd_sync_window_armed && window_rel <= SPAN,
        LANES > 1 && ftd_sync_window_armed && window_rel != {FTD_SYMIDX_W{1'b0}} &&
            window_rel_low <= SPAN
      };
      ftd_sync_lane_wrel <= {window_rel[FTD_WREL_W-1:0], window_rel_low[FTD_WREL_W-1:0]};
      ftd_sync_lane_time <= ftd_sync_corr_time;
      ftd_sync_lane_slot <= ftd_sync_corr_slot;
    end
  end

  // Stage the low lane's offset as well, so that no compare or choice of an
  // offset waits on a decrement. A one-lane build never uses its low lane.
  generate
    if (LANES > 1) begin : g_low
      reg [FTD_SYMIDX_W-1:0] offset_low;

      always @(posedge clk) begin
        if (ftd_sync_corr_valid) offset_low <= count + ~len_less_lanes;
      end

      assign ftd_sync_lane_offset_low = offset_low;
    end else begin : g_one_lane
      assign ftd_sync_lane_offset_low = ftd_sync_lane_offset - ONE;
    end
  endgenerate

endmodule
