// CRC, re-encoder and decision packer

module ftd_llr_check (
    clk,
    rst_n,
    ftd_seq_half_start,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_crc_en,
    ftd_csr_crc_wide,
    ftd_csr_crc_poly,
    ftd_csr_crc_init,
    ftd_llr_ro_out_valid,
    ftd_llr_ro_out_data,
    ftd_llr_dw_valid,
    ftd_llr_dw_addr,
    ftd_llr_dw_data,
    ftd_llr_check_done,
    ftd_llr_crc_pass,
    ftd_llr_errors
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_seq_half_start;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [FTD_PUNCT_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire ftd_csr_crc_en;
  input wire ftd_csr_crc_wide;
  input wire [FTD_CRC_W-1:0] ftd_csr_crc_poly;
  input wire [FTD_CRC_W-1:0] ftd_csr_crc_init;
  input wire ftd_llr_ro_out_valid;
  input wire [FTD_LLR_RO_W-1:0] ftd_llr_ro_out_data;
  output reg ftd_llr_dw_valid;
  output reg [FTD_LLR_DEC_RAM_ADDR_W-1:0] ftd_llr_dw_addr;
  output reg [FTD_DEC_WORD_W-1:0] ftd_llr_dw_data;
  output reg ftd_llr_check_done;
  output reg ftd_llr_crc_pass;
  output reg [FTD_LLR_ERR_W-1:0] ftd_llr_errors;

  localparam [FTD_DEC_BIT_W-1:0] WORD_END = {FTD_DEC_BIT_W{1'b1}};

  integer position;
  reg [FTD_DEC_BIT_W-1:0] position_bits;

  wire decision;
  wire [FTD_LLR_HARD_W-1:0] hard;
  reg [FTD_N_W-1:0] index;
  wire last;
  wire [FTD_DEC_BIT_W-1:0] bit_position;

  reg [FTD_CRC_W-1:0] crc;
  wire crc_feedback;
  wire [FTD_CRC_W-1:0] crc_shifted;

  reg [FTD_STATES_W-1:0] state;
  reg [FTD_PUNCT_PERIOD_W-1:0] phase;
  wire [FTD_LABEL_W-1:0] label_zero;
  wire [FTD_LABEL_W-1:0] label_one;
  wire branch;
  wire [FTD_LABEL_W-1:0] label;
  wire [FTD_OUTS_REG-1:0] mask;
  wire [FTD_LLR_HARD_W-1:0] mismatch;

  reg [FTD_DEC_WORD_W-1:0] word;
  reg [FTD_DEC_WORD_W-1:0] word_next;

  reg count_valid_s1;
  reg count_last_s1;
  reg [FTD_LLR_ERR_STEP_W-1:0] count_s1;

  assign {decision, hard} = ftd_llr_ro_out_data;
  assign last = index == ftd_csr_n - 1'b1;
  assign bit_position = index[FTD_DEC_BIT_W-1:0];

  // Count decisions in natural order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= {FTD_N_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      index <= {FTD_N_W{1'b0}};
    end else if (ftd_llr_ro_out_valid) begin
      index <= index + 1'b1;
    end
  end

  // Shift the CRC most significant bit first
  assign crc_feedback = (ftd_csr_crc_wide ? crc[FTD_CRC_W-1] : crc[FTD_CRC16_W-1]) ^ decision;
  assign crc_shifted  = {crc[FTD_CRC_W-2:0], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc <= {FTD_CRC_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      crc <= ftd_csr_crc_init;
    end else if (ftd_llr_ro_out_valid) begin
      crc <= crc_feedback ? crc_shifted ^ ftd_csr_crc_poly : crc_shifted;
    end
  end

  // Re-encode through constituent 1
  assign label_zero = ftd_csr_labels_a[FTD_LABEL_W*(2*state)+:FTD_LABEL_W];
  assign label_one = ftd_csr_labels_a[FTD_LABEL_W*(2*state+1)+:FTD_LABEL_W];
  assign branch = label_zero[FTD_LABEL_U] != decision;
  assign label = branch ? label_one : label_zero;

  // Follow the encoder state and the puncture phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {FTD_STATES_W{1'b0}};
      phase <= {FTD_PUNCT_PERIOD_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      state <= {FTD_STATES_W{1'b0}};
      phase <= {FTD_PUNCT_PERIOD_W{1'b0}};
    end else if (ftd_llr_ro_out_valid) begin
      state <= {state[FTD_STATES_W-2:0], branch};
      phase <= (phase == ftd_csr_punct_period) ? {FTD_PUNCT_PERIOD_W{1'b0}} : phase + 1'b1;
    end
  end

  // Compare the transmitted symbols with the re-encoded bits
  assign mask = ftd_csr_punct_masks[FTD_OUTS_REG*phase+:FTD_OUTS_REG];
  assign mismatch[FTD_LLR_HARD_SYS] = mask[FTD_MASK_SYS] && (hard[FTD_LLR_HARD_SYS] != decision);
  assign mismatch[FTD_LLR_HARD_P1] = mask[FTD_MASK_P1A] &&
      (hard[FTD_LLR_HARD_P1] != label[FTD_LABEL_P1]);
  assign mismatch[FTD_LLR_HARD_P2] = mask[FTD_MASK_P2A] &&
      (hard[FTD_LLR_HARD_P2] != label[FTD_LABEL_P2]);
  assign mismatch[FTD_LLR_HARD_P3] = mask[FTD_MASK_P3A] &&
      (hard[FTD_LLR_HARD_P3] != label[FTD_LABEL_P3]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_s1 <= 1'b0;
      count_last_s1  <= 1'b0;
    end else begin
      count_valid_s1 <= ftd_llr_ro_out_valid && !ftd_seq_half_start;
      count_last_s1  <= ftd_llr_ro_out_valid && !ftd_seq_half_start && last;
    end
  end

  // Count mismatches of the step
  always @(posedge clk) begin
    count_s1 <= {{(FTD_LLR_ERR_STEP_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_SYS]} +
        {{(FTD_LLR_ERR_STEP_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_P1]} +
        {{(FTD_LLR_ERR_STEP_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_P2]} +
        {{(FTD_LLR_ERR_STEP_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_P3]};
  end

  // Accumulate the channel errors
  // The count needs no saturation, because even 4 x (2^14 - 1) errors fit in
  // 16 bits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_errors <= {FTD_LLR_ERR_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      ftd_llr_errors <= {FTD_LLR_ERR_W{1'b0}};
    end else if (count_valid_s1) begin
      ftd_llr_errors <= ftd_llr_errors + {{(FTD_LLR_ERR_W - FTD_LLR_ERR_STEP_W) {1'b0}}, count_s1};
    end
  end

  // Report the CRC once the last count is in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_check_done <= 1'b0;
      ftd_llr_crc_pass   <= 1'b0;
    end else if (ftd_seq_half_start) begin
      ftd_llr_check_done <= 1'b0;
      ftd_llr_crc_pass   <= 1'b0;
    end else begin
      ftd_llr_check_done <= count_last_s1;
      if (count_last_s1) begin
        ftd_llr_crc_pass <= ftd_csr_crc_en && (ftd_csr_crc_wide ? ~|crc : ~|crc[FTD_CRC16_W-1:0]);
      end
    end
  end

  // Pack decision 32j + i into bit 31 - i of word j
  always @(*) begin
    for (position = 0; position < FTD_DEC_WORD_W; position = position + 1) begin
      position_bits = position[FTD_DEC_BIT_W-1:0];
      if (bit_position == position_bits) begin
        word_next[FTD_DEC_WORD_W-1-position] = decision;
      end else if (bit_position == {FTD_DEC_BIT_W{1'b0}}) begin
        word_next[FTD_DEC_WORD_W-1-position] = 1'b0;
      end else begin
        word_next[FTD_DEC_WORD_W-1-position] = word[FTD_DEC_WORD_W-1-position];
      end
    end
  end

  always @(posedge clk) begin
    if (ftd_llr_ro_out_valid) begin
      word <= word_next;
    end
  end

  // Write a word when full and at the last decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_dw_valid <= 1'b0;
    end else begin
      ftd_llr_dw_valid <= ftd_llr_ro_out_valid && !ftd_seq_half_start &&
          (bit_position == WORD_END || last);
    end
  end

  always @(posedge clk) begin
    ftd_llr_dw_addr <= index[FTD_N_W-1:FTD_DEC_BIT_W];
    ftd_llr_dw_data <= word_next;
  end

endmodule
