// Register file checker

module ftd_csr_sva #(
    parameter int PROFILE_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic irq,
    input logic quiesced,
    input logic ctrl_quiesce,
    input logic [1:0] slot_quiesce,
    input logic [1:0] slot_quiesced,
    input logic [1:0] slot_live,
    input logic [1:0] slot_valid,
    input logic [21:0] active_base,
    input logic [23:0] active_end,
    input logic [21:0] shadow_base,
    input logic [27:0] shadow_n,
    input logic [1:0] slot_ready,
    input logic [1:0] slot_loaded,
    input logic apply_start,
    input logic write_en,
    input logic [13:0] in_flight_all,
    input logic table_store_taken,
    input logic table_busy,
    input logic write_table,
    input logic [1:0] table_store_hit,
    input logic [11:0] staged_word,
    input logic ftd_csr_apply,
    input logic ftd_csr_apply_slot,
    input logic ftd_csr_apply_shared,
    input logic [1:0] ftd_csr_accept,
    input logic ftd_csr_flush,
    input logic ftd_in_flushing,
    input logic [PROFILE_W-1:0] profile,
    input logic ftd_csr_pi_load_valid,
    input logic [13:0] ftd_csr_pi_load_index,
    input logic ftd_csr_pi_commit,
    input logic ftd_csr_pi_rd_valid,
    input logic [13:0] ftd_csr_pi_rd_index,
    input logic ftd_pi_load_done,
    input logic ftd_pi_rd_done
);

  localparam int PI_ENTRIES = 8920;
  localparam int READ_TIMEOUT = 64;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Track what each channel has taken and not yet answered
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic table_open;
  logic load_open;
  logic [1:0] apply_judged;
  logic handing;
  logic [11:0] handed_word;
  logic [1:0] handed_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open <= 1'b0;
      ar_open <= 1'b0;
      table_open <= 1'b0;
      load_open <= 1'b0;
      apply_judged <= 2'b00;
    end else begin
      if (apply_start) apply_judged <= slot_quiesced;
      else if (s_axil_bvalid && s_axil_bready) apply_judged <= 2'b00;
      if (s_axil_awvalid && s_axil_awready) aw_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) aw_open <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) w_open <= 1'b0;
      if (s_axil_arvalid && s_axil_arready) ar_open <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) ar_open <= 1'b0;
      if (ftd_csr_pi_rd_valid) table_open <= 1'b1;
      else if (ftd_pi_rd_done) table_open <= 1'b0;
      load_open <= (load_open || handing) && !ftd_pi_load_done;
    end
  end

  // Ready and valid are low in reset
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !irq);

  // The master holds a request until it is taken
  a_aw_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));

  a_w_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  a_ar_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));

  // The slave holds a response until it is taken
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  a_resp_code :
  assert property ((s_axil_bvalid -> s_axil_bresp inside {RESP_OKAY, RESP_SLVERR}) &&
                   (s_axil_rvalid -> s_axil_rresp inside {RESP_OKAY, RESP_SLVERR}));

  // One write and one read at a time, and no answer without a request
  a_one_write_address :
  assert property (aw_open |-> !s_axil_awready);

  a_one_write_data :
  assert property (w_open |-> !s_axil_wready);

  a_one_read :
  assert property (ar_open |-> !s_axil_arready);

  a_b_requested :
  assert property (s_axil_bvalid |-> aw_open && w_open);

  a_r_requested :
  assert property (s_axil_rvalid |-> ar_open);

  a_read_answered :
  assert property (ar_open |-> ##[0:READ_TIMEOUT] s_axil_rvalid);

  a_controls_known :
  assert property (!$isunknown(
      {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq}
  ));

  // A flush holds QUIESCED low, and a request during one has no effect
  a_not_quiesced_while_flushing :
  assert property (ftd_in_flushing |-> !quiesced);

  a_flush_request_known :
  assert property (!$isunknown(ftd_csr_flush));

  // The profile changes only at an apply of a quiesced slot
  // Judge the quiesce state of the apply's start cycle, because a flush
  // written with the apply drops QUIESCED before the commit.
  a_profile_stable :
  assert property (!$stable(profile) |-> apply_judged[ftd_csr_apply_slot] && ftd_csr_apply);

  a_apply_quiesced :
  assert property (ftd_csr_apply |-> apply_judged[ftd_csr_apply_slot]);

  a_apply_shared_quiesced :
  assert property (ftd_csr_apply_shared |-> ftd_csr_apply && (&apply_judged));

  // The apply judges its checks a cycle after its start, so what they read must hold
  a_apply_inputs_held :
  assert property (apply_start |=> !write_en && $stable(
      {shadow_base, shadow_n, active_base, active_end, slot_valid, slot_ready, slot_loaded}
  ));

  a_apply_answered :
  assert property (ftd_csr_apply |-> s_axil_bvalid && s_axil_bresp == RESP_OKAY && $rose(
      s_axil_bvalid
  ));

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_accept_not_quiescing :
    assert property (ftd_csr_accept[slot] |-> !ctrl_quiesce && !slot_quiesce[slot] && slot_valid[slot]);
  end

  // Find the slots whose active region holds the word handed to the port
  assign handing = ftd_csr_pi_load_valid || ftd_csr_pi_commit;
  assign handed_word = ftd_csr_pi_commit ? staged_word : {1'b0, ftd_csr_pi_load_index[13:3]};

  for (genvar slot = 0; slot < 2; slot++) begin : g_region
    assign handed_hit[slot] = ({1'b0, active_base[slot*11+:11]} <= handed_word) &&
        (handed_word < active_end[slot*12+:12]);
  end

  // No store into the region of a slot that is not quiesced
  a_store_outside_live :
  assert property (table_store_taken |-> (table_store_hit & slot_live) == 2'b00);

  a_no_write_while_storing :
  assert property (table_busy |-> write_table);

  a_handed_outside_used :
  assert property (handing |-> !(handed_hit[0] && (ftd_csr_accept[0] || in_flight_all[6:0] != '0)) &&
                   !(handed_hit[1] && (ftd_csr_accept[1] || in_flight_all[13:7] != '0)));

  // One table access at the port at a time
  a_one_table_access :
  assert property (handing || ftd_csr_pi_rd_valid |-> !load_open && !table_open &&
                   !(ftd_csr_pi_load_valid && ftd_csr_pi_commit) && !(handing && ftd_csr_pi_rd_valid));

  a_load_done_expected :
  assert property (ftd_pi_load_done |-> load_open || handing);

  a_load_in_range :
  assert property (ftd_csr_pi_load_valid |-> int'(ftd_csr_pi_load_index) < PI_ENTRIES);

  a_table_read_in_range :
  assert property (ftd_csr_pi_rd_valid |-> int'(ftd_csr_pi_rd_index) < PI_ENTRIES && !table_open);

  a_table_read_done :
  assert property (ftd_pi_rd_done |-> table_open);

  a_table_controls_known :
  assert property (!$isunknown(
      {ftd_csr_pi_load_valid, ftd_csr_pi_commit, ftd_csr_pi_rd_valid, ftd_csr_apply}
  ));

  // Cover the interesting cases
  c_apply :
  cover property (ftd_csr_apply);
  c_apply_refused :
  cover property ($rose(s_axil_bvalid) && s_axil_bresp == RESP_SLVERR);
  c_write_and_read :
  cover property (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready &&
                                     s_axil_arvalid && s_axil_arready);
  c_data_first :
  cover property (s_axil_wvalid && s_axil_wready && !s_axil_awvalid);
  c_table_read :
  cover property (ftd_pi_rd_done);

endmodule

bind ftd_csr ftd_csr_sva #(
    .PROFILE_W($bits(
        {
          ftd_csr_n,
          ftd_csr_labels_a,
          ftd_csr_labels_b,
          ftd_csr_punct_masks,
          ftd_csr_punct_period,
          ftd_csr_tail_mask,
          ftd_csr_cw_len,
          ftd_csr_reg_len,
          ftd_csr_frame_len,
          ftd_csr_marker,
          ftd_csr_marker_len,
          ftd_csr_derand_en,
          ftd_csr_derand_taps,
          ftd_csr_derand_seed,
          ftd_csr_derand_len,
          ftd_csr_kappa,
          ftd_csr_acq_len,
          ftd_csr_stop_mode,
          ftd_csr_iter_max,
          ftd_csr_theta,
          ftd_csr_crc_en,
          ftd_csr_crc_wide,
          ftd_csr_crc_poly,
          ftd_csr_crc_init,
          ftd_csr_corr,
          ftd_csr_conf_count,
          ftd_csr_miss_limit,
          ftd_csr_acq_thresh,
          ftd_csr_track_thresh,
          ftd_csr_gain_scale,
          ftd_csr_gain_fixed,
          ftd_csr_gain_default,
          ftd_csr_budget
        }
    ))
) u_csr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .quiesced(quiesced),
    .ctrl_quiesce(ctrl_quiesce),
    .slot_quiesce(slot_quiesce),
    .slot_quiesced(slot_quiesced),
    .slot_live(slot_live),
    .slot_valid(ftd_csr_slot_valid),
    .active_base(active_base),
    .active_end(active_end),
    .shadow_base(shadow_base),
    .shadow_n(shadow_n),
    .slot_ready(slot_ready),
    .slot_loaded(slot_loaded),
    .apply_start(apply_start),
    .write_en(write_en),
    .in_flight_all(u_slots.in_flight_all),
    .table_store_taken(table_data_taken || table_commit_taken),
    .table_busy(table_busy),
    .write_table(u_write.write_state == 2'd2),
    .table_store_hit(table_store_hit),
    .staged_word(u_table.staged_word),
    .ftd_csr_apply(ftd_csr_apply),
    .ftd_csr_apply_slot(ftd_csr_apply_slot),
    .ftd_csr_apply_shared(ftd_csr_apply_shared),
    .ftd_csr_accept(ftd_csr_accept),
    .ftd_csr_flush(ftd_csr_flush),
    .ftd_in_flushing(ftd_in_flushing),
    .profile({
      ftd_csr_n,
      ftd_csr_labels_a,
      ftd_csr_labels_b,
      ftd_csr_punct_masks,
      ftd_csr_punct_period,
      ftd_csr_tail_mask,
      ftd_csr_cw_len,
      ftd_csr_reg_len,
      ftd_csr_frame_len,
      ftd_csr_marker,
      ftd_csr_marker_len,
      ftd_csr_derand_en,
      ftd_csr_derand_taps,
      ftd_csr_derand_seed,
      ftd_csr_derand_len,
      ftd_csr_kappa,
      ftd_csr_acq_len,
      ftd_csr_stop_mode,
      ftd_csr_iter_max,
      ftd_csr_theta,
      ftd_csr_crc_en,
      ftd_csr_crc_wide,
      ftd_csr_crc_poly,
      ftd_csr_crc_init,
      ftd_csr_corr,
      ftd_csr_conf_count,
      ftd_csr_miss_limit,
      ftd_csr_acq_thresh,
      ftd_csr_track_thresh,
      ftd_csr_gain_scale,
      ftd_csr_gain_fixed,
      ftd_csr_gain_default,
      ftd_csr_budget
    }),
    .ftd_csr_pi_load_valid(ftd_csr_pi_load_valid),
    .ftd_csr_pi_load_index(ftd_csr_pi_load_index),
    .ftd_csr_pi_commit(ftd_csr_pi_commit),
    .ftd_csr_pi_rd_valid(ftd_csr_pi_rd_valid),
    .ftd_csr_pi_rd_index(ftd_csr_pi_rd_index),
    .ftd_pi_load_done(ftd_pi_load_done),
    .ftd_pi_rd_done(ftd_pi_rd_done)
);
