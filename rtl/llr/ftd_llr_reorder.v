// Decision reorder buffer

module ftd_llr_reorder #(
    parameter STEPS = 1
) (
    clk,
    rst_n,
    ftd_seq_half_start,
    ftd_llr_ro_in_valid,
    ftd_llr_ro_in_k,
    ftd_llr_ro_in_data,
    ftd_llr_ro_out_valid,
    ftd_llr_ro_out_data
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_seq_half_start;
  input wire ftd_llr_ro_in_valid;
  input wire [FTD_N_W-1:0] ftd_llr_ro_in_k;
  input wire [STEPS*FTD_LLR_RO_W-1:0] ftd_llr_ro_in_data;
  output wire ftd_llr_ro_out_valid;
  output wire [STEPS*FTD_LLR_RO_W-1:0] ftd_llr_ro_out_data;

  // An entry holds the decisions of one step or of one pair
  localparam integer STEP_BITS = (STEPS > 1) ? 1 : 0;
  localparam integer OFFSET_W = FTD_WIN_W - STEP_BITS;

  // Window parity picks the slot, and the slot is written top down
  wire write_slot;
  wire [OFFSET_W-1:0] write_offset;
  wire window_end;
  reg window_open;
  reg [OFFSET_W-1:0] slot_top[0:1];
  reg [1:0] slot_full;

  reg read_busy;
  reg read_slot;
  reg [OFFSET_W-1:0] read_next;
  wire read_start;
  wire read_fire;
  wire [OFFSET_W-1:0] read_offset;
  wire read_end;
  reg read_valid_s1;

  assign write_slot   = ftd_llr_ro_in_k[FTD_WIN_W];
  assign write_offset = ftd_llr_ro_in_k[FTD_WIN_W-1:STEP_BITS];
  assign window_end   = ftd_llr_ro_in_valid && (write_offset == {OFFSET_W{1'b0}});

  // Record the window length at its first step
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else if (ftd_seq_half_start) begin
      window_open <= 1'b0;
    end else if (ftd_llr_ro_in_valid) begin
      window_open <= !window_end;
    end
  end

  always @(posedge clk) begin
    if (ftd_llr_ro_in_valid && !window_open) begin
      slot_top[write_slot] <= write_offset;
    end
  end

  // Start reading in the cycle after the window ends
  // The next window of the same slot overwrites offset 63 one cycle after it
  // is read, so the read must not wait for a registered start.
  assign read_start = !read_busy && slot_full[read_slot];
  assign read_fire = read_busy || read_start;
  assign read_offset = read_busy ? read_next : {OFFSET_W{1'b0}};
  assign read_end = read_fire && (read_offset == slot_top[read_slot]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full <= 2'b00;
      read_busy <= 1'b0;
      read_slot <= 1'b0;
      read_next <= {OFFSET_W{1'b0}};
      read_valid_s1 <= 1'b0;
    end else if (ftd_seq_half_start) begin
      slot_full <= 2'b00;
      read_busy <= 1'b0;
      read_slot <= 1'b0;
      read_next <= {OFFSET_W{1'b0}};
      read_valid_s1 <= 1'b0;
    end else begin
      if (read_end) begin
        slot_full[read_slot] <= 1'b0;
      end
      if (window_end) begin
        slot_full[write_slot] <= 1'b1;
      end
      if (read_fire) begin
        read_busy <= !read_end;
        read_next <= read_offset + 1'b1;
      end
      if (read_end) begin
        read_slot <= !read_slot;
      end
      read_valid_s1 <= read_fire;
    end
  end

  ftd_ram_1r1w #(
      .WIDTH(STEPS * FTD_LLR_RO_W),
      .DEPTH(FTD_LLR_RO_DEPTH / STEPS),
      .ADDR_WIDTH(FTD_LLR_RO_ADDR_W - STEP_BITS)
  ) u_buffer (
      .clk(clk),
      .re(read_fire),
      .raddr({read_slot, read_offset}),
      .rdata(ftd_llr_ro_out_data),
      .we(ftd_llr_ro_in_valid),
      .waddr({write_slot, write_offset}),
      .wdata(ftd_llr_ro_in_data)
  );

  assign ftd_llr_ro_out_valid = read_valid_s1;

endmodule
