// Ring cover points

module ftd_cover_ring_sva #(
    parameter int SLIP_W = 8,
    parameter int LANE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_sync_desc_valid,
    input logic signed [SLIP_W-1:0] ftd_sync_desc_slip,
    input logic inverted,
    input logic copy_start,
    input logic [LANE_W-1:0] copy_lane,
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

  // Start lane of each copy
  c_start_0 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(0));

  c_start_1 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(1));

  c_start_2 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(2));

  c_start_3 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(3));

  c_start_4 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(4));

  c_start_5 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(5));

  c_start_6 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(6));

  c_start_7 :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(7));

  // Upper lanes of a radix-4 ring word
  if (LANE_W == 4) begin : g_radix4
    c_start_8 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(8));

    c_start_9 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(9));

    c_start_10 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(10));

    c_start_11 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(11));

    c_start_12 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(12));

    c_start_13 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(13));

    c_start_14 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(14));

    c_start_15 :
    cover property (@(posedge clk) disable iff (!rst_n) copy_start && copy_lane == LANE_W'(15));
  end

  // Slips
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
    .SLIP_W(FTD_SLIP_W),
    .LANE_W(LANE_W)
) u_cover_ring_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_sync_desc_valid(ftd_sync_desc_valid),
    .ftd_sync_desc_slip(ftd_sync_desc_slip),
    .inverted(ftd_sync_desc_flags[0]),
    .copy_start(ftd_ctl_assign),
    .copy_lane(head_start[LANE_W-1:0]),
    .write_wrap(word_done && (write_word == LAST_WORD)),
    .guard_drop(guard_drop),
    .full_drop(full_drop)
);
