// Tail symbol capture and layout

module ftd_bm_tail #(
    parameter RADIX = 2
) (
    clk,
    rst_n,
    ftd_csr_reg_len,
    ftd_csr_tail_mask,
    word_valid,
    word_index,
    word_data,
    word_last,
    ftd_bm_load_done,
    ftd_bm_tail
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_radix4_defs.vh"

  // Copy word geometry, 8 or 16 symbols
  // At radix-4 the 32 tail symbols span at most three copy words.
  localparam integer LANES = (RADIX == 4) ? FTD_R4_LANES : FTD_RING_LANES;
  localparam integer WORD_W = LANES * FTD_LLR_W;
  localparam integer LANE_W = (RADIX == 4) ? FTD_BM_LANE_W + 1 : FTD_BM_LANE_W;
  localparam integer INDEX_W = (RADIX == 4) ? FTD_R4_CH_BANK_ADDR_W : FTD_CH_ADDR_W;
  localparam integer RAW_COUNT = (RADIX == 4) ? 3 : FTD_BM_RAW_WORDS;
  localparam integer SLOT_W = (RADIX == 4) ? FTD_BM_SLOT_W - 1 : FTD_BM_SLOT_W;
  localparam integer RAW_SYMS = RAW_COUNT * LANES;

  localparam [FTD_BM_UNPACK_W-1:0] UNPACK_LAST = {FTD_BM_UNPACK_W{1'b1}};
  localparam [SLOT_W-1:0] RAW_WORDS = RAW_COUNT[SLOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [FTD_CW_W-1:0] ftd_csr_reg_len;
  input wire [FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  input wire word_valid;
  input wire [INDEX_W-1:0] word_index;
  input wire [WORD_W-1:0] word_data;
  input wire word_last;
  output reg ftd_bm_load_done;
  output wire [FTD_BM_TAIL_W-1:0] ftd_bm_tail;

  reg [WORD_W-1:0] raw[0:RAW_COUNT-1];
  reg [FTD_LLR_W-1:0] fields[0:FTD_BM_TAIL_FIELDS-1];
  reg unpack_active;
  reg [FTD_BM_UNPACK_W-1:0] unpack_step;
  reg [FTD_BM_RAW_PTR_W-1:0] raw_ptr;
  wire [INDEX_W-1:0] tail_word;
  wire [INDEX_W-1:0] slot_offset;
  wire [SLOT_W-1:0] slot;
  wire slot_in_range;
  wire [RAW_SYMS*FTD_LLR_W-1:0] raw_flat;
  wire [FTD_BM_OUT_W-1:0] output_index;
  wire [FTD_BM_UNPACK_W-1:0] field_index;
  wire transmitted;
  wire [FTD_LLR_W-1:0] raw_symbol;

  // Keep the words from the one holding the first tail symbol
  assign tail_word = ftd_csr_reg_len[FTD_CW_W-1:LANE_W];
  assign slot_offset = word_index - tail_word;
  assign slot = slot_offset[SLOT_W-1:0];
  assign slot_in_range = (word_index >= tail_word) && (slot_offset < {{(INDEX_W - SLOT_W) {1'b0}}, RAW_WORDS});

  always @(posedge clk) begin
    if (word_valid && slot_in_range) begin
      raw[slot] <= word_data;
    end
  end

  genvar word;
  generate
    for (word = 0; word < RAW_COUNT; word = word + 1) begin : g_flat
      assign raw_flat[word*WORD_W+:WORD_W] = raw[word];
    end
  endgenerate

  // Walk tail steps and outputs once the last word is in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpack_active <= 1'b0;
      unpack_step <= {FTD_BM_UNPACK_W{1'b0}};
      raw_ptr <= {FTD_BM_RAW_PTR_W{1'b0}};
      ftd_bm_load_done <= 1'b0;
    end else begin
      ftd_bm_load_done <= 1'b0;
      if (word_valid && word_last) begin
        unpack_active <= 1'b1;
        unpack_step <= {FTD_BM_UNPACK_W{1'b0}};
        raw_ptr <= {{(FTD_BM_RAW_PTR_W - LANE_W) {1'b0}}, ftd_csr_reg_len[LANE_W-1:0]};
      end else if (unpack_active) begin
        unpack_step <= unpack_step + 1'b1;
        if (transmitted) begin
          raw_ptr <= raw_ptr + 1'b1;
        end
        if (unpack_step == UNPACK_LAST) begin
          unpack_active <= 1'b0;
          ftd_bm_load_done <= 1'b1;
        end
      end
    end
  end

  // Place step t, output o at field {o[2], t, o[1:0]}
  assign output_index = unpack_step[FTD_BM_OUT_W-1:0];
  assign field_index = {
    output_index[2], unpack_step[FTD_BM_UNPACK_W-1:FTD_BM_OUT_W], output_index[1:0]
  };
  assign transmitted = ftd_csr_tail_mask[output_index];
  assign raw_symbol = raw_flat[raw_ptr*FTD_LLR_W+:FTD_LLR_W];

  always @(posedge clk) begin
    if (unpack_active) begin
      fields[field_index] <= transmitted ? raw_symbol : {FTD_LLR_W{1'b0}};
    end
  end

  genvar field;
  generate
    for (field = 0; field < FTD_BM_TAIL_FIELDS; field = field + 1) begin : g_tail
      assign ftd_bm_tail[field*FTD_LLR_W+:FTD_LLR_W] = fields[field];
    end
  endgenerate

endmodule
