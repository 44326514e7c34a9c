// Top-level cover points

module ftd_cover_top_sva (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic access
);

  // Reset with a frame in flight
  c_reset_in_traffic :
  cover property (@(posedge clk) rst_n && busy ##1 !rst_n);

  // Access in the first cycle out of reset
  c_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && access);

endmodule

bind ftd_top ftd_cover_top_sva u_cover_top_sva (
    .clk(clk),
    .rst_n(core_rst_n),
    .busy(!(ftd_ring_idle && ftd_out_idle)),
    .access(s_axil_awvalid || s_axil_arvalid || s_axis_tvalid)
);
