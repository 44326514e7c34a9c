// Decode slot profile select

module ftd_engine_slot (
    ftd_seq_decode_slot,
    ftd_csr_n,
    ftd_csr_labels_a,
    ftd_csr_labels_b,
    ftd_csr_punct_masks,
    ftd_csr_punct_period,
    ftd_csr_kappa,
    ftd_csr_acq_len,
    ftd_csr_stop_mode,
    ftd_csr_theta,
    ftd_csr_crc_en,
    ftd_csr_crc_wide,
    ftd_csr_crc_poly,
    ftd_csr_crc_init,
    ftd_eng_n,
    ftd_eng_labels_a,
    ftd_eng_labels_b,
    ftd_eng_punct_masks,
    ftd_eng_punct_period,
    ftd_eng_kappa,
    ftd_eng_acq_len,
    ftd_eng_stop_mode,
    ftd_eng_theta,
    ftd_eng_crc_en,
    ftd_eng_crc_wide,
    ftd_eng_crc_poly,
    ftd_eng_crc_init
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam integer SLOTS = FTD_ENG_SLOTS;

  input wire ftd_seq_decode_slot;
  input wire [SLOTS*FTD_N_W-1:0] ftd_csr_n;
  input wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_a;
  input wire [SLOTS*FTD_LABELS_W-1:0] ftd_csr_labels_b;
  input wire [SLOTS*FTD_BM_MASKS_W-1:0] ftd_csr_punct_masks;
  input wire [SLOTS*FTD_BM_PERIOD_W-1:0] ftd_csr_punct_period;
  input wire [SLOTS*FTD_KAPPA_W-1:0] ftd_csr_kappa;
  input wire [SLOTS*FTD_ACQ_W-1:0] ftd_csr_acq_len;
  input wire [SLOTS*2-1:0] ftd_csr_stop_mode;
  input wire [SLOTS*FTD_THETA_W-1:0] ftd_csr_theta;
  input wire [SLOTS-1:0] ftd_csr_crc_en;
  input wire [SLOTS-1:0] ftd_csr_crc_wide;
  input wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_poly;
  input wire [SLOTS*FTD_CRC_W-1:0] ftd_csr_crc_init;
  output wire [FTD_N_W-1:0] ftd_eng_n;
  output wire [FTD_LABELS_W-1:0] ftd_eng_labels_a;
  output wire [FTD_LABELS_W-1:0] ftd_eng_labels_b;
  output wire [FTD_BM_MASKS_W-1:0] ftd_eng_punct_masks;
  output wire [FTD_BM_PERIOD_W-1:0] ftd_eng_punct_period;
  output wire [FTD_KAPPA_W-1:0] ftd_eng_kappa;
  output wire [FTD_ACQ_W-1:0] ftd_eng_acq_len;
  output wire [1:0] ftd_eng_stop_mode;
  output wire [FTD_THETA_W-1:0] ftd_eng_theta;
  output wire ftd_eng_crc_en;
  output wire ftd_eng_crc_wide;
  output wire [FTD_CRC_W-1:0] ftd_eng_crc_poly;
  output wire [FTD_CRC_W-1:0] ftd_eng_crc_init;

  // Select the decode slot's profile
  // The recursion, the output stage and the stopping rule take the frame
  // being decoded, and the copy path inside ftd_bm takes the copy slot.
  assign ftd_eng_n = ftd_csr_n[ftd_seq_decode_slot*FTD_N_W+:FTD_N_W];
  assign ftd_eng_labels_a = ftd_csr_labels_a[ftd_seq_decode_slot*FTD_LABELS_W+:FTD_LABELS_W];
  assign ftd_eng_labels_b = ftd_csr_labels_b[ftd_seq_decode_slot*FTD_LABELS_W+:FTD_LABELS_W];
  assign ftd_eng_punct_masks = ftd_csr_punct_masks[ftd_seq_decode_slot*FTD_BM_MASKS_W+:FTD_BM_MASKS_W];
  assign ftd_eng_punct_period = ftd_csr_punct_period[ftd_seq_decode_slot*FTD_BM_PERIOD_W+:FTD_BM_PERIOD_W];
  assign ftd_eng_kappa = ftd_csr_kappa[ftd_seq_decode_slot*FTD_KAPPA_W+:FTD_KAPPA_W];
  assign ftd_eng_acq_len = ftd_csr_acq_len[ftd_seq_decode_slot*FTD_ACQ_W+:FTD_ACQ_W];
  assign ftd_eng_stop_mode = ftd_csr_stop_mode[ftd_seq_decode_slot*2+:2];
  assign ftd_eng_theta = ftd_csr_theta[ftd_seq_decode_slot*FTD_THETA_W+:FTD_THETA_W];
  assign ftd_eng_crc_en = ftd_csr_crc_en[ftd_seq_decode_slot];
  assign ftd_eng_crc_wide = ftd_csr_crc_wide[ftd_seq_decode_slot];
  assign ftd_eng_crc_poly = ftd_csr_crc_poly[ftd_seq_decode_slot*FTD_CRC_W+:FTD_CRC_W];
  assign ftd_eng_crc_init = ftd_csr_crc_init[ftd_seq_decode_slot*FTD_CRC_W+:FTD_CRC_W];

endmodule
