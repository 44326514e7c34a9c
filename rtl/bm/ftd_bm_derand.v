// Derandomizer sequence

module ftd_bm_derand #(
    parameter LANES = 8
) (
    clk,
    rst_n,
    ftd_csr_apply,
    ftd_csr_apply_slot,
    ftd_csr_derand_en,
    ftd_csr_derand_taps,
    ftd_csr_derand_seed,
    ftd_csr_derand_len,
    copy_slot,
    word_valid,
    word_first,
    word_flip,
    setup_select,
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
  input wire ftd_csr_apply_slot;
  input wire ftd_csr_derand_en;
  input wire [FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  input wire [FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  input wire [FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  input wire copy_slot;
  input wire word_valid;
  input wire word_first;
  output wire [LANES-1:0] word_flip;
  output wire setup_select;
  output wire [FTD_ENG_SLOTS-1:0] setup_busy;

  // Setup state
  reg setup_active;
  reg setup_slot;
  reg [FTD_ENG_SLOTS-1:0] pending;
  wire restart;
  wire resume;
  wire setup_start;
  wire start_slot;
  reg [FTD_BM_SETUP_W-1:0] setup_step;
  reg [FTD_LFSR_W-1:0] lfsr;
  reg [FTD_LFSR_W-1:0] lookahead;
  wire [STORED-1:0] preload;
  wire [REC_W-1:0] recurrence;

  // Stored sequence and recurrence of each slot
  reg [FTD_ENG_SLOTS*STORED-1:0] preload_slots;
  reg [FTD_ENG_SLOTS*REC_W-1:0] recurrence_slots;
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

  // Start a set-up at each apply, or once the other slot's set-up has ended
  // An apply of one slot during the other slot's set-up waits as pending,
  // because both set-ups share the sequence registers. Its profile values
  // cannot change meanwhile, since only an apply of that slot changes them.
  assign restart = ftd_csr_apply && (!setup_active || (setup_slot == ftd_csr_apply_slot));
  assign resume = !setup_active && !ftd_csr_apply && (pending != {FTD_ENG_SLOTS{1'b0}});
  assign setup_start = restart || resume;

  // Only the slot not being set up can be pending, so pending[1] names it
  assign start_slot = restart ? ftd_csr_apply_slot : pending[1];
  assign setup_select = setup_start ? start_slot : setup_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {FTD_ENG_SLOTS{1'b0}};
    end else begin
      if (ftd_csr_apply && !restart) begin
        pending[ftd_csr_apply_slot] <= 1'b1;
      end
      if (resume) begin
        pending[start_slot] <= 1'b0;
      end
    end
  end

  // Run the sequence into the slot's own copy
  // The first STORED symbols are kept, and the taps of the recurrence that
  // reaches LANES symbols back are found by stepping the tap vector LANES - 1
  // times.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_active <= 1'b0;
      setup_step   <= {FTD_BM_SETUP_W{1'b0}};
      setup_slot   <= 1'b0;
    end else if (setup_start) begin
      setup_active <= 1'b1;
      setup_step   <= {FTD_BM_SETUP_W{1'b0}};
      setup_slot   <= start_slot;
    end else if (setup_active) begin
      setup_step <= setup_step + 1'b1;
      if (setup_step == SETUP_LAST) begin
        setup_active <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (setup_start) begin
      lfsr <= ftd_csr_derand_seed & length_mask;
      lookahead <= taps_masked;
    end else if (setup_active) begin
      preload_slots[setup_slot*STORED+:STORED] <= {lfsr[0], preload_slots[setup_slot*STORED+1+:STORED-1]};
      lfsr <= (lfsr >> 1) | (lfsr_feedback ? top_bit : {FTD_LFSR_W{1'b0}});
      if (setup_step <= LOOKAHEAD_LAST) begin
        lookahead <= ((lookahead << 1) & length_mask) ^ (lookahead_top ? taps_masked : {FTD_LFSR_W{1'b0}});
      end
      if (setup_step == SETUP_LAST) begin
        recurrence_slots[setup_slot*REC_W+:REC_W] <= lookahead_reversed >> reverse_shift;
      end
    end
  end

  assign setup_busy[0] = (setup_active && !setup_slot) || pending[0];
  assign setup_busy[1] = (setup_active && setup_slot) || pending[1];

  // Read the copy slot's sequence
  assign preload = preload_slots[copy_slot*STORED+:STORED];
  assign recurrence = recurrence_slots[copy_slot*REC_W+:REC_W];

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
