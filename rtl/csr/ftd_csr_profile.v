// Shared profile, slot profiles and apply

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
    apply_slot,
    ctrl_quiesce,
    quiesced_all,
    quiesced,
    table_loaded,
    slot_valid,
    slot_ready,
    apply_done,
    apply_error,
    apply_success,
    slot_enabled,
    slot_disabled,
    region_changed,
    shadow_base,
    shadow_n,
    active_base,
    active_end,
    ftd_csr_apply,
    ftd_csr_apply_slot,
    ftd_csr_apply_shared,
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

  localparam integer SLOTS = FTD_SLOTS;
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
  localparam integer BASE_W = FTD_PROF_SLOT_BASE_W;
  localparam integer WORD_W = BASE_W + 1;
  localparam [REG_INDEX_W-1:0] MARKER_INDEX = FTD_REG_PROF_MARKER0[FTD_CSR_ADDR_W-1:2];
  localparam [REG_INDEX_W-1:0] BUDGET_INDEX = FTD_REG_PROF_BUDGET0[FTD_CSR_ADDR_W-1:2];

  input wire clk;
  input wire rst_n;
  input wire write_en;
  input wire [FTD_CSR_ADDR_W-1:0] write_addr;
  input wire [FTD_CSR_DATA_W-1:0] write_data;
  input wire [FTD_CSR_ADDR_W-1:0] read_addr;
  output reg [FTD_CSR_DATA_W-1:0] read_data;
  output reg read_hit;
  input wire apply_start;
  input wire apply_slot;
  input wire ctrl_quiesce;
  input wire quiesced_all;
  input wire [SLOTS-1:0] quiesced;
  input wire [SLOTS-1:0] table_loaded;
  input wire [SLOTS-1:0] slot_valid;
  input wire [SLOTS-1:0] slot_ready;
  output wire apply_done;
  output wire [FTD_APPLY_ERR_W-1:0] apply_error;
  output wire [SLOTS-1:0] apply_success;
  output wire [SLOTS-1:0] slot_enabled;
  output wire [SLOTS-1:0] slot_disabled;
  output wire [SLOTS-1:0] region_changed;
  output wire [SLOTS*BASE_W-1:0] shadow_base;
  output wire [SLOTS*FTD_N_W-1:0] shadow_n;
  output wire [SLOTS*BASE_W-1:0] active_base;
  output wire [SLOTS*WORD_W-1:0] active_end;
  output reg ftd_csr_apply;
  output reg ftd_csr_apply_slot;
  output reg ftd_csr_apply_shared;
  output wire [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  output wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_a;
  output wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_b;
  output wire [SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  output wire [SLOTS*FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  output wire [SLOTS*FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  output wire [SLOTS*FTD_CW_W-1:0] ftd_csr_cw_len;
  output wire [SLOTS*FTD_CW_W-1:0] ftd_csr_reg_len;
  output wire [SLOTS*FTD_CW_W-1:0] ftd_csr_frame_len;
  output reg [FTD_MARKER_MAX-1:0] ftd_csr_marker;
  output reg [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  output wire [SLOTS-1:0] ftd_csr_derand_en;
  output wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  output wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  output wire [SLOTS*FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  output wire [SLOTS*FTD_KAPPA_W-1:0] ftd_csr_kappa;
  output wire [SLOTS*FTD_ACQ_W-1:0] ftd_csr_acq_len;
  output wire [SLOTS*FTD_DEC_STOP_W-1:0] ftd_csr_stop_mode;
  output wire [SLOTS*FTD_ITER_W-1:0] ftd_csr_iter_max;
  output wire [SLOTS*FTD_THETA_W-1:0] ftd_csr_theta;
  output wire [SLOTS-1:0] ftd_csr_crc_en;
  output wire [SLOTS-1:0] ftd_csr_crc_wide;
  output wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_poly;
  output wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_init;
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

  // Shared shadow registers, implemented bits only
  reg [FTD_MARKER_LEN_W-1:0] shadow_marker_len;
  reg [FTD_MARKER_MAX-1:0] shadow_marker;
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

  // Apply state
  reg slot_held;
  reg shared_held;
  reg disabling_held;
  wire slot_named;
  wire take_shared;
  wire quiesced_named;
  wire table_shared;
  wire commit;
  wire commit_shared;
  wire [FTD_MARKER_LEN_W-1:0] marker_len_next;

  // Shadows of the named slot
  wire [SLOTS*FTD_CSR_DATA_W-1:0] code_read_data;
  wire [SLOTS-1:0] code_read_hit;
  wire [SLOTS*POLY_SET_W-1:0] code_poly_a;
  wire [SLOTS*POLY_SET_W-1:0] code_poly_b;
  wire [SLOTS*FTD_BM_MASKS_W-1:0] code_punct;
  wire [SLOTS*FTD_PUNCT_PERIOD_W-1:0] code_period;
  wire [SLOTS*FTD_OUTS_TAIL-1:0] code_tail;
  wire [SLOTS-1:0] code_derand_en;
  wire [SLOTS*FTD_LFSR_LEN_W-1:0] code_derand_len;
  wire [SLOTS*FTD_KAPPA_W-1:0] code_kappa;
  wire [SLOTS*FTD_ACQ_W-1:0] code_acq_len;
  wire [SLOTS*FTD_ITER_W-1:0] code_iter_max;
  wire [SLOTS-1:0] code_crc_wide;
  wire [SLOTS*FTD_CRC_W-1:0] code_crc_poly;
  wire [SLOTS*FTD_CRC_W-1:0] code_crc_init;
  wire [SLOTS-1:0] code_enable;
  wire [POLY_SET_W-1:0] named_poly_a;
  wire [POLY_SET_W-1:0] named_poly_b;
  wire [CRC_HIGH_W-1:0] named_crc_poly_high;
  wire [CRC_HIGH_W-1:0] named_crc_init_high;

  // Derived values
  wire [FTD_LABELS_W-1:0] labels_a;
  wire [FTD_LABELS_W-1:0] labels_b;
  wire [FTD_CW_W-1:0] reg_len;
  wire [FTD_CW_W-1:0] cw_len;
  wire [FTD_CORR_TABLE_W-1:0] corr_table;
  wire [FTD_CORR_ENTRIES*CORR_HIGH_W-1:0] corr_high;

  // Decode the write
  wire [REG_INDEX_W-1:0] write_index;
  wire [FTD_MARKER_MAX-1:0] marker_next;
  wire [BUDGET_W-1:0] budget_next;
  wire write_marker_len;
  wire write_corr0;
  wire write_corr1;
  wire write_sync;
  wire write_acq_thresh;
  wire write_track_thresh;
  wire write_gain;
  wire write_gain_default;

  assign write_index = write_addr[FTD_CSR_ADDR_W-1:2];
  assign write_marker_len = write_en && (write_addr == FTD_REG_PROF_MARKER_LEN);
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
      shadow_marker_len <= {FTD_MARKER_LEN_W{1'b0}};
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
      if (write_marker_len) shadow_marker_len <= write_data[FTD_MARKER_LEN_W-1:0];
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

  // Pack the written marker and budget words
  genvar field;
  generate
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

  // Store the marker and budget
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_marker <= {FTD_MARKER_MAX{1'b0}};
      shadow_budget <= {BUDGET_W{1'b0}};
    end else begin
      shadow_marker <= marker_next;
      shadow_budget <= budget_next;
    end
  end

  // Read back the shared shadows, then the slot registers
  always @(*) begin
    read_data = {FTD_CSR_DATA_W{1'b0}};
    read_hit  = 1'b1;
    case (read_addr)
      FTD_REG_PROF_MARKER_LEN: read_data[FTD_MARKER_LEN_W-1:0] = shadow_marker_len;
      FTD_REG_PROF_MARKER0: read_data = shadow_marker[0*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER1: read_data = shadow_marker[1*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER2: read_data = shadow_marker[2*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER3: read_data = shadow_marker[3*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER4: read_data = shadow_marker[4*MARKER_REG_W+:MARKER_REG_W];
      FTD_REG_PROF_MARKER5: read_data = shadow_marker[5*MARKER_REG_W+:MARKER_REG_W];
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
      default: begin
        read_hit = |code_read_hit;
        read_data = code_read_hit[1] ? code_read_data[FTD_CSR_DATA_W+:FTD_CSR_DATA_W] :
            code_read_data[0+:FTD_CSR_DATA_W];
      end
    endcase
  end

  function [FTD_CSR_DATA_W-1:0] spread_budget;
    input [BUDGET_ENTRY_W-1:0] budget_entry;
    begin
      spread_budget = {FTD_CSR_DATA_W{1'b0}};
      spread_budget[FTD_BUDGET_FILL_LSB+:FTD_FILL_W] = budget_entry[FTD_FILL_W-1:0];
      spread_budget[FTD_BUDGET_CAP_LSB+:FTD_ITER_W] = budget_entry[FTD_FILL_W+:FTD_ITER_W];
    end
  endfunction

  // Judge a global quiesce by the whole block and a slot quiesce by the slot
  // Only a global quiesce takes the link registers, so an apply of one
  // slot never touches what the other slot's frames still use.
  assign take_shared = ctrl_quiesce;
  assign quiesced_named = ctrl_quiesce ? quiesced_all : quiesced[apply_slot];

  // Hold the slot and kind of the running apply
  // The checks read the shadows of the held slot from the cycle after the
  // start, so no path runs from the write decode into their arithmetic.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held <= 1'b0;
      shared_held <= 1'b0;
      disabling_held <= 1'b0;
    end else if (apply_start) begin
      slot_held <= apply_slot;
      shared_held <= take_shared;
      disabling_held <= !code_enable[apply_slot];
    end
  end

  assign slot_named = slot_held;

  // Take the table of the other slot when the region is exactly its own
  assign table_shared = slot_ready[!slot_named] &&
      (shadow_base[slot_named*BASE_W+:BASE_W] == active_base[(!slot_named)*BASE_W+:BASE_W]) &&
      (shadow_n[slot_named*FTD_N_W+:FTD_N_W] == ftd_csr_n[(!slot_named)*FTD_N_W+:FTD_N_W]);

  // Select the shadows of the named slot
  assign named_poly_a = code_poly_a[slot_named*POLY_SET_W+:POLY_SET_W];
  assign named_poly_b = code_poly_b[slot_named*POLY_SET_W+:POLY_SET_W];
  assign named_crc_poly_high = code_crc_poly[slot_named*FTD_CRC_W+FTD_CRC_NARROW_W+:CRC_HIGH_W];
  assign named_crc_init_high = code_crc_init[slot_named*FTD_CRC_W+FTD_CRC_NARROW_W+:CRC_HIGH_W];

  // Derive labels from the named slot's polynomials
  ftd_csr_labels u_labels_a (
      .poly  (named_poly_a),
      .labels(labels_a)
  );

  ftd_csr_labels u_labels_b (
      .poly  (named_poly_b),
      .labels(labels_b)
  );

  // Check the shadows and compute the lengths
  ftd_csr_apply u_apply (
      .clk(clk),
      .rst_n(rst_n),
      .start(apply_start),
      .shared(take_shared),
      .disabling(!code_enable[apply_slot]),
      .quiesced(quiesced_named),
      .table_loaded(table_loaded[slot_named] || table_shared),
      .n(shadow_n[slot_named*FTD_N_W+:FTD_N_W]),
      .feedback_lsb_a(named_poly_a[0]),
      .feedback_lsb_b(named_poly_b[0]),
      .punct_masks(code_punct[slot_named*FTD_BM_MASKS_W+:FTD_BM_MASKS_W]),
      .punct_period(code_period[slot_named*FTD_PUNCT_PERIOD_W+:FTD_PUNCT_PERIOD_W]),
      .tail_mask(code_tail[slot_named*FTD_OUTS_TAIL+:FTD_OUTS_TAIL]),
      .marker_len(shadow_marker_len),
      .kappa(code_kappa[slot_named*FTD_KAPPA_W+:FTD_KAPPA_W]),
      .acq_len(code_acq_len[slot_named*FTD_ACQ_W+:FTD_ACQ_W]),
      .iter_max(code_iter_max[slot_named*FTD_ITER_W+:FTD_ITER_W]),
      .corr_high(corr_high),
      .conf_count(shadow_conf_count),
      .miss_limit(shadow_miss_limit),
      .derand_en(code_derand_en[slot_named]),
      .derand_len(code_derand_len[slot_named*FTD_LFSR_LEN_W+:FTD_LFSR_LEN_W]),
      .crc_wide(code_crc_wide[slot_named]),
      .crc_poly_high(named_crc_poly_high),
      .crc_init_high(named_crc_init_high),
      .gain_avg(shadow_gain_avg),
      .base(shadow_base[slot_named*BASE_W+:BASE_W]),
      .other_valid(slot_valid[!slot_named]),
      .other_base(active_base[(!slot_named)*BASE_W+:BASE_W]),
      .other_end(active_end[(!slot_named)*WORD_W+:WORD_W]),
      .other_n(ftd_csr_n[(!slot_named)*FTD_N_W+:FTD_N_W]),
      .done(apply_done),
      .error(apply_error),
      .reg_len(reg_len),
      .cw_len(cw_len)
  );

  // Split the results by slot
  assign commit = apply_done && (apply_error == FTD_APPLY_OK[FTD_APPLY_ERR_W-1:0]) && !disabling_held;
  assign commit_shared = commit && shared_held;
  assign marker_len_next = commit_shared ? shadow_marker_len : ftd_csr_marker_len;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire held_here;

      assign held_here = slot_held == slot;
      assign apply_success[slot] = apply_done && held_here &&
          (apply_error == FTD_APPLY_OK[FTD_APPLY_ERR_W-1:0]);
      assign slot_enabled[slot] = commit && held_here;
      assign slot_disabled[slot] = apply_success[slot] && disabling_held;

      ftd_csr_code #(
          .SLOT(slot)
      ) u_code (
          .clk(clk),
          .rst_n(rst_n),
          .write_en(write_en),
          .write_addr(write_addr),
          .write_data(write_data),
          .read_addr(read_addr),
          .read_data(code_read_data[slot*FTD_CSR_DATA_W+:FTD_CSR_DATA_W]),
          .read_hit(code_read_hit[slot]),
          .region_changed(region_changed[slot]),
          .shadow_n(shadow_n[slot*FTD_N_W+:FTD_N_W]),
          .shadow_poly_a(code_poly_a[slot*POLY_SET_W+:POLY_SET_W]),
          .shadow_poly_b(code_poly_b[slot*POLY_SET_W+:POLY_SET_W]),
          .shadow_punct(code_punct[slot*FTD_BM_MASKS_W+:FTD_BM_MASKS_W]),
          .shadow_period(code_period[slot*FTD_PUNCT_PERIOD_W+:FTD_PUNCT_PERIOD_W]),
          .shadow_tail(code_tail[slot*FTD_OUTS_TAIL+:FTD_OUTS_TAIL]),
          .shadow_derand_en(code_derand_en[slot]),
          .shadow_derand_len(code_derand_len[slot*FTD_LFSR_LEN_W+:FTD_LFSR_LEN_W]),
          .shadow_kappa(code_kappa[slot*FTD_KAPPA_W+:FTD_KAPPA_W]),
          .shadow_acq_len(code_acq_len[slot*FTD_ACQ_W+:FTD_ACQ_W]),
          .shadow_iter_max(code_iter_max[slot*FTD_ITER_W+:FTD_ITER_W]),
          .shadow_crc_wide(code_crc_wide[slot]),
          .shadow_crc_poly(code_crc_poly[slot*FTD_CRC_W+:FTD_CRC_W]),
          .shadow_crc_init(code_crc_init[slot*FTD_CRC_W+:FTD_CRC_W]),
          .shadow_base(shadow_base[slot*BASE_W+:BASE_W]),
          .shadow_enable(code_enable[slot]),
          .commit(slot_enabled[slot]),
          .relength(commit_shared && !held_here),
          .labels_a(labels_a),
          .labels_b(labels_b),
          .reg_len(reg_len),
          .cw_len(cw_len),
          .marker_len(marker_len_next),
          .active_base(active_base[slot*BASE_W+:BASE_W]),
          .active_end(active_end[slot*WORD_W+:WORD_W]),
          .ftd_csr_n(ftd_csr_n[slot*FTD_N_W+:FTD_N_W]),
          .ftd_csr_labels_a(ftd_csr_labels_a[slot*FTD_LABELS_W+:FTD_LABELS_W]),
          .ftd_csr_labels_b(ftd_csr_labels_b[slot*FTD_LABELS_W+:FTD_LABELS_W]),
          .ftd_csr_punct_masks(ftd_csr_punct_masks[slot*FTD_BM_MASKS_W+:FTD_BM_MASKS_W]),
          .ftd_csr_punct_period(ftd_csr_punct_period[slot*FTD_PUNCT_PERIOD_W+:FTD_PUNCT_PERIOD_W]),
          .ftd_csr_tail_mask(ftd_csr_tail_mask[slot*FTD_OUTS_TAIL+:FTD_OUTS_TAIL]),
          .ftd_csr_cw_len(ftd_csr_cw_len[slot*FTD_CW_W+:FTD_CW_W]),
          .ftd_csr_reg_len(ftd_csr_reg_len[slot*FTD_CW_W+:FTD_CW_W]),
          .ftd_csr_frame_len(ftd_csr_frame_len[slot*FTD_CW_W+:FTD_CW_W]),
          .ftd_csr_derand_en(ftd_csr_derand_en[slot]),
          .ftd_csr_derand_taps(ftd_csr_derand_taps[slot*FTD_LFSR_W+:FTD_LFSR_W]),
          .ftd_csr_derand_seed(ftd_csr_derand_seed[slot*FTD_LFSR_W+:FTD_LFSR_W]),
          .ftd_csr_derand_len(ftd_csr_derand_len[slot*FTD_LFSR_LEN_W+:FTD_LFSR_LEN_W]),
          .ftd_csr_kappa(ftd_csr_kappa[slot*FTD_KAPPA_W+:FTD_KAPPA_W]),
          .ftd_csr_acq_len(ftd_csr_acq_len[slot*FTD_ACQ_W+:FTD_ACQ_W]),
          .ftd_csr_stop_mode(ftd_csr_stop_mode[slot*FTD_DEC_STOP_W+:FTD_DEC_STOP_W]),
          .ftd_csr_iter_max(ftd_csr_iter_max[slot*FTD_ITER_W+:FTD_ITER_W]),
          .ftd_csr_theta(ftd_csr_theta[slot*FTD_THETA_W+:FTD_THETA_W]),
          .ftd_csr_crc_en(ftd_csr_crc_en[slot]),
          .ftd_csr_crc_wide(ftd_csr_crc_wide[slot]),
          .ftd_csr_crc_poly(ftd_csr_crc_poly[slot*FTD_CRC_W+:FTD_CRC_W]),
          .ftd_csr_crc_init(ftd_csr_crc_init[slot*FTD_CRC_W+:FTD_CRC_W])
      );
    end
  endgenerate

  // Split each correction entry into its table nibble and the bits the apply checks
  genvar corr_entry;
  generate
    for (corr_entry = 0; corr_entry < FTD_CORR_ENTRIES; corr_entry = corr_entry + 1) begin : g_corr
      assign corr_table[corr_entry*FTD_CORR_W+:FTD_CORR_W] = shadow_corr[corr_entry*FTD_CORR_FIELD_W+:FTD_CORR_W];
      assign corr_high[corr_entry*CORR_HIGH_W+:CORR_HIGH_W] =
          shadow_corr[corr_entry*FTD_CORR_FIELD_W+FTD_CORR_W+:CORR_HIGH_W];
    end
  endgenerate

  // Copy the shared shadows to the active profile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_csr_apply <= 1'b0;
      ftd_csr_apply_slot <= 1'b0;
      ftd_csr_apply_shared <= 1'b0;
      ftd_csr_marker <= {FTD_MARKER_MAX{1'b0}};
      ftd_csr_marker_len <= {FTD_MARKER_LEN_W{1'b0}};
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
      ftd_csr_apply_shared <= commit_shared;
      if (commit) ftd_csr_apply_slot <= slot_held;
      if (commit_shared) begin
        ftd_csr_marker <= shadow_marker;
        ftd_csr_marker_len <= shadow_marker_len;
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
