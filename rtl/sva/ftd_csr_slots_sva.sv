// Slot accounting checker

module ftd_csr_slots_sva #(
    parameter int SLOTS = 2,
    parameter int IN_FLIGHT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic ftd_sync_desc_valid,
    input logic ftd_sync_desc_slot,
    input logic ftd_out_frame_left,
    input logic ftd_out_frame_slot,
    input logic ftd_ring_drop_valid,
    input logic ftd_ring_drop_slot,
    input logic [SLOTS*IN_FLIGHT_W-1:0] in_flight_all,
    input logic [SLOTS-1:0] quiesced,
    input logic [SLOTS-1:0] accept,
    input logic [SLOTS-1:0] valid,
    input logic [SLOTS-1:0] ready
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [IN_FLIGHT_W-1:0] in_flight;
    int arrived;
    int leaving;

    assign in_flight = in_flight_all[slot*IN_FLIGHT_W+:IN_FLIGHT_W];
    assign arrived = int'(ftd_sync_desc_valid && ftd_sync_desc_slot == slot);
    assign leaving = int'(ftd_out_frame_left && ftd_out_frame_slot == slot) +
        int'(ftd_ring_drop_valid && ftd_ring_drop_slot == slot);

    // Count every frame out that came in, and never past the counter
    a_in_flight_no_underflow :
    assert property (leaving <= int'(in_flight) + arrived);

    a_in_flight_no_overflow :
    assert property (int'(in_flight) + arrived - leaving < (1 << IN_FLIGHT_W));

    // Quiesced only with none of the slot's frames in the block
    a_quiesced_empty :
    assert property (quiesced[slot] |-> in_flight == '0 && !accept[slot]);

    a_ready_valid :
    assert property (ready[slot] |-> valid[slot]);

    c_quiesced_other_busy :
    cover property (quiesced[slot] && in_flight_all[(1-slot)*IN_FLIGHT_W+:IN_FLIGHT_W] != '0);
  end

endmodule

bind ftd_csr_slots ftd_csr_slots_sva #(
    .SLOTS(SLOTS),
    .IN_FLIGHT_W(IN_FLIGHT_W)
) u_slots_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_sync_desc_valid(ftd_sync_desc_valid),
    .ftd_sync_desc_slot(ftd_sync_desc_slot),
    .ftd_out_frame_left(ftd_out_frame_left),
    .ftd_out_frame_slot(ftd_out_frame_slot),
    .ftd_ring_drop_valid(ftd_ring_drop_valid),
    .ftd_ring_drop_slot(ftd_ring_drop_slot),
    .in_flight_all(in_flight_all),
    .quiesced(quiesced),
    .accept(accept),
    .valid(valid),
    .ready(ready)
);
