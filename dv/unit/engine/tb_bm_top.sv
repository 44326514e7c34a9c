// Channel memory testbench top

module tb_bm_top #(
    parameter int RADIX = 2
) (
    input logic clk,
    input logic rst_n,
    input logic apply,
    input logic slot,
    input logic [13:0] n,
    input logic [27:0] punct_masks,
    input logic [1:0] punct_period,
    input logic [7:0] tail_mask,
    input logic [15:0] reg_len,
    input logic derand_en,
    input logic [23:0] derand_taps,
    input logic [23:0] derand_seed,
    input logic [4:0] derand_len,
    input logic copy_valid,
    input logic [RADIX*24-1:0] copy_data,
    input logic copy_first,
    input logic copy_last,
    input logic copy_engine,
    output logic load_done,
    output logic [191:0] tail,
    input logic half_start,
    input logic half_c2,
    output logic step_valid,
    input logic step_ready,
    output logic [5:0] step_rs,
    output logic [5:0] step_r1,
    output logic [5:0] step_r2,
    output logic [5:0] step_r3,
    output logic [3:0] step_tx,
    output logic [13:0] step_k,
    output logic step_last,
    output logic pair_valid,
    input logic pair_ready,
    output logic [11:0] pair_rs,
    output logic [11:0] pair_r1,
    output logic [11:0] pair_r2,
    output logic [11:0] pair_r3,
    output logic [7:0] pair_tx,
    output logic [13:0] pair_k,
    output logic pair_single,
    output logic pair_last,
    output logic read_done,
    output logic [1:0] bank_reads,
    output logic channel_en,
    output logic busy,
    output logic [1:0] setup_busy
);

  // Place the profile in the case's slot and its complement in the other
  // slot, so that a wrong selection shows in the results
  logic [27:0] slot_n;
  logic [55:0] slot_punct_masks;
  logic [3:0] slot_punct_period;
  logic [15:0] slot_tail_mask;
  logic [31:0] slot_reg_len;
  logic [1:0] slot_derand_en;
  logic [47:0] slot_derand_taps;
  logic [47:0] slot_derand_seed;
  logic [9:0] slot_derand_len;

  assign slot_n = slot ? {n, ~n} : {~n, n};
  assign slot_punct_masks = slot ? {punct_masks, ~punct_masks} : {~punct_masks, punct_masks};
  assign slot_punct_period = slot ? {punct_period, ~punct_period} : {~punct_period, punct_period};
  assign slot_tail_mask = slot ? {tail_mask, ~tail_mask} : {~tail_mask, tail_mask};
  assign slot_reg_len = slot ? {reg_len, ~reg_len} : {~reg_len, reg_len};
  assign slot_derand_en = slot ? {derand_en, ~derand_en} : {~derand_en, derand_en};
  assign slot_derand_taps = slot ? {derand_taps, ~derand_taps} : {~derand_taps, derand_taps};
  assign slot_derand_seed = slot ? {derand_seed, ~derand_seed} : {~derand_seed, derand_seed};
  assign slot_derand_len = slot ? {derand_len, ~derand_len} : {~derand_len, derand_len};

  logic ch_en;
  logic ch_we;
  logic [12:0] ch_addr;
  logic [47:0] ch_wdata;
  logic [47:0] ch_rdata;

  ftd_bm #(
      .RADIX(RADIX)
  ) u_bm (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_apply(apply),
      .ftd_csr_apply_slot(slot),
      .ftd_csr_n(slot_n),
      .ftd_csr_punct_masks(slot_punct_masks),
      .ftd_csr_punct_period(slot_punct_period),
      .ftd_csr_tail_mask(slot_tail_mask),
      .ftd_csr_reg_len(slot_reg_len),
      .ftd_csr_derand_en(slot_derand_en),
      .ftd_csr_derand_taps(slot_derand_taps),
      .ftd_csr_derand_seed(slot_derand_seed),
      .ftd_csr_derand_len(slot_derand_len),
      .ftd_ring_copy_valid(copy_valid),
      .ftd_ring_copy_data(copy_data),
      .ftd_ring_copy_first(copy_first),
      .ftd_ring_copy_last(copy_last),
      .ftd_ring_copy_engine(copy_engine),
      .ftd_seq_copy_slot(slot),
      .ftd_seq_decode_slot(slot),
      .ftd_bm_setup_busy(setup_busy),
      .ftd_bm_load_done(load_done),
      .ftd_bm_tail(tail),
      .ftd_seq_half_start(half_start),
      .ftd_seq_half_c2(half_c2),
      .ftd_bm_ch_en(ch_en),
      .ftd_bm_ch_we(ch_we),
      .ftd_bm_ch_addr(ch_addr),
      .ftd_bm_ch_wdata(ch_wdata),
      .ftd_eng_ch_rdata(ch_rdata),
      .ftd_bm_step_valid(step_valid),
      .ftd_bm_step_ready(step_ready),
      .ftd_bm_step_rs(step_rs),
      .ftd_bm_step_r1(step_r1),
      .ftd_bm_step_r2(step_r2),
      .ftd_bm_step_r3(step_r3),
      .ftd_bm_step_tx(step_tx),
      .ftd_bm_step_k(step_k),
      .ftd_bm_step_last(step_last),
      .ftd_bm_pair_valid(pair_valid),
      .ftd_bm_pair_ready(pair_ready),
      .ftd_bm_pair_rs(pair_rs),
      .ftd_bm_pair_r1(pair_r1),
      .ftd_bm_pair_r2(pair_r2),
      .ftd_bm_pair_r3(pair_r3),
      .ftd_bm_pair_tx(pair_tx),
      .ftd_bm_pair_k(pair_k),
      .ftd_bm_pair_single(pair_single),
      .ftd_bm_pair_last(pair_last),
      .ftd_bm_read_done(read_done),
      .ftd_bm_busy(busy)
  );

  assign channel_en = ch_en;

  // Channel RAM of the engine, or the bank reads inside ftd_bm
  if (RADIX == 2) begin : g_channel
    ftd_ram_sp #(
        .WIDTH(48),
        .DEPTH(6690),
        .ADDR_WIDTH(13)
    ) u_channel (
        .clk(clk),
        .en(ch_en),
        .we(ch_we),
        .addr(ch_addr),
        .wdata(ch_wdata),
        .rdata(ch_rdata)
    );

    assign bank_reads = 2'b00;
  end else begin : g_banks
    assign ch_rdata   = 48'd0;
    assign bank_reads = {u_bm.g_radix4.odd_read, u_bm.g_radix4.even_read};
  end

endmodule
