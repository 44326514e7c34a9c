// Output stage checker

module ftd_llr_sva #(
    parameter int RADIX = 2
) (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_dec_bank,
    ftd_eng_hold,
    ftd_siso_out_valid,
    ftd_siso_out_k,
    ftd_siso_out_tx,
    ftd_siso_out_single,
    ftd_siso_out_last,
    ftd_llr_c2,
    ftd_llr_xw_valid,
    ftd_eng_abandoned,
    ftd_llr_xw_addr,
    ftd_llr_xw_data,
    ftd_llr_half_done,
    ro_write,
    ro_write_addr,
    ro_write_k,
    ro_read,
    ro_read_addr,
    dec_write,
    dec_bank_write_zero,
    dec_bank_write_one
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  localparam int STEPS = RADIX / 2;
  localparam int STEP_BITS = (STEPS > 1) ? 1 : 0;
  localparam int RO_ADDR_W = FTD_WIN_W + 1 - STEP_BITS;

  input logic clk;
  input logic rst_n;
  input logic [FTD_N_W-1:0] ftd_csr_n;
  input logic [FTD_PUNCT_MASKS_W-1:0] ftd_csr_punct_masks;
  input logic [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  input logic ftd_seq_half_start;
  input logic ftd_seq_half_c2;
  input logic ftd_seq_dec_bank;
  input logic ftd_eng_hold;
  input logic ftd_siso_out_valid;
  input logic [FTD_N_W-1:0] ftd_siso_out_k;
  input logic [STEPS*FTD_LLR_HARD_W-1:0] ftd_siso_out_tx;
  input logic ftd_siso_out_single;
  input logic ftd_siso_out_last;
  input logic ftd_llr_c2;
  input logic [STEPS-1:0] ftd_llr_xw_valid;
  input logic ftd_eng_abandoned;
  input logic [STEPS*FTD_N_W-1:0] ftd_llr_xw_addr;
  input logic [STEPS*FTD_EXT_W-1:0] ftd_llr_xw_data;
  input logic ftd_llr_half_done;
  input logic ro_write;
  input logic [RO_ADDR_W-1:0] ro_write_addr;
  input logic [FTD_N_W-1:0] ro_write_k;
  input logic ro_read;
  input logic [RO_ADDR_W-1:0] ro_read_addr;
  input logic dec_write;
  input logic dec_bank_write_zero;
  input logic dec_bank_write_one;

  localparam int RO_DEPTH = 2 * FTD_WIN / STEPS;

  // Extrinsic writes of the half, taken only while the hold is low
  logic xw_written[FTD_N_MAX];
  int unsigned xw_count;
  logic [STEPS-1:0] xw_taken;
  logic [FTD_N_W-1:0] xw_lane_addr[STEPS];
  logic step_taken;
  int unsigned ro_total;
  logic [STEPS*(1+FTD_N_W+FTD_EXT_W)-1:0] xw_outputs;
  logic [STEPS*(1+FTD_N_W+FTD_EXT_W)-1:0] xw_previous;
  logic xw_held;

  // Reorder occupancy and expected order
  logic [RO_DEPTH-1:0] ro_filled;
  logic [FTD_N_W-1:0] ro_step[RO_DEPTH];
  int unsigned ro_expected;

  // Step stream of the half
  logic step_seen;
  logic [FTD_N_W-1:0] step_previous;
  int unsigned step_next;
  int unsigned step_top;
  int unsigned last_window_start;
  int unsigned period;
  logic [FTD_OUTS_REG-1:0] step_mask[STEPS];
  logic [STEPS*FTD_LLR_HARD_W-1:0] step_tx;
  logic [STEPS*FTD_LLR_HARD_W-1:0] step_tx_used;

  // Split the write lanes
  always_comb begin
    for (int lane = 0; lane < STEPS; lane++) begin
      xw_taken[lane] = ftd_llr_xw_valid[lane] && !ftd_eng_hold;
      xw_lane_addr[lane] = ftd_llr_xw_addr[FTD_N_W*lane+:FTD_N_W];
    end
    step_taken = ftd_siso_out_valid && !ftd_eng_hold;
    xw_outputs = {ftd_llr_xw_valid, ftd_llr_xw_addr, ftd_llr_xw_data};
    ro_total   = (STEPS > 1) ? 32'(ftd_csr_n) + 32'(ftd_csr_n[0]) : 32'(ftd_csr_n);
  end

  // Track writes and reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (xw_written[i]) xw_written[i] <= 1'b0;
      xw_count <= 0;
      ro_filled <= '0;
      ro_expected <= 0;
      step_seen <= 1'b0;
      step_previous <= '0;
    end else if (ftd_seq_half_start) begin
      foreach (xw_written[i]) xw_written[i] <= 1'b0;
      xw_count <= 0;
      ro_filled <= '0;
      ro_expected <= 0;
      step_seen <= 1'b0;
    end else begin
      for (int lane = 0; lane < STEPS; lane++) begin
        if (xw_taken[lane] && 32'(xw_lane_addr[lane]) < FTD_N_MAX) begin
          xw_written[xw_lane_addr[lane]] <= 1'b1;
        end
      end
      xw_count <= xw_count + $countones(xw_taken);
      if (ro_read) begin
        ro_filled[ro_read_addr] <= 1'b0;
        ro_expected <= ro_expected + STEPS;
      end
      if (ro_write) begin
        ro_filled[ro_write_addr] <= 1'b1;
        ro_step[ro_write_addr]   <= ro_write_k;
      end
      if (step_taken) begin
        step_seen <= 1'b1;
        step_previous <= ftd_siso_out_k;
      end
    end
  end

  // Expected next step or pair, windows ascending and steps descending
  always_comb begin
    if (!step_seen) begin
      step_top = FTD_WIN - STEPS;
    end else if (step_previous[FTD_WIN_W-1:0] != 0) begin
      step_top = 32'(step_previous) - STEPS;
    end else begin
      step_top = 32'(step_previous) + 2 * FTD_WIN - STEPS;
    end
    step_next = step_top < 32'(ftd_csr_n) ? step_top : (32'(ftd_csr_n) - 1) & ~(STEPS - 1);
    last_window_start = (32'(ftd_csr_n) - 1) & ~(FTD_WIN - 1);
    period = 32'(ftd_csr_punct_period) + 1;
    for (int lane = 0; lane < STEPS; lane++) begin
      step_mask[lane] =
          ftd_csr_punct_masks[FTD_OUTS_REG*((32'(ftd_siso_out_k)+lane)%period)+:FTD_OUTS_REG];
      step_tx[FTD_LLR_HARD_W*lane+:FTD_LLR_HARD_W] = {
        step_mask[lane][FTD_MASK_SYS],
        step_mask[lane][FTD_MASK_P1A],
        step_mask[lane][FTD_MASK_P2A],
        step_mask[lane][FTD_MASK_P3A]
      };
      step_tx_used[FTD_LLR_HARD_W*lane+:FTD_LLR_HARD_W] =
          (lane > 0 && ftd_siso_out_single) ? '0 : '1;
    end
  end

  // Every extrinsic address written at most once per half
  for (genvar lane = 0; lane < STEPS; lane++) begin : g_lane
    a_xw_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        xw_taken[lane] |-> xw_lane_addr[lane] < ftd_csr_n);

    a_xw_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        xw_taken[lane] |-> !xw_written[xw_lane_addr[lane]]);
  end

  // The hold freezes the write outputs
  always_ff @(posedge clk) begin
    xw_held <= ftd_eng_hold && !ftd_eng_abandoned;
    xw_previous <= xw_outputs;
  end

  a_xw_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xw_held && !ftd_eng_abandoned |-> xw_outputs == xw_previous);

  a_xw_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_llr_half_done && !ftd_eng_abandoned |-> xw_count == 32'(ftd_csr_n));

  // Decisions leave the reorder buffer in natural order, each exactly once
  a_ro_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) ro_write |-> !ro_filled[ro_write_addr]);

  a_ro_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) ro_read |-> ro_filled[ro_read_addr]);

  a_ro_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ro_read |-> 32'(ro_step[ro_read_addr]) == ro_expected);

  a_ro_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_llr_half_done && !ftd_llr_c2 |-> ro_expected == ro_total && ro_filled == '0);

  a_ro_idle_in_c2 :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_llr_c2 |-> !ro_write);

  // Decision words go to the bank of the half
  a_dec_bank_zero :
  assert property (@(posedge clk) disable iff (!rst_n) dec_bank_write_zero |-> !ftd_seq_dec_bank);

  a_dec_bank_one :
  assert property (@(posedge clk) disable iff (!rst_n) dec_bank_write_one |-> ftd_seq_dec_bank);

  a_dec_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_write |-> (dec_bank_write_zero != dec_bank_write_one));

  a_dec_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dec_write |-> !dec_bank_write_zero && !dec_bank_write_one);

  // Half done is a pulse
  a_half_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_llr_half_done |=> !ftd_llr_half_done);

  // Step stream as the core delivers it
  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_taken |-> 32'(ftd_siso_out_k) == step_next);

  a_step_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_taken |-> ftd_siso_out_last == (32'(ftd_siso_out_k) == last_window_start));

  a_step_constituent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid |-> ftd_seq_half_c2 == ftd_llr_c2);

  a_step_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_taken && !ftd_llr_c2 |-> (ftd_siso_out_tx & step_tx_used) == (step_tx & step_tx_used));

  a_no_step_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start |-> !ftd_siso_out_valid);

  // Half ends of both constituents
  c_half_done_c1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_llr_half_done && !ftd_llr_c2);

  c_half_done_c2 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_llr_half_done && ftd_llr_c2);

  if (STEPS > 1) begin : g_pair
    // Both writes of a pair go to different addresses
    a_xw_pair_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        &xw_taken |-> xw_lane_addr[0] != xw_lane_addr[1]);

    // Only the pair of step N - 1 at an odd N is single
    a_step_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_taken |-> ftd_siso_out_single == (32'(ftd_siso_out_k) + 1 == 32'(ftd_csr_n)));

    c_single_pair :
    cover property (@(posedge clk) disable iff (!rst_n) step_taken && ftd_siso_out_single);

    c_pair_written :
    cover property (@(posedge clk) disable iff (!rst_n) &xw_taken);

    c_write_held :
    cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_hold && |ftd_llr_xw_valid);
  end

