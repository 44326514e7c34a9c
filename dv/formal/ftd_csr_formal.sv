// Register file handshake proof

module ftd_csr_formal #(
    parameter ENGINES = 1,
    parameter LANES   = 1,
    parameter LOGMAP  = 0
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    ftd_in_symbols,
    ftd_sync_idle,
    ftd_sync_state,
    ftd_sync_polarity,
    ftd_sync_next_seq,
    ftd_sync_lock,
    ftd_sync_loss,
    ftd_sync_miss,
    ftd_sync_slip,
    ftd_ring_fill,
    ftd_ring_idle,
    ftd_eng_idle,
    ftd_out_seq,
    ftd_out_frame_left,
    ftd_out_frame_iter,
    ftd_out_crc_fail,
    ftd_out_drop_left,
    ftd_out_drop_count,
    ftd_out_idle,
    ftd_pi_rd_done,
    ftd_pi_rd_data,
    ftd_pi_rd_flags,
    ftd_pi_ecc_corr,
    ftd_pi_ecc_uncorr,
    ftd_csr_pi_load_valid,
    ftd_csr_pi_load_index,
    ftd_csr_pi_load_data,
    ftd_csr_pi_commit,
    ftd_csr_pi_inject,
    ftd_csr_pi_rd_valid,
    ftd_csr_pi_rd_index,
    ftd_csr_profile_valid,
    ftd_csr_apply,
    ftd_csr_accept,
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
  localparam integer STATE_W = 2;

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  output logic s_axil_awready;
  input logic [FTD_CSR_ADDR_W-1:0] s_axil_awaddr;
  input logic [FTD_CSR_PROT_W-1:0] s_axil_awprot;
  input logic s_axil_wvalid;
  output logic s_axil_wready;
  input logic [FTD_CSR_DATA_W-1:0] s_axil_wdata;
  input logic [FTD_CSR_STRB_W-1:0] s_axil_wstrb;
  output logic s_axil_bvalid;
  input logic s_axil_bready;
  output logic [FTD_CSR_RESP_W-1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  output logic s_axil_arready;
  input logic [FTD_CSR_ADDR_W-1:0] s_axil_araddr;
  input logic [FTD_CSR_PROT_W-1:0] s_axil_arprot;
  output logic s_axil_rvalid;
  input logic s_axil_rready;
  output logic [FTD_CSR_DATA_W-1:0] s_axil_rdata;
  output logic [FTD_CSR_RESP_W-1:0] s_axil_rresp;
  output logic irq;
  input logic [FTD_SYMIDX_W-1:0] ftd_in_symbols;
  input logic ftd_sync_idle;
  input logic [SYNC_STATE_W-1:0] ftd_sync_state;
  input logic ftd_sync_polarity;
  input logic [FTD_SEQ_W-1:0] ftd_sync_next_seq;
  input logic ftd_sync_lock;
  input logic ftd_sync_loss;
  input logic ftd_sync_miss;
  input logic ftd_sync_slip;
  input logic [FTD_FILL_W-1:0] ftd_ring_fill;
  input logic ftd_ring_idle;
  input logic [ENGINES-1:0] ftd_eng_idle;
  input logic [FTD_SEQ_W-1:0] ftd_out_seq;
  input logic ftd_out_frame_left;
  input logic [FTD_ITER_W-1:0] ftd_out_frame_iter;
  input logic ftd_out_crc_fail;
  input logic ftd_out_drop_left;
  input logic [FTD_DROP_COUNT_W-1:0] ftd_out_drop_count;
  input logic ftd_out_idle;
  input logic ftd_pi_rd_done;
  input logic [FTD_PI_ENTRY_W-1:0] ftd_pi_rd_data;
  input logic [FTD_PI_FLAGS_W-1:0] ftd_pi_rd_flags;
  input logic ftd_pi_ecc_corr;
  input logic ftd_pi_ecc_uncorr;
  output logic ftd_csr_pi_load_valid;
  output logic [FTD_N_W-1:0] ftd_csr_pi_load_index;
  output logic [FTD_PI_ENTRY_W-1:0] ftd_csr_pi_load_data;
  output logic ftd_csr_pi_commit;
  output logic [FTD_PI_INJECT_W-1:0] ftd_csr_pi_inject;
  output logic ftd_csr_pi_rd_valid;
  output logic [FTD_N_W-1:0] ftd_csr_pi_rd_index;
  output logic ftd_csr_profile_valid;
  output logic ftd_csr_apply;
  output logic ftd_csr_accept;
  output logic [FTD_N_W-1:0] ftd_csr_n;
  output logic [FTD_LABELS_W-1:0] ftd_csr_labels_a;
  output logic [FTD_LABELS_W-1:0] ftd_csr_labels_b;
  output logic [FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  output logic [FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  output logic [FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  output logic [FTD_CW_W-1:0] ftd_csr_cw_len;
  output logic [FTD_CW_W-1:0] ftd_csr_reg_len;
  output logic [FTD_CW_W-1:0] ftd_csr_frame_len;
  output logic [FTD_MARKER_MAX-1:0] ftd_csr_marker;
  output logic [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  output logic ftd_csr_derand_en;
  output logic [FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  output logic [FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  output logic [FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  output logic [FTD_KAPPA_W-1:0] ftd_csr_kappa;
  output logic [FTD_ACQ_W-1:0] ftd_csr_acq_len;
  output logic [FTD_DEC_STOP_W-1:0] ftd_csr_stop_mode;
  output logic [FTD_ITER_W-1:0] ftd_csr_iter_max;
  output logic [FTD_THETA_W-1:0] ftd_csr_theta;
  output logic ftd_csr_crc_en;
  output logic ftd_csr_crc_wide;
  output logic [FTD_CRC_W-1:0] ftd_csr_crc_poly;
  output logic [FTD_CRC_W-1:0] ftd_csr_crc_init;
  output logic [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  output logic [FTD_CONF_W-1:0] ftd_csr_conf_count;
  output logic [FTD_MISS_W-1:0] ftd_csr_miss_limit;
  output logic [ACQ_THRESH_W-1:0] ftd_csr_acq_thresh;
  output logic [TRACK_THRESH_W-1:0] ftd_csr_track_thresh;
  output logic [FTD_GAIN_SCALE_W-1:0] ftd_csr_gain_scale;
  output logic ftd_csr_gain_fixed;
  output logic [FTD_GAIN_W-1:0] ftd_csr_gain_default;
  output logic [BUDGET_W-1:0] ftd_csr_budget;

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
      .ftd_sync_idle(ftd_sync_idle),
      .ftd_sync_state(ftd_sync_state),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_next_seq(ftd_sync_next_seq),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_sync_miss(ftd_sync_miss),
      .ftd_sync_slip(ftd_sync_slip),
      .ftd_ring_fill(ftd_ring_fill),
      .ftd_ring_idle(ftd_ring_idle),
      .ftd_eng_idle(ftd_eng_idle),
      .ftd_out_seq(ftd_out_seq),
      .ftd_out_frame_left(ftd_out_frame_left),
      .ftd_out_frame_iter(ftd_out_frame_iter),
      .ftd_out_crc_fail(ftd_out_crc_fail),
      .ftd_out_drop_left(ftd_out_drop_left),
      .ftd_out_drop_count(ftd_out_drop_count),
      .ftd_out_idle(ftd_out_idle),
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
      .ftd_csr_profile_valid(ftd_csr_profile_valid),
      .ftd_csr_apply(ftd_csr_apply),
      .ftd_csr_accept(ftd_csr_accept),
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

  // Master keeps AXI4-Lite rules, and table reads are answered only when asked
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
  end

  // Track what each channel has taken and not yet answered
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic table_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open <= 1'b0;
      ar_open <= 1'b0;
      table_open <= 1'b0;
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
    end
  end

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

  // Reach a stalled write response and a stalled read response
  always @(posedge clk) begin
    if (rst_n) begin
      cover (b_waiting && s_axil_bready);
      cover (r_waiting && s_axil_rready);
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

endmodule
