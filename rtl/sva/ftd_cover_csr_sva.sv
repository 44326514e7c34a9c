// Register file cover points

module ftd_cover_csr_sva #(
    parameter int ERR_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [ERR_W-1:0] apply_err
);

  // Apply error codes
  c_apply_error_1 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 1);

  c_apply_error_2 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 2);

  c_apply_error_3 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 3);

  c_apply_error_4 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 4);

  c_apply_error_5 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 5);

  c_apply_error_6 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 6);

  c_apply_error_7 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 7);

  c_apply_error_8 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 8);

  c_apply_error_9 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 9);

  c_apply_error_10 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 10);

  c_apply_error_11 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 11);

endmodule

bind ftd_csr ftd_cover_csr_sva #(
    .ERR_W(FTD_APPLY_ERR_W)
) u_cover_csr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .apply_err(apply_err)
);
