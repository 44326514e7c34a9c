// Shadow and active code profile

module ftd_csr_profile (
    clk,
    rst_n,
    write_en,
    write_addr,
    write_data,
    read_addr,
    read_data,
    read_hit,
    apply_start,
    quiesced,
    table_loaded,
    apply_done,
    apply_error,
    ftd_csr_apply,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_tail_mask,
    ftd_csr_cw_len,
    ftd_csr_reg_len,
    ftd_csr_frame_len,
    ftd_csr_marker,
    ftd_csr_marker_len,
    ftd_csr_derand_en,
    ftd_csr_derand_taps,
    ftd_csr_derand_seed,
    ftd_csr_derand_len,
    ftd_csr_kappa,
    ftd_csr_acq_len,
    ftd_csr_stop_mode,
    ftd_csr_iter_max,
    ftd_csr_theta,
    ftd_csr_crc_en,
    ftd_csr_crc_wide,
    ftd_csr_crc_poly,
    ftd_csr_crc_init,
    ftd_csr_corr,
    ftd_csr_conf_count,
    ftd_csr_miss_limit,
    ftd_csr_acq_thresh,
    ftd_csr_track_thresh,
    ftd_csr_gain_scale,
    ftd_csr_gain_fixed,
    ftd_csr_gain_default,
    ftd_csr_gain_avg,
    ftd_csr_budget
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_front_defs.vh"
  `include "ftd_regs.vh"

  localparam integer POLYS = 4;
  localparam integer POLY_SET_W = POLYS * FTD_POLY_W;
  localparam integer MARKER_REG_W = FTD_CSR_DATA_W;
  localparam integer CORR_FIELDS_W = FTD_CORR_ENTRIES * FTD_CORR_FIELD_W;
  localparam integer BUDGET_ENTRY_W = FTD_ITER_W + FTD_FILL_W;
  localparam integer BUDGET_W = FTD_BUDGET_ENTRIES * BUDGET_ENTRY_W;
  localparam integer ACQ_THRESH_W = FTD_ACC_W;
  localparam integer TRACK_THRESH_W = FTD_MAG_W;
  localparam integer CRC_HIGH_W = FTD_CRC_W - FTD_CRC_NARROW_W;
  localparam integer CORR_HIGH_W = FTD_CORR_FIELD_W - FTD_CORR_W;
  localparam integer REG_INDEX_W = FTD_CSR_ADDR_W - 2;
  localparam [REG_INDEX_W-1:0] MARKER_INDEX = FTD_REG_PROF_MARKER0[FTD_CSR_ADDR_W-1:2];
  localparam [REG_INDEX_W-1:0] BUDGET_INDEX = FTD_REG_PROF_BUDGET0[FTD_CSR_ADDR_W-1:2];

  // Labels of all-zero polynomials: u = a and no parity
  localparam [FTD_LABELS_W-1:0] LABELS_RESET = {(FTD_BRANCHES / 2) {8'h80}};

  input wire clk;
  input wire rst_n;
  input wire write_en;
  input wire [FTD_CSR_ADDR_W-1:0] write_addr;
  input wire [FTD_CSR_DATA_W-1:0] write_data;
  input wire [FTD_CSR_ADDR_W-1:0] read_addr;
  output reg [FTD_CSR_DATA_W-1:0] read_data;
  output reg read_hit;
  input wire apply_start;
  input wire quiesced;
  input wire table_loaded;
  output wire apply_done;
  output wire [FTD_APPLY_ERR_W-1:0] apply_error;
  output reg ftd_csr_apply;
  output reg [FTD_N_W-1:0] ftd_csr_n;
  output reg [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  output reg [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  output reg [FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  output reg [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  output reg [FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  output reg [FTD_CW_W-1:0] ftd_csr_cw_len;
  output reg [FTD_CW_W-1:0] ftd_csr_reg_len;
  output reg [FTD_CW_W-1:0] ftd_csr_frame_len;
  output reg [FTD_MARKER_MAX-1:0] ftd_csr_marker;
  output reg [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  output reg ftd_csr_derand_en;
  output reg [FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  output reg [FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  output reg [FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  output reg [FTD_KAPPA_W-1:0] ftd_csr_kappa;
  output reg [FTD_ACQ_W-1:0] ftd_csr_acq_len;
  output reg [FTD_DEC_STOP_W-1:0] ftd_csr_stop_mode;
  output reg [FTD_ITER_W-1:0] ftd_csr_iter_max;
  output reg [FTD_THETA_W-1:0] ftd_csr_theta;
  output reg ftd_csr_crc_en;
  output reg ftd_csr_crc_wide;
  output reg [FTD_CRC_W-1:0] ftd_csr_crc_poly;
  output reg [FTD_CRC_W-1:0] ftd_csr_crc_init;
  output reg [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  output reg [FTD_CONF_W-1:0] ftd_csr_conf_count;
  output reg [FTD_MISS_W-1:0] ftd_csr_miss_limit;
  output reg [ACQ_THRESH_W-1:0] ftd_csr_acq_thresh;
  output reg [TRACK_THRESH_W-1:0] ftd_csr_track_thresh;
  output reg [FTD_GAIN_SCALE_W-1:0] ftd_csr_gain_scale;
  output reg ftd_csr_gain_fixed;
  output reg [FTD_GAIN_W-1:0] ftd_csr_gain_default;
  output reg [FTD_AVG_W-1:0] ftd_csr_gain_avg;
  output reg [BUDGET_W-1:0] ftd_csr_budget;

  // Shadow registers, implemented bits only
  reg [FTD_N_W-1:0] shadow_n;
  reg [POLY_SET_W-1:0] shadow_poly_a;
  reg [POLY_SET_W-1:0] shadow_poly_b;
  reg [FTD_BM_MASKS_W-1:0] shadow_punct;
  reg [FTD_PUNCT_PERIOD_W-1:0] shadow_period;
  reg [FTD_OUTS_TAIL-1:0] shadow_tail;
  reg [FTD_MARKER_LEN_W-1:0] shadow_marker_len;
  reg [FTD_MARKER_MAX-1:0] shadow_marker;
  reg [FTD_LFSR_W-1:0] shadow_taps;
  reg [FTD_LFSR_W-1:0] shadow_seed;
  reg shadow_derand_en;
  reg [FTD_LFSR_LEN_W-1:0] shadow_derand_len;
  reg [FTD_KAPPA_W-1:0] shadow_kappa;
  reg [FTD_ACQ_W-1:0] shadow_acq_len;
  reg [FTD_DEC_STOP_W-1:0] shadow_stop_mode;
  reg [FTD_ITER_W-1:0] shadow_iter_max;
  reg [FTD_THETA_W-1:0] shadow_theta;
  reg shadow_crc_en;
  reg shadow_crc_wide;
  reg [FTD_CRC_W-1:0] shadow_crc_poly;
  reg [FTD_CRC_W-1:0] shadow_crc_init;
  reg [CORR_FIELDS_W-1:0] shadow_corr;
  reg [FTD_CONF_W-1:0] shadow_conf_count;
  reg [FTD_MISS_W-1:0] shadow_miss_limit;
  reg [ACQ_THRESH_W-1:0] shadow_acq_thresh;
  reg [TRACK_THRESH_W-1:0] shadow_track_thresh;
  reg [FTD_GAIN_SCALE_W-1:0] shadow_gain_scale;
  reg shadow_gain_fixed;
  reg [FTD_GAIN_W-1:0] shadow_gain_default;
  reg [FTD_GAIN_AVG_W-1:0] shadow_gain_avg;
  reg [BUDGET_W-1:0] shadow_budget;

  // Derived values
  wire [FTD_LABELS_W-1:0] labels_a;
  wire [FTD_LABELS_W-1:0] labels_b;
  wire [FTD_CW_W-1:0] reg_len;
  wire [FTD_CW_W-1:0] cw_len;
  wire [FTD_CW_W-1:0] frame_len;
  wire commit;
  wire [FTD_CORR_TABLE_W-1:0] corr_table;
  wire [FTD_CORR_ENTRIES*CORR_HIGH_W-1:0] corr_high;

  // Decode the write
  wire [REG_INDEX_W-1:0] write_index;
  wire [POLY_SET_W-1:0] poly_written;
  wire [FTD_BM_MASKS_W-1:0] punct_written;
  wire [FTD_MARKER_MAX-1:0] marker_next;
  wire [BUDGET_W-1:0] budget_next;
  wire write_n;
  wire write_poly_a;
  wire write_poly_b;
  wire write_punct;
  wire write_punct_cfg;
  wire write_marker_len;
  wire write_taps;
  wire write_seed;
  wire write_derand_cfg;
  wire write_dec;
  wire write_theta;
  wire write_crc_cfg;
  wire write_crc_poly;
  wire write_crc_init;
  wire write_corr0;
  wire write_corr1;
  wire write_sync;
  wire write_acq_thresh;
  wire write_track_thresh;
  wire write_gain;
  wire write_gain_default;

  assign write_index = write_addr[FTD_CSR_ADDR_W-1:2];
  assign write_n = write_en && (write_addr == FTD_REG_PROF_N);
  assign write_poly_a = write_en && (write_addr == FTD_REG_PROF_POLY_A);
  assign write_poly_b = write_en && (write_addr == FTD_REG_PROF_POLY_B);
  assign write_punct = write_en && (write_addr == FTD_REG_PROF_PUNCT);
  assign write_punct_cfg = write_en && (write_addr == FTD_REG_PROF_PUNCT_CFG);
  assign write_marker_len = write_en && (write_addr == FTD_REG_PROF_MARKER_LEN);
  assign write_taps = write_en && (write_addr == FTD_REG_PROF_DERAND_TAPS);
  assign write_seed = write_en && (write_addr == FTD_REG_PROF_DERAND_SEED);
  assign write_derand_cfg = write_en && (write_addr == FTD_REG_PROF_DERAND_CFG);
  assign write_dec = write_en && (write_addr == FTD_REG_PROF_DEC);
  assign write_theta = write_en && (write_addr == FTD_REG_PROF_THETA);
  assign write_crc_cfg = write_en && (write_addr == FTD_REG_PROF_CRC_CFG);
  assign write_crc_poly = write_en && (write_addr == FTD_REG_PROF_CRC_POLY);
  assign write_crc_init = write_en && (write_addr == FTD_REG_PROF_CRC_INIT);
  assign write_corr0 = write_en && (write_addr == FTD_REG_PROF_CORR0);
  assign write_corr1 = write_en && (write_addr == FTD_REG_PROF_CORR1);
  assign write_sync = write_en && (write_addr == FTD_REG_PROF_SYNC);
  assign write_acq_thresh = write_en && (write_addr == FTD_REG_PROF_ACQ_THRESH);
  assign write_track_thresh = write_en && (write_addr == FTD_REG_PROF_TRACK_THRESH);
  assign write_gain = write_en && (write_addr == FTD_REG_PROF_GAIN);
  assign write_gain_default = write_en && (write_addr == FTD_REG_PROF_GAIN_DEFAULT);

  // Store the scalar shadows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_n <= {FTD_N_W{1'b0}};
      shadow_period <= {FTD_PUNCT_PERIOD_W{1'b0}};
      shadow_tail <= {FTD_OUTS_TAIL{1'b0}};
      shadow_marker_len <= {FTD_MARKER_LEN_W{1'b0}};
      shadow_taps <= {FTD_LFSR_W{1'b0}};
      shadow_seed <= {FTD_LFSR_W{1'b0}};
      shadow_derand_en <= 1'b0;
      shadow_derand_len <= {FTD_LFSR_LEN_W{1'b0}};
      shadow_kappa <= FTD_PROF_DEC_RESET[FTD_DEC_KAPPA_LSB+:FTD_KAPPA_W];
      shadow_acq_len <= FTD_PROF_DEC_RESET[FTD_DEC_ACQ_LSB+:FTD_ACQ_W];
      shadow_stop_mode <= FTD_PROF_DEC_RESET[FTD_DEC_STOP_LSB+:FTD_DEC_STOP_W];
      shadow_iter_max <= FTD_PROF_DEC_RESET[FTD_DEC_ITER_LSB+:FTD_ITER_W];
      shadow_theta <= {FTD_THETA_W{1'b0}};
      shadow_crc_en <= 1'b0;
      shadow_crc_wide <= 1'b0;
      shadow_crc_poly <= {FTD_CRC_W{1'b0}};
      shadow_crc_init <= {FTD_CRC_W{1'b0}};
      shadow_corr <= {FTD_PROF_CORR1_RESET, FTD_PROF_CORR0_RESET};
      shadow_conf_count <= FTD_PROF_SYNC_RESET[FTD_SYNC_CONF_LSB+:FTD_CONF_W];
      shadow_miss_limit <= FTD_PROF_SYNC_RESET[FTD_SYNC_MISS_LSB+:FTD_MISS_W];
      shadow_acq_thresh <= {ACQ_THRESH_W{1'b0}};
      shadow_track_thresh <= {TRACK_THRESH_W{1'b0}};
      shadow_gain_scale <= FTD_PROF_GAIN_RESET[FTD_GAIN_SCALE_LSB+:FTD_GAIN_SCALE_W];
      shadow_gain_fixed <= FTD_PROF_GAIN_RESET[FTD_GAIN_FIXED];
      shadow_gain_default <= FTD_PROF_GAIN_DEFAULT_RESET[FTD_GAIN_W-1:0];
      shadow_gain_avg <= FTD_PROF_GAIN_RESET[FTD_GAIN_AVG_LSB+:FTD_GAIN_AVG_W];
    end else begin
      if (write_n) shadow_n <= write_data[FTD_N_W-1:0];
      if (write_punct_cfg) begin
        shadow_period <= write_data[FTD_PUNCT_PERIOD_LSB+:FTD_PUNCT_PERIOD_W];
        shadow_tail   <= write_data[FTD_PUNCT_TAIL_LSB+:FTD_OUTS_TAIL];
      end
      if (write_marker_len) shadow_marker_len <= write_data[FTD_MARKER_LEN_W-1:0];
      if (write_taps) shadow_taps <= write_data[FTD_LFSR_W-1:0];
      if (write_seed) shadow_seed <= write_data[FTD_LFSR_W-1:0];
      if (write_derand_cfg) begin
        shadow_derand_en  <= write_data[FTD_DERAND_ENABLE];
        shadow_derand_len <= write_data[FTD_DERAND_LEN_LSB+:FTD_LFSR_LEN_W];
      end
      if (write_dec) begin
        shadow_kappa <= write_data[FTD_DEC_KAPPA_LSB+:FTD_KAPPA_W];
        shadow_acq_len <= write_data[FTD_DEC_ACQ_LSB+:FTD_ACQ_W];
        shadow_stop_mode <= write_data[FTD_DEC_STOP_LSB+:FTD_DEC_STOP_W];
        shadow_iter_max <= write_data[FTD_DEC_ITER_LSB+:FTD_ITER_W];
      end
      if (write_theta) shadow_theta <= write_data[FTD_THETA_W-1:0];
      if (write_crc_cfg) begin
        shadow_crc_en   <= write_data[FTD_CRC_ENABLE];
        shadow_crc_wide <= write_data[FTD_CRC_WIDE];
      end
      if (write_crc_poly) shadow_crc_poly <= write_data;
      if (write_crc_init) shadow_crc_init <= write_data;
      if (write_corr0) shadow_corr[0+:FTD_CSR_DATA_W] <= write_data;
      if (write_corr1) shadow_corr[FTD_CSR_DATA_W+:FTD_CSR_DATA_W] <= write_data;
      if (write_sync) begin
        shadow_conf_count <= write_data[FTD_SYNC_CONF_LSB+:FTD_CONF_W];
        shadow_miss_limit <= write_data[FTD_SYNC_MISS_LSB+:FTD_MISS_W];
      end
      if (write_acq_thresh) shadow_acq_thresh <= write_data[ACQ_THRESH_W-1:0];
      if (write_track_thresh) shadow_track_thresh <= write_data[TRACK_THRESH_W-1:0];
      if (write_gain) begin
        shadow_gain_scale <= write_data[FTD_GAIN_SCALE_LSB+:FTD_GAIN_SCALE_W];
        shadow_gain_fixed <= write_data[FTD_GAIN_FIXED];
        shadow_gain_avg   <= write_data[FTD_GAIN_AVG_LSB+:FTD_GAIN_AVG_W];
      end
      if (write_gain_default) shadow_gain_default <= write_data[FTD_GAIN_W-1:0];
    end
  end

  // Pack the written fields
  genvar field;
  generate
    for (field = 0; field < POLYS; field = field + 1) begin : g_field
      assign poly_written[field*FTD_POLY_W+:FTD_POLY_W] = write_data[field*FTD_POLY_STRIDE+:FTD_POLY_W];
      assign punct_written[field*FTD_OUTS_REG+:FTD_OUTS_REG] = write_data[field*FTD_PUNCT_STRIDE+:FTD_OUTS_REG];
    end

    for (field = 0; field < FTD_MARKER_REGS; field = field + 1) begin : g_marker
      wire hit;

      assign hit = write_en && (write_index == MARKER_INDEX + field);
      assign marker_next[field*MARKER_REG_W+:MARKER_REG_W] =
          hit ? write_data : shadow_marker[field*MARKER_REG_W+:MARKER_REG_W];
    end

    for (field = 0; field < FTD_BUDGET_ENTRIES; field = field + 1) begin : g_budget
      wire hit;

      assign hit = write_en && (write_index == BUDGET_INDEX + field);
      assign budget_next[field*BUDGET_ENTRY_W+:BUDGET_ENTRY_W] = hit ?
          {write_data[FTD_BUDGET_CAP_LSB+:FTD_ITER_W], write_data[FTD_BUDGET_FILL_LSB+:FTD_FILL_W]} :
          shadow_budget[field*BUDGET_ENTRY_W+:BUDGET_ENTRY_W];
    end
  endgenerate

  // Store the polynomials, masks, marker and budget
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_poly_a <= {POLY_SET_W{1'b0}};
      shadow_poly_b <= {POLY_SET_W{1'b0}};
      shadow_punct  <= {FTD_BM_MASKS_W{1'b0}};
      shadow_marker <= {FTD_MARKER_MAX{1'b0}};
      shadow_budget <= {BUDGET_W{1'b0}};
    end else begin
      if (write_poly_a) shadow_poly_a <= poly_written;
      if (write_poly_b) shadow_poly_b <= poly_written;
      if (write_punct) shadow_punct <= punct_written;
      shadow_marker <= marker_next;
      shadow_budget <= budget_next;
    end
  end

  // Read back the shadows
  always @(*) begin
    read_data = {FTD_CSR_DATA_W{1'b0}};
    read_hit  = 1'b1;
    case (read_addr)
      FTD_REG_PROF_N: read_data[FTD_N_W-1:0] = shadow_n;
      FTD_REG_PROF_POLY_A: read_data = spread_poly(shadow_poly_a);
      FTD_REG_PROF_POLY_B: read_data = spread_poly(shadow_poly_b);
      FTD_REG_PROF_PUNCT: read_data = spread_punct(shadow_punct);
      FTD_REG_PROF_PUNCT_CFG: begin
        read_data[FTD_PUNCT_PERIOD_LSB+:FTD_PUNCT_PERIOD_W] = shadow_period;
        read_data[FTD_PUNCT_TAIL_LSB+:FTD_OUTS_TAIL] = shadow_tail;
      end
      FTD_REG_PROF_MARKER_LEN: read_data[FTD_MARKER_LEN_W-1:0] = shadow_marker_len;
      FTD_REG_PROF_MARKER0: read_data = shadow_marker[0*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER1: read_data = shadow_marker[1*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER2: read_data = shadow_marker[2*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER3: read_data = shadow_marker[3*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER4: read_data = shadow_marker[4*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER5: read_data = shadow_marker[5*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_DERAND_TAPS: read_data[FTD_LFSR_W-1:0] = shadow_taps;
      FTD_REG_PROF_DERAND_SEED: read_data[FTD_LFSR_W-1:0] = shadow_seed;
      FTD_REG_PROF_DERAND_CFG: begin
        read_data[FTD_DERAND_ENABLE] = shadow_derand_en;
        read_data[FTD_DERAND_LEN_LSB+:FTD_LFSR_LEN_W] = shadow_derand_len;
      end
      FTD_REG_PROF_DEC: begin
        read_data[FTD_DEC_KAPPA_LSB+:FTD_KAPPA_W] = shadow_kappa;
        read_data[FTD_DEC_ACQ_LSB+:FTD_ACQ_W] = shadow_acq_len;
        read_data[FTD_DEC_STOP_LSB+:FTD_DEC_STOP_W] = shadow_stop_mode;
        read_data[FTD_DEC_ITER_LSB+:FTD_ITER_W] = shadow_iter_max;
      end
      FTD_REG_PROF_THETA: read_data[FTD_THETA_W-1:0] = shadow_theta;
      FTD_REG_PROF_CRC_CFG: begin
        read_data[FTD_CRC_ENABLE] = shadow_crc_en;
        read_data[FTD_CRC_WIDE]   = shadow_crc_wide;
      end
      FTD_REG_PROF_CRC_POLY: read_data = shadow_crc_poly;
      FTD_REG_PROF_CRC_INIT: read_data = shadow_crc_init;
      FTD_REG_PROF_CORR0: read_data = shadow_corr[0+:FTD_CSR_DATA_W];
      FTD_REG_PROF_CORR1: read_data = shadow_corr[FTD_CSR_DATA_W+:FTD_CSR_DATA_W];
      FTD_REG_PROF_SYNC: begin
        read_data[FTD_SYNC_CONF_LSB+:FTD_CONF_W] = shadow_conf_count;
        read_data[FTD_SYNC_MISS_LSB+:FTD_MISS_W] = shadow_miss_limit;
      end
      FTD_REG_PROF_ACQ_THRESH: read_data[ACQ_THRESH_W-1:0] = shadow_acq_thresh;
      FTD_REG_PROF_TRACK_THRESH: read_data[TRACK_THRESH_W-1:0] = shadow_track_thresh;
      FTD_REG_PROF_GAIN: begin
        read_data[FTD_GAIN_SCALE_LSB+:FTD_GAIN_SCALE_W] = shadow_gain_scale;
        read_data[FTD_GAIN_FIXED] = shadow_gain_fixed;
        read_data[FTD_GAIN_AVG_LSB+:FTD_GAIN_AVG_W] = shadow_gain_avg;
      end
      FTD_REG_PROF_GAIN_DEFAULT: read_data[FTD_GAIN_W-1:0] = shadow_gain_default;
      FTD_REG_PROF_BUDGET0:
      read_data = spread_budget(shadow_budget[0*BUDGET_ENTRY_W+:BUDGET_ENTRY_W]);
      FTD_REG_PROF_BUDGET1:
      read_data = spread_budget(shadow_budget[1*BUDGET_ENTRY_W+:BUDGET_ENTRY_W]);
      FTD_REG_PROF_BUDGET2:
      read_data = spread_budget(shadow_budget[2*BUDGET_ENTRY_W+:BUDGET_ENTRY_W]);
      FTD_REG_PROF_BUDGET3:
      read_data = spread_budget(shadow_budget[3*BUDGET_ENTRY_W+:BUDGET_ENTRY_W]);
      default: read_hit = 1'b0;
    endcase
  end

  function [FTD_CSR_DATA_W-1:0] spread_poly;
    input [POLY_SET_W-1:0] polys;
    integer position;
    begin
      spread_poly = {FTD_CSR_DATA_W{1'b0}};
      for (position = 0; position < POLYS; position = position + 1) begin
        spread_poly[position*FTD_POLY_STRIDE+:FTD_POLY_W] = polys[position*FTD_POLY_W+:FTD_POLY_W];
      end
    end
  endfunction

  function [FTD_CSR_DATA_W-1:0] spread_punct;
    input [FTD_BM_MASKS_W-1:0] masks;
    integer position;
    begin
      spread_punct = {FTD_CSR_DATA_W{1'b0}};
      for (position = 0; position < FTD_PERIOD_MAX; position = position + 1) begin
        spread_punct[position*FTD_PUNCT_STRIDE+:FTD_OUTS_REG] = masks[position*FTD_OUTS_REG+:FTD_OUTS_REG];
      end
    end
  endfunction

  function [FTD_CSR_DATA_W-1:0] spread_budget;
    input [BUDGET_ENTRY_W-1:0] budget_entry;
    begin
      spread_budget = {FTD_CSR_DATA_W{1'b0}};
      spread_budget[FTD_BUDGET_FILL_LSB+:FTD_FILL_W] = budget_entry[FTD_FILL_W-1:0];
      spread_budget[FTD_BUDGET_CAP_LSB+:FTD_ITER_W] = budget_entry[FTD_FILL_W+:FTD_ITER_W];
    end
  endfunction

  // Derive labels from the shadow polynomials
  ftd_csr_labels u_labels_a (
      .poly  (shadow_poly_a),
      .labels(labels_a)
  );

  ftd_csr_labels u_labels_b (
      .poly  (shadow_poly_b),
      .labels(labels_b)
  );

  // Check the shadows and compute the lengths
  ftd_csr_apply u_apply (
      .clk(clk),
      .rst_n(rst_n),
      .start(apply_start),
      .quiesced(quiesced),
      .table_loaded(table_loaded),
      .n(shadow_n),
      .feedback_lsb_a(shadow_poly_a[0]),
      .feedback_lsb_b(shadow_poly_b[0]),
      .punct_masks(shadow_punct),
      .punct_period(shadow_period),
      .tail_mask(shadow_tail),
      .marker_len(shadow_marker_len),
      .kappa(shadow_kappa),
      .acq_len(shadow_acq_len),
      .iter_max(shadow_iter_max),
      .corr_high(corr_high),
      .conf_count(shadow_conf_count),
      .miss_limit(shadow_miss_limit),
      .derand_en(shadow_derand_en),
      .derand_len(shadow_derand_len),
      .crc_wide(shadow_crc_wide),
      .crc_poly_high(shadow_crc_poly[FTD_CRC_W-1-:CRC_HIGH_W]),
      .crc_init_high(shadow_crc_init[FTD_CRC_W-1-:CRC_HIGH_W]),
      .gain_avg(shadow_gain_avg),
      .done(apply_done),
      .error(apply_error),
      .reg_len(reg_len),
      .cw_len(cw_len),
      .frame_len(frame_len)
  );

  assign commit = apply_done && (apply_error == FTD_APPLY_OK[FTD_APPLY_ERR_W-1:0]);

  // Split each correction entry into its table nibble and the bits the apply checks
  genvar corr_entry;
  generate
    for (corr_entry = 0; corr_entry < FTD_CORR_ENTRIES; corr_entry = corr_entry + 1) begin : g_corr
      assign corr_table[corr_entry*FTD_CORR_W+:FTD_CORR_W] = shadow_corr[corr_entry*FTD_CORR_FIELD_W+:FTD_CORR_W];
      assign corr_high[corr_entry*CORR_HIGH_W+:CORR_HIGH_W] =
          shadow_corr[corr_entry*FTD_CORR_FIELD_W+FTD_CORR_W+:CORR_HIGH_W];
    end
  endgenerate

  // Copy the shadows to the active profile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_csr_apply <= 1'b0;
      ftd_csr_n <= {FTD_N_W{1'b0}};
      ftd_csr_labels_a <= LABELS_RESET;
      ftd_csr_labels_b <= LABELS_RESET;
      ftd_csr_punct_masks <= {FTD_BM_MASKS_W{1'b0}};
      ftd_csr_punct_period <= {FTD_PUNCT_PERIOD_W{1'b0}};
      ftd_csr_tail_mask <= {FTD_OUTS_TAIL{1'b0}};
      ftd_csr_cw_len <= {FTD_CW_W{1'b0}};
      ftd_csr_reg_len <= {FTD_CW_W{1'b0}};
      ftd_csr_frame_len <= {FTD_CW_W{1'b0}};
      ftd_csr_marker <= {FTD_MARKER_MAX{1'b0}};
      ftd_csr_marker_len <= {FTD_MARKER_LEN_W{1'b0}};
      ftd_csr_derand_en <= 1'b0;
      ftd_csr_derand_taps <= {FTD_LFSR_W{1'b0}};
      ftd_csr_derand_seed <= {FTD_LFSR_W{1'b0}};
      ftd_csr_derand_len <= {FTD_LFSR_LEN_W{1'b0}};
      ftd_csr_kappa <= FTD_PROF_DEC_RESET[FTD_DEC_KAPPA_LSB+:FTD_KAPPA_W];
      ftd_csr_acq_len <= FTD_PROF_DEC_RESET[FTD_DEC_ACQ_LSB+:FTD_ACQ_W];
      ftd_csr_stop_mode <= FTD_PROF_DEC_RESET[FTD_DEC_STOP_LSB+:FTD_DEC_STOP_W];
      ftd_csr_iter_max <= FTD_PROF_DEC_RESET[FTD_DEC_ITER_LSB+:FTD_ITER_W];
      ftd_csr_theta <= {FTD_THETA_W{1'b0}};
      ftd_csr_crc_en <= 1'b0;
      ftd_csr_crc_wide <= 1'b0;
      ftd_csr_crc_poly <= {FTD_CRC_W{1'b0}};
      ftd_csr_crc_init <= {FTD_CRC_W{1'b0}};
      ftd_csr_corr <= reset_corr(FTD_PROF_CORR0_RESET, FTD_PROF_CORR1_RESET);
      ftd_csr_conf_count <= FTD_PROF_SYNC_RESET[FTD_SYNC_CONF_LSB+:FTD_CONF_W];
      ftd_csr_miss_limit <= FTD_PROF_SYNC_RESET[FTD_SYNC_MISS_LSB+:FTD_MISS_W];
      ftd_csr_acq_thresh <= {ACQ_THRESH_W{1'b0}};
      ftd_csr_track_thresh <= {TRACK_THRESH_W{1'b0}};
      ftd_csr_gain_scale <= FTD_PROF_GAIN_RESET[FTD_GAIN_SCALE_LSB+:FTD_GAIN_SCALE_W];
      ftd_csr_gain_fixed <= FTD_PROF_GAIN_RESET[FTD_GAIN_FIXED];
      ftd_csr_gain_default <= FTD_PROF_GAIN_DEFAULT_RESET[FTD_GAIN_W-1:0];
      ftd_csr_gain_avg <= FTD_PROF_GAIN_RESET[FTD_GAIN_AVG_LSB+:FTD_AVG_W];
      ftd_csr_budget <= {BUDGET_W{1'b0}};
    end else begin
      ftd_csr_apply <= commit;
      if (commit) begin
        ftd_csr_n <= shadow_n;
        ftd_csr_labels_a <= labels_a;
        ftd_csr_labels_b <= labels_b;
        ftd_csr_punct_masks <= shadow_punct;
        ftd_csr_punct_period <= shadow_period;
        ftd_csr_tail_mask <= shadow_tail;
        ftd_csr_cw_len <= cw_len;
        ftd_csr_reg_len <= reg_len;
        ftd_csr_frame_len <= frame_len;
        ftd_csr_marker <= shadow_marker;
        ftd_csr_marker_len <= shadow_marker_len;
        ftd_csr_derand_en <= shadow_derand_en;
        ftd_csr_derand_taps <= shadow_taps;
        ftd_csr_derand_seed <= shadow_seed;
        ftd_csr_derand_len <= shadow_derand_len;
        ftd_csr_kappa <= shadow_kappa;
        ftd_csr_acq_len <= shadow_acq_len;
        ftd_csr_stop_mode <= shadow_stop_mode;
        ftd_csr_iter_max <= shadow_iter_max;
        ftd_csr_theta <= shadow_theta;
        ftd_csr_crc_en <= shadow_crc_en;
        ftd_csr_crc_wide <= shadow_crc_wide;
        ftd_csr_crc_poly <= shadow_crc_poly;
        ftd_csr_crc_init <= shadow_crc_init;
        ftd_csr_corr <= corr_table;
        ftd_csr_conf_count <= shadow_conf_count;
        ftd_csr_miss_limit <= shadow_miss_limit;
        ftd_csr_acq_thresh <= shadow_acq_thresh;
        ftd_csr_track_thresh <= shadow_track_thresh;
        ftd_csr_gain_scale <= shadow_gain_scale;
        ftd_csr_gain_fixed <= shadow_gain_fixed;
        ftd_csr_gain_default <= shadow_gain_default;
        ftd_csr_gain_avg <= shadow_gain_avg[FTD_AVG_W-1:0];
        ftd_csr_budget <= shadow_budget;
      end
    end
  end

  function [FTD_CORR_TABLE_W-1:0] reset_corr;
    input [FTD_CSR_DATA_W-1:0] low_word;
    input [FTD_CSR_DATA_W-1:0] high_word;
    integer position;
    reg [CORR_FIELDS_W-1:0] fields;
    begin
      reset_corr = {FTD_CORR_TABLE_W{1'b0}};
      fields = {high_word, low_word};
      for (position = 0; position < FTD_CORR_ENTRIES; position = position + 1) begin
        reset_corr[position*FTD_CORR_W+:FTD_CORR_W] = fields[position*FTD_CORR_FIELD_W+:FTD_CORR_W];
      end
    end
  endfunction

endmodule
