// Marker averaging and estimate divider

module ftd_in_gain (
    clk,
    rst_n,
    ftd_csr_apply_shared,
    ftd_csr_marker_len,
    ftd_csr_gain_scale,
    ftd_csr_gain_avg,
    ftd_sync_report_valid,
    ftd_sync_report_pos,
    ftd_sync_report_mag,
    ftd_sync_report_energy,
    ftd_sync_polarity,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_in_gain_done,
    ftd_in_gain_value,
    ftd_in_gain_snr,
    ftd_in_gain_from
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam [FTD_DIV_PHASE_W-1:0] PHASE_IDLE = FTD_DIV_IDLE[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_PREP = FTD_DIV_PREP[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_SUM = FTD_DIV_SUM[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_LOAD = FTD_DIV_LOAD[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_SAT = FTD_DIV_SAT[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_STEP = FTD_DIV_STEP[FTD_DIV_PHASE_W-1:0];
  localparam [FTD_DIV_PHASE_W-1:0] PHASE_DONE = FTD_DIV_DONE[FTD_DIV_PHASE_W-1:0];
  localparam integer LAST_STEP_INT = FTD_QUOT_W - 1;
  localparam [FTD_DIV_COUNT_W-1:0] LAST_STEP = LAST_STEP_INT[FTD_DIV_COUNT_W-1:0];
  localparam [FTD_QUOT_W-1:0] QUOT_MAX = FTD_GAIN_MAX[FTD_QUOT_W-1:0];
  localparam [FTD_AVG_COUNT_W-1:0] COUNT_ONE = 1;
  localparam integer GAIN_PRODUCT_W = FTD_KF_W + FTD_MAG_SUM_W;
  localparam integer SQUARE_W = 2 * FTD_MAG_SUM_W;
  localparam integer GAIN_HIGH_W = FTD_GAIN_NUM_W - FTD_QUOT_W;
  localparam integer SNR_HIGH_W = FTD_SNR_NUM_W - FTD_QUOT_W;

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply_shared;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  input wire [FTD_SCALE_W-1:0] ftd_csr_gain_scale;
  input wire [FTD_AVG_W-1:0] ftd_csr_gain_avg;
  input wire ftd_sync_report_valid;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_report_pos;
  input wire [FTD_MAG_W-1:0] ftd_sync_report_mag;
  input wire [FTD_ENERGY_W-1:0] ftd_sync_report_energy;
  input wire ftd_sync_polarity;
  input wire ftd_sync_lock;
  input wire ftd_sync_loss;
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
  reg restart_s1;
  reg [FTD_SPREAD_W-1:0] spread;

  // Sums since the last restart
  reg polarity_before;
  reg [FTD_AVG_COUNT_W-1:0] count;
  reg [FTD_MAG_SUM_W-1:0] sum_mag;
  reg [FTD_SPREAD_SUM_W-1:0] sum_spread;
  wire restart;
  wire [FTD_AVG_COUNT_W-1:0] length;
  wire filling;
  wire [FTD_MAG_SUM_W-1:0] mag_wide;
  wire [FTD_SPREAD_SUM_W-1:0] spread_wide;
  wire [FTD_MAG_SUM_W-1:0] mag_decay;
  wire [FTD_SPREAD_SUM_W-1:0] spread_decay;

  // Two quotients side by side
  reg [FTD_GAIN_REM_W-1:0] gain_rem;
  reg [FTD_QUOT_W-1:0] gain_shift;
  reg gain_sat;
  reg [FTD_SNR_DIV_W-1:0] snr_divisor;
  reg [FTD_SNR_REM_W-1:0] snr_rem;
  reg [FTD_QUOT_W-1:0] snr_shift;
  reg snr_sat;

  wire [GAIN_PRODUCT_W-1:0] gain_product;
  wire [FTD_GAIN_NUM_W-1:0] gain_num;
  wire [SQUARE_W-1:0] mag_sum_square;
  wire [FTD_SNR_NUM_W-1:0] snr_num;
  wire [FTD_SNR_DIV_W-1:0] snr_divisor_next;
  wire [FTD_GAIN_REM_W-1:0] gain_divisor;
  wire [FTD_SNR_REM_W-1:0] snr_divisor_wide;
  wire [FTD_GAIN_REM_W-1:0] gain_trial;
  wire [FTD_SNR_REM_W-1:0] snr_trial;
  wire [FTD_GAIN_REM_W:0] gain_diff;
  wire [FTD_SNR_REM_W:0] snr_diff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
      step  <= {FTD_DIV_COUNT_W{1'b0}};
    end else if (ftd_csr_apply_shared) begin
      phase <= PHASE_IDLE;
    end else begin
      case (phase)
        PHASE_IDLE: begin
          if (ftd_sync_report_valid) phase <= PHASE_PREP;
        end
        PHASE_PREP: phase <= PHASE_SUM;
        PHASE_SUM: phase <= PHASE_LOAD;
        PHASE_LOAD: phase <= PHASE_SAT;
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
      restart_s1 <= ftd_sync_polarity != polarity_before;
      ftd_in_gain_from <= ftd_sync_report_pos + {{(FTD_SYMIDX_W - FTD_MARKER_LEN_W) {1'b0}},
                                                 ftd_csr_marker_len};
    end
    if (phase == PHASE_PREP) spread <= scaled_energy_s1 - mag_square_s1;
  end

  // Sum each marker until 2^A are in, then let the sums decay by 1/2^A per marker
  assign restart = ftd_csr_apply_shared || ftd_sync_lock || ftd_sync_loss;
  assign length = COUNT_ONE << ftd_csr_gain_avg;
  assign filling = count < length;
  assign mag_wide = {{(FTD_MAG_SUM_W - FTD_MAG_W) {1'b0}}, mag_s1};
  assign spread_wide = {{(FTD_SPREAD_SUM_W - FTD_SPREAD_W) {1'b0}}, spread};
  assign mag_decay = sum_mag >> ftd_csr_gain_avg;
  assign spread_decay = sum_spread >> ftd_csr_gain_avg;

  // The synchronizer changes its polarity at the edge that raises the report,
  // so compare against the value held one cycle earlier.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      polarity_before <= 1'b0;
      count <= {FTD_AVG_COUNT_W{1'b0}};
      sum_mag <= {FTD_MAG_SUM_W{1'b0}};
      sum_spread <= {FTD_SPREAD_SUM_W{1'b0}};
    end else begin
      polarity_before <= ftd_sync_polarity;
      if (restart) begin
        count <= {FTD_AVG_COUNT_W{1'b0}};
        sum_mag <= {FTD_MAG_SUM_W{1'b0}};
        sum_spread <= {FTD_SPREAD_SUM_W{1'b0}};
      end else if (phase == PHASE_SUM) begin
        if (restart_s1) begin
          count <= COUNT_ONE;
          sum_mag <= mag_wide;
          sum_spread <= spread_wide;
        end else if (filling) begin
          count <= count + 1'b1;
          sum_mag <= sum_mag + mag_wide;
          sum_spread <= sum_spread + spread_wide;
        end else begin
          sum_mag <= sum_mag - mag_decay + mag_wide;
          sum_spread <= sum_spread - spread_decay + spread_wide;
        end
      end
    end
  end

  // Form the numerators K*SC*F*256 and SC*SC*256, and the divisor n*SD
  assign gain_product = scale_len_s1 * sum_mag;
  assign gain_num = {gain_product, 8'd0};
  assign mag_sum_square = sum_mag * sum_mag;
  assign snr_num = {mag_sum_square, 8'd0};
  assign snr_divisor_next = {{(FTD_SNR_DIV_W - FTD_AVG_COUNT_W) {1'b0}}, count} *
      {{(FTD_SNR_DIV_W - FTD_SPREAD_SUM_W) {1'b0}}, sum_spread};
  assign gain_divisor = {{(FTD_GAIN_REM_W - FTD_SPREAD_SUM_W) {1'b0}}, sum_spread};
  assign snr_divisor_wide = {{(FTD_SNR_REM_W - FTD_SNR_DIV_W) {1'b0}}, snr_divisor};

  // Shift in the next numerator bit and try the divisor
  assign gain_trial = {gain_rem[FTD_GAIN_REM_W-2:0], gain_shift[FTD_QUOT_W-1]};
  assign snr_trial = {snr_rem[FTD_SNR_REM_W-2:0], snr_shift[FTD_QUOT_W-1]};
  assign gain_diff = {1'b0, gain_trial} - {1'b0, gain_divisor};
  assign snr_diff = {1'b0, snr_trial} - {1'b0, snr_divisor_wide};

  // Divide, one quotient bit per cycle
  always @(posedge clk) begin
    case (phase)
      PHASE_LOAD: begin
        gain_rem <= {
          {(FTD_GAIN_REM_W - GAIN_HIGH_W) {1'b0}}, gain_num[FTD_GAIN_NUM_W-1:FTD_QUOT_W]
        };
        gain_shift <= gain_num[FTD_QUOT_W-1:0];
        snr_rem <= {{(FTD_SNR_REM_W - SNR_HIGH_W) {1'b0}}, snr_num[FTD_SNR_NUM_W-1:FTD_QUOT_W]};
        snr_shift <= snr_num[FTD_QUOT_W-1:0];
        snr_divisor <= snr_divisor_next;
      end
      PHASE_SAT: begin
        gain_sat <= sum_spread == {FTD_SPREAD_SUM_W{1'b0}} || gain_rem >= gain_divisor;
        snr_sat  <= snr_divisor == {FTD_SNR_DIV_W{1'b0}} || snr_rem >= snr_divisor_wide;
      end
      PHASE_STEP: begin
        gain_rem <= gain_diff[FTD_GAIN_REM_W] ? gain_trial : gain_diff[FTD_GAIN_REM_W-1:0];
        gain_shift <= {gain_shift[FTD_QUOT_W-2:0], ~gain_diff[FTD_GAIN_REM_W]};
        snr_rem <= snr_diff[FTD_SNR_REM_W] ? snr_trial : snr_diff[FTD_SNR_REM_W-1:0];
        snr_shift <= {snr_shift[FTD_QUOT_W-2:0], ~snr_diff[FTD_SNR_REM_W]};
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
