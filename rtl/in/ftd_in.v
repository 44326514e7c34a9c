// Ingress and scaling

module ftd_in #(
    parameter LANES = 2
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tuser,
    time_in,
    ftd_csr_apply_shared,
    ftd_csr_marker_len,
    ftd_csr_gain_scale,
    ftd_csr_gain_fixed,
    ftd_csr_gain_default,
    ftd_csr_flush,
    ftd_csr_flush_idle,
    ftd_csr_gain_avg,
    ftd_csr_slot_source,
    ftd_csr_slot_select,
    ftd_sync_report_valid,
    ftd_sync_report_pos,
    ftd_sync_report_mag,
    ftd_sync_report_energy,
    ftd_sync_polarity,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_in_cap_valid,
    ftd_in_cap_first,
    ftd_in_cap_data,
    ftd_in_cap_time,
    ftd_in_cap_slot,
    ftd_in_line,
    ftd_in_symbols,
    ftd_in_snr,
    ftd_in_llr_valid,
    ftd_in_llr_data,
    ftd_in_llr_index,
    ftd_in_flushing,
    ftd_in_cap_end,
    ftd_in_flush_done
);

  `include "ftd_defs.vh"
  `include "ftd_front_defs.vh"

  localparam integer BEAT_W = LANES * FTD_SYM_W;
  localparam integer GAINS_W = LANES * FTD_GAIN_W;
  localparam integer LLRS_W = LANES * FTD_LLR_W;
  localparam [FTD_SYMIDX_W-1:0] LANE_STEP = LANES;
  localparam [FTD_SYMIDX_W-1:0] DEPTH = FTD_QUANT_DEPTH;
  localparam [FTD_FROM_W-1:0] DEPTH_LOW = FTD_QUANT_DEPTH[FTD_FROM_W-1:0];
  localparam [FTD_GAIN_W-1:0] GAIN_RESET = FTD_GAIN_RESET[FTD_GAIN_W-1:0];
  localparam [FTD_GAIN_QUEUE_W-1:0] QUEUE_FULL = FTD_GAIN_QUEUE[FTD_GAIN_QUEUE_W-1:0];
  localparam integer DRAIN_LAST_INT = FTD_FLUSH_DRAIN + FTD_QUANT_DEPTH / LANES - 1;
  localparam integer LOAD_STEP_INT = FTD_FLUSH_END_STEP + 1;
  localparam integer FIRST_STEP_INT = FTD_FLUSH_DRAIN - 1;
  localparam integer LAST_STEP_INT = DRAIN_LAST_INT - 1;
  localparam integer DONE_STEP_INT = FTD_FLUSH_DONE + FTD_QUANT_DEPTH / LANES;
  localparam [FTD_LINE_FILL_W-1:0] FILL_STEP = LANES[FTD_LINE_FILL_W-1:0];
  localparam [FTD_LINE_FILL_W-1:0] FILL_FULL = FTD_QUANT_DEPTH[FTD_LINE_FILL_W-1:0];
  localparam [FTD_FLUSH_STEP_W-1:0] STEP_END = FTD_FLUSH_END_STEP[FTD_FLUSH_STEP_W-1:0];
  localparam [FTD_FLUSH_STEP_W-1:0] STEP_LOAD = LOAD_STEP_INT[FTD_FLUSH_STEP_W-1:0];
  localparam [FTD_FLUSH_STEP_W-1:0] STEP_DRAIN_FIRST = FIRST_STEP_INT[FTD_FLUSH_STEP_W-1:0];
  localparam [FTD_FLUSH_STEP_W-1:0] STEP_DRAIN_LAST = LAST_STEP_INT[FTD_FLUSH_STEP_W-1:0];
  localparam [FTD_FLUSH_STEP_W-1:0] STEP_DONE = DONE_STEP_INT[FTD_FLUSH_STEP_W-1:0];
  localparam [FTD_IDLE_W-1:0] IDLE_MAX = {FTD_IDLE_W{1'b1}};
  localparam [FTD_IDLE_W-1:0] IDLE_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire [BEAT_W-1:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire [FTD_TIME_W-1:0] time_in;
  input wire ftd_csr_apply_shared;
  input wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  input wire [FTD_SCALE_W-1:0] ftd_csr_gain_scale;
  input wire ftd_csr_gain_fixed;
  input wire [FTD_GAIN_W-1:0] ftd_csr_gain_default;
  input wire ftd_csr_flush;
  input wire [FTD_IDLE_W-1:0] ftd_csr_flush_idle;
  input wire [FTD_AVG_W-1:0] ftd_csr_gain_avg;
  input wire ftd_csr_slot_source;
  input wire ftd_csr_slot_select;
  input wire ftd_sync_report_valid;
  input wire [FTD_SYMIDX_W-1:0] ftd_sync_report_pos;
  input wire [FTD_MAG_W-1:0] ftd_sync_report_mag;
  input wire [FTD_ENERGY_W-1:0] ftd_sync_report_energy;
  input wire ftd_sync_polarity;
  input wire ftd_sync_lock;
  input wire ftd_sync_loss;
  output reg ftd_in_cap_valid;
  output reg ftd_in_cap_first;
  output reg [BEAT_W-1:0] ftd_in_cap_data;
  output reg [FTD_TIME_W-1:0] ftd_in_cap_time;
  output reg ftd_in_cap_slot;
  output reg [FTD_LINE_W-1:0] ftd_in_line;
  output reg [FTD_SYMIDX_W-1:0] ftd_in_symbols;
  output reg [FTD_SNR_W-1:0] ftd_in_snr;
  output reg ftd_in_llr_valid;
  output reg [LLRS_W-1:0] ftd_in_llr_data;
  output reg [FTD_SYMIDX_W-1:0] ftd_in_llr_index;
  output reg ftd_in_flushing;
  output reg ftd_in_cap_end;
  output wire ftd_in_flush_done;

  // Capture
  wire beat_take;
  reg first_pending;
  reg [FTD_SYMIDX_W-1:0] cap_index;
  wire [FTD_SYMIDX_W-1:0] symbols_next;
  wire [BEAT_W-1:0] beat_newest_first;

  // Gain switch queue
  reg [FTD_GAIN_W-1:0] gain_current;
  reg [FTD_GAIN_W-1:0] queue_gain[0:FTD_GAIN_QUEUE-1];
  reg [FTD_FROM_W-1:0] queue_from[0:FTD_GAIN_QUEUE-1];
  reg [FTD_GAIN_QUEUE_W-1:0] queue_count;
  reg [FTD_GAIN_W-1:0] gain_work;
  reg [FTD_GAIN_W-1:0] work_gain[0:FTD_GAIN_QUEUE-1];
  reg [FTD_FROM_W-1:0] work_from[0:FTD_GAIN_QUEUE-1];
  reg [FTD_GAIN_QUEUE_W-1:0] work_count;
  reg [FTD_FROM_W-1:0] lane_index;
  reg [GAINS_W-1:0] lane_gain;
  reg [FTD_GAIN_W-1:0] append_gain;
  reg [FTD_FROM_W-1:0] append_from;
  reg append;
  reg append_room;

  // Flush
  reg taken_since;
  reg [FTD_IDLE_W-1:0] idle_count;
  reg [FTD_FLUSH_STEP_W-1:0] flush_step;
  reg drain_valid;
  wire idle_expired;
  wire flush_start;

  // Quantizer
  reg [FTD_LINE_FILL_W-1:0] line_fill;
  wire line_full;
  wire shift_valid;
  wire quant_take;
  reg quant_valid_s2;
  reg [BEAT_W-1:0] quant_symbols_s2;
  reg [GAINS_W-1:0] quant_gains_s2;
  reg [FTD_SYMIDX_W-1:0] quant_index_s2;
  wire [LLRS_W-1:0] quant_llrs;

  // Divider
  wire gain_done;
  wire [FTD_GAIN_W-1:0] gain_value;
  wire [FTD_SNR_W-1:0] gain_snr;
  wire [FTD_SYMIDX_W-1:0] gain_from;
  wire [FTD_SYMIDX_W-FTD_FROM_W-1:0] unused_from_bits;

  // Count beats, and flag the first one after an apply or a flush
  assign beat_take = s_axis_tvalid && !ftd_in_flushing;
  assign symbols_next = ftd_in_symbols + (beat_take ? LANE_STEP : {FTD_SYMIDX_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_in_cap_valid <= 1'b0;
      ftd_in_cap_first <= 1'b0;
      first_pending <= 1'b0;
      ftd_in_symbols <= {FTD_SYMIDX_W{1'b0}};
    end else begin
      ftd_in_cap_valid <= beat_take;
      ftd_in_cap_first <= beat_take && first_pending;
      if (ftd_csr_apply_shared || ftd_in_flush_done) first_pending <= 1'b1;
      else if (beat_take) first_pending <= 1'b0;
      ftd_in_symbols <= symbols_next;
    end
  end

  // The drain continues the beat index from the first symbol not received
  always @(posedge clk) begin
    if (beat_take) begin
      ftd_in_cap_data <= s_axis_tdata;
      ftd_in_cap_time <= time_in;
      ftd_in_cap_slot <= ftd_csr_slot_source ? s_axis_tuser : ftd_csr_slot_select;
      cap_index <= ftd_in_symbols;
    end else if (ftd_in_flushing && flush_step == STEP_LOAD) begin
      cap_index <= ftd_in_symbols;
    end else if (drain_valid) begin
      cap_index <= cap_index + LANE_STEP;
    end
  end

  // Count idle cycles, including the current one
  assign idle_expired = !s_axis_tvalid && (ftd_csr_flush_idle != {FTD_IDLE_W{1'b0}}) &&
      (idle_count >= ftd_csr_flush_idle);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= IDLE_ONE;
    end else if (s_axis_tvalid) begin
      idle_count <= IDLE_ONE;
    end else if (idle_count != IDLE_MAX) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // Start a flush only when a beat was taken since the last one
  assign flush_start = !ftd_in_flushing && (taken_since || s_axis_tvalid) &&
      (ftd_csr_flush || idle_expired);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_since <= 1'b0;
    end else if (flush_start || ftd_csr_apply_shared) begin
      taken_since <= 1'b0;
    end else if (beat_take) begin
      taken_since <= 1'b1;
    end
  end

  // Step through the flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_in_flushing <= 1'b0;
      flush_step <= {FTD_FLUSH_STEP_W{1'b0}};
      ftd_in_cap_end <= 1'b0;
      drain_valid <= 1'b0;
    end else begin
      if (flush_start) ftd_in_flushing <= 1'b1;
      else if (ftd_in_flush_done) ftd_in_flushing <= 1'b0;
      flush_step <= ftd_in_flushing ? flush_step + 1'b1 : {FTD_FLUSH_STEP_W{1'b0}};
      ftd_in_cap_end <= ftd_in_flushing && flush_step == STEP_END;
      drain_valid <= ftd_in_flushing && flush_step >= STEP_DRAIN_FIRST &&
          flush_step <= STEP_DRAIN_LAST;
    end
  end

  assign ftd_in_flush_done = ftd_in_flushing && flush_step == STEP_DONE;

  // Shift the line, newest symbol at position 0
  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_newest
      assign beat_newest_first[gl*FTD_SYM_W+:FTD_SYM_W] =
          ftd_in_cap_data[(LANES-1-gl)*FTD_SYM_W+:FTD_SYM_W];
    end
  endgenerate

  // A drain shift repeats the last beat, which never reaches the quantizer
  assign shift_valid = ftd_in_cap_valid || drain_valid;

  always @(posedge clk) begin
    if (shift_valid) begin
      ftd_in_line <= {ftd_in_line[FTD_LINE_W-BEAT_W-1:0], beat_newest_first};
    end
  end

  // Quantize the pair at the fixed depth once it holds received symbols
  // The drain goes on counting past the depth, so that only the shifts that
  // bring received symbols to it quantize them.
  assign line_full  = line_fill >= FILL_FULL;
  assign quant_take = shift_valid && line_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_fill <= {FTD_LINE_FILL_W{1'b0}};
    end else if (ftd_in_flush_done) begin
      line_fill <= {FTD_LINE_FILL_W{1'b0}};
    end else if (drain_valid || (ftd_in_cap_valid && !line_full)) begin
      line_fill <= line_fill + FILL_STEP;
    end
  end

  // Pop the gain switches that fall on these symbols, then append a new one
  always @(*) begin : b_gain_queue
    integer lane;
    integer slot;
    gain_work  = gain_current;
    work_count = queue_count;
    for (slot = 0; slot < FTD_GAIN_QUEUE; slot = slot + 1) begin
      work_gain[slot] = queue_gain[slot];
      work_from[slot] = queue_from[slot];
    end
    lane_gain = {GAINS_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_index = cap_index[FTD_FROM_W-1:0] - DEPTH_LOW + lane[FTD_FROM_W-1:0];
      if (quant_take && work_count != 0 && work_from[0] == lane_index) begin
        gain_work = work_gain[0];
        for (slot = 0; slot < FTD_GAIN_QUEUE - 1; slot = slot + 1) begin
          work_gain[slot] = work_gain[slot+1];
          work_from[slot] = work_from[slot+1];
        end
        work_count = work_count - 1'b1;
      end
      lane_gain[lane*FTD_GAIN_W+:FTD_GAIN_W] = gain_work;
    end

    // An apply replaces a switch at j0 and puts the default gain in force from j0
    append = 1'b0;
    append_gain = ftd_csr_gain_default;
    append_from = symbols_next[FTD_FROM_W-1:0];
    if (ftd_csr_apply_shared) begin
      if (work_count != 0 && work_from[work_count-1] == append_from) begin
        work_count = work_count - 1'b1;
      end
      append = 1'b1;
    end else if (gain_done && !ftd_csr_gain_fixed) begin
      append = 1'b1;
      append_gain = gain_value;
      append_from = gain_from[FTD_FROM_W-1:0];
    end
    append_room = work_count != QUEUE_FULL;
    if (append && append_room) begin
      for (slot = 0; slot < FTD_GAIN_QUEUE; slot = slot + 1) begin
        if (work_count == slot[FTD_GAIN_QUEUE_W-1:0]) begin
          work_gain[slot] = append_gain;
          work_from[slot] = append_from;
        end
      end
      work_count = work_count + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_current <= GAIN_RESET;
      queue_count  <= {FTD_GAIN_QUEUE_W{1'b0}};
    end else begin
      gain_current <= gain_work;
      queue_count  <= work_count;
    end
  end

  always @(posedge clk) begin : b_queue_store
    integer slot;
    for (slot = 0; slot < FTD_GAIN_QUEUE; slot = slot + 1) begin
      queue_gain[slot] <= work_gain[slot];
      queue_from[slot] <= work_from[slot];
    end
  end

  // Hold the estimate of the last located marker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_in_snr <= {FTD_SNR_W{1'b0}};
    end else if (ftd_csr_apply_shared) begin
      ftd_in_snr <= {FTD_SNR_W{1'b0}};
    end else if (gain_done) begin
      ftd_in_snr <= gain_snr;
    end
  end

  ftd_in_gain u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_csr_gain_scale(ftd_csr_gain_scale),
      .ftd_csr_gain_avg(ftd_csr_gain_avg),
      .ftd_sync_report_valid(ftd_sync_report_valid),
      .ftd_sync_report_pos(ftd_sync_report_pos),
      .ftd_sync_report_mag(ftd_sync_report_mag),
      .ftd_sync_report_energy(ftd_sync_report_energy),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_in_gain_done(gain_done),
      .ftd_in_gain_value(gain_value),
      .ftd_in_gain_snr(gain_snr),
      .ftd_in_gain_from(gain_from)
  );

  // Switches keep only the low bits of their position
  assign unused_from_bits = gain_from[FTD_SYMIDX_W-1:FTD_FROM_W];

  // Stage the symbols with their gains
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quant_valid_s2 <= 1'b0;
    end else begin
      quant_valid_s2 <= quant_take;
    end
  end

  always @(posedge clk) begin : b_quant_stage
    integer lane;
    if (quant_take) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        quant_symbols_s2[lane*FTD_SYM_W+:FTD_SYM_W] <=
            ftd_in_line[(FTD_QUANT_DEPTH-1-lane)*FTD_SYM_W+:FTD_SYM_W];
      end
      quant_gains_s2 <= lane_gain;
      quant_index_s2 <= cap_index - DEPTH;
    end
  end

  // Quantize each lane
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_quant
      ftd_in_quant u_quant (
          .ftd_in_quant_symbol(quant_symbols_s2[gl*FTD_SYM_W+:FTD_SYM_W]),
          .ftd_in_quant_gain(quant_gains_s2[gl*FTD_GAIN_W+:FTD_GAIN_W]),
          .ftd_in_quant_llr(quant_llrs[gl*FTD_LLR_W+:FTD_LLR_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_in_llr_valid <= 1'b0;
    end else begin
      ftd_in_llr_valid <= quant_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (quant_valid_s2) begin
      ftd_in_llr_data  <= quant_llrs;
      ftd_in_llr_index <= quant_index_s2;
    end
  end

endmodule
