// Shared permutation table

module ftd_pi #(
    parameter ENGINES = 4,
    parameter RADIX   = 2
) (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_csr_pi_base,
    ftd_eng_slot,
    ftd_csr_pi_load_valid,
    ftd_csr_pi_load_index,
    ftd_csr_pi_load_data,
    ftd_csr_pi_commit,
    ftd_pi_load_done,
    ftd_csr_pi_inject,
    ftd_csr_pi_rd_valid,
    ftd_csr_pi_rd_index,
    ftd_pi_rd_done,
    ftd_pi_rd_data,
    ftd_pi_rd_flags,
    ftd_seq_pi_restart,
    ftd_seq_pi_flush,
    ftd_pi_addr_valid,
    ftd_pi_addr_ready,
    ftd_pi_addr_data,
    ftd_pi_addr_err,
    ftd_pi_ecc_corr,
    ftd_pi_ecc_uncorr
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam integer STEPS = RADIX / 2;
  localparam integer SLOTS = 2;
  localparam integer ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam integer REQUESTERS = ENGINES + 1;
  localparam integer REGISTER_PORT = ENGINES;
  localparam [FTD_PI_SLOT_W-1:0] POSITION_END = {FTD_PI_SLOT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  input wire [SLOTS*FTD_PI_ADDR_W-1:0] ftd_csr_pi_base;
  input wire [ENGINES-1:0] ftd_eng_slot;
  input wire ftd_csr_pi_load_valid;
  input wire [FTD_N_W-1:0] ftd_csr_pi_load_index;
  input wire [FTD_PI_ENTRY_W-1:0] ftd_csr_pi_load_data;
  input wire ftd_csr_pi_commit;
  output reg ftd_pi_load_done;
  input wire [FTD_PI_INJECT_W-1:0] ftd_csr_pi_inject;
  input wire ftd_csr_pi_rd_valid;
  input wire [FTD_N_W-1:0] ftd_csr_pi_rd_index;
  output reg ftd_pi_rd_done;
  output reg [FTD_PI_ENTRY_W-1:0] ftd_pi_rd_data;
  output reg [FTD_PI_FLAGS_W-1:0] ftd_pi_rd_flags;
  input wire [ENGINES-1:0] ftd_seq_pi_restart;
  input wire [ENGINES-1:0] ftd_seq_pi_flush;
  output wire [ENGINES-1:0] ftd_pi_addr_valid;
  input wire [ENGINES-1:0] ftd_pi_addr_ready;
  output wire [ENGINES*STEPS*FTD_PI_ENTRY_W-1:0] ftd_pi_addr_data;
  output wire [ENGINES*STEPS-1:0] ftd_pi_addr_err;
  output reg ftd_pi_ecc_corr;
  output reg ftd_pi_ecc_uncorr;

  // Load staging and write buffer
  reg [FTD_PI_DATA_W-1:0] stage_data;
  reg [FTD_PI_ADDR_W-1:0] stage_word;
  reg write_pending;
  reg [FTD_PI_ADDR_W-1:0] write_word;
  reg [FTD_PI_CODE_W-1:0] write_code;
  wire [FTD_PI_SLOT_W-1:0] load_position;
  wire [FTD_PI_DATA_W-1:0] merged_data;
  wire [FTD_PI_ADDR_W-1:0] merged_word;
  wire write_trigger;
  wire [FTD_PI_SYN_W-1:0] write_check;
  wire [FTD_PI_CODE_W-1:0] clean_code;
  wire [FTD_PI_CODE_W-1:0] inject_mask;

  // Register read request
  reg read_pending;
  reg [FTD_N_W-1:0] read_index;

  // Region of each slot
  wire [SLOTS*FTD_PI_ADDR_W-1:0] last_words;
  wire [SLOTS*FTD_PI_SLOT_W-1:0] last_positions;

  // Port arbitration
  reg [REQUESTERS-1:0] rr_mask;
  reg [ENGINE_W-1:0] grant_engine;
  integer engine_index;
  wire [REQUESTERS-1:0] port_request;
  wire [REQUESTERS-1:0] masked_request;
  wire [REQUESTERS-1:0] pick;
  wire [REQUESTERS-1:0] grant_onehot;
  wire [REQUESTERS-1:0] grant_and_below;
  wire grant_found;
  wire register_request;
  wire register_grant;
  wire store_grant;
  wire [ENGINES-1:0] fetch_request;
  wire [ENGINES-1:0] fetch_grant;
  wire [ENGINES*FTD_PI_ADDR_W-1:0] fetch_word;
  wire [ENGINES-1:0] fetch_last;
  wire [ENGINES*FTD_PI_EPOCH_W-1:0] fetch_epoch;
  wire ram_en;
  wire ram_we;
  wire [FTD_PI_ADDR_W-1:0] ram_addr;
  wire [FTD_PI_CODE_W-1:0] ram_rdata;

  // Read pipeline
  reg read_s1;
  reg csr_s1;
  reg [ENGINE_W-1:0] engine_s1;
  reg [FTD_PI_EPOCH_W-1:0] epoch_s1;
  reg last_s1;
  reg [FTD_PI_SLOT_W-1:0] position_s1;
  reg read_s2;
  reg csr_s2;
  reg [ENGINE_W-1:0] engine_s2;
  reg [FTD_PI_EPOCH_W-1:0] epoch_s2;
  reg last_s2;
  reg [FTD_PI_SLOT_W-1:0] position_s2;
  reg [FTD_PI_DATA_W-1:0] data_s2;
  reg [FTD_PI_SYN_W-1:0] syndrome_s2;
  reg parity_error_s2;
  wire [FTD_PI_SYN_W-1:0] read_check_s1;
  wire [FTD_PI_DATA_W-1:0] fixed_s2;
  wire corrected_s2;
  wire uncorrectable_s2;

  // Merge the entry being loaded into the staged word
  assign load_position = ftd_csr_pi_load_index[FTD_PI_SLOT_W-1:0];
  assign merged_word = ftd_csr_pi_load_valid ? ftd_csr_pi_load_index[FTD_N_W-1:FTD_PI_SLOT_W] : stage_word;

  genvar position;
  generate
    for (position = 0; position < FTD_PI_PER_WORD; position = position + 1) begin : g_merge
      assign merged_data[position*FTD_PI_ENTRY_W+:FTD_PI_ENTRY_W] =
          (ftd_csr_pi_load_valid && (load_position == position)) ?
          ftd_csr_pi_load_data : stage_data[position*FTD_PI_ENTRY_W+:FTD_PI_ENTRY_W];
    end
  endgenerate

  assign write_trigger = (ftd_csr_pi_load_valid && (load_position == POSITION_END)) || ftd_csr_pi_commit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_data <= {FTD_PI_DATA_W{1'b0}};
      stage_word <= {FTD_PI_ADDR_W{1'b0}};
    end else if (ftd_csr_pi_load_valid) begin
      stage_data <= merged_data;
      stage_word <= merged_word;
    end
  end

  // Encode, then invert the bits named by the injection field
  ftd_pi_ecc_check u_write_check (
      .data (merged_data),
      .check(write_check)
  );

  assign clean_code = {^{merged_data, write_check}, write_check, merged_data};

  genvar code_index;
  generate
    for (code_index = 0; code_index < FTD_PI_CODE_W; code_index = code_index + 1) begin : g_inject
      assign inject_mask[code_index] =
          (ftd_csr_pi_inject[FTD_PI_INJECT_A_EN] &&
           (ftd_csr_pi_inject[FTD_PI_INJECT_A_LSB+:FTD_PI_BIT_W] == code_index)) ^
          (ftd_csr_pi_inject[FTD_PI_INJECT_B_EN] &&
           (ftd_csr_pi_inject[FTD_PI_INJECT_B_LSB+:FTD_PI_BIT_W] == code_index));
    end
  endgenerate

  // Hold the word until the port is granted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending <= 1'b0;
    end else if (write_trigger) begin
      write_pending <= 1'b1;
    end else if (store_grant) begin
      write_pending <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (write_trigger) begin
      write_word <= merged_word;
      write_code <= clean_code ^ inject_mask;
    end
  end

  // Hold a register read until the port is granted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_index   <= {FTD_N_W{1'b0}};
    end else if (ftd_csr_pi_rd_valid) begin
      read_pending <= 1'b1;
      read_index   <= ftd_csr_pi_rd_index;
    end else if (register_grant) begin
      read_pending <= 1'b0;
    end
  end

  // Report a load once it is staged or its word is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_pi_load_done <= 1'b0;
    end else begin
      ftd_pi_load_done <= (ftd_csr_pi_load_valid && !write_trigger) || store_grant;
    end
  end

  // Last word and position of each region
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_region
      reg [FTD_PI_ADDR_W-1:0] last_word;
      reg [FTD_PI_SLOT_W-1:0] last_position;
      wire [FTD_N_W-1:0] last_index;

      assign last_index = ftd_csr_n[slot*FTD_N_W+:FTD_N_W] - 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_word <= {FTD_PI_ADDR_W{1'b0}};
          last_position <= {FTD_PI_SLOT_W{1'b0}};
        end else begin
          last_word <= ftd_csr_pi_base[slot*FTD_PI_ADDR_W+:FTD_PI_ADDR_W] +
              last_index[FTD_N_W-1:FTD_PI_SLOT_W];
          last_position <= last_index[FTD_PI_SLOT_W-1:0];
        end
      end

      assign last_words[slot*FTD_PI_ADDR_W+:FTD_PI_ADDR_W] = last_word;
      assign last_positions[slot*FTD_PI_SLOT_W+:FTD_PI_SLOT_W] = last_position;
    end
  endgenerate

  // Grant the lowest requester above the last grant, else the lowest one
  // The register port is the highest requester, so every requester waits at
  // most one grant of each other one, and with no register access pending
  // the engines see the round robin they would see alone.
  assign register_request = write_pending || read_pending;
  assign port_request = {register_request, fetch_request};
  assign masked_request = port_request & rr_mask;
  assign pick = (|masked_request) ? masked_request : port_request;
  assign grant_onehot = pick & ~(pick - 1'b1);
  assign grant_found = |port_request;
  assign grant_and_below = grant_onehot | (grant_onehot - 1'b1);

  always @(*) begin
    grant_engine = {ENGINE_W{1'b0}};
    for (engine_index = 0; engine_index < ENGINES; engine_index = engine_index + 1) begin
      if (grant_onehot[engine_index]) begin
        grant_engine = engine_index[ENGINE_W-1:0];
      end
    end
  end

  assign register_grant = grant_onehot[REGISTER_PORT];
  assign store_grant = register_grant && !read_pending;
  assign fetch_grant = grant_onehot[ENGINES-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_mask <= {REQUESTERS{1'b0}};
    end else if (grant_found) begin
      rr_mask <= ~grant_and_below;
    end
  end

  // Drive the single port
  assign ram_en = grant_found;
  assign ram_we = store_grant;
  assign ram_addr = !register_grant ? fetch_word[grant_engine*FTD_PI_ADDR_W+:FTD_PI_ADDR_W] :
      read_pending ? read_index[FTD_N_W-1:FTD_PI_SLOT_W] : write_word;

  ftd_ram_sp #(
      .WIDTH(FTD_PI_CODE_W),
      .DEPTH(FTD_PI_WORDS),
      .ADDR_WIDTH(FTD_PI_ADDR_W)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(write_code),
      .rdata(ram_rdata)
  );

  // Tag each read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_s2 <= 1'b0;
    end else begin
      read_s1 <= ram_en && !ram_we;
      read_s2 <= read_s1;
    end
  end

  always @(posedge clk) begin
    csr_s1 <= register_grant;
    engine_s1 <= grant_engine;
    epoch_s1 <= fetch_epoch[grant_engine*FTD_PI_EPOCH_W+:FTD_PI_EPOCH_W];
    last_s1 <= fetch_last[grant_engine];
    position_s1 <= read_index[FTD_PI_SLOT_W-1:0];
  end

  // Compute the syndrome of the word read
  ftd_pi_ecc_check u_read_check (
      .data (ram_rdata[FTD_PI_DATA_W-1:0]),
      .check(read_check_s1)
  );

  always @(posedge clk) begin
    csr_s2 <= csr_s1;
    engine_s2 <= engine_s1;
    epoch_s2 <= epoch_s1;
    last_s2 <= last_s1;
    position_s2 <= position_s1;
    data_s2 <= ram_rdata[FTD_PI_DATA_W-1:0];
    syndrome_s2 <= read_check_s1 ^ ram_rdata[FTD_PI_CHECK_LSB+:FTD_PI_SYN_W];
    parity_error_s2 <= ^ram_rdata;
  end

  // Correct and classify
  ftd_pi_ecc_fix u_fix (
      .data(data_s2),
      .syndrome(syndrome_s2),
      .parity_error(parity_error_s2),
      .fixed(fixed_s2),
      .corrected(corrected_s2),
      .uncorrectable(uncorrectable_s2)
  );

  // Register read result and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_pi_rd_done <= 1'b0;
      ftd_pi_rd_data <= {FTD_PI_ENTRY_W{1'b0}};
      ftd_pi_rd_flags <= {FTD_PI_FLAGS_W{1'b0}};
      ftd_pi_ecc_corr <= 1'b0;
      ftd_pi_ecc_uncorr <= 1'b0;
    end else begin
      ftd_pi_rd_done <= read_s2 && csr_s2;
      if (read_s2 && csr_s2) begin
        ftd_pi_rd_data  <= fixed_s2[position_s2*FTD_PI_ENTRY_W+:FTD_PI_ENTRY_W];
        ftd_pi_rd_flags <= {uncorrectable_s2, corrected_s2};
      end
      ftd_pi_ecc_corr   <= read_s2 && corrected_s2;
      ftd_pi_ecc_uncorr <= read_s2 && uncorrectable_s2;
    end
  end

  // Engine slices
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_stream
      ftd_pi_stream #(
          .RADIX(RADIX),
          .SLOTS(SLOTS)
      ) u_stream (
          .clk(clk),
          .rst_n(rst_n),
          .first_words(ftd_csr_pi_base),
          .last_words(last_words),
          .last_positions(last_positions),
          .slot_select(ftd_eng_slot[engine]),
          .restart(ftd_seq_pi_restart[engine]),
          .flush(ftd_seq_pi_flush[engine]),
          .fetch_request(fetch_request[engine]),
          .fetch_grant(fetch_grant[engine]),
          .fetch_word(fetch_word[engine*FTD_PI_ADDR_W+:FTD_PI_ADDR_W]),
          .fetch_last(fetch_last[engine]),
          .fetch_epoch(fetch_epoch[engine*FTD_PI_EPOCH_W+:FTD_PI_EPOCH_W]),
          .return_any(read_s2 && !csr_s2 && (engine_s2 == engine)),
          .return_epoch(epoch_s2),
          .return_last(last_s2),
          .return_err(uncorrectable_s2),
          .return_data(fixed_s2),
          .addr_valid(ftd_pi_addr_valid[engine]),
          .addr_ready(ftd_pi_addr_ready[engine]),
          .addr_data(ftd_pi_addr_data[engine*STEPS*FTD_PI_ENTRY_W+:STEPS*FTD_PI_ENTRY_W]),
          .addr_err(ftd_pi_addr_err[engine*STEPS+:STEPS])
      );
    end
  endgenerate

endmodule
