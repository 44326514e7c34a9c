// Engine cover points

module ftd_cover_eng_sva #(
    parameter int REASON_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_eng_done,
    input logic [REASON_W-1:0] ftd_eng_done_reason
);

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

endmodule

bind ftd_engine ftd_cover_eng_sva #(
    .REASON_W(FTD_REASON_W)
) u_cover_eng_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_eng_done(ftd_eng_done),
    .ftd_eng_done_reason(ftd_eng_done_reason)
);
