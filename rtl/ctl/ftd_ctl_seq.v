// Half-iteration sequencer

module ftd_ctl_seq #(
    parameter RADIX = 2
) (
    clk,
    rst_n,
    ftd_csr_stop_mode,
    ftd_csr_theta,
    ftd_csr_crc_en,
    ftd_ring_copy_valid,
    ftd_ring_copy_first,
    ftd_ring_copy_engine,
    ftd_ctl_bound,
    ftd_ctl_slot,
    ftd_ctl_cap,
    ftd_bm_load_done,
    ftd_seq_term_start,
    ftd_siso_term_done,
    ftd_seq_half_start,
    ftd_seq_half_c2,
    ftd_seq_half_first,
    ftd_seq_dec_bank,
    ftd_seq_iter,
    ftd_seq_bound,
    ftd_seq_copy_slot,
    ftd_seq_decode_slot,
    ftd_llr_half_done,
    ftd_llr_min_abs,
    ftd_llr_crc_pass,
    ftd_llr_errors,
    ftd_eng_table_err,
    ftd_bm_read_done,
    ftd_pi_xw_done,
    ftd_seq_pi_restart,
    ftd_seq_pi_flush,
    ftd_eng_done,
    ftd_eng_done_bank,
    ftd_eng_done_iter,
    ftd_eng_done_bound,
    ftd_eng_done_reason,
    ftd_eng_done_crc,
    ftd_eng_done_errors,
    ftd_eng_done_slot,
    ftd_eng_next_bank,
    ftd_out_release,
    ftd_out_release_bank,
    ftd_eng_free,
    ftd_eng_idle
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  localparam [1:0] MODE_S2 = FTD_STOP_S2[1:0];
  localparam [1:0] MODE_CRC = FTD_STOP_CRC[1:0];
  localparam [1:0] MODE_COMBINED = FTD_STOP_COMBINED[1:0];
  localparam [FTD_REASON_W-1:0] REASON_LIMIT = FTD_REASON_LIMIT[FTD_REASON_W-1:0];
  localparam [FTD_REASON_W-1:0] REASON_S2 = FTD_REASON_S2[FTD_REASON_W-1:0];
  localparam [FTD_REASON_W-1:0] REASON_CRC = FTD_REASON_CRC[FTD_REASON_W-1:0];
  localparam [FTD_REASON_W-1:0] REASON_COMBINED = FTD_REASON_COMBINED[FTD_REASON_W-1:0];
  localparam [FTD_REASON_W-1:0] REASON_BUDGET = FTD_REASON_BUDGET[FTD_REASON_W-1:0];
  localparam [FTD_REASON_W-1:0] REASON_TABLE = FTD_REASON_TABLE[FTD_REASON_W-1:0];
  localparam [FTD_CRCRES_W-1:0] CRC_NONE = FTD_CRCRES_NONE[FTD_CRCRES_W-1:0];
  localparam [FTD_CRCRES_W-1:0] CRC_PASS = FTD_CRCRES_PASS[FTD_CRCRES_W-1:0];
  localparam [FTD_CRCRES_W-1:0] CRC_FAIL = FTD_CRCRES_FAIL[FTD_CRCRES_W-1:0];
  localparam [FTD_ITER_W-1:0] ITER_ONE = 1;
  localparam OVERLAP = (RADIX == 4);

  input wire clk;
  input wire rst_n;
  input wire [1:0] ftd_csr_stop_mode;
  input wire [FTD_THETA_W-1:0] ftd_csr_theta;
  input wire ftd_csr_crc_en;
  input wire ftd_ring_copy_valid;
  input wire ftd_ring_copy_first;
  input wire ftd_ring_copy_engine;
  input wire [FTD_ITER_W-1:0] ftd_ctl_bound;
  input wire ftd_ctl_slot;
  input wire [FTD_ITER_W-1:0] ftd_ctl_cap;
  input wire ftd_bm_load_done;
  output reg ftd_seq_term_start;
  input wire ftd_siso_term_done;
  output reg ftd_seq_half_start;
  output reg ftd_seq_half_c2;
  output reg ftd_seq_half_first;
  output reg ftd_seq_dec_bank;
  output reg [FTD_ITER_W-1:0] ftd_seq_iter;
  output reg [FTD_ITER_W-1:0] ftd_seq_bound;
  output reg ftd_seq_copy_slot;
  output reg ftd_seq_decode_slot;
  input wire ftd_llr_half_done;
  input wire [FTD_SEQ_MIN_W-1:0] ftd_llr_min_abs;
  input wire ftd_llr_crc_pass;
  input wire [FTD_SEQ_ERR_W-1:0] ftd_llr_errors;
  input wire ftd_eng_table_err;
  input wire ftd_bm_read_done;
  input wire ftd_pi_xw_done;
  output reg ftd_seq_pi_restart;
  output reg ftd_seq_pi_flush;
  output reg ftd_eng_done;
  output reg ftd_eng_done_bank;
  output reg [FTD_ITER_W-1:0] ftd_eng_done_iter;
  output reg [FTD_ITER_W-1:0] ftd_eng_done_bound;
  output reg [FTD_REASON_W-1:0] ftd_eng_done_reason;
  output reg [FTD_CRCRES_W-1:0] ftd_eng_done_crc;
  output reg [FTD_SEQ_ERR_W-1:0] ftd_eng_done_errors;
  output reg ftd_eng_done_slot;
  output reg ftd_eng_next_bank;
  input wire ftd_out_release;
  input wire ftd_out_release_bank;
  output wire ftd_eng_free;
  output wire ftd_eng_idle;

  reg [FTD_SEQ_STATE_W-1:0] state;
  reg out_of_reset;
  reg [FTD_SEQ_BANKS-1:0] bank_busy;
  reg abandon;
  reg last_half;
  reg [FTD_REASON_W-1:0] last_reason;
  reg s2_met;
  reg [FTD_SEQ_MIN_W-1:0] min_abs_q;
  reg crc_pass_q;
  reg [FTD_SEQ_ERR_W-1:0] errors_q;
  reg [FTD_ITER_W-1:0] cap_q;
  wire early_offer;
  wire queued;
  wire queued_bank;
  wire [FTD_ITER_W-1:0] queued_bound;
  wire queued_loaded;
  wire restart_due;
  wire half_end;
  wire assign_frame;
  wire s2_now;
  wire by_s2;
  wire by_budget;
  wire by_limit;
  wire by_crc;
  wire by_combined;
  wire stop_now;
  wire [FTD_REASON_W-1:0] stop_reason;

  assign assign_frame = ((state == FTD_SEQ_IDLE) || early_offer) && !queued && ftd_ring_copy_valid &&
      ftd_ring_copy_engine && ftd_ring_copy_first;

  // Decision after a constituent-2 half
  assign s2_now = (min_abs_q >= {{(FTD_SEQ_MIN_W - FTD_THETA_W) {1'b0}}, ftd_csr_theta});
  assign by_s2 = (ftd_csr_stop_mode == MODE_S2) && s2_now;
  // Count a cap as a budget stop only when it has dropped below the frame's bound
  // A cap equal to the bound is the iteration maximum or the cap the frame was
  // assigned with, and reaching it is the limit.
  assign by_budget = (cap_q < ftd_seq_bound) && (cap_q <= ftd_seq_iter);
  assign by_limit = (ftd_seq_iter >= ftd_seq_bound);

  // Decision after a constituent-1 half
  assign by_crc = (ftd_csr_stop_mode == MODE_CRC) && ftd_csr_crc_en && crc_pass_q;
  assign by_combined = (ftd_csr_stop_mode == MODE_COMBINED) && ftd_csr_crc_en && crc_pass_q && s2_met;
  assign stop_now = last_half || by_crc || by_combined;
  assign stop_reason = by_crc ? REASON_CRC : by_combined ? REASON_COMBINED : last_reason;

  // Frame and half sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FTD_SEQ_IDLE;
      ftd_seq_term_start <= 1'b0;
      ftd_seq_half_start <= 1'b0;
      ftd_seq_half_c2 <= 1'b0;
      ftd_seq_half_first <= 1'b0;
      ftd_seq_dec_bank <= 1'b0;
      ftd_seq_iter <= {FTD_ITER_W{1'b0}};
      ftd_seq_bound <= {FTD_ITER_W{1'b0}};
      ftd_seq_decode_slot <= 1'b0;
      ftd_seq_pi_restart <= 1'b0;
      ftd_seq_pi_flush <= 1'b0;
      abandon <= 1'b0;
      last_half <= 1'b0;
      last_reason <= REASON_LIMIT;
      s2_met <= 1'b0;
      ftd_eng_done <= 1'b0;
      ftd_eng_done_bank <= 1'b0;
      ftd_eng_done_iter <= {FTD_ITER_W{1'b0}};
      ftd_eng_done_bound <= {FTD_ITER_W{1'b0}};
      ftd_eng_done_reason <= REASON_LIMIT;
      ftd_eng_done_crc <= CRC_NONE;
      ftd_eng_done_errors <= {FTD_SEQ_ERR_W{1'b0}};
      ftd_eng_done_slot <= 1'b0;
    end else begin
      ftd_seq_term_start <= 1'b0;
      ftd_seq_half_start <= 1'b0;
      ftd_seq_pi_restart <= 1'b0;
      ftd_seq_pi_flush <= 1'b0;
      ftd_eng_done <= 1'b0;
      case (state)
        FTD_SEQ_IDLE: begin
          if (assign_frame) begin
            state <= FTD_SEQ_COPY;
            ftd_seq_dec_bank <= ftd_eng_next_bank;
            ftd_seq_bound <= ftd_ctl_bound;
            ftd_seq_decode_slot <= ftd_ctl_slot;
            ftd_seq_iter <= ITER_ONE;
            ftd_seq_pi_restart <= 1'b1;
            abandon <= 1'b0;
            last_half <= 1'b0;
            last_reason <= REASON_LIMIT;
            s2_met <= 1'b0;
          end else if (queued) begin
            state <= FTD_SEQ_COPY;
            ftd_seq_dec_bank <= queued_bank;
            ftd_seq_bound <= queued_bound;
            ftd_seq_decode_slot <= ftd_seq_copy_slot;
            ftd_seq_iter <= ITER_ONE;
            abandon <= 1'b0;
            last_half <= 1'b0;
            last_reason <= REASON_LIMIT;
            s2_met <= 1'b0;
          end
        end

        // Copy-in and tail split, then termination
        FTD_SEQ_COPY: begin
          if (ftd_bm_load_done || queued_loaded) begin
            state <= FTD_SEQ_TERM;
            ftd_seq_term_start <= 1'b1;
            ftd_seq_pi_restart <= restart_due;
          end
        end

        FTD_SEQ_TERM: begin
          if (ftd_siso_term_done) begin
            state <= FTD_SEQ_HALF;
            ftd_seq_half_start <= 1'b1;
            ftd_seq_half_c2 <= 1'b1;
            ftd_seq_half_first <= 1'b1;
          end
        end

        FTD_SEQ_HALF: begin
          if (ftd_eng_table_err) begin
            abandon <= 1'b1;
          end
          if (half_end) begin
            state <= FTD_SEQ_DECIDE;
          end
        end

        FTD_SEQ_DECIDE: begin
          if (ftd_seq_half_c2 && abandon) begin
            state <= FTD_SEQ_DONE;
          end else if (ftd_seq_half_c2) begin
            state <= FTD_SEQ_HALF;
            last_half <= by_s2 || by_budget || by_limit;
            last_reason <= by_s2 ? REASON_S2 : by_budget ? REASON_BUDGET : REASON_LIMIT;
            s2_met <= s2_now;
            ftd_seq_half_start <= 1'b1;
            ftd_seq_half_c2 <= 1'b0;
            ftd_seq_half_first <= (ftd_seq_iter == ITER_ONE);

            // Refill the stream during this half unless it is the last
            ftd_seq_pi_restart <= !(by_s2 || by_budget || by_limit);
          end else if (stop_now) begin
            state <= FTD_SEQ_DONE;
          end else begin
            state <= FTD_SEQ_HALF;
            ftd_seq_iter <= ftd_seq_iter + 1'b1;
            ftd_seq_half_start <= 1'b1;
            ftd_seq_half_c2 <= 1'b1;
            ftd_seq_half_first <= 1'b0;
          end
        end

        // Hand the result over
        FTD_SEQ_DONE: begin
          state <= FTD_SEQ_IDLE;
          ftd_seq_pi_flush <= 1'b1;
          ftd_eng_done <= 1'b1;
          ftd_eng_done_bank <= ftd_seq_dec_bank;
          ftd_eng_done_iter <= ftd_seq_iter;
          ftd_eng_done_bound <= ftd_seq_bound;
          ftd_eng_done_slot <= ftd_seq_decode_slot;
          if (abandon) begin
            ftd_eng_done_reason <= REASON_TABLE;
            ftd_eng_done_crc <= CRC_NONE;
            ftd_eng_done_errors <= {FTD_SEQ_ERR_W{1'b0}};
          end else begin
            ftd_eng_done_reason <= stop_reason;
            ftd_eng_done_crc <= !ftd_csr_crc_en ? CRC_NONE : crc_pass_q ? CRC_PASS : CRC_FAIL;
            ftd_eng_done_errors <= errors_q;
          end
        end

        default: begin
          state <= FTD_SEQ_IDLE;
        end
      endcase
    end
  end

  // Latch the results at the half's end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_abs_q <= {FTD_SEQ_MIN_W{1'b0}};
      crc_pass_q <= 1'b0;
      errors_q <= {FTD_SEQ_ERR_W{1'b0}};
      cap_q <= {FTD_ITER_W{1'b0}};
    end else if ((state == FTD_SEQ_HALF) && half_end) begin
      min_abs_q <= ftd_llr_min_abs;
      crc_pass_q <= ftd_llr_crc_pass;
      errors_q <= ftd_llr_errors;
      cap_q <= ftd_ctl_cap;
    end
  end

  // Copy slot of the frame being copied in
  // A queued frame keeps it until it becomes the engine's frame, since no
  // other frame is taken before then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftd_seq_copy_slot <= 1'b0;
    end else if (assign_frame) begin
      ftd_seq_copy_slot <= ftd_ctl_slot;
    end
  end

  // Decision banks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy <= {FTD_SEQ_BANKS{1'b0}};
      ftd_eng_next_bank <= 1'b0;
    end else begin
      if (assign_frame) begin
        ftd_eng_next_bank <= !ftd_eng_next_bank;
      end
      if (assign_frame && ftd_eng_next_bank) begin
        bank_busy[1] <= 1'b1;
      end else if (ftd_out_release && ftd_out_release_bank) begin
        bank_busy[1] <= 1'b0;
      end
      if (assign_frame && !ftd_eng_next_bank) begin
        bank_busy[0] <= 1'b1;
      end else if (ftd_out_release && !ftd_out_release_bank) begin
        bank_busy[0] <= 1'b0;
      end
    end
  end

  // Next frame during the last half
  // A frame taken while the last half still runs waits here with its bank
  // and bound, and becomes the engine's frame once the old one has left.
  // Its permutation stream restarts with the termination init, after the
  // flush at the old frame's end.
  generate
    if (OVERLAP) begin : g_radix4
      reg early_q;
      reg queued_q;
      reg queued_bank_q;
      reg [FTD_ITER_W-1:0] queued_bound_q;
      reg queued_loaded_q;
      reg restart_due_q;
      wire unused_half_done;

      // Offer once the last half has read its channel words
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          early_q <= 1'b0;
        end else if (state == FTD_SEQ_DONE) begin
          early_q <= 1'b0;
        end else if ((state == FTD_SEQ_HALF) && last_half && ftd_bm_read_done) begin
          early_q <= 1'b1;
        end
      end

      // Hold the frame taken early
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queued_q <= 1'b0;
          queued_bank_q <= 1'b0;
          queued_bound_q <= {FTD_ITER_W{1'b0}};
        end else if (assign_frame && (state != FTD_SEQ_IDLE)) begin
          queued_q <= 1'b1;
          queued_bank_q <= ftd_eng_next_bank;
          queued_bound_q <= ftd_ctl_bound;
        end else if (state == FTD_SEQ_IDLE) begin
          queued_q <= 1'b0;
        end
      end

      // Remember a copy-in that ends before the old frame has left
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queued_loaded_q <= 1'b0;
          restart_due_q   <= 1'b0;
        end else begin
          if (state == FTD_SEQ_COPY) begin
            queued_loaded_q <= 1'b0;
          end else if (queued_q && ftd_bm_load_done) begin
            queued_loaded_q <= 1'b1;
          end
          if (state == FTD_SEQ_IDLE) begin
            restart_due_q <= queued_q;
          end else if (state == FTD_SEQ_TERM) begin
            restart_due_q <= 1'b0;
          end
        end
      end

      assign early_offer = early_q;
      assign queued = queued_q;
      assign queued_bank = queued_bank_q;
      assign queued_bound = queued_bound_q;
      assign queued_loaded = queued_loaded_q;
      assign restart_due = restart_due_q;
      assign half_end = ftd_pi_xw_done;
      assign unused_half_done = ftd_llr_half_done;
    end else begin : g_radix2
      wire unused_radix4;

      assign early_offer = 1'b0;
      assign queued = 1'b0;
      assign queued_bank = 1'b0;
      assign queued_bound = {FTD_ITER_W{1'b0}};
      assign queued_loaded = 1'b0;
      assign restart_due = 1'b0;
      assign half_end = ftd_llr_half_done;
      assign unused_radix4 = ^{ftd_bm_read_done, ftd_pi_xw_done};
    end
  endgenerate

  // Offer the engine only once reset has ended
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // Offer the engine for its next frame
  assign ftd_eng_free = out_of_reset && ((state == FTD_SEQ_IDLE) || early_offer) && !queued &&
      !bank_busy[ftd_eng_next_bank];
  assign ftd_eng_idle = (state == FTD_SEQ_IDLE) && (bank_busy == {FTD_SEQ_BANKS{1'b0}});

endmodule
