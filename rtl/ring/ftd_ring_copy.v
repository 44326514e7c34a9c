// Ring copy-out

module ftd_ring_copy #(
    parameter ENGINES = 4,
    parameter RADIX   = 2,
    parameter WORDS   = 13690
) (
    clk,
    rst_n,
    start,
    start_len,
    start_word,
    start_lane,
    start_invert,
    start_engine,
    busy,
    ram_re,
    ram_raddr,
    ram_rdata,
    ftd_ring_copy_valid,
    ftd_ring_copy_data,
    ftd_ring_copy_first,
    ftd_ring_copy_last,
    ftd_ring_copy_engine
);

  `include "ftd_defs.vh"
  `include "ftd_plumb_defs.vh"
  `include "ftd_radix4_defs.vh"

  // Ring word
  localparam integer RING_LANES = (RADIX == 4) ? FTD_R4_LANES : FTD_RING_LANES;
  localparam integer LANE_W = $clog2(RING_LANES);
  localparam integer WORD_W = (RADIX == 4) ? FTD_R4_WORD_W : FTD_RING_WORD_W;
  localparam integer ADDR_W = (RADIX == 4) ? FTD_R4_RING_ADDR_W : FTD_RING_ADDR_W;
  localparam integer BEATS_W = FTD_CW_W - LANE_W;

  localparam integer LAST_WORD_INT = WORDS - 1;
  localparam [ADDR_W-1:0] LAST_WORD = LAST_WORD_INT[ADDR_W-1:0];
  localparam [BEATS_W-1:0] BEAT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [FTD_CW_W-1:0] start_len;
  input wire [ADDR_W-1:0] start_word;
  input wire [LANE_W-1:0] start_lane;
  input wire start_invert;
  input wire [ENGINES-1:0] start_engine;
  output reg busy;
  output wire ram_re;
  output wire [ADDR_W-1:0] ram_raddr;
  input wire [WORD_W-1:0] ram_rdata;
  output reg ftd_ring_copy_valid;
  output reg [WORD_W-1:0] ftd_ring_copy_data;
  output reg ftd_ring_copy_first;
  output reg ftd_ring_copy_last;
  output reg [ENGINES-1:0] ftd_ring_copy_engine;

  // Frame being copied
  reg reading;
  reg [ADDR_W-1:0] read_addr;
  reg [BEATS_W-1:0] read_index;
  reg [BEATS_W-1:0] beats;
  reg [LANE_W-1:0] lane;
  reg [LANE_W-1:0] tail_lanes;
  reg invert;
  reg [ENGINES-1:0] engine;
  wire [BEATS_W-1:0] beats_next;
  wire read_last;

  // Realignment
  reg word_valid_s1;
  reg word_first_s1;
  reg word_second_s1;
  reg word_last_s1;
  reg [WORD_W-1:0] prev_word;
  wire [2*WORD_W-1:0] word_pair;
  reg beat_valid_s2;
  reg beat_first_s2;
  reg beat_last_s2;
  reg [WORD_W-1:0] beat_s2;
  reg [WORD_W-1:0] beat_out;

  // Latch the frame
  assign beats_next = start_len[FTD_CW_W-1:LANE_W] +
      {{(BEATS_W - 1) {1'b0}}, (start_len[LANE_W-1:0] != {LANE_W{1'b0}})};
  assign read_last = (read_index == beats);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      reading <= 1'b0;
    end else begin
      if (start) begin
        busy <= 1'b1;
        reading <= 1'b1;
      end else begin
        if (beat_valid_s2 && beat_last_s2) begin
          busy <= 1'b0;
        end
        if (reading && read_last) begin
          reading <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      beats <= beats_next;
      tail_lanes <= start_len[LANE_W-1:0];
      lane <= start_lane;
      invert <= start_invert;
      engine <= start_engine;
    end
  end

  // Read one word past the last beat
  // Beat j takes words j and j + 1, so every frame reads beats + 1 words and
  // the lanes of the extra word past the codeword are cleared below.
  always @(posedge clk) begin
    if (start) begin
      read_addr  <= start_word;
      read_index <= {BEATS_W{1'b0}};
    end else if (reading) begin
      read_addr  <= (read_addr == LAST_WORD) ? {ADDR_W{1'b0}} : read_addr + 1'b1;
      read_index <= read_index + 1'b1;
    end
  end

  assign ram_re = reading;
  assign ram_raddr = read_addr;

  // Track the word coming out of the RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s1  <= 1'b0;
      word_first_s1  <= 1'b0;
      word_second_s1 <= 1'b0;
      word_last_s1   <= 1'b0;
    end else begin
      word_valid_s1  <= reading;
      word_first_s1  <= reading && (read_index == {BEATS_W{1'b0}});
      word_second_s1 <= reading && (read_index == BEAT_ONE);
      word_last_s1   <= reading && read_last;
    end
  end

  always @(posedge clk) begin
    if (word_valid_s1) begin
      prev_word <= ram_rdata;
    end
  end

  // Shift the word pair by the start lane
  assign word_pair = {ram_rdata, prev_word};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      beat_first_s2 <= 1'b0;
      beat_last_s2  <= 1'b0;
    end else begin
      beat_valid_s2 <= word_valid_s1 && !word_first_s1;
      beat_first_s2 <= word_second_s1;
      beat_last_s2  <= word_last_s1;
    end
  end

  always @(posedge clk) begin
    if (word_valid_s1) begin
      beat_s2 <= word_pair[lane*FTD_LLR_W+:WORD_W];
    end
  end

  // Apply polarity and clear lanes past the codeword
  integer index;

  always @(*) begin
    for (index = 0; index < RING_LANES; index = index + 1) begin
      if (beat_last_s2 && (tail_lanes != {LANE_W{1'b0}}) && (index >= tail_lanes)) begin
        beat_out[index*FTD_LLR_W+:FTD_LLR_W] = {FTD_LLR_W{1'b0}};
      end else if (invert) begin
        beat_out[index*FTD_LLR_W+:FTD_LLR_W] = -beat_s2[index*FTD_LLR_W+:FTD_LLR_W];
      end else begin
        beat_out[index*FTD_LLR_W+:FTD_LLR_W] = beat_s2[index*FTD_LLR_W+:FTD_LLR_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_ring_copy_valid  <= 1'b0;
      ftd_ring_copy_first  <= 1'b0;
      ftd_ring_copy_last   <= 1'b0;
      ftd_ring_copy_engine <= {ENGINES{1'b0}};
    end else begin
      ftd_ring_copy_valid  <= beat_valid_s2;
      ftd_ring_copy_first  <= beat_valid_s2 && beat_first_s2;
      ftd_ring_copy_last   <= beat_valid_s2 && beat_last_s2;
      ftd_ring_copy_engine <= beat_valid_s2 ? engine : {ENGINES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (beat_valid_s2) begin
      ftd_ring_copy_data <= beat_out;
    end
  end

endmodule
