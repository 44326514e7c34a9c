// Egress cover points

module ftd_cover_out_sva #(
    parameter int COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic ftd_out_drop_left,
    input logic [COUNT_W-1:0] ftd_out_drop_count
);

  // Drop records
  c_drop_record :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_out_drop_left);

  c_drop_run :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_out_drop_left && ftd_out_drop_count > 1);

  // Egress stall
  c_egress_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule

bind ftd_out ftd_cover_out_sva #(
    .COUNT_W(FTD_DROP_COUNT_W)
) u_cover_out_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .ftd_out_drop_left(ftd_out_drop_left),
    .ftd_out_drop_count(ftd_out_drop_count)
);
