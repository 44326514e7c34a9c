// Job scheduler

module ftd_ctl_sched #(
    parameter ENGINES = 4
) (
    clk,
    rst_n,
    ftd_csr_iter_max,
    ftd_csr_budget,
    ftd_ring_fill,
    ftd_ring_head_ready,
    ftd_ring_head_time,
    ftd_ring_head_snr,
    ftd_ring_head_slip,
    ftd_ring_head_flags,
    ftd_ring_head_slot,
    ftd_eng_free,
    ftd_eng_setup_busy,
    ftd_eng_next_bank,
    ftd_ctl_assign,
    ftd_ctl_assign_engine,
    ftd_ctl_bound,
    ftd_ctl_slot,
    ftd_ctl_cap,
    ftd_ctl_cap_active,
    ftd_ctl_ctx_valid,
    ftd_ctl_ctx_engine,
    ftd_ctl_ctx_bank,
    ftd_ctl_ctx_time,
    ftd_ctl_ctx_snr,
    ftd_ctl_ctx_slip,
    ftd_ctl_ctx_flags,
    ftd_ctl_ctx_slot
);

  `include "ftd_defs.vh"
  `include "ftd_plumb_defs.vh"

  localparam integer BUDGET_ENTRY_W = FTD_ITER_W + FTD_FILL_W;
  localparam integer CODE_SLOTS = 2;
  localparam [FTD_ITER_W-1:0] CAP_NONE = FTD_ITER_MAX[FTD_ITER_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CODE_SLOTS*FTD_ITER_W-1:0] ftd_csr_iter_max;
  input wire [FTD_BUDGET_ENTRIES*BUDGET_ENTRY_W-1:0] ftd_csr_budget;
  input wire [FTD_FILL_W-1:0] ftd_ring_fill;
  input wire ftd_ring_head_ready;
  input wire [FTD_TIME_W-1:0] ftd_ring_head_time;
  input wire [FTD_SNR_W-1:0] ftd_ring_head_snr;
  input wire [FTD_SLIP_W-1:0] ftd_ring_head_slip;
  input wire [FTD_FLAGS_W-1:0] ftd_ring_head_flags;
  input wire ftd_ring_head_slot;
  input wire [ENGINES-1:0] ftd_eng_free;
  input wire [ENGINES*CODE_SLOTS-1:0] ftd_eng_setup_busy;
  input wire [ENGINES-1:0] ftd_eng_next_bank;
  output wire ftd_ctl_assign;
  output wire [ENGINES-1:0] ftd_ctl_assign_engine;
  output reg [FTD_ITER_W-1:0] ftd_ctl_bound;
  output reg ftd_ctl_slot;
  output reg [FTD_ITER_W-1:0] ftd_ctl_cap;
  output reg ftd_ctl_cap_active;
  output reg ftd_ctl_ctx_valid;
  output reg [ENGINES-1:0] ftd_ctl_ctx_engine;
  output reg ftd_ctl_ctx_bank;
  output reg [FTD_TIME_W-1:0] ftd_ctl_ctx_time;
  output reg [FTD_SNR_W-1:0] ftd_ctl_ctx_snr;
  output reg [FTD_SLIP_W-1:0] ftd_ctl_ctx_slip;
  output reg [FTD_FLAGS_W-1:0] ftd_ctl_ctx_flags;
  output reg ftd_ctl_ctx_slot;

  // Engine choice
  reg [ENGINES-1:0] claimed;
  wire [ENGINES-1:0] head_setup;
  wire [ENGINES-1:0] eligible;
  reg [ENGINES-1:0] choice;
  reg [ENGINES-1:0] taken;

  // Budget cap
  reg [FTD_ITER_W-1:0] cap_next;
  reg cap_hit;
  wire [FTD_ITER_W-1:0] head_iter_max;
  wire [FTD_ITER_W-1:0] bound_next;

  integer entry;
  integer engine;
  genvar engine_index;

  // Find the engines that set up the head frame's slot
  // The copy-in cannot be held once it has started, so a frame is never
  // given to an engine while that engine sets up the frame's slot. A set-up
  // of the other slot does not hold it.
  generate
    for (engine_index = 0; engine_index < ENGINES; engine_index = engine_index + 1) begin : g_setup
      assign head_setup[engine_index] = ftd_eng_setup_busy[engine_index*CODE_SLOTS+ftd_ring_head_slot];
    end
  endgenerate

  // Pick the lowest free engine
  // An engine stays claimed from its assignment until it lowers its free
  // flag, so it cannot be picked twice before the copy reaches it.
  assign eligible = ftd_eng_free & ~claimed & ~head_setup;

  always @(*) begin
    choice = {ENGINES{1'b0}};
    taken  = {ENGINES{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      if (engine > 0) begin
        taken[engine] = taken[engine-1] || eligible[engine-1];
      end
      choice[engine] = eligible[engine] && !taken[engine];
    end
  end

  assign ftd_ctl_assign = ftd_ring_head_ready && (eligible != {ENGINES{1'b0}});
  assign ftd_ctl_assign_engine = ftd_ctl_assign ? choice : {ENGINES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed <= {ENGINES{1'b0}};
    end else begin
      claimed <= (claimed & ftd_eng_free) | ftd_ctl_assign_engine;
    end
  end

  // Look up the cap for the current fill
  // With no entry in force the cap is 32, the highest iteration maximum, so
  // it never lies below the bound of a frame of either slot.
  always @(*) begin
    cap_next = CAP_NONE;
    cap_hit  = 1'b0;
    for (entry = 0; entry < FTD_BUDGET_ENTRIES; entry = entry + 1) begin
      if ((ftd_csr_budget[entry*BUDGET_ENTRY_W+FTD_FILL_W+:FTD_ITER_W] != {FTD_ITER_W{1'b0}}) &&
          (ftd_csr_budget[entry*BUDGET_ENTRY_W+:FTD_FILL_W] <= ftd_ring_fill) &&
          (!cap_hit || (ftd_csr_budget[entry*BUDGET_ENTRY_W+FTD_FILL_W+:FTD_ITER_W] < cap_next))) begin
        cap_next = ftd_csr_budget[entry*BUDGET_ENTRY_W+FTD_FILL_W+:FTD_ITER_W];
        cap_hit  = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_ctl_cap <= {FTD_ITER_W{1'b0}};
      ftd_ctl_cap_active <= 1'b0;
    end else begin
      ftd_ctl_cap <= cap_next;
      ftd_ctl_cap_active <= cap_hit;
    end
  end

  // Latch the bound and slot at assignment
  assign head_iter_max = ftd_csr_iter_max[ftd_ring_head_slot*FTD_ITER_W+:FTD_ITER_W];
  assign bound_next = (ftd_ctl_cap < head_iter_max) ? ftd_ctl_cap : head_iter_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_ctl_bound <= {FTD_ITER_W{1'b0}};
      ftd_ctl_slot  <= 1'b0;
    end else if (ftd_ctl_assign) begin
      ftd_ctl_bound <= bound_next;
      ftd_ctl_slot  <= ftd_ring_head_slot;
    end
  end

  // Hand the frame context to the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_ctl_ctx_valid  <= 1'b0;
      ftd_ctl_ctx_engine <= {ENGINES{1'b0}};
    end else begin
      ftd_ctl_ctx_valid  <= ftd_ctl_assign;
      ftd_ctl_ctx_engine <= ftd_ctl_assign_engine;
    end
  end

  always @(posedge clk) begin
    if (ftd_ctl_assign) begin
      ftd_ctl_ctx_bank  <= |(choice & ftd_eng_next_bank);
      ftd_ctl_ctx_time  <= ftd_ring_head_time;
      ftd_ctl_ctx_snr   <= ftd_ring_head_snr;
      ftd_ctl_ctx_slip  <= ftd_ring_head_slip;
      ftd_ctl_ctx_flags <= ftd_ring_head_flags;
      ftd_ctl_ctx_slot  <= ftd_ring_head_slot;
    end
  end

endmodule
