// Single-port RAM wrapper

module ftd_ram_sp #(
    parameter WIDTH = 8,
    parameter DEPTH = 256,
    parameter ADDR_WIDTH = 8
) (
    input wire clk,
    input wire en,
    input wire we,
    input wire [ADDR_WIDTH-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

`ifdef FTD_ASAP7_MACROS

  // Arrays of more than this many bits always go to macros
  localparam MACRO_MIN_BITS = 4096;

  // Flop array cell area per bit, in units of 0.01 um2
  localparam FLOP_BIT_AREA = 76;

  // Largest fold tried
  localparam FOLD_MAX = 8;

  // Candidate macros
  // The register files are 1R1W, and both of their ports are given the one
  // address. Only they have a write mask, so only they can fold words. Keep
  // their rows equal to those of ftd_ram_1r1w, which builds them.
  localparam MACRO_COUNT = 8;
  localparam FAKERAM_256X64 = 0;
  localparam FAKERAM_256X128 = 1;
  localparam FAKERAM7_2048X39 = 2;
  localparam FAKERAM7_256X32 = 3;
  localparam FAKERAM_512X8 = 4;
  localparam FAKEREGFILE_128X64 = 5;
  localparam FAKEREGFILE_64X64 = 6;
  localparam FAKEREGFILE_32X46 = 7;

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
      if (index >= FAKEREGFILE_128X64) begin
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

  // Pick the smallest total footprint
  function integer macro_choice;
    input integer words;
    input integer bits;
    integer index;
    integer cost;
    integer best_cost;
    begin
      macro_choice = 0;
      best_cost = macro_tiles(0, words, bits) * macro_footprint(0);
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        cost = macro_tiles(index, words, bits) * macro_footprint(index);
        if (cost < best_cost) begin
          macro_choice = index;
          best_cost = cost;
        end
      end
    end
  endfunction

  localparam MACRO = macro_choice(DEPTH, WIDTH);
  localparam MACRO_AREA = macro_tiles(MACRO, DEPTH, WIDTH) * macro_footprint(MACRO);
  localparam ON_MACROS =
      (WIDTH * DEPTH > MACRO_MIN_BITS || MACRO_AREA < WIDTH * DEPTH * FLOP_BIT_AREA) ? 1 : 0;
  localparam USE_REGFILE = (ON_MACROS != 0 && MACRO >= FAKEREGFILE_128X64) ? 1 : 0;
  localparam USE_MACRO = (ON_MACROS != 0 && MACRO < FAKEREGFILE_128X64) ? 1 : 0;
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;
  localparam FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;

`else

  localparam USE_REGFILE = 0;
  localparam USE_MACRO = 0;

`endif

  generate
    if (USE_MACRO == 0 && USE_REGFILE == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end

`ifdef FTD_ASAP7_MACROS
    if (USE_REGFILE != 0) begin : g_regfile
      ftd_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_ram (
          .clk(clk),
          .re(en && !we),
          .raddr(addr),
          .rdata(rdata),
          .we(en && we),
          .waddr(addr),
          .wdata(wdata)
      );
    end

    if (USE_MACRO != 0) begin : g_macro
      wire [FULL_ADDR_WIDTH-1:0] full_addr;
      wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [ROW_WIDTH-1:0] row_index;
      wire [PAD_WIDTH-1:0] pad_wdata;
      wire [ROWS-1:0] rows_read;
      wire [PAD_WIDTH-1:0] row_rdata[0:ROWS-1];
      reg [PAD_WIDTH-1:0] selected_rdata;
      reg read_s1;
      reg [ROWS-1:0] read_rows_s1;
      reg [WIDTH-1:0] hold_rdata;
      integer select_row;

      // Split the address into row and macro word
      if (ADDR_WIDTH >= FULL_ADDR_WIDTH) begin : g_addr_trim
        assign full_addr = addr[FULL_ADDR_WIDTH-1:0];
      end else begin : g_addr_extend
        assign full_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end
      assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
      assign row_index  = full_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      // Pad write data to whole macro columns
      if (PAD_WIDTH > WIDTH) begin : g_pad
        wire [PAD_WIDTH-WIDTH-1:0] unused_rdata_pad;

        assign pad_wdata = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
        assign unused_rdata_pad = selected_rdata[PAD_WIDTH-1:WIDTH];
      end else begin : g_no_pad
        assign pad_wdata = wdata;
      end

      // Tile the macros
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_ID = row;
        wire row_enable;

        assign row_enable = en && (row_index == ROW_ID);
        assign rows_read[row] = row_enable && !we;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (MACRO == FAKERAM_256X64) begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(pad_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == FAKERAM_256X128) begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(pad_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == FAKERAM7_2048X39) begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(pad_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == FAKERAM7_256X32) begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(pad_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_rdata)
            );
          end else if (MACRO == FAKERAM_512X8) begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(pad_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out(tile_rdata)
            );
          end

          assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      // Track the row of the last read
      // The row is kept one-hot so that no select line fans out to every row.
      // read_s1 is loaded on every edge, so it needs no reset.
      always @(posedge clk) begin
        read_s1 <= en && !we;
        read_rows_s1 <= rows_read;
      end

      // Select the row and hold the word
      // The macro output is not defined after a write or an idle cycle, so
      // the wrapper keeps its own copy to give rdata its hold behavior.
      always @(*) begin
        selected_rdata = {PAD_WIDTH{1'b0}};
        for (select_row = 0; select_row < ROWS; select_row = select_row + 1) begin
          selected_rdata = selected_rdata |
              (row_rdata[select_row] & {PAD_WIDTH{read_rows_s1[select_row]}});
        end
      end

      always @(posedge clk) begin
        if (read_s1) begin
          hold_rdata <= selected_rdata[WIDTH-1:0];
        end
      end

      assign rdata = read_s1 ? selected_rdata[WIDTH-1:0] : hold_rdata;
    end
`endif
  endgenerate

endmodule
