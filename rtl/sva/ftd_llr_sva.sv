// Output stage checker

module ftd_llr_sva (
    clk,
    rst_n,
    ftd_csr_n,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_dec_bank,
    ftd_siso_out_valid,
    ftd_siso_out_k,
    ftd_siso_out_tx,
    ftd_siso_out_last,
    ftd_llr_c2,
    ftd_llr_xw_valid,
    ftd_eng_abandoned,
    ftd_llr_xw_addr,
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

  input logic clk;
  input logic rst_n;
  input logic [FTD_N_W-1:0] ftd_csr_n;
  input logic [FTD_PUNCT_MASKS_W-1:0] ftd_csr_punct_masks;
  input logic [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  input logic ftd_seq_half_start;
  input logic ftd_seq_half_c2;
  input logic ftd_seq_dec_bank;
  input logic ftd_siso_out_valid;
  input logic [FTD_N_W-1:0] ftd_siso_out_k;
  input logic [FTD_LLR_HARD_W-1:0] ftd_siso_out_tx;
  input logic ftd_siso_out_last;
  input logic ftd_llr_c2;
  input logic ftd_llr_xw_valid;
  input logic ftd_eng_abandoned;
  input logic [FTD_N_W-1:0] ftd_llr_xw_addr;
  input logic ftd_llr_half_done;
  input logic ro_write;
  input logic [FTD_WIN_W:0] ro_write_addr;
  input logic [FTD_N_W-1:0] ro_write_k;
  input logic ro_read;
  input logic [FTD_WIN_W:0] ro_read_addr;
  input logic dec_write;
  input logic dec_bank_write_zero;
  input logic dec_bank_write_one;

  localparam int RO_DEPTH = 2 * FTD_WIN;

  // Extrinsic writes of the half
  logic xw_written[FTD_N_MAX];
  int unsigned xw_count;

  // Reorder occupancy and expected order
  logic [RO_DEPTH-1:0] ro_filled;
  logic [FTD_N_W-1:0] ro_step[RO_DEPTH];
  int unsigned ro_expected;

  // Step stream of the half
  logic step_seen;
  logic [FTD_N_W-1:0] step_previous;
  int unsigned step_next;
  int unsigned last_window_start;
  int unsigned period;
  logic [FTD_OUTS_REG-1:0] step_mask;
  logic [FTD_LLR_HARD_W-1:0] step_tx;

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
      if (ftd_llr_xw_valid && 32'(ftd_llr_xw_addr) < FTD_N_MAX) begin
        xw_written[ftd_llr_xw_addr] <= 1'b1;
        xw_count <= xw_count + 1;
      end
      if (ro_read) begin
        ro_filled[ro_read_addr] <= 1'b0;
        ro_expected <= ro_expected + 1;
      end
      if (ro_write) begin
        ro_filled[ro_write_addr] <= 1'b1;
        ro_step[ro_write_addr]   <= ro_write_k;
      end
      if (ftd_siso_out_valid) begin
        step_seen <= 1'b1;
        step_previous <= ftd_siso_out_k;
      end
    end
  end

  // Expected next step, windows ascending and steps descending
  always_comb begin
    int unsigned top;
    if (!step_seen) begin
      top = FTD_WIN - 1;
    end else if (step_previous[FTD_WIN_W-1:0] != 0) begin
      top = 32'(step_previous) - 1;
    end else begin
      top = 32'(step_previous) + 2 * FTD_WIN - 1;
    end
    step_next = top < 32'(ftd_csr_n) ? top : 32'(ftd_csr_n) - 1;
    last_window_start = (32'(ftd_csr_n) - 1) & ~(FTD_WIN - 1);
    period = 32'(ftd_csr_punct_period) + 1;
    step_mask = ftd_csr_punct_masks[FTD_OUTS_REG*(32'(ftd_siso_out_k)%period)+:FTD_OUTS_REG];
    step_tx = {
      step_mask[FTD_MASK_SYS],
      step_mask[FTD_MASK_P1A],
      step_mask[FTD_MASK_P2A],
      step_mask[FTD_MASK_P3A]
    };
  end

  // Every extrinsic address written once per half
  a_xw_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_llr_xw_valid |-> ftd_llr_xw_addr < ftd_csr_n);

  a_xw_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_llr_xw_valid |-> !xw_written[ftd_llr_xw_addr]);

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
      ftd_llr_half_done && !ftd_llr_c2 |-> ro_expected == 32'(ftd_csr_n) && ro_filled == '0);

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
      ftd_siso_out_valid |-> 32'(ftd_siso_out_k) == step_next);

  a_step_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid |-> ftd_siso_out_last == (32'(ftd_siso_out_k) == last_window_start));

  a_step_constituent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid |-> ftd_seq_half_c2 == ftd_llr_c2);

  a_step_tx :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid && !ftd_llr_c2 |-> ftd_siso_out_tx == step_tx);

  a_no_step_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start |-> !ftd_siso_out_valid);

  // Half ends of both constituents
  c_half_done_c1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_llr_half_done && !ftd_llr_c2);

  c_half_done_c2 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_llr_half_done && ftd_llr_c2);

endmodule

bind ftd_llr ftd_llr_sva u_llr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_csr_n(ftd_csr_n),
    .ftd_csr_punct_masks(ftd_csr_punct_masks),
    .ftd_csr_punct_period(ftd_csr_punct_period),
    .ftd_seq_half_start(ftd_seq_half_start),
    .ftd_seq_half_c2(ftd_seq_half_c2),
    .ftd_seq_dec_bank(ftd_seq_dec_bank),
    .ftd_siso_out_valid(ftd_siso_out_valid),
    .ftd_siso_out_k(ftd_siso_out_k),
    .ftd_siso_out_tx(ftd_siso_out_tx),
    .ftd_siso_out_last(ftd_siso_out_last),
    .ftd_llr_c2(ftd_llr_c2),
    .ftd_llr_xw_valid(ftd_llr_xw_valid),
    .ftd_eng_abandoned(ftd_eng_abandoned),
    .ftd_llr_xw_addr(ftd_llr_xw_addr),
    .ftd_llr_half_done(ftd_llr_half_done),
    .ro_write(u_reorder.ftd_llr_ro_in_valid),
    .ro_write_addr({u_reorder.write_slot, u_reorder.write_offset}),
    .ro_write_k(u_reorder.ftd_llr_ro_in_k),
    .ro_read(u_reorder.read_fire),
    .ro_read_addr({u_reorder.read_slot, u_reorder.read_offset}),
    .dec_write(ftd_llr_dw_valid),
    .dec_bank_write_zero(u_dec.g_bank[0].u_ram.we),
    .dec_bank_write_one(u_dec.g_bank[1].u_ram.we)
);
