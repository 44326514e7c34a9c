// Seed store

module ftd_siso_seed (
    clk,
    rst_n,
    capture,
    capture_addr,
    capture_metrics,
    read_en,
    read_addr,
    start_kind,
    term_metrics,
    start_metrics
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire capture;
  input wire [FTD_SISO_SEED_ADDR_W-1:0] capture_addr;
  input wire [FTD_SM_VEC_W-1:0] capture_metrics;
  input wire read_en;
  input wire [FTD_SISO_SEED_ADDR_W-1:0] read_addr;
  input wire [FTD_SISO_KIND_W-1:0] start_kind;
  input wire [FTD_SM_VEC_W-1:0] term_metrics;
  output reg [FTD_SM_VEC_W-1:0] start_metrics;

  localparam integer COARSE_W = FTD_SM_W - FTD_SEED_SHIFT;
  localparam [COARSE_W-1:0] SEED_LIMIT = FTD_SISO_SEED_MAX[COARSE_W-1:0];

  reg [FTD_SM_VEC_W-1:0] held;
  reg [FTD_SISO_SEED_ADDR_W-1:0] held_addr;
  reg held_valid;
  reg [FTD_SM_VEC_W-1:0] relative_s2;
  reg [FTD_SM_W-1:0] best_s2;
  reg [FTD_SISO_SEED_ADDR_W-1:0] addr_s2;
  reg valid_s2;
  reg write_valid;
  reg [FTD_SISO_SEED_ADDR_W-1:0] write_addr;
  reg [FTD_SEED_VEC_W-1:0] write_data;
  wire [FTD_SEED_VEC_W-1:0] read_data;
  wire [FTD_SM_W-1:0] relative[0:FTD_STATES-1];

  // Sample the backward results every cycle
  // Captures can come in consecutive cycles when the last window is shorter
  // than four steps, so every stage takes a new vector each cycle. The first
  // stage has no enable, which keeps the capture strobe off 200 flops.
  always @(posedge clk) begin
    held <= capture_metrics;
    held_addr <= capture_addr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid  <= 1'b0;
      valid_s2    <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      held_valid  <= capture;
      valid_s2    <= held_valid;
      write_valid <= valid_s2;
    end
  end

  // Take every metric relative to state 0
  wire [FTD_SM_VEC_W-1:0] relative_vector;
  genvar state;
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_relative
      assign relative[state] = held[state*FTD_SM_W+:FTD_SM_W] - held[FTD_SM_W-1:0];
      assign relative_vector[state*FTD_SM_W+:FTD_SM_W] = relative[state];
    end
  endgenerate

  // Find the best state
  reg signed [FTD_SM_W-1:0] best_level[0:2*FTD_STATES-2];
  integer node;
  always @(*) begin
    for (node = 0; node < FTD_STATES; node = node + 1) begin
      best_level[FTD_STATES-1+node] = relative[node];
    end
    for (node = FTD_STATES - 2; node >= 0; node = node - 1) begin
      best_level[node] = (best_level[2*node+2] > best_level[2*node+1]) ?
          best_level[2*node+2] : best_level[2*node+1];
    end
  end

  always @(posedge clk) begin
    if (held_valid) begin
      relative_s2 <= relative_vector;
      best_s2 <= best_level[0];
      addr_s2 <= held_addr;
    end
    if (valid_s2) begin
      write_addr <= addr_s2;
    end
  end

  // Quantize the distance to the best state
  // The distance best - b(s) lies in 0 .. 4095, so the 12-bit wrap is exact.
  generate
    for (state = 0; state < FTD_STATES; state = state + 1) begin : g_quantize
      // verilator lint_off UNUSEDSIGNAL
      // The low bits fall below the seed resolution
      wire [FTD_SM_W-1:0] distance;
      // verilator lint_on UNUSEDSIGNAL
      wire [COARSE_W-1:0] coarse;
      wire saturated;

      assign distance  = best_s2 - relative_s2[state*FTD_SM_W+:FTD_SM_W];
      assign coarse    = distance[FTD_SM_W-1:FTD_SEED_SHIFT];
      assign saturated = (coarse >= SEED_LIMIT);

      always @(posedge clk) begin
        if (valid_s2) begin
          write_data[state*FTD_SEED_W+:FTD_SEED_W] <= saturated ?
              SEED_LIMIT[FTD_SEED_W-1:0] : coarse[FTD_SEED_W-1:0];
        end
      end
    end
  endgenerate

  // Store the seed
  ftd_ram_1r1w #(
      .WIDTH(FTD_SEED_VEC_W),
      .DEPTH(FTD_SISO_SEED_DEPTH),
      .ADDR_WIDTH(FTD_SISO_SEED_ADDR_W)
  ) u_store (
      .clk(clk),
      .re(read_en),
      .raddr(read_addr),
      .rdata(read_data),
      .we(write_valid),
      .waddr(write_addr),
      .wdata(write_data)
  );

  // Pick the start vector
  integer restore_state;
  always @(*) begin
    for (restore_state = 0; restore_state < FTD_STATES; restore_state = restore_state + 1) begin
      case (start_kind)
        FTD_SISO_KIND_TERM:
        start_metrics[restore_state*FTD_SM_W+:FTD_SM_W] =
            term_metrics[restore_state*FTD_SM_W+:FTD_SM_W];
        FTD_SISO_KIND_SEED:
        start_metrics[restore_state*FTD_SM_W+:FTD_SM_W] = {FTD_SM_W{1'b0}} -
            {{(FTD_SM_W - FTD_SEED_W - FTD_SEED_SHIFT) {1'b0}},
             read_data[restore_state*FTD_SEED_W+:FTD_SEED_W],
             {FTD_SEED_SHIFT{1'b0}}};
        default: start_metrics[restore_state*FTD_SM_W+:FTD_SM_W] = {FTD_SM_W{1'b0}};
      endcase
    end
  end

endmodule
