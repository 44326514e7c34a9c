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

  `include "ftd_ram_macros.vh"

  // Choose the tiling among every macro
  // A register file is built by ftd_ram_1r1w with both ports on the one
  // address, which makes the same choice among the register files.
  localparam TILING = tiling_choice(1, DEPTH, WIDTH);
  localparam MACRO = tiling_macro(TILING);
  localparam USE_REGFILE = (MACRO < FIRST_SINGLE_PORT) ? 1 : 0;
  localparam USE_MACRO = (MACRO >= FIRST_SINGLE_PORT && MACRO != FLOPS_ONLY) ? 1 : 0;
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam ROWS = tiling_rows(TILING);
  localparam ROW_INDEXES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = (ROW_INDEXES > 1) ? $clog2(ROW_INDEXES) : 1;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;
  localparam FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;

  // Split the words between the macro rows and the depth tail
  localparam DEPTH_TAIL_BASE = ROWS * MACRO_DEPTH;
  localparam DEPTH_TAIL_WORDS = (DEPTH > DEPTH_TAIL_BASE) ? DEPTH - DEPTH_TAIL_BASE : 0;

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
      wire depth_tail_read_s1;
      wire [WIDTH-1:0] depth_tail_rdata;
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

          if (MACRO == FAKERAM_256X128) begin : g_fakeram_256x128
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

      // Hold the words past the macro rows in flops
      // Reads are registered here and only selected beside the macro output
      // in the next cycle.
      if (DEPTH_TAIL_WORDS > 0) begin : g_depth_tail
        localparam [FULL_ADDR_WIDTH-1:0] BASE = DEPTH_TAIL_BASE[FULL_ADDR_WIDTH-1:0];
        localparam INDEX_WIDTH = (DEPTH_TAIL_WORDS > 1) ? $clog2(DEPTH_TAIL_WORDS) : 1;
        localparam PART_BITS = tail_part_bits(DEPTH_TAIL_WORDS, WIDTH);
        localparam PARTS = (WIDTH + PART_BITS - 1) / PART_BITS;
        wire in_tail;
        wire [INDEX_WIDTH-1:0] index;
        reg read_tail_s1;

        assign in_tail = en && (full_addr >= BASE);
        assign index   = full_addr[INDEX_WIDTH-1:0] - BASE[INDEX_WIDTH-1:0];

        // Split the tail by bit columns into arrays the flow accepts
        genvar part;
        for (part = 0; part < PARTS; part = part + 1) begin : g_part
          localparam LOW = part * PART_BITS;
          localparam BITS = (WIDTH - LOW < PART_BITS) ? WIDTH - LOW : PART_BITS;
          reg [BITS-1:0] depth_tail [0:DEPTH_TAIL_WORDS-1];
          reg [BITS-1:0] part_rdata;

          always @(posedge clk) begin
            if (in_tail && we) begin
              depth_tail[index] <= wdata[LOW+:BITS];
            end
            if (in_tail && !we) begin
              part_rdata <= depth_tail[index];
            end
          end

          assign depth_tail_rdata[LOW+:BITS] = part_rdata;
        end

        // read_tail_s1 is loaded on every edge, so it needs no reset.
        always @(posedge clk) begin
          read_tail_s1 <= in_tail && !we;
        end

        assign depth_tail_read_s1 = read_tail_s1;
      end else begin : g_no_depth_tail
        assign depth_tail_read_s1 = 1'b0;
        assign depth_tail_rdata   = {WIDTH{1'b0}};
      end

      // Track the row of the last read
      // The row is kept one-hot so that no select line fans out to every row.
      // read_s1 is loaded on every edge, so it needs no reset.
      always @(posedge clk) begin
        read_s1 <= en && !we;
        read_rows_s1 <= rows_read;
      end

      // Select the row or the tail and hold the word
      // The macro output is not defined after a write or an idle cycle, so
      // the wrapper keeps its own copy to give rdata its hold behavior.
      always @(*) begin
        selected_rdata = {PAD_WIDTH{1'b0}};
        selected_rdata[WIDTH-1:0] = depth_tail_rdata & {WIDTH{depth_tail_read_s1}};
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
