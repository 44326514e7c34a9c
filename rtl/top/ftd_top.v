// Turbo decoder top level

module ftd_top #(
    parameter ENGINES = 4,
    parameter LANES   = 2,
    parameter LOGMAP  = 1,
    parameter RADIX   = 2
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tuser,
    time_in,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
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
    irq
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"
  `include "ftd_front_defs.vh"
  `include "ftd_plumb_defs.vh"
  `include "ftd_regs.vh"

  localparam integer BEAT_W = LANES * FTD_SYM_W;
  localparam integer LLRS_W = LANES * FTD_LLR_W;
  localparam integer BUDGET_W = FTD_BUDGET_ENTRIES * (FTD_ITER_W + FTD_FILL_W);
  localparam integer STEPS = RADIX / 2;
  localparam integer COPY_W = STEPS * FTD_RING_WORD_W;
  localparam integer ENTRIES_W = STEPS * FTD_PI_ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire [BEAT_W-1:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire [FTD_TIME_W-1:0] time_in;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [FTD_OUT_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [FTD_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire [FTD_CSR_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [FTD_CSR_DATA_W-1:0] s_axil_wdata;
  input wire [FTD_CSR_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [FTD_CSR_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [FTD_CSR_ADDR_W-1:0] s_axil_araddr;
  input wire [FTD_CSR_PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [FTD_CSR_DATA_W-1:0] s_axil_rdata;
  output wire [FTD_CSR_RESP_W-1:0] s_axil_rresp;
  output wire irq;

  // Synchronized reset
  wire core_rst_n;

  // Profile bus
  wire [FTD_SLOTS-1:0] ftd_csr_slot_valid;
  wire ftd_csr_slot_source;
  wire ftd_csr_slot_select;
  wire [FTD_SLOTS*FTD_PROF_SLOT_BASE_W-1:0] ftd_csr_pi_base;
  wire ftd_csr_apply;
  wire ftd_csr_apply_slot;
  wire ftd_csr_apply_shared;
  wire [FTD_SLOTS-1:0] ftd_csr_accept;
  wire ftd_csr_flush;
  wire [FTD_FLUSH_IDLE_W-1:0] ftd_csr_flush_idle;
  wire [FTD_SLOTS*FTD_N_W-1:0] ftd_csr_n;
  wire [FTD_SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_a;
  wire [FTD_SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_b;
  wire [FTD_SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  wire [FTD_SLOTS*FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  wire [FTD_SLOTS*FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  wire [FTD_SLOTS*FTD_CW_W-1:0] ftd_csr_cw_len;
  wire [FTD_SLOTS*FTD_CW_W-1:0] ftd_csr_reg_len;
  wire [FTD_SLOTS*FTD_CW_W-1:0] ftd_csr_frame_len;
  wire [FTD_MARKER_MAX-1:0] ftd_csr_marker;
  wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  wire [FTD_SLOTS-1:0] ftd_csr_derand_en;
  wire [FTD_SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  wire [FTD_SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  wire [FTD_SLOTS*FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  wire [FTD_SLOTS*FTD_KAPPA_W-1:0] ftd_csr_kappa;
  wire [FTD_SLOTS*FTD_ACQ_W-1:0] ftd_csr_acq_len;
  wire [FTD_SLOTS*FTD_DEC_STOP_W-1:0] ftd_csr_stop_mode;
  wire [FTD_SLOTS*FTD_ITER_W-1:0] ftd_csr_iter_max;
  wire [FTD_SLOTS*FTD_THETA_W-1:0] ftd_csr_theta;
  wire [FTD_SLOTS-1:0] ftd_csr_crc_en;
  wire [FTD_SLOTS-1:0] ftd_csr_crc_wide;
  wire [FTD_SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_poly;
  wire [FTD_SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_init;
  wire [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  wire [FTD_CONF_W-1:0] ftd_csr_conf_count;
  wire [FTD_MISS_W-1:0] ftd_csr_miss_limit;
  wire [FTD_ACC_W-1:0] ftd_csr_acq_thresh;
  wire [FTD_MAG_W-1:0] ftd_csr_track_thresh;
  wire [FTD_SCALE_W-1:0] ftd_csr_gain_scale;
  wire ftd_csr_gain_fixed;
  wire [FTD_GAIN_W-1:0] ftd_csr_gain_default;
  wire [FTD_AVG_W-1:0] ftd_csr_gain_avg;
  wire [BUDGET_W-1:0] ftd_csr_budget;

  // Permutation table load and read
  wire ftd_csr_pi_load_valid;
  wire [FTD_N_W-1:0] ftd_csr_pi_load_index;
  wire [FTD_PI_ENTRY_W-1:0] ftd_csr_pi_load_data;
  wire ftd_csr_pi_commit;
  wire [FTD_PI_INJECT_W-1:0] ftd_csr_pi_inject;
  wire ftd_csr_pi_rd_valid;
  wire [FTD_N_W-1:0] ftd_csr_pi_rd_index;
  wire ftd_pi_rd_done;
  wire [FTD_PI_ENTRY_W-1:0] ftd_pi_rd_data;
  wire [FTD_PI_FLAGS_W-1:0] ftd_pi_rd_flags;
  wire ftd_pi_ecc_corr;
  wire ftd_pi_ecc_uncorr;
  wire ftd_pi_load_done;

  // Ingress
  wire ftd_in_cap_valid;
  wire ftd_in_cap_first;
  wire ftd_in_cap_slot;
  wire [BEAT_W-1:0] ftd_in_cap_data;
  wire [FTD_TIME_W-1:0] ftd_in_cap_time;
  wire [FTD_LINE_W-1:0] ftd_in_line;
  wire [FTD_SYMIDX_W-1:0] ftd_in_symbols;
  wire ftd_in_flushing;
  wire ftd_in_cap_end;
  wire ftd_in_flush_done;
  wire [FTD_SNR_W-1:0] ftd_in_snr;
  wire ftd_in_llr_valid;
  wire [LLRS_W-1:0] ftd_in_llr_data;
  wire [FTD_SYMIDX_W-1:0] ftd_in_llr_index;

  // Synchronizer
  wire ftd_sync_report_valid;
  wire [FTD_SYMIDX_W-1:0] ftd_sync_report_pos;
  wire [FTD_MAG_W-1:0] ftd_sync_report_mag;
  wire [FTD_ENERGY_W-1:0] ftd_sync_report_energy;
  wire ftd_sync_desc_valid;
  wire [FTD_SYMIDX_W-1:0] ftd_sync_desc_start;
  wire [FTD_SEQ_W-1:0] ftd_sync_desc_seq;
  wire [FTD_TIME_W-1:0] ftd_sync_desc_time;
  wire [FTD_SNR_W-1:0] ftd_sync_desc_snr;
  wire [FTD_SLIP_W-1:0] ftd_sync_desc_slip;
  wire [FTD_FLAGS_W-1:0] ftd_sync_desc_flags;
  wire ftd_sync_desc_slot;
  wire ftd_sync_refused;
  wire ftd_sync_idle;
  wire [FTD_SEQ_W-1:0] ftd_sync_next_seq;
  wire [FTD_SYNC_STATE_W-1:0] ftd_sync_state;
  wire ftd_sync_polarity;
  wire ftd_sync_lock;
  wire ftd_sync_loss;
  wire ftd_sync_miss;
  wire ftd_sync_slip;

  // Ring and scheduler
  wire ftd_ring_head_ready;
  wire [FTD_TIME_W-1:0] ftd_ring_head_time;
  wire [FTD_SNR_W-1:0] ftd_ring_head_snr;
  wire [FTD_SLIP_W-1:0] ftd_ring_head_slip;
  wire [FTD_FLAGS_W-1:0] ftd_ring_head_flags;
  wire ftd_ring_head_slot;
  wire ftd_ring_drop_valid;
  wire [FTD_TIME_W-1:0] ftd_ring_drop_time;
  wire ftd_ring_drop_slot;
  wire ftd_ring_copy_valid;
  wire [COPY_W-1:0] ftd_ring_copy_data;
  wire ftd_ring_copy_first;
  wire ftd_ring_copy_last;
  wire [ENGINES-1:0] ftd_ring_copy_engine;
  wire [FTD_FILL_W-1:0] ftd_ring_fill;
  wire ftd_ring_idle;
  wire ftd_ctl_assign;
  wire [ENGINES-1:0] ftd_ctl_assign_engine;
  wire [FTD_ITER_W-1:0] ftd_ctl_bound;
  wire ftd_ctl_slot;
  wire [FTD_ITER_W-1:0] ftd_ctl_cap;
  wire ftd_ctl_cap_active;
  wire ftd_ctl_ctx_valid;
  wire [ENGINES-1:0] ftd_ctl_ctx_engine;
  wire ftd_ctl_ctx_bank;
  wire [FTD_TIME_W-1:0] ftd_ctl_ctx_time;
  wire [FTD_SNR_W-1:0] ftd_ctl_ctx_snr;
  wire [FTD_SLIP_W-1:0] ftd_ctl_ctx_slip;
  wire [FTD_FLAGS_W-1:0] ftd_ctl_ctx_flags;
  wire ftd_ctl_ctx_slot;

  // Engines, one slice each
  wire [ENGINES-1:0] ftd_seq_pi_restart;
  wire [ENGINES-1:0] ftd_seq_pi_flush;
  wire [ENGINES-1:0] ftd_pi_addr_valid;
  wire [ENGINES-1:0] ftd_pi_addr_ready;
  wire [ENGINES*ENTRIES_W-1:0] ftd_pi_addr_data;
  wire [ENGINES*STEPS-1:0] ftd_pi_addr_err;
  wire [ENGINES-1:0] ftd_eng_done;
  wire [ENGINES-1:0] ftd_eng_done_bank;
  wire [ENGINES*FTD_ITER_W-1:0] ftd_eng_done_iter;
  wire [ENGINES*FTD_ITER_W-1:0] ftd_eng_done_bound;
  wire [ENGINES*FTD_REASON_W-1:0] ftd_eng_done_reason;
  wire [ENGINES*FTD_CRCRES_W-1:0] ftd_eng_done_crc;
  wire [ENGINES*FTD_ERRORS_W-1:0] ftd_eng_done_errors;
  wire [ENGINES-1:0] ftd_eng_done_slot;
  wire [ENGINES-1:0] ftd_eng_slot;
  wire [ENGINES-1:0] ftd_eng_next_bank;
  wire [ENGINES-1:0] ftd_eng_free;
  wire [ENGINES*FTD_SLOTS-1:0] ftd_eng_setup_busy;
  wire [ENGINES-1:0] ftd_eng_idle;
  wire [ENGINES*FTD_DEC_WORD_W-1:0] ftd_eng_dec_data;

  // Egress
  wire [ENGINES-1:0] ftd_out_release;
  wire [ENGINES-1:0] ftd_out_release_bank;
  wire [ENGINES*FTD_DEC_ADDR_W-1:0] ftd_out_dec_addr;
  wire [ENGINES-1:0] ftd_out_dec_bank;
  wire [FTD_SEQ_W-1:0] ftd_out_seq;
  wire ftd_out_frame_left;
  wire [FTD_ITER_W-1:0] ftd_out_frame_iter;
  wire ftd_out_frame_slot;
  wire ftd_out_crc_fail;
  wire ftd_out_drop_left;
  wire [FTD_DROP_COUNT_W-1:0] ftd_out_drop_count;
  wire ftd_out_idle;

  // Signals only the checkers look at
  wire unused_top;

  // Reset synchronizer
  ftd_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  // Registers and profile
  ftd_csr #(
      .ENGINES(ENGINES),
      .LANES  (LANES),
      .LOGMAP (LOGMAP),
      .RADIX  (RADIX)
  ) u_csr (
      .clk(clk),
      .rst_n(core_rst_n),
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

  // Ingress
  ftd_in #(
      .LANES(LANES)
  ) u_in (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .time_in(time_in),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_csr_gain_scale(ftd_csr_gain_scale),
      .ftd_csr_gain_fixed(ftd_csr_gain_fixed),
      .ftd_csr_gain_default(ftd_csr_gain_default),
      .ftd_csr_flush(ftd_csr_flush),
      .ftd_csr_flush_idle(ftd_csr_flush_idle),
      .ftd_csr_gain_avg(ftd_csr_gain_avg),
      .ftd_csr_slot_source(ftd_csr_slot_source),
      .ftd_csr_slot_select(ftd_csr_slot_select),
      .ftd_sync_report_valid(ftd_sync_report_valid),
      .ftd_sync_report_pos(ftd_sync_report_pos),
      .ftd_sync_report_mag(ftd_sync_report_mag),
      .ftd_sync_report_energy(ftd_sync_report_energy),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_in_cap_valid(ftd_in_cap_valid),
      .ftd_in_cap_first(ftd_in_cap_first),
      .ftd_in_cap_data(ftd_in_cap_data),
      .ftd_in_cap_time(ftd_in_cap_time),
      .ftd_in_cap_slot(ftd_in_cap_slot),
      .ftd_in_line(ftd_in_line),
      .ftd_in_symbols(ftd_in_symbols),
      .ftd_in_snr(ftd_in_snr),
      .ftd_in_llr_valid(ftd_in_llr_valid),
      .ftd_in_llr_data(ftd_in_llr_data),
      .ftd_in_llr_index(ftd_in_llr_index),
      .ftd_in_flushing(ftd_in_flushing),
      .ftd_in_cap_end(ftd_in_cap_end),
      .ftd_in_flush_done(ftd_in_flush_done)
  );

  // Frame synchronizer
  ftd_sync #(
      .LANES(LANES)
  ) u_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
      .ftd_csr_apply(ftd_csr_apply),
      .ftd_csr_apply_slot(ftd_csr_apply_slot),
      .ftd_csr_accept(ftd_csr_accept),
      .ftd_csr_marker(ftd_csr_marker),
      .ftd_csr_marker_len(ftd_csr_marker_len),
      .ftd_csr_cw_len(ftd_csr_cw_len),
      .ftd_csr_frame_len(ftd_csr_frame_len),
      .ftd_csr_conf_count(ftd_csr_conf_count),
      .ftd_csr_miss_limit(ftd_csr_miss_limit),
      .ftd_csr_acq_thresh(ftd_csr_acq_thresh),
      .ftd_csr_track_thresh(ftd_csr_track_thresh),
      .ftd_csr_slot_valid(ftd_csr_slot_valid),
      .ftd_in_cap_valid(ftd_in_cap_valid),
      .ftd_in_cap_first(ftd_in_cap_first),
      .ftd_in_cap_data(ftd_in_cap_data),
      .ftd_in_cap_time(ftd_in_cap_time),
      .ftd_in_cap_end(ftd_in_cap_end),
      .ftd_in_cap_slot(ftd_in_cap_slot),
      .ftd_in_line(ftd_in_line),
      .ftd_in_snr(ftd_in_snr),
      .ftd_sync_report_valid(ftd_sync_report_valid),
      .ftd_sync_report_pos(ftd_sync_report_pos),
      .ftd_sync_report_mag(ftd_sync_report_mag),
      .ftd_sync_report_energy(ftd_sync_report_energy),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_desc_start(ftd_sync_desc_start),
      .ftd_sync_desc_seq(ftd_sync_desc_seq),
      .ftd_sync_desc_time(ftd_sync_desc_time),
      .ftd_sync_desc_snr(ftd_sync_desc_snr),
      .ftd_sync_desc_slip(ftd_sync_desc_slip),
      .ftd_sync_desc_flags(ftd_sync_desc_flags),
      .ftd_sync_desc_slot(ftd_sync_desc_slot),
      .ftd_sync_refused(ftd_sync_refused),
      .ftd_sync_idle(ftd_sync_idle),
      .ftd_sync_next_seq(ftd_sync_next_seq),
      .ftd_sync_state(ftd_sync_state),
      .ftd_sync_polarity(ftd_sync_polarity),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_sync_miss(ftd_sync_miss),
      .ftd_sync_slip(ftd_sync_slip)
  );

  // Staging ring
  ftd_ring #(
      .ENGINES(ENGINES),
      .LANES  (LANES),
      .RADIX  (RADIX)
  ) u_ring (
      .clk(clk),
      .rst_n(core_rst_n),
      .ftd_in_llr_valid(ftd_in_llr_valid),
      .ftd_in_llr_data(ftd_in_llr_data),
      .ftd_in_llr_index(ftd_in_llr_index),
      .ftd_in_flush_done(ftd_in_flush_done),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_desc_start(ftd_sync_desc_start),
      .ftd_sync_desc_time(ftd_sync_desc_time),
      .ftd_sync_desc_snr(ftd_sync_desc_snr),
      .ftd_sync_desc_slip(ftd_sync_desc_slip),
      .ftd_sync_desc_flags(ftd_sync_desc_flags),
      .ftd_sync_desc_slot(ftd_sync_desc_slot),
      .ftd_csr_cw_len(ftd_csr_cw_len),
      .ftd_ctl_assign(ftd_ctl_assign),
      .ftd_ctl_assign_engine(ftd_ctl_assign_engine),
      .ftd_ring_head_ready(ftd_ring_head_ready),
      .ftd_ring_head_time(ftd_ring_head_time),
      .ftd_ring_head_snr(ftd_ring_head_snr),
      .ftd_ring_head_slip(ftd_ring_head_slip),
      .ftd_ring_head_flags(ftd_ring_head_flags),
      .ftd_ring_head_slot(ftd_ring_head_slot),
      .ftd_ring_drop_valid(ftd_ring_drop_valid),
      .ftd_ring_drop_time(ftd_ring_drop_time),
      .ftd_ring_drop_slot(ftd_ring_drop_slot),
      .ftd_ring_copy_valid(ftd_ring_copy_valid),
      .ftd_ring_copy_data(ftd_ring_copy_data),
      .ftd_ring_copy_first(ftd_ring_copy_first),
      .ftd_ring_copy_last(ftd_ring_copy_last),
      .ftd_ring_copy_engine(ftd_ring_copy_engine),
      .ftd_ring_fill(ftd_ring_fill),
      .ftd_ring_idle(ftd_ring_idle)
  );

  // Job scheduler
  ftd_ctl_sched #(
      .ENGINES(ENGINES)
  ) u_sched (
      .clk(clk),
      .rst_n(core_rst_n),
      .ftd_csr_iter_max(ftd_csr_iter_max),
      .ftd_csr_budget(ftd_csr_budget),
      .ftd_ring_fill(ftd_ring_fill),
      .ftd_ring_head_ready(ftd_ring_head_ready),
      .ftd_ring_head_time(ftd_ring_head_time),
      .ftd_ring_head_snr(ftd_ring_head_snr),
      .ftd_ring_head_slip(ftd_ring_head_slip),
      .ftd_ring_head_flags(ftd_ring_head_flags),
      .ftd_ring_head_slot(ftd_ring_head_slot),
      .ftd_eng_free(ftd_eng_free),
      .ftd_eng_setup_busy(ftd_eng_setup_busy),
      .ftd_eng_next_bank(ftd_eng_next_bank),
      .ftd_ctl_assign(ftd_ctl_assign),
      .ftd_ctl_assign_engine(ftd_ctl_assign_engine),
      .ftd_ctl_bound(ftd_ctl_bound),
      .ftd_ctl_slot(ftd_ctl_slot),
      .ftd_ctl_cap(ftd_ctl_cap),
      .ftd_ctl_cap_active(ftd_ctl_cap_active),
      .ftd_ctl_ctx_valid(ftd_ctl_ctx_valid),
      .ftd_ctl_ctx_engine(ftd_ctl_ctx_engine),
      .ftd_ctl_ctx_bank(ftd_ctl_ctx_bank),
      .ftd_ctl_ctx_time(ftd_ctl_ctx_time),
      .ftd_ctl_ctx_snr(ftd_ctl_ctx_snr),
      .ftd_ctl_ctx_slip(ftd_ctl_ctx_slip),
      .ftd_ctl_ctx_flags(ftd_ctl_ctx_flags),
      .ftd_ctl_ctx_slot(ftd_ctl_ctx_slot)
  );

  // Shared permutation table
  ftd_pi #(
      .ENGINES(ENGINES),
      .RADIX  (RADIX)
  ) u_pi (
      .clk(clk),
      .rst_n(core_rst_n),
      .ftd_csr_n(ftd_csr_n),
      .ftd_csr_pi_base(ftd_csr_pi_base),
      .ftd_eng_slot(ftd_eng_slot),
      .ftd_csr_pi_load_valid(ftd_csr_pi_load_valid),
      .ftd_csr_pi_load_index(ftd_csr_pi_load_index),
      .ftd_csr_pi_load_data(ftd_csr_pi_load_data),
      .ftd_csr_pi_commit(ftd_csr_pi_commit),
      .ftd_pi_load_done(ftd_pi_load_done),
      .ftd_csr_pi_inject(ftd_csr_pi_inject),
      .ftd_csr_pi_rd_valid(ftd_csr_pi_rd_valid),
      .ftd_csr_pi_rd_index(ftd_csr_pi_rd_index),
      .ftd_pi_rd_done(ftd_pi_rd_done),
      .ftd_pi_rd_data(ftd_pi_rd_data),
      .ftd_pi_rd_flags(ftd_pi_rd_flags),
      .ftd_seq_pi_restart(ftd_seq_pi_restart),
      .ftd_seq_pi_flush(ftd_seq_pi_flush),
      .ftd_pi_addr_valid(ftd_pi_addr_valid),
      .ftd_pi_addr_ready(ftd_pi_addr_ready),
      .ftd_pi_addr_data(ftd_pi_addr_data),
      .ftd_pi_addr_err(ftd_pi_addr_err),
      .ftd_pi_ecc_corr(ftd_pi_ecc_corr),
      .ftd_pi_ecc_uncorr(ftd_pi_ecc_uncorr)
  );

  // Decoding engines
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      ftd_engine #(
          .LOGMAP(LOGMAP),
          .RADIX (RADIX)
      ) u_engine (
          .clk(clk),
          .rst_n(core_rst_n),
          .ftd_csr_apply(ftd_csr_apply),
          .ftd_csr_apply_slot(ftd_csr_apply_slot),
          .ftd_csr_n(ftd_csr_n),
          .ftd_csr_labels_a(ftd_csr_labels_a),
          .ftd_csr_labels_b(ftd_csr_labels_b),
          .ftd_csr_punct_masks(ftd_csr_punct_masks),
          .ftd_csr_punct_period(ftd_csr_punct_period),
          .ftd_csr_tail_mask(ftd_csr_tail_mask),
          .ftd_csr_reg_len(ftd_csr_reg_len),
          .ftd_csr_derand_en(ftd_csr_derand_en),
          .ftd_csr_derand_taps(ftd_csr_derand_taps),
          .ftd_csr_derand_seed(ftd_csr_derand_seed),
          .ftd_csr_derand_len(ftd_csr_derand_len),
          .ftd_csr_kappa(ftd_csr_kappa),
          .ftd_csr_acq_len(ftd_csr_acq_len),
          .ftd_csr_stop_mode(ftd_csr_stop_mode),
          .ftd_csr_theta(ftd_csr_theta),
          .ftd_csr_crc_en(ftd_csr_crc_en),
          .ftd_csr_crc_wide(ftd_csr_crc_wide),
          .ftd_csr_crc_poly(ftd_csr_crc_poly),
          .ftd_csr_crc_init(ftd_csr_crc_init),
          .ftd_csr_corr(ftd_csr_corr),
          .ftd_ring_copy_valid(ftd_ring_copy_valid),
          .ftd_ring_copy_data(ftd_ring_copy_data),
          .ftd_ring_copy_first(ftd_ring_copy_first),
          .ftd_ring_copy_last(ftd_ring_copy_last),
          .ftd_ring_copy_engine(ftd_ring_copy_engine[engine]),
          .ftd_ctl_bound(ftd_ctl_bound),
          .ftd_ctl_slot(ftd_ctl_slot),
          .ftd_ctl_cap(ftd_ctl_cap),
          .ftd_pi_addr_valid(ftd_pi_addr_valid[engine]),
          .ftd_pi_addr_ready(ftd_pi_addr_ready[engine]),
          .ftd_pi_addr_data(ftd_pi_addr_data[engine*ENTRIES_W+:ENTRIES_W]),
          .ftd_pi_addr_err(ftd_pi_addr_err[engine*STEPS+:STEPS]),
          .ftd_seq_pi_restart(ftd_seq_pi_restart[engine]),
          .ftd_seq_pi_flush(ftd_seq_pi_flush[engine]),
          .ftd_eng_done(ftd_eng_done[engine]),
          .ftd_eng_done_bank(ftd_eng_done_bank[engine]),
          .ftd_eng_done_iter(ftd_eng_done_iter[engine*FTD_ITER_W+:FTD_ITER_W]),
          .ftd_eng_done_bound(ftd_eng_done_bound[engine*FTD_ITER_W+:FTD_ITER_W]),
          .ftd_eng_done_reason(ftd_eng_done_reason[engine*FTD_REASON_W+:FTD_REASON_W]),
          .ftd_eng_done_crc(ftd_eng_done_crc[engine*FTD_CRCRES_W+:FTD_CRCRES_W]),
          .ftd_eng_done_errors(ftd_eng_done_errors[engine*FTD_ERRORS_W+:FTD_ERRORS_W]),
          .ftd_eng_done_slot(ftd_eng_done_slot[engine]),
          .ftd_eng_next_bank(ftd_eng_next_bank[engine]),
          .ftd_out_release(ftd_out_release[engine]),
          .ftd_out_release_bank(ftd_out_release_bank[engine]),
          .ftd_out_dec_addr(ftd_out_dec_addr[engine*FTD_DEC_ADDR_W+:FTD_DEC_ADDR_W]),
          .ftd_out_dec_bank(ftd_out_dec_bank[engine]),
          .ftd_eng_dec_data(ftd_eng_dec_data[engine*FTD_DEC_WORD_W+:FTD_DEC_WORD_W]),
          .ftd_eng_free(ftd_eng_free[engine]),
          .ftd_eng_setup_busy(ftd_eng_setup_busy[engine*FTD_SLOTS+:FTD_SLOTS]),
          .ftd_eng_idle(ftd_eng_idle[engine]),
          .ftd_eng_slot(ftd_eng_slot[engine])
      );
    end
  endgenerate

  // In-order release and egress
  ftd_out #(
      .ENGINES(ENGINES)
  ) u_out (
      .clk(clk),
      .rst_n(core_rst_n),
      .ftd_csr_n(ftd_csr_n),
      .ftd_ctl_ctx_valid(ftd_ctl_ctx_valid),
      .ftd_ctl_ctx_engine(ftd_ctl_ctx_engine),
      .ftd_ctl_ctx_bank(ftd_ctl_ctx_bank),
      .ftd_ctl_ctx_time(ftd_ctl_ctx_time),
      .ftd_ctl_ctx_snr(ftd_ctl_ctx_snr),
      .ftd_ctl_ctx_slip(ftd_ctl_ctx_slip),
      .ftd_ctl_ctx_flags(ftd_ctl_ctx_flags),
      .ftd_ring_drop_valid(ftd_ring_drop_valid),
      .ftd_ring_drop_time(ftd_ring_drop_time),
      .ftd_eng_done(ftd_eng_done),
      .ftd_eng_done_bank(ftd_eng_done_bank),
      .ftd_eng_done_iter(ftd_eng_done_iter),
      .ftd_eng_done_bound(ftd_eng_done_bound),
      .ftd_eng_done_reason(ftd_eng_done_reason),
      .ftd_eng_done_crc(ftd_eng_done_crc),
      .ftd_eng_done_errors(ftd_eng_done_errors),
      .ftd_eng_done_slot(ftd_eng_done_slot),
      .ftd_out_dec_addr(ftd_out_dec_addr),
      .ftd_out_dec_bank(ftd_out_dec_bank),
      .ftd_eng_dec_data(ftd_eng_dec_data),
      .ftd_out_release(ftd_out_release),
      .ftd_out_release_bank(ftd_out_release_bank),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .ftd_out_seq(ftd_out_seq),
      .ftd_out_frame_left(ftd_out_frame_left),
      .ftd_out_frame_iter(ftd_out_frame_iter),
      .ftd_out_frame_slot(ftd_out_frame_slot),
      .ftd_out_crc_fail(ftd_out_crc_fail),
      .ftd_out_drop_left(ftd_out_drop_left),
      .ftd_out_drop_count(ftd_out_drop_count),
      .ftd_out_idle(ftd_out_idle)
  );

  assign unused_top = ^{ftd_sync_desc_seq, ftd_ctl_cap_active, ftd_ctl_ctx_slot};

endmodule
