// RAM tiling levels

// Included inside a RAM lane module, which declares DEPTH, WIDTH and
// SINGLE_PORT. The lane follows the tiling that the macro table chooses, so
// that its directed traffic meets every row and level boundary. A depth tail
// is a nested wrapper tiled by the same rule, so the words of an array fall
// into levels, each at the top of the one before.
//
// Everything derived from the macro table is a constant. The table functions
// are large, and a call at run time is copied into every lane of the model.

`include "ftd_ram_macros.vh"

// Longest chain and boundary list the lanes follow
localparam int LEVELS_MAX = 8;
localparam int BOUNDARIES_MAX = 64;

// Words a level keeps in its own macro rows
function automatic int tiling_held(input int words, input int tiling);
  int macro;
  int row_words;
  macro = tiling_macro(tiling);
  if (macro == FLOPS_ONLY) begin
    return words;
  end
  row_words = (tiling_rows(tiling) * macro_depth(macro) + tiling_extra_row(tiling) *
               EXTRA_ROW_DEPTH) << tiling_fold_bits(tiling);
  return (words < row_words) ? words : row_words;
endfunction

// Tiling of each level, 32 bits each from the top level down
// A single-port array on register files has the chain of the one-read
// one-write wrapper. A single-port macro keeps its depth tail in flops, so
// that array has one level, and its tail is one more range of words.
function automatic logic [32*LEVELS_MAX-1:0] chain_tilings(input bit single_port,
                                                           input int words, input int bits);
  logic [32*LEVELS_MAX-1:0] list;
  int tiling;
  int left;
  list = '0;
  if (single_port) begin
    tiling = tiling_choice(1, words, bits);
    if (tiling_macro(tiling) >= FIRST_SINGLE_PORT) begin
      list[31:0] = tiling;
      return list;
    end
  end
  left = words;
  for (int level = 0; level < LEVELS_MAX && left > 0; level++) begin
    tiling = tiling_choice(0, left, bits);
    list[32*level+:32] = tiling;
    left -= tiling_held(left, tiling);
  end
  return list;
endfunction

// Words that reach each level and the words each keeps, 32 bits each
function automatic logic [32*LEVELS_MAX-1:0] level_word_list(
    input logic [32*LEVELS_MAX-1:0] tilings, input int words, input bit own);
  logic [32*LEVELS_MAX-1:0] list;
  int left;
  int held;
  list = '0;
  left = words;
  for (int level = 0; level < LEVELS_MAX && left > 0; level++) begin
    held = tiling_held(left, int'(tilings[32*level+:32]));
    list[32*level+:32] = own ? held : left;
    left = (tiling_macro(int'(tilings[32*level+:32])) < FIRST_SINGLE_PORT) ? left - held : 0;
  end
  return list;
endfunction

// Levels of the chain, or LEVELS_MAX + 1 if it is longer
function automatic int level_count(input logic [32*LEVELS_MAX-1:0] held, input int words);
  int left;
  left = words;
  for (int level = 0; level < LEVELS_MAX; level++) begin
    if (held[32*level+:32] == 0) begin
      return level;
    end
    left -= int'(held[32*level+:32]);
    if (left <= 0) begin
      return level + 1;
    end
  end
  return LEVELS_MAX + 1;
endfunction

// Whether each level is built on macros
function automatic logic [LEVELS_MAX-1:0] level_macro_list(
    input logic [32*LEVELS_MAX-1:0] tilings, input int levels);
  logic [LEVELS_MAX-1:0] list;
  list = '0;
  for (int level = 0; level < LEVELS_MAX && level < levels; level++) begin
    list[level] = tiling_macro(int'(tilings[32*level+:32])) != FLOPS_ONLY;
  end
  return list;
endfunction

// First word of each range, 32 bits each, the count in the lowest
function automatic logic [32*(LEVELS_MAX+2)-1:0] range_list(
    input logic [32*LEVELS_MAX-1:0] held, input int levels, input int words);
  logic [32*(LEVELS_MAX+2)-1:0] list;
  int count;
  int base;
  list  = '0;
  count = 0;
  base  = 0;
  while (base < words && count <= LEVELS_MAX) begin
    list[32*(count+1)+:32] = base;
    base += (count < levels) ? int'(held[32*count+:32]) : words - base;
    count++;
  end
  list[31:0] = count;
  return list;
endfunction

// Add a word to a sorted list of boundaries, 32 bits each, the count in the
// lowest, unless it is there already or the list is full
function automatic logic [32*(BOUNDARIES_MAX+1)-1:0] add_boundary(
    input logic [32*(BOUNDARIES_MAX+1)-1:0] list, input int value);
  logic [32*(BOUNDARIES_MAX+1)-1:0] result;
  int count;
  int place;
  count = int'(list[31:0]);
  place = count;
  for (int index = count - 1; index >= 0; index--) begin
    if (int'(list[32*(index+1)+:32]) == value || count == BOUNDARIES_MAX) begin
      return list;
    end
    if (int'(list[32*(index+1)+:32]) > value) begin
      place = index;
    end
  end
  result = list;
  for (int index = count; index > place; index--) begin
    result[32*(index+1)+:32] = list[32*index+:32];
  end
  result[32*(place+1)+:32] = value;
  result[31:0] = count + 1;
  return result;
endfunction

// Row and level boundaries in ascending order, with 0 and the array depth
function automatic logic [32*(BOUNDARIES_MAX+1)-1:0] boundary_list(
    input logic [32*LEVELS_MAX-1:0] tilings, input logic [32*LEVELS_MAX-1:0] held,
    input int words);
  logic [32*(BOUNDARIES_MAX+1)-1:0] list;
  int tiling;
  int base;
  int row_words;
  list = '0;
  list = add_boundary(list, 0);
  list = add_boundary(list, words);
  base = 0;
  for (int level = 0; level < LEVELS_MAX && int'(held[32*level+:32]) > 0; level++) begin
    tiling = int'(tilings[32*level+:32]);
    list = add_boundary(list, base + int'(held[32*level+:32]));
    if (tiling_macro(tiling) != FLOPS_ONLY) begin
      row_words = macro_depth(tiling_macro(tiling)) << tiling_fold_bits(tiling);
      for (int row = 1; row <= tiling_rows(tiling); row++) begin
        if (row * row_words < int'(held[32*level+:32])) begin
          list = add_boundary(list, base + row * row_words);
        end
      end
    end
    base += int'(held[32*level+:32]);
  end
  return list;
endfunction

localparam logic [32*LEVELS_MAX-1:0] TILINGS = chain_tilings(SINGLE_PORT, DEPTH, WIDTH);
localparam bit ON_CHAIN = !SINGLE_PORT || tiling_macro(int'(TILINGS[31:0])) < FIRST_SINGLE_PORT;
localparam logic [32*LEVELS_MAX-1:0] LEVEL_WORDS = level_word_list(TILINGS, DEPTH, 1'b0);
localparam logic [32*LEVELS_MAX-1:0] LEVEL_HELD = level_word_list(TILINGS, DEPTH, 1'b1);
localparam int ALL_LEVELS = level_count(LEVEL_HELD, DEPTH);
localparam int CHAIN_LEVELS = ON_CHAIN ? ALL_LEVELS : 0;
localparam logic [LEVELS_MAX-1:0] LEVEL_MACROS = level_macro_list(TILINGS, ALL_LEVELS);
localparam logic [32*(LEVELS_MAX+2)-1:0] RANGES = range_list(LEVEL_HELD, ALL_LEVELS, DEPTH);
localparam logic [32*(BOUNDARIES_MAX+1)-1:0] BOUNDARIES = boundary_list(TILINGS, LEVEL_HELD,
                                                                        DEPTH);

// Range that holds a word
function automatic int range_of(input int word);
  int range;
  range = 0;
  for (int index = 1; index < int'(RANGES[31:0]); index++) begin
    if (word >= int'(RANGES[32*(index+1)+:32])) begin
      range = index;
    end
  end
  return range;
endfunction

// Describe the ranges
function automatic string ranges_text();
  string text;
  int count;
  count = int'(RANGES[31:0]);
  text  = "";
  for (int index = 0; index < count; index++) begin
    text = {
      text,
      $sformatf(
          " %0d..%0d",
          RANGES[32*(index+1)+:32],
          (index + 1 < count) ? int'(RANGES[32*(index+2)+:32]) - 1 : DEPTH - 1
      )
    };
  end
  return text;
endfunction

// Pair of words across a boundary, kept inside the array
function automatic void boundary_pair(input int boundary, input int spread, output int low,
                                      output int high);
  low  = boundary - spread;
  high = boundary + spread - 1;
  if (low < 0) begin
    high -= low;
    low = 0;
  end
  if (high > DEPTH - 1) begin
    low -= high - (DEPTH - 1);
    high = DEPTH - 1;
  end
  if (low < 0) begin
    low = 0;
  end
endfunction

// Check each level against the watcher bound into its wrapper
// The wrapper at top_path holds level 0 and each nested depth tail holds the
// next. A missing watcher, a level tiled otherwise than the macro table
// gives, or an edge word not read and written there is an error, and so is a
// watcher one level deeper than the chain.
task automatic check_levels(input string top_path, output int seen);
  string path;
  int record;
  int words;
  int held;
  path = top_path;
  seen = 0;
  if (CHAIN_LEVELS > LEVELS_MAX) begin
    fail($sformatf("%s nests deeper than the %0d levels followed", top_path, LEVELS_MAX));
    return;
  end
  for (int level = 0; level <= CHAIN_LEVELS; level++) begin
    record = tb_ram_watch_pkg::find({path, ".u_ram_watch"});
    if (level == CHAIN_LEVELS) begin
      if (record >= 0) begin
        fail($sformatf("%s nests deeper than the %0d levels of the macro table", top_path,
                       CHAIN_LEVELS));
      end
      break;
    end
    words = int'(LEVEL_WORDS[32*level+:32]);
    held  = int'(LEVEL_HELD[32*level+:32]);
    if (record < 0) begin
      fail($sformatf("no watcher at level %0d (%s)", level, path));
    end else if (tb_ram_watch_pkg::words[record] != words ||
                 tb_ram_watch_pkg::held[record] != held ||
                 tb_ram_watch_pkg::on_macros[record] != LEVEL_MACROS[level]) begin
      fail($sformatf("level %0d holds %0d of %0d words, expected %0d of %0d", level,
                     tb_ram_watch_pkg::held[record], tb_ram_watch_pkg::words[record], held,
                     words));
    end else if (!(&tb_ram_watch_pkg::reads[record]) || !(&tb_ram_watch_pkg::writes[record])) begin
      fail($sformatf("level %0d edge words read %b, written %b", level,
                     tb_ram_watch_pkg::reads[record], tb_ram_watch_pkg::writes[record]));
    end else begin
      seen++;
    end
    path = {path, ".g_macro.g_depth_tail.u_tail"};
  end
endtask
