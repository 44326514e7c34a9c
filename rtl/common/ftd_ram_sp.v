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

  // Choose among every macro
  // A register file is built by ftd_ram_1r1w with both ports on the one address.
  localparam MACRO = macro_choice(FAKERAM_256X64, DEPTH, WIDTH);
  localparam ON_MACROS = macro_wanted(MACRO, DEPTH, WIDTH);
  localparam USE_REGFILE = (ON_MACROS != 0 && MACRO >= FIRST_REGFILE) ? 1 : 0;
  localparam USE_MACRO = (ON_MACROS != 0 && MACRO < FIRST_REGFILE) ? 1 : 0;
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
