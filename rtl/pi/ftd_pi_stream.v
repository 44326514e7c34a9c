// Permutation prefetch stream of one engine

module ftd_pi_stream #(
    parameter RADIX = 2,
    parameter SLOTS = 2
) (
    clk,
    rst_n,
    first_words,
    last_words,
    last_positions,
    slot_select,
    restart,
    flush,
    fetch_request,
    fetch_grant,
    fetch_word,
    fetch_last,
    fetch_epoch,
    return_any,
    return_epoch,
    return_last,
    return_err,
    return_data,
    addr_valid,
    addr_ready,
    addr_data,
    addr_err
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam integer STEPS = RADIX / 2;
  localparam integer FIFO_WORDS = (RADIX == 4) ? FTD_R4_PI_FIFO_WORDS : FTD_PI_FIFO_WORDS;
  localparam integer PTR_W = (FIFO_WORDS > 1) ? $clog2(FIFO_WORDS) : 1;
  localparam integer COUNT_W = $clog2(FIFO_WORDS + 1);
  localparam integer ENTRY_W = FTD_PI_DATA_W + 2;
  localparam integer ENTRY_ERR = FTD_PI_DATA_W;
  localparam integer ENTRY_LAST = FTD_PI_DATA_W + 1;
  localparam [COUNT_W-1:0] FIFO_FULL = FIFO_WORDS[COUNT_W-1:0];
  localparam integer SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam [FTD_PI_SLOT_W-1:0] POSITION_END = {FTD_PI_SLOT_W{1'b1}};
  localparam [FTD_PI_SLOT_W-1:0] POSITION_STEP = STEPS[FTD_PI_SLOT_W-1:0];
  localparam [FTD_PI_SLOT_W-1:0] PAIR_MASK = POSITION_STEP - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire [SLOTS*FTD_PI_ADDR_W-1:0] first_words;
  input wire [SLOTS*FTD_PI_ADDR_W-1:0] last_words;
  input wire [SLOTS*FTD_PI_SLOT_W-1:0] last_positions;
  input wire [SLOT_W-1:0] slot_select;
  input wire restart;
  input wire flush;
  output wire fetch_request;
  input wire fetch_grant;
  output wire [FTD_PI_ADDR_W-1:0] fetch_word;
  output wire fetch_last;
  output wire [FTD_PI_EPOCH_W-1:0] fetch_epoch;
  input wire return_any;
  input wire [FTD_PI_EPOCH_W-1:0] return_epoch;
  input wire return_last;
  input wire return_err;
  input wire [FTD_PI_DATA_W-1:0] return_data;
  output wire addr_valid;
  input wire addr_ready;
  output wire [STEPS*FTD_PI_ENTRY_W-1:0] addr_data;
  output wire [STEPS-1:0] addr_err;

  reg active;
  reg [FTD_PI_EPOCH_W-1:0] epoch;
  reg fetch_more;
  reg [FTD_PI_ADDR_W-1:0] word_index;
  reg [FTD_PI_INFLIGHT_W-1:0] inflight;
  reg [COUNT_W-1:0] count;
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [FTD_PI_SLOT_W-1:0] position;
  reg [SLOT_W-1:0] code_slot;
  reg [ENTRY_W-1:0] entries[0:FIFO_WORDS-1];

  wire [COUNT_W:0] committed;
  wire push;
  wire pop;
  wire take;
  wire [ENTRY_W-1:0] head;
  wire [FTD_PI_SLOT_W-1:0] end_position;
  wire [FTD_PI_ADDR_W-1:0] first_word;
  wire [FTD_PI_ADDR_W-1:0] last_word;
  wire [FTD_PI_SLOT_W-1:0] last_position;

  // Region of the slot taken at the restart
  assign first_word = first_words[slot_select*FTD_PI_ADDR_W+:FTD_PI_ADDR_W];
  assign last_word = last_words[code_slot*FTD_PI_ADDR_W+:FTD_PI_ADDR_W];
  assign last_position = last_positions[code_slot*FTD_PI_SLOT_W+:FTD_PI_SLOT_W];

  // Ask for a word while the FIFO has room for everything in flight
  assign committed = {1'b0, count} + {{(COUNT_W + 1 - FTD_PI_INFLIGHT_W) {1'b0}}, inflight};
  assign fetch_request = active && fetch_more && (committed < {1'b0, FIFO_FULL});
  assign fetch_word = word_index;
  assign fetch_last = (word_index == last_word);
  assign fetch_epoch = epoch;

  // Drop returning words of an older stream
  // A word returns two cycles after its grant, so a restart and a flush in
  // those cycles move the epoch twice and it needs two bits to tell them apart.
  assign push = return_any && active && (return_epoch == epoch) && !restart && !flush;

  // Stream control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      epoch <= {FTD_PI_EPOCH_W{1'b0}};
      fetch_more <= 1'b0;
      word_index <= {FTD_PI_ADDR_W{1'b0}};
      code_slot <= {SLOT_W{1'b0}};
    end else if (restart) begin
      active <= 1'b1;
      epoch <= epoch + 1'b1;
      fetch_more <= 1'b1;
      word_index <= first_word;
      code_slot <= slot_select;
    end else if (flush) begin
      active <= 1'b0;
      epoch <= epoch + 1'b1;
      fetch_more <= 1'b0;
    end else if (fetch_grant) begin
      word_index <= word_index + 1'b1;
      fetch_more <= !fetch_last;
    end
  end

  // Count words granted but not yet returned
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {FTD_PI_INFLIGHT_W{1'b0}};
    end else if (fetch_grant && !return_any) begin
      inflight <= inflight + 1'b1;
    end else if (return_any && !fetch_grant) begin
      inflight <= inflight - 1'b1;
    end
  end

  // Hand out entries of the head word
  // At radix-4 a transfer carries an even position and the one above it, so
  // the word ends with the transfer that holds its last position.
  assign head = entries[read_ptr];
  assign end_position = head[ENTRY_LAST] ? last_position : POSITION_END;
  assign addr_valid = (count != {COUNT_W{1'b0}});
  assign addr_err = {STEPS{head[ENTRY_ERR]}};
  assign addr_data = head[ENTRY_ERR] ? {(STEPS * FTD_PI_ENTRY_W) {1'b0}} :
      head[position*FTD_PI_ENTRY_W+:STEPS*FTD_PI_ENTRY_W];
  assign take = addr_valid && addr_ready;
  assign pop = take && ((position | PAIR_MASK) == (end_position | PAIR_MASK));

  // FIFO pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
      write_ptr <= {PTR_W{1'b0}};
      read_ptr <= {PTR_W{1'b0}};
      position <= {FTD_PI_SLOT_W{1'b0}};
    end else if (restart || flush) begin
      count <= {COUNT_W{1'b0}};
      write_ptr <= {PTR_W{1'b0}};
      read_ptr <= {PTR_W{1'b0}};
      position <= {FTD_PI_SLOT_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
      if (pop) begin
        position <= {FTD_PI_SLOT_W{1'b0}};
      end else if (take) begin
        position <= position + POSITION_STEP;
      end
    end
  end

  // Store a returned word
  always @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= {return_last, return_err, return_data};
    end
  end

endmodule
