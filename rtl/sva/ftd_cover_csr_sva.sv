// Register file cover points

module ftd_cover_csr_sva #(
    parameter int ERR_W = 4,
    parameter int SLOTS = 2,
    parameter int ADDR_W = 12,
    parameter logic [ADDR_W-1:0] PI_DATA_ADDR = '0
) (
    input logic clk,
    input logic rst_n,
    input logic [ERR_W-1:0] apply_err,
    input logic apply_end,
    input logic apply_shared,
    input logic [ERR_W-1:0] apply_error,
    input logic write_fire,
    input logic write_pi_addr,
    input logic write_pi_data,
    input logic write_pi_commit,
    input logic [SLOTS-1:0] addr_hit,
    input logic [SLOTS-1:0] store_hit,
    input logic [SLOTS-1:0] entry_hit,
    input logic [SLOTS-1:0] live,
    input logic read_answer,
    input logic [ADDR_W-1:0] read_addr,
    input logic [SLOTS-1:0] quiesced,
    input logic [SLOTS-1:0] busy
);

  logic slot_apply_end;
  logic live_write;
  logic live_read;

  // Applies of one slot, which leave the shared registers alone
  assign slot_apply_end = apply_end && !apply_shared;

  // Table accesses into the region of a live slot
  assign live_write = write_fire && ((write_pi_addr && |(addr_hit & live)) ||
      ((write_pi_data || write_pi_commit) && |(store_hit & live)));
  assign live_read = read_answer && (read_addr == PI_DATA_ADDR) && |(entry_hit & live);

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

  c_apply_error_12 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 12);

  c_apply_error_13 :
  cover property (@(posedge clk) disable iff (!rst_n) apply_err == 13);

  // Error codes of a slot apply
  c_slot_apply_error_1 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 1);

  c_slot_apply_error_2 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 2);

  c_slot_apply_error_3 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 3);

  c_slot_apply_error_4 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 4);

  c_slot_apply_error_5 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 5);

  c_slot_apply_error_7 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 7);

  c_slot_apply_error_10 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 10);

  c_slot_apply_error_11 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 11);

  c_slot_apply_error_13 :
  cover property (@(posedge clk) disable iff (!rst_n) slot_apply_end && apply_error == 13);

  // Refused table accesses
  c_table_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) live_write);

  c_table_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) live_read);

  // One slot quiesced while the other has frames in the block
  c_quiesced_other_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      (quiesced[0] && busy[1]) || (quiesced[1] && busy[0]));

endmodule

bind ftd_csr ftd_cover_csr_sva #(
    .ERR_W(FTD_APPLY_ERR_W),
    .SLOTS(SLOTS),
    .ADDR_W(FTD_CSR_ADDR_W),
    .PI_DATA_ADDR(FTD_REG_PI_DATA)
) u_cover_csr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .apply_err(apply_err),
    .apply_end(apply_busy && apply_done),
    .apply_shared(u_profile.shared_held),
    .apply_error(apply_error),
    .write_fire(u_write.write_fire),
    .write_pi_addr(u_table.write_pi_addr),
    .write_pi_data(u_table.write_pi_data),
    .write_pi_commit(u_table.write_pi_commit),
    .addr_hit(u_table.addr_hit),
    .store_hit(u_table.table_store_hit),
    .entry_hit(u_table.entry_hit),
    .live(slot_live),
    .read_answer(s_axil_rvalid && s_axil_rready),
    .read_addr(read_addr),
    .quiesced(slot_quiesced),
    .busy({u_slots.g_slot[1].in_flight != '0, u_slots.g_slot[0].in_flight != '0})
);
