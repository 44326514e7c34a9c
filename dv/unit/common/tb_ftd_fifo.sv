// FIFO testbench

module tb_ftd_fifo;

  localparam int LANES = 5;
  localparam int DEPTHS[LANES] = '{1, 3, 4, 5, 16};
  localparam int PHASE_CYCLES = 2000;
  localparam int WATCHDOG_CYCLES = 40000;

  logic clk;
  logic rst_n;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned errors[LANES];
  int unsigned pushes[LANES];
  int unsigned pops[LANES];
  int unsigned full_cycles[LANES];
  int unsigned refused_pushes[LANES];
  int unsigned push_pops[LANES];
  int unsigned first_cycle_pushes[LANES];
  int unsigned cycle;

  // Lanes of different depth, width and count width
  tb_fifo_lane #(
      .WIDTH(8),
      .DEPTH(DEPTHS[0]),
      .COUNT_WIDTH(1)
  ) u_depth1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[0]),
      .pushes(pushes[0]),
      .pops(pops[0]),
      .full_cycles(full_cycles[0]),
      .refused_pushes(refused_pushes[0]),
      .push_pops(push_pops[0]),
      .first_cycle_pushes(first_cycle_pushes[0])
  );

  tb_fifo_lane #(
      .WIDTH(12),
      .DEPTH(DEPTHS[1]),
      .COUNT_WIDTH(2)
  ) u_depth3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[1]),
      .pushes(pushes[1]),
      .pops(pops[1]),
      .full_cycles(full_cycles[1]),
      .refused_pushes(refused_pushes[1]),
      .push_pops(push_pops[1]),
      .first_cycle_pushes(first_cycle_pushes[1])
  );

  tb_fifo_lane #(
      .WIDTH(16),
      .DEPTH(DEPTHS[2]),
      .COUNT_WIDTH(3)
  ) u_depth4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[2]),
      .pushes(pushes[2]),
      .pops(pops[2]),
      .full_cycles(full_cycles[2]),
      .refused_pushes(refused_pushes[2]),
      .push_pops(push_pops[2]),
      .first_cycle_pushes(first_cycle_pushes[2])
  );

  tb_fifo_lane #(
      .WIDTH(33),
      .DEPTH(DEPTHS[3]),
      .COUNT_WIDTH(3)
  ) u_depth5 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[3]),
      .pushes(pushes[3]),
      .pops(pops[3]),
      .full_cycles(full_cycles[3]),
      .refused_pushes(refused_pushes[3]),
      .push_pops(push_pops[3]),
      .first_cycle_pushes(first_cycle_pushes[3])
  );

  tb_fifo_lane #(
      .WIDTH(8),
      .DEPTH(DEPTHS[4]),
      .COUNT_WIDTH(5)
  ) u_depth16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .errors(errors[4]),
      .pushes(pushes[4]),
      .pops(pops[4]),
      .full_cycles(full_cycles[4]),
      .refused_pushes(refused_pushes[4]),
      .push_pops(push_pops[4]),
      .first_cycle_pushes(first_cycle_pushes[4])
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
        $fatal(1, "tb_ftd_fifo: watchdog expired after %0d cycles", cycle);
      end
    end
  end

  // Run one traffic phase
  task automatic run_phase(input int unsigned offer, input int unsigned accept);
    $display("tb_ftd_fifo: phase offer %0d%% accept %0d%%", offer, accept);
    in_percent  = offer;
    out_percent = accept;
    repeat (PHASE_CYCLES) @(posedge clk);
  endtask

  // Reset between clock edges, mid-traffic
  task automatic pulse_reset(input int unsigned cycles);
    $display("tb_ftd_fifo: reset for %0d cycles", cycles);
    #3 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned failed;

    rst_n = 1'b0;
    in_percent = 0;
    out_percent = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase(50, 50);
    run_phase(90, 20);
    run_phase(20, 90);
    pulse_reset(1);
    run_phase(100, 100);
    run_phase(100, 0);
    run_phase(0, 100);
    run_phase(100, 60);
    pulse_reset(4);
    run_phase(70, 70);

    failed = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      $display(
          "tb_ftd_fifo: lane %0d pushes %0d pops %0d full %0d refused %0d push+pop %0d first-cycle %0d errors %0d",
          lane, pushes[lane], pops[lane], full_cycles[lane], refused_pushes[lane], push_pops[lane],
          first_cycle_pushes[lane], errors[lane]);
      if (errors[lane] != 0) begin
        failed++;
      end else if (full_cycles[lane] == 0 || refused_pushes[lane] == 0 ||
                   (DEPTHS[lane] > 1 && push_pops[lane] == 0) || first_cycle_pushes[lane] < 3 ||
                   pops[lane] < 1000) begin
        $display("ERROR tb_ftd_fifo: lane %0d traffic did not reach every case", lane);
        failed++;
      end
    end

    if (failed != 0) begin
      $fatal(1, "tb_ftd_fifo: FAIL, %0d of %0d lanes", failed, LANES);
    end
    $display("tb_ftd_fifo: PASS, %0d lanes, %0d cycles", LANES, cycle);
    $finish;
  end

endmodule
