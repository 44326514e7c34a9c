// Permutation table access

module ftd_csr_table (
    clk,
    rst_n,
    write_en,
    write_addr,
    write_data,
    shadow_base,
    active_base,
    active_end,
    live,
    write_refused,
    read_refused,
    table_named,
    table_addr_taken,
    table_data_taken,
    table_commit_taken,
    table_store_hit,
    table_busy,
    table_done,
    table_start,
    table_reading,
    pi_addr_word,
    pi_inject_word,
    ftd_pi_load_done,
    ftd_csr_pi_load_valid,
    ftd_csr_pi_load_index,
    ftd_csr_pi_load_data,
    ftd_csr_pi_commit,
    ftd_csr_pi_inject,
    ftd_csr_pi_rd_valid,
    ftd_csr_pi_rd_index
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_regs.vh"

  localparam integer SLOTS = FTD_SLOTS;
  localparam integer BASE_W = FTD_PROF_SLOT_BASE_W;
  localparam integer WORD_W = BASE_W + 1;
  localparam integer INDEX_W = FTD_PI_ADDR_INDEX_W;
  localparam integer WORD_INDEX_W = INDEX_W - FTD_PI_SLOT_W;
  localparam integer STATE_W = 2;

  localparam [WORD_W-1:0] LAST_WORD = FTD_PI_LAST_WORD[WORD_W-1:0];
  localparam [FTD_PI_SLOT_W-1:0] POSITION_LAST = {FTD_PI_SLOT_W{1'b1}};

  // Hand-over states
  localparam [STATE_W-1:0] T_IDLE = 2'd0;
  localparam [STATE_W-1:0] T_WAIT = 2'd1;
  localparam [STATE_W-1:0] T_SENT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire write_en;
  input wire [FTD_CSR_ADDR_W-1:0] write_addr;
  input wire [FTD_CSR_DATA_W-1:0] write_data;
  input wire [SLOTS*BASE_W-1:0] shadow_base;
  input wire [SLOTS*BASE_W-1:0] active_base;
  input wire [SLOTS*WORD_W-1:0] active_end;
  input wire [SLOTS-1:0] live;
  output wire write_refused;
  output wire read_refused;
  output wire table_named;
  output wire table_addr_taken;
  output wire table_data_taken;
  output wire table_commit_taken;
  output wire [SLOTS-1:0] table_store_hit;
  output wire table_busy;
  output wire table_done;
  input wire table_start;
  input wire table_reading;
  output wire [FTD_CSR_DATA_W-1:0] pi_addr_word;
  output wire [FTD_CSR_DATA_W-1:0] pi_inject_word;
  input wire ftd_pi_load_done;
  output reg ftd_csr_pi_load_valid;
  output reg [FTD_N_W-1:0] ftd_csr_pi_load_index;
  output reg [FTD_PI_ENTRY_W-1:0] ftd_csr_pi_load_data;
  output reg ftd_csr_pi_commit;
  output reg [FTD_PI_INJECT_W-1:0] ftd_csr_pi_inject;
  output reg ftd_csr_pi_rd_valid;
  output reg [FTD_N_W-1:0] ftd_csr_pi_rd_index;

  reg [INDEX_W-1:0] pi_index;
  reg pi_slot;
  reg [FTD_PI_INJECT_W-1:0] pi_inject;
  reg [WORD_W-1:0] staged_word;
  reg [STATE_W-1:0] state;
  reg commit_held;
  wire [WORD_W-1:0] pi_word;
  wire [WORD_W-1:0] addr_word;
  wire [SLOTS-1:0] entry_hit;
  wire [SLOTS-1:0] staged_hit;
  wire [SLOTS-1:0] addr_hit;
  wire entry_refused;
  wire staged_refused;
  wire addr_refused;
  wire pi_past;
  wire write_pi_addr;
  wire write_pi_data;
  wire write_pi_commit;
  wire take;
  wire handing;
  wire commit_next;
  wire word_written;
  wire [FTD_N_W-1:0] entry_index;

  assign write_pi_addr = write_addr == FTD_REG_PI_ADDR;
  assign write_pi_data = write_addr == FTD_REG_PI_DATA;
  assign write_pi_commit = write_addr == FTD_REG_PI_COMMIT;

  // Place the entry in the RAM by the shadow base of its slot
  assign pi_word = {1'b0, shadow_base[pi_slot*BASE_W+:BASE_W]} +
      {{(WORD_W - WORD_INDEX_W) {1'b0}}, pi_index[INDEX_W-1:FTD_PI_SLOT_W]};
  assign addr_word = {1'b0, shadow_base[write_data[FTD_PI_ADDR_SLOT]*BASE_W+:BASE_W]} +
      {{(WORD_W - WORD_INDEX_W) {1'b0}}, write_data[FTD_PI_SLOT_W+:WORD_INDEX_W]};
  assign pi_past = pi_word > LAST_WORD;
  assign entry_index = {pi_word[FTD_N_W-FTD_PI_SLOT_W-1:0], pi_index[FTD_PI_SLOT_W-1:0]};

  // Find the words inside each slot's active region
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_region
      wire [WORD_W-1:0] first;
      wire [WORD_W-1:0] after;

      assign first = {1'b0, active_base[slot*BASE_W+:BASE_W]};
      assign after = active_end[slot*WORD_W+:WORD_W];
      assign entry_hit[slot] = (pi_word >= first) && (pi_word < after);
      assign staged_hit[slot] = (staged_word >= first) && (staged_word < after);
      assign addr_hit[slot] = (addr_word >= first) && (addr_word < after);
    end
  endgenerate

  // Refuse accesses into a live region or past the RAM
  // The data and commit refusals come from registers alone and the write
  // address only selects one, so their region compares stay off the port path.
  assign entry_refused = |(entry_hit & live) || pi_past;
  assign staged_refused = |(staged_hit & live);
  assign addr_refused = |(addr_hit & live);
  assign write_refused = (write_pi_addr && addr_refused) || (write_pi_data && entry_refused) ||
      (write_pi_commit && staged_refused);
  // Judge a read by its own entry, whatever the write channel presents
  assign read_refused = entry_refused;

  assign table_named = write_pi_addr ? write_data[FTD_PI_ADDR_SLOT] : pi_slot;
  assign table_addr_taken = write_en && write_pi_addr;
  assign table_data_taken = write_en && write_pi_data;
  assign table_commit_taken = write_en && write_pi_commit;
  assign table_store_hit = write_pi_commit ? staged_hit : entry_hit;

  // Entry index, staged word and injection
  assign word_written = table_commit_taken ||
      (table_data_taken && (pi_index[FTD_PI_SLOT_W-1:0] == POSITION_LAST));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_index <= {INDEX_W{1'b0}};
      pi_slot <= 1'b0;
      pi_inject <= {FTD_PI_INJECT_W{1'b0}};
      staged_word <= {WORD_W{1'b0}};
      ftd_csr_pi_inject <= {FTD_PI_INJECT_W{1'b0}};
    end else begin
      if (table_addr_taken) begin
        pi_index <= write_data[INDEX_W-1:0];
        pi_slot  <= write_data[FTD_PI_ADDR_SLOT];
      end
      if (table_data_taken) begin
        pi_index <= pi_index + 1'b1;
        staged_word <= pi_word;
      end

      // Clear the injection when its word is written
      // The copy on the port lags a cycle, so that word still sees it, and
      // it holds while the word waits for the port.
      if (write_en && (write_addr == FTD_REG_PI_INJECT)) begin
        pi_inject <= write_data[FTD_PI_INJECT_W-1:0] & FTD_PI_INJECT_MASK[FTD_PI_INJECT_W-1:0];
      end else if (word_written) begin
        pi_inject <= {FTD_PI_INJECT_W{1'b0}};
      end
      if (state != T_WAIT) ftd_csr_pi_inject <= pi_inject;
    end
  end

  assign pi_addr_word = {
    {(FTD_CSR_DATA_W - FTD_PI_ADDR_SLOT - 1) {1'b0}},
    pi_slot,
    {(FTD_PI_ADDR_SLOT - INDEX_W) {1'b0}},
    pi_index
  };
  assign pi_inject_word = {{(FTD_CSR_DATA_W - FTD_PI_INJECT_W) {1'b0}}, pi_inject};

  // Hand one access at a time to the table port
  // A store taken while a read waits for its word, or in the cycle the read
  // is requested, goes out after the read, because the read was taken first.
  assign take = table_data_taken || table_commit_taken;
  assign handing = (take || (state == T_WAIT)) && !table_reading && !table_start;
  assign commit_next = take ? table_commit_taken : commit_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= T_IDLE;
      commit_held <= 1'b0;
      ftd_csr_pi_load_valid <= 1'b0;
      ftd_csr_pi_commit <= 1'b0;
      ftd_csr_pi_rd_valid <= 1'b0;
    end else begin
      case (state)
        T_IDLE: begin
          if (take) state <= (table_reading || table_start) ? T_WAIT : T_SENT;
        end

        T_WAIT: begin
          if (!table_reading) state <= T_SENT;
        end

        default: begin
          if (ftd_pi_load_done) state <= T_IDLE;
        end
      endcase

      if (take) commit_held <= table_commit_taken;
      ftd_csr_pi_load_valid <= handing && !commit_next;
      ftd_csr_pi_commit <= handing && commit_next;
      ftd_csr_pi_rd_valid <= table_start;
    end
  end

  always @(posedge clk) begin
    if (table_data_taken) begin
      ftd_csr_pi_load_index <= entry_index;
      ftd_csr_pi_load_data  <= write_data[FTD_PI_ENTRY_W-1:0];
    end
    if (table_start) ftd_csr_pi_rd_index <= entry_index;
  end

  assign table_busy = state != T_IDLE;
  assign table_done = (state == T_SENT) && ftd_pi_load_done;

endmodule