endmodule

bind ftd_llr ftd_llr_sva #(
    .RADIX(RADIX)
) u_llr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_csr_n(ftd_csr_n),
    .ftd_csr_punct_masks(ftd_csr_punct_masks),
    .ftd_csr_punct_period(ftd_csr_punct_period),
    .ftd_seq_half_start(ftd_seq_half_start),
    .ftd_seq_half_c2(ftd_seq_half_c2),
    .ftd_seq_dec_bank(ftd_seq_dec_bank),
    .ftd_eng_hold(hold),
    .ftd_siso_out_valid(ftd_siso_out_valid),
    .ftd_siso_out_k(ftd_siso_out_k),
    .ftd_siso_out_tx(ftd_siso_out_tx),
    .ftd_siso_out_single(ftd_siso_out_single),
    .ftd_siso_out_last(ftd_siso_out_last),
    .ftd_llr_c2(ftd_llr_c2),
    .ftd_llr_xw_valid(ftd_llr_xw_valid),
    .ftd_eng_abandoned(ftd_eng_abandoned),
    .ftd_llr_xw_addr(ftd_llr_xw_addr),
    .ftd_llr_xw_data(ftd_llr_xw_data),
    .ftd_llr_half_done(ftd_llr_half_done),
    .ro_write(ftd_llr_ro_in_valid),
    .ro_write_addr({u_reorder.write_slot, u_reorder.write_offset}),
    .ro_write_k(u_reorder.ftd_llr_ro_in_k),
    .ro_read(u_reorder.read_fire),
    .ro_read_addr({u_reorder.read_slot, u_reorder.read_offset}),
    .dec_write(ftd_llr_dw_valid),
    .dec_bank_write_zero(u_dec.g_bank[0].u_ram.we),
    .dec_bank_write_one(u_dec.g_bank[1].u_ram.we)
);
