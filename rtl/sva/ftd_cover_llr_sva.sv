// Output stage cover points

module ftd_cover_llr_sva #(
    parameter int LLR_W   = 6,
    parameter int KAPPA_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [KAPPA_W-1:0] ftd_csr_kappa,
    input logic ftd_siso_out_valid,
    input logic signed [LLR_W-1:0] ftd_siso_out_rs
);

  localparam logic signed [LLR_W-1:0] LLR_MAX = (1 <<< (LLR_W - 1)) - 1;
  localparam logic [KAPPA_W-1:0] KAPPA_MAX = '1;

  // Saturated systematic input at the largest scale
  c_saturated_kappa_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_siso_out_valid && ftd_csr_kappa == KAPPA_MAX
      && (ftd_siso_out_rs == LLR_MAX || ftd_siso_out_rs == -LLR_MAX));

endmodule

bind ftd_llr ftd_cover_llr_sva #(
    .LLR_W  (FTD_LLR_W),
    .KAPPA_W(FTD_KAPPA_W)
) u_cover_llr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_csr_kappa(ftd_csr_kappa),
    .ftd_siso_out_valid(ftd_siso_out_valid),
    .ftd_siso_out_rs(ftd_siso_out_rs[0+:FTD_LLR_W])
);
