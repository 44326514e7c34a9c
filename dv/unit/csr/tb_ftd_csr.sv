// Register file testbench

// The scoreboard compares fields of every width through one wide argument,
// and the model indexes registers by plain integer arithmetic.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Scoreboard state starts at its declared value, and the access tasks
// return data and responses that not every caller looks at.
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */


module tb_ftd_csr #(
    parameter int ENGINES = 4,
    parameter int LANES   = 2,
    parameter int LOGMAP  = 1
);

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_ACCESSES = 3000;
  localparam int LABEL_PROFILES = 40;
  localparam int PI_ENTRIES = 8920;
  localparam int PI_WORDS = 1115;
  localparam int CODE_BITS = 120;
  localparam int STATS = 11;
  localparam int SLOTS = 2;
  localparam int IN_FLIGHT_MAX = 100;
  localparam int APPLY_TIMEOUT = 64;

  // Register offsets, typed in from the register tables
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] BUILD = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] RING_FILL = 12'h018;
  localparam logic [11:0] NEXT_SEQ = 12'h01C;
  localparam logic [11:0] OUT_SEQ = 12'h020;
  localparam logic [11:0] SYMBOLS = 12'h024;
  localparam logic [11:0] FLUSH_IDLE = 12'h028;
  localparam logic [11:0] SLOT_CTRL = 12'h02C;
  localparam logic [11:0] SLOT_STATUS = 12'h030;
  localparam logic [11:0] PROF_N = 12'h040;
  localparam logic [11:0] PROF_POLY_A = 12'h044;
  localparam logic [11:0] PROF_POLY_B = 12'h048;
  localparam logic [11:0] PROF_PUNCT = 12'h04C;
  localparam logic [11:0] PROF_PUNCT_CFG = 12'h050;
  localparam logic [11:0] PROF_MARKER_LEN = 12'h054;
  localparam logic [11:0] PROF_MARKER0 = 12'h058;
  localparam logic [11:0] PROF_DERAND_TAPS = 12'h070;
  localparam logic [11:0] PROF_DERAND_SEED = 12'h074;
  localparam logic [11:0] PROF_DERAND_CFG = 12'h078;
  localparam logic [11:0] PROF_DEC = 12'h07C;
  localparam logic [11:0] PROF_THETA = 12'h080;
  localparam logic [11:0] PROF_CRC_CFG = 12'h084;
  localparam logic [11:0] PROF_CRC_POLY = 12'h088;
  localparam logic [11:0] PROF_CRC_INIT = 12'h08C;
  localparam logic [11:0] PROF_CORR0 = 12'h090;
  localparam logic [11:0] PROF_CORR1 = 12'h094;
  localparam logic [11:0] PROF_SYNC = 12'h098;
  localparam logic [11:0] PROF_ACQ_THRESH = 12'h09C;
  localparam logic [11:0] PROF_TRACK_THRESH = 12'h0A0;
  localparam logic [11:0] PROF_GAIN = 12'h0A4;
  localparam logic [11:0] PROF_GAIN_DEFAULT = 12'h0A8;
  localparam logic [11:0] PROF_BUDGET0 = 12'h0AC;
  localparam logic [11:0] PROF_SLOT = 12'h0BC;
  localparam logic [11:0] STRIDE = 12'h200;
  localparam logic [11:0] PI_ADDR = 12'h100;
  localparam logic [11:0] PI_DATA = 12'h104;
  localparam logic [11:0] PI_COMMIT = 12'h108;
  localparam logic [11:0] PI_INJECT = 12'h10C;
  localparam logic [11:0] STAT_FRAMES = 12'h140;
  localparam logic [11:0] STAT_LAST = 12'h168;

  localparam logic [31:0] CTRL_QUIESCE = 32'h1;
  localparam logic [31:0] CTRL_APPLY = 32'h2;
  localparam logic [31:0] CTRL_STATS_CLEAR = 32'h4;
  localparam logic [31:0] CTRL_FLUSH = 32'h8;
  localparam logic [31:0] CTRL_APPLY_SLOT = 32'h10;
  localparam logic [31:0] ENABLE = 32'h0001_0000;
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;

  // Counter numbers in address order, and interrupt bits
  localparam int ST_FRAMES = 0;
  localparam int ST_DROPPED = 1;
  localparam int ST_CRC_FAIL = 2;
  localparam int ST_ECC_CORR = 3;
  localparam int ST_ECC_UNCORR = 4;
  localparam int ST_LOCKS = 5;
  localparam int ST_LOSSES = 6;
  localparam int ST_MISSES = 7;
  localparam int ST_SLIPS = 8;
  localparam int ST_ITERATIONS = 9;
  localparam int ST_REFUSED = 10;
  localparam int IRQ_FRAME = 0;
  localparam int IRQ_DROP = 1;
  localparam int IRQ_ECC_CORR = 2;
  localparam int IRQ_ECC_UNCORR = 3;
  localparam int IRQ_LOCK = 4;
  localparam int IRQ_LOSS = 5;
  localparam int IRQ_QUIESCED = 6;
  localparam int IRQ_CRC_FAIL = 7;
  localparam int IRQ_FLUSHED = 8;
  localparam int IRQ_BITS = 9;
  localparam logic [31:0] IRQ_ALL = 32'h1FF;
  localparam int FLUSH_CYCLES = 87;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b1;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Register port
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  // Unit status and events
  logic [31:0] in_symbols;
  logic in_flushing;
  logic in_flush_done;
  logic sync_idle;
  logic [1:0] sync_state;
  logic sync_polarity;
  logic [31:0] sync_next_seq;
  logic sync_lock;
  logic sync_loss;
  logic sync_miss;
  logic sync_slip;
  logic sync_refused;
  logic sync_desc_valid;
  logic sync_desc_slot;
  logic ring_drop_valid;
  logic ring_drop_slot;
  logic out_frame_slot;
  logic [13:0] ring_fill;
  logic ring_idle;
  logic [ENGINES-1:0] eng_idle;
  logic [31:0] out_seq;
  logic out_frame_left;
  logic [5:0] out_frame_iter;
  logic out_crc_fail;
  logic out_drop_left;
  logic [15:0] out_drop_count;
  logic out_idle;
  logic pi_ecc_corr;
  logic pi_ecc_uncorr;

  // Permutation table port
  logic pi_rd_done;
  logic [13:0] pi_rd_data;
  logic [1:0] pi_rd_flags;
  logic pi_load_valid;
  logic [13:0] pi_load_index;
  logic [13:0] pi_load_data;
  logic pi_commit;
  logic [17:0] pi_inject;
  logic pi_rd_valid;
  logic [13:0] pi_rd_index;

  // Profile bus
  logic profile_valid;
  logic [1:0] slot_valid;
  logic [1:0] accept_slots;
  logic apply_pulse;
  logic apply_slot;
  logic apply_shared;
  logic slot_source;
  logic slot_select;
  logic [21:0] pi_base;
  logic pi_load_done;
  logic flush_pulse;
  logic [23:0] flush_idle_bus;
  logic [27:0] bus_n_slots;
  logic [13:0] bus_n;
  logic [127:0] bus_labels_a;
  logic [127:0] bus_labels_b;
  logic [27:0] bus_punct_masks;
  logic [1:0] bus_punct_period;
  logic [7:0] bus_tail_mask;
  logic [31:0] bus_cw_len_slots;
  logic [31:0] bus_reg_len_slots;
  logic [31:0] bus_frame_len_slots;
  logic [15:0] bus_cw_len;
  logic [15:0] bus_reg_len;
  logic [15:0] bus_frame_len;
  logic [191:0] bus_marker;
  logic [7:0] bus_marker_len;
  logic bus_derand_en;
  logic [23:0] bus_derand_taps;
  logic [23:0] bus_derand_seed;
  logic [4:0] bus_derand_len;
  logic [5:0] bus_kappa;
  logic [7:0] bus_acq_len;
  logic [1:0] bus_stop_mode;
  logic [5:0] bus_iter_max;
  logic [11:0] bus_theta;
  logic bus_crc_en;
  logic bus_crc_wide;
  logic [31:0] bus_crc_poly;
  logic [31:0] bus_crc_init;
  logic [31:0] bus_corr;
  logic [2:0] bus_conf_count;
  logic [3:0] bus_miss_limit;
  logic [17:0] bus_acq_thresh;
  logic [14:0] bus_track_thresh;
  logic [7:0] bus_gain_scale;
  logic bus_gain_fixed;
  logic [15:0] bus_gain_default;
  logic [2:0] bus_gain_avg;
  logic [79:0] bus_budget;

  logic [255:0] bus_labels_a_slots;
  logic [255:0] bus_labels_b_slots;
  logic [55:0] bus_punct_masks_slots;
  logic [3:0] bus_punct_period_slots;
  logic [15:0] bus_tail_mask_slots;
  logic [1:0] bus_derand_en_slots;
  logic [47:0] bus_derand_taps_slots;
  logic [47:0] bus_derand_seed_slots;
  logic [9:0] bus_derand_len_slots;
  logic [11:0] bus_kappa_slots;
  logic [15:0] bus_acq_len_slots;
  logic [3:0] bus_stop_mode_slots;
  logic [11:0] bus_iter_max_slots;
  logic [23:0] bus_theta_slots;
  logic [1:0] bus_crc_en_slots;
  logic [1:0] bus_crc_wide_slots;
  logic [63:0] bus_crc_poly_slots;
  logic [63:0] bus_crc_init_slots;

  // Slot 0 carries the one-slot profile
  assign bus_labels_a = bus_labels_a_slots[127:0];
  assign bus_labels_b = bus_labels_b_slots[127:0];
  assign bus_punct_masks = bus_punct_masks_slots[27:0];
  assign bus_punct_period = bus_punct_period_slots[1:0];
  assign bus_tail_mask = bus_tail_mask_slots[7:0];
  assign bus_derand_en = bus_derand_en_slots[0:0];
  assign bus_derand_taps = bus_derand_taps_slots[23:0];
  assign bus_derand_seed = bus_derand_seed_slots[23:0];
  assign bus_derand_len = bus_derand_len_slots[4:0];
  assign bus_kappa = bus_kappa_slots[5:0];
  assign bus_acq_len = bus_acq_len_slots[7:0];
  assign bus_stop_mode = bus_stop_mode_slots[1:0];
  assign bus_iter_max = bus_iter_max_slots[5:0];
  assign bus_theta = bus_theta_slots[11:0];
  assign bus_crc_en = bus_crc_en_slots[0:0];
  assign bus_crc_wide = bus_crc_wide_slots[0:0];
  assign bus_crc_poly = bus_crc_poly_slots[31:0];
  assign bus_crc_init = bus_crc_init_slots[31:0];
  assign bus_n = bus_n_slots[13:0];
  assign bus_cw_len = bus_cw_len_slots[15:0];
  assign bus_reg_len = bus_reg_len_slots[15:0];
  assign bus_frame_len = bus_frame_len_slots[15:0];
  assign profile_valid = slot_valid[0];

  ftd_csr #(
      .ENGINES(ENGINES),
      .LANES  (LANES),
      .LOGMAP (LOGMAP)
  ) u_dut (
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
      .ftd_in_symbols(in_symbols),
      .ftd_in_flushing(in_flushing),
      .ftd_in_flush_done(in_flush_done),
      .ftd_sync_idle(sync_idle),
      .ftd_sync_state(sync_state),
      .ftd_sync_polarity(sync_polarity),
      .ftd_sync_next_seq(sync_next_seq),
      .ftd_sync_lock(sync_lock),
      .ftd_sync_loss(sync_loss),
      .ftd_sync_miss(sync_miss),
      .ftd_sync_slip(sync_slip),
      .ftd_sync_refused(sync_refused),
      .ftd_sync_desc_valid(sync_desc_valid),
      .ftd_sync_desc_slot(sync_desc_slot),
      .ftd_ring_drop_valid(ring_drop_valid),
      .ftd_ring_drop_slot(ring_drop_slot),
      .ftd_ring_fill(ring_fill),
      .ftd_ring_idle(ring_idle),
      .ftd_eng_idle(eng_idle),
      .ftd_out_seq(out_seq),
      .ftd_out_frame_left(out_frame_left),
      .ftd_out_frame_slot(out_frame_slot),
      .ftd_out_frame_iter(out_frame_iter),
      .ftd_out_crc_fail(out_crc_fail),
      .ftd_out_drop_left(out_drop_left),
      .ftd_out_drop_count(out_drop_count),
      .ftd_out_idle(out_idle),
      .ftd_pi_load_done(pi_load_done),
      .ftd_pi_rd_done(pi_rd_done),
      .ftd_pi_rd_data(pi_rd_data),
      .ftd_pi_rd_flags(pi_rd_flags),
      .ftd_pi_ecc_corr(pi_ecc_corr),
      .ftd_pi_ecc_uncorr(pi_ecc_uncorr),
      .ftd_csr_pi_load_valid(pi_load_valid),
      .ftd_csr_pi_load_index(pi_load_index),
      .ftd_csr_pi_load_data(pi_load_data),
      .ftd_csr_pi_commit(pi_commit),
      .ftd_csr_pi_inject(pi_inject),
      .ftd_csr_pi_rd_valid(pi_rd_valid),
      .ftd_csr_pi_rd_index(pi_rd_index),
      .ftd_csr_slot_valid(slot_valid),
      .ftd_csr_slot_source(slot_source),
      .ftd_csr_slot_select(slot_select),
      .ftd_csr_pi_base(pi_base),
      .ftd_csr_apply(apply_pulse),
      .ftd_csr_apply_slot(apply_slot),
      .ftd_csr_apply_shared(apply_shared),
      .ftd_csr_accept(accept_slots),
      .ftd_csr_flush(flush_pulse),
      .ftd_csr_flush_idle(flush_idle_bus),
      .ftd_csr_n(bus_n_slots),
      .ftd_csr_labels_a(bus_labels_a_slots),
      .ftd_csr_labels_b(bus_labels_b_slots),
      .ftd_csr_punct_masks(bus_punct_masks_slots),
      .ftd_csr_punct_period(bus_punct_period_slots),
      .ftd_csr_tail_mask(bus_tail_mask_slots),
      .ftd_csr_cw_len(bus_cw_len_slots),
      .ftd_csr_reg_len(bus_reg_len_slots),
      .ftd_csr_frame_len(bus_frame_len_slots),
      .ftd_csr_marker(bus_marker),
      .ftd_csr_marker_len(bus_marker_len),
      .ftd_csr_derand_en(bus_derand_en_slots),
      .ftd_csr_derand_taps(bus_derand_taps_slots),
      .ftd_csr_derand_seed(bus_derand_seed_slots),
      .ftd_csr_derand_len(bus_derand_len_slots),
      .ftd_csr_kappa(bus_kappa_slots),
      .ftd_csr_acq_len(bus_acq_len_slots),
      .ftd_csr_stop_mode(bus_stop_mode_slots),
      .ftd_csr_iter_max(bus_iter_max_slots),
      .ftd_csr_theta(bus_theta_slots),
      .ftd_csr_crc_en(bus_crc_en_slots),
      .ftd_csr_crc_wide(bus_crc_wide_slots),
      .ftd_csr_crc_poly(bus_crc_poly_slots),
      .ftd_csr_crc_init(bus_crc_init_slots),
      .ftd_csr_corr(bus_corr),
      .ftd_csr_conf_count(bus_conf_count),
      .ftd_csr_miss_limit(bus_miss_limit),
      .ftd_csr_acq_thresh(bus_acq_thresh),
      .ftd_csr_track_thresh(bus_track_thresh),
      .ftd_csr_gain_scale(bus_gain_scale),
      .ftd_csr_gain_fixed(bus_gain_fixed),
      .ftd_csr_gain_default(bus_gain_default),
      .ftd_csr_gain_avg(bus_gain_avg),
      .ftd_csr_budget(bus_budget)
  );

  // Drive on one edge and sample just before the next
  // Lint sees the clocking block's own copies of the inputs as undriven
  /* verilator lint_off UNDRIVEN */
  clocking cb @(posedge clk);
    default input #1step output #1;
    input s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_bresp;
    input s_axil_arready, s_axil_rvalid, s_axil_rdata, s_axil_rresp, irq;
    input pi_load_valid, pi_load_index, pi_load_data, pi_commit, pi_inject;
    input pi_rd_valid, pi_rd_index, apply_pulse, apply_slot, apply_shared, accept_slots, slot_valid;
    input profile_valid, flush_pulse, flush_idle_bus, pi_base, slot_source, slot_select;
    output s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid, s_axil_wdata, s_axil_wstrb;
    output s_axil_bready, s_axil_arvalid, s_axil_araddr, s_axil_arprot, s_axil_rready;
    output in_symbols, in_flushing, in_flush_done, sync_idle, sync_state, sync_polarity, sync_next_seq;
    output sync_lock, sync_loss, sync_miss, sync_slip, sync_refused, sync_desc_valid, sync_desc_slot;
    output ring_drop_valid, ring_drop_slot, ring_fill, ring_idle, eng_idle;
    output out_seq, out_frame_left, out_frame_slot, out_frame_iter, out_crc_fail, out_drop_left, out_drop_count;
    output out_idle, pi_ecc_corr, pi_ecc_uncorr;
  endclocking
  /* verilator lint_on UNDRIVEN */

  // Scoreboard
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  // A case of a known issue runs with its errors counted apart. The test
  // fails when such a case passes, so that the known-issues list is updated.
  int unsigned known_errors = 0;
  bit known_case = 1'b0;

  task automatic fail(input string what);
    if (known_case) begin
      known_errors++;
      if (known_errors <= 10) $display("KNOWN ISSUE at cycle %0d: %s", cycle, what);
    end else begin
      errors++;
      if (errors <= 40) $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic known_issue(input string name, input int unsigned errors_before);
    if (known_errors == errors_before) begin
      fail({"expected failure passed, remove it from the known issues: ", name});
    end else begin
      $display("  XFAIL %s", name);
    end
  endtask

  task automatic expect_equal(input string what, input logic [255:0] got, input logic [255:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // Register model, written from the register tables

  // Shadows and active values by register address, slot 1 at its own offsets
  logic [31:0] shadow[logic [11:0]];
  logic [31:0] active[logic [11:0]];
  logic [31:0] shadow_mask[logic [11:0]];
  logic [31:0] shadow_reset[logic [11:0]];
  logic [11:0] code_regs[$];
  logic [11:0] shared_regs[$];
  logic model_quiesce;
  logic model_source;
  logic model_select;
  logic [SLOTS-1:0] model_slot_quiesce;
  logic [SLOTS-1:0] model_valid;
  logic [SLOTS-1:0] model_ready;
  logic [SLOTS-1:0] model_loaded;
  logic [SLOTS-1:0] model_fresh;
  int model_in_flight[SLOTS];
  logic [IRQ_BITS-1:0] model_irq_status;
  logic [IRQ_BITS-1:0] model_irq_enable;
  logic [23:0] model_flush_idle;
  int model_flush_requests;
  logic [3:0] model_apply_err;
  logic [13:0] model_pi_addr;
  logic model_pi_slot;
  int model_staged_word;
  logic [17:0] model_pi_inject;
  logic [31:0] model_stats[STATS];
  logic [13:0] model_table[PI_ENTRIES];
  bit model_written[PI_ENTRIES];
  int model_stage_word[8];
  int model_word_errors[PI_WORDS];
  bit model_word_stored[PI_WORDS];

  // Applies the model expects, in order, as slot and shared flag
  int expected_apply_slot = -1;
  bit expected_apply_shared = 1'b0;

  function automatic void init_shadow_tables();
    shadow_mask.delete();
    shadow_reset.delete();
    code_regs = '{
        PROF_N,
        PROF_POLY_A,
        PROF_POLY_B,
        PROF_PUNCT,
        PROF_PUNCT_CFG,
        PROF_DERAND_TAPS,
        PROF_DERAND_SEED,
        PROF_DERAND_CFG,
        PROF_DEC,
        PROF_THETA,
        PROF_CRC_CFG,
        PROF_CRC_POLY,
        PROF_CRC_INIT,
        PROF_SLOT
    };
    shadow_mask[PROF_N] = 32'h0000_3FFF;
    shadow_mask[PROF_POLY_A] = 32'h1F1F_1F1F;
    shadow_mask[PROF_POLY_B] = 32'h1F1F_1F1F;
    shadow_mask[PROF_PUNCT] = 32'h7F7F_7F7F;
    shadow_mask[PROF_PUNCT_CFG] = 32'h0000_FF03;
    shadow_mask[PROF_MARKER_LEN] = 32'h0000_00FF;
    for (int i = 0; i < 6; i++) shadow_mask[PROF_MARKER0+4*i] = 32'hFFFF_FFFF;
    shadow_mask[PROF_DERAND_TAPS] = 32'h00FF_FFFF;
    shadow_mask[PROF_DERAND_SEED] = 32'h00FF_FFFF;
    shadow_mask[PROF_DERAND_CFG] = 32'h0000_1F01;
    shadow_mask[PROF_DEC] = 32'h3F03_FF3F;
    shadow_mask[PROF_THETA] = 32'h0000_0FFF;
    shadow_mask[PROF_CRC_CFG] = 32'h0000_0003;
    shadow_mask[PROF_CRC_POLY] = 32'hFFFF_FFFF;
    shadow_mask[PROF_CRC_INIT] = 32'hFFFF_FFFF;
    shadow_mask[PROF_CORR0] = 32'hFFFF_FFFF;
    shadow_mask[PROF_CORR1] = 32'hFFFF_FFFF;
    shadow_mask[PROF_SYNC] = 32'h0000_0F07;
    shadow_mask[PROF_ACQ_THRESH] = 32'h0003_FFFF;
    shadow_mask[PROF_TRACK_THRESH] = 32'h0000_7FFF;
    shadow_mask[PROF_GAIN] = 32'h000F_01FF;
    shadow_mask[PROF_GAIN_DEFAULT] = 32'h0000_FFFF;
    for (int i = 0; i < 4; i++) shadow_mask[PROF_BUDGET0+4*i] = 32'h003F_3FFF;
    shadow_mask[PROF_SLOT] = 32'h0001_07FF;
    shared_regs.delete();
    foreach (shadow_mask[address]) begin
      if (!(address inside {code_regs})) shared_regs.push_back(address);
    end
    foreach (shadow_mask[address]) shadow_reset[address] = 32'h0;
    shadow_reset[PROF_DEC] = 32'h0800_5020;
    shadow_reset[PROF_CORR0] = 32'h0102_0305;
    shadow_reset[PROF_CORR1] = 32'h0000_0101;
    shadow_reset[PROF_SYNC] = 32'h0000_0301;
    shadow_reset[PROF_GAIN] = 32'h0004_0080;
    shadow_reset[PROF_GAIN_DEFAULT] = 32'h0000_1000;
    shadow_reset[PROF_SLOT] = ENABLE;

    // Slot 1 copies of the code registers
    foreach (code_regs[i]) begin
      shadow_mask[code_regs[i]+STRIDE] = shadow_mask[code_regs[i]];
      shadow_reset[code_regs[i]+STRIDE] = shadow_reset[code_regs[i]];
    end
    shadow_reset[PROF_SLOT+STRIDE] = 32'h0;
  endfunction

  function automatic void model_reset();
    shadow.delete();
    active.delete();
    foreach (shadow_reset[address]) begin
      shadow[address] = shadow_reset[address];
      active[address] = shadow_reset[address];
    end
    model_quiesce = 1'b1;
    model_source = 1'b0;
    model_select = 1'b0;
    model_slot_quiesce = '0;
    model_valid = '0;
    model_ready = '0;
    model_loaded = '0;
    model_fresh = '0;
    foreach (model_in_flight[s]) model_in_flight[s] = 0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_flush_idle = '0;
    model_flush_requests = 0;
    model_apply_err = '0;
    model_pi_addr = '0;
    model_pi_slot = 1'b0;
    model_staged_word = 0;
    model_pi_inject = '0;
    foreach (model_stats[i]) model_stats[i] = '0;
    foreach (model_written[i]) model_written[i] = 1'b0;
    foreach (model_stage_word[i]) model_stage_word[i] = -1;
    foreach (model_word_stored[i]) model_word_stored[i] = 1'b0;
    model_settled_prev = 1'b1;
    expected_apply_slot = -1;
  endfunction

  function automatic bit is_shadow(input logic [11:0] address);
    return shadow_mask.exists(address);
  endfunction

  function automatic bit is_mapped(input logic [11:0] address);
    if (address[1:0] != 2'b00) return 1'b0;
    if (address <= SLOT_STATUS) return 1'b1;
    if (is_shadow(address)) return 1'b1;
    if (address >= PI_ADDR && address <= PI_INJECT) return 1'b1;
    if (address >= STAT_FRAMES && address <= STAT_LAST) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [11:0] slot_reg(input logic [11:0] address, input int slot);
    return address + (slot != 0 ? STRIDE : 12'h000);
  endfunction

  // Unit status as driven now, and whether the block has been idle long enough
  logic [31:0] drive_symbols = '0;
  logic [1:0] drive_sync_state = '0;
  logic drive_polarity = 1'b0;
  logic [31:0] drive_next_seq = '0;
  logic [13:0] drive_ring_fill = '0;
  logic [31:0] drive_out_seq = '0;
  logic drive_block_idle = 1'b1;
  logic drive_flushing = 1'b0;
  logic [ENGINES-1:0] drive_eng_idle = '1;
  int drive_in_flight[SLOTS] = '{0, 0};
  int idle_age = 0;

  // Frames that the testbench has in the block keep the units busy
  function automatic logic block_idle();
    return drive_block_idle && drive_in_flight[0] == 0 && drive_in_flight[1] == 0;
  endfunction

  function automatic logic model_quiesced();
    return model_quiesce && block_idle() && !drive_flushing && (&drive_eng_idle);
  endfunction

  function automatic logic slot_quiesced(input int slot);
    return (model_quiesce || model_slot_quiesce[slot]) && !drive_flushing &&
        model_in_flight[slot] == 0;
  endfunction

  function automatic logic slot_accepting(input int slot);
    return model_ready[slot] && !model_quiesce && !model_slot_quiesce[slot];
  endfunction

  // Regions in RAM words, from the shadow or the active registers
  function automatic int words_of(input int n);
    return (n + 7) / 8;
  endfunction

  function automatic int shadow_base(input int slot);
    return int'(shadow[slot_reg(PROF_SLOT, slot)][10:0]);
  endfunction

  function automatic int shadow_n(input int slot);
    return int'(shadow[slot_reg(PROF_N, slot)][13:0]);
  endfunction

  function automatic int active_base(input int slot);
    return int'(active[slot_reg(PROF_SLOT, slot)][10:0]);
  endfunction

  function automatic int active_n(input int slot);
    return int'(active[slot_reg(PROF_N, slot)][13:0]);
  endfunction

  function automatic bit in_active(input int slot, input int word);
    return word >= active_base(slot) && word < active_base(slot) + words_of(active_n(slot));
  endfunction

  function automatic bit in_live(input int word);
    bit hit = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (model_valid[s] && !slot_quiesced(s) && in_active(s, word)) hit = 1'b1;
    end
    return hit;
  endfunction

  function automatic bit shadow_same();
    return shadow_base(0) == shadow_base(1) && shadow_n(0) == shadow_n(1);
  endfunction

  function automatic int entry_word();
    return shadow_base(int'(model_pi_slot)) + int'(model_pi_addr) / 8;
  endfunction

  // Set or clear the table flag of a slot and of a slot with the same shadow region
  function automatic void name_table(input int slot, input bit loaded);
    bit same = shadow_same();
    model_loaded[slot] = loaded;
    if (same) model_loaded[1-slot] = loaded;
  endfunction

  function automatic void stop_ready(input int word);
    for (int s = 0; s < SLOTS; s++) if (in_active(s, word)) model_ready[s] = 1'b0;
  endfunction

  function automatic logic [31:0] build_value();
    return {16'h0001, 7'd0, 1'(LOGMAP != 0), 2'd0, 2'(LANES), 4'(ENGINES)};
  endfunction

  function automatic logic [31:0] status_value();
    logic [3:0] busy;
    busy = '0;
    for (int e = 0; e < ENGINES && e < 4; e++) busy[e] = !drive_eng_idle[e];
    return {
      12'd0,
      busy,
      4'd0,
      drive_flushing,
      drive_polarity,
      drive_sync_state,
      model_apply_err,
      1'b0,
      model_loaded[0],
      model_valid[0],
      model_quiesced()
    };
  endfunction

  function automatic logic [31:0] slot_status_value();
    return {
      18'd0,
      model_ready,
      2'd0,
      model_loaded,
      2'd0,
      model_valid,
      2'd0,
      slot_quiesced(1),
      slot_quiesced(0)
    };
  endfunction

  // Apply checks, in the order of the apply-error table
  function automatic int popcount(input logic [31:0] value);
    int count = 0;
    for (int i = 0; i < 32; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic int apply_check(input int slot, input logic global_quiesce,
                                     input logic global_quiesced);
    int other = 1 - slot;
    int n = shadow_n(slot);
    int base = shadow_base(slot);
    logic [31:0] punct = shadow[slot_reg(PROF_PUNCT, slot)];
    logic [31:0] punct_cfg = shadow[slot_reg(PROF_PUNCT_CFG, slot)];
    logic [31:0] dec = shadow[slot_reg(PROF_DEC, slot)];
    logic [31:0] derand_cfg = shadow[slot_reg(PROF_DERAND_CFG, slot)];
    logic [31:0] crc_cfg = shadow[slot_reg(PROF_CRC_CFG, slot)];
    int period = int'(punct_cfg[1:0]) + 1;
    int period_symbols = 0;
    int kappa = int'(dec[5:0]);
    int acq = int'(dec[15:8]);
    int iter = int'(dec[29:24]);
    int confirm = int'(shadow[PROF_SYNC][2:0]);
    int miss = int'(shadow[PROF_SYNC][11:8]);
    int marker_len = int'(shadow[PROF_MARKER_LEN][7:0]);
    int derand_len = int'(derand_cfg[12:8]);
    int other_end = active_base(other) + words_of(active_n(other));
    bit same_as_active = base == active_base(other) && n == active_n(other);
    if (global_quiesce ? !global_quiesced : !slot_quiesced(slot)) return 1;
    if (!shadow[slot_reg(PROF_SLOT, slot)][16]) return 0;
    if (!model_loaded[slot] && !(model_ready[other] && same_as_active)) return 2;
    if (n < 256 || n > 8920) return 3;
    if (!shadow[slot_reg(PROF_POLY_A, slot)][0] || !shadow[slot_reg(PROF_POLY_B, slot)][0]) return 4;
    for (int p = 0; p < period; p++) period_symbols += popcount({25'd0, punct[8*p+:7]});
    if (period_symbols > 6 * period || period_symbols == 0) return 5;
    if (global_quiesce && (marker_len < 16 || marker_len > 192)) return 6;
    if (kappa == 0 || acq > 128 || iter < 1 || iter > 32) return 7;
    if (global_quiesce) begin
      for (int i = 0; i < 4; i++) begin
        if (shadow[PROF_CORR0][8*i+:8] > 15 || shadow[PROF_CORR1][8*i+:8] > 15) return 8;
      end
    end
    if (global_quiesce && (confirm < 1 || confirm > 4 || miss == 0)) return 9;
    if (derand_cfg[0] && (derand_len < 1 || derand_len > 24)) return 10;
    if (!crc_cfg[1] && (shadow[slot_reg(PROF_CRC_POLY, slot)] > 32'hFFFF ||
                        shadow[slot_reg(PROF_CRC_INIT, slot)] > 32'hFFFF))
      return 11;
    if (global_quiesce && shadow[PROF_GAIN][19:16] > 4'd7) return 12;
    if (base + words_of(n) > PI_WORDS) return 13;
    if (model_valid[other] && base < other_end && active_base(other) < base + words_of(n) &&
        !same_as_active)
      return 13;
    return 0;
  endfunction

  // Take a successful apply into the active registers and the slot state
  function automatic void model_apply(input int slot, input logic global_quiesce);
    model_fresh[slot] = 1'b0;
    if (!shadow[slot_reg(PROF_SLOT, slot)][16]) begin
      model_valid[slot] = 1'b0;
      model_ready[slot] = 1'b0;
      return;
    end
    foreach (code_regs[i]) active[slot_reg(code_regs[i], slot)] = shadow[slot_reg(code_regs[i], slot)];
    if (global_quiesce) foreach (shared_regs[i]) active[shared_regs[i]] = shadow[shared_regs[i]];
    model_valid[slot] = 1'b1;
    model_ready[slot] = 1'b1;
    expected_apply_slot = slot;
    expected_apply_shared = global_quiesce;
  endfunction

  // Store a staged permutation word with the injection in force
  // Entries of the word not written since its last store come from the
  // stage and are not known.
  function automatic void model_store_word(input int word);
    int flipped = 0;
    int bit_a = int'(model_pi_inject[6:0]);
    int bit_b = int'(model_pi_inject[14:8]);
    if (model_pi_inject[16] && bit_a < CODE_BITS) flipped++;
    if (model_pi_inject[17] && bit_b < CODE_BITS) flipped++;
    if (model_pi_inject[16] && model_pi_inject[17] && bit_a == bit_b) flipped = 0;
    model_word_errors[word] = flipped;
    model_word_stored[word] = 1'b1;
    for (int position = 0; position < 8; position++) begin
      if (model_stage_word[position] != word) model_written[8*word+position] = 1'b0;
    end
    model_pi_inject = '0;
  endfunction

  // Expected outcome of a taken write; the apply result is taken at once
  function automatic logic [1:0] model_write(input logic [11:0] address, input logic [31:0] data,
                                             input logic [3:0] strobes, input logic quiesced);
    if (strobes != 4'hF || !is_mapped(address)) return SLVERR;
    if (is_shadow(address)) begin
      int slot = address >= STRIDE ? 1 : 0;
      logic [11:0] base_address = address - (slot != 0 ? STRIDE : 12'h000);
      logic [31:0] value = data & shadow_mask[address];
      bit moved = 1'b0;
      if (base_address == PROF_N) moved = value[13:0] != shadow[address][13:0];
      if (base_address == PROF_SLOT) moved = value[10:0] != shadow[address][10:0];
      if (moved) begin
        bit same = shadow_same();
        if (!model_fresh[slot]) model_loaded[slot] = 1'b0;
        if (same && !model_fresh[1-slot]) model_loaded[1-slot] = 1'b0;
      end
      shadow[address] = value;
      return OKAY;
    end
    case (address)
      CTRL: begin
        if (data[3]) model_flush_requests++;
        if (data[1]) begin
          logic global_quiesce = model_quiesce;
          int slot = int'(data[4]);
          model_apply_err = 4'(apply_check(slot, global_quiesce, quiesced));
          model_quiesce = data[0];
          if (model_apply_err != 0) return SLVERR;
          model_apply(slot, global_quiesce);
        end else begin
          model_quiesce = data[0];
        end
      end
      IRQ_ENABLE: model_irq_enable = data[IRQ_BITS-1:0];
      FLUSH_IDLE: model_flush_idle = data[23:0];
      SLOT_CTRL: begin
        model_source = data[0];
        model_select = data[1];
        model_slot_quiesce = data[9:8];
      end
      PI_ADDR: begin
        if (in_live(shadow_base(int'(data[16])) + int'(data[13:3]))) return SLVERR;
        model_pi_addr = data[13:0];
        model_pi_slot = data[16];
        name_table(int'(model_pi_slot), 1'b0);
      end
      PI_DATA: begin
        int word = entry_word();
        if (word >= PI_WORDS || in_live(word)) return SLVERR;
        model_table[8*word+model_pi_addr[2:0]] = data[13:0];
        model_written[8*word+model_pi_addr[2:0]] = 1'b1;
        model_stage_word[model_pi_addr[2:0]] = word;
        model_staged_word = word;
        if (model_pi_addr[2:0] == 3'd7) model_store_word(word);
        model_pi_addr = model_pi_addr + 14'd1;
        name_table(int'(model_pi_slot), 1'b0);
        stop_ready(word);
      end
      PI_COMMIT: begin
        if (in_live(model_staged_word)) return SLVERR;
        model_store_word(model_staged_word);
        name_table(int'(model_pi_slot), 1'b1);
        model_fresh[model_pi_slot] = 1'b1;
        stop_ready(model_staged_word);
      end
      PI_INJECT: model_pi_inject = data[17:0] & 18'h37F7F;
      default: ;
    endcase
    return OKAY;
  endfunction

  // Expected read: data, the bits that are compared, and the response
  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [1:0]  resp;
  } read_expect_t;

  function automatic read_expect_t model_read(input logic [11:0] address);
    read_expect_t result;
    result.address = address;
    result.data = '0;
    result.mask = '1;
    result.resp = OKAY;
    if (!is_mapped(address)) begin
      result.resp = SLVERR;
      return result;
    end
    if (is_shadow(address)) begin
      result.data = shadow[address];
      return result;
    end
    case (address)
      ID: result.data = 32'h4654_4443;
      BUILD: result.data = build_value();
      CTRL: result.data = {31'd0, model_quiesce};
      STATUS: result.data = status_value();
      IRQ_STATUS: result.data = {23'd0, model_irq_status};
      IRQ_ENABLE: result.data = {23'd0, model_irq_enable};
      RING_FILL: result.data = {18'd0, drive_ring_fill};
      NEXT_SEQ: result.data = drive_next_seq;
      OUT_SEQ: result.data = drive_out_seq;
      SYMBOLS: result.data = drive_symbols;
      FLUSH_IDLE: result.data = {8'd0, model_flush_idle};
      SLOT_CTRL: result.data = {22'd0, model_slot_quiesce, 6'd0, model_select, model_source};
      SLOT_STATUS: result.data = slot_status_value();
      PI_ADDR: result.data = {15'd0, model_pi_slot, 2'd0, model_pi_addr};
      PI_DATA: begin
        int word = entry_word();
        if (word >= PI_WORDS || in_live(word)) begin
          result.resp = SLVERR;
        end else begin
          int entry = 8 * word + int'(model_pi_addr[2:0]);
          if (!model_word_stored[word] || !model_written[entry]) begin
            result.mask = '0;
          end else if (model_word_errors[word] >= 2) begin
            result.data = 32'h8000_0000;
            result.mask = 32'hC000_0000;
          end else begin
            result.data = {1'b0, model_word_errors[word] == 1, 16'd0, model_table[entry]};
          end
        end
      end
      PI_COMMIT: result.data = '0;
      PI_INJECT: result.data = {14'd0, model_pi_inject};
      default: result.data = model_stats[(address-STAT_FRAMES)/4];
    endcase
    return result;
  endfunction

  // Branch labels from a bit-level run of the encoder
  function automatic logic [3:0] encoder_label(input logic [31:0] polys, input int state,
                                               input int a);
    logic [4:0] g[4];
    logic [4:1] d;
    logic register_in;
    logic [3:0] label;
    bit found = 1'b0;
    for (int k = 0; k < 4; k++) g[k] = polys[8*k+:5];
    for (int i = 1; i <= 4; i++) d[i] = state[i-1];
    label = 'x;

    // Try both inputs and keep the one whose register input is a
    for (int u = 0; u < 2; u++) begin
      logic parity[1:3];
      register_in = 1'(u);
      for (int i = 1; i <= 4; i++) register_in ^= g[0][i] & d[i];
      for (int k = 1; k <= 3; k++) begin
        parity[k] = g[k][0] & register_in;
        for (int i = 1; i <= 4; i++) parity[k] ^= g[k][i] & d[i];
      end
      if (int'(register_in) == a) begin
        if (found) return 'x;
        found = 1'b1;
        label = {1'(u), parity[1], parity[2], parity[3]};
      end
    end
    return label;
  endfunction

  function automatic logic [127:0] expected_labels(input logic [31:0] polys);
    logic [127:0] labels;
    for (int s = 0; s < 16; s++) begin
      for (int a = 0; a < 2; a++) labels[4*(2*s+a)+:4] = encoder_label(polys, s, a);
    end
    return labels;
  endfunction

  // Codeword length by counting every step
  function automatic int expected_reg_len(input int slot);
    int n = active_n(slot);
    logic [31:0] punct = active[slot_reg(PROF_PUNCT, slot)];
    int period = int'(active[slot_reg(PROF_PUNCT_CFG, slot)][1:0]) + 1;
    int total = 0;
    for (int k = 0; k < n; k++) total += popcount({25'd0, punct[8*(k%period)+:7]});
    return total;
  endfunction

  function automatic int expected_cw_len(input int slot);
    return expected_reg_len(slot) + 4 * popcount({24'd0, active[slot_reg(PROF_PUNCT_CFG, slot)][15:8]});
  endfunction

  // Compare every profile bus field with the active model profile
  task automatic check_profile_bus(input string when);
    logic [191:0] marker;
    logic [ 31:0] corr;
    logic [ 79:0] budget;
    for (int i = 0; i < 6; i++) marker[32*i+:32] = active[PROF_MARKER0+4*i];
    for (int i = 0; i < 4; i++) begin
      corr[4*i+:4] = active[PROF_CORR0][8*i+:4];
      corr[4*(i+4)+:4] = active[PROF_CORR1][8*i+:4];
      budget[20*i+:20] = {active[PROF_BUDGET0+4*i][21:16], active[PROF_BUDGET0+4*i][13:0]};
    end

    // Code registers and derived values of each slot
    for (int s = 0; s < SLOTS; s++) begin
      string name = $sformatf("%s slot %0d", when, s);
      logic [27:0] masks;
      int cw_len = expected_cw_len(s);
      for (int p = 0; p < 4; p++) masks[7*p+:7] = active[slot_reg(PROF_PUNCT, s)][8*p+:7];
      expect_equal({name, " n"}, bus_n_slots[14*s+:14], active_n(s));
      expect_equal({name, " labels a"}, bus_labels_a_slots[128*s+:128],
                   expected_labels(active[slot_reg(PROF_POLY_A, s)]));
      expect_equal({name, " labels b"}, bus_labels_b_slots[128*s+:128],
                   expected_labels(active[slot_reg(PROF_POLY_B, s)]));
      expect_equal({name, " puncture masks"}, bus_punct_masks_slots[28*s+:28], masks);
      expect_equal({name, " puncture period"}, bus_punct_period_slots[2*s+:2],
                   active[slot_reg(PROF_PUNCT_CFG, s)][1:0]);
      expect_equal({name, " tail mask"}, bus_tail_mask_slots[8*s+:8],
                   active[slot_reg(PROF_PUNCT_CFG, s)][15:8]);
      expect_equal({name, " regular length"}, bus_reg_len_slots[16*s+:16], expected_reg_len(s));
      expect_equal({name, " codeword length"}, bus_cw_len_slots[16*s+:16], cw_len);
      expect_equal({name, " frame length"}, bus_frame_len_slots[16*s+:16],
                   cw_len + int'(active[PROF_MARKER_LEN]));
      expect_equal({name, " derandomizer enable"}, bus_derand_en_slots[s],
                   active[slot_reg(PROF_DERAND_CFG, s)][0]);
      expect_equal({name, " taps"}, bus_derand_taps_slots[24*s+:24],
                   active[slot_reg(PROF_DERAND_TAPS, s)][23:0]);
      expect_equal({name, " seed"}, bus_derand_seed_slots[24*s+:24],
                   active[slot_reg(PROF_DERAND_SEED, s)][23:0]);
      expect_equal({name, " derandomizer length"}, bus_derand_len_slots[5*s+:5],
                   active[slot_reg(PROF_DERAND_CFG, s)][12:8]);
      expect_equal({name, " kappa"}, bus_kappa_slots[6*s+:6], active[slot_reg(PROF_DEC, s)][5:0]);
      expect_equal({name, " acquisition length"}, bus_acq_len_slots[8*s+:8],
                   active[slot_reg(PROF_DEC, s)][15:8]);
      expect_equal({name, " stop mode"}, bus_stop_mode_slots[2*s+:2],
                   active[slot_reg(PROF_DEC, s)][17:16]);
      expect_equal({name, " iteration maximum"}, bus_iter_max_slots[6*s+:6],
                   active[slot_reg(PROF_DEC, s)][29:24]);
      expect_equal({name, " theta"}, bus_theta_slots[12*s+:12], active[slot_reg(PROF_THETA, s)][11:0]);
      expect_equal({name, " crc enable"}, bus_crc_en_slots[s], active[slot_reg(PROF_CRC_CFG, s)][0]);
      expect_equal({name, " crc wide"}, bus_crc_wide_slots[s], active[slot_reg(PROF_CRC_CFG, s)][1]);
      expect_equal({name, " crc poly"}, bus_crc_poly_slots[32*s+:32], active[slot_reg(PROF_CRC_POLY, s)]);
      expect_equal({name, " crc init"}, bus_crc_init_slots[32*s+:32], active[slot_reg(PROF_CRC_INIT, s)]);
      expect_equal({name, " table base"}, pi_base[11*s+:11], active_base(s));
      expect_equal({name, " valid"}, slot_valid[s], model_valid[s]);
      expect_equal({name, " accept"}, accept_slots[s], slot_accepting(s));
    end

    // Shared registers
    expect_equal({when, " marker"}, bus_marker, marker);
    expect_equal({when, " marker length"}, bus_marker_len, active[PROF_MARKER_LEN][7:0]);
    expect_equal({when, " correction"}, bus_corr, corr);
    expect_equal({when, " confirmation"}, bus_conf_count, active[PROF_SYNC][2:0]);
    expect_equal({when, " miss limit"}, bus_miss_limit, active[PROF_SYNC][11:8]);
    expect_equal({when, " acquisition threshold"}, bus_acq_thresh, active[PROF_ACQ_THRESH][17:0]);
    expect_equal({when, " tracking threshold"}, bus_track_thresh, active[PROF_TRACK_THRESH][14:0]);
    expect_equal({when, " gain scale"}, bus_gain_scale, active[PROF_GAIN][7:0]);
    expect_equal({when, " fixed gain"}, bus_gain_fixed, active[PROF_GAIN][8]);
    expect_equal({when, " default gain"}, bus_gain_default, active[PROF_GAIN_DEFAULT][15:0]);
    expect_equal({when, " gain averaging"}, bus_gain_avg, active[PROF_GAIN][18:16]);
    expect_equal({when, " budget"}, bus_budget, budget);
    expect_equal({when, " slot source"}, slot_source, model_source);
    expect_equal({when, " slot select"}, slot_select, model_select);
  endtask

  // Permutation RAM stand-in: stages entries, stores words and answers reads
  // A handed store is taken in the same cycle or up to four cycles later.
  /* verilator lint_off BLKSEQ */
  logic [13:0] pi_stage[8];
  logic [13:0] pi_ram[PI_WORDS][8];
  int pi_ram_errors[PI_WORDS];
  int unsigned loads_seen = 0;
  int unsigned commits_seen = 0;
  int unsigned table_reads_seen = 0;
  logic [17:0] inject_seen;
  int pi_read_delay = -1;
  logic [13:0] pi_read_entry;
  int pi_read_errors;
  int pi_last_word = 0;
  int pi_load_delay = -1;
  bit pi_load_at_once = 1'b1;
  bit pi_load_slow = 1'b1;
  logic pi_load_late = 1'b0;

  assign pi_load_done = ((pi_load_valid || pi_commit) && pi_load_at_once) || pi_load_late;

  function automatic int injected_errors(input logic [17:0] inject);
    int flipped = 0;
    if (inject[16] && inject[6:0] < CODE_BITS) flipped++;
    if (inject[17] && inject[14:8] < CODE_BITS) flipped++;
    if (inject[16] && inject[17] && inject[6:0] == inject[14:8]) flipped = 0;
    return flipped;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_rd_done <= 1'b0;
      pi_read_delay <= -1;
      pi_load_delay <= -1;
      pi_load_late <= 1'b0;
      pi_load_at_once <= 1'b1;
      pi_last_word = 0;
    end else begin
      int word;
      pi_rd_done <= 1'b0;

      // Take the entry of a read before a store in the same cycle
      if (pi_rd_valid) begin
        word = int'(pi_rd_index) / 8;
        pi_read_entry = pi_ram[word][pi_rd_index[2:0]];
        pi_read_errors = pi_ram_errors[word];
      end

      if (pi_load_valid) begin
        loads_seen++;
        pi_stage[pi_load_index[2:0]] = pi_load_data;
        if (pi_load_index >= PI_ENTRIES)
          fail($sformatf("load index %0d past the table", pi_load_index));
      end
      if ((pi_load_valid && pi_load_index[2:0] == 3'd7) || pi_commit) begin
        word = pi_load_valid ? int'(pi_load_index) / 8 : -1;
        if (pi_commit) begin
          commits_seen++;
          word = pi_last_word;
        end
        if (word >= 0 && word < PI_WORDS) begin
          for (int slot = 0; slot < 8; slot++) pi_ram[word][slot] = pi_stage[slot];
          pi_ram_errors[word] = injected_errors(pi_inject);
        end
        inject_seen = pi_inject;
      end
      if (pi_load_valid) pi_last_word = int'(pi_load_index) / 8;

      // Finish a handed store now or after a few cycles
      pi_load_late <= 1'b0;
      if ((pi_load_valid || pi_commit) && !pi_load_at_once) begin
        if (pi_load_delay >= 0) fail("second table store before the first was taken");
        pi_load_delay = $urandom_range(0, 3);
      end
      if (pi_load_delay == 0) begin
        pi_load_late  <= 1'b1;
        pi_load_delay = -1;
      end else if (pi_load_delay > 0) begin
        pi_load_delay = pi_load_delay - 1;
      end
      if (pi_load_delay < 0 && !pi_load_late) pi_load_at_once <= !pi_load_slow || 1'($urandom_range(0, 1));

      // Answer a read after a random delay
      if (pi_rd_valid) begin
        table_reads_seen++;
        if (pi_read_delay >= 0) fail("second table read before the first was answered");
        pi_read_delay <= $urandom_range(1, 5);
      end else if (pi_read_delay > 0) begin
        pi_read_delay <= pi_read_delay - 1;
      end else if (pi_read_delay == 0) begin
        pi_rd_done <= 1'b1;
        pi_rd_data <= pi_read_entry;
        pi_rd_flags <= {pi_read_errors >= 2, pi_read_errors == 1};
        pi_read_delay <= -1;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Register port monitor: applies taken writes, events and reads to the model
  logic mon_aw_got = 1'b0;
  logic mon_w_got = 1'b0;
  logic [11:0] mon_aw_addr;
  logic [31:0] mon_w_data;
  logic [3:0] mon_w_strb;
  logic [1:0] write_expect_q[$];
  read_expect_t read_expect_q[$];
  logic quiesced_before;
  logic model_settled_prev = 1'b1;
  logic [ENGINES+1:0] idle_last;
  int unsigned fires = 0;
  longint unsigned fire_cycle = 0;
  logic flush_due = 1'b0;
  int unsigned flush_pulses = 0;
  longint unsigned ar_cycle = 0;

  always @(cb) begin
    logic [IRQ_BITS-1:0] events;
    logic clear;
    logic [IRQ_BITS-1:0] w1c;
    logic settled;
    cycle++;
    if ({drive_flushing, block_idle(), drive_eng_idle} === idle_last) idle_age = idle_age + 1;
    else idle_age = 0;
    idle_last = {drive_flushing, block_idle(), drive_eng_idle};
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog, no progress after %0d cycles", WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      mon_aw_got <= 1'b0;
      mon_w_got  <= 1'b0;
      flush_due = 1'b0;
    end else begin
      logic aw_now;
      logic w_now;
      logic ar_now;

      // The flush request follows its write by one cycle, and the idle limit
      // reaches the bus with the register
      expect_equal("flush request", cb.flush_pulse, flush_due);
      expect_equal("flush idle limit on the bus", cb.flush_idle_bus, model_flush_idle);
      if (cb.flush_pulse) flush_pulses++;
      flush_due = 1'b0;
      clear = 1'b0;
      w1c = '0;
      aw_now = s_axil_awvalid && cb.s_axil_awready;
      w_now = s_axil_wvalid && cb.s_axil_wready;
      ar_now = s_axil_arvalid && cb.s_axil_arready;
      quiesced_before = model_quiesced();

      // Take the write in the cycle both halves are present
      if ((mon_aw_got || aw_now) && (mon_w_got || w_now)) begin
        logic [11:0] address;
        logic [31:0] data;
        logic [ 3:0] strobes;
        address = mon_aw_got ? mon_aw_addr : s_axil_awaddr;
        data = mon_w_got ? mon_w_data : s_axil_wdata;
        strobes = mon_w_got ? mon_w_strb : s_axil_wstrb;
        if (strobes == 4'hF && address == IRQ_STATUS) w1c = data[IRQ_BITS-1:0];
        if (strobes == 4'hF && address == CTRL && data[2]) clear = 1'b1;
        if (strobes == 4'hF && address == CTRL && data[3]) flush_due = 1'b1;
        write_expect_q.push_back(model_write(address, data, strobes, quiesced_before));
        fires++;
        fire_cycle = cycle;
        mon_aw_got <= 1'b0;
        mon_w_got  <= 1'b0;
      end else begin
        if (aw_now) begin
          mon_aw_got  <= 1'b1;
          mon_aw_addr <= s_axil_awaddr;
        end
        if (w_now) begin
          mon_w_got  <= 1'b1;
          mon_w_data <= s_axil_wdata;
          mon_w_strb <= s_axil_wstrb;
        end
      end

      // Count events; a clear in the same cycle wins, a new interrupt event wins over its clear
      events = '0;
      events[IRQ_FRAME] = out_frame_left;
      events[IRQ_DROP] = out_drop_left;
      events[IRQ_ECC_CORR] = pi_ecc_corr;
      events[IRQ_ECC_UNCORR] = pi_ecc_uncorr;
      events[IRQ_LOCK] = sync_lock;
      events[IRQ_LOSS] = sync_loss;
      settled = model_quiesced() && idle_age >= 2;
      events[IRQ_QUIESCED] = settled && !model_settled_prev;
      model_settled_prev = settled;
      events[IRQ_CRC_FAIL] = out_crc_fail;
      events[IRQ_FLUSHED] = in_flush_done;
      model_irq_status = (model_irq_status & ~w1c) | events;
      if (clear) begin
        foreach (model_stats[i]) model_stats[i] = '0;
      end else begin
        if (out_frame_left) model_stats[ST_FRAMES]++;
        if (out_frame_left) model_stats[ST_ITERATIONS] += 32'(out_frame_iter);
        if (out_drop_left) model_stats[ST_DROPPED] += 32'(out_drop_count);
        if (out_crc_fail) model_stats[ST_CRC_FAIL]++;
        if (pi_ecc_corr) model_stats[ST_ECC_CORR]++;
        if (pi_ecc_uncorr) model_stats[ST_ECC_UNCORR]++;
        if (sync_lock) model_stats[ST_LOCKS]++;
        if (sync_loss) model_stats[ST_LOSSES]++;
        if (sync_miss) model_stats[ST_MISSES]++;
        if (sync_slip) model_stats[ST_SLIPS]++;
        if (sync_refused) model_stats[ST_REFUSED]++;
      end

      // Count the frames of each slot in the block
      if (sync_desc_valid) model_in_flight[sync_desc_slot]++;
      if (out_frame_left) model_in_flight[out_frame_slot]--;
      if (ring_drop_valid) model_in_flight[ring_drop_slot]--;

      // Reads taken with a write see the write
      if (ar_now) begin
        read_expect_q.push_back(model_read(s_axil_araddr));
        ar_cycle = cycle;
      end
    end
  end

  // Unit status drivers
  task automatic drive_status();
    cb.in_symbols <= drive_symbols;
    cb.sync_state <= drive_sync_state;
    cb.sync_polarity <= drive_polarity;
    cb.sync_next_seq <= drive_next_seq;
    cb.ring_fill <= drive_ring_fill;
    cb.out_seq <= drive_out_seq;
    cb.ring_idle <= block_idle();
    cb.out_idle <= block_idle();
    cb.sync_idle <= block_idle();
    cb.eng_idle <= drive_eng_idle;
    cb.in_flushing <= drive_flushing;
  endtask

  task automatic clear_events();
    cb.out_frame_left <= 1'b0;
    cb.out_frame_slot <= 1'b0;
    cb.out_frame_iter <= '0;
    cb.out_crc_fail <= 1'b0;
    cb.out_drop_left <= 1'b0;
    cb.out_drop_count <= '0;
    cb.pi_ecc_corr <= 1'b0;
    cb.pi_ecc_uncorr <= 1'b0;
    cb.sync_lock <= 1'b0;
    cb.sync_loss <= 1'b0;
    cb.sync_miss <= 1'b0;
    cb.sync_slip <= 1'b0;
    cb.sync_refused <= 1'b0;
    cb.sync_desc_valid <= 1'b0;
    cb.sync_desc_slot <= 1'b0;
    cb.ring_drop_valid <= 1'b0;
    cb.ring_drop_slot <= 1'b0;
    cb.in_flush_done <= 1'b0;
  endtask

  task automatic settle(input int cycles = 4);
    repeat (cycles) @(cb);
  endtask

  // AXI4-Lite master with random timing
  bit random_timing = 1'b1;

  function automatic int pick_delay(input int most);
    return random_timing ? $urandom_range(0, most) : 0;
  endfunction

  task automatic axi_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobes, output logic [1:0] resp);
    int aw_delay = pick_delay(3);
    int w_delay = pick_delay(3);
    int b_delay = pick_delay(3);
    fork
      begin
        repeat (aw_delay) @(cb);
        cb.s_axil_awvalid <= 1'b1;
        cb.s_axil_awaddr  <= address;
        cb.s_axil_awprot  <= 3'($urandom);
        do @(cb); while (!cb.s_axil_awready);
        cb.s_axil_awvalid <= 1'b0;
        cb.s_axil_awaddr  <= 12'($urandom);
      end
      begin
        repeat (w_delay) @(cb);
        cb.s_axil_wvalid <= 1'b1;
        cb.s_axil_wdata  <= data;
        cb.s_axil_wstrb  <= strobes;
        do @(cb); while (!cb.s_axil_wready);
        cb.s_axil_wvalid <= 1'b0;
        cb.s_axil_wdata  <= $urandom;
      end
    join
    repeat (b_delay) @(cb);
    cb.s_axil_bready <= 1'b1;
    do @(cb); while (!cb.s_axil_bvalid);
    resp = cb.s_axil_bresp;
    cb.s_axil_bready <= 1'b0;
    if (write_expect_q.size() == 0) begin
      fail($sformatf("write 0x%03h answered with no write taken", address));
    end else begin
      logic [1:0] want = write_expect_q.pop_front();
      expect_equal($sformatf("write 0x%03h response", address), resp, want);
    end
  endtask

  task automatic axi_read(input logic [11:0] address, output logic [31:0] data,
                          output logic [1:0] resp);
    int ar_delay = pick_delay(3);
    int r_delay = pick_delay(3);
    repeat (ar_delay) @(cb);
    cb.s_axil_arvalid <= 1'b1;
    cb.s_axil_araddr  <= address;
    cb.s_axil_arprot  <= 3'($urandom);
    do @(cb); while (!cb.s_axil_arready);
    cb.s_axil_arvalid <= 1'b0;
    cb.s_axil_araddr  <= 12'($urandom);
    repeat (r_delay) @(cb);
    cb.s_axil_rready <= 1'b1;
    do @(cb); while (!cb.s_axil_rvalid);
    data = cb.s_axil_rdata;
    resp = cb.s_axil_rresp;
    cb.s_axil_rready <= 1'b0;
    if (read_expect_q.size() == 0) begin
      fail($sformatf("read 0x%03h answered with no read taken", address));
    end else begin
      read_expect_t want = read_expect_q.pop_front();
      expect_equal($sformatf("read 0x%03h response", address), resp, want.resp);
      expect_equal($sformatf("read 0x%03h data", address), data & want.mask, want.data & want.mask);
    end
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(address, data, 4'hF, resp);
  endtask

  task automatic read_reg(input logic [11:0] address);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(address, data, resp);
  endtask

  task automatic read_value(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(address, data, resp);
  endtask

  // Reset with every port quiet
  task automatic quiet_ports();
    cb.s_axil_awvalid <= 1'b0;
    cb.s_axil_wvalid  <= 1'b0;
    cb.s_axil_bready  <= 1'b0;
    cb.s_axil_arvalid <= 1'b0;
    cb.s_axil_rready  <= 1'b0;
    cb.s_axil_awaddr  <= '0;
    cb.s_axil_wdata   <= '0;
    cb.s_axil_wstrb   <= '0;
    cb.s_axil_araddr  <= '0;
    cb.s_axil_awprot  <= '0;
    cb.s_axil_arprot  <= '0;
    clear_events();
    drive_status();
  endtask

  task automatic reset_block(input int cycles = 5);
    #3 rst_n = 1'b0;
    model_reset();
    drive_in_flight = '{0, 0};
    drive_status();
    write_expect_q.delete();
    read_expect_q.delete();
    repeat (cycles) @(cb);
    check_reset_quiet();
    @(negedge clk);
    rst_n = 1'b1;
    @(cb);
  endtask

  task automatic check_reset_quiet();
    expect_equal("awready in reset", s_axil_awready, 1'b0);
    expect_equal("wready in reset", s_axil_wready, 1'b0);
    expect_equal("arready in reset", s_axil_arready, 1'b0);
    expect_equal("bvalid in reset", s_axil_bvalid, 1'b0);
    expect_equal("rvalid in reset", s_axil_rvalid, 1'b0);
    expect_equal("irq in reset", irq, 1'b0);
    expect_equal("apply in reset", apply_pulse, 1'b0);
    expect_equal("accept in reset", accept_slots, 2'b00);
    expect_equal("slots valid in reset", slot_valid, 2'b00);
  endtask

  // Profile helpers
  task automatic write_profile(input logic [31:0] values[logic [11:0]]);
    foreach (values[address]) write_reg(12'(address), values[address]);
  endtask

  function automatic logic [31:0] slot_word(input int base, input bit enable);
    return (enable ? ENABLE : 32'h0) | 32'(base);
  endfunction

  // Pick N and BASE that fit the RAM and leave the other slot's active region alone
  function automatic void pick_region(input int slot, output int n, output int base);
    int other = 1 - slot;
    int first = active_base(other);
    int after = first + words_of(active_n(other));
    int below = first;
    int above = PI_WORDS - after;
    int room;
    if (!model_valid[other]) begin
      n = $urandom_range(256, 8920);
      base = $urandom_range(0, PI_WORDS - words_of(n));
      return;
    end
    room = below > above ? below : above;
    if (room < 32 || $urandom_range(0, 3) == 0) begin
      n = active_n(other);
      base = first;
      return;
    end
    n = $urandom_range(256, room * 8 > 8920 ? 8920 : room * 8);
    if (below >= above) base = $urandom_range(0, below - words_of(n));
    else base = after + $urandom_range(0, above - words_of(n));
  endfunction

  function automatic void valid_profile(ref logic [31:0] values[logic [11:0]], input int slot = 0);
    int n;
    int base;
    values.delete();
    pick_region(slot, n, base);
    values[slot_reg(PROF_N, slot)] = 32'(n);
    values[slot_reg(PROF_SLOT, slot)] = slot_word(base, 1'b1);
    values[slot_reg(PROF_POLY_A, slot)] = random_poly();
    values[slot_reg(PROF_POLY_B, slot)] = random_poly();
    values[slot_reg(PROF_PUNCT, slot)] = {
      1'b0, 7'($urandom), 1'b0, 7'($urandom), 1'b0, 7'($urandom), 1'b0, 7'b0000011
    };
    values[slot_reg(PROF_PUNCT_CFG, slot)] = {16'd0, 8'($urandom), 6'd0, 2'($urandom)};
    values[slot_reg(PROF_DERAND_TAPS, slot)] = {8'd0, 24'($urandom)};
    values[slot_reg(PROF_DERAND_SEED, slot)] = {8'd0, 24'($urandom)};
    values[slot_reg(PROF_DERAND_CFG, slot)] = {19'd0, 5'($urandom_range(1, 24)), 7'd0, 1'($urandom)};
    values[slot_reg(PROF_DEC, slot)] = {
      2'd0,
      6'($urandom_range(1, 32)),
      6'd0,
      2'($urandom),
      8'($urandom_range(0, 128)),
      2'd0,
      6'($urandom_range(1, 63))
    };
    values[slot_reg(PROF_THETA, slot)] = {20'd0, 12'($urandom)};
    values[slot_reg(PROF_CRC_CFG, slot)] = {30'd0, 2'($urandom)};
    values[slot_reg(PROF_CRC_POLY, slot)] = values[slot_reg(PROF_CRC_CFG, slot)][1] ? $urandom :
        {16'd0, 16'($urandom)};
    values[slot_reg(PROF_CRC_INIT, slot)] = values[slot_reg(PROF_CRC_CFG, slot)][1] ? $urandom :
        {16'd0, 16'($urandom)};

    // Shared registers
    values[PROF_MARKER_LEN] = 32'($urandom_range(16, 192));
    for (int i = 0; i < 6; i++) values[PROF_MARKER0+4*i] = $urandom;
    values[PROF_CORR0] = {
      4'd0, 4'($urandom), 4'd0, 4'($urandom), 4'd0, 4'($urandom), 4'd0, 4'($urandom)
    };
    values[PROF_CORR1] = {
      4'd0, 4'($urandom), 4'd0, 4'($urandom), 4'd0, 4'($urandom), 4'd0, 4'($urandom)
    };
    values[PROF_SYNC] = {20'd0, 4'($urandom_range(1, 15)), 5'd0, 3'($urandom_range(1, 4))};
    values[PROF_ACQ_THRESH] = {14'd0, 18'($urandom)};
    values[PROF_TRACK_THRESH] = {17'd0, 15'($urandom)};
    values[PROF_GAIN] = {12'd0, 4'($urandom_range(0, 7)), 7'd0, 9'($urandom)};
    values[PROF_GAIN_DEFAULT] = {16'd0, 16'($urandom)};
    for (int i = 0; i < 4; i++)
    values[PROF_BUDGET0+4*i] = {10'd0, 6'($urandom), 2'd0, 14'($urandom)};
  endfunction

  function automatic logic [31:0] random_poly();
    return {3'd0, 5'($urandom), 3'd0, 5'($urandom), 3'd0, 5'($urandom), 3'd0, 4'($urandom), 1'b1};
  endfunction

  // Load a short table of a slot at its shadow base and commit it
  task automatic load_table(input int entries, input int slot = 0, input int first = 0);
    write_reg(PI_ADDR, (slot != 0 ? ENABLE : 32'h0) | 32'(first));
    for (int i = 0; i < entries; i++) write_reg(PI_DATA, 32'($urandom_range(0, 16383)));
    write_reg(PI_COMMIT, $urandom);
  endtask

  // Apply and check the response, the pulse and the bus
  int unsigned apply_pulses = 0;
  int last_apply_slot = -1;
  bit last_apply_shared = 1'b0;
  always @(cb) begin
    if (cb.apply_pulse) begin
      apply_pulses++;
      last_apply_slot = int'(cb.apply_slot);
      last_apply_shared = cb.apply_shared;
    end
  end

  task automatic apply_profile(input logic [31:0] ctrl_value, input string name, input int slot = 0);
    logic [1:0] resp;
    int pulses_before = apply_pulses;
    bit enabling = shadow[slot_reg(PROF_SLOT, slot)][16];
    expected_apply_slot = -1;
    axi_write(CTRL, ctrl_value | CTRL_APPLY | (slot != 0 ? CTRL_APPLY_SLOT : 32'h0), 4'hF, resp);
    settle(2);
    expect_equal({name, " apply pulses"}, apply_pulses - pulses_before,
                 (model_apply_err == 0 && enabling) ? 1 : 0);
    if (expected_apply_slot >= 0) begin
      expect_equal({name, " apply slot"}, last_apply_slot, expected_apply_slot);
      expect_equal({name, " apply shared"}, last_apply_shared, expected_apply_shared);
    end
    read_reg(STATUS);
    read_reg(SLOT_STATUS);
    check_profile_bus(name);
  endtask

  // Write a valid profile of a slot with its table and apply it
  task automatic set_slot(input int slot, input int n, input int base, input logic [31:0] ctrl_value,
                          input string name, input bit load = 1'b1);
    logic [31:0] profile[logic [11:0]];
    valid_profile(profile, slot);
    profile[slot_reg(PROF_N, slot)] = 32'(n);
    profile[slot_reg(PROF_SLOT, slot)] = slot_word(base, 1'b1);
    if (ctrl_value[0] == 1'b0) begin
      foreach (shared_regs[i]) profile.delete(shared_regs[i]);
    end
    if (load) load_table(9, slot);
    write_profile(profile);
    apply_profile(ctrl_value, name, slot);
  endtask

  // Apply a slot with ENABLE 0, keeping its base
  task automatic disable_slot(input int slot, input logic [31:0] ctrl_value, input string name);
    write_reg(slot_reg(PROF_SLOT, slot), slot_word(shadow_base(slot), 1'b0));
    apply_profile(ctrl_value, name, slot);
  endtask

  // Frames of each slot entering and leaving, as the units report them
  task automatic frame_arrive(input int slot);
    expect_equal($sformatf("slot %0d accepting before a frame", slot), cb.accept_slots[slot],
                 slot_accepting(slot));
    if (!cb.accept_slots[slot]) return;
    cb.sync_desc_valid <= 1'b1;
    cb.sync_desc_slot <= 1'(slot);
    drive_in_flight[slot]++;
    @(cb);
    cb.sync_desc_valid <= 1'b0;
    drive_status();
  endtask

  task automatic frame_leave(input int slot, input bit dropped = 1'b0);
    if (drive_in_flight[slot] == 0) return;
    if (dropped) begin
      cb.ring_drop_valid <= 1'b1;
      cb.ring_drop_slot  <= 1'(slot);
    end else begin
      cb.out_frame_left <= 1'b1;
      cb.out_frame_slot <= 1'(slot);
      cb.out_frame_iter <= 6'($urandom_range(1, 32));
    end
    drive_in_flight[slot]--;
    @(cb);
    cb.ring_drop_valid <= 1'b0;
    cb.out_frame_left  <= 1'b0;
    drive_status();
  endtask

  task automatic drain_frames();
    for (int s = 0; s < SLOTS; s++) begin
      while (drive_in_flight[s] > 0) frame_leave(s, $urandom_range(0, 3) == 0);
    end
    settle();
  endtask

  // Tests

  task automatic test_reset_values();
    logic [31:0] data;
    $display("- reset values of every register");
    for (int address = 0; address < 12'h300; address += 4) begin
      if (is_mapped(12'(address))) read_reg(12'(address));
    end
    check_profile_bus("after reset");
    expect_equal("irq after reset", irq, 1'b0);
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    $display("- read and write of every register, including read-only ones");
    for (int round = 0; round < 4; round++) begin
      for (int address = 0; address < 12'h300; address += 4) begin
        if (!is_mapped(12'(address)) || address == CTRL || address == IRQ_STATUS) continue;
        if (address >= PI_ADDR && address <= PI_COMMIT) continue;
        value = (round == 0) ? 32'hFFFF_FFFF : (round == 1) ? 32'h0 : $urandom;
        write_reg(12'(address), value);
        read_reg(12'(address));
      end
    end
    write_reg(CTRL, 32'h0);
    read_reg(CTRL);
    write_reg(CTRL, CTRL_QUIESCE | 32'hFFFF_FFE8);
    read_reg(CTRL);
    write_reg(SLOT_CTRL, 32'h0000_0003);
    read_reg(SLOT_CTRL);
    settle();
    check_profile_bus("slot source and select");
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    read_reg(STATUS);
    check_profile_bus("after shadow writes");
  endtask

  task automatic test_errors();
    logic [1:0] resp;
    logic [31:0] data;
    int holes[$] = '{
        12'h034,
        12'h03C,
        12'h0C0,
        12'h0FC,
        12'h110,
        12'h13C,
        12'h16C,
        12'h200,
        12'h208,
        12'h22C,
        12'h230,
        12'h23C,
        12'h254,
        12'h258,
        12'h26C,
        12'h290,
        12'h2A4,
        12'h2B8,
        12'h2C0,
        12'h300,
        12'h800,
        12'hFFC
    };
    $display("- refused strobes and unmapped addresses");
    for (int i = 0; i < 40; i++) begin
      logic [ 3:0] strobes = 4'($urandom_range(0, 14));
      logic [11:0] address = PROF_N + 12'(4 * $urandom_range(0, 30));
      axi_write(address, $urandom, strobes, resp);
      read_reg(address);
    end
    foreach (holes[i]) begin
      axi_write(12'(holes[i]), $urandom, 4'hF, resp);
      axi_read(12'(holes[i]), data, resp);
    end
    for (int i = 0; i < 20; i++) begin
      logic [11:0] address = {10'($urandom), 2'($urandom_range(1, 3))};
      axi_write(address, $urandom, 4'hF, resp);
      axi_read(address, data, resp);
    end
    for (int i = 0; i < 20; i++) begin
      logic [11:0] address = 12'($urandom_range(12'h170, 12'hFFF)) & 12'hFFC;
      axi_write(address, $urandom, 4'hF, resp);
      axi_read(address, data, resp);
    end
  endtask

  task automatic test_table();
    logic [31:0] data;
    int base;
    $display("- table loading, auto-increment and read-back");
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(PROF_SLOT, ENABLE);
    write_reg(slot_reg(PROF_SLOT, 1), 32'h0);
    settle();

    // Fill a few words, one of them partly
    base = 8 * $urandom_range(0, PI_WORDS - 4);
    write_reg(PI_ADDR, 32'(base));
    for (int i = 0; i < 21; i++) begin
      write_reg(PI_DATA, $urandom);
      if (i % 5 == 0) read_reg(PI_ADDR);
    end
    read_reg(STATUS);
    write_reg(PI_COMMIT, 32'h0);
    read_reg(STATUS);
    for (int i = 0; i < 21; i++) begin
      write_reg(PI_ADDR, 32'(base + i));
      read_reg(PI_DATA);
    end

    // Inject one and two bit errors into separate words
    write_reg(PI_ADDR, 32'(base));
    write_reg(PI_INJECT, 32'h0001_0000 | 32'($urandom_range(0, 119)));
    read_reg(PI_INJECT);
    for (int i = 0; i < 8; i++) write_reg(PI_DATA, $urandom);
    read_reg(PI_INJECT);
    expect_equal("injection on the single-error word", inject_seen[16], 1'b1);
    write_reg(PI_INJECT, 32'h0003_0000 | (32'($urandom_range(60, 119)) << 8) | 32'($urandom_range(
              0, 59)));
    for (int i = 0; i < 8; i++) write_reg(PI_DATA, $urandom);
    write_reg(PI_INJECT, 32'h0001_0000 | 32'd5);
    write_reg(PI_DATA, $urandom);
    write_reg(PI_COMMIT, 32'h0);
    read_reg(PI_INJECT);
    for (int i = 0; i < 17; i++) begin
      write_reg(PI_ADDR, 32'(base + i));
      read_reg(PI_DATA);
    end

    // Range end and wrap of the index
    write_reg(PI_ADDR, 32'(PI_ENTRIES - 2));
    write_reg(PI_DATA, $urandom);
    write_reg(PI_DATA, $urandom);
    read_reg(PI_ADDR);
    write_reg(PI_DATA, $urandom);
    read_reg(PI_ADDR);
    read_reg(PI_DATA);
    write_reg(PI_ADDR, 32'h3FFF);
    read_reg(PI_ADDR);
    write_reg(PI_ADDR, 32'hFFFF_C000 | 32'(base));
    read_reg(PI_ADDR);
    write_reg(PI_COMMIT, 32'h0);

    // Entries of slot 1 placed by its own base
    write_reg(slot_reg(PROF_SLOT, 1), 32'd1000);
    write_reg(PI_ADDR, ENABLE | 32'd900);
    for (int i = 0; i < 10; i++) write_reg(PI_DATA, $urandom);
    write_reg(PI_COMMIT, 32'h0);
    write_reg(PI_ADDR, ENABLE | 32'd910);
    read_reg(PI_DATA);
    write_reg(PI_DATA, $urandom);
    read_reg(PI_ADDR);
    read_reg(SLOT_STATUS);
    for (int i = 0; i < 10; i++) begin
      write_reg(PI_ADDR, 32'(8900 + i));
      read_reg(PI_DATA);
    end
    write_reg(slot_reg(PROF_SLOT, 1), 32'h0);
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
  endtask

  // Table reads taken around the write that stores a word
  task automatic test_table_read_store();
    logic [31:0] data;
    logic [1:0] resp;
    int base;
    $display("- table reads taken around the store of a word");
    write_reg(CTRL, CTRL_QUIESCE);
    settle();

    // Fill two whole words, so the entry after the first one is known
    base = 8 * $urandom_range(0, PI_WORDS - 2);
    write_reg(PI_ADDR, 32'(base));
    for (int i = 0; i < 16; i++) write_reg(PI_DATA, $urandom);
    write_reg(PI_COMMIT, 32'h0);

    // Rewrite the first word, with the read taken 0 to 3 cycles after its last entry
    random_timing = 1'b0;
    for (int delay = 0; delay < 4; delay++) begin
      write_reg(PI_ADDR, 32'(base));
      for (int i = 0; i < 7; i++) write_reg(PI_DATA, $urandom);
      fork
        axi_write(PI_DATA, $urandom, 4'hF, resp);
        begin
          repeat (delay) @(cb);
          axi_read(PI_DATA, data, resp);
        end
      join
      expect_equal($sformatf("read taken %0d cycles after the store", delay), ar_cycle - fire_cycle,
                   delay);

      // Read the stored word back
      for (int i = 0; i < 8; i++) begin
        write_reg(PI_ADDR, 32'(base + i));
        read_reg(PI_DATA);
      end
    end

    // Take a read the cycle before the store, which must return the old entry
    write_reg(PI_ADDR, 32'(base));
    for (int i = 0; i < 7; i++) write_reg(PI_DATA, $urandom);
    fork
      begin
        @(cb);
        axi_write(PI_DATA, 32'(model_table[base+7] ^ 14'h1), 4'hF, resp);
      end
      axi_read(PI_DATA, data, resp);
    join
    expect_equal("read taken the cycle before the store", fire_cycle - ar_cycle, 1);

    // Take a read between a store and a PI_ADDR write, which must use the old address
    // The table port takes the store at once, so the store is answered two
    // cycles after it is taken and the address write follows the read.
    pi_load_slow = 1'b0;
    settle();
    begin
      longint unsigned store_cycle;
      write_reg(PI_ADDR, 32'(base));
      for (int i = 0; i < 7; i++) write_reg(PI_DATA, $urandom);
      fork
        begin
          axi_write(PI_DATA, $urandom, 4'hF, resp);
          store_cycle = fire_cycle;
          axi_write(PI_ADDR, 32'(base), 4'hF, resp);
        end
        begin
          repeat (2) @(cb);
          axi_read(PI_DATA, data, resp);
        end
      join
      expect_equal("read taken two cycles after the store", ar_cycle - store_cycle, 2);
      expect_equal("address written the cycle after the read", fire_cycle - ar_cycle, 1);
    end
    pi_load_slow = 1'b1;

    random_timing = 1'b1;
  endtask

  // Write the region of a profile first, then load its table, then the rest
  task automatic load_and_write(input logic [31:0] profile[logic [11:0]], input int slot,
                                input bit load = 1'b1);
    logic [31:0] rest[logic [11:0]] = profile;
    foreach (profile[address]) begin
      if (address == slot_reg(PROF_N, slot) || address == slot_reg(PROF_SLOT, slot)) begin
        write_reg(12'(address), profile[address]);
        rest.delete(address);
      end
    end
    if (load) load_table(9, slot);
    write_profile(rest);
  endtask

  task automatic test_apply_errors();
    logic [31:0] profile[logic [11:0]];
    $display("- apply refused for every check in turn, in both slots");
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(SLOT_CTRL, 32'h0);
    settle();

    for (int slot = 0; slot < SLOTS; slot++) begin
      // Without a committed table
      valid_profile(profile, slot);
      if (shadow_same() || (profile[slot_reg(PROF_N, slot)] == active_n(1 - slot) &&
                            profile[slot_reg(PROF_SLOT, slot)][10:0] == active_base(1 - slot))) begin
        profile[slot_reg(PROF_N, slot)] = 32'd300;
      end
      load_and_write(profile, slot, 1'b0);
      write_reg(PI_ADDR, slot != 0 ? ENABLE : 32'h0);
      apply_profile(CTRL_QUIESCE, $sformatf("slot %0d no table", slot), slot);
      expect_equal("error without table", model_apply_err, 4'd2);

      // Not quiesced, by QUIESCE clear and by a busy block
      load_table(16, slot);
      write_reg(CTRL, 32'h0);
      settle();
      apply_profile(32'h0, "quiesce clear", slot);
      expect_equal("error with quiesce clear", model_apply_err, 4'd1);
      write_reg(CTRL, CTRL_QUIESCE);
      drive_eng_idle[ENGINES-1] = 1'b0;
      drive_status();
      settle();
      apply_profile(CTRL_QUIESCE, "engine busy", slot);
      expect_equal("error with an engine busy", model_apply_err, 4'd1);
      drive_eng_idle = '1;
      drive_status();
      settle();

      for (int code = 3; code <= 13; code++) begin
        for (int variant = 0; variant < 4; variant++) begin
          string name = $sformatf("slot %0d check %0d variant %0d", slot, code, variant);
          valid_profile(profile, slot);
          break_profile(profile, code, variant, slot);
          load_and_write(profile, slot);
          apply_profile(CTRL_QUIESCE, name, slot);
          expect_equal({name, " error code"}, model_apply_err, code);
        end
      end

      // Two faults report the earlier check
      valid_profile(profile, slot);
      break_profile(profile, 8, 0, slot);
      break_profile(profile, 11, 0, slot);
      break_profile(profile, 6, 0, slot);
      load_and_write(profile, slot);
      apply_profile(CTRL_QUIESCE, "three faults", slot);
      expect_equal("first of three faults", model_apply_err, 4'd6);
    end
  endtask

  // Break one check of a valid profile
  function automatic void break_profile(ref logic [31:0] profile[logic [11:0]], input int code,
                                        input int variant, input int slot = 0);
    logic [11:0] n_reg = slot_reg(PROF_N, slot);
    logic [11:0] poly_a = slot_reg(PROF_POLY_A, slot);
    logic [11:0] poly_b = slot_reg(PROF_POLY_B, slot);
    logic [11:0] punct = slot_reg(PROF_PUNCT, slot);
    logic [11:0] punct_cfg = slot_reg(PROF_PUNCT_CFG, slot);
    logic [11:0] dec = slot_reg(PROF_DEC, slot);
    logic [11:0] derand_cfg = slot_reg(PROF_DERAND_CFG, slot);
    logic [11:0] crc_cfg = slot_reg(PROF_CRC_CFG, slot);
    case (code)
      3: begin
        profile[n_reg] = variant[0] ? 32'($urandom_range(8921, 16383)) : 32'($urandom_range(0, 255));
      end
      4: begin
        if (variant != 1) profile[poly_a] &= ~32'h1;
        if (variant != 0) profile[poly_b] &= ~32'h1;
      end
      5: begin
        if (variant[0]) begin
          profile[punct] = 32'h7F7F_7F7F;
        end else begin
          profile[punct_cfg][1:0] = 2'(variant >> 1);
          profile[punct] &= ~((32'h1 << (8 * (int'(profile[punct_cfg][1:0]) + 1))) - 1);
          if (profile[punct_cfg][1:0] == 2'd3) profile[punct] = 32'h0;
        end
      end
      6: begin
        profile[PROF_MARKER_LEN] = variant[0] ? 32'($urandom_range(193, 255)) :
            32'($urandom_range(0, 15));
      end
      7: begin
        case (variant)
          0: profile[dec][5:0] = 6'd0;
          1: profile[dec][15:8] = 8'($urandom_range(129, 255));
          2: profile[dec][29:24] = 6'd0;
          default: profile[dec][29:24] = 6'($urandom_range(33, 63));
        endcase
      end
      8: begin
        int entry = $urandom_range(0, 7);
        logic [7:0] value = 8'($urandom_range(16, 255));
        if (variant == 0) value = 8'd16;
        if (entry < 4) profile[PROF_CORR0][8*entry+:8] = value;
        else profile[PROF_CORR1][8*(entry-4)+:8] = value;
      end
      9: begin
        case (variant)
          0: profile[PROF_SYNC][2:0] = 3'd0;
          1: profile[PROF_SYNC][2:0] = 3'($urandom_range(5, 7));
          default: profile[PROF_SYNC][11:8] = 4'd0;
        endcase
      end
      10: begin
        profile[derand_cfg][0] = 1'b1;
        profile[derand_cfg][12:8] = variant[0] ? 5'($urandom_range(25, 31)) : 5'd0;
      end
      11: begin
        profile[crc_cfg][1] = 1'b0;
        profile[crc_cfg][0] = variant[1];
        if (variant[0]) profile[slot_reg(PROF_CRC_POLY, slot)] = 32'h0001_0000 | $urandom;
        else profile[slot_reg(PROF_CRC_INIT, slot)] = 32'h8000_0000 | $urandom;
      end
      12: profile[PROF_GAIN][19:16] = variant == 0 ? 4'd8 : 4'($urandom_range(9, 15));
      default: begin
        // Past the RAM, or across the other slot's region when that slot is valid
        int n = int'(profile[n_reg]);
        int other = 1 - slot;
        if (variant[0] && model_valid[other]) begin
          n = active_n(other) > 8900 ? active_n(other) - 8 : active_n(other) + 8;
          profile[n_reg] = 32'(n);
          profile[slot_reg(PROF_SLOT, slot)][10:0] = 11'(active_base(other));
        end else begin
          profile[slot_reg(PROF_SLOT, slot)][10:0] =
              11'(PI_WORDS - words_of(n) + $urandom_range(1, variant == 2 ? 1 : 900));
        end
      end
    endcase
  endfunction

  task automatic test_apply_accepted();
    logic [31:0] profile[logic [11:0]];
    $display("- apply accepted, profile bus and branch labels, in both slots");
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
    disable_slot(1, CTRL_QUIESCE, "slot 1 disabled");
    for (int round = 0; round < LABEL_PROFILES; round++) begin
      int slot = (round < 2) ? 0 : round % 2;
      valid_profile(profile, slot);
      if (round == 0) begin
        profile[PROF_N] = 32'd8920;
        profile[PROF_SLOT] = ENABLE;
        profile[PROF_PUNCT_CFG][1:0] = 2'd3;
        profile[PROF_PUNCT] = 32'h077F_7F7F;
        profile[PROF_PUNCT_CFG][15:8] = 8'hFF;
        profile[PROF_MARKER_LEN] = 32'd192;
      end
      if (round == 1) begin
        profile[PROF_N] = 32'd256;
        profile[PROF_PUNCT_CFG] = 32'h0000_0002;
        profile[PROF_PUNCT] = 32'h0000_0001;
        profile[PROF_MARKER_LEN] = 32'd16;
      end
      load_and_write(profile, slot);
      apply_profile(CTRL_QUIESCE, $sformatf("profile %0d", round), slot);
      expect_equal($sformatf("profile %0d taken", round), model_apply_err, 4'd0);
      if (round % 8 == 3) begin
        // Shadow writes after an apply leave the bus alone
        write_reg(slot_reg(PROF_N, slot), $urandom);
        write_reg(slot_reg(PROF_POLY_A, slot), $urandom);
        write_reg(PROF_MARKER_LEN, $urandom);
        write_reg(CTRL, 32'h0);
        settle();
        check_profile_bus("shadows changed, not applied");
        write_reg(CTRL, CTRL_QUIESCE);
        settle();
      end
    end

    // Apply and leave quiesce in one write: the profile is taken, then frames are accepted
    valid_profile(profile, 0);
    load_and_write(profile, 0);
    apply_profile(32'h0, "apply with quiesce clear");
    read_reg(CTRL);
    expect_equal("accept after apply with quiesce clear", accept_slots[0], 1'b1);

    // A table change stops acceptance until the next apply
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
    write_reg(PI_ADDR, 32'h0);
    write_reg(CTRL, 32'h0);
    settle();
    check_profile_bus("table changed");
    read_reg(STATUS);
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
    load_table(8);
    write_reg(CTRL, 32'h0);
    settle();
    check_profile_bus("table reloaded, not applied");
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
    apply_profile(32'h0, "reapplied");
    expect_equal("reapplied taken", model_apply_err, 4'd0);
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
  endtask

  // Shared region, disjoint regions, exact fill, disable and full size
  task automatic test_regions();
    $display("- table regions of the two slots");
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    disable_slot(1, CTRL_QUIESCE, "slot 1 off");
    disable_slot(0, CTRL_QUIESCE, "slot 0 off");
    expect_equal("both slots off", model_valid, 2'b00);

    set_slot(0, 4460, 0, CTRL_QUIESCE, "slot 0 at N 4460");
    expect_equal("slot 0 at N 4460", model_apply_err, 4'd0);
    set_slot(1, 4460, 0, CTRL_QUIESCE, "slot 1 sharing the region");
    expect_equal("shared region accepted", model_apply_err, 4'd0);
    set_slot(1, 4460, 558, CTRL_QUIESCE, "558 + 558 words");
    expect_equal("558 + 558 words refused", model_apply_err, 4'd13);
    set_slot(1, 4460, 300, CTRL_QUIESCE, "overlapping regions");
    expect_equal("overlap refused", model_apply_err, 4'd13);

    // Refuse the same overlap for an apply of slot 1 alone
    write_reg(SLOT_CTRL, 32'h200);
    write_reg(CTRL, 32'h0);
    settle();
    set_slot(1, 4460, 300, 32'h0, "overlap, slot 1 alone", 1'b0);
    expect_equal("overlap refused for slot 1 alone", model_apply_err, 4'd13);
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    set_slot(1, 4461, 0, CTRL_QUIESCE, "same base, other N");
    expect_equal("same base with another N refused", model_apply_err, 4'd13);

    // Exact fill, then one word too many
    disable_slot(1, CTRL_QUIESCE, "slot 1 off again");
    set_slot(0, 1784, 0, CTRL_QUIESCE, "slot 0 at N 1784");
    expect_equal("slot 0 at N 1784", model_apply_err, 4'd0);
    set_slot(1, 7144, 223, CTRL_QUIESCE, "one word past the RAM");
    expect_equal("one word past the RAM refused", model_apply_err, 4'd13);
    set_slot(1, 7136, 223, CTRL_QUIESCE, "223 + 892 words");
    expect_equal("exact fill accepted", model_apply_err, 4'd0);
    expect_equal("both slots valid", model_valid, 2'b11);

    // Disable one slot and give the other the whole RAM
    set_slot(0, 8920, 0, CTRL_QUIESCE, "N 8920 over a valid slot");
    expect_equal("full size refused while slot 1 is valid", model_apply_err, 4'd13);
    disable_slot(1, CTRL_QUIESCE, "slot 1 disabled");
    expect_equal("disable accepted", model_apply_err, 4'd0);
    set_slot(0, 8920, 0, CTRL_QUIESCE, "N 8920 after the disable");
    expect_equal("full size accepted", model_apply_err, 4'd0);

    // A disable is refused while its slot runs
    write_reg(CTRL, 32'h0);
    settle();
    disable_slot(0, 32'h0, "disable of a running slot");
    expect_equal("disable of a running slot refused", model_apply_err, 4'd1);
    write_reg(PROF_SLOT, ENABLE);
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
  endtask

  // Per-slot quiesce with frames in flight, and table access around live regions
  task automatic test_slot_quiesce();
    logic [31:0] marker_len;
    $display("- per-slot quiesce, in-flight frames and table access beside a live region");
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    set_slot(0, 1784, 0, CTRL_QUIESCE, "slot 0 for quiesce");
    set_slot(1, 7136, 223, CTRL_QUIESCE, "slot 1 for quiesce");
    expect_equal("both slots applied", model_valid, 2'b11);
    write_reg(CTRL, 32'h0);
    settle();
    check_profile_bus("both slots running");
    for (int i = 0; i < 3; i++) begin
      frame_arrive(0);
      frame_arrive(1);
    end
    settle();
    read_reg(SLOT_STATUS);
    read_reg(STATUS);

    // Quiesce slot 1 while its frames are in the block
    write_reg(SLOT_CTRL, 32'h0000_0200);
    settle();
    read_reg(SLOT_STATUS);
    check_profile_bus("slot 1 quiescing");
    frame_arrive(0);
    apply_profile(32'h0, "slot 1 with frames in flight", 1);
    expect_equal("apply of a slot with frames in flight", model_apply_err, 4'd1);
    frame_leave(1);
    settle();
    read_reg(SLOT_STATUS);
    frame_leave(1, 1'b1);
    settle();
    read_reg(SLOT_STATUS);
    frame_leave(1);
    settle();
    read_reg(SLOT_STATUS);
    read_reg(STATUS);
    expect_equal("slot 1 quiesced with slot 0 running", {slot_quiesced(1), slot_quiesced(0)}, 2'b10);

    // Table access into the live region is refused, outside it taken
    write_reg(PI_ADDR, 32'd100);
    read_reg(PI_ADDR);
    write_reg(PI_ADDR, ENABLE);
    for (int i = 0; i < 10; i++) write_reg(PI_DATA, $urandom);
    read_reg(PI_DATA);
    read_reg(SLOT_STATUS);
    write_reg(slot_reg(PROF_SLOT, 1), ENABLE);
    write_reg(PI_DATA, $urandom);
    read_reg(PI_DATA);
    read_reg(PI_ADDR);
    write_reg(slot_reg(PROF_SLOT, 1), ENABLE | 32'd223);
    write_reg(PI_COMMIT, 32'h0);
    read_reg(SLOT_STATUS);

    // A commit whose staged word lies in a live region is refused
    while (drive_in_flight[0] > 0) frame_leave(0);
    write_reg(SLOT_CTRL, 32'h0000_0300);
    settle();
    write_reg(PI_ADDR, 32'd16);
    write_reg(PI_DATA, $urandom);
    read_reg(SLOT_STATUS);
    write_reg(SLOT_CTRL, 32'h0000_0200);
    settle();
    write_reg(PI_COMMIT, 32'h0);
    check_profile_bus("slot 0 live and not ready");
    write_reg(SLOT_CTRL, 32'h0000_0300);
    settle();
    apply_profile(32'h0, "slot 0 without its table", 0);
    expect_equal("slot 0 without its table", model_apply_err, 4'd2);
    write_reg(PI_COMMIT, 32'h0);
    apply_profile(32'h0, "slot 0 alone", 0);
    expect_equal("slot 0 alone", model_apply_err, 4'd0);
    write_reg(SLOT_CTRL, 32'h0000_0200);
    settle();
    frame_arrive(0);
    frame_arrive(0);

    // Apply slot 1 alone while slot 0 runs, ignoring the shared registers
    marker_len = shadow[PROF_MARKER_LEN];
    write_reg(PROF_MARKER_LEN, 32'd5);
    set_slot(1, 7136, 223, 32'h0, "slot 1 alone", 1'b0);
    expect_equal("slot 1 alone", model_apply_err, 4'd0);
    frame_arrive(0);
    write_reg(PROF_MARKER_LEN, marker_len);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    frame_arrive(1);
    frame_arrive(0);
    read_reg(SLOT_STATUS);
    drain_frames();
    read_reg(SLOT_STATUS);
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
  endtask

  // A quiesced slot takes over the table of a running slot with the same region
  task automatic test_table_sharing();
    logic [31:0] profile[logic [11:0]];
    $display("- a quiesced slot joins the table of a running slot");
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    disable_slot(1, CTRL_QUIESCE, "slot 1 off");
    set_slot(0, 4460, 0, CTRL_QUIESCE, "slot 0 at N 4460");
    write_reg(CTRL, 32'h0);
    write_reg(SLOT_CTRL, 32'h0000_0200);
    settle();
    frame_arrive(0);

    // Slot 1 has no table of its own and names the running region
    write_reg(slot_reg(PROF_SLOT, 1), ENABLE | 32'd600);
    write_reg(PI_ADDR, ENABLE);
    valid_profile(profile, 1);
    profile[slot_reg(PROF_N, 1)] = 32'd4460;
    profile[slot_reg(PROF_SLOT, 1)] = ENABLE;
    load_and_write(profile, 1, 1'b0);
    read_reg(SLOT_STATUS);
    expect_equal("slot 1 without a table", model_loaded[1], 1'b0);
    apply_profile(32'h0, "slot 1 on the running table", 1);
    expect_equal("slot 1 on the running table", model_apply_err, 4'd0);
    frame_arrive(0);

    // Not the same region
    write_reg(slot_reg(PROF_N, 1), 32'd4461);
    apply_profile(32'h0, "slot 1 with another N", 1);
    expect_equal("another N without a table", model_apply_err, 4'd2);
    write_reg(slot_reg(PROF_N, 1), 32'd4460);

    // The running slot is no longer ready
    while (drive_in_flight[0] > 0) frame_leave(0);
    write_reg(SLOT_CTRL, 32'h0000_0300);
    settle();
    write_reg(PI_ADDR, 32'd8);
    write_reg(PI_DATA, $urandom);
    read_reg(SLOT_STATUS);
    apply_profile(32'h0, "slot 1 beside a slot that is not ready", 1);
    expect_equal("sharing with a slot that is not ready", model_apply_err, 4'd2);
    write_reg(PI_COMMIT, 32'h0);
    read_reg(SLOT_STATUS);
    apply_profile(32'h0, "slot 1 with the shared commit", 1);
    expect_equal("slot 1 with the shared commit", model_apply_err, 4'd0);
    apply_profile(32'h0, "slot 0 with the shared commit", 0);
    expect_equal("slot 0 with the shared commit", model_apply_err, 4'd0);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    frame_arrive(0);
    frame_arrive(1);
    drain_frames();
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
  endtask

  task automatic test_write_first();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("- read and write taken in the same cycle");
    random_timing = 1'b0;
    for (int i = 0; i < 20; i++) begin
      logic [11:0] address = (i % 2 == 0) ? PROF_THETA : IRQ_ENABLE;
      fork
        axi_write(address, $urandom, 4'hF, resp);
        axi_read(address, data, resp);
      join
      expect_equal("write and read taken together", fire_cycle, ar_cycle);
    end

    // A read taken with the apply write returns the apply result
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
    load_table(8);
    for (int round = 0; round < 2; round++) begin
      logic [31:0] n_before = shadow[PROF_N];
      if (round == 0) write_reg(PROF_N, 32'd100);
      fork
        axi_write(CTRL, CTRL_QUIESCE | CTRL_APPLY, 4'hF, resp);
        axi_read(STATUS, data, resp);
      join
      expect_equal("apply and status read taken together", fire_cycle, ar_cycle);
      expect_equal("apply error of the round", model_apply_err, round == 0 ? 4'd3 : 4'd0);
      write_reg(PROF_N, n_before);
    end
    random_timing = 1'b1;
  endtask

  task automatic test_quiesce();
    logic [31:0] data;
    int rises = 0;
    $display("- quiesce handshake and QUIESCED interrupt");
    write_reg(IRQ_ENABLE, 32'hFF);
    write_reg(IRQ_STATUS, 32'hFF);
    for (int round = 0; round < 12; round++) begin
      // Busy units hold QUIESCED low
      write_reg(CTRL, 32'h0);
      drive_block_idle = 1'b0;
      drive_eng_idle   = ENGINES'($urandom);
      drive_status();
      settle();
      write_reg(CTRL, CTRL_QUIESCE);
      settle();
      read_reg(STATUS);
      drive_block_idle = 1'b1;
      drive_eng_idle   = '1;
      drive_status();
      settle();
      read_reg(STATUS);
      read_reg(IRQ_STATUS);
      write_reg(IRQ_STATUS, 32'h40);
      read_reg(IRQ_STATUS);
    end

    // A synchronizer decision that cannot be accepted is not a frame in flight
    write_reg(IRQ_STATUS, 32'hFF);
    repeat (20) begin
      cb.sync_idle <= 1'($urandom);
      @(cb);
    end
    cb.sync_idle <= 1'b1;
    settle();
    read_reg(STATUS);
    read_reg(IRQ_STATUS);
  endtask

  task automatic test_status_inputs();
    $display("- status fields and counters from the units");
    for (int i = 0; i < 20; i++) begin
      drive_symbols = $urandom;
      drive_sync_state = 2'($urandom_range(0, 2));
      drive_polarity = 1'($urandom);
      drive_next_seq = $urandom;
      drive_ring_fill = 14'($urandom);
      drive_out_seq = $urandom;
      drive_eng_idle = (i % 3 == 0) ? ENGINES'($urandom) : '1;
      drive_status();
      settle();
      read_reg(STATUS);
      read_reg(RING_FILL);
      read_reg(NEXT_SEQ);
      read_reg(OUT_SEQ);
      read_reg(SYMBOLS);
    end
    drive_eng_idle = '1;
    drive_status();
    settle();
  endtask

  // Pulse random events for a while, then let every frame leave
  // Frames enter only while their slot accepts and leave only once entered.
  task automatic run_events(input int cycles, input int rate);
    repeat (cycles) begin
      int slot = $urandom_range(0, 1);
      bit arrive = cb.accept_slots[slot] && $urandom_range(0, 99) < rate &&
          drive_in_flight[slot] < IN_FLIGHT_MAX;
      bit frame = !arrive && drive_in_flight[slot] > 0 && $urandom_range(0, 99) < rate;
      bit drop = !arrive && !frame && drive_in_flight[slot] > 0 && $urandom_range(0, 99) < rate / 4;
      if (arrive) drive_in_flight[slot]++;
      if (frame || drop) drive_in_flight[slot]--;
      cb.sync_desc_valid <= arrive;
      cb.sync_desc_slot <= 1'(slot);
      cb.ring_drop_valid <= drop;
      cb.ring_drop_slot <= 1'(slot);
      cb.out_frame_left <= frame;
      cb.out_frame_slot <= 1'(slot);
      cb.out_frame_iter <= 6'($urandom_range(1, 32));
      cb.out_crc_fail <= frame && $urandom_range(0, 3) == 0;
      cb.out_drop_left <= !frame && $urandom_range(0, 99) < rate;
      cb.out_drop_count <= ($urandom_range(0, 9) == 0) ? 16'hFFFF : 16'($urandom_range(1, 40));
      cb.pi_ecc_corr <= $urandom_range(0, 99) < rate;
      cb.pi_ecc_uncorr <= $urandom_range(0, 99) < rate / 2;
      cb.sync_lock <= $urandom_range(0, 99) < rate;
      cb.sync_loss <= $urandom_range(0, 99) < rate;
      cb.sync_miss <= $urandom_range(0, 99) < rate;
      cb.sync_slip <= $urandom_range(0, 99) < rate;
      cb.sync_refused <= $urandom_range(0, 99) < rate;
      drive_status();
      @(cb);
    end
    clear_events();
    @(cb);
    drain_frames();
  endtask

  task automatic read_counters();
    for (int i = 0; i < STATS; i++) read_reg(STAT_FRAMES + 12'(4 * i));
  endtask

  task automatic test_statistics();
    logic [1:0] resp;
    $display("- statistics counting and clear, with frames of both slots");
    write_reg(CTRL, 32'h0);
    settle();
    run_events(500, 30);
    read_counters();
    write_reg(CTRL, CTRL_STATS_CLEAR);
    read_counters();
    run_events(300, 60);
    read_counters();

    // A clear in the cycle of an event loses the event
    random_timing = 1'b0;
    for (int i = 0; i < 4; i++) begin
      bit have_frame;
      frame_arrive(0);
      have_frame = drive_in_flight[0] > 0;
      if (have_frame) drive_in_flight[0]--;
      fork
        axi_write(CTRL, CTRL_STATS_CLEAR, 4'hF, resp);
        begin
          cb.out_frame_left <= have_frame;
          cb.out_frame_slot <= 1'b0;
          cb.out_frame_iter <= 6'd7;
          cb.sync_refused <= 1'b1;
          cb.sync_lock <= 1'b1;
          cb.out_drop_left <= 1'b1;
          cb.out_drop_count <= 16'd3;
          @(cb);
          clear_events();
          drive_status();
        end
      join
      read_counters();
    end
    random_timing = 1'b1;

    // Counters wrap
    run_events(2000, 100);
    read_counters();
    cb.out_drop_left  <= 1'b1;
    cb.out_drop_count <= 16'hFFFF;
    repeat (65540) @(cb);
    clear_events();
    @(cb);
    read_counters();
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
  endtask

  task automatic test_interrupts();
    logic [1:0] resp;
    $display("- interrupt status, enable and the irq output");
    write_reg(CTRL, 32'h0);
    settle();
    write_reg(IRQ_STATUS, IRQ_ALL);
    write_reg(IRQ_ENABLE, 32'h0);
    read_reg(IRQ_STATUS);
    for (int bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin
      if (bit_index == IRQ_QUIESCED) continue;
      write_reg(IRQ_ENABLE, 32'h0);
      pulse_event(bit_index);
      settle(2);
      read_reg(IRQ_STATUS);
      expect_equal("irq with the event disabled", cb.irq, irq_model());
      write_reg(IRQ_ENABLE, 32'h1 << bit_index);
      settle(1);
      expect_equal("event bit set", model_irq_status[bit_index], 1'b1);
      expect_equal("irq with the event enabled", cb.irq, irq_model());
      write_reg(IRQ_ENABLE, ~(32'h1 << bit_index));
      settle(1);
      expect_equal("irq with only other events enabled", cb.irq, irq_model());
      write_reg(IRQ_ENABLE, IRQ_ALL);
      write_reg(IRQ_STATUS, ~(32'h1 << bit_index));
      settle(1);
      expect_equal("irq after clearing other bits", cb.irq, irq_model());
      write_reg(IRQ_STATUS, 32'h1 << bit_index);
      settle(1);
      expect_equal("irq after clearing the event", cb.irq, irq_model());
      read_reg(IRQ_STATUS);
    end

    // A new event wins over its clear in the same cycle
    random_timing = 1'b0;
    for (int i = 0; i < 4; i++) begin
      fork
        axi_write(IRQ_STATUS, IRQ_ALL, 4'hF, resp);
        begin
          cb.sync_loss <= 1'b1;
          cb.out_drop_left <= 1'b1;
          @(cb);
          clear_events();
        end
      join
      read_reg(IRQ_STATUS);
      settle(1);
      expect_equal("irq after a clear that lost to an event", cb.irq, 1'b1);
    end
    random_timing = 1'b1;
    write_reg(IRQ_STATUS, IRQ_ALL);
    write_reg(IRQ_ENABLE, 32'h0);
    write_reg(CTRL, CTRL_QUIESCE);
    settle();
  endtask

  function automatic logic irq_model();
    return |(model_irq_status & model_irq_enable);
  endfunction

  task automatic pulse_event(input int bit_index);
    if (bit_index == IRQ_FRAME || bit_index == IRQ_CRC_FAIL) begin
      frame_arrive(0);
      if (drive_in_flight[0] == 0) fail("no frame for a frame record event");
      drive_in_flight[0] = 0;
    end
    case (bit_index)
      IRQ_FRAME: cb.out_frame_left <= 1'b1;
      IRQ_DROP: cb.out_drop_left <= 1'b1;
      IRQ_ECC_CORR: cb.pi_ecc_corr <= 1'b1;
      IRQ_ECC_UNCORR: cb.pi_ecc_uncorr <= 1'b1;
      IRQ_LOCK: cb.sync_lock <= 1'b1;
      IRQ_LOSS: cb.sync_loss <= 1'b1;
      IRQ_FLUSHED: cb.in_flush_done <= 1'b1;
      default: begin
        cb.out_frame_left <= 1'b1;
        cb.out_crc_fail   <= 1'b1;
      end
    endcase
    @(cb);
    clear_events();
    drive_status();
  endtask

  // Flush request, idle limit, FLUSHING in STATUS and the FLUSHED interrupt
  task automatic test_flush();
    logic [31:0] profile[logic [11:0]];
    logic [1:0] resp;
    int requests_before;
    $display("- flush request, FLUSH_IDLE, STATUS.FLUSHING and the FLUSHED interrupt");

    // The idle limit keeps 24 bits
    write_reg(FLUSH_IDLE, 32'hFFFF_FFFF);
    read_reg(FLUSH_IDLE);
    for (int i = 0; i < 8; i++) begin
      write_reg(FLUSH_IDLE, $urandom);
      read_reg(FLUSH_IDLE);
    end
    write_reg(FLUSH_IDLE, 32'd0);
    read_reg(FLUSH_IDLE);

    // Only a whole CTRL write with bit 3 requests a flush, and the bit reads 0
    requests_before = model_flush_requests;
    flush_pulses = 0;
    write_reg(CTRL, CTRL_QUIESCE | CTRL_FLUSH);
    read_reg(CTRL);
    write_reg(CTRL, CTRL_QUIESCE);
    axi_write(CTRL, CTRL_QUIESCE | CTRL_FLUSH, 4'h7, resp);
    write_reg(CTRL, CTRL_QUIESCE | CTRL_FLUSH | CTRL_STATS_CLEAR);
    random_timing = 1'b0;
    write_reg(CTRL, CTRL_QUIESCE | CTRL_FLUSH);
    write_reg(CTRL, CTRL_QUIESCE | CTRL_FLUSH);
    random_timing = 1'b1;
    settle(2);
    expect_equal("flush requests", flush_pulses, model_flush_requests - requests_before);
    expect_equal("flush requests counted", model_flush_requests - requests_before, 4);

    // FLUSHING holds QUIESCED low, so an apply is refused while it is 1
    valid_profile(profile);
    load_and_write(profile, 0);
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(IRQ_STATUS, IRQ_ALL);
    settle();
    read_reg(STATUS);
    drive_flushing = 1'b1;
    drive_status();
    settle();
    read_reg(STATUS);
    apply_profile(CTRL_QUIESCE, "apply while flushing");
    expect_equal("apply error while flushing", model_apply_err, 4'd1);
    read_reg(STATUS);

    // The flush ends: FLUSHING falls with the FLUSHED event, then QUIESCED rises
    write_reg(IRQ_STATUS, IRQ_ALL);
    write_reg(IRQ_ENABLE, 32'h1 << IRQ_FLUSHED);
    drive_flushing = 1'b0;
    drive_status();
    cb.in_flush_done <= 1'b1;
    @(cb);
    cb.in_flush_done <= 1'b0;
    settle();
    read_reg(STATUS);
    read_reg(IRQ_STATUS);
    expect_equal("FLUSHED set", model_irq_status[IRQ_FLUSHED], 1'b1);
    expect_equal("QUIESCED event after the flush", model_irq_status[IRQ_QUIESCED], 1'b1);
    expect_equal("irq on FLUSHED", cb.irq, 1'b1);
    apply_profile(CTRL_QUIESCE, "apply after the flush");
    expect_equal("apply error after the flush", model_apply_err, 4'd0);

    // A flush written with the apply drops QUIESCED before the commit, and
    // the apply keeps the result it was judged on at the write
    $display("- apply written with a flush, FLUSHING up before the commit");
    fork
      apply_profile(CTRL_QUIESCE | CTRL_FLUSH, "apply with a flush");
      begin
        do @(cb); while (!cb.flush_pulse);
        drive_flushing = 1'b1;
        drive_status();
        repeat (FLUSH_CYCLES) @(cb);
        drive_flushing = 1'b0;
        drive_status();
        cb.in_flush_done <= 1'b1;
        @(cb);
        cb.in_flush_done <= 1'b0;
      end
    join
    expect_equal("apply error with a flush", model_apply_err, 4'd0);
    settle();
    read_reg(STATUS);
    write_reg(IRQ_STATUS, 32'h1 << IRQ_FLUSHED);
    settle(1);
    expect_equal("irq after clearing FLUSHED", cb.irq, 1'b0);
    read_reg(IRQ_STATUS);

    // FLUSHED set in the cycle of its clear stays set
    random_timing = 1'b0;
    fork
      axi_write(IRQ_STATUS, IRQ_ALL, 4'hF, resp);
      begin
        cb.in_flush_done <= 1'b1;
        @(cb);
        cb.in_flush_done <= 1'b0;
      end
    join
    random_timing = 1'b1;
    read_reg(IRQ_STATUS);
    write_reg(IRQ_STATUS, IRQ_ALL);
    write_reg(IRQ_ENABLE, 32'h0);

    // Reset clears the idle limit and the interrupt
    write_reg(FLUSH_IDLE, 32'd5000);
    write_reg(IRQ_ENABLE, IRQ_ALL);
    cb.in_flush_done <= 1'b1;
    @(cb);
    cb.in_flush_done <= 1'b0;
    reset_block();
    read_reg(FLUSH_IDLE);
    read_reg(IRQ_STATUS);
    read_reg(IRQ_ENABLE);
    expect_equal("irq after reset", cb.irq, 1'b0);
  endtask

  // Random accesses of every kind with events running alongside
  task automatic test_random();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] profile[logic [11:0]];
    logic [11:0] profile_regs[$];
    $display("- %0d random accesses", RANDOM_ACCESSES);
    foreach (shadow_mask[address]) profile_regs.push_back(address);
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
    load_table(24);
    for (int i = 0; i < RANDOM_ACCESSES; i++) begin
      int kind = $urandom_range(0, 10);
      int slot = $urandom_range(0, 1);
      logic [11:0] address;
      if (i % 500 == 0) $display("  access %0d, %0d checks, %0d errors", i, checks, errors);
      case (kind)
        0, 1, 2: begin
          address = profile_regs[$urandom_range(0, profile_regs.size() - 1)];
          axi_write(address, $urandom, ($urandom_range(0, 5) == 0) ? 4'($urandom) : 4'hF, resp);
        end
        3, 4: begin
          address = 12'(4 * $urandom_range(0, 12'h2FF / 4));
          if (address == CTRL || (address >= PI_ADDR && address <= PI_INJECT)) address = PROF_THETA;
          axi_read(address, data, resp);
        end
        5: begin
          fork
            axi_write(profile_regs[$urandom_range(0, profile_regs.size() - 1)], $urandom, 4'hF, resp);
            axi_read(profile_regs[$urandom_range(0, profile_regs.size() - 1)], data, resp);
          join
        end
        6: begin
          write_reg(PI_ADDR, (slot != 0 ? ENABLE : 32'h0) | 32'($urandom_range(0, 23)));
          read_reg(PI_DATA);
          if ($urandom_range(0, 1) == 0) write_reg(PI_DATA, $urandom);
          write_reg(PI_COMMIT, 32'h0);
        end
        7: begin
          write_reg(IRQ_ENABLE, $urandom);
          read_reg(IRQ_STATUS);
          expect_equal("irq level", cb.irq, irq_model());
        end
        8: begin
          bit alone = $urandom_range(0, 2) == 0;
          valid_profile(profile, slot);
          if ($urandom_range(0, 2) == 0)
            break_profile(profile, $urandom_range(3, 13), $urandom_range(0, 3), slot);
          if (alone) begin
            write_reg(SLOT_CTRL, 32'h100 << slot);
            write_reg(CTRL, 32'h0);
            settle();
          end
          load_and_write(profile, slot);
          apply_profile(alone ? 32'h0 : CTRL_QUIESCE, $sformatf("random apply %0d", i), slot);
          write_reg(CTRL, CTRL_QUIESCE);
          settle();
        end
        9: begin
          write_reg(SLOT_CTRL, $urandom & 32'h0000_0303);
          write_reg(CTRL, 32'($urandom_range(0, 1)));
          settle();
          read_reg(SLOT_STATUS);
          check_profile_bus($sformatf("random slot control %0d", i));
        end
        default: begin
          fork
            run_events($urandom_range(1, 20), 20);
            read_reg(12'h004);
          join
          read_counters();
        end
      endcase
    end
    write_reg(CTRL, CTRL_QUIESCE);
    write_reg(SLOT_CTRL, 32'h0);
    settle();
  endtask

  // Accesses held through reset are taken in the first cycle after it
  task automatic test_first_cycle();
    logic [ 1:0] resp;
    logic [31:0] data;
    $display("- accesses held through reset");
    for (int round = 0; round < 3; round++) begin
      #3 rst_n = 1'b0;
      model_reset();
      write_expect_q.delete();
      read_expect_q.delete();
      @(cb);
      cb.s_axil_awvalid <= 1'b1;
      cb.s_axil_awaddr  <= PROF_N;
      cb.s_axil_wvalid  <= 1'b1;
      cb.s_axil_wdata   <= 32'h0000_1234;
      cb.s_axil_wstrb   <= 4'hF;
      cb.s_axil_arvalid <= 1'b1;
      cb.s_axil_araddr  <= (round == 2) ? PROF_N : ID;
      cb.s_axil_bready  <= 1'b1;
      cb.s_axil_rready  <= 1'b1;
      repeat (4) begin
        @(cb);
        expect_equal("awready held low in reset", cb.s_axil_awready, 1'b0);
        expect_equal("arready held low in reset", cb.s_axil_arready, 1'b0);
      end
      @(negedge clk);
      rst_n = 1'b1;
      @(cb);
      expect_equal("write address taken in the first cycle", cb.s_axil_awready, 1'b1);
      expect_equal("write data taken in the first cycle", cb.s_axil_wready, 1'b1);
      expect_equal("read taken in the first cycle", cb.s_axil_arready, 1'b1);
      cb.s_axil_awvalid <= 1'b0;
      cb.s_axil_wvalid  <= 1'b0;
      cb.s_axil_arvalid <= 1'b0;
      fork
        begin
          do @(cb); while (!cb.s_axil_bvalid);
          resp = cb.s_axil_bresp;
          expect_equal("first-cycle write response", resp, write_expect_q.pop_front());
        end
        begin
          read_expect_t want;
          do @(cb); while (!cb.s_axil_rvalid);
          want = read_expect_q.pop_front();
          expect_equal("first-cycle read data", cb.s_axil_rdata, want.data);
        end
      join
      cb.s_axil_bready <= 1'b0;
      cb.s_axil_rready <= 1'b0;
      @(cb);
      read_reg(PROF_N);
    end
  endtask

  // Reset in the middle of accesses, an apply and a table read
  task automatic test_reset_mid_access();
    logic [31:0] profile[logic [11:0]];
    $display("- reset in the middle of accesses");

    // Address taken, data not yet
    cb.s_axil_awvalid <= 1'b1;
    cb.s_axil_awaddr  <= PROF_THETA;
    do @(cb); while (!cb.s_axil_awready);
    cb.s_axil_awvalid <= 1'b0;
    settle(2);
    reset_block();
    test_reset_values();

    // Response waiting for bready
    cb.s_axil_awvalid <= 1'b1;
    cb.s_axil_awaddr  <= PROF_THETA;
    cb.s_axil_wvalid  <= 1'b1;
    cb.s_axil_wdata   <= 32'h0000_0ABC;
    cb.s_axil_wstrb   <= 4'hF;
    @(cb);
    cb.s_axil_awvalid <= 1'b0;
    cb.s_axil_wvalid  <= 1'b0;
    settle(3);
    expect_equal("response waiting", cb.s_axil_bvalid, 1'b1);
    reset_block();
    expect_equal("no response after reset", cb.s_axil_bvalid, 1'b0);
    read_reg(PROF_THETA);

    // In the middle of an apply
    load_table(8);
    valid_profile(profile);
    write_profile(profile);
    cb.s_axil_awvalid <= 1'b1;
    cb.s_axil_awaddr  <= CTRL;
    cb.s_axil_wvalid  <= 1'b1;
    cb.s_axil_wdata   <= CTRL_QUIESCE | CTRL_APPLY;
    cb.s_axil_wstrb   <= 4'hF;
    @(cb);
    cb.s_axil_awvalid <= 1'b0;
    cb.s_axil_wvalid  <= 1'b0;
    settle(5);
    reset_block();
    settle(30);
    expect_equal("no apply after reset", apply_pulses, 0);
    check_profile_bus("reset during apply");
    read_reg(STATUS);

    // In the middle of a table read
    load_table(8);
    cb.s_axil_arvalid <= 1'b1;
    cb.s_axil_araddr  <= PI_DATA;
    do @(cb); while (!cb.s_axil_arready);
    cb.s_axil_arvalid <= 1'b0;
    @(cb);
    reset_block();
    settle(10);
    expect_equal("no read data after reset", cb.s_axil_rvalid, 1'b0);
    read_reg(STATUS);
    read_reg(PI_ADDR);

    // With frames of both slots in the block
    set_slot(0, 1784, 0, CTRL_QUIESCE, "slot 0 before the reset");
    set_slot(1, 7136, 223, CTRL_QUIESCE, "slot 1 before the reset");
    write_reg(CTRL, 32'h0);
    settle();
    for (int i = 0; i < 4; i++) frame_arrive(i % 2);
    read_reg(SLOT_STATUS);
    reset_block();
    settle();
    read_reg(SLOT_STATUS);
    read_reg(STATUS);
    check_profile_bus("reset with frames of both slots");
  endtask

  // Main sequence
  initial begin
    init_shadow_tables();
    model_reset();
    quiet_ports();
    #1 rst_n = 1'b0;
    $display("tb_ftd_csr: ENGINES %0d, LANES %0d, LOGMAP %0d", ENGINES, LANES, LOGMAP);
    repeat (3) @(cb);
    check_reset_quiet();
    @(negedge clk);
    rst_n = 1'b1;
    @(cb);

    test_reset_values();
    test_read_write();
    test_errors();
    test_table();
    test_table_read_store();
    test_apply_errors();
    test_apply_accepted();
    test_regions();
    test_slot_quiesce();
    test_table_sharing();
    test_write_first();
    test_quiesce();
    test_status_inputs();
    test_statistics();
    test_interrupts();
    test_flush();
    test_random();
    apply_pulses = 0;
    test_first_cycle();
    apply_pulses = 0;
    test_reset_mid_access();

    settle(10);
    expect_equal("writes left unanswered", write_expect_q.size(), 0);
    expect_equal("reads left unanswered", read_expect_q.size(), 0);
    $display("tb_ftd_csr: %0d checks, %0d writes taken, %0d errors, %0d in expected failures",
             checks, fires, errors, known_errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
