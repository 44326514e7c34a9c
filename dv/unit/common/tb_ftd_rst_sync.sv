// Reset synchronizer testbench

module tb_ftd_rst_sync;

  localparam int WATCHDOG_CYCLES = 2000;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;
  int unsigned errors;
  int unsigned cycle;

  ftd_rst_sync u_dut (
      .clk(clk),
      .rst_n_in(rst_n_in),
      .rst_n_out(rst_n_out)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "tb_ftd_rst_sync: watchdog expired after %0d cycles", cycle);
      end
    end
  end

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR tb_ftd_rst_sync at %0t: %s", $time, what);
  endtask

  // Assert between edges and expect the output low at once
  task automatic assert_reset(input int unsigned offset);
    #(offset);
    rst_n_in = 1'b0;
    #1;
    if (rst_n_out !== 1'b0) begin
      fail("output not asserted with the input");
    end
  endtask

  // Release between edges and expect the output high after two edges
  task automatic release_reset(input int unsigned hold_cycles);
    repeat (hold_cycles) @(posedge clk);
    #($urandom_range(8) + 1);
    rst_n_in = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n_out !== 1'b0) begin
      fail("output released on the first edge");
    end
    @(posedge clk);
    #1;
    if (rst_n_out !== 1'b1) begin
      fail("output not released on the second edge");
    end
  endtask

  initial begin
    errors   = 0;
    rst_n_in = 1'b0;
    #1;
    if (rst_n_out !== 1'b0) begin
      fail("output not asserted at start");
    end
    release_reset(3);

    for (int pulse = 0; pulse < 50; pulse++) begin
      repeat ($urandom_range(5)) @(posedge clk);
      assert_reset($urandom_range(8) + 1);
      release_reset($urandom_range(3));
    end

    // A pulse shorter than a clock period still resets
    @(posedge clk);
    #2 rst_n_in = 1'b0;
    #3 rst_n_in = 1'b1;
    #1;
    if (rst_n_out !== 1'b0) begin
      fail("short pulse not seen");
    end
    repeat (2) @(posedge clk);
    #1;
    if (rst_n_out !== 1'b1) begin
      fail("output not released after a short pulse");
    end

    if (errors != 0) begin
      $fatal(1, "tb_ftd_rst_sync: FAIL, %0d errors", errors);
    end
    $display("tb_ftd_rst_sync: PASS, 52 resets, %0d cycles", cycle);
    $finish;
  end

endmodule
