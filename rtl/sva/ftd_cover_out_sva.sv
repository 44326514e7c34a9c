// Egress cover points

module ftd_cover_out_sva #(
    parameter int COUNT_W = 16,
    parameter int BANKS   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic ftd_out_drop_left,
    input logic [COUNT_W-1:0] ftd_out_drop_count,
    input logic ftd_out_frame_left,
    input logic ftd_out_frame_slot,
    input logic [BANKS-1:0] bank_done,
    input logic [BANKS-1:0] bank_code_slot
);

  // Drop records
  c_drop_record :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_out_drop_left);

  c_drop_run :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_out_drop_left && ftd_out_drop_count > 1);

  // Egress stall
  c_egress_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  // Code slots
  c_record_slot_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_out_frame_left && ftd_out_frame_slot);

  c_both_slots_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(bank_done & bank_code_slot) && |(bank_done & ~bank_code_slot));

endmodule

bind ftd_out ftd_cover_out_sva #(
    .COUNT_W(FTD_DROP_COUNT_W),
    .BANKS  (SLOTS)
) u_cover_out_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .ftd_out_drop_left(ftd_out_drop_left),
    .ftd_out_drop_count(ftd_out_drop_count),
    .ftd_out_frame_left(ftd_out_frame_left),
    .ftd_out_frame_slot(ftd_out_frame_slot),
    .bank_done(slot_done),
    .bank_code_slot(held_code_slot)
);
