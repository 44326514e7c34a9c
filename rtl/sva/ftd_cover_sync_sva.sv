// Synchronizer cover points

module ftd_cover_sync_sva (
    input logic clk,
    input logic rst_n,
    input logic ftd_sync_miss,
    input logic ftd_sync_loss
);

  // Tracking events
  c_predicted_marker :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_miss);

  c_loss_of_lock :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_loss);

endmodule

bind ftd_sync ftd_cover_sync_sva u_cover_sync_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_sync_miss(ftd_sync_miss),
    .ftd_sync_loss(ftd_sync_loss)
);
