// Marker gain and estimate divider

module ftd_in_gain (
    clk,
    rst_n,
    ftd_csr_apply,
    ftd_csr_marker_len,
    ftd_csr_gain_scale,
    ftd_sync_report_valid,
    ftd_sync_report_pos,
    ftd_sync_report_mag,
    ftd_sync_report_energy,
    ftd_in_gain_done,
    ftd_in_gain_value,
    ftd_in_gain_snr,
    ftd_in_gain_from
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam [FTD_DIV_PHASE_W-1:0] PHASE_IDLE = FTD_DIV_IDLE[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_PREP = FTD_DIV_PREP[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_SAT = FTD_DIV_SAT[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_STEP = FTD_DIV_STEP[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_DONE = FTD_DIV_DONE[FTD_DIV_PHASE_W-1:0];
  localparam integer LAST_STEP_INT = FTD_QUOT_W - 1;
  localparam [FTD_DIV_COUNT_W-1:0] LAST_STEP = LAST_STEP_INT[FTD_DIV_COUNT_W-1:0];
  localparam [FTD_QUOT_W-1:0] QUOT_MAX = FTD_GAIN_MAX[FTD_QUOT_W-1:0];
  localparam integer NUM_HIGH_W = FTD_NUM_W - FTD_QUOT_W;

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  input wire [FTD_SCALE_W-1:0] ftd_csr_gain_scale;
  input wire ftd_sync_report_valid;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_report_pos;
  input wire [FTD_MAG_W-1:0] ftd_sync_report_mag;
  input wire [FTD_ENERGY_W-1:0] ftd_sync_report_energy;
  output wire ftd_in_gain_done;
  output wire [FTD_GAIN_W-1:0] ftd_in_gain_value;
  output wire [FTD_SNR_W-1:0] ftd_in_gain_snr;
  output reg [FTD_SYMIDX_W-1:0] ftd_in_gain_from;

  // Sequencer
  reg [FTD_DIV_PHASE_W-1:0] phase;
  reg [FTD_DIV_COUNT_W-1:0] step;

  // Marker statistics
  reg [FTD_MAG_W-1:0] mag_s1;
  reg [FTD_SPREAD_W-1:0] scaled_energy_s1;
  reg [FTD_SPREAD_W-1:0] mag_square_s1;
  reg [FTD_KF_W-1:0] scale_len_s1;
  reg [FTD_SPREAD_W-1:0] spread;

  // Two quotients side by side
  reg [FTD_REM_W-1:0] gain_rem;
  reg [FTD_QUOT_W-1:0] gain_shift;
  reg gain_sat;
  reg [FTD_REM_W-1:0] snr_rem;
  reg [FTD_QUOT_W-1:0] snr_shift;
  reg snr_sat;

  wire [FTD_NUM_W-9:0] gain_product;
  wire [FTD_NUM_W-1:0] gain_num;
  wire [FTD_NUM_W-1:0] snr_num;
  wire [FTD_REM_W-1:0] gain_trial;
  wire [FTD_REM_W-1:0] snr_trial;
  wire [FTD_REM_W:0] gain_diff;
  wire [FTD_REM_W:0] snr_diff;

  // Form the numerators, K*C*F*256 and C*C*256
  assign gain_product = scale_len_s1 * mag_s1;
  assign gain_num = {gain_product, 8'd0};
  assign snr_num = {1'b0, mag_square_s1, 8'd0};

  // Shift in the next numerator bit and try the divisor
  assign gain_trial = {gain_rem[FTD_REM_W-2:0], gain_shift[FTD_QUOT_W-1]};
  assign snr_trial = {snr_rem[FTD_REM_W-2:0], snr_shift[FTD_QUOT_W-1]};
  assign gain_diff = {1'b0, gain_trial} - {{(FTD_REM_W - FTD_SPREAD_W + 1) {1'b0}}, spread};
  assign snr_diff = {1'b0, snr_trial} - {{(FTD_REM_W - FTD_SPREAD_W + 1) {1'b0}}, spread};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      step  <= {FTD_DIV_COUNT_W{1'b0}};
    end else if (ftd_csr_apply) begin
      phase <= PHASE_IDLE;
    end else begin
      case (phase)
        PHASE_IDLE: begin
          if (ftd_sync_report_valid) phase <= PHASE_PREP;
        end
        PHASE_PREP: phase <= PHASE_SAT;
        PHASE_SAT: begin
          phase <= PHASE_STEP;
          step  <= {FTD_DIV_COUNT_W{1'b0}};
        end
        PHASE_STEP: begin
          step <= step + 1'b1;
          if (step == LAST_STEP) phase <= PHASE_DONE;
        end
        default: phase <= PHASE_IDLE;
      endcase
    end
  end

  // Take the products of the report
  always @(posedge clk) begin
    if (phase == PHASE_IDLE && ftd_sync_report_valid) begin
      mag_s1 <= ftd_sync_report_mag;
      scaled_energy_s1 <= ftd_sync_report_energy * ftd_csr_marker_len;
      mag_square_s1 <= ftd_sync_report_mag * ftd_sync_report_mag;
      scale_len_s1 <= ftd_csr_gain_scale * ftd_csr_marker_len;
      ftd_in_gain_from <= ftd_sync_report_pos + {{(FTD_SYMIDX_W - FTD_MARKER_LEN_W) {1'b0}},
                                                 ftd_csr_marker_len};
    end
  end

  // Divide, one quotient bit per cycle
  always @(posedge clk) begin
    case (phase)
      PHASE_PREP: begin
        spread <= scaled_energy_s1 - mag_square_s1;
        gain_rem <= {{(FTD_REM_W - NUM_HIGH_W) {1'b0}}, gain_num[FTD_NUM_W-1:FTD_QUOT_W]};
        gain_shift <= gain_num[FTD_QUOT_W-1:0];
        snr_rem <= {{(FTD_REM_W - NUM_HIGH_W) {1'b0}}, snr_num[FTD_NUM_W-1:FTD_QUOT_W]};
        snr_shift <= snr_num[FTD_QUOT_W-1:0];
      end
      PHASE_SAT: begin
        gain_sat <= spread == {FTD_SPREAD_W{1'b0}} ||
            gain_rem >= {{(FTD_REM_W - FTD_SPREAD_W) {1'b0}}, spread};
        snr_sat <= spread == {FTD_SPREAD_W{1'b0}} ||
            snr_rem >= {{(FTD_REM_W - FTD_SPREAD_W) {1'b0}}, spread};
      end
      PHASE_STEP: begin
        gain_rem <= gain_diff[FTD_REM_W] ? gain_trial : gain_diff[FTD_REM_W-1:0];
        gain_shift <= {gain_shift[FTD_QUOT_W-2:0], ~gain_diff[FTD_REM_W]};
        snr_rem <= snr_diff[FTD_REM_W] ? snr_trial : snr_diff[FTD_REM_W-1:0];
        snr_shift <= {snr_shift[FTD_QUOT_W-2:0], ~snr_diff[FTD_REM_W]};
      end
      default: begin
      end
    endcase
  end

  // Saturate at 65535
  assign ftd_in_gain_done  = phase == PHASE_DONE;
  assign ftd_in_gain_value = gain_sat ? QUOT_MAX : gain_shift;
  assign ftd_in_gain_snr   = snr_sat ? QUOT_MAX : snr_shift;

endmodule
