// Engine cover points

module ftd_cover_eng_sva #(
    parameter int REASON_W = 4,
    parameter int SETUP_W  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_eng_done,
    input logic [REASON_W-1:0] ftd_eng_done_reason,
    input logic ftd_eng_done_slot,
    input logic assign_frame,
    input logic ftd_ctl_slot,
    input logic ftd_seq_decode_slot,
    input logic ftd_seq_half_start,
    input logic half_end,
    input logic [SETUP_W-1:0] ftd_bm_setup_busy
);

  logic half_running;

  // Track the half in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_running <= 1'b0;
    end else if (ftd_seq_half_start) begin
      half_running <= 1'b1;
    end else if (half_end) begin
      half_running <= 1'b0;
    end
  end

  // Stop reasons
  c_stop_limit :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_reason == 0);

  c_stop_s2 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_reason == 1);

  c_stop_crc :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_reason == 2);

  c_stop_combined :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_reason == 3);

  c_stop_budget :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_reason == 4);

  c_stop_table :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_reason == 5);

  // Code slots
  c_done_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_eng_done && ftd_eng_done_slot);

  c_overlap_two_slots :
  cover property (@(posedge clk) disable iff (!rst_n)
      assign_frame && half_running && (ftd_ctl_slot != ftd_seq_decode_slot));

  c_setup_during_half :
  cover property (@(posedge clk) disable iff (!rst_n) half_running && (ftd_bm_setup_busy != '0));

endmodule

// A radix-4 half ends when its last extrinsic write is taken, a radix-2
// half at its last lambda.
bind ftd_engine ftd_cover_eng_sva #(
    .REASON_W(FTD_REASON_W),
    .SETUP_W (FTD_ENG_SLOTS)
) u_cover_eng_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_eng_done(ftd_eng_done),
    .ftd_eng_done_reason(ftd_eng_done_reason),
    .ftd_eng_done_slot(ftd_eng_done_slot),
    .assign_frame(ftd_ring_copy_valid && ftd_ring_copy_engine && ftd_ring_copy_first),
    .ftd_ctl_slot(ftd_ctl_slot),
    .ftd_seq_decode_slot(ftd_seq_decode_slot),
    .ftd_seq_half_start(ftd_seq_half_start),
    .half_end((RADIX == 4) ? ftd_pi_xw_done : ftd_llr_half_done),
    .ftd_bm_setup_busy(ftd_bm_setup_busy)
);
