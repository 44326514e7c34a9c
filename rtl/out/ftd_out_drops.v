// Drop run queue

module ftd_out_drops #(
    parameter ENGINES = 4,
    parameter RUN_W = 48,
    parameter RECORD_MAX = 65535
) (
    clk,
    rst_n,
    ftd_ring_drop_valid,
    ftd_ring_drop_time,
    ftd_ctl_ctx_valid,
    drop_waiting,
    drop_start,
    new_run,
    open_valid,
    run_valid,
    run_last,
    run_time,
    piece_frames
);

  `include "ftd_defs.vh"
  `include "ftd_plumb_defs.vh"

  localparam integer RUN_DEPTH = 2 * ENGINES + 2;
  localparam integer RUN_FILL_W = $clog2(RUN_DEPTH + 1);
  localparam integer RUN_ENTRY_W = FTD_TIME_W + RUN_W;
  localparam [RUN_W-1:0] COUNT_MAX = {RUN_W{1'b1}};
  localparam [RUN_W-1:0] COUNT_ONE = 1;
  localparam [RUN_W-1:0] PIECE_MAX = RECORD_MAX;

  input wire clk;
  input wire rst_n;
  input wire ftd_ring_drop_valid;
  input wire [FTD_TIME_W-1:0] ftd_ring_drop_time;
  input wire ftd_ctl_ctx_valid;
  input wire drop_waiting;
  input wire drop_start;
  output wire new_run;
  output reg open_valid;
  output wire run_valid;
  output wire run_last;
  output wire [FTD_TIME_W-1:0] run_time;
  output wire [FTD_DROP_COUNT_W-1:0] piece_frames;

  // Open run
  reg [FTD_TIME_W-1:0] open_time;
  reg [RUN_W-1:0] open_count;
  reg close_due;
  wire extend_open;
  wire close_open;
  wire [RUN_W-1:0] closed_count;

  // Closed runs
  wire [RUN_ENTRY_W-1:0] run_head;
  wire [RUN_W-1:0] run_frames;
  reg [RUN_W-1:0] run_sent;
  wire [RUN_W-1:0] run_left;
  wire [RUN_W-1:0] piece_wide;
  wire [RUN_W-FTD_DROP_COUNT_W-1:0] unused_piece_bits;
  wire run_pop;

  // Queue state read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire run_ready;
  wire [RUN_FILL_W-1:0] run_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Coalesce consecutive drops
  // Only the open run grows. It is closed into the run queue by the next
  // frame, by a full count, or when its record is due, and a record starts
  // only from the queue, so a run never grows once its record has started.
  // A full count needs years of drops and then takes the queue's spare entry.
  assign extend_open = ftd_ring_drop_valid && open_valid && (open_count != COUNT_MAX);
  assign new_run = ftd_ring_drop_valid && !extend_open;
  assign close_open = open_valid && (ftd_ctl_ctx_valid || new_run || close_due);
  assign closed_count = extend_open ? open_count + 1'b1 : open_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      close_due  <= 1'b0;
    end else begin
      if (new_run) begin
        open_valid <= 1'b1;
      end else if (close_open) begin
        open_valid <= 1'b0;
      end
      close_due <= drop_waiting && !run_valid;
    end
  end

  always @(posedge clk) begin
    if (new_run) begin
      open_time  <= ftd_ring_drop_time;
      open_count <= COUNT_ONE;
    end else if (extend_open) begin
      open_count <= open_count + 1'b1;
    end
  end

  ftd_fifo #(
      .WIDTH(RUN_ENTRY_W),
      .DEPTH(RUN_DEPTH),
      .COUNT_WIDTH(RUN_FILL_W)
  ) u_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(close_open),
      .in_ready(run_ready),
      .in_data({open_time, closed_count}),
      .out_valid(run_valid),
      .out_ready(run_pop),
      .out_data(run_head),
      .count(run_count)
  );

  assign run_time = run_head[RUN_W+:FTD_TIME_W];
  assign run_frames = run_head[RUN_W-1:0];

  // Split a long run into records of at most RECORD_MAX frames
  assign run_left = run_frames - run_sent;
  assign run_last = run_left <= PIECE_MAX;
  assign piece_wide = run_last ? run_left : PIECE_MAX;
  assign piece_frames = piece_wide[FTD_DROP_COUNT_W-1:0];
  assign unused_piece_bits = piece_wide[RUN_W-1:FTD_DROP_COUNT_W];
  assign run_pop = drop_start && run_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_sent <= {RUN_W{1'b0}};
    end else if (drop_start) begin
      run_sent <= run_last ? {RUN_W{1'b0}} : run_sent + PIECE_MAX;
    end
  end

endmodule
