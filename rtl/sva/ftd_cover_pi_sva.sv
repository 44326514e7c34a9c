// Permutation RAM cover points

module ftd_cover_pi_sva (
    input logic clk,
    input logic rst_n,
    input logic ftd_pi_ecc_corr,
    input logic ftd_pi_ecc_uncorr
);

  // SECDED outcomes
  c_ecc_single :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_pi_ecc_corr);

  c_ecc_double :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_pi_ecc_uncorr);

endmodule

bind ftd_pi ftd_cover_pi_sva u_cover_pi_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_pi_ecc_corr(ftd_pi_ecc_corr),
    .ftd_pi_ecc_uncorr(ftd_pi_ecc_uncorr)
);
