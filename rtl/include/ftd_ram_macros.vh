// ASAP7 RAM macro table

// Both RAM wrappers include this file inside their module, so it has no guard.

// Largest array left to flops
// The flow's synthesis refuses an unmapped memory of more bits, so every
// larger array keeps a macro part and every flop tail array is split to this
// size.
localparam FLOP_ARRAY_BITS = 4096;

// Flop array cell area per bit, in units of 0.01 um2
// This estimate is taken from the flow's synthesis of the input buffer.
localparam FLOP_BIT_AREA = 76;

// Cost weights of a macro bit and a flop bit
// A flop bit is worth 1.33 wasted macro bits, because both count against
// the SRAM limit but a flop bit holds data where a wasted macro bit holds none.
localparam MACRO_BIT_COST = 3;
localparam FLOP_BIT_COST = 4;

// Largest fold tried, as a power of two
localparam FOLD_BITS_MAX = 6;

// Candidate macros
// Only the register files have a write mask, so only they fold words. The
// single-port macros listed are the ones that can win for some shape.
localparam MACRO_COUNT = 6;
localparam FAKEREGFILE_128X64 = 0;
localparam FAKEREGFILE_64X64 = 1;
localparam FAKEREGFILE_32X46 = 2;
localparam FAKERAM_256X128 = 3;
localparam FAKERAM7_2048X39 = 4;
localparam FAKERAM_512X8 = 5;
localparam FIRST_SINGLE_PORT = FAKERAM_256X128;

// Tiling code of an array held in flops alone
localparam FLOPS_ONLY = 7;

// Words of the extra row after the fakeregfile_128x64 rows
localparam EXTRA_ROW_DEPTH = 64;

// Macro words
function integer macro_depth;
  input integer index;
  begin
    case (index)
      FAKEREGFILE_128X64: macro_depth = 128;
      FAKEREGFILE_64X64: macro_depth = 64;
      FAKEREGFILE_32X46: macro_depth = 32;
      FAKERAM_256X128: macro_depth = 256;
      FAKERAM7_2048X39: macro_depth = 2048;
      FAKERAM_512X8: macro_depth = 512;
      default: macro_depth = 2;
    endcase
  end
endfunction

// Macro word width
function integer macro_width;
  input integer index;
  begin
    case (index)
      FAKEREGFILE_128X64: macro_width = 64;
      FAKEREGFILE_64X64: macro_width = 64;
      FAKEREGFILE_32X46: macro_width = 46;
      FAKERAM_256X128: macro_width = 128;
      FAKERAM7_2048X39: macro_width = 39;
      FAKERAM_512X8: macro_width = 8;
      default: macro_width = 1;
    endcase
  end
endfunction

// Footprint with a 2 um halo on every side, in units of 0.01 um2
function integer macro_footprint;
  input integer index;
  begin
    case (index)
      FAKEREGFILE_128X64: macro_footprint = (84 + 40) * (336 + 40);
      FAKEREGFILE_64X64: macro_footprint = (84 + 40) * (280 + 40);
      FAKEREGFILE_32X46: macro_footprint = (61 + 40) * (168 + 40);
      FAKERAM_256X128: macro_footprint = (167 + 40) * (840 + 40);
      FAKERAM7_2048X39: macro_footprint = (203 + 40) * (1666 + 40);
      FAKERAM_512X8: macro_footprint = (42 + 40) * (420 + 40);
      default: macro_footprint = 0;
    endcase
  end
endfunction

// Pack one candidate into a tiling code
function integer tiling_code;
  input integer index;
  input integer fold_bits;
  input integer rows;
  input integer extra_row;
  input integer width_tail;
  begin
    tiling_code = (((rows * 2 + width_tail) * 2 + extra_row) * 8 + fold_bits) * 8 + index;
  end
endfunction

// Fields of a tiling code
function integer tiling_macro;
  input integer code;
  begin
    tiling_macro = code % 8;
  end
endfunction

function integer tiling_fold_bits;
  input integer code;
  begin
    tiling_fold_bits = (code / 8) % 8;
  end
endfunction

function integer tiling_extra_row;
  input integer code;
  begin
    tiling_extra_row = (code / 64) % 2;
  end
endfunction

function integer tiling_width_tail;
  input integer code;
  begin
    tiling_width_tail = (code / 128) % 2;
  end
endfunction

function integer tiling_rows;
  input integer code;
  begin
    tiling_rows = code / 256;
  end
endfunction

