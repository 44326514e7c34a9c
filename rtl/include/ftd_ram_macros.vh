// ASAP7 RAM macro table

// Both RAM wrappers include this file inside their module, so it has no guard.

// Arrays of more than this many bits always go to macros
localparam MACRO_MIN_BITS = 4096;

// Flop array cell area per bit, in units of 0.01 um2
// Smaller arrays go to a macro only when its footprint is below this
// estimate, which is taken from the flow's synthesis of the input buffer.
localparam FLOP_BIT_AREA = 76;

// Largest fold tried
localparam FOLD_MAX = 8;

// Candidate macros
// The single-port macros come first and win a tie. Only the register files
// have a write mask, so only they can fold words.
localparam MACRO_COUNT = 8;
localparam FAKERAM_256X64 = 0;
localparam FAKERAM_256X128 = 1;
localparam FAKERAM7_2048X39 = 2;
localparam FAKERAM7_256X32 = 3;
localparam FAKERAM_512X8 = 4;
localparam FAKEREGFILE_128X64 = 5;
localparam FAKEREGFILE_64X64 = 6;
localparam FAKEREGFILE_32X46 = 7;
localparam FIRST_REGFILE = FAKEREGFILE_128X64;

// Macro words
function integer macro_depth;
  input integer index;
  begin
    case (index)
      FAKERAM_256X64: macro_depth = 256;
      FAKERAM_256X128: macro_depth = 256;
      FAKERAM7_2048X39: macro_depth = 2048;
      FAKERAM7_256X32: macro_depth = 256;
      FAKERAM_512X8: macro_depth = 512;
      FAKEREGFILE_128X64: macro_depth = 128;
      FAKEREGFILE_64X64: macro_depth = 64;
      FAKEREGFILE_32X46: macro_depth = 32;
      default: macro_depth = 1;
    endcase
  end
endfunction

// Macro word width
function integer macro_width;
  input integer index;
  begin
    case (index)
      FAKERAM_256X64: macro_width = 64;
      FAKERAM_256X128: macro_width = 128;
      FAKERAM7_2048X39: macro_width = 39;
      FAKERAM7_256X32: macro_width = 32;
      FAKERAM_512X8: macro_width = 8;
      FAKEREGFILE_128X64: macro_width = 64;
      FAKEREGFILE_64X64: macro_width = 64;
      FAKEREGFILE_32X46: macro_width = 46;
      default: macro_width = 1;
    endcase
  end
endfunction

// Footprint with a 2 um halo on every side, in units of 0.01 um2
function integer macro_footprint;
  input integer index;
  begin
    case (index)
      FAKERAM_256X64: macro_footprint = (167 + 40) * (420 + 40);
      FAKERAM_256X128: macro_footprint = (167 + 40) * (840 + 40);
      FAKERAM7_2048X39: macro_footprint = (203 + 40) * (1666 + 40);
      FAKERAM7_256X32: macro_footprint = (84 + 40) * (420 + 40);
      FAKERAM_512X8: macro_footprint = (42 + 40) * (420 + 40);
      FAKEREGFILE_128X64: macro_footprint = (84 + 40) * (336 + 40);
      FAKEREGFILE_64X64: macro_footprint = (84 + 40) * (280 + 40);
      FAKEREGFILE_32X46: macro_footprint = (61 + 40) * (168 + 40);
      default: macro_footprint = 0;
    endcase
  end
endfunction

// Tiles for a given fold
function integer fold_tiles;
  input integer index;
  input integer words;
  input integer bits;
  input integer fold;
  integer macro_words;
  begin
    macro_words = (words + fold - 1) / fold;
    fold_tiles = ((macro_words + macro_depth(index) - 1) / macro_depth(index)) *
        ((fold * bits + macro_width(index) - 1) / macro_width(index));
  end
endfunction

// Words packed into one macro word of a register file
// Folded words share macro words and are written through the bit mask, so
// no read-modify-write is needed. A folded word can straddle two macro
// columns (four 48-bit words fill three 64-bit columns), and then both
// columns are written. The smallest fold wins a tie.
function integer macro_fold;
  input integer index;
  input integer words;
  input integer bits;
  integer fold;
  integer tiles;
  integer best_tiles;
  begin
    macro_fold = 1;
    best_tiles = fold_tiles(index, words, bits, 1);
    if (index >= FIRST_REGFILE) begin
      for (fold = 2; fold <= FOLD_MAX && fold <= words; fold = 2 * fold) begin
        tiles = fold_tiles(index, words, bits, fold);
        if (tiles < best_tiles) begin
          macro_fold = fold;
          best_tiles = tiles;
        end
      end
    end
  end
endfunction

// Tiles needed by one candidate
function integer macro_tiles;
  input integer index;
  input integer words;
  input integer bits;
  begin
    macro_tiles = fold_tiles(index, words, bits, macro_fold(index, words, bits));
  end
endfunction

// Pick the smallest total footprint from the first candidate on
function integer macro_choice;
  input integer first;
  input integer words;
  input integer bits;
  integer index;
  integer cost;
  integer best_cost;
  begin
    macro_choice = first;
    best_cost = macro_tiles(first, words, bits) * macro_footprint(first);
    for (index = first + 1; index < MACRO_COUNT; index = index + 1) begin
      cost = macro_tiles(index, words, bits) * macro_footprint(index);
      if (cost < best_cost) begin
        macro_choice = index;
        best_cost = cost;
      end
    end
  end
endfunction

// Decide between macros and flops
function integer macro_wanted;
  input integer index;
  input integer words;
  input integer bits;
  integer macro_area;
  begin
    macro_area   = macro_tiles(index, words, bits) * macro_footprint(index);
    macro_wanted = (words * bits > MACRO_MIN_BITS || macro_area < words * bits * FLOP_BIT_AREA) ? 1 : 0;
  end
endfunction
