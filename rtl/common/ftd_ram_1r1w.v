// One-read one-write RAM wrapper

module ftd_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = 6,
    parameter WRITE_STAGE = 0
) (
    input wire clk,
    input wire re,
    input wire [ADDR_WIDTH-1:0] raddr,
    output wire [WIDTH-1:0] rdata,
    input wire we,
    input wire [ADDR_WIDTH-1:0] waddr,
    input wire [WIDTH-1:0] wdata
);

`ifdef FTD_ASAP7_MACROS

  `include "ftd_ram_macros.vh"

  // Choose among the register files
  localparam MACRO = macro_choice(FIRST_REGFILE, DEPTH, WIDTH);
  localparam USE_MACRO = macro_wanted(MACRO, DEPTH, WIDTH);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam FOLD = macro_fold(MACRO, DEPTH, WIDTH);
  localparam SLOT_BITS = $clog2(FOLD);
  localparam SLOT_WIDTH = (FOLD > 1) ? SLOT_BITS : 1;
  localparam MACRO_WORDS = (DEPTH + FOLD - 1) / FOLD;
  localparam ROWS = (MACRO_WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (FOLD * WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;
  localparam FULL_ADDR_WIDTH = SLOT_BITS + MACRO_ADDR_WIDTH + ROW_WIDTH;

`else

  localparam USE_MACRO = 0;

`endif

  generate
    if (USE_MACRO == 0 && WRITE_STAGE == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;
    end

    if (USE_MACRO == 0 && WRITE_STAGE != 0) begin : g_staged_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;
      reg write_s1;
      reg [ADDR_WIDTH-1:0] waddr_s1;
      reg [WIDTH-1:0] wdata_s1;

      // Delay the write as the macro rows do
      // write_s1 is loaded on every edge, so it needs no reset.
      always @(posedge clk) begin
        write_s1 <= we;
        waddr_s1 <= waddr;
        wdata_s1 <= wdata;
      end

      always @(posedge clk) begin
        if (write_s1) begin
          mem[waddr_s1] <= wdata_s1;
        end
        if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;
    end

`ifdef FTD_ASAP7_MACROS
    if (USE_MACRO != 0) begin : g_macro
      wire [FULL_ADDR_WIDTH-1:0] read_full_addr;
      wire [FULL_ADDR_WIDTH-1:0] write_full_addr;
      wire [MACRO_ADDR_WIDTH-1:0] read_word;
      wire [MACRO_ADDR_WIDTH-1:0] write_word;
      wire [ROW_WIDTH-1:0] read_row;
      wire [ROW_WIDTH-1:0] write_row;
      wire [SLOT_WIDTH-1:0] read_slot;
      wire [SLOT_WIDTH-1:0] write_slot;
      wire [FOLD-1:0] write_slots;
      wire [ROWS-1:0] rows_read;
      wire [PAD_WIDTH-1:0] row_rdata[0:ROWS-1];
      reg [PAD_WIDTH-1:0] selected_rdata;
      wire [WIDTH-1:0] slot_rdata;
      reg read_s1;
      reg [ROWS-1:0] read_rows_s1;
      reg [SLOT_WIDTH-1:0] read_slot_s1;
      reg [WIDTH-1:0] hold_rdata;
      integer select_row;

      // Size both addresses to slot, macro word and row
      if (ADDR_WIDTH >= FULL_ADDR_WIDTH) begin : g_addr_trim
        assign read_full_addr  = raddr[FULL_ADDR_WIDTH-1:0];
        assign write_full_addr = waddr[FULL_ADDR_WIDTH-1:0];
      end else begin : g_addr_extend
        assign read_full_addr  = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, raddr};
        assign write_full_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, waddr};
      end

      assign read_word  = read_full_addr[SLOT_BITS+MACRO_ADDR_WIDTH-1:SLOT_BITS];
      assign write_word = write_full_addr[SLOT_BITS+MACRO_ADDR_WIDTH-1:SLOT_BITS];
      assign read_row   = read_full_addr[FULL_ADDR_WIDTH-1:SLOT_BITS+MACRO_ADDR_WIDTH];
      assign write_row  = write_full_addr[FULL_ADDR_WIDTH-1:SLOT_BITS+MACRO_ADDR_WIDTH];

      if (FOLD > 1) begin : g_slot
        assign read_slot  = read_full_addr[SLOT_BITS-1:0];
        assign write_slot = write_full_addr[SLOT_BITS-1:0];
      end else begin : g_no_slot
        assign read_slot  = 1'b0;
        assign write_slot = 1'b0;
      end

      // Decode the write slot
      genvar slot;
      for (slot = 0; slot < FOLD; slot = slot + 1) begin : g_lane
        localparam [SLOT_WIDTH-1:0] SLOT_ID = slot;

        assign write_slots[slot] = (write_slot == SLOT_ID);
      end

      // Tile the macros
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_ID = row;
        wire row_read;
        wire row_write;
        wire tile_write;
        wire [MACRO_ADDR_WIDTH-1:0] tile_word;
        wire [FOLD-1:0] tile_slots;
        wire [WIDTH-1:0] tile_data;
        wire [PAD_WIDTH-1:0] row_wdata;
        wire [PAD_WIDTH-1:0] row_wmask;

        assign row_read = re && (read_row == ROW_ID);
        assign row_write = we && (write_row == ROW_ID);
        assign rows_read[row] = row_read;

        if (WRITE_STAGE != 0) begin : g_stage
          reg row_write_s1;
          reg [MACRO_ADDR_WIDTH-1:0] row_word_s1;
          reg [FOLD-1:0] row_slots_s1;
          reg [WIDTH-1:0] row_data_s1;

          // Register the write beside the row
          // Word, slots and data are cleared in a cycle without a write to the
          // row, because synthesis would otherwise merge the registers of all
          // rows into one. They load on every edge, so they need no reset.
          always @(posedge clk) begin
            row_write_s1 <= row_write;
            row_word_s1  <= write_word & {MACRO_ADDR_WIDTH{row_write}};
            row_slots_s1 <= write_slots & {FOLD{row_write}};
            row_data_s1  <= wdata & {WIDTH{row_write}};
          end

          assign tile_write = row_write_s1;
          assign tile_word  = row_word_s1;
          assign tile_slots = row_slots_s1;
          assign tile_data  = row_data_s1;
        end else begin : g_direct
          assign tile_write = row_write;
          assign tile_word  = write_word;
          assign tile_slots = write_slots;
          assign tile_data  = wdata;
        end

        // Replicate the data into every slot and mask all but one
        for (slot = 0; slot < FOLD; slot = slot + 1) begin : g_lane
          assign row_wdata[slot*WIDTH+:WIDTH] = tile_data;
          assign row_wmask[slot*WIDTH+:WIDTH] = {WIDTH{tile_slots[slot]}};
        end

        if (PAD_WIDTH > FOLD * WIDTH) begin : g_pad
          assign row_wdata[PAD_WIDTH-1:FOLD*WIDTH] = {(PAD_WIDTH - FOLD * WIDTH) {1'b0}};
          assign row_wmask[PAD_WIDTH-1:FOLD*WIDTH] = {(PAD_WIDTH - FOLD * WIDTH) {1'b0}};
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (MACRO == FAKEREGFILE_128X64) begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(tile_write),
                .raddr_in(read_word),
                .waddr_in(tile_word),
                .wdata_in(row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata_out(tile_rdata)
            );
          end else if (MACRO == FAKEREGFILE_64X64) begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(tile_write),
                .raddr_in(read_word),
                .waddr_in(tile_word),
                .wdata_in(row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata_out(tile_rdata)
            );
          end else if (MACRO == FAKEREGFILE_32X46) begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(tile_write),
                .raddr_in(read_word),
                .waddr_in(tile_word),
                .wdata_in(row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata_out(tile_rdata)
            );
          end

          assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      // Track the row and slot of the last read
      // The row is kept one-hot so that no select line fans out to every row.
      // read_s1 is loaded on every edge, so it needs no reset.
      always @(posedge clk) begin
        read_s1 <= re;
        read_rows_s1 <= rows_read;
        if (re) begin
          read_slot_s1 <= read_slot;
        end
      end

      // Select the row and slot and hold the word
      // The macro output is not defined after a cycle without a read, so the
      // wrapper keeps its own copy of the last word read.
      always @(*) begin
        selected_rdata = {PAD_WIDTH{1'b0}};
        for (select_row = 0; select_row < ROWS; select_row = select_row + 1) begin
          selected_rdata = selected_rdata |
              (row_rdata[select_row] & {PAD_WIDTH{read_rows_s1[select_row]}});
        end
      end

      assign slot_rdata = selected_rdata[read_slot_s1*WIDTH+:WIDTH];

      always @(posedge clk) begin
        if (read_s1) begin
          hold_rdata <= slot_rdata;
        end
      end

      assign rdata = read_s1 ? slot_rdata : hold_rdata;
    end
`endif
  endgenerate

endmodule