// Choose how an array is tiled
// Words are folded f to a macro word (f a power of two up to 64, register
// files only) and written through the bit mask, so no read-modify-write is
// needed. A folded word can straddle two macro columns (four 48-bit words
// fill three 64-bit columns). Full rows of one macro are followed, for
// fakeregfile_128x64, by an optional row of fakeregfile_64x64 and then by a
// depth tail for the words left over. The wrapper tiles that tail again by
// this rule, so a tail past FLOP_ARRAY_BITS gets macros of its own and only
// a small tail stays in flops; here a candidate's tail is costed as flops.
// An unfolded word wider than a register file can instead keep its last
// partial column in a width tail of flops. Each candidate costs 3 per macro
// bit and 4 per flop bit, a tie goes to the smaller area and then to the
// earlier candidate. Single-port macros are tried only when with_single_port
// is set.
function integer tiling_choice;
  input integer with_single_port;
  input integer words;
  input integer bits;
  integer index;
  integer last_index;
  integer fold_bits;
  integer fold;
  integer rows;
  integer row_limit;
  integer extra_row;
  integer extra_limit;
  integer width_tail;
  integer width_limit;
  integer cols;
  integer capacity;
  integer tail_words;
  integer held_words;
  integer macro_bits;
  integer flop_bits;
  integer tiles_area;
  integer cost;
  integer area;
  integer best_cost;
  integer best_area;
  integer allowed;
  integer found;
  begin
    tiling_choice = FLOPS_ONLY;
    best_cost = 0;
    best_area = 0;
    found = 0;
    last_index = (with_single_port != 0) ? MACRO_COUNT : FIRST_SINGLE_PORT;
    for (index = 0; index < last_index; index = index + 1) begin
      for (fold_bits = 0; fold_bits <= FOLD_BITS_MAX; fold_bits = fold_bits + 1) begin
        fold = 1 << fold_bits;
        if (fold <= words && (fold == 1 || index < FIRST_SINGLE_PORT)) begin
          row_limit   = ((words + fold - 1) / fold + macro_depth(index) - 1) / macro_depth(index);
          extra_limit = (index == FAKEREGFILE_128X64) ? 1 : 0;
          width_limit = 0;
          if (fold == 1 && bits > macro_width(index) && index < FIRST_SINGLE_PORT) begin
            width_limit = 1;
          end
          for (rows = 0; rows <= row_limit; rows = rows + 1) begin
            for (extra_row = 0; extra_row <= extra_limit; extra_row = extra_row + 1) begin
              for (width_tail = 0; width_tail <= width_limit; width_tail = width_tail + 1) begin
                cols = (width_tail != 0) ? bits / macro_width(index) :
                    (fold * bits + macro_width(index) - 1) / macro_width(index);
                capacity = (rows * macro_depth(index) + extra_row * EXTRA_ROW_DEPTH) * fold;
                tail_words = (words > capacity) ? words - capacity : 0;
                held_words = words - tail_words;
                flop_bits = tail_words * bits;
                if (width_tail != 0) begin
                  flop_bits = flop_bits + held_words * (bits - cols * macro_width(index));
                end
                macro_bits = (rows * macro_depth(index) * macro_width(index) +
                              extra_row * EXTRA_ROW_DEPTH * macro_width(FAKEREGFILE_64X64)) * cols;
                tiles_area = (rows * macro_footprint(index) +
                              extra_row * macro_footprint(FAKEREGFILE_64X64)) * cols;
                cost = MACRO_BIT_COST * macro_bits + FLOP_BIT_COST * flop_bits;
                area = tiles_area + flop_bits * FLOP_BIT_AREA;

                // Keep a macro part, an extra row only where words reach it,
                // and no tail array deeper than one bit column can hold
                allowed = (rows + extra_row > 0) ? 1 : 0;
                if (extra_row != 0 && words <= rows * macro_depth(index) * fold) begin
                  allowed = 0;
                end
                if (tail_words > FLOP_ARRAY_BITS) begin
                  allowed = 0;
                end
                if (width_tail != 0 && held_words > FLOP_ARRAY_BITS) begin
                  allowed = 0;
                end

                if (allowed != 0 && (found == 0 || cost < best_cost ||
                                     (cost == best_cost && area < best_area))) begin
                  tiling_choice = tiling_code(index, fold_bits, rows, extra_row, width_tail);
                  best_cost = cost;
                  best_area = area;
                  found = 1;
                end
              end
            end
          end
        end
      end
    end

    // Try flops alone last
    if (words * bits <= FLOP_ARRAY_BITS) begin
      cost = FLOP_BIT_COST * words * bits;
      area = words * bits * FLOP_BIT_AREA;
      if (found == 0 || cost < best_cost || (cost == best_cost && area < best_area)) begin
        tiling_choice = FLOPS_ONLY;
      end
    end
  end
endfunction

// Bits of one part of a tail array of the given depth
function integer tail_part_bits;
  input integer depth;
  input integer bits;
  begin
    tail_part_bits = (depth * bits > FLOP_ARRAY_BITS) ? FLOP_ARRAY_BITS / depth : bits;
  end
endfunction
