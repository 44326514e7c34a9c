// Derandomizer sequence

module ftd_bm_derand #(
    parameter LANES = 8
) (
    clk,
    rst_n,
    ftd_csr_apply,
    ftd_csr_derand_en,
    ftd_csr_derand_taps,
    ftd_csr_derand_seed,
    ftd_csr_derand_len,
    word_valid,
    word_first,
    word_flip,
    setup_busy
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  // Sequence geometry
  // The recurrence reaches LANES to HISTORY_W symbols back, so the sequence is
  // stored until the history is full (32 symbols at 8 lanes, 48 at 16).
  localparam integer REC_W = FTD_LFSR_W;
  localparam integer HISTORY_W = LANES + REC_W - 1;
  localparam integer PRELOAD_WORDS = (HISTORY_W + LANES - 1) / LANES;
  localparam integer STORED = PRELOAD_WORDS * LANES;
  localparam integer SLOT_W = $clog2(PRELOAD_WORDS + 1);
  localparam integer PICK_W = $clog2(PRELOAD_WORDS);
  localparam integer SETUP_LAST_VALUE = STORED - 1;
  localparam integer LOOKAHEAD_LAST_VALUE = LANES - 2;
  localparam [FTD_BM_SETUP_W-1:0] SETUP_LAST = SETUP_LAST_VALUE[FTD_BM_SETUP_W-1:0];
  localparam [FTD_BM_SETUP_W-1:0] LOOKAHEAD_LAST = LOOKAHEAD_LAST_VALUE[FTD_BM_SETUP_W-1:0];
  localparam [SLOT_W-1:0] PRELOAD_END = PRELOAD_WORDS[SLOT_W-1:0];
  localparam [FTD_LFSR_LEN_W:0] REGISTER_MAX = FTD_LFSR_W[FTD_LFSR_LEN_W:0];

  input wire clk;
  input wire rst_n;
  input wire ftd_csr_apply;
  input wire ftd_csr_derand_en;
  input wire [FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  input wire [FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  input wire [FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  input wire word_valid;
  input wire word_first;
  output wire [LANES-1:0] word_flip;
  output wire setup_busy;

  // Setup state
  reg setup_active;
  reg [FTD_BM_SETUP_W-1:0] setup_step;
  reg [FTD_LFSR_W-1:0] lfsr;
  reg [FTD_LFSR_W-1:0] lookahead;
  reg [STORED-1:0] preload;
  reg [REC_W-1:0] recurrence;
  wire [FTD_LFSR_W-1:0] length_mask;
  wire [FTD_LFSR_W-1:0] top_bit;
  wire [FTD_LFSR_W-1:0] taps_masked;
  wire lfsr_feedback;
  wire lookahead_top;
  wire [FTD_LFSR_W-1:0] lookahead_reversed;
  wire [FTD_LFSR_LEN_W:0] reverse_shift;

  // Word state
  reg [SLOT_W-1:0] preload_word;
  reg [HISTORY_W-1:0] history;
  wire [SLOT_W-1:0] word_number;
  wire preload_phase;
  wire [LANES-1:0] preload_flip;
  wire [LANES-1:0] recurrence_flip;
  wire [LANES-1:0] sequence_bits;
  wire [LANES-1:0] sequence_reversed;

  // Register length masks
  assign length_mask = ~({FTD_LFSR_W{1'b1}} << ftd_csr_derand_len);
  assign top_bit = {{(FTD_LFSR_W - 1) {1'b0}}, 1'b1} << (ftd_csr_derand_len - 1'b1);
  assign taps_masked = ftd_csr_derand_taps & length_mask;
  assign lfsr_feedback = ^(lfsr & taps_masked);
  assign lookahead_top = |(lookahead & top_bit);

  // Align the look-ahead taps so that tap d - LANES weighs the symbol d back
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < FTD_LFSR_W; bit_index = bit_index + 1) begin : g_reverse
      assign lookahead_reversed[bit_index] = lookahead[FTD_LFSR_W-1-bit_index];
    end
  endgenerate

  assign reverse_shift = REGISTER_MAX - {1'b0, ftd_csr_derand_len};

  // Run the sequence once per apply
  // The first STORED symbols are kept, and the taps of the recurrence that
  // reaches LANES symbols back are found by stepping the tap vector LANES - 1
  // times.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_active <= 1'b0;
      setup_step   <= {FTD_BM_SETUP_W{1'b0}};
    end else if (ftd_csr_apply) begin
      setup_active <= 1'b1;
      setup_step   <= {FTD_BM_SETUP_W{1'b0}};
    end else if (setup_active) begin
      setup_step <= setup_step + 1'b1;
      if (setup_step == SETUP_LAST) begin
        setup_active <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ftd_csr_apply) begin
      lfsr <= ftd_csr_derand_seed & length_mask;
      lookahead <= taps_masked;
    end else if (setup_active) begin
      preload <= {lfsr[0], preload[STORED-1:1]};
      lfsr <= (lfsr >> 1) | (lfsr_feedback ? top_bit : {FTD_LFSR_W{1'b0}});
      if (setup_step <= LOOKAHEAD_LAST) begin
        lookahead <= ((lookahead << 1) & length_mask) ^ (lookahead_top ? taps_masked : {FTD_LFSR_W{1'b0}});
      end
      if (setup_step == SETUP_LAST) begin
        recurrence <= lookahead_reversed >> reverse_shift;
      end
    end
  end

  assign setup_busy = setup_active;

  // Take the first words from the stored symbols
  assign word_number = word_first ? {SLOT_W{1'b0}} : preload_word;
  assign preload_phase = word_first || (preload_word != PRELOAD_END);
  assign preload_flip = preload[word_number[PICK_W-1:0]*LANES+:LANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preload_word <= PRELOAD_END;
    end else if (word_valid && preload_phase) begin
      preload_word <= word_number + 1'b1;
    end
  end

  // Form later words from the stored history by the look-ahead recurrence
  generate
    for (bit_index = 0; bit_index < LANES; bit_index = bit_index + 1) begin : g_lane
      assign recurrence_flip[bit_index]   = ^(recurrence & history[HISTORY_W-1-bit_index-:REC_W]);
      assign sequence_reversed[bit_index] = sequence_bits[LANES-1-bit_index];
    end
  endgenerate

  assign sequence_bits = preload_phase ? preload_flip : recurrence_flip;

  always @(posedge clk) begin
    if (word_valid) begin
      history <= {history[HISTORY_W-LANES-1:0], sequence_reversed};
    end
  end

  assign word_flip = ftd_csr_derand_en ? sequence_bits : {LANES{1'b0}};

endmodule
