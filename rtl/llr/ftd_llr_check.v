// CRC, re-encoder and decision packer

module ftd_llr_check #(
    parameter RADIX = 2
) (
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

  // Steps per entry of the reorder buffer
  localparam integer STEPS = RADIX / 2;
  localparam integer COUNT_W = FTD_LLR_ERR_STEP_W + STEPS - 1;
  localparam integer WORD_END_VALUE = FTD_DEC_WORD_W - STEPS;
  localparam [FTD_DEC_BIT_W-1:0] WORD_END = WORD_END_VALUE[FTD_DEC_BIT_W-1:0];
  localparam [FTD_N_W-1:0] INDEX_STEP = STEPS[FTD_N_W-1:0];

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
  input wire [STEPS*FTD_LLR_RO_W-1:0] ftd_llr_ro_out_data;
  output reg ftd_llr_dw_valid;
  output reg [FTD_LLR_DEC_RAM_ADDR_W-1:0] ftd_llr_dw_addr;
  output reg [FTD_DEC_WORD_W-1:0] ftd_llr_dw_data;
  output reg ftd_llr_check_done;
  output reg ftd_llr_crc_pass;
  output reg [FTD_LLR_ERR_W-1:0] ftd_llr_errors;

  integer position;
  reg [FTD_DEC_BIT_W-1:0] position_bits;

  // Entry from the reorder buffer, low step at the index
  wire decision_low;
  wire [FTD_LLR_HARD_W-1:0] hard_low;
  wire decision_high;
  reg [FTD_N_W-1:0] index;
  wire [FTD_N_W-1:0] last_index;
  wire has_high;
  wire last;
  wire [FTD_DEC_BIT_W-1:0] bit_low;
  wire [FTD_DEC_BIT_W-1:0] bit_high;

  reg [FTD_CRC_W-1:0] crc;
  wire feedback_low;
  wire [FTD_CRC_W-1:0] crc_low;
  wire [FTD_CRC_W-1:0] crc_next;

  reg [FTD_STATES_W-1:0] state;
  wire [FTD_STATES_W-1:0] state_low;
  wire [FTD_STATES_W-1:0] state_next;
  reg [FTD_PUNCT_PERIOD_W-1:0] phase;
  wire [FTD_PUNCT_PERIOD_W-1:0] phase_plus_one;
  wire [FTD_PUNCT_PERIOD_W-1:0] phase_next;
  wire [FTD_LABEL_W-1:0] label_low_zero;
  wire [FTD_LABEL_W-1:0] label_low_one;
  wire branch_low;
  wire [FTD_LABEL_W-1:0] label_low;
  wire [FTD_OUTS_REG-1:0] mask;
  wire [FTD_LLR_HARD_W-1:0] mismatch;
  wire [COUNT_W-1:0] count_high;

  reg [FTD_DEC_WORD_W-1:0] word;
  reg [FTD_DEC_WORD_W-1:0] word_next;

  reg count_valid_s1;
  reg count_last_s1;
  reg [COUNT_W-1:0] count_s1;

  assign {decision_low, hard_low} = ftd_llr_ro_out_data[0+:FTD_LLR_RO_W];
  assign last_index = ftd_csr_n - 1'b1;
  assign bit_low = index[FTD_DEC_BIT_W-1:0];
  assign bit_high = bit_low + 1'b1;

  // Count entries in natural order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= {FTD_N_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      index <= {FTD_N_W{1'b0}};
    end else if (ftd_llr_ro_out_valid) begin
      index <= index + INDEX_STEP;
    end
  end

  // Shift the CRC most significant bit first
  assign feedback_low = (ftd_csr_crc_wide ? crc[FTD_CRC_W-1] : crc[FTD_CRC16_W-1]) ^ decision_low;
  assign crc_low = feedback_low ? {crc[FTD_CRC_W-2:0], 1'b0} ^ ftd_csr_crc_poly :
      {crc[FTD_CRC_W-2:0], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc <= {FTD_CRC_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      crc <= ftd_csr_crc_init;
    end else if (ftd_llr_ro_out_valid) begin
      crc <= crc_next;
    end
  end

  // Re-encode through constituent 1
  assign label_low_zero = ftd_csr_labels_a[FTD_LABEL_W*(2*state)+:FTD_LABEL_W];
  assign label_low_one = ftd_csr_labels_a[FTD_LABEL_W*(2*state+1)+:FTD_LABEL_W];
  assign branch_low = label_low_zero[FTD_LABEL_U] != decision_low;
  assign label_low = branch_low ? label_low_one : label_low_zero;
  assign state_low = {state[FTD_STATES_W-2:0], branch_low};
  assign phase_plus_one = (phase == ftd_csr_punct_period) ? {FTD_PUNCT_PERIOD_W{1'b0}} :
      phase + 1'b1;

  // Follow the encoder state and the puncture phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {FTD_STATES_W{1'b0}};
      phase <= {FTD_PUNCT_PERIOD_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      state <= {FTD_STATES_W{1'b0}};
      phase <= {FTD_PUNCT_PERIOD_W{1'b0}};
    end else if (ftd_llr_ro_out_valid) begin
      state <= state_next;
      phase <= phase_next;
    end
  end

  // Compare the transmitted symbols with the re-encoded bits
  assign mask = ftd_csr_punct_masks[FTD_OUTS_REG*phase+:FTD_OUTS_REG];
  assign mismatch[FTD_LLR_HARD_SYS] = mask[FTD_MASK_SYS] &&
      (hard_low[FTD_LLR_HARD_SYS] != decision_low);
  assign mismatch[FTD_LLR_HARD_P1] = mask[FTD_MASK_P1A] &&
      (hard_low[FTD_LLR_HARD_P1] != label_low[FTD_LABEL_P1]);
  assign mismatch[FTD_LLR_HARD_P2] = mask[FTD_MASK_P2A] &&
      (hard_low[FTD_LLR_HARD_P2] != label_low[FTD_LABEL_P2]);
  assign mismatch[FTD_LLR_HARD_P3] = mask[FTD_MASK_P3A] &&
      (hard_low[FTD_LLR_HARD_P3] != label_low[FTD_LABEL_P3]);

  generate
    if (RADIX == 4) begin : g_pair
      wire [FTD_LLR_HARD_W-1:0] hard_high;
      wire feedback_high;
      wire [FTD_CRC_W-1:0] crc_high;
      wire [FTD_LABEL_W-1:0] label_high_zero;
      wire [FTD_LABEL_W-1:0] label_high_one;
      wire branch_high;
      wire [FTD_LABEL_W-1:0] label_high;
      wire [FTD_PUNCT_PERIOD_W-1:0] phase_plus_two;
      wire [FTD_OUTS_REG-1:0] mask_high;
      wire [FTD_LLR_HARD_W-1:0] mismatch_high;

      assign {decision_high, hard_high} = ftd_llr_ro_out_data[FTD_LLR_RO_W+:FTD_LLR_RO_W];

      // Find the single step at an odd N
      assign has_high = index != last_index;
      assign last = !has_high || (index + 1'b1 == last_index);

      // Shift the CRC by the high decision
      assign feedback_high = (ftd_csr_crc_wide ? crc_low[FTD_CRC_W-1] : crc_low[FTD_CRC16_W-1]) ^
          decision_high;
      assign crc_high = feedback_high ? {crc_low[FTD_CRC_W-2:0], 1'b0} ^ ftd_csr_crc_poly :
          {crc_low[FTD_CRC_W-2:0], 1'b0};
      assign crc_next = has_high ? crc_high : crc_low;

      // Re-encode the high step
      assign label_high_zero = ftd_csr_labels_a[FTD_LABEL_W*(2*state_low)+:FTD_LABEL_W];
      assign label_high_one = ftd_csr_labels_a[FTD_LABEL_W*(2*state_low+1)+:FTD_LABEL_W];
      assign branch_high = label_high_zero[FTD_LABEL_U] != decision_high;
      assign label_high = branch_high ? label_high_one : label_high_zero;
      assign state_next = has_high ? {state_low[FTD_STATES_W-2:0], branch_high} : state_low;
      assign phase_plus_two = (phase_plus_one == ftd_csr_punct_period) ?
          {FTD_PUNCT_PERIOD_W{1'b0}} : phase_plus_one + 1'b1;
      assign phase_next = phase_plus_two;

      // Compare the high step
      assign mask_high = ftd_csr_punct_masks[FTD_OUTS_REG*phase_plus_one+:FTD_OUTS_REG];
      assign mismatch_high[FTD_LLR_HARD_SYS] = has_high && mask_high[FTD_MASK_SYS] &&
          (hard_high[FTD_LLR_HARD_SYS] != decision_high);
      assign mismatch_high[FTD_LLR_HARD_P1] = has_high && mask_high[FTD_MASK_P1A] &&
          (hard_high[FTD_LLR_HARD_P1] != label_high[FTD_LABEL_P1]);
      assign mismatch_high[FTD_LLR_HARD_P2] = has_high && mask_high[FTD_MASK_P2A] &&
          (hard_high[FTD_LLR_HARD_P2] != label_high[FTD_LABEL_P2]);
      assign mismatch_high[FTD_LLR_HARD_P3] = has_high && mask_high[FTD_MASK_P3A] &&
          (hard_high[FTD_LLR_HARD_P3] != label_high[FTD_LABEL_P3]);
      assign count_high = {{(COUNT_W - 1) {1'b0}}, mismatch_high[FTD_LLR_HARD_SYS]} +
          {{(COUNT_W - 1) {1'b0}}, mismatch_high[FTD_LLR_HARD_P1]} +
          {{(COUNT_W - 1) {1'b0}}, mismatch_high[FTD_LLR_HARD_P2]} +
          {{(COUNT_W - 1) {1'b0}}, mismatch_high[FTD_LLR_HARD_P3]};
    end else begin : g_step
      assign decision_high = 1'b0;
      assign has_high = 1'b0;
      assign last = index == last_index;
      assign crc_next = crc_low;
      assign state_next = state_low;
      assign phase_next = phase_plus_one;
      assign count_high = {COUNT_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_s1 <= 1'b0;
      count_last_s1  <= 1'b0;
    end else begin
      count_valid_s1 <= ftd_llr_ro_out_valid && !ftd_seq_half_start;
      count_last_s1  <= ftd_llr_ro_out_valid && !ftd_seq_half_start && last;
    end
  end

  // Count mismatches of the entry
  always @(posedge clk) begin
    count_s1 <= {{(COUNT_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_SYS]} +
        {{(COUNT_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_P1]} +
        {{(COUNT_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_P2]} +
        {{(COUNT_W - 1) {1'b0}}, mismatch[FTD_LLR_HARD_P3]} + count_high;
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
      ftd_llr_errors <= ftd_llr_errors + {{(FTD_LLR_ERR_W - COUNT_W) {1'b0}}, count_s1};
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
  // A pair never straddles two words, because it starts at an even index.
  always @(*) begin
    for (position = 0; position < FTD_DEC_WORD_W; position = position + 1) begin
      position_bits = position[FTD_DEC_BIT_W-1:0];
      if (bit_low == position_bits) begin
        word_next[FTD_DEC_WORD_W-1-position] = decision_low;
      end else if (has_high && bit_high == position_bits) begin
        word_next[FTD_DEC_WORD_W-1-position] = decision_high;
      end else if (bit_low == {FTD_DEC_BIT_W{1'b0}}) begin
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

  // Write a word when full and at the last entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_llr_dw_valid <= 1'b0;
    end else begin
      ftd_llr_dw_valid <= ftd_llr_ro_out_valid && !ftd_seq_half_start &&
          (bit_low == WORD_END || last);
    end
  end

  always @(posedge clk) begin
    ftd_llr_dw_addr <= index[FTD_N_W-1:FTD_DEC_BIT_W];
    ftd_llr_dw_data <= word_next;
  end

endmodule
