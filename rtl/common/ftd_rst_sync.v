// Reset synchronizer

module ftd_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg release_s0;
  reg release_s1;

  // Assert at once, release on the second edge
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      release_s0 <= 1'b0;
      release_s1 <= 1'b0;
    end else begin
      release_s0 <= 1'b1;
      release_s1 <= release_s0;
    end
  end

  assign rst_n_out = release_s1;

endmodule
