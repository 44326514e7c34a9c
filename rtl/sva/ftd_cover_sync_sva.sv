// Synchronizer cover points

module ftd_cover_sync_sva #(
    parameter int FLAGS_W = 8,
    parameter int SLIP_W = 8,
    parameter int FLAG_INVERTED = 0,
    parameter int FLAG_LEAD_PREDICTED = 1,
    parameter int FLAG_FIRST_AFTER_ACQ = 4
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_sync_miss,
    input logic ftd_sync_loss,
    input logic ftd_sync_desc_valid,
    input logic [FLAGS_W-1:0] ftd_sync_desc_flags,
    input logic [SLIP_W-1:0] ftd_sync_desc_slip,
    input logic ftd_sync_desc_slot,
    input logic refused_quiesced,
    input logic refused_invalid
);

  logic last_valid;
  logic last_slot;
  logic last_inverted;
  logic switched;

  // Keep the slot and polarity of the last frame accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_slot <= 1'b0;
      last_inverted <= 1'b0;
    end else if (ftd_sync_desc_valid) begin
      last_valid <= 1'b1;
      last_slot <= ftd_sync_desc_slot;
      last_inverted <= ftd_sync_desc_flags[FLAG_INVERTED];
    end
  end

  // A switch is a change of slot between two frames of one lock
  assign switched = ftd_sync_desc_valid && last_valid && !ftd_sync_desc_flags[FLAG_FIRST_AFTER_ACQ] &&
      (ftd_sync_desc_slot != last_slot);

  // Tracking events
  c_predicted_marker :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_miss);

  c_loss_of_lock :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_loss);

  // Code slots
  c_slot_1_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) ftd_sync_desc_valid && ftd_sync_desc_slot);

  c_switch_located :
  cover property (@(posedge clk) disable iff (!rst_n)
      switched && !ftd_sync_desc_flags[FLAG_LEAD_PREDICTED]);

  c_switch_predicted :
  cover property (@(posedge clk) disable iff (!rst_n)
      switched && ftd_sync_desc_flags[FLAG_LEAD_PREDICTED]);

  c_switch_slipped :
  cover property (@(posedge clk) disable iff (!rst_n) switched && ftd_sync_desc_slip != '0);

  c_switch_flipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      switched && (ftd_sync_desc_flags[FLAG_INVERTED] != last_inverted));

  c_refused_quiesced :
  cover property (@(posedge clk) disable iff (!rst_n) refused_quiesced);

  c_refused_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) refused_invalid);

endmodule

// A frame of a valid slot is refused at its trailing marker, and a frame of
// an invalid slot when its slot is sampled, so both are taken from inside
// the descriptor unit.
bind ftd_sync ftd_cover_sync_sva #(
    .FLAGS_W(FTD_FLAGS_W),
    .SLIP_W(FTD_SLIP_W),
    .FLAG_INVERTED(FTD_FLAG_INVERTED),
    .FLAG_LEAD_PREDICTED(FTD_FLAG_LEAD_PREDICTED),
    .FLAG_FIRST_AFTER_ACQ(FTD_FLAG_FIRST_AFTER_ACQ)
) u_cover_sync_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_sync_miss(ftd_sync_miss),
    .ftd_sync_loss(ftd_sync_loss),
    .ftd_sync_desc_valid(ftd_sync_desc_valid),
    .ftd_sync_desc_flags(ftd_sync_desc_flags),
    .ftd_sync_desc_slip(ftd_sync_desc_slip),
    .ftd_sync_desc_slot(ftd_sync_desc_slot),
    .refused_quiesced(u_frame.frame_accepting && !u_frame.ftd_csr_accept[u_frame.lead_slot] &&
                      u_frame.ftd_csr_slot_valid[u_frame.lead_slot]),
    .refused_invalid(u_frame.lead_fail)
);
