// Code profile of one slot

module ftd_csr_code #(
    parameter SLOT = 0
) (
    clk,
    rst_n,
    write_en,
    write_addr,
    write_data,
    read_addr,
    read_data,
    read_hit,
    region_changed,
    shadow_n,
    shadow_poly_a,
    shadow_poly_b,
    shadow_punct,
    shadow_period,
    shadow_tail,
    shadow_derand_en,
    shadow_derand_len,
    shadow_kappa,
    shadow_acq_len,
    shadow_iter_max,
    shadow_crc_wide,
    shadow_crc_poly,
    shadow_crc_init,
    shadow_base,
    shadow_enable,
    commit,
    relength,
    labels_a,
    labels_b,
    reg_len,
    cw_len,
    marker_len,
    active_base,
    active_end,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_tail_mask,
    ftd_csr_cw_len,
    ftd_csr_reg_len,
    ftd_csr_frame_len,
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
    ftd_csr_crc_init
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_front_defs.vh"
  `include "ftd_regs.vh"

  localparam integer POLYS = 4;
  localparam integer POLY_SET_W = POLYS * FTD_POLY_W;
  localparam integer BASE_W = FTD_PROF_SLOT_BASE_W;
  localparam integer WORD_W = BASE_W + 1;

  localparam [FTD_CSR_ADDR_W-1:0] OFFSET = (SLOT != 0) ? FTD_SLOT_STRIDE : {FTD_CSR_ADDR_W{1'b0}};
  localparam [FTD_CSR_DATA_W-1:0] SLOT_RESET = (SLOT != 0) ? FTD_PROF_SLOT1_RESET : FTD_PROF_SLOT0_RESET;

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
  output wire region_changed;
  output reg [FTD_N_W-1:0] shadow_n;
  output reg [POLY_SET_W-1:0] shadow_poly_a;
  output reg [POLY_SET_W-1:0] shadow_poly_b;
  output reg [FTD_BM_MASKS_W-1:0] shadow_punct;
  output reg [FTD_PUNCT_PERIOD_W-1:0] shadow_period;
  output reg [FTD_OUTS_TAIL-1:0] shadow_tail;
  output reg shadow_derand_en;
  output reg [FTD_LFSR_LEN_W-1:0] shadow_derand_len;
  output reg [FTD_KAPPA_W-1:0] shadow_kappa;
  output reg [FTD_ACQ_W-1:0] shadow_acq_len;
  output reg [FTD_ITER_W-1:0] shadow_iter_max;
  output reg shadow_crc_wide;
  output reg [FTD_CRC_W-1:0] shadow_crc_poly;
  output reg [FTD_CRC_W-1:0] shadow_crc_init;
  output reg [BASE_W-1:0] shadow_base;
  output reg shadow_enable;
  input wire commit;
  input wire relength;
  input wire [FTD_LABELS_W-1:0] labels_a;
  input wire [FTD_LABELS_W-1:0] labels_b;
  input wire [FTD_CW_W-1:0] reg_len;
  input wire [FTD_CW_W-1:0] cw_len;
  input wire [FTD_MARKER_LEN_W-1:0] marker_len;
  output reg [BASE_W-1:0] active_base;
  output reg [WORD_W-1:0] active_end;
  output reg [FTD_N_W-1:0] ftd_csr_n;
  output reg [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  output reg [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  output reg [FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  output reg [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  output reg [FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  output reg [FTD_CW_W-1:0] ftd_csr_cw_len;
  output reg [FTD_CW_W-1:0] ftd_csr_reg_len;
  output reg [FTD_CW_W-1:0] ftd_csr_frame_len;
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

  reg [FTD_LFSR_W-1:0] shadow_taps;
  reg [FTD_LFSR_W-1:0] shadow_seed;
  reg [FTD_DEC_STOP_W-1:0] shadow_stop_mode;
  reg [FTD_THETA_W-1:0] shadow_theta;
  reg shadow_crc_en;
  wire [POLY_SET_W-1:0] poly_written;
  wire [FTD_BM_MASKS_W-1:0] punct_written;
  wire [WORD_W-1:0] shadow_words;

  // Decode the write
  wire write_n;
  wire write_poly_a;
  wire write_poly_b;
  wire write_punct;
  wire write_punct_cfg;
  wire write_taps;
  wire write_seed;
  wire write_derand_cfg;
  wire write_dec;
  wire write_theta;
  wire write_crc_cfg;
  wire write_crc_poly;
  wire write_crc_init;
  wire write_slot;

  assign write_n = write_en && (write_addr == FTD_REG_PROF_N + OFFSET);
  assign write_poly_a = write_en && (write_addr == FTD_REG_PROF_POLY_A + OFFSET);
  assign write_poly_b = write_en && (write_addr == FTD_REG_PROF_POLY_B + OFFSET);
  assign write_punct = write_en && (write_addr == FTD_REG_PROF_PUNCT + OFFSET);
  assign write_punct_cfg = write_en && (write_addr == FTD_REG_PROF_PUNCT_CFG + OFFSET);
  assign write_taps = write_en && (write_addr == FTD_REG_PROF_DERAND_TAPS + OFFSET);
  assign write_seed = write_en && (write_addr == FTD_REG_PROF_DERAND_SEED + OFFSET);
  assign write_derand_cfg = write_en && (write_addr == FTD_REG_PROF_DERAND_CFG + OFFSET);
  assign write_dec = write_en && (write_addr == FTD_REG_PROF_DEC + OFFSET);
  assign write_theta = write_en && (write_addr == FTD_REG_PROF_THETA + OFFSET);
  assign write_crc_cfg = write_en && (write_addr == FTD_REG_PROF_CRC_CFG + OFFSET);
  assign write_crc_poly = write_en && (write_addr == FTD_REG_PROF_CRC_POLY + OFFSET);
  assign write_crc_init = write_en && (write_addr == FTD_REG_PROF_CRC_INIT + OFFSET);
  assign write_slot = write_en && (write_addr == FTD_REG_PROF_SLOT + OFFSET);

  // Flag a move of the shadow region
  assign region_changed = (write_n && (write_data[FTD_N_W-1:0] != shadow_n)) ||
      (write_slot && (write_data[FTD_PROF_SLOT_BASE_LSB+:BASE_W] != shadow_base));

  // Pack the written fields
  genvar field;
  generate
    for (field = 0; field < POLYS; field = field + 1) begin : g_field
      assign poly_written[field*FTD_POLY_W+:FTD_POLY_W] = write_data[field*FTD_POLY_STRIDE+:FTD_POLY_W];
      assign punct_written[field*FTD_OUTS_REG+:FTD_OUTS_REG] = write_data[field*FTD_PUNCT_STRIDE+:FTD_OUTS_REG];
    end
  endgenerate

  // Store the shadows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_n <= {FTD_N_W{1'b0}};
      shadow_poly_a <= {POLY_SET_W{1'b0}};
      shadow_poly_b <= {POLY_SET_W{1'b0}};
      shadow_punct <= {FTD_BM_MASKS_W{1'b0}};
      shadow_period <= {FTD_PUNCT_PERIOD_W{1'b0}};
      shadow_tail <= {FTD_OUTS_TAIL{1'b0}};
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
      shadow_base <= SLOT_RESET[FTD_PROF_SLOT_BASE_LSB+:BASE_W];
      shadow_enable <= SLOT_RESET[FTD_PROF_SLOT_ENABLE];
    end else begin
      if (write_n) shadow_n <= write_data[FTD_N_W-1:0];
      if (write_poly_a) shadow_poly_a <= poly_written;
      if (write_poly_b) shadow_poly_b <= poly_written;
      if (write_punct) shadow_punct <= punct_written;
      if (write_punct_cfg) begin
        shadow_period <= write_data[FTD_PUNCT_PERIOD_LSB+:FTD_PUNCT_PERIOD_W];
        shadow_tail   <= write_data[FTD_PUNCT_TAIL_LSB+:FTD_OUTS_TAIL];
      end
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
      if (write_slot) begin
        shadow_base   <= write_data[FTD_PROF_SLOT_BASE_LSB+:BASE_W];
        shadow_enable <= write_data[FTD_PROF_SLOT_ENABLE];
      end
    end
  end

  // Read back the shadows
  always @(*) begin
    read_data = {FTD_CSR_DATA_W{1'b0}};
    read_hit  = 1'b1;
    case (read_addr)
      FTD_REG_PROF_N + OFFSET: read_data[FTD_N_W-1:0] = shadow_n;
      FTD_REG_PROF_POLY_A + OFFSET: read_data = spread_poly(shadow_poly_a);
      FTD_REG_PROF_POLY_B + OFFSET: read_data = spread_poly(shadow_poly_b);
      FTD_REG_PROF_PUNCT + OFFSET: read_data = spread_punct(shadow_punct);
      FTD_REG_PROF_PUNCT_CFG + OFFSET: begin
        read_data[FTD_PUNCT_PERIOD_LSB+:FTD_PUNCT_PERIOD_W] = shadow_period;
        read_data[FTD_PUNCT_TAIL_LSB+:FTD_OUTS_TAIL] = shadow_tail;
      end
      FTD_REG_PROF_DERAND_TAPS + OFFSET: read_data[FTD_LFSR_W-1:0] = shadow_taps;
      FTD_REG_PROF_DERAND_SEED + OFFSET: read_data[FTD_LFSR_W-1:0] = shadow_seed;
      FTD_REG_PROF_DERAND_CFG + OFFSET: begin
        read_data[FTD_DERAND_ENABLE] = shadow_derand_en;
        read_data[FTD_DERAND_LEN_LSB+:FTD_LFSR_LEN_W] = shadow_derand_len;
      end
      FTD_REG_PROF_DEC + OFFSET: begin
        read_data[FTD_DEC_KAPPA_LSB+:FTD_KAPPA_W] = shadow_kappa;
        read_data[FTD_DEC_ACQ_LSB+:FTD_ACQ_W] = shadow_acq_len;
        read_data[FTD_DEC_STOP_LSB+:FTD_DEC_STOP_W] = shadow_stop_mode;
        read_data[FTD_DEC_ITER_LSB+:FTD_ITER_W] = shadow_iter_max;
      end
      FTD_REG_PROF_THETA + OFFSET: read_data[FTD_THETA_W-1:0] = shadow_theta;
      FTD_REG_PROF_CRC_CFG + OFFSET: begin
        read_data[FTD_CRC_ENABLE] = shadow_crc_en;
        read_data[FTD_CRC_WIDE]   = shadow_crc_wide;
      end
      FTD_REG_PROF_CRC_POLY + OFFSET: read_data = shadow_crc_poly;
      FTD_REG_PROF_CRC_INIT + OFFSET: read_data = shadow_crc_init;
      FTD_REG_PROF_SLOT + OFFSET: begin
        read_data[FTD_PROF_SLOT_BASE_LSB+:BASE_W] = shadow_base;
        read_data[FTD_PROF_SLOT_ENABLE] = shadow_enable;
      end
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

  // Words of the shadow region
  assign shadow_words = {1'b0, shadow_n[FTD_N_W-1:FTD_PI_SLOT_W]} +
      {{(WORD_W - 1) {1'b0}}, |shadow_n[FTD_PI_SLOT_W-1:0]};

  // Copy the shadows to the active profile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_base <= {BASE_W{1'b0}};
      active_end <= {WORD_W{1'b0}};
      ftd_csr_n <= {FTD_N_W{1'b0}};
      ftd_csr_labels_a <= LABELS_RESET;
      ftd_csr_labels_b <= LABELS_RESET;
      ftd_csr_punct_masks <= {FTD_BM_MASKS_W{1'b0}};
      ftd_csr_punct_period <= {FTD_PUNCT_PERIOD_W{1'b0}};
      ftd_csr_tail_mask <= {FTD_OUTS_TAIL{1'b0}};
      ftd_csr_cw_len <= {FTD_CW_W{1'b0}};
      ftd_csr_reg_len <= {FTD_CW_W{1'b0}};
      ftd_csr_frame_len <= {FTD_CW_W{1'b0}};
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
    end else begin
      if (commit) begin
        active_base <= shadow_base;
        active_end <= {1'b0, shadow_base} + shadow_words;
        ftd_csr_n <= shadow_n;
        ftd_csr_labels_a <= labels_a;
        ftd_csr_labels_b <= labels_b;
        ftd_csr_punct_masks <= shadow_punct;
        ftd_csr_punct_period <= shadow_period;
        ftd_csr_tail_mask <= shadow_tail;
        ftd_csr_cw_len <= cw_len;
        ftd_csr_reg_len <= reg_len;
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
      end

      // Follow a new marker length taken by the other slot's apply
      if (commit) begin
        ftd_csr_frame_len <= cw_len + {{(FTD_CW_W - FTD_MARKER_LEN_W) {1'b0}}, marker_len};
      end else if (relength) begin
        ftd_csr_frame_len <= ftd_csr_cw_len + {{(FTD_CW_W - FTD_MARKER_LEN_W) {1'b0}}, marker_len};
      end
    end
  end

endmodule
