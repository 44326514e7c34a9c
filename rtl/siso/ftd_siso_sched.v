// Window scheduler

module ftd_siso_sched #(
    parameter RADIX = 2
) (
    clk,
    rst_n,
    hold,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_csr_n,
    ftd_csr_acq_len,
    entry_valid,
    entry_accept,
    tick,
    starve,
    half_c2,
    accept_open,
    half_done,
    busy,
    write_en,
    write_bank,
    write_addr,
    read_en,
    read_bank,
    read_addr,
    fwd_load_s2,
    fwd_run_s3,
    fwd_single_s3,
    fwd_alpha_addr_s3,
    bwd_load_s2,
    bwd_source_s2,
    bwd_alpha_read_s2,
    bwd_alpha_addr_s2,
    bwd_single_s1,
    bwd_run_s3,
    bwd_single_s3,
    bwd_first_s3,
    bwd_step_s3,
    bwd_last_s3,
    bwd_capture_s3,
    bwd_capture_mid_s3,
    bwd_capture_addr_s3,
    acq_load_s2,
    acq_single_s1,
    acq_run_s3,
    acq_single_s3,
    start_kind_s2,
    seed_read,
    seed_read_addr
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"
  `include "ftd_radix4_defs.vh"

  // An entry holds one step at radix-2 and a step pair at radix-4
  localparam integer STEP_SHIFT = (RADIX == 4) ? 1 : 0;
  localparam integer OFFSET_W = FTD_WIN_W - STEP_SHIFT;
  localparam integer POSITION_W = FTD_SISO_POS_W - STEP_SHIFT;
  localparam integer WIN_IDX_W = POSITION_W - OFFSET_W;
  localparam integer INDEX_W = FTD_N_W - STEP_SHIFT;
  localparam integer WIDE_INDEX_W = FTD_SISO_STEP_W - STEP_SHIFT;
  localparam integer WINDOW_ENTRIES = (RADIX == 4) ? FTD_R4_WIN_PAIRS : FTD_WIN;

  input wire clk;
  input wire rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // The engine is held at radix-4 only
  input wire hold;
  // verilator lint_on UNUSEDSIGNAL
  input wire ftd_seq_half_start;
  input wire ftd_seq_half_c2;
  input wire ftd_seq_half_first;
  input wire [FTD_N_W-1:0] ftd_csr_n;
  input wire [FTD_ACQ_W-1:0] ftd_csr_acq_len;
  input wire entry_valid;
  input wire entry_accept;
  output wire tick;
  output wire starve;
  output reg half_c2;
  output reg accept_open;
  output reg half_done;
  output reg busy;
  output wire write_en;
  output wire [FTD_SISO_BANK_W-1:0] write_bank;
  output wire [OFFSET_W-1:0] write_addr;
  output reg [FTD_SISO_READERS-1:0] read_en;
  output reg [FTD_SISO_READERS*FTD_SISO_BANK_W-1:0] read_bank;
  output reg [FTD_SISO_READERS*OFFSET_W-1:0] read_addr;
  output reg fwd_load_s2;
  output reg fwd_run_s3;
  output wire fwd_single_s3;
  output reg [OFFSET_W-1:0] fwd_alpha_addr_s3;
  output reg bwd_load_s2;
  output reg [FTD_SISO_SRC_W-1:0] bwd_source_s2;
  output reg bwd_alpha_read_s2;
  output reg [OFFSET_W-1:0] bwd_alpha_addr_s2;
  output wire bwd_single_s1;
  output reg bwd_run_s3;
  output wire bwd_single_s3;
  output reg bwd_first_s3;
  output reg [FTD_N_W-1:0] bwd_step_s3;
  output reg bwd_last_s3;
  output reg bwd_capture_s3;
  output wire bwd_capture_mid_s3;
  output reg [FTD_SISO_SEED_ADDR_W-1:0] bwd_capture_addr_s3;
  output reg [FTD_SISO_ACQ_UNITS-1:0] acq_load_s2;
  output wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s1;
  output reg [FTD_SISO_ACQ_UNITS-1:0] acq_run_s3;
  output wire [FTD_SISO_ACQ_UNITS-1:0] acq_single_s3;
  output reg [FTD_SISO_KIND_W-1:0] start_kind_s2;
  output wire seed_read;
  output wire [FTD_SISO_SEED_ADDR_W-1:0] seed_read_addr;

  localparam [FTD_SISO_BANK_W:0] BANK_COUNT = FTD_SISO_BANKS[FTD_SISO_BANK_W:0];
  localparam [POSITION_W-1:0] WINDOW_LENGTH = WINDOW_ENTRIES[POSITION_W-1:0];

  // Add an offset to a bank number, modulo the bank count
  function [FTD_SISO_BANK_W-1:0] bank_add;
    input [FTD_SISO_BANK_W-1:0] bank;
    input [FTD_SISO_BANK_W-1:0] step;
    reg [FTD_SISO_BANK_W:0] sum;
    begin
      sum = {1'b0, bank} + {1'b0, step};
      bank_add = (sum >= BANK_COUNT) ? sum[FTD_SISO_BANK_W-1:0] - BANK_COUNT[FTD_SISO_BANK_W-1:0] :
          sum[FTD_SISO_BANK_W-1:0];
    end
  endfunction

  localparam [OFFSET_W-1:0] LAST_OFFSET = {OFFSET_W{1'b1}};
  localparam [WIN_IDX_W-1:0] ONE_WINDOW = 1;
  localparam [WIN_IDX_W-1:0] TWO_WINDOWS = 2;
  localparam [WIN_IDX_W-1:0] FOUR_WINDOWS = 4;
  localparam [FTD_SISO_SEED_ADDR_W-1:0] SEED_C2_BASE = FTD_SEEDS_MAX[FTD_SISO_SEED_ADDR_W-1:0];

  reg half_first;
  reg writing;
  reg finishing;
  reg [INDEX_W-1:0] accept_count;
  reg [INDEX_W-1:0] write_index;
  reg [FTD_SISO_BANK_W-1:0] write_bank_q;
  reg [POSITION_W-1:0] position;
  reg [FTD_SISO_BANK_W-1:0] position_bank;
  reg [WIN_IDX_W-1:0] last_window;
  reg [OFFSET_W-1:0] last_top;

  wire enable;
  wire [FTD_ACQ_W-1:0] acq_len;
  wire acq_zero;
  wire acq_odd;
  wire [FTD_ACQ_W-1:0] acq_entries;
  wire [FTD_SISO_LAG_W-1:0] lag;
  wire [POSITION_W-1:0] start_position;
  wire [POSITION_W-1:0] start_ahead;
  wire [FTD_SISO_BANK_W-1:0] start_bank;
  wire [FTD_N_W-1:0] n_minus_1;
  wire [INDEX_W-1:0] last_index;
  wire n_odd;

  wire [WIN_IDX_W-1:0] window;
  wire [OFFSET_W-1:0] offset;
  wire [WIN_IDX_W-1:0] window_1;
  wire [WIN_IDX_W-1:0] window_2;
  wire [WIN_IDX_W-1:0] window_4;
  wire [OFFSET_W-1:0] offset_down;
  wire [FTD_SISO_STEP_W-1:0] n_wide;

  // Profile values
  // At radix-4 a run of V steps takes ceil(V / 2) pairs, with a single step
  // on top when V is odd.
  assign enable = (RADIX == 4) ? !hold : 1'b1;
  assign acq_len = ftd_csr_acq_len;
  assign acq_zero = (acq_len == {FTD_ACQ_W{1'b0}});
  assign acq_odd = acq_len[0];
  assign acq_entries = (RADIX == 4) ? acq_len[FTD_ACQ_W-1:1] + {{(FTD_ACQ_W - 1) {1'b0}}, acq_odd} :
      acq_len;
  assign n_wide = {{(FTD_SISO_STEP_W - FTD_N_W) {1'b0}}, ftd_csr_n};
  assign n_minus_1 = ftd_csr_n - 1'b1;
  assign last_index = n_minus_1[FTD_N_W-1:STEP_SHIFT];
  assign n_odd = !n_minus_1[0];

  // Start the position counter lag + one window of ticks before the first
  // backward entry
  // A zero acquisition length still gets a lag of one, so the forward unit
  // never reads the entry that is being written.
  assign lag = acq_zero ? {{(FTD_SISO_LAG_W - 1) {1'b0}}, 1'b1} :
      {{(FTD_SISO_LAG_W - FTD_ACQ_W - 1) {1'b0}}, acq_entries, 1'b0};
  assign start_position = {POSITION_W{1'b0}} -
      ({{(POSITION_W - FTD_SISO_LAG_W) {1'b0}}, lag} + WINDOW_LENGTH);
  assign start_ahead = start_position + 1'b1;
  // The first window lies in -5 .. -1, so adding 6 to its low bits gives the bank
  assign start_bank = start_ahead[OFFSET_W+:FTD_SISO_BANK_W] + BANK_COUNT[FTD_SISO_BANK_W-1:0];

  // Half control
  wire start_request;
  wire request_c2;
  wire request_first;
  wire half_begin;

  generate
    if (RADIX == 4) begin : g_pending
      // Keep a start that comes while the engine is held until the hold ends
      reg start_pending;
      reg pending_c2;
      reg pending_first;

      assign start_request = ftd_seq_half_start || start_pending;
      assign request_c2 = ftd_seq_half_start ? ftd_seq_half_c2 : pending_c2;
      assign request_first = ftd_seq_half_start ? ftd_seq_half_first : pending_first;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          start_pending <= 1'b0;
          pending_c2 <= 1'b0;
          pending_first <= 1'b0;
        end else begin
          start_pending <= start_request && !half_begin;
          if (ftd_seq_half_start) begin
            pending_c2 <= ftd_seq_half_c2;
            pending_first <= ftd_seq_half_first;
          end
        end
      end
    end else begin : g_direct
      assign start_request = ftd_seq_half_start;
      assign request_c2 = ftd_seq_half_c2;
      assign request_first = ftd_seq_half_first;
    end
  endgenerate

  assign half_begin = start_request && enable && !busy && !finishing;
  assign tick = enable && busy && (!writing || entry_valid);
  assign starve = (RADIX == 4) && enable && busy && writing && !entry_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      writing <= 1'b0;
      finishing <= 1'b0;
      accept_open <= 1'b0;
      half_done <= 1'b0;
      half_c2 <= 1'b0;
      half_first <= 1'b0;
      accept_count <= {INDEX_W{1'b0}};
      write_index <= {INDEX_W{1'b0}};
      write_bank_q <= {FTD_SISO_BANK_W{1'b0}};
      position <= {POSITION_W{1'b0}};
      position_bank <= {FTD_SISO_BANK_W{1'b0}};
      last_window <= {WIN_IDX_W{1'b0}};
      last_top <= {OFFSET_W{1'b0}};
    end else if (enable) begin
      half_done <= 1'b0;

      // Start a half
      if (half_begin) begin
        busy <= 1'b1;
        writing <= 1'b1;
        accept_open <= 1'b1;
        half_c2 <= request_c2;
        half_first <= request_first;
        accept_count <= {INDEX_W{1'b0}};
        write_index <= {INDEX_W{1'b0}};
        write_bank_q <= {FTD_SISO_BANK_W{1'b0}};
        position <= start_ahead;
        position_bank <= start_bank;
        last_window <= {{(WIN_IDX_W - FTD_N_W + FTD_WIN_W) {1'b0}}, n_minus_1[FTD_N_W-1:FTD_WIN_W]};
        last_top <= n_minus_1[FTD_WIN_W-1:STEP_SHIFT];
      end

      // Count the accepted entries
      if (entry_accept) begin
        accept_count <= accept_count + 1'b1;
        if (accept_count == last_index) begin
          accept_open <= 1'b0;
        end
      end

      // Advance the writer and the position
      if (tick) begin
        position <= position + 1'b1;
        if (offset == LAST_OFFSET) begin
          position_bank <= bank_add(position_bank, FTD_SISO_BANK_NEXT);
        end
        if (writing) begin
          write_index <= write_index + 1'b1;
          if (write_index[OFFSET_W-1:0] == LAST_OFFSET) begin
            write_bank_q <= bank_add(write_bank_q, FTD_SISO_BANK_NEXT);
          end
          if (write_index == last_index) begin
            writing <= 1'b0;
          end
        end
        if (bwd_run_s3 && bwd_last_s3) begin
          busy <= 1'b0;
          finishing <= 1'b1;
        end
      end

      // Report the end after the last output entry
      // The seed store finishes its last write within three cycles, long
      // before any later half reads it.
      if (finishing) begin
        finishing <= 1'b0;
        half_done <= 1'b1;
      end
    end
  end

  assign write_en = writing;
  assign write_bank = write_bank_q;
  assign write_addr = write_index[OFFSET_W-1:0];

  // Backward window and offset of the next tick
  assign window = position[POSITION_W-1:OFFSET_W];
  assign offset = position[OFFSET_W-1:0];
  assign offset_down = ~offset;
  assign window_1 = window + ONE_WINDOW;
  assign window_2 = window + TWO_WINDOWS;
  assign window_4 = window + FOUR_WINDOWS;

  // Forward reader, window + 1 ascending
  wire [WIDE_INDEX_W-1:0] fwd_index;
  wire [FTD_SISO_STEP_W-1:0] fwd_step;
  wire fwd_valid;
  wire fwd_first;
  wire [OFFSET_W-1:0] fwd_alpha_addr;

  assign fwd_index = {window_1[WIDE_INDEX_W-OFFSET_W-1:0], offset};
  assign fwd_step = {fwd_index, {STEP_SHIFT{1'b0}}};
  assign fwd_valid = !window_1[WIN_IDX_W-1] && (fwd_step < n_wide);
  assign fwd_first = (fwd_step == {FTD_SISO_STEP_W{1'b0}});
  assign fwd_alpha_addr = window_1[0] ? offset_down : offset;

  // Backward reader, descending through its window
  // The last window starts at N - 1, so no tick is spent on missing steps.
  // At radix-4 its top pair holds step N - 1 alone when N is odd.
  wire window_ok;
  wire bwd_in_last;
  wire bwd_valid;
  wire [OFFSET_W-1:0] bwd_top;
  wire [OFFSET_W-1:0] bwd_offset;
  wire [INDEX_W-1:0] bwd_index;
  wire [FTD_N_W-1:0] bwd_step;
  wire bwd_first;
  wire bwd_last;
  wire bwd_single;
  wire bwd_direct;
  wire [FTD_SISO_SRC_W-1:0] bwd_source;
  wire [WIN_IDX_W-1:0] seed_window;
  wire bwd_capture;
  wire [FTD_SISO_SEED_ADDR_W-1:0] bwd_capture_addr;

  assign window_ok = !window[WIN_IDX_W-1];
  assign bwd_in_last = (window == last_window);
  assign bwd_valid = window_ok && ((window < last_window) || (bwd_in_last && offset <= last_top));
  assign bwd_top = bwd_in_last ? last_top : LAST_OFFSET;
  assign bwd_offset = bwd_top - offset;
  assign bwd_index = {window[INDEX_W-OFFSET_W-1:0], bwd_offset};
  assign bwd_step = {bwd_index, {STEP_SHIFT{1'b0}}};
  assign bwd_first = (offset == {OFFSET_W{1'b0}});
  assign bwd_last = bwd_in_last && (offset == last_top);
  assign bwd_single = (RADIX == 4) && bwd_in_last && bwd_first && n_odd;
  assign bwd_direct = acq_zero || bwd_in_last;
  assign bwd_source = bwd_direct ? FTD_SISO_SRC_INIT :
      (window[0] ? FTD_SISO_SRC_ACQ1 : FTD_SISO_SRC_ACQ0);

  // Record the seed at 64w + (V mod 64) for window w - 1 - floor(V / 64)
  // At radix-4 an odd position is the first level of its pair. A single pair
  // holds its one step in the first level too.
  assign seed_window = window - ONE_WINDOW -
      {{(WIN_IDX_W - FTD_ACQ_W + FTD_WIN_W) {1'b0}}, acq_len[FTD_ACQ_W-1:FTD_WIN_W]};
  assign bwd_capture = bwd_valid && (bwd_offset == acq_len[FTD_WIN_W-1:STEP_SHIFT]) &&
      !(acq_odd && bwd_single) && !seed_window[WIN_IDX_W-1];
  assign bwd_capture_addr = (half_c2 ? SEED_C2_BASE : {FTD_SISO_SEED_ADDR_W{1'b0}}) +
      seed_window[FTD_SISO_SEED_ADDR_W-1:0];

  // Acquisition readers
  // The near role serves window + 1 in the bank two ahead of the backward
  // reader, and the far role serves window + 2 four banks ahead. The two units
  // swap roles with the parity of the backward window.
  wire near_ok;
  wire far_ok;
  wire [WIDE_INDEX_W-1:0] near_index;
  wire [WIDE_INDEX_W-1:0] far_index;
  wire [FTD_SISO_STEP_W-1:0] near_step;
  wire [FTD_SISO_STEP_W-1:0] far_step;
  wire [FTD_ACQ_W-1:0] near_offset;
  wire [FTD_ACQ_W-1:0] far_offset;
  wire [FTD_ACQ_W-1:0] acq_top;
  wire near_read;
  wire far_read;
  wire near_start;
  wire far_start;

  assign near_ok = !window_1[WIN_IDX_W-1] && (window_1 < last_window);
  assign far_ok = !window_2[WIN_IDX_W-1] && (window_2 < last_window);
  assign near_index = {window_2[WIDE_INDEX_W-OFFSET_W-1:0], offset_down};
  assign far_index = {window_4[WIDE_INDEX_W-OFFSET_W-1:0], offset_down};
  assign near_step = {near_index, {STEP_SHIFT{1'b0}}};
  assign far_step = {far_index, {STEP_SHIFT{1'b0}}};
  assign near_offset = {{(FTD_ACQ_W - OFFSET_W) {1'b0}}, offset_down};
  assign far_offset = {{(FTD_ACQ_W - OFFSET_W - 1) {1'b0}}, 1'b1, offset_down};
  assign acq_top = acq_entries - 1'b1;
  assign near_read = near_ok && (near_offset < acq_entries) && (near_step < n_wide);
  assign far_read = far_ok && (far_offset < acq_entries) && (far_step < n_wide);
  assign near_start = near_ok && !acq_zero && (near_offset == acq_top);
  assign far_start = far_ok && !acq_zero && (far_offset == acq_top);

  wire [FTD_SISO_ACQ_UNITS-1:0] acq_read;
  wire [FTD_SISO_ACQ_UNITS-1:0] acq_start;
  wire [FTD_SISO_BANK_W-1:0] near_bank;
  wire [FTD_SISO_BANK_W-1:0] far_bank;

  assign near_bank = bank_add(position_bank, FTD_SISO_BANK_NEAR);
  assign far_bank = bank_add(position_bank, FTD_SISO_BANK_FAR);
  assign acq_read[0] = window[0] ? near_read : far_read;
  assign acq_read[1] = window[0] ? far_read : near_read;
  assign acq_start[0] = window[0] ? near_start : far_start;
  assign acq_start[1] = window[0] ? far_start : near_start;

  // Start vector of the window that begins now
  wire window_start;
  wire [WIN_IDX_W-1:0] start_at;
  wire [WIN_IDX_W-1:0] start_next;
  wire [FTD_SISO_STEP_W:0] start_end;
  wire [FTD_SISO_KIND_W-1:0] start_kind;
  wire [FTD_SISO_SEED_ADDR_W-1:0] start_addr;

  assign window_start = near_start || far_start || (bwd_valid && bwd_first && bwd_direct);
  assign start_at = near_start ? window_1 : (far_start ? window_2 : window);
  assign start_next = start_at + ONE_WINDOW;
  assign start_end = {1'b0, start_next, {FTD_WIN_W{1'b0}}} +
      {{(FTD_SISO_STEP_W + 1 - FTD_ACQ_W) {1'b0}}, acq_len};
  assign start_kind = (start_end >= {1'b0, n_wide}) ? FTD_SISO_KIND_TERM :
      (half_first ? FTD_SISO_KIND_ZERO : FTD_SISO_KIND_SEED);
  assign start_addr = (half_c2 ? SEED_C2_BASE : {FTD_SISO_SEED_ADDR_W{1'b0}}) +
      start_at[FTD_SISO_SEED_ADDR_W-1:0];

  // Read ports in reader order
  // Entry j sits in bank floor(j / 64) mod 6 at radix-2 and floor(j / 32) mod 6
  // at radix-4. The backward, forward, near and far readers work in windows
  // w, w + 1, w + 2 and w + 4, so they never share a bank, whatever V is.
  wire [FTD_SISO_READERS-1:0] read_en_next;
  wire [FTD_SISO_READERS*FTD_SISO_BANK_W-1:0] read_bank_next;
  wire [FTD_SISO_READERS*OFFSET_W-1:0] read_addr_next;
  wire [OFFSET_W-1:0] bwd_alpha_addr;

  assign read_en_next = {acq_read[1], acq_read[0], bwd_valid, fwd_valid};
  assign read_bank_next = {
    window[0] ? far_bank : near_bank,
    window[0] ? near_bank : far_bank,
    position_bank,
    bank_add(position_bank, FTD_SISO_BANK_NEXT)
  };
  assign read_addr_next = {offset_down, offset_down, bwd_offset, offset};
  assign bwd_alpha_addr = window[0] ? ~bwd_offset : bwd_offset;

  // Register the requests of the next tick
  // The position runs one tick ahead, so the bank addresses leave flops and
  // the read mux of each bank has a whole cycle.
  reg fwd_valid_s0;
  reg fwd_first_s0;
  reg [OFFSET_W-1:0] fwd_alpha_addr_s0;
  reg bwd_valid_s0;
  reg bwd_first_s0;
  reg bwd_last_s0;
  reg bwd_capture_s0;
  reg [FTD_SISO_SEED_ADDR_W-1:0] bwd_capture_addr_s0;
  reg [FTD_SISO_SRC_W-1:0] bwd_source_s0;
  reg [OFFSET_W-1:0] bwd_alpha_addr_s0;
  reg [FTD_N_W-1:0] bwd_step_s0;
  reg [FTD_SISO_ACQ_UNITS-1:0] acq_read_s0;
  reg [FTD_SISO_ACQ_UNITS-1:0] acq_start_s0;
  reg start_s0;
  reg [FTD_SISO_KIND_W-1:0] start_kind_s0;
  reg [FTD_SISO_SEED_ADDR_W-1:0] start_addr_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en <= {FTD_SISO_READERS{1'b0}};
      fwd_valid_s0 <= 1'b0;
      fwd_first_s0 <= 1'b0;
      bwd_valid_s0 <= 1'b0;
      bwd_first_s0 <= 1'b0;
      bwd_last_s0 <= 1'b0;
      bwd_capture_s0 <= 1'b0;
      acq_read_s0 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      acq_start_s0 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      start_s0 <= 1'b0;
    end else if (half_begin) begin
      read_en <= {FTD_SISO_READERS{1'b0}};
      fwd_valid_s0 <= 1'b0;
      fwd_first_s0 <= 1'b0;
      bwd_valid_s0 <= 1'b0;
      bwd_first_s0 <= 1'b0;
      bwd_last_s0 <= 1'b0;
      bwd_capture_s0 <= 1'b0;
      acq_read_s0 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      acq_start_s0 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      start_s0 <= 1'b0;
    end else if (tick) begin
      read_en <= read_en_next;
      fwd_valid_s0 <= fwd_valid;
      fwd_first_s0 <= fwd_valid && fwd_first;
      bwd_valid_s0 <= bwd_valid;
      bwd_first_s0 <= bwd_valid && bwd_first;
      bwd_last_s0 <= bwd_valid && bwd_last;
      bwd_capture_s0 <= bwd_capture;
      acq_read_s0 <= acq_read;
      acq_start_s0 <= acq_start;
      start_s0 <= window_start;
    end
  end

  always @(posedge clk) begin
    if (tick) begin
      read_bank <= read_bank_next;
      read_addr <= read_addr_next;
      fwd_alpha_addr_s0 <= fwd_alpha_addr;
      bwd_capture_addr_s0 <= bwd_capture_addr;
      bwd_source_s0 <= bwd_source;
      bwd_alpha_addr_s0 <= bwd_alpha_addr;
      bwd_step_s0 <= bwd_step;
      start_kind_s0 <= start_kind;
      start_addr_s0 <= start_addr;
    end
  end

  assign seed_read = tick && start_s0 && (start_kind_s0 == FTD_SISO_KIND_SEED);
  assign seed_read_addr = start_addr_s0;

  // Stage the controls with the data
  reg fwd_valid_s1;
  reg fwd_valid_s2;
  reg fwd_first_s1;
  reg [OFFSET_W-1:0] fwd_alpha_addr_s1;
  reg [OFFSET_W-1:0] fwd_alpha_addr_s2;
  reg bwd_valid_s1;
  reg bwd_valid_s2;
  reg bwd_first_s1;
  reg bwd_first_s2;
  reg bwd_last_s1;
  reg bwd_last_s2;
  reg bwd_capture_s1;
  reg bwd_capture_s2;
  reg [FTD_SISO_SRC_W-1:0] bwd_source_s1;
  reg [OFFSET_W-1:0] bwd_alpha_addr_s1;
  reg [FTD_N_W-1:0] bwd_step_s1;
  reg [FTD_N_W-1:0] bwd_step_s2;
  reg [FTD_SISO_SEED_ADDR_W-1:0] bwd_capture_addr_s1;
  reg [FTD_SISO_SEED_ADDR_W-1:0] bwd_capture_addr_s2;
  reg [FTD_SISO_ACQ_UNITS-1:0] acq_read_s1;
  reg [FTD_SISO_ACQ_UNITS-1:0] acq_read_s2;
  reg [FTD_SISO_ACQ_UNITS-1:0] acq_start_s1;
  reg [FTD_SISO_KIND_W-1:0] start_kind_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_s1 <= 1'b0;
      fwd_valid_s2 <= 1'b0;
      fwd_run_s3 <= 1'b0;
      fwd_first_s1 <= 1'b0;
      fwd_load_s2 <= 1'b0;
      bwd_valid_s1 <= 1'b0;
      bwd_valid_s2 <= 1'b0;
      bwd_run_s3 <= 1'b0;
      bwd_first_s1 <= 1'b0;
      bwd_first_s2 <= 1'b0;
      bwd_first_s3 <= 1'b0;
      bwd_load_s2 <= 1'b0;
      bwd_alpha_read_s2 <= 1'b0;
      bwd_last_s1 <= 1'b0;
      bwd_last_s2 <= 1'b0;
      bwd_last_s3 <= 1'b0;
      bwd_capture_s1 <= 1'b0;
      bwd_capture_s2 <= 1'b0;
      bwd_capture_s3 <= 1'b0;
      acq_read_s1 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      acq_read_s2 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      acq_run_s3 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      acq_start_s1 <= {FTD_SISO_ACQ_UNITS{1'b0}};
      acq_load_s2 <= {FTD_SISO_ACQ_UNITS{1'b0}};
    end else if (tick) begin
      fwd_valid_s1 <= fwd_valid_s0;
      fwd_valid_s2 <= fwd_valid_s1;
      fwd_run_s3 <= fwd_valid_s2;
      fwd_first_s1 <= fwd_first_s0;
      fwd_load_s2 <= fwd_first_s1;
      bwd_valid_s1 <= bwd_valid_s0;
      bwd_valid_s2 <= bwd_valid_s1;
      bwd_run_s3 <= bwd_valid_s2;
      bwd_first_s1 <= bwd_first_s0;
      bwd_first_s2 <= bwd_first_s1;
      bwd_first_s3 <= bwd_first_s2;
      bwd_load_s2 <= bwd_first_s1;
      bwd_alpha_read_s2 <= bwd_valid_s1 && !bwd_first_s1;
      bwd_last_s1 <= bwd_last_s0;
      bwd_last_s2 <= bwd_last_s1;
      bwd_last_s3 <= bwd_last_s2;
      bwd_capture_s1 <= bwd_capture_s0;
      bwd_capture_s2 <= bwd_capture_s1;
      bwd_capture_s3 <= bwd_capture_s2;
      acq_read_s1 <= acq_read_s0;
      acq_read_s2 <= acq_read_s1;
      acq_run_s3 <= acq_read_s2;
      acq_start_s1 <= acq_start_s0;
      acq_load_s2 <= acq_start_s1;
    end else if (enable && !busy) begin
      fwd_run_s3 <= 1'b0;
      bwd_run_s3 <= 1'b0;
      acq_run_s3 <= {FTD_SISO_ACQ_UNITS{1'b0}};
    end
  end

  // Stage the addresses and indices
  always @(posedge clk) begin
    if (tick) begin
      fwd_alpha_addr_s1 <= fwd_alpha_addr_s0;
      fwd_alpha_addr_s2 <= fwd_alpha_addr_s1;
      fwd_alpha_addr_s3 <= fwd_alpha_addr_s2;
      bwd_source_s1 <= bwd_source_s0;
      bwd_source_s2 <= bwd_source_s1;
      bwd_alpha_addr_s1 <= bwd_alpha_addr_s0;
      bwd_alpha_addr_s2 <= bwd_alpha_addr_s1;
      bwd_step_s1 <= bwd_step_s0;
      bwd_step_s2 <= bwd_step_s1;
      bwd_step_s3 <= bwd_step_s2;
      bwd_capture_addr_s1 <= bwd_capture_addr_s0;
      bwd_capture_addr_s2 <= bwd_capture_addr_s1;
      bwd_capture_addr_s3 <= bwd_capture_addr_s2;
      start_kind_s1 <= start_kind_s0;
      start_kind_s2 <= start_kind_s1;
    end
  end

  // Single steps at radix-4
  // A pair is single when it holds step N - 1 alone, or when it is the last
  // pair of an odd acquisition. Each flag moves with its reader, one stage
  // per bit, s0 in bit 0.
  generate
    if (RADIX == 4) begin : g_single
      localparam integer STAGES = 4;
      wire fwd_single;
      wire near_single;
      wire far_single;
      wire [FTD_SISO_ACQ_UNITS-1:0] acq_single;
      reg [STAGES-1:0] fwd_single_stages;
      reg [STAGES-1:0] bwd_single_stages;
      reg [STAGES-1:0] capture_mid_stages;
      reg [STAGES-1:0] acq0_single_stages;
      reg [STAGES-1:0] acq1_single_stages;

      assign fwd_single = ({fwd_index, 1'b1} == n_wide);
      assign near_single = (acq_odd && near_offset == acq_top) || ({near_index, 1'b1} == n_wide);
      assign far_single = (acq_odd && far_offset == acq_top) || ({far_index, 1'b1} == n_wide);
      assign acq_single[0] = window[0] ? near_single : far_single;
      assign acq_single[1] = window[0] ? far_single : near_single;

      always @(posedge clk) begin
        if (tick) begin
          fwd_single_stages  <= {fwd_single_stages[STAGES-2:0], fwd_single};
          bwd_single_stages  <= {bwd_single_stages[STAGES-2:0], bwd_single};
          capture_mid_stages <= {capture_mid_stages[STAGES-2:0], acq_odd || bwd_single};
          acq0_single_stages <= {acq0_single_stages[STAGES-2:0], acq_single[0]};
          acq1_single_stages <= {acq1_single_stages[STAGES-2:0], acq_single[1]};
        end
      end

      assign fwd_single_s3 = fwd_single_stages[3];
      assign bwd_single_s1 = bwd_single_stages[1];
      assign bwd_single_s3 = bwd_single_stages[3];
      assign bwd_capture_mid_s3 = capture_mid_stages[3];
      assign acq_single_s1 = {acq1_single_stages[1], acq0_single_stages[1]};
      assign acq_single_s3 = {acq1_single_stages[3], acq0_single_stages[3]};
    end else begin : g_no_single
      assign fwd_single_s3 = 1'b0;
      assign bwd_single_s1 = 1'b0;
      assign bwd_single_s3 = 1'b0;
      assign bwd_capture_mid_s3 = 1'b0;
      assign acq_single_s1 = {FTD_SISO_ACQ_UNITS{1'b0}};
      assign acq_single_s3 = {FTD_SISO_ACQ_UNITS{1'b0}};
    end
  endgenerate

endmodule
