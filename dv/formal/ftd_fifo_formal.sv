// FIFO proof

module ftd_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3,
    parameter int COUNT_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic out_ready,
    input logic pick
);

  logic in_ready;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  ftd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  // Hold reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
  end

  // Watch one transfer, chosen freely, and count the words ahead of it
  logic push;
  logic pop;
  logic [COUNT_WIDTH:0] occupancy;
  logic watch_armed;
  logic [COUNT_WIDTH-1:0] ahead;
  logic [WIDTH-1:0] watched_data;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
      watch_armed <= 1'b0;
      ahead <= '0;
    end else begin
      occupancy <= occupancy + (COUNT_WIDTH + 1)'(push) - (COUNT_WIDTH + 1)'(pop);
      if (!watch_armed && push && pick) begin
        watch_armed <= 1'b1;
        ahead <= count - COUNT_WIDTH'(pop);
      end else if (watch_armed && pop) begin
        if (ahead == '0) begin
          watch_armed <= 1'b0;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!watch_armed && push && pick) begin
      watched_data <= in_data;
    end
  end

  // Check occupancy, order and data
  always @(*) begin
    if (rst_n) begin
      assert (occupancy == (COUNT_WIDTH + 1)'(count));
      assert (int'(count) <= DEPTH);
      assert (in_ready == (int'(count) != DEPTH));
      assert (out_valid == (count != '0));
      if (watch_armed) begin
        assert (ahead < count);
      end
      if (watch_armed && pop && (ahead == '0)) begin
        assert (out_data == watched_data);
      end
    end
  end

  // Head holds while stalled
  logic was_holding = 1'b0;
  logic [WIDTH-1:0] held_data;

  always @(posedge clk) begin
    was_holding <= rst_n && out_valid && !out_ready;
    held_data   <= out_data;
    if (rst_n && was_holding) begin
      assert (out_valid && (out_data == held_data));
    end
  end

endmodule

// FIFO proof at three depths

module ftd_fifo_formal_top (
    input logic clk,
    input logic rst_n,
    input logic [2:0] in_valid,
    input logic [2:0] in_data,
    input logic [2:0] out_ready,
    input logic [2:0] pick
);

  ftd_fifo_formal #(
      .WIDTH(1),
      .DEPTH(1),
      .COUNT_WIDTH(1)
  ) u_depth1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[0]),
      .in_data(in_data[0]),
      .out_ready(out_ready[0]),
      .pick(pick[0])
  );

  ftd_fifo_formal #(
      .WIDTH(1),
      .DEPTH(3),
      .COUNT_WIDTH(2)
  ) u_depth3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[1]),
      .in_data(in_data[1]),
      .out_ready(out_ready[1]),
      .pick(pick[1])
  );

  ftd_fifo_formal #(
      .WIDTH(1),
      .DEPTH(4),
      .COUNT_WIDTH(3)
  ) u_depth4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[2]),
      .in_data(in_data[2]),
      .out_ready(out_ready[2]),
      .pick(pick[2])
  );

endmodule
