// Recursion cover points

module ftd_cover_siso_sva #(
    parameter int ACQ_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_seq_half_start,
    input logic [5:0] window_offset,
    input logic [ACQ_W-1:0] ftd_csr_acq_len
);

  // Acquisition lengths at a half start
  c_acq_0 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start && ftd_csr_acq_len == 0);

  c_acq_64 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start && ftd_csr_acq_len == 64);

  c_acq_80 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start && ftd_csr_acq_len == 80);

  c_acq_128 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start && ftd_csr_acq_len == 128);

  // Partial last window
  c_n_partial_window :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_seq_half_start && window_offset != 0);

endmodule

bind ftd_siso ftd_cover_siso_sva #(
    .ACQ_W(FTD_ACQ_W)
) u_cover_siso_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_seq_half_start(ftd_seq_half_start),
    .window_offset(ftd_csr_n[5:0]),
    .ftd_csr_acq_len(ftd_csr_acq_len)
);
