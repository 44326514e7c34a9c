// Marker correlator and energy

module ftd_sync_corr #(
    parameter LANES = 2,
    parameter MARKER_LIMIT = 0
) (
    clk,
    rst_n,
    ftd_in_cap_valid,
    ftd_in_cap_first,
    ftd_in_cap_data,
    ftd_in_cap_time,
    ftd_in_cap_end,
    ftd_in_line,
    ftd_csr_marker,
    ftd_csr_marker_len,
    ftd_sync_corr_valid,
    ftd_sync_corr_first,
    ftd_sync_corr_high,
    ftd_sync_corr_low,
    ftd_sync_corr_energy_high,
    ftd_sync_corr_energy_low,
    ftd_sync_corr_time,
    ftd_sync_corr_flush
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  // Largest marker, the specification's unless a smaller one is given
  // A smaller one must be a multiple of 64 to keep whole blocks in the tree.
  localparam integer MARKER_MAX = (MARKER_LIMIT != 0) ? MARKER_LIMIT : FTD_MARKER_MAX;
  localparam integer LINE_SYMBOLS = MARKER_MAX;
  localparam integer LINE_W = LINE_SYMBOLS * FTD_SYM_W;
  localparam integer GROUPS = LINE_SYMBOLS / FTD_GROUP;
  localparam integer BLOCKS = GROUPS / FTD_BLOCK;

  localparam integer BEAT_W = LANES * FTD_SYM_W;
  localparam integer POSITIONS = LINE_SYMBOLS + LANES;
  localparam integer SUM_W = FTD_CORR_VAL_W + 2;
  localparam integer SQ_SUM_W = FTD_SQ_W + 1;
  localparam [FTD_MARKER_LEN_W-1:0] LINE_LEN = LINE_SYMBOLS[FTD_MARKER_LEN_W-1:0];
  localparam [FTD_MARKER_LEN_W-1:0] LANE_COUNT = LANES;
  localparam [FTD_FILL_COUNT_W-1:0] FILL_STEP = LANES;
  localparam [FTD_FILL_COUNT_W-1:0] FILL_MAX = {FTD_FILL_COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire ftd_in_cap_valid;
  input wire ftd_in_cap_first;
  input wire [BEAT_W-1:0] ftd_in_cap_data;
  input wire [FTD_TIME_W-1:0] ftd_in_cap_time;
  input wire ftd_in_cap_end;
  input wire [LINE_W-1:0] ftd_in_line;
  input wire [MARKER_MAX-1:0] ftd_csr_marker;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  output reg ftd_sync_corr_valid;
  output reg ftd_sync_corr_first;
  output reg signed [FTD_CORR_VAL_W-1:0] ftd_sync_corr_high;
  output reg signed [FTD_CORR_VAL_W-1:0] ftd_sync_corr_low;
  output reg [FTD_ENERGY_W-1:0] ftd_sync_corr_energy_high;
  output reg [FTD_ENERGY_W-1:0] ftd_sync_corr_energy_low;
  output reg [FTD_TIME_W-1:0] ftd_sync_corr_time;
  output reg ftd_sync_corr_flush;

  // Taps aligned to the line, tap p weighting the symbol p places back
  wire [MARKER_MAX-1:0] marker_reversed;
  wire [FTD_MARKER_LEN_W-1:0] tap_shift;
  wire [LINE_SYMBOLS-1:0] tap_negate_next;
  reg [LINE_SYMBOLS-1:0] tap_enable_next;
  reg [LINE_SYMBOLS-1:0] tap_differ_next;
  reg [LINE_SYMBOLS-1:0] tap_negate;
  reg [LINE_SYMBOLS-1:0] tap_enable;
  reg [LINE_SYMBOLS-1:0] tap_differ;

  // Negated taps of each window
  reg [FTD_MARKER_LEN_W-1:0] negated_all_next;
  reg [FTD_MARKER_LEN_W-1:0] negated_differ_next;
  reg [FTD_MARKER_LEN_W-1:0] negated_all;
  reg [FTD_MARKER_LEN_W-1:0] negated_differ;

  // Symbols by distance from the newest
  reg [FTD_SYM_W-1:0] symbol[0:POSITIONS-1];
  reg [FTD_SYM_W-1:0] end_symbol;
  reg [FTD_SYM_W-1:0] past_end_symbol;
  reg [FTD_MARKER_LEN_W-1:0] end_select;
  reg [FTD_MARKER_LEN_W-1:0] past_end_select;
  reg [FTD_MARKER_LEN_W-1:0] len_plus_one;

  // Stage 1 sums of eight
  reg signed [FTD_GROUP_W-1:0] group_all[0:GROUPS-1];
  reg signed [FTD_GROUP_W-1:0] group_differ[0:GROUPS-1];
  reg signed [FTD_GROUP_W-1:0] group_sum;
  reg signed [FTD_GROUP_W-1:0] part_all_s1[0:GROUPS-1];
  reg signed [FTD_GROUP_W-1:0] part_differ_s1[0:GROUPS-1];
  reg valid_s1;
  reg first_s1;
  reg flush_s1;
  reg [FTD_TIME_W-1:0] time_s1;
  reg signed [FTD_TERM_W-1:0] head_s1;
  reg signed [FTD_TERM_W-1:0] end_s1;
  reg [FTD_SQ_W-1:0] head_square_s1;
  reg [FTD_SQ_W-1:0] end_square_s1;
  reg [SQ_SUM_W-1:0] enter_square_s1;
  reg [SQ_SUM_W-1:0] leave_square_s1;
  reg [FTD_FILL_COUNT_W-1:0] fill;
  wire [FTD_FILL_COUNT_W:0] fill_sum;
  wire [FTD_FILL_COUNT_W-1:0] fill_next;
  wire leave_end;
  wire leave_past_end;

  // Stage 2 sums of sixty-four and the running energy
  reg signed [FTD_BLOCK_W-1:0] block_sum;
  reg signed [FTD_BLOCK_W-1:0] block_term;
  reg signed [FTD_BLOCK_W-1:0] part_all_s2[0:BLOCKS-1];
  reg signed [FTD_BLOCK_W-1:0] part_differ_s2[0:BLOCKS-1];
  reg valid_s2;
  reg first_s2;
  reg flush_s2;
  reg [FTD_TIME_W-1:0] time_s2;
  reg signed [FTD_TERM_W-1:0] head_s2;
  reg signed [FTD_TERM_W-1:0] end_s2;
  reg [FTD_SQ_W-1:0] head_square_s2;
  reg [FTD_SQ_W-1:0] end_square_s2;
  reg [FTD_ENERGY_W-1:0] energy;

  // Stage 3 totals
  reg signed [SUM_W-1:0] total_all;
  reg signed [SUM_W-1:0] total_differ;
  reg signed [SUM_W-1:0] total_low;

  reg [FTD_SQ_W-1:0] head_square;
  reg [FTD_SQ_W-1:0] second_square;
  reg [FTD_SQ_W-1:0] end_square;
  reg [FTD_SQ_W-1:0] past_end_square;

  reg signed [FTD_GROUP_W-1:0] term;
  reg signed [FTD_BLOCK_W-1:0] block_all[0:BLOCKS-1];
  reg signed [FTD_BLOCK_W-1:0] block_differ[0:BLOCKS-1];
  wire [SUM_W-FTD_CORR_VAL_W-1:0] unused_low_bits;

  function [FTD_SQ_W-1:0] square;
    input [FTD_SYM_W-1:0] value;
    begin
      square = $signed(value) * $signed(value);
    end
  endfunction

  function signed [SUM_W-1:0] widen;
    input signed [FTD_BLOCK_W-1:0] value;
    begin
      widen = {{(SUM_W - FTD_BLOCK_W) {value[FTD_BLOCK_W-1]}}, value};
    end
  endfunction

  // Align the marker, m_(F-1) on the newest symbol
  genvar gb;
  generate
    for (gb = 0; gb < MARKER_MAX; gb = gb + 1) begin : g_reverse
      assign marker_reversed[gb] = ftd_csr_marker[MARKER_MAX-1-gb];
    end
  endgenerate

  assign tap_shift = LINE_LEN - ftd_csr_marker_len;
  assign tap_negate_next = marker_reversed >> tap_shift;

  always @(*) begin : b_taps
    integer pos;
    for (pos = 0; pos < LINE_SYMBOLS; pos = pos + 1) begin
      tap_enable_next[pos] = pos < ftd_csr_marker_len;
    end
    tap_differ_next[0] = 1'b0;
    for (pos = 1; pos < LINE_SYMBOLS; pos = pos + 1) begin
      tap_differ_next[pos] = tap_enable_next[pos] &&
          (tap_negate_next[pos] != tap_negate_next[pos-1]);
    end
  end

  // Count the negated taps of both windows
  always @(*) begin : b_negated
    integer pos;
    negated_all_next = {FTD_MARKER_LEN_W{1'b0}};
    negated_differ_next = {FTD_MARKER_LEN_W{1'b0}};
    for (pos = 0; pos < LINE_SYMBOLS; pos = pos + 1) begin
      negated_all_next = negated_all_next +
          {{(FTD_MARKER_LEN_W - 1) {1'b0}}, tap_enable_next[pos] && tap_negate_next[pos]};
      negated_differ_next = negated_differ_next +
          {{(FTD_MARKER_LEN_W - 1) {1'b0}}, tap_differ_next[pos] && tap_negate_next[pos]};
    end
  end

  // Hold the taps and window ends in registers
  // They follow the profile every cycle, so they need no reset.
  always @(posedge clk) begin
    tap_negate <= tap_negate_next;
    tap_enable <= tap_enable_next;
    tap_differ <= tap_differ_next;
    negated_all <= negated_all_next;
    negated_differ <= negated_differ_next;
    end_select <= ftd_csr_marker_len - LANE_COUNT;
    past_end_select <= ftd_csr_marker_len - LANE_COUNT + 1'b1;
    len_plus_one <= ftd_csr_marker_len + 1'b1;
  end

  // Gather the beat and the line
  always @(*) begin : b_symbols
    integer pos;
    for (pos = 0; pos < POSITIONS; pos = pos + 1) begin
      if (pos < LANES) begin
        symbol[pos] = ftd_in_cap_data[(LANES-1-pos)*FTD_SYM_W+:FTD_SYM_W];
      end else begin
        symbol[pos] = ftd_in_line[(pos-LANES)*FTD_SYM_W+:FTD_SYM_W];
      end
    end
  end

  // Pick the symbols F and F+1 places back, which leave the windows
  always @(*) begin : b_window_end
    integer pos;
    end_symbol = {FTD_SYM_W{1'b0}};
    past_end_symbol = {FTD_SYM_W{1'b0}};
    for (pos = 0; pos < LINE_SYMBOLS; pos = pos + 1) begin
      if (end_select == pos[FTD_MARKER_LEN_W-1:0]) begin
        end_symbol = ftd_in_line[pos*FTD_SYM_W+:FTD_SYM_W];
      end
      if (past_end_select == pos[FTD_MARKER_LEN_W-1:0]) begin
        past_end_symbol = ftd_in_line[pos*FTD_SYM_W+:FTD_SYM_W];
      end
    end
  end

  // Add groups of eight. A negated tap inverts the symbol, and the totals add
  // back one per negated tap, so no tap needs its own incrementer.
  always @(*) begin : b_groups
    integer group;
    integer pos;
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_sum = {FTD_GROUP_W{1'b0}};
      for (pos = group * FTD_GROUP; pos < (group + 1) * FTD_GROUP; pos = pos + 1) begin
        term = $signed(
            {
              {(FTD_GROUP_W - FTD_SYM_W) {symbol[pos][FTD_SYM_W-1] ^ tap_negate[pos]}},
              symbol[pos] ^ {FTD_SYM_W{tap_negate[pos]}}
            }
        );
        if (tap_enable[pos]) group_sum = group_sum + term;
      end
      group_all[group] = group_sum;
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_sum = {FTD_GROUP_W{1'b0}};
      for (pos = group * FTD_GROUP; pos < (group + 1) * FTD_GROUP; pos = pos + 1) begin
        term = $signed(
            {
              {(FTD_GROUP_W - FTD_SYM_W) {symbol[pos][FTD_SYM_W-1] ^ tap_negate[pos]}},
              symbol[pos] ^ {FTD_SYM_W{tap_negate[pos]}}
            }
        );
        if (LANES > 1 && tap_differ[pos]) group_sum = group_sum + term;
      end
      group_differ[group] = group_sum;
    end
  end

  // Square the symbols that enter and leave the windows
  always @(*) begin
    head_square = square(symbol[0]);
    second_square = square(symbol[1]);
    end_square = square(end_symbol);
    past_end_square = square(past_end_symbol);
  end

  // Count symbols since the apply, so that no square from before it leaves
  assign fill_sum = {1'b0, fill} + {1'b0, FILL_STEP};
  assign fill_next = ftd_in_cap_first ? FILL_STEP :
      (fill_sum[FTD_FILL_COUNT_W] ? FILL_MAX : fill_sum[FTD_FILL_COUNT_W-1:0]);
  assign leave_end = fill_next > ftd_csr_marker_len;
  assign leave_past_end = fill_next > len_plus_one;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= {FTD_FILL_COUNT_W{1'b0}};
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      flush_s1 <= 1'b0;
    end else begin
      valid_s1 <= ftd_in_cap_valid;
      first_s1 <= ftd_in_cap_valid && ftd_in_cap_first;
      flush_s1 <= ftd_in_cap_end;
      if (ftd_in_cap_valid) fill <= fill_next;
    end
  end

  always @(posedge clk) begin : b_stage1
    integer group;
    if (ftd_in_cap_valid) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        part_all_s1[group] <= group_all[group];
        part_differ_s1[group] <= group_differ[group];
      end
      time_s1 <= ftd_in_cap_time;
      head_s1 <= tap_negate[0] ? -$signed(
          {symbol[0][FTD_SYM_W-1], symbol[0]}
      ) : $signed(
          {symbol[0][FTD_SYM_W-1], symbol[0]}
      );
      end_s1 <= ftd_csr_marker[0] ? -$signed(
          {end_symbol[FTD_SYM_W-1], end_symbol}
      ) : $signed(
          {end_symbol[FTD_SYM_W-1], end_symbol}
      );
      head_square_s1 <= head_square;
      end_square_s1 <= end_square;
      if (LANES > 1) begin
        enter_square_s1 <= {1'b0, head_square} + {1'b0, second_square};
        leave_square_s1 <= (leave_end ? {1'b0, end_square} : {SQ_SUM_W{1'b0}}) +
            (leave_past_end ? {1'b0, past_end_square} : {SQ_SUM_W{1'b0}});
      end else begin
        enter_square_s1 <= {1'b0, head_square};
        leave_square_s1 <= leave_end ? {1'b0, end_square} : {SQ_SUM_W{1'b0}};
      end
    end
  end

  // Add groups of sixty-four and update the energy of the newest window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      flush_s2 <= 1'b0;
      energy   <= {FTD_ENERGY_W{1'b0}};
    end else begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      flush_s2 <= flush_s1;
      if (valid_s1) begin
        energy <= (first_s1 ? {FTD_ENERGY_W{1'b0}} : energy) +
            {{(FTD_ENERGY_W - SQ_SUM_W) {1'b0}}, enter_square_s1} -
            {{(FTD_ENERGY_W - SQ_SUM_W) {1'b0}}, leave_square_s1};
      end
    end
  end

  always @(*) begin : b_blocks
    integer block;
    integer item;
    for (block = 0; block < BLOCKS; block = block + 1) begin
      block_sum = {FTD_BLOCK_W{1'b0}};
      for (item = 0; item < FTD_BLOCK; item = item + 1) begin
        block_term = {
          {(FTD_BLOCK_W - FTD_GROUP_W) {part_all_s1[block*FTD_BLOCK+item][FTD_GROUP_W-1]}},
          part_all_s1[block*FTD_BLOCK+item]
        };
        block_sum = block_sum + block_term;
      end
      block_all[block] = block_sum;
      block_sum = {FTD_BLOCK_W{1'b0}};
      for (item = 0; item < FTD_BLOCK; item = item + 1) begin
        block_term = {
          {(FTD_BLOCK_W - FTD_GROUP_W) {part_differ_s1[block*FTD_BLOCK+item][FTD_GROUP_W-1]}},
          part_differ_s1[block*FTD_BLOCK+item]
        };
        block_sum = block_sum + block_term;
      end
      block_differ[block] = block_sum;
    end
  end

  always @(posedge clk) begin : b_stage2
    integer block;
    if (valid_s1) begin
      for (block = 0; block < BLOCKS; block = block + 1) begin
        part_all_s2[block] <= block_all[block];
        part_differ_s2[block] <= block_differ[block];
      end
      time_s2 <= time_s1;
      head_s2 <= head_s1;
      end_s2 <= end_s1;
      head_square_s2 <= head_square_s1;
      end_square_s2 <= end_square_s1;
    end
  end

  // Finish both offsets. The lower one uses c = U - h - 2D + e, where U is the
  // newer offset, D the taps that differ from their neighbour and h, e the
  // symbols only one of the two windows holds. Each total starts from the
  // count of its negated taps.
  always @(*) begin : b_totals
    integer block;
    total_all = {{(SUM_W - FTD_MARKER_LEN_W) {1'b0}}, negated_all};
    total_differ = {{(SUM_W - FTD_MARKER_LEN_W) {1'b0}}, negated_differ};
    for (block = 0; block < BLOCKS; block = block + 1) begin
      total_all = total_all + widen(part_all_s2[block]);
      total_differ = total_differ + widen(part_differ_s2[block]);
    end
    total_low = total_all - {{(SUM_W - FTD_TERM_W) {head_s2[FTD_TERM_W-1]}}, head_s2} -
        (total_differ <<< 1) + {{(SUM_W - FTD_TERM_W) {end_s2[FTD_TERM_W-1]}}, end_s2};
  end

  // The true correlation always fits, so the top bits only carry the range
  assign unused_low_bits = total_low[SUM_W-1:FTD_CORR_VAL_W] ^ total_all[SUM_W-1:FTD_CORR_VAL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_sync_corr_valid <= 1'b0;
      ftd_sync_corr_first <= 1'b0;
      ftd_sync_corr_flush <= 1'b0;
    end else begin
      ftd_sync_corr_valid <= valid_s2;
      ftd_sync_corr_first <= first_s2;
      ftd_sync_corr_flush <= flush_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      ftd_sync_corr_high <= total_all[FTD_CORR_VAL_W-1:0];
      ftd_sync_corr_low <= total_low[FTD_CORR_VAL_W-1:0];
      ftd_sync_corr_energy_high <= energy;
      ftd_sync_corr_energy_low <= energy -
          {{(FTD_ENERGY_W - FTD_SQ_W) {1'b0}}, head_square_s2} +
          {{(FTD_ENERGY_W - FTD_SQ_W) {1'b0}}, end_square_s2};
      ftd_sync_corr_time <= time_s2;
    end
  end

endmodule
