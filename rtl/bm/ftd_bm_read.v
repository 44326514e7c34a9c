// Depunctured step stream

module ftd_bm_read (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    reg_words,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    read_en,
    read_addr,
    read_data,
    ftd_bm_step_valid,
    ftd_bm_step_ready,
    ftd_bm_step_rs,
    ftd_bm_step_r1,
    ftd_bm_step_r2,
    ftd_bm_step_r3,
    ftd_bm_step_tx,
    ftd_bm_step_k,
    ftd_bm_step_last,
    ftd_bm_read_busy
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam [FTD_BM_BUF_COUNT_W-1:0] BUF_FULL = FTD_BM_BUF_WORDS[FTD_BM_BUF_COUNT_W-1:0];
  localparam [FTD_BM_BUF_COUNT_W-1:0] ONE_WORD = 1;
  localparam [FTD_BM_BUF_COUNT_W-1:0] TWO_WORDS = 2;
  localparam [FTD_BM_INDEX_W-1:0] WORD_SYMS = FTD_RING_LANES[FTD_BM_INDEX_W-1:0];
  localparam integer OUTPUTS = 4;
  localparam integer SENT_RS = 0;
  localparam integer SENT_R1 = 1;
  localparam integer SENT_R2 = 2;
  localparam integer SENT_R3 = 3;

  input wire clk;
  input wire rst_n;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire [FTD_CH_ADDR_W-1:0] reg_words;
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  output wire read_en;
  output wire [FTD_CH_ADDR_W-1:0] read_addr;
  input wire [FTD_RING_WORD_W-1:0] read_data;
  output reg ftd_bm_step_valid;
  input wire ftd_bm_step_ready;
  output reg [FTD_LLR_W-1:0] ftd_bm_step_rs;
  output reg [FTD_LLR_W-1:0] ftd_bm_step_r1;
  output reg [FTD_LLR_W-1:0] ftd_bm_step_r2;
  output reg [FTD_LLR_W-1:0] ftd_bm_step_r3;
  output reg [FTD_BM_TX_W-1:0] ftd_bm_step_tx;
  output reg [FTD_N_W-1:0] ftd_bm_step_k;
  output reg ftd_bm_step_last;
  output wire ftd_bm_read_busy;

  // Word fetch
  reg fetch_active;
  reg [FTD_CH_ADDR_W-1:0] fetch_addr;
  reg fetch_inflight;
  reg [FTD_RING_WORD_W-1:0] buffer[0:FTD_BM_BUF_WORDS-1];
  reg [FTD_BM_BUF_PTR_W-1:0] write_ptr;
  reg [FTD_BM_BUF_PTR_W-1:0] read_ptr;
  reg [FTD_BM_BUF_COUNT_W-1:0] count;
  wire [FTD_BM_BUF_COUNT_W:0] committed;
  wire [FTD_BM_BUF_PTR_W-1:0] next_ptr;
  wire push;
  wire pop;

  // Step walk
  reg step_active;
  reg c2;
  reg [FTD_N_W-1:0] k;
  reg [FTD_N_W-1:0] last_k;
  reg [FTD_BM_PHASE_W-1:0] phase;
  reg [FTD_OUTS_REG-1:0] mask;
  reg [FTD_BM_LANE_W-1:0] lane;
  wire [FTD_BM_PHASE_W-1:0] next_phase;
  wire [FTD_OUTS_REG-1:0] next_mask;
  wire [FTD_BM_LANE_W-1:0] used;
  wire [FTD_BM_LANE_W-1:0] offset_r1;
  wire [FTD_BM_LANE_W-1:0] offset_r2;
  wire [FTD_BM_LANE_W-1:0] offset_r3;
  wire [OUTPUTS-1:0] sent;
  wire [FTD_BM_TX_W-1:0] tx;
  wire [FTD_BM_INDEX_W-1:0] end_lane;
  wire need_two;
  wire need_one;
  wire have_words;
  wire advance;
  wire [FTD_BM_WINDOW_SYMS*FTD_LLR_W-1:0] window;
  wire [FTD_BM_INDEX_W-1:0] index_rs;
  wire [FTD_BM_INDEX_W-1:0] index_r1;
  wire [FTD_BM_INDEX_W-1:0] index_r2;
  wire [FTD_BM_INDEX_W-1:0] index_r3;

  // Fetch words while the buffer has room
  assign committed = {1'b0, count} + {{FTD_BM_BUF_COUNT_W{1'b0}}, fetch_inflight};
  assign read_en = fetch_active && (committed < {1'b0, BUF_FULL});
  assign read_addr = fetch_addr;
  assign push = fetch_inflight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_addr <= {FTD_CH_ADDR_W{1'b0}};
      fetch_inflight <= 1'b0;
    end else if (ftd_seq_half_start) begin
      fetch_active <= (reg_words != {FTD_CH_ADDR_W{1'b0}});
      fetch_addr <= {FTD_CH_ADDR_W{1'b0}};
      fetch_inflight <= 1'b0;
    end else begin
      fetch_inflight <= read_en;
      if (read_en) begin
        fetch_addr <= fetch_addr + 1'b1;
        if (fetch_addr + 1'b1 == reg_words) begin
          fetch_active <= 1'b0;
        end
      end
    end
  end

  // Word buffer
  assign next_ptr = read_ptr + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {FTD_BM_BUF_PTR_W{1'b0}};
      read_ptr <= {FTD_BM_BUF_PTR_W{1'b0}};
      count <= {FTD_BM_BUF_COUNT_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      write_ptr <= {FTD_BM_BUF_PTR_W{1'b0}};
      read_ptr <= {FTD_BM_BUF_PTR_W{1'b0}};
      count <= {FTD_BM_BUF_COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= next_ptr;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      buffer[write_ptr] <= read_data;
    end
  end

  // Lay out the step's symbols
  ftd_bm_layout u_layout (
      .mask(mask),
      .c2(c2),
      .used(used),
      .offset_r1(offset_r1),
      .offset_r2(offset_r2),
      .offset_r3(offset_r3),
      .sent(sent),
      .tx(tx)
  );

  // Wait for a second word when the step reaches into it
  assign end_lane = {1'b0, lane} + {1'b0, used};
  assign need_two = end_lane > WORD_SYMS;
  assign need_one = (used != {FTD_BM_LANE_W{1'b0}});
  assign have_words = need_two ? (count >= TWO_WORDS) : need_one ? (count >= ONE_WORD) : 1'b1;
  assign advance = step_active && have_words && (!ftd_bm_step_valid || ftd_bm_step_ready);
  assign pop = advance && (end_lane >= WORD_SYMS);

  assign next_phase = (phase == ftd_csr_punct_period) ? {FTD_BM_PHASE_W{1'b0}} : phase + 1'b1;
  assign next_mask = ftd_csr_punct_masks[next_phase*FTD_OUTS_REG+:FTD_OUTS_REG];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_active <= 1'b0;
      c2 <= 1'b0;
      k <= {FTD_N_W{1'b0}};
      last_k <= {FTD_N_W{1'b0}};
      phase <= {FTD_BM_PHASE_W{1'b0}};
      mask <= {FTD_OUTS_REG{1'b0}};
      lane <= {FTD_BM_LANE_W{1'b0}};
    end else if (ftd_seq_half_start) begin
      step_active <= 1'b1;
      c2 <= ftd_seq_half_c2;
      k <= {FTD_N_W{1'b0}};
      last_k <= ftd_csr_n - 1'b1;
      phase <= {FTD_BM_PHASE_W{1'b0}};
      mask <= ftd_csr_punct_masks[FTD_OUTS_REG-1:0];
      lane <= {FTD_BM_LANE_W{1'b0}};
    end else if (advance) begin
      k <= k + 1'b1;
      phase <= next_phase;
      mask <= next_mask;
      lane <= end_lane[FTD_BM_LANE_W-1:0];
      if (k == last_k) begin
        step_active <= 1'b0;
      end
    end
  end

  // Pick the step's symbols out of two words
  assign window   = {buffer[next_ptr], buffer[read_ptr]};
  assign index_rs = {1'b0, lane};
  assign index_r1 = {1'b0, lane} + {1'b0, offset_r1};
  assign index_r2 = {1'b0, lane} + {1'b0, offset_r2};
  assign index_r3 = {1'b0, lane} + {1'b0, offset_r3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_bm_step_valid <= 1'b0;
    end else if (ftd_seq_half_start) begin
      ftd_bm_step_valid <= 1'b0;
    end else if (advance) begin
      ftd_bm_step_valid <= 1'b1;
    end else if (ftd_bm_step_ready) begin
      ftd_bm_step_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      ftd_bm_step_rs <= sent[SENT_RS] ? window[index_rs*FTD_LLR_W+:FTD_LLR_W] : {FTD_LLR_W{1'b0}};
      ftd_bm_step_r1 <= sent[SENT_R1] ? window[index_r1*FTD_LLR_W+:FTD_LLR_W] : {FTD_LLR_W{1'b0}};
      ftd_bm_step_r2 <= sent[SENT_R2] ? window[index_r2*FTD_LLR_W+:FTD_LLR_W] : {FTD_LLR_W{1'b0}};
      ftd_bm_step_r3 <= sent[SENT_R3] ? window[index_r3*FTD_LLR_W+:FTD_LLR_W] : {FTD_LLR_W{1'b0}};
      ftd_bm_step_tx <= tx;
      ftd_bm_step_k <= k;
      ftd_bm_step_last <= (k == last_k);
    end
  end

  assign ftd_bm_read_busy = step_active || ftd_bm_step_valid;

endmodule
