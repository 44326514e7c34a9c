// FIFO traffic lane

module tb_fifo_lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int COUNT_WIDTH = 3
) (
    input logic clk,
    input logic rst_n,
    input int unsigned in_percent,
    input int unsigned out_percent,
    output int unsigned errors,
    output int unsigned pushes,
    output int unsigned pops,
    output int unsigned full_cycles,
    output int unsigned refused_pushes,
    output int unsigned push_pops,
    output int unsigned first_cycle_pushes
);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;
  logic [WIDTH-1:0] queue[$];
  logic first_cycle;

  ftd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_dut (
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

  `include "tb_lane.svh"

  // Compare with the reference queue and update it
  task automatic check_cycle();
    if (out_valid !== (queue.size() != 0)) begin
      fail($sformatf("out_valid %b with %0d words queued", out_valid, queue.size()));
    end
    if (in_ready !== (queue.size() < DEPTH)) begin
      fail($sformatf("in_ready %b with %0d words queued", in_ready, queue.size()));
    end
    if (int'(count) != queue.size()) begin
      fail($sformatf("count %0d with %0d words queued", count, queue.size()));
    end
    if (out_valid && queue.size() != 0 && out_data !== queue[0]) begin
      fail($sformatf("head %h, expected %h", out_data, queue[0]));
    end

    if (queue.size() == DEPTH) begin
      full_cycles++;
    end
    if (in_valid && !in_ready) begin
      refused_pushes++;
    end
    if (in_valid && in_ready && out_valid && out_ready) begin
      push_pops++;
    end
    if (first_cycle && in_valid && in_ready) begin
      first_cycle_pushes++;
    end

    if (out_valid && out_ready && queue.size() != 0) begin
      void'(queue.pop_front());
      pops++;
    end
    if (in_valid && in_ready) begin
      queue.push_back(in_data);
      pushes++;
    end
  endtask

  // Drive random traffic, and offer a word in the first cycle after reset
  initial begin
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    refused_pushes = 0;
    push_pops = 0;
    first_cycle_pushes = 0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    first_cycle = 1'b0;

    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        queue.delete();
        in_valid  = 1'b0;
        out_ready = 1'b0;
        wait (rst_n);
        in_valid = 1'b1;
        in_data = random_word();
        out_ready = 1'b1;
        first_cycle = 1'b1;
      end else begin
        check_cycle();
        in_valid <= $urandom_range(99) < in_percent;
        in_data <= random_word();
        out_ready <= $urandom_range(99) < out_percent;
        first_cycle <= 1'b0;
      end
    end
  end

  // Check the outputs held in reset
  always @(negedge clk) begin
    if (!rst_n && (out_valid !== 1'b0 || in_ready !== 1'b1 || count != 0)) begin
      fail("outputs not idle in reset");
    end
  end

endmodule
