// Ring cover points

module ftd_cover_ring_sva #(
    parameter int SLIP_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_sync_desc_valid,
    input logic [2:0] ftd_sync_desc_start,
    input logic signed [SLIP_W-1:0] ftd_sync_desc_slip,
    input logic inverted,
    input logic write_wrap,
    input logic guard_drop,
    input logic full_drop
);

  // Write address wrap and drops
  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) write_wrap);

  c_drop_guard :
  cover property (@(posedge clk) disable iff (!rst_n) guard_drop);

  c_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) full_drop);

  // Descriptor fields
  c_polarity_normal :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && !inverted);

  c_polarity_inverted :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && inverted);

  // Start offsets and slips
  c_start_0 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 0);

  c_start_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 1);

  c_start_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 2);

  c_start_3 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 3);

  c_start_4 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 4);

  c_start_5 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 5);

  c_start_6 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 6);

  c_start_7 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_start == 7);

  c_slip_minus_3 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slip == SLIP_W'(-3));

  c_slip_minus_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slip == SLIP_W'(-2));

  c_slip_minus_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slip == SLIP_W'(-1));

  c_slip_0 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slip == SLIP_W'(0));

  c_slip_plus_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slip == SLIP_W'(1));

  c_slip_plus_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slip == SLIP_W'(2));

  c_slip_plus_3 :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slip == SLIP_W'(3));

endmodule

bind ftd_ring ftd_cover_ring_sva #(
    .SLIP_W(FTD_SLIP_W)
) u_cover_ring_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_sync_desc_valid(ftd_sync_desc_valid),
    .ftd_sync_desc_start(ftd_sync_desc_start[2:0]),
    .ftd_sync_desc_slip(ftd_sync_desc_slip),
    .inverted(ftd_sync_desc_flags[0]),
    .write_wrap(word_done && (write_word == LAST_WORD)),
    .guard_drop(guard_drop),
    .full_drop(full_drop)
);
