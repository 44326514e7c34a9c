// Register file handshake and slot accounting proof

module ftd_csr_formal #(
    parameter ENGINES = 1,
    parameter LANES   = 1,
    parameter LOGMAP  = 0
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rready,
    ftd_in_symbols,
    ftd_in_flushing,
    ftd_in_flush_done,
    ftd_sync_idle,
    ftd_sync_state,
    ftd_sync_polarity,
    ftd_sync_next_seq,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_sync_miss,
    ftd_sync_slip,
    ftd_sync_refused,
    ftd_sync_desc_valid,
    ftd_sync_desc_slot,
    ftd_ring_drop_valid,
    ftd_ring_drop_slot,
    ftd_ring_fill,
    ftd_ring_idle,
    ftd_eng_idle,
    ftd_out_seq,
    ftd_out_frame_left,
    ftd_out_frame_slot,
    ftd_out_frame_iter,
    ftd_out_crc_fail,
    ftd_out_drop_left,
    ftd_out_drop_count,
    ftd_out_idle,
    ftd_pi_load_done,
    ftd_pi_rd_done,
    ftd_pi_rd_data,
    ftd_pi_rd_flags,
    ftd_pi_ecc_corr,
    ftd_pi_ecc_uncorr
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_front_defs.vh"
  `include "ftd_plumb_defs.vh"
  `include "ftd_regs.vh"

  localparam integer BUDGET_W = FTD_BUDGET_ENTRIES * (FTD_ITER_W + FTD_FILL_W);
  localparam integer ACQ_THRESH_W = FTD_ACC_W;
  localparam integer TRACK_THRESH_W = FTD_MAG_W;
  localparam integer SYNC_STATE_W = FTD_STATUS_SYNC_STATE_W;
  localparam integer SLOTS = FTD_SLOTS;
  localparam integer BASE_W = FTD_PROF_SLOT_BASE_W;
  localparam integer WORD_W = BASE_W + 1;

  localparam integer IN_FLIGHT_W = 7;
  localparam integer FRAMES_MAX = 64;
  localparam [1:0] STATE_TABLE = 2'd2;

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic [FTD_CSR_ADDR_W-1:0] s_axil_awaddr;
  input logic [FTD_CSR_PROT_W-1:0] s_axil_awprot;
  input logic s_axil_wvalid;
  input logic [FTD_CSR_DATA_W-1:0] s_axil_wdata;
  input logic [FTD_CSR_STRB_W-1:0] s_axil_wstrb;
  input logic s_axil_bready;
  input logic s_axil_arvalid;
  input logic [FTD_CSR_ADDR_W-1:0] s_axil_araddr;
  input logic [FTD_CSR_PROT_W-1:0] s_axil_arprot;
  input logic s_axil_rready;
  input logic [FTD_SYMIDX_W-1:0] ftd_in_symbols;
  input logic ftd_in_flushing;
  input logic ftd_in_flush_done;
  input logic ftd_sync_idle;
  input logic [SYNC_STATE_W-1:0] ftd_sync_state;
  input logic ftd_sync_polarity;
  input logic [FTD_SEQ_W-1:0] ftd_sync_next_seq;
  input logic ftd_sync_lock;
  input logic ftd_sync_loss;
  input logic ftd_sync_miss;
  input logic ftd_sync_slip;
  input logic ftd_sync_refused;
  input logic ftd_sync_desc_valid;
  input logic ftd_sync_desc_slot;
  input logic ftd_ring_drop_valid;
  input logic ftd_ring_drop_slot;
  input logic [FTD_FILL_W-1:0] ftd_ring_fill;
  input logic ftd_ring_idle;
  input logic [ENGINES-1:0] ftd_eng_idle;
  input logic [FTD_SEQ_W-1:0] ftd_out_seq;
  input logic ftd_out_frame_left;
  input logic ftd_out_frame_slot;
  input logic [FTD_ITER_W-1:0] ftd_out_frame_iter;
  input logic ftd_out_crc_fail;
  input logic ftd_out_drop_left;
  input logic [FTD_DROP_COUNT_W-1:0] ftd_out_drop_count;
  input logic ftd_out_idle;
  input logic ftd_pi_load_done;
  input logic ftd_pi_rd_done;
  input logic [FTD_PI_ENTRY_W-1:0] ftd_pi_rd_data;
  input logic [FTD_PI_FLAGS_W-1:0] ftd_pi_rd_flags;
  input logic ftd_pi_ecc_corr;
  input logic ftd_pi_ecc_uncorr;

  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [FTD_CSR_RESP_W-1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [FTD_CSR_DATA_W-1:0] s_axil_rdata;
  logic [FTD_CSR_RESP_W-1:0] s_axil_rresp;
  logic irq;
  logic ftd_csr_pi_load_valid;
  logic [FTD_N_W-1:0] ftd_csr_pi_load_index;
  logic [FTD_PI_ENTRY_W-1:0] ftd_csr_pi_load_data;
  logic ftd_csr_pi_commit;
  logic [FTD_PI_INJECT_W-1:0] ftd_csr_pi_inject;
  logic ftd_csr_pi_rd_valid;
  logic [FTD_N_W-1:0] ftd_csr_pi_rd_index;
  logic [SLOTS-1:0] ftd_csr_slot_valid;
  logic ftd_csr_slot_source;
  logic ftd_csr_slot_select;
  logic [SLOTS*BASE_W-1:0] ftd_csr_pi_base;
  logic ftd_csr_apply;
  logic ftd_csr_apply_slot;
  logic ftd_csr_apply_shared;
  logic [SLOTS-1:0] ftd_csr_accept;
  logic ftd_csr_flush;
  logic [FTD_FLUSH_IDLE_W-1:0] ftd_csr_flush_idle;
  logic [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  logic [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_a;
  logic [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_b;
  logic [SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  logic [SLOTS*FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  logic [SLOTS*FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  logic [SLOTS*FTD_CW_W-1:0] ftd_csr_cw_len;
  logic [SLOTS*FTD_CW_W-1:0] ftd_csr_reg_len;
  logic [SLOTS*FTD_CW_W-1:0] ftd_csr_frame_len;
  logic [FTD_MARKER_MAX-1:0] ftd_csr_marker;
  logic [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  logic [SLOTS-1:0] ftd_csr_derand_en;
  logic [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  logic [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  logic [SLOTS*FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  logic [SLOTS*FTD_KAPPA_W-1:0] ftd_csr_kappa;
  logic [SLOTS*FTD_ACQ_W-1:0] ftd_csr_acq_len;
  logic [SLOTS*FTD_DEC_STOP_W-1:0] ftd_csr_stop_mode;
  logic [SLOTS*FTD_ITER_W-1:0] ftd_csr_iter_max;
  logic [SLOTS*FTD_THETA_W-1:0] ftd_csr_theta;
  logic [SLOTS-1:0] ftd_csr_crc_en;
  logic [SLOTS-1:0] ftd_csr_crc_wide;
  logic [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_poly;
  logic [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_init;
  logic [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  logic [FTD_CONF_W-1:0] ftd_csr_conf_count;
  logic [FTD_MISS_W-1:0] ftd_csr_miss_limit;
  logic [ACQ_THRESH_W-1:0] ftd_csr_acq_thresh;
  logic [TRACK_THRESH_W-1:0] ftd_csr_track_thresh;
  logic [FTD_GAIN_SCALE_W-1:0] ftd_csr_gain_scale;
  logic ftd_csr_gain_fixed;
  logic [FTD_GAIN_W-1:0] ftd_csr_gain_default;
  logic [FTD_AVG_W-1:0] ftd_csr_gain_avg;
  logic [BUDGET_W-1:0] ftd_csr_budget;

  ftd_csr #(
      .ENGINES(ENGINES),
      .LANES  (LANES),
      .LOGMAP (LOGMAP)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .ftd_in_symbols(ftd_in_symbols),
      .ftd_in_flushing(ftd_in_flushing),
      .ftd_in_flush_done(ftd_in_flush_done),
      .ftd_sync_idle(ftd_sync_idle),
      .ftd_sync_state(ftd_sync_state),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_next_seq(ftd_sync_next_seq),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_sync_miss(ftd_sync_miss),
      .ftd_sync_slip(ftd_sync_slip),
      .ftd_sync_refused(ftd_sync_refused),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_desc_slot(ftd_sync_desc_slot),
      .ftd_ring_drop_valid(ftd_ring_drop_valid),
      .ftd_ring_drop_slot(ftd_ring_drop_slot),
      .ftd_ring_fill(ftd_ring_fill),
      .ftd_ring_idle(ftd_ring_idle),
      .ftd_eng_idle(ftd_eng_idle),
      .ftd_out_seq(ftd_out_seq),
      .ftd_out_frame_left(ftd_out_frame_left),
      .ftd_out_frame_slot(ftd_out_frame_slot),
      .ftd_out_frame_iter(ftd_out_frame_iter),
      .ftd_out_crc_fail(ftd_out_crc_fail),
      .ftd_out_drop_left(ftd_out_drop_left),
      .ftd_out_drop_count(ftd_out_drop_count),
      .ftd_out_idle(ftd_out_idle),
      .ftd_pi_load_done(ftd_pi_load_done),
      .ftd_pi_rd_done(ftd_pi_rd_done),
      .ftd_pi_rd_data(ftd_pi_rd_data),
      .ftd_pi_rd_flags(ftd_pi_rd_flags),
      .ftd_pi_ecc_corr(ftd_pi_ecc_corr),
      .ftd_pi_ecc_uncorr(ftd_pi_ecc_uncorr),
      .ftd_csr_pi_load_valid(ftd_csr_pi_load_valid),
      .ftd_csr_pi_load_index(ftd_csr_pi_load_index),
      .ftd_csr_pi_load_data(ftd_csr_pi_load_data),
      .ftd_csr_pi_commit(ftd_csr_pi_commit),
      .ftd_csr_pi_inject(ftd_csr_pi_inject),
      .ftd_csr_pi_rd_valid(ftd_csr_pi_rd_valid),
      .ftd_csr_pi_rd_index(ftd_csr_pi_rd_index),
      .ftd_csr_slot_valid(ftd_csr_slot_valid),
      .ftd_csr_slot_source(ftd_csr_slot_source),
      .ftd_csr_slot_select(ftd_csr_slot_select),
      .ftd_csr_pi_base(ftd_csr_pi_base),
      .ftd_csr_apply(ftd_csr_apply),
      .ftd_csr_apply_slot(ftd_csr_apply_slot),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
      .ftd_csr_accept(ftd_csr_accept),
      .ftd_csr_flush(ftd_csr_flush),
      .ftd_csr_flush_idle(ftd_csr_flush_idle),
      .ftd_csr_n(ftd_csr_n),
      .ftd_csr_labels_a(ftd_csr_labels_a),
      .ftd_csr_labels_b(ftd_csr_labels_b),
      .ftd_csr_punct_masks(ftd_csr_punct_masks),
      .ftd_csr_punct_period(ftd_csr_punct_period),
      .ftd_csr_tail_mask(ftd_csr_tail_mask),
      .ftd_csr_cw_len(ftd_csr_cw_len),
      .ftd_csr_reg_len(ftd_csr_reg_len),
      .ftd_csr_frame_len(ftd_csr_frame_len),
      .ftd_csr_marker(ftd_csr_marker),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_csr_derand_en(ftd_csr_derand_en),
      .ftd_csr_derand_taps(ftd_csr_derand_taps),
      .ftd_csr_derand_seed(ftd_csr_derand_seed),
      .ftd_csr_derand_len(ftd_csr_derand_len),
      .ftd_csr_kappa(ftd_csr_kappa),
      .ftd_csr_acq_len(ftd_csr_acq_len),
      .ftd_csr_stop_mode(ftd_csr_stop_mode),
      .ftd_csr_iter_max(ftd_csr_iter_max),
      .ftd_csr_theta(ftd_csr_theta),
      .ftd_csr_crc_en(ftd_csr_crc_en),
      .ftd_csr_crc_wide(ftd_csr_crc_wide),
      .ftd_csr_crc_poly(ftd_csr_crc_poly),
      .ftd_csr_crc_init(ftd_csr_crc_init),
      .ftd_csr_corr(ftd_csr_corr),
      .ftd_csr_conf_count(ftd_csr_conf_count),
      .ftd_csr_miss_limit(ftd_csr_miss_limit),
      .ftd_csr_acq_thresh(ftd_csr_acq_thresh),
      .ftd_csr_track_thresh(ftd_csr_track_thresh),
      .ftd_csr_gain_scale(ftd_csr_gain_scale),
      .ftd_csr_gain_fixed(ftd_csr_gain_fixed),
      .ftd_csr_gain_default(ftd_csr_gain_default),
      .ftd_csr_gain_avg(ftd_csr_gain_avg),
      .ftd_csr_budget(ftd_csr_budget)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Track what each channel has taken and not yet answered
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic table_open;
  logic load_open;
  logic handing;

  assign handing = ftd_csr_pi_load_valid || ftd_csr_pi_commit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open <= 1'b0;
      ar_open <= 1'b0;
      table_open <= 1'b0;
      load_open <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        aw_open <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_open <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        w_open <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_open <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        ar_open <= 1'b0;
      end
      if (ftd_csr_pi_rd_valid) begin
        table_open <= 1'b1;
      end else if (ftd_pi_rd_done) begin
        table_open <= 1'b0;
      end
      load_open <= (load_open || handing) && !ftd_pi_load_done;
    end
  end

  // Master keeps AXI4-Lite rules, and the table port answers only what it was given
  logic aw_waiting = 1'b0;
  logic w_waiting = 1'b0;
  logic ar_waiting = 1'b0;
  logic [FTD_CSR_ADDR_W-1:0] aw_held;
  logic [FTD_CSR_DATA_W+FTD_CSR_STRB_W-1:0] w_held;
  logic [FTD_CSR_ADDR_W-1:0] ar_held;

  always @(posedge clk) begin
    aw_waiting <= rst_n && s_axil_awvalid && !s_axil_awready;
    w_waiting <= rst_n && s_axil_wvalid && !s_axil_wready;
    ar_waiting <= rst_n && s_axil_arvalid && !s_axil_arready;
    aw_held <= s_axil_awaddr;
    w_held <= {s_axil_wdata, s_axil_wstrb};
    ar_held <= s_axil_araddr;
  end

  always @(*) begin
    if (aw_waiting) begin
      assume (s_axil_awvalid && (s_axil_awaddr == aw_held));
    end
    if (w_waiting) begin
      assume (s_axil_wvalid && ({s_axil_wdata, s_axil_wstrb} == w_held));
    end
    if (ar_waiting) begin
      assume (s_axil_arvalid && (s_axil_araddr == ar_held));
    end
    if (ftd_pi_rd_done) begin
      assume (table_open);
    end
    if (ftd_pi_load_done) begin
      assume (load_open || handing);
    end
  end

  // Frames of each slot as the units report them
  // A descriptor follows the accept it saw by one cycle, from a busy
  // synchronizer, and a frame leaves or is dropped only once it has entered.
  logic [SLOTS-1:0] accept_prev = {SLOTS{1'b0}};
  logic sync_idle_prev = 1'b1;
  logic [IN_FLIGHT_W-1:0] frames[0:SLOTS-1];
  logic [SLOTS-1:0] arriving;
  logic [SLOTS-1:0] leaving;
  logic [SLOTS-1:0] dropping;

  always @(posedge clk) begin
    accept_prev <= rst_n ? ftd_csr_accept : {SLOTS{1'b0}};
    sync_idle_prev <= !rst_n || ftd_sync_idle;
  end

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_frames
      assign arriving[slot] = ftd_sync_desc_valid && (ftd_sync_desc_slot == slot);
      assign leaving[slot] = ftd_out_frame_left && (ftd_out_frame_slot == slot);
      assign dropping[slot] = ftd_ring_drop_valid && (ftd_ring_drop_slot == slot);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frames[slot] <= {IN_FLIGHT_W{1'b0}};
        end else begin
          frames[slot] <= frames[slot] + arriving[slot] - leaving[slot] - dropping[slot];
        end
      end

      always @(*) begin
        if (arriving[slot]) begin
          assume (accept_prev[slot] && !sync_idle_prev && (frames[slot] < FRAMES_MAX));
        end
        assume ((leaving[slot] + dropping[slot]) <= frames[slot]);
      end
    end
  endgenerate

  // One request per channel, and no answer without a request
  always @(*) begin
    if (!rst_n) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
    end else begin
      if (aw_open) begin
        assert (!s_axil_awready);
      end
      if (w_open) begin
        assert (!s_axil_wready);
      end
      if (ar_open) begin
        assert (!s_axil_arready);
      end
      if (s_axil_bvalid) begin
        assert (aw_open && w_open);
      end
      if (s_axil_rvalid) begin
        assert (ar_open);
      end
    end
  end

  // Responses hold while stalled
  logic b_waiting = 1'b0;
  logic r_waiting = 1'b0;
  logic [FTD_CSR_RESP_W-1:0] bresp_held;
  logic [FTD_CSR_DATA_W+FTD_CSR_RESP_W-1:0] r_held;

  always @(posedge clk) begin
    b_waiting <= rst_n && s_axil_bvalid && !s_axil_bready;
    r_waiting <= rst_n && s_axil_rvalid && !s_axil_rready;
    bresp_held <= s_axil_bresp;
    r_held <= {s_axil_rdata, s_axil_rresp};
    if (rst_n && b_waiting) begin
      assert (s_axil_bvalid && (s_axil_bresp == bresp_held));
    end
    if (rst_n && r_waiting) begin
      assert (s_axil_rvalid && ({s_axil_rdata, s_axil_rresp} == r_held));
    end
  end

  // Slot accounting
  // The counts follow the frames exactly, so they never underflow, and a
  // slot is quiesced only with none of its frames in the block.
  logic [IN_FLIGHT_W-1:0] counted[0:SLOTS-1];
  logic [SLOTS-1:0] slot_quiesced;
  logic [SLOTS-1:0] slot_live;
  logic [SLOTS*BASE_W-1:0] active_base;
  logic [SLOTS*WORD_W-1:0] active_end;

  assign counted[0] = u_csr.u_slots.g_slot[0].in_flight;
  assign counted[1] = u_csr.u_slots.g_slot[1].in_flight;
  assign slot_quiesced = u_csr.slot_quiesced;
  assign slot_live = u_csr.slot_live;
  assign active_base = u_csr.active_base;
  assign active_end = u_csr.active_end;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_accounting
      always @(*) begin
        if (rst_n) begin
          assert (counted[slot] == frames[slot]);
          assert ((leaving[slot] + dropping[slot]) <= (counted[slot] + arriving[slot]));
          if (slot_quiesced[slot]) begin
            assert ((counted[slot] == {IN_FLIGHT_W{1'b0}}) && !ftd_csr_accept[slot] && !arriving[slot]);
          end
        end
      end
    end
  endgenerate

  // No table store inside the live region of a slot
  // A store is judged against the live regions when it is taken. Only a
  // register write can make a region live or move it, and the write channel
  // takes none until the store has been handed over.
  logic store_taken;
  logic [SLOTS-1:0] taken_hit;

  assign store_taken = u_csr.table_data_taken || u_csr.table_commit_taken;
  assign taken_hit = u_csr.table_store_hit;

  always @(*) begin
    if (rst_n) begin
      if (store_taken) begin
        assert ((taken_hit & slot_live) == {SLOTS{1'b0}});
      end
      if (u_csr.table_busy) begin
        assert (u_csr.u_write.write_state == STATE_TABLE);
      end
    end
  end

  // One table access at a time
  always @(*) begin
    if (rst_n) begin
      if (handing || ftd_csr_pi_rd_valid) begin
        assert (!load_open && !table_open);
      end
      assert (!(ftd_csr_pi_load_valid && ftd_csr_pi_commit));
      assert (!(handing && ftd_csr_pi_rd_valid));
    end
  end

  // Reach stalled responses, one slot quiesced alone, and a store taken by the port
  always @(posedge clk) begin
    if (rst_n) begin
      cover (b_waiting && s_axil_bready);
      cover (r_waiting && s_axil_rready);
      cover (slot_quiesced[1] && !slot_quiesced[0]);
      cover (handing && ftd_pi_load_done);
    end
  end

endmodule
