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

  // Choose the tiling among the register files
  localparam TILING = tiling_choice(0, DEPTH, WIDTH);
  localparam USE_MACRO = (tiling_macro(TILING) != FLOPS_ONLY) ? 1 : 0;
  localparam MACRO = tiling_macro(TILING);
  localparam SLOT_BITS = tiling_fold_bits(TILING);
  localparam FOLD = 1 << SLOT_BITS;
  localparam ROWS = tiling_rows(TILING);
  localparam EXTRA_ROW = tiling_extra_row(TILING);
  localparam MACRO_ROWS = ROWS + EXTRA_ROW;
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam EXTRA_ADDR_WIDTH = $clog2(EXTRA_ROW_DEPTH);
  localparam SLOT_WIDTH = (FOLD > 1) ? SLOT_BITS : 1;
  localparam WIDTH_TAIL = tiling_width_tail(TILING);
  localparam COLS = (WIDTH_TAIL != 0) ? WIDTH / MACRO_WIDTH : (FOLD * WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;
  localparam ROW_WORDS = MACRO_DEPTH * FOLD;
  localparam ROW_INDEXES = (DEPTH + ROW_WORDS - 1) / ROW_WORDS;
  localparam ROW_WIDTH = (ROW_INDEXES > 1) ? $clog2(ROW_INDEXES) : 1;
  localparam FULL_ADDR_WIDTH = SLOT_BITS + MACRO_ADDR_WIDTH + ROW_WIDTH;

  // Split each word between the macros and the width tail
  localparam SLOT_DATA_WIDTH = (WIDTH_TAIL != 0) ? PAD_WIDTH : WIDTH;
  localparam WIDTH_TAIL_BITS = WIDTH - SLOT_DATA_WIDTH;

  // Split the words between the macro rows and the depth tail
  localparam DEPTH_TAIL_BASE = (ROWS * MACRO_DEPTH + EXTRA_ROW * EXTRA_ROW_DEPTH) * FOLD;
  localparam HELD_WORDS = (DEPTH < DEPTH_TAIL_BASE) ? DEPTH : DEPTH_TAIL_BASE;
  localparam DEPTH_TAIL_WORDS = DEPTH - HELD_WORDS;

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
      wire [MACRO_ROWS-1:0] rows_read;
      wire [PAD_WIDTH-1:0] row_rdata[0:MACRO_ROWS-1];
      wire depth_tail_read_s1;
      wire [WIDTH-1:0] depth_tail_rdata;
      wire [PAD_WIDTH-1:0] tail_select;
      reg [PAD_WIDTH-1:0] selected_rdata;
      wire [SLOT_DATA_WIDTH-1:0] slot_rdata;
      wire [WIDTH-1:0] word_rdata;
      reg read_s1;
      reg [MACRO_ROWS-1:0] read_rows_s1;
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
      for (slot = 0; slot < FOLD; slot = slot + 1) begin : g_write_slot
        localparam [SLOT_WIDTH-1:0] SLOT_ID = slot;

        assign write_slots[slot] = (write_slot == SLOT_ID);
      end

      // Tile the macros
      // The extra row of fakeregfile_64x64 takes the lower half of the next
      // row index, so its words follow the full rows without an adder.
      genvar row;
      genvar col;
      for (row = 0; row < MACRO_ROWS; row = row + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_ID = row;
        localparam IS_EXTRA = (row == ROWS) ? 1 : 0;
        localparam ROW_ADDR_WIDTH = (IS_EXTRA != 0) ? EXTRA_ADDR_WIDTH : MACRO_ADDR_WIDTH;
        wire row_read;
        wire row_write;
        wire tile_write;
        wire [ROW_ADDR_WIDTH-1:0] tile_read_word;
        wire [ROW_ADDR_WIDTH-1:0] tile_word;
        wire [FOLD-1:0] tile_slots;
        wire [SLOT_DATA_WIDTH-1:0] tile_data;
        wire [PAD_WIDTH-1:0] row_wdata;
        wire [PAD_WIDTH-1:0] row_wmask;

        if (IS_EXTRA != 0) begin : g_extra_select
          assign row_read  = re && (read_row == ROW_ID) && !read_word[MACRO_ADDR_WIDTH-1];
          assign row_write = we && (write_row == ROW_ID) && !write_word[MACRO_ADDR_WIDTH-1];
        end else begin : g_full_select
          assign row_read  = re && (read_row == ROW_ID);
          assign row_write = we && (write_row == ROW_ID);
        end
        assign rows_read[row] = row_read;
        assign tile_read_word = read_word[ROW_ADDR_WIDTH-1:0];

        if (WRITE_STAGE != 0) begin : g_stage
          reg row_write_s1;
          reg [ROW_ADDR_WIDTH-1:0] row_word_s1;
          reg [FOLD-1:0] row_slots_s1;
          reg [SLOT_DATA_WIDTH-1:0] row_data_s1;

          // Register the write beside the row
          // Word, slots and data are cleared in a cycle without a write to the
          // row, because synthesis would otherwise merge the registers of all
          // rows into one. They load on every edge, so they need no reset.
          always @(posedge clk) begin
            row_write_s1 <= row_write;
            row_word_s1  <= write_word[ROW_ADDR_WIDTH-1:0] & {ROW_ADDR_WIDTH{row_write}};
            row_slots_s1 <= write_slots & {FOLD{row_write}};
            row_data_s1  <= wdata[SLOT_DATA_WIDTH-1:0] & {SLOT_DATA_WIDTH{row_write}};
          end

          assign tile_write = row_write_s1;
          assign tile_word  = row_word_s1;
          assign tile_slots = row_slots_s1;
          assign tile_data  = row_data_s1;
        end else begin : g_direct
          assign tile_write = row_write;
          assign tile_word  = write_word[ROW_ADDR_WIDTH-1:0];
          assign tile_slots = write_slots;
          assign tile_data  = wdata[SLOT_DATA_WIDTH-1:0];
        end

        // Replicate the data into every slot and mask all but one
        for (slot = 0; slot < FOLD; slot = slot + 1) begin : g_lane
          assign row_wdata[slot*SLOT_DATA_WIDTH+:SLOT_DATA_WIDTH] = tile_data;
          assign row_wmask[slot*SLOT_DATA_WIDTH+:SLOT_DATA_WIDTH] = {SLOT_DATA_WIDTH{tile_slots[slot]}};
        end

        if (PAD_WIDTH > FOLD * SLOT_DATA_WIDTH) begin : g_pad
          assign row_wdata[PAD_WIDTH-1:FOLD*SLOT_DATA_WIDTH] = {(PAD_WIDTH - FOLD * SLOT_DATA_WIDTH) {1'b0}};
          assign row_wmask[PAD_WIDTH-1:FOLD*SLOT_DATA_WIDTH] = {(PAD_WIDTH - FOLD * SLOT_DATA_WIDTH) {1'b0}};
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_rdata;

          if (IS_EXTRA != 0) begin : g_fakeregfile_64x64_extra
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(tile_write),
                .raddr_in(tile_read_word),
                .waddr_in(tile_word),
                .wdata_in(row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata_out(tile_rdata)
            );
          end else if (MACRO == FAKEREGFILE_128X64) begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(tile_write),
                .raddr_in(tile_read_word),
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
                .raddr_in(tile_read_word),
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
                .raddr_in(tile_read_word),
                .waddr_in(tile_word),
                .wdata_in(row_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in(row_wmask[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata_out(tile_rdata)
            );
          end

          assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        end
      end

      // Hold the words past the macro rows in a smaller wrapper
      // The tail is tiled by the same rule as the whole array, so a tail too
      // large for flops gets its own row of macros and a smaller tail again.
      // Reads are registered there and only selected beside the macro output
      // in the next cycle. The index drops the constant base, which has its
      // low bits zero, so it costs no adder in practice.
      if (DEPTH_TAIL_WORDS > 0) begin : g_depth_tail
        localparam [FULL_ADDR_WIDTH-1:0] BASE = DEPTH_TAIL_BASE[FULL_ADDR_WIDTH-1:0];
        localparam INDEX_WIDTH = (DEPTH_TAIL_WORDS > 1) ? $clog2(DEPTH_TAIL_WORDS) : 1;
        localparam LAST_WORD = DEPTH_TAIL_WORDS - 1;
        localparam [INDEX_WIDTH-1:0] LAST_INDEX = LAST_WORD[INDEX_WIDTH-1:0];
        wire read_tail;
        wire write_tail;
        wire [INDEX_WIDTH-1:0] read_index;
        wire [INDEX_WIDTH-1:0] write_index;
        wire tail_write;
        wire [INDEX_WIDTH-1:0] tail_index;
        wire [WIDTH-1:0] tail_wdata;
        reg read_tail_s1;

        assign read_tail   = re && (read_full_addr >= BASE);
        assign write_tail  = we && (write_full_addr >= BASE);
        assign read_index  = read_full_addr[INDEX_WIDTH-1:0] - BASE[INDEX_WIDTH-1:0];
        assign write_index = write_full_addr[INDEX_WIDTH-1:0] - BASE[INDEX_WIDTH-1:0];

        // Delay the write as the macro rows do
        if (WRITE_STAGE != 0) begin : g_stage
          reg write_s1;
          reg [INDEX_WIDTH-1:0] index_s1;
          reg [WIDTH-1:0] data_s1;

          // write_s1 is loaded on every edge, so it needs no reset.
          always @(posedge clk) begin
            write_s1 <= write_tail;
            index_s1 <= write_index;
            data_s1  <= wdata;
          end

          // Drop a write past the tail's last word
          // The stage holds no reset, so in the first cycle after power-up it
          // can hold a write to any index, and the tail wrapper must only see
          // its own words.
          if (DEPTH_TAIL_WORDS < (1 << INDEX_WIDTH)) begin : g_guard
            assign tail_write = write_s1 && (index_s1 <= LAST_INDEX);
          end else begin : g_full
            assign tail_write = write_s1;
          end
          assign tail_index = index_s1;
          assign tail_wdata = data_s1;
        end else begin : g_direct
          assign tail_write = write_tail;
          assign tail_index = write_index;
          assign tail_wdata = wdata;
        end

        // The write is already delayed here, so the tail wrapper takes it as
        // it comes.
        ftd_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(DEPTH_TAIL_WORDS),
            .ADDR_WIDTH(INDEX_WIDTH),
            .WRITE_STAGE(0)
        ) u_tail (
            .clk(clk),
            .re(read_tail),
            .raddr(read_index),
            .rdata(depth_tail_rdata),
            .we(tail_write),
            .waddr(tail_index),
            .wdata(tail_wdata)
        );

        // read_tail_s1 is loaded on every edge, so it needs no reset.
        always @(posedge clk) begin
          read_tail_s1 <= read_tail;
        end

        assign depth_tail_read_s1 = read_tail_s1;
      end else begin : g_no_depth_tail
        assign depth_tail_read_s1 = 1'b0;
        assign depth_tail_rdata   = {WIDTH{1'b0}};
      end

      // Place a tail word in every slot, so the slot select passes it on
      for (slot = 0; slot < FOLD; slot = slot + 1) begin : g_tail_lane
        assign tail_select[slot*SLOT_DATA_WIDTH+:SLOT_DATA_WIDTH] =
            depth_tail_rdata[SLOT_DATA_WIDTH-1:0] & {SLOT_DATA_WIDTH{depth_tail_read_s1}};
      end

      if (PAD_WIDTH > FOLD * SLOT_DATA_WIDTH) begin : g_tail_pad
        assign tail_select[PAD_WIDTH-1:FOLD*SLOT_DATA_WIDTH] = {(PAD_WIDTH - FOLD * SLOT_DATA_WIDTH) {1'b0}};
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

      // Select the row and slot
      always @(*) begin
        selected_rdata = tail_select;
        for (select_row = 0; select_row < MACRO_ROWS; select_row = select_row + 1) begin
          selected_rdata = selected_rdata |
              (row_rdata[select_row] & {PAD_WIDTH{read_rows_s1[select_row]}});
        end
      end

      assign slot_rdata = selected_rdata[read_slot_s1*SLOT_DATA_WIDTH+:SLOT_DATA_WIDTH];

      // Keep the last bits of each word in flops beside the macro rows
      if (WIDTH_TAIL_BITS > 0) begin : g_width_tail
        localparam INDEX_WIDTH = (HELD_WORDS > 1) ? $clog2(HELD_WORDS) : 1;
        localparam PART_BITS = tail_part_bits(HELD_WORDS, WIDTH_TAIL_BITS);
        localparam PARTS = (WIDTH_TAIL_BITS + PART_BITS - 1) / PART_BITS;
        wire read_held;
        wire write_held;
        wire tail_write;
        wire [INDEX_WIDTH-1:0] tail_index;
        wire [WIDTH_TAIL_BITS-1:0] tail_wdata;
        wire [WIDTH_TAIL_BITS-1:0] tail_rdata;

        if (DEPTH_TAIL_WORDS > 0) begin : g_held
          localparam [FULL_ADDR_WIDTH-1:0] HELD_END = HELD_WORDS[FULL_ADDR_WIDTH-1:0];

          assign read_held  = re && (read_full_addr < HELD_END);
          assign write_held = we && (write_full_addr < HELD_END);
        end else begin : g_all_held
          assign read_held  = re;
          assign write_held = we;
        end

        // Delay the write as the macro rows do
        if (WRITE_STAGE != 0) begin : g_stage
          reg write_s1;
          reg [INDEX_WIDTH-1:0] index_s1;
          reg [WIDTH_TAIL_BITS-1:0] data_s1;

          // write_s1 is loaded on every edge, so it needs no reset.
          always @(posedge clk) begin
            write_s1 <= write_held;
            index_s1 <= write_full_addr[INDEX_WIDTH-1:0];
            data_s1  <= wdata[WIDTH-1:SLOT_DATA_WIDTH];
          end

          assign tail_write = write_s1;
          assign tail_index = index_s1;
          assign tail_wdata = data_s1;
        end else begin : g_direct
          assign tail_write = write_held;
          assign tail_index = write_full_addr[INDEX_WIDTH-1:0];
          assign tail_wdata = wdata[WIDTH-1:SLOT_DATA_WIDTH];
        end

        // Split the tail by bit columns into arrays the flow accepts
        genvar part;
        for (part = 0; part < PARTS; part = part + 1) begin : g_part
          localparam LOW = part * PART_BITS;
          localparam BITS = (WIDTH_TAIL_BITS - LOW < PART_BITS) ? WIDTH_TAIL_BITS - LOW : PART_BITS;
          reg [BITS-1:0] width_tail [0:HELD_WORDS-1];
          reg [BITS-1:0] part_rdata;

          always @(posedge clk) begin
            if (tail_write) begin
              width_tail[tail_index] <= tail_wdata[LOW+:BITS];
            end
            if (read_held) begin
              part_rdata <= width_tail[read_full_addr[INDEX_WIDTH-1:0]];
            end
          end

          assign tail_rdata[LOW+:BITS] = part_rdata;
        end

        // Take the last bits from the depth tail after a read there
        assign word_rdata = {
          depth_tail_read_s1 ? depth_tail_rdata[WIDTH-1:SLOT_DATA_WIDTH] : tail_rdata, slot_rdata
        };
      end else begin : g_no_width_tail
        assign word_rdata = slot_rdata;
      end

      // Hold the word
      // The macro output is not defined after a cycle without a read, so the
      // wrapper keeps its own copy of the last word read.
      always @(posedge clk) begin
        if (read_s1) begin
          hold_rdata <= word_rdata;
        end
      end

      assign rdata = read_s1 ? word_rdata : hold_rdata;
    end
`endif
  endgenerate

endmodule
