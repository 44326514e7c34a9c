// Output stage proof

module ftd_out_formal (
    input logic clk,
    input logic rst_n,
    input logic ctx_valid,
    input logic ctx_bank,
    input logic drop_valid,
    input logic done,
    input logic done_bank,
    input logic done_table,
    input logic done_slot,
    input logic [31:0] dec_data,
    input logic tready
);

  localparam int RUN_W = 17;
  localparam int RECORD_MAX = 2;
  localparam logic [RUN_W-1:0] RUN_FULL = {RUN_W{1'b1}};
  localparam logic [13:0] N0 = 14'd40;
  localparam logic [13:0] N1 = 14'd8;

  // Sequence numbers are compared in their low bits. The bounded depth hands
  // over far fewer frames than these bits can count, so they never wrap.
  localparam int SEQ_CHECK_W = 8;

  // Only the watched frame has time bit 0 set, which identifies its record
  logic [63:0] mark_time;
  logic [ 3:0] done_reason;

  assign mark_time   = {63'd0, handed == watched};
  assign done_reason = done_table ? 4'd5 : 4'd0;

  logic [9:0] dec_addr;
  logic dec_bank;
  logic release_pulse;
  logic release_bank;
  logic tvalid;
  logic [31:0] tdata;
  logic tlast;
  logic [31:0] out_seq;
  logic frame_left;
  logic [5:0] frame_iter;
  logic frame_slot;
  logic crc_fail;
  logic drop_left;
  logic [15:0] drop_count;
  logic out_idle;

  ftd_out #(
      .ENGINES(1),
      .RUN_W(RUN_W),
      .RECORD_MAX(RECORD_MAX)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n({N1, N0}),
      .ftd_ctl_ctx_valid(ctx_valid),
      .ftd_ctl_ctx_engine(1'b1),
      .ftd_ctl_ctx_bank(ctx_bank),
      .ftd_ctl_ctx_time(mark_time),
      .ftd_ctl_ctx_snr(16'd0),
      .ftd_ctl_ctx_slip(8'd0),
      .ftd_ctl_ctx_flags(8'd0),
      .ftd_ring_drop_valid(drop_valid),
      .ftd_ring_drop_time(mark_time),
      .ftd_eng_done(done),
      .ftd_eng_done_bank(done_bank),
      .ftd_eng_done_iter(6'd1),
      .ftd_eng_done_bound(6'd2),
      .ftd_eng_done_reason(done_reason),
      .ftd_eng_done_crc(2'd0),
      .ftd_eng_done_errors(16'd0),
      .ftd_eng_done_slot(done_slot),
      .ftd_out_dec_addr(dec_addr),
      .ftd_out_dec_bank(dec_bank),
      .ftd_eng_dec_data(dec_data),
      .ftd_out_release(release_pulse),
      .ftd_out_release_bank(release_bank),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata(tdata),
      .m_axis_tlast(tlast),
      .ftd_out_seq(out_seq),
      .ftd_out_frame_left(frame_left),
      .ftd_out_frame_iter(frame_iter),
      .ftd_out_frame_slot(frame_slot),
      .ftd_out_crc_fail(crc_fail),
      .ftd_out_drop_left(drop_left),
      .ftd_out_drop_count(drop_count),
      .ftd_out_idle(out_idle)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Watched sequence number
  (* anyconst *) logic [SEQ_CHECK_W-1:0] watched;

  logic [SEQ_CHECK_W-1:0] handed;
  logic [1:0] held;
  logic [1:0] finished;
  logic [RUN_W-1:0] drops_in_row;
  logic watched_handed;
  logic watched_drop;
  logic watched_seen;
  logic watched_bank;
  logic watched_done;
  logic watched_slot;

  // Engines and ring keep to their side of the interface
  always @(*) begin
    if (!rst_n) begin
      assume (!ctx_valid && !drop_valid && !done);
    end
    assume (!(ctx_valid && drop_valid));
    if (ctx_valid) begin
      assume (!held[ctx_bank]);
    end
    if (done) begin
      assume (held[done_bank] && !finished[done_bank]);
    end
    if (drop_valid) begin
      assume (drops_in_row != RUN_FULL);
    end
  end

  // Number the frames handed over
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed <= '0;
      held <= 2'b00;
      finished <= 2'b00;
      drops_in_row <= '0;
      watched_handed <= 1'b0;
      watched_drop <= 1'b0;
      watched_bank <= 1'b0;
      watched_done <= 1'b0;
      watched_slot <= 1'b0;
    end else begin
      if (ctx_valid || drop_valid) begin
        handed <= handed + 1'b1;
      end
      if (ctx_valid || drop_valid) begin
        if (handed == watched) begin
          watched_handed <= 1'b1;
          watched_drop   <= drop_valid;
          watched_bank   <= ctx_bank;
        end
      end
      drops_in_row <= ctx_valid ? '0 : drops_in_row + RUN_W'(drop_valid);
      if (done && watched_handed && !watched_drop && !watched_done && (done_bank == watched_bank)) begin
        watched_done <= 1'b1;
        watched_slot <= done_slot;
      end
      for (int bank = 0; bank < 2; bank++) begin
        if (release_pulse && (release_bank == bank[0])) begin
          held[bank] <= 1'b0;
          finished[bank] <= 1'b0;
        end
        if (ctx_valid && (ctx_bank == bank[0])) begin
          held[bank] <= 1'b1;
        end
        if (done && (done_bank == bank[0])) begin
          finished[bank] <= 1'b1;
        end
      end
    end
  end

  // Parse the egress
  logic record_watched;
  logic beat;
  logic [8:0] word_index;
  logic record_drop;
  logic [15:0] record_count;
  logic [SEQ_CHECK_W-1:0] record_seq;
  logic [SEQ_CHECK_W-1:0] expected_seq;
  logic [SEQ_CHECK_W-1:0] seq_word;
  logic [SEQ_CHECK_W-1:0] span;
  logic covers_watched;

  assign beat = tvalid && tready;
  assign seq_word = tdata[SEQ_CHECK_W-1:0];
  assign span = record_drop ? record_count[SEQ_CHECK_W-1:0] : SEQ_CHECK_W'(1);
  assign covers_watched = (watched - seq_word) < span;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index   <= 9'd0;
      record_drop  <= 1'b0;
      record_count <= 16'd0;
      record_seq   <= '0;
      expected_seq <= '0;
      watched_seen <= 1'b0;
      record_watched <= 1'b0;
    end else if (beat) begin
      word_index <= tlast ? 9'd0 : word_index + 9'd1;
      if (word_index == 9'd0) begin
        record_drop  <= tdata[31:28] == 4'd2;
        record_count <= tdata[15:0];
      end
      if (word_index == 9'd1) begin
        record_seq   <= seq_word;
        expected_seq <= seq_word + span;
        record_watched <= !record_drop && (seq_word == watched);
        if (covers_watched) begin
          watched_seen <= 1'b1;
        end
      end
    end
  end

  // Check the records
  always @(posedge clk) begin
    if (rst_n && beat && (word_index == 9'd0)) begin
      assert ((tdata[31:28] == 4'd1) ||
              ((tdata[31:28] == 4'd2) && (tdata[15:0] != 16'd0) && (tdata[15:0] <= 16'(RECORD_MAX))));
    end
    if (rst_n && beat && (word_index == 9'd1)) begin
      assert (seq_word == expected_seq);
      if (covers_watched) begin
        assert (watched_handed && !watched_seen && (watched_drop == record_drop));
      end
    end
    if (rst_n && beat && (word_index == 9'd2) && !record_drop) begin
      assert (tdata[0] == (record_seq == watched));
    end

    // The watched record carries the slot and N of its result
    if (rst_n && beat && (word_index == 9'd1) && !record_drop && (seq_word == watched)) begin
      assert (watched_done);
    end
    if (rst_n && beat && (word_index == 9'd5) && record_watched) begin
      assert (tdata[2] == watched_slot);
    end
    if (rst_n && beat && (word_index == 9'd6) && record_watched) begin
      assert (tlast == watched_slot);
    end
    if (rst_n && out_idle && !ctx_valid && !drop_valid) begin
      assert (expected_seq == handed);
      assert (!watched_handed || watched_seen);
    end
  end

  // Reach a whole frame record and a split run
  logic last_full_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_full_drop <= 1'b0;
    end else if (beat && (word_index == 9'd1)) begin
      last_full_drop <= record_drop && (record_count == 16'(RECORD_MAX));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (beat && tlast && !record_drop && (word_index == 9'd7));
      cover (beat && (word_index == 9'd1) && record_drop && last_full_drop);
    end
  end

  // Egress holds under backpressure
  logic held_beat = 1'b0;
  logic [32:0] held_word;

  always @(posedge clk) begin
    held_beat <= rst_n && tvalid && !tready;
    held_word <= {tlast, tdata};
    if (rst_n && held_beat) begin
      assert (tvalid && ({tlast, tdata} == held_word));
    end
  end

endmodule
