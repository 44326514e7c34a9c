// Register file

module ftd_csr #(
    parameter ENGINES = 4,
    parameter LANES   = 2,
    parameter LOGMAP  = 1,
    parameter RADIX   = 2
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
    ftd_pi_ecc_uncorr,
    ftd_csr_pi_load_valid,
    ftd_csr_pi_load_index,
    ftd_csr_pi_load_data,
    ftd_csr_pi_commit,
    ftd_csr_pi_inject,
    ftd_csr_pi_rd_valid,
    ftd_csr_pi_rd_index,
    ftd_csr_slot_valid,
    ftd_csr_slot_source,
    ftd_csr_slot_select,
    ftd_csr_pi_base,
    ftd_csr_apply,
    ftd_csr_apply_slot,
    ftd_csr_apply_shared,
    ftd_csr_accept,
    ftd_csr_flush,
    ftd_csr_flush_idle,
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
    ftd_csr_gain_avg,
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
  localparam integer BUSY_W = FTD_STATUS_ENGINE_BUSY_W;
  localparam integer STAT_INDEX_W = 4;
  localparam integer SLOTS = FTD_SLOTS;
  localparam integer BASE_W = FTD_PROF_SLOT_BASE_W;
  localparam integer WORD_W = BASE_W + 1;

  localparam [FTD_APPLY_ERR_W-1:0] APPLY_OK = FTD_APPLY_OK[FTD_APPLY_ERR_W-1:0];
  localparam [FTD_CSR_ADDR_W-1:0] STAT_FIRST_WORD = FTD_REG_STAT_FRAMES >> 2;
  localparam [STAT_INDEX_W-1:0] STAT_FIRST = STAT_FIRST_WORD[STAT_INDEX_W-1:0];

  localparam [FTD_CSR_DATA_W-1:0] BUILD_VALUE = {
    FTD_BUILD_VERSION[FTD_BUILD_VERSION_W-1:0],
    6'b000000,
    RADIX == 4,
    LOGMAP != 0,
    2'b00,
    LANES[FTD_BUILD_LANES_W-1:0],
    ENGINES[FTD_BUILD_ENGINES_W-1:0]
  };

  input wire clk;
  input wire rst_n;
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
  input wire [FTD_SYMIDX_W-1:0] ftd_in_symbols;
  input wire ftd_in_flushing;
  input wire ftd_in_flush_done;
  input wire ftd_sync_idle;
  input wire [SYNC_STATE_W-1:0] ftd_sync_state;
  input wire ftd_sync_polarity;
  input wire [FTD_SEQ_W-1:0] ftd_sync_next_seq;
  input wire ftd_sync_lock;
  input wire ftd_sync_loss;
  input wire ftd_sync_miss;
  input wire ftd_sync_slip;
  input wire ftd_sync_refused;
  input wire ftd_sync_desc_valid;
  input wire ftd_sync_desc_slot;
  input wire ftd_ring_drop_valid;
  input wire ftd_ring_drop_slot;
  input wire [FTD_FILL_W-1:0] ftd_ring_fill;
  input wire ftd_ring_idle;
  input wire [ENGINES-1:0] ftd_eng_idle;
  input wire [FTD_SEQ_W-1:0] ftd_out_seq;
  input wire ftd_out_frame_left;
  input wire ftd_out_frame_slot;
  input wire [FTD_ITER_W-1:0] ftd_out_frame_iter;
  input wire ftd_out_crc_fail;
  input wire ftd_out_drop_left;
  input wire [FTD_DROP_COUNT_W-1:0] ftd_out_drop_count;
  input wire ftd_out_idle;
  input wire ftd_pi_load_done;
  input wire ftd_pi_rd_done;
  input wire [FTD_PI_ENTRY_W-1:0] ftd_pi_rd_data;
  input wire [FTD_PI_FLAGS_W-1:0] ftd_pi_rd_flags;
  input wire ftd_pi_ecc_corr;
  input wire ftd_pi_ecc_uncorr;
  output wire ftd_csr_pi_load_valid;
  output wire [FTD_N_W-1:0] ftd_csr_pi_load_index;
  output wire [FTD_PI_ENTRY_W-1:0] ftd_csr_pi_load_data;
  output wire ftd_csr_pi_commit;
  output wire [FTD_PI_INJECT_W-1:0] ftd_csr_pi_inject;
  output wire ftd_csr_pi_rd_valid;
  output wire [FTD_N_W-1:0] ftd_csr_pi_rd_index;
  output wire [SLOTS-1:0] ftd_csr_slot_valid;
  output wire ftd_csr_slot_source;
  output wire ftd_csr_slot_select;
  output wire [SLOTS*BASE_W-1:0] ftd_csr_pi_base;
  output wire ftd_csr_apply;
  output wire ftd_csr_apply_slot;
  output wire ftd_csr_apply_shared;
  output wire [SLOTS-1:0] ftd_csr_accept;
  output reg ftd_csr_flush;
  output reg [FTD_FLUSH_IDLE_W-1:0] ftd_csr_flush_idle;
  output wire [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  output wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_a;
  output wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_b;
  output wire [SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  output wire [SLOTS*FTD_PUNCT_PERIOD_W-1:0] ftd_csr_punct_period;
  output wire [SLOTS*FTD_OUTS_TAIL-1:0] ftd_csr_tail_mask;
  output wire [SLOTS*FTD_CW_W-1:0] ftd_csr_cw_len;
  output wire [SLOTS*FTD_CW_W-1:0] ftd_csr_reg_len;
  output wire [SLOTS*FTD_CW_W-1:0] ftd_csr_frame_len;
  output wire [FTD_MARKER_MAX-1:0] ftd_csr_marker;
  output wire [FTD_MARKER_LEN_W-1:0] ftd_csr_marker_len;
  output wire [SLOTS-1:0] ftd_csr_derand_en;
  output wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_taps;
  output wire [SLOTS*FTD_LFSR_W-1:0] ftd_csr_derand_seed;
  output wire [SLOTS*FTD_LFSR_LEN_W-1:0] ftd_csr_derand_len;
  output wire [SLOTS*FTD_KAPPA_W-1:0] ftd_csr_kappa;
  output wire [SLOTS*FTD_ACQ_W-1:0] ftd_csr_acq_len;
  output wire [SLOTS*FTD_DEC_STOP_W-1:0] ftd_csr_stop_mode;
  output wire [SLOTS*FTD_ITER_W-1:0] ftd_csr_iter_max;
  output wire [SLOTS*FTD_THETA_W-1:0] ftd_csr_theta;
  output wire [SLOTS-1:0] ftd_csr_crc_en;
  output wire [SLOTS-1:0] ftd_csr_crc_wide;
  output wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_poly;
  output wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_init;
  output wire [FTD_CORR_TABLE_W-1:0] ftd_csr_corr;
  output wire [FTD_CONF_W-1:0] ftd_csr_conf_count;
  output wire [FTD_MISS_W-1:0] ftd_csr_miss_limit;
  output wire [ACQ_THRESH_W-1:0] ftd_csr_acq_thresh;
  output wire [TRACK_THRESH_W-1:0] ftd_csr_track_thresh;
  output wire [FTD_GAIN_SCALE_W-1:0] ftd_csr_gain_scale;
  output wire ftd_csr_gain_fixed;
  output wire [FTD_GAIN_W-1:0] ftd_csr_gain_default;
  output wire [FTD_AVG_W-1:0] ftd_csr_gain_avg;
  output wire [BUDGET_W-1:0] ftd_csr_budget;

  // Write channel
  wire write_en;
  wire [FTD_CSR_ADDR_W-1:0] write_addr;
  wire [FTD_CSR_DATA_W-1:0] write_data;
  wire apply_busy;
  wire unused_prot;

  // Read channel
  wire [FTD_CSR_ADDR_W-1:0] read_addr;
  reg [FTD_CSR_DATA_W-1:0] read_word;
  reg read_hit;
  wire [FTD_CSR_DATA_W-1:0] profile_word;
  wire profile_hit;
  wire read_stall;
  wire table_read;
  wire table_start;
  wire [FTD_CSR_DATA_W-1:0] table_word;

  // Control and status
  wire ctrl_quiesce;
  wire quiesce_pending;
  reg [FTD_APPLY_ERR_W-1:0] apply_err;
  reg accept_prev;
  reg idle_prev;
  reg idle_settled;
  reg quiesced_prev;
  wire all_idle;
  wire quiesced;
  wire [BUSY_W-1:0] engine_busy;
  wire [FTD_CSR_DATA_W-1:0] status_word;
  wire apply_start;
  wire apply_done;
  wire [FTD_APPLY_ERR_W-1:0] apply_error;
  wire stats_clear;
  wire [FTD_CSR_DATA_W-1:0] slot_ctrl_word;
  wire [FTD_CSR_DATA_W-1:0] slot_status_word;

  // Slots
  wire [SLOTS-1:0] slot_quiesce;
  wire [SLOTS-1:0] slot_quiesced;
  wire [SLOTS-1:0] slot_ready;
  wire [SLOTS-1:0] slot_loaded;
  wire [SLOTS-1:0] slot_live;
  wire [SLOTS-1:0] apply_success;
  wire [SLOTS-1:0] slot_enabled;
  wire [SLOTS-1:0] slot_disabled;
  wire [SLOTS-1:0] region_changed;
  wire [SLOTS*BASE_W-1:0] shadow_base;
  wire [SLOTS*FTD_N_W-1:0] shadow_n;
  wire [SLOTS*BASE_W-1:0] active_base;
  wire [SLOTS*WORD_W-1:0] active_end;
  wire shadow_same;

  // Permutation table
  wire table_refused;
  wire read_refused;
  wire table_named;
  wire table_addr_taken;
  wire table_data_taken;
  wire table_commit_taken;
  wire [SLOTS-1:0] table_store_hit;
  wire table_busy;
  wire table_done;
  wire table_reading;
  wire [FTD_CSR_DATA_W-1:0] pi_addr_word;
  wire [FTD_CSR_DATA_W-1:0] pi_inject_word;

  // Interrupt and statistics
  reg [FTD_IRQ_W-1:0] irq_status;
  reg [FTD_IRQ_W-1:0] irq_enable;
  wire [FTD_IRQ_W-1:0] irq_events;
  wire [FTD_STATS*FTD_STAT_W-1:0] counters;
  wire [STAT_INDEX_W-1:0] stat_index;
  wire stat_hit;
  wire [FTD_STAT_W-1:0] stat_word;

  // Write channel
  ftd_csr_write u_write (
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
      .table_refused(table_refused),
      .table_done(table_done),
      .apply_done(apply_done),
      .apply_error(apply_error),
      .write_en(write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .apply_start(apply_start),
      .apply_busy(apply_busy),
      .stats_clear(stats_clear),
      .ctrl_quiesce(ctrl_quiesce),
      .quiesce_pending(quiesce_pending)
  );

  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // Flush request and idle limit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_csr_flush <= 1'b0;
      ftd_csr_flush_idle <= {FTD_FLUSH_IDLE_W{1'b0}};
    end else begin
      ftd_csr_flush <= write_en && (write_addr == FTD_REG_CTRL) && write_data[FTD_CTRL_FLUSH];
      if (write_en && (write_addr == FTD_REG_FLUSH_IDLE)) begin
        ftd_csr_flush_idle <= write_data[FTD_FLUSH_IDLE_W-1:0];
      end
    end
  end

  // Apply result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_err <= APPLY_OK;
    end else if (apply_busy && apply_done) begin
      apply_err <= apply_error;
    end
  end

  // Quiesce detection
  // A synchronizer decision is not a frame in flight unless it can be
  // accepted, and accept reaches the descriptor one cycle later.
  assign all_idle = ftd_ring_idle && (&ftd_eng_idle) && ftd_out_idle && !ftd_in_flushing &&
      (ftd_sync_idle || !((|ftd_csr_accept) || accept_prev));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_prev <= 1'b0;
      idle_prev <= 1'b1;
      idle_settled <= 1'b1;
      quiesced_prev <= 1'b1;
    end else begin
      accept_prev <= |ftd_csr_accept;
      idle_prev <= all_idle;
      idle_settled <= all_idle && idle_prev;
      quiesced_prev <= quiesced;
    end
  end

  // A flush lowers QUIESCED at once, so no apply is judged during one
  assign quiesced = ctrl_quiesce && idle_settled && !ftd_in_flushing;

  // Slot control, acceptance and accounting
  assign shadow_same = (shadow_base[0+:BASE_W] == shadow_base[BASE_W+:BASE_W]) &&
      (shadow_n[0+:FTD_N_W] == shadow_n[FTD_N_W+:FTD_N_W]);

  ftd_csr_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .ctrl_quiesce(ctrl_quiesce),
      .ftd_in_flushing(ftd_in_flushing),
      .ftd_sync_idle(ftd_sync_idle),
      .ftd_sync_desc_valid(ftd_sync_desc_valid),
      .ftd_sync_desc_slot(ftd_sync_desc_slot),
      .ftd_out_frame_left(ftd_out_frame_left),
      .ftd_out_frame_slot(ftd_out_frame_slot),
      .ftd_ring_drop_valid(ftd_ring_drop_valid),
      .ftd_ring_drop_slot(ftd_ring_drop_slot),
      .apply_success(apply_success),
      .slot_enabled(slot_enabled),
      .slot_disabled(slot_disabled),
      .region_changed(region_changed),
      .shadow_same(shadow_same),
      .table_named(table_named),
      .table_addr_taken(table_addr_taken),
      .table_data_taken(table_data_taken),
      .table_commit_taken(table_commit_taken),
      .table_store_hit(table_store_hit),
      .slot_source(ftd_csr_slot_source),
      .slot_select(ftd_csr_slot_select),
      .quiesce_request(slot_quiesce),
      .quiesced(slot_quiesced),
      .valid(ftd_csr_slot_valid),
      .ready(slot_ready),
      .table_loaded(slot_loaded),
      .accept(ftd_csr_accept),
      .live(slot_live)
  );

  assign ftd_csr_pi_base = active_base;

  // Permutation table port
  ftd_csr_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .shadow_base(shadow_base),
      .active_base(active_base),
      .active_end(active_end),
      .live(slot_live),
      .write_refused(table_refused),
      .read_refused(read_refused),
      .table_named(table_named),
      .table_addr_taken(table_addr_taken),
      .table_data_taken(table_data_taken),
      .table_commit_taken(table_commit_taken),
      .table_store_hit(table_store_hit),
      .table_busy(table_busy),
      .table_done(table_done),
      .table_start(table_start),
      .table_reading(table_reading),
      .pi_addr_word(pi_addr_word),
      .pi_inject_word(pi_inject_word),
      .ftd_pi_load_done(ftd_pi_load_done),
      .ftd_csr_pi_load_valid(ftd_csr_pi_load_valid),
      .ftd_csr_pi_load_index(ftd_csr_pi_load_index),
      .ftd_csr_pi_load_data(ftd_csr_pi_load_data),
      .ftd_csr_pi_commit(ftd_csr_pi_commit),
      .ftd_csr_pi_inject(ftd_csr_pi_inject),
      .ftd_csr_pi_rd_valid(ftd_csr_pi_rd_valid),
      .ftd_csr_pi_rd_index(ftd_csr_pi_rd_index)
  );

  // Interrupt
  assign irq_events[FTD_IRQ_FRAME] = ftd_out_frame_left;
  assign irq_events[FTD_IRQ_DROP] = ftd_out_drop_left;
  assign irq_events[FTD_IRQ_ECC_CORR] = ftd_pi_ecc_corr;
  assign irq_events[FTD_IRQ_ECC_UNCORR] = ftd_pi_ecc_uncorr;
  assign irq_events[FTD_IRQ_LOCK] = ftd_sync_lock;
  assign irq_events[FTD_IRQ_LOSS] = ftd_sync_loss;
  assign irq_events[FTD_IRQ_QUIESCED] = quiesced && !quiesced_prev;
  assign irq_events[FTD_IRQ_CRC_FAIL] = ftd_out_crc_fail;
  assign irq_events[FTD_IRQ_FLUSHED] = ftd_in_flush_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {FTD_IRQ_W{1'b0}};
      irq_enable <= {FTD_IRQ_W{1'b0}};
    end else begin
      if (write_en && (write_addr == FTD_REG_IRQ_STATUS)) begin
        irq_status <= (irq_status & ~write_data[FTD_IRQ_W-1:0]) | irq_events;
      end else begin
        irq_status <= irq_status | irq_events;
      end
      if (write_en && (write_addr == FTD_REG_IRQ_ENABLE)) irq_enable <= write_data[FTD_IRQ_W-1:0];
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Statistics
  ftd_csr_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .clear(stats_clear),
      .ftd_out_frame_left(ftd_out_frame_left),
      .ftd_out_frame_iter(ftd_out_frame_iter),
      .ftd_out_crc_fail(ftd_out_crc_fail),
      .ftd_out_drop_left(ftd_out_drop_left),
      .ftd_out_drop_count(ftd_out_drop_count),
      .ftd_pi_ecc_corr(ftd_pi_ecc_corr),
      .ftd_pi_ecc_uncorr(ftd_pi_ecc_uncorr),
      .ftd_sync_lock(ftd_sync_lock),
      .ftd_sync_loss(ftd_sync_loss),
      .ftd_sync_miss(ftd_sync_miss),
      .ftd_sync_slip(ftd_sync_slip),
      .ftd_sync_refused(ftd_sync_refused),
      .counters(counters)
  );

  // Shadow and active profile
  ftd_csr_profile u_profile (
      .clk(clk),
      .rst_n(rst_n),
      .write_en(write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_addr(read_addr),
      .read_data(profile_word),
      .read_hit(profile_hit),
      .apply_start(apply_start),
      .apply_slot(write_data[FTD_CTRL_APPLY_SLOT]),
      .ctrl_quiesce(ctrl_quiesce),
      .quiesced_all(quiesced),
      .quiesced(slot_quiesced),
      .table_loaded(slot_loaded),
      .slot_valid(ftd_csr_slot_valid),
      .slot_ready(slot_ready),
      .apply_done(apply_done),
      .apply_error(apply_error),
      .apply_success(apply_success),
      .slot_enabled(slot_enabled),
      .slot_disabled(slot_disabled),
      .region_changed(region_changed),
      .shadow_base(shadow_base),
      .shadow_n(shadow_n),
      .active_base(active_base),
      .active_end(active_end),
      .ftd_csr_apply(ftd_csr_apply),
      .ftd_csr_apply_slot(ftd_csr_apply_slot),
      .ftd_csr_apply_shared(ftd_csr_apply_shared),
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

  // Status word
  generate
    if (ENGINES >= BUSY_W) begin : g_busy_all
      assign engine_busy = ~ftd_eng_idle[BUSY_W-1:0];
    end else begin : g_busy_pad
      assign engine_busy = {{(BUSY_W - ENGINES) {1'b0}}, ~ftd_eng_idle};
    end
  endgenerate

  assign status_word = {
    {(FTD_CSR_DATA_W - FTD_STATUS_ENGINE_BUSY_LSB - BUSY_W) {1'b0}},
    engine_busy,
    {(FTD_STATUS_ENGINE_BUSY_LSB - FTD_STATUS_FLUSHING - 1) {1'b0}},
    ftd_in_flushing,
    ftd_sync_polarity,
    ftd_sync_state,
    apply_err,
    1'b0,
    slot_loaded[0],
    ftd_csr_slot_valid[0],
    quiesced
  };

  assign slot_ctrl_word = {
    {(FTD_CSR_DATA_W - FTD_SLOT_CTRL_QUIESCE_LSB - SLOTS) {1'b0}},
    slot_quiesce,
    {(FTD_SLOT_CTRL_QUIESCE_LSB - FTD_SLOT_CTRL_SELECT - 1) {1'b0}},
    ftd_csr_slot_select,
    ftd_csr_slot_source
  };

  assign slot_status_word = {
    {(FTD_CSR_DATA_W - FTD_SLOT_STATUS_READY_LSB - SLOTS) {1'b0}},
    slot_ready,
    {(FTD_SLOT_STATUS_READY_LSB - FTD_SLOT_STATUS_TABLE_LOADED_LSB - SLOTS) {1'b0}},
    slot_loaded,
    {(FTD_SLOT_STATUS_TABLE_LOADED_LSB - FTD_SLOT_STATUS_VALID_LSB - SLOTS) {1'b0}},
    ftd_csr_slot_valid,
    {(FTD_SLOT_STATUS_VALID_LSB - FTD_SLOT_STATUS_QUIESCED_LSB - SLOTS) {1'b0}},
    slot_quiesced
  };

  // Select the read data
  // Reads wait while an apply runs, so a read taken with the apply write
  // returns the result of the apply.
  // A table read also waits for a table store taken before it, and a store
  // taken in its decode cycle waits for the read instead.
  assign read_stall = apply_busy || quiesce_pending || ((read_addr == FTD_REG_PI_DATA) && table_busy);
  assign table_read = (read_addr == FTD_REG_PI_DATA) && !read_refused;

  always @(*) begin
    read_word = {FTD_CSR_DATA_W{1'b0}};
    read_hit  = 1'b1;
    case (read_addr)
      FTD_REG_ID: read_word = FTD_ID_VALUE;
      FTD_REG_BUILD: read_word = BUILD_VALUE;
      FTD_REG_CTRL: read_word[FTD_CTRL_QUIESCE] = ctrl_quiesce;
      FTD_REG_STATUS: read_word = status_word;
      FTD_REG_IRQ_STATUS: read_word[FTD_IRQ_W-1:0] = irq_status;
      FTD_REG_IRQ_ENABLE: read_word[FTD_IRQ_W-1:0] = irq_enable;
      FTD_REG_RING_FILL: read_word[FTD_RING_FILL_W-1:0] = ftd_ring_fill;
      FTD_REG_NEXT_SEQ: read_word = ftd_sync_next_seq;
      FTD_REG_OUT_SEQ: read_word = ftd_out_seq;
      FTD_REG_SYMBOLS: read_word = ftd_in_symbols;
      FTD_REG_FLUSH_IDLE: read_word[FTD_FLUSH_IDLE_W-1:0] = ftd_csr_flush_idle;
      FTD_REG_SLOT_CTRL: read_word = slot_ctrl_word;
      FTD_REG_SLOT_STATUS: read_word = slot_status_word;
      FTD_REG_PI_ADDR: read_word = pi_addr_word;
      FTD_REG_PI_DATA: read_hit = 1'b0;
      FTD_REG_PI_COMMIT: read_word = {FTD_CSR_DATA_W{1'b0}};
      FTD_REG_PI_INJECT: read_word = pi_inject_word;
      default: begin
        if (stat_hit) begin
          read_word = stat_word;
        end else begin
          read_word = profile_word;
          read_hit  = profile_hit;
        end
      end
    endcase
  end

  // Select the counter
  assign stat_hit = (read_addr >= FTD_REG_STAT_FRAMES) && (read_addr <= FTD_REG_STAT_REFUSED) &&
      (read_addr[1:0] == 2'b00);
  assign stat_index = read_addr[2+:STAT_INDEX_W] - STAT_FIRST;
  assign stat_word = counters[stat_index*FTD_STAT_W+:FTD_STAT_W];

  assign table_word = {
    ftd_pi_rd_flags[FTD_PI_FLAG_UNCORR],
    ftd_pi_rd_flags[FTD_PI_FLAG_CORR],
    {(FTD_PI_DATA_CORRECTED - FTD_PI_ENTRY_W) {1'b0}},
    ftd_pi_rd_data
  };

  // Read channel
  ftd_csr_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .read_addr(read_addr),
      .read_word(read_word),
      .read_hit(read_hit),
      .read_stall(read_stall),
      .table_read(table_read),
      .table_start(table_start),
      .table_reading(table_reading),
      .table_word(table_word),
      .ftd_pi_rd_done(ftd_pi_rd_done)
  );

endmodule
