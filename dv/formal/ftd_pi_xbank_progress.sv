// Pair progress bound

module ftd_pi_xbank_progress #(
    parameter int BOUND = 10
) (
    input logic clk,
    input logic rst_n,
    input logic moving,
    input logic take
);

  logic [4:0] wait_count;

  // Count the cycles in which the pair is due and not taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (!moving || take) begin
      wait_count <= '0;
    end else begin
      wait_count <= wait_count + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && moving) begin
      assert (wait_count < 5'(BOUND));
    end
  end

endmodule
