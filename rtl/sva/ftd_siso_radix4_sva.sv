// Radix-4 recursion unit checkers

module ftd_siso_radix4_sva #(
    parameter int STATES   = 16,
    parameter int METRIC_W = 12
) (
    input logic clk,
    input logic enable,
    input logic run_s3,
    input logic single_s3,
    input logic [STATES*METRIC_W-1:0] metrics,
    input logic [STATES*METRIC_W-1:0] next_mid_metrics,
    input logic [STATES*METRIC_W-1:0] next_metrics
);

  localparam int HALF_MODULUS = 1 << (METRIC_W - 1);

  // Spread of a modulo metric vector, taken relative to state 0
  function automatic int spread(input logic [STATES*METRIC_W-1:0] vector);
    logic [METRIC_W-1:0] difference;
    int relative;
    int low;
    int high;
    low  = 0;
    high = 0;
    for (int state = 1; state < STATES; state++) begin
      difference = vector[state*METRIC_W+:METRIC_W] - vector[METRIC_W-1:0];
      relative = int'($signed(difference));
      low = (relative < low) ? relative : low;
      high = (relative > high) ? relative : high;
    end
    return high - low;
  endfunction

  // Spread under half the modulus at every step
  // The intermediate vector is checked from the combinational output, because
  // the loop never registers it and a check of the start vector alone would
  // see only every second step.
  a_spread_start :
  assert property (@(posedge clk) enable && run_s3 |-> spread(metrics) < HALF_MODULUS);
  a_spread_mid :
  assert property (@(posedge clk) enable && run_s3 |-> spread(next_mid_metrics) < HALF_MODULUS);
  a_spread_next :
  assert property (@(posedge clk) enable && run_s3 && !single_s3 |-> spread(
      next_metrics
  ) < HALF_MODULUS);

endmodule

bind ftd_siso_unit_radix4 ftd_siso_radix4_sva u_radix4_sva (
    .clk(clk),
    .enable(enable),
    .run_s3(run_s3),
    .single_s3(single_s3),
    .metrics(metrics),
    .next_mid_metrics(next_mid_metrics),
    .next_metrics(next_metrics)
);
