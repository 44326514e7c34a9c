// RAM wrapper testbench

module tb_ftd_ram;

  localparam int SP_LANES = 9;
  localparam int TP_LANES = 35;
  localparam int RAW_MIN = 100;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int REACH_BITS = 11;
  localparam string REACH_NAMES[REACH_BITS] = '{
      "fold 64",
      "extra row",
      "depth tail",
      "split depth tail",
      "width tail",
      "flops only",
      "single-port macro",
      "nested tail on macros",
      "three levels",
      "four levels",
      "registered write over a nested tail"
  };

`ifdef FTD_ASAP7_MACROS
  localparam bit MACRO_TILING = 1'b1;
`else
  localparam bit MACRO_TILING = 1'b0;
`endif

  logic clk;
  logic sp_done[SP_LANES];
  int unsigned sp_errors[SP_LANES];
  int unsigned sp_reads[SP_LANES];
  int unsigned sp_holds[SP_LANES];
  logic [REACH_BITS-1:0] sp_reached[SP_LANES];
  logic tp_done[TP_LANES];
  int unsigned tp_errors[TP_LANES];
  int unsigned tp_reads[TP_LANES];
  int unsigned tp_holds[TP_LANES];
  int unsigned tp_collisions[TP_LANES];
  int unsigned tp_raw[TP_LANES][3];
  logic [REACH_BITS-1:0] tp_reached[TP_LANES];
  int unsigned cycle;

  // Channel RAM
  tb_ram_sp_lane #(
      .WIDTH(48),
      .DEPTH(6690),
      .ADDR_WIDTH(13)
  ) u_sp0 (
      .clk(clk),
      .done(sp_done[0]),
      .errors(sp_errors[0]),
      .reads_checked(sp_reads[0]),
      .holds_checked(sp_holds[0]),
      .reached(sp_reached[0])
  );

  // Permutation RAM
  tb_ram_sp_lane #(
      .WIDTH(120),
      .DEPTH(1115),
      .ADDR_WIDTH(11)
  ) u_sp1 (
      .clk(clk),
      .done(sp_done[1]),
      .errors(sp_errors[1]),
      .reads_checked(sp_reads[1]),
      .holds_checked(sp_holds[1]),
      .reached(sp_reached[1])
  );

  // Deep 39-bit
  tb_ram_sp_lane #(
      .WIDTH(39),
      .DEPTH(2053),
      .ADDR_WIDTH(12)
  ) u_sp2 (
      .clk(clk),
      .done(sp_done[2]),
      .errors(sp_errors[2]),
      .reads_checked(sp_reads[2]),
      .holds_checked(sp_holds[2]),
      .reached(sp_reached[2])
  );

  // Narrow 30-bit
  tb_ram_sp_lane #(
      .WIDTH(30),
      .DEPTH(300),
      .ADDR_WIDTH(9)
  ) u_sp3 (
      .clk(clk),
      .done(sp_done[3]),
      .errors(sp_errors[3]),
      .reads_checked(sp_reads[3]),
      .holds_checked(sp_holds[3]),
      .reached(sp_reached[3])
  );

  // Just over flop limit
  tb_ram_sp_lane #(
      .WIDTH(8),
      .DEPTH(513),
      .ADDR_WIDTH(10)
  ) u_sp4 (
      .clk(clk),
      .done(sp_done[4]),
      .errors(sp_errors[4]),
      .reads_checked(sp_reads[4]),
      .holds_checked(sp_holds[4]),
      .reached(sp_reached[4])
  );

  // At flop limit
  tb_ram_sp_lane #(
      .WIDTH(8),
      .DEPTH(512),
      .ADDR_WIDTH(9)
  ) u_sp5 (
      .clk(clk),
      .done(sp_done[5]),
      .errors(sp_errors[5]),
      .reads_checked(sp_reads[5]),
      .holds_checked(sp_holds[5]),
      .reached(sp_reached[5])
  );

  // Flops
  tb_ram_sp_lane #(
      .WIDTH(39),
      .DEPTH(100),
      .ADDR_WIDTH(7)
  ) u_sp6 (
      .clk(clk),
      .done(sp_done[6]),
      .errors(sp_errors[6]),
      .reads_checked(sp_reads[6]),
      .holds_checked(sp_holds[6]),
      .reached(sp_reached[6])
  );

  // Wide single-port words past whole rows
  tb_ram_sp_lane #(
      .WIDTH(128),
      .DEPTH(300),
      .ADDR_WIDTH(9)
  ) u_sp7 (
      .clk(clk),
      .done(sp_done[7]),
      .errors(sp_errors[7]),
      .reads_checked(sp_reads[7]),
      .holds_checked(sp_holds[7]),
      .reached(sp_reached[7])
  );

  // Radix-4 channel bank
  tb_ram_sp_lane #(
      .WIDTH(48),
      .DEPTH(3345),
      .ADDR_WIDTH(12)
  ) u_sp8 (
      .clk(clk),
      .done(sp_done[8]),
      .errors(sp_errors[8]),
      .reads_checked(sp_reads[8]),
      .holds_checked(sp_holds[8]),
      .reached(sp_reached[8])
  );

  // Ring
  tb_ram_1r1w_lane #(
      .WIDTH(48),
      .DEPTH(13690),
      .ADDR_WIDTH(14)
  ) u_tp0 (
      .clk(clk),
      .done(tp_done[0]),
      .errors(tp_errors[0]),
      .reads_checked(tp_reads[0]),
      .holds_checked(tp_holds[0]),
      .collisions(tp_collisions[0]),
      .raw_checked(tp_raw[0]),
      .reached(tp_reached[0])
  );

  // Extrinsic RAM
  tb_ram_1r1w_lane #(
      .WIDTH(7),
      .DEPTH(8920),
      .ADDR_WIDTH(14)
  ) u_tp1 (
      .clk(clk),
      .done(tp_done[1]),
      .errors(tp_errors[1]),
      .reads_checked(tp_reads[1]),
      .holds_checked(tp_holds[1]),
      .collisions(tp_collisions[1]),
      .raw_checked(tp_raw[1]),
      .reached(tp_reached[1])
  );

  // Decision RAM
  tb_ram_1r1w_lane #(
      .WIDTH(32),
      .DEPTH(558),
      .ADDR_WIDTH(10)
  ) u_tp2 (
      .clk(clk),
      .done(tp_done[2]),
      .errors(tp_errors[2]),
      .reads_checked(tp_reads[2]),
      .holds_checked(tp_holds[2]),
      .collisions(tp_collisions[2]),
      .raw_checked(tp_raw[2]),
      .reached(tp_reached[2])
  );

  // Alpha buffer
  tb_ram_1r1w_lane #(
      .WIDTH(192),
      .DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_tp3 (
      .clk(clk),
      .done(tp_done[3]),
      .errors(tp_errors[3]),
      .reads_checked(tp_reads[3]),
      .holds_checked(tp_holds[3]),
      .collisions(tp_collisions[3]),
      .raw_checked(tp_raw[3]),
      .reached(tp_reached[3])
  );

  // Seed store
  tb_ram_1r1w_lane #(
      .WIDTH(64),
      .DEPTH(278),
      .ADDR_WIDTH(9)
  ) u_tp4 (
      .clk(clk),
      .done(tp_done[4]),
      .errors(tp_errors[4]),
      .reads_checked(tp_reads[4]),
      .holds_checked(tp_holds[4]),
      .collisions(tp_collisions[4]),
      .raw_checked(tp_raw[4]),
      .reached(tp_reached[4])
  );

  // Shallow wide
  tb_ram_1r1w_lane #(
      .WIDTH(138),
      .DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_tp5 (
      .clk(clk),
      .done(tp_done[5]),
      .errors(tp_errors[5]),
      .reads_checked(tp_reads[5]),
      .holds_checked(tp_holds[5]),
      .collisions(tp_collisions[5]),
      .raw_checked(tp_raw[5]),
      .reached(tp_reached[5])
  );

  // One macro
  tb_ram_1r1w_lane #(
      .WIDTH(46),
      .DEPTH(100),
      .ADDR_WIDTH(7)
  ) u_tp6 (
      .clk(clk),
      .done(tp_done[6]),
      .errors(tp_errors[6]),
      .reads_checked(tp_reads[6]),
      .holds_checked(tp_holds[6]),
      .collisions(tp_collisions[6]),
      .raw_checked(tp_raw[6]),
      .reached(tp_reached[6])
  );

  // Fold by eight
  tb_ram_1r1w_lane #(
      .WIDTH(5),
      .DEPTH(1000),
      .ADDR_WIDTH(10)
  ) u_tp7 (
      .clk(clk),
      .done(tp_done[7]),
      .errors(tp_errors[7]),
      .reads_checked(tp_reads[7]),
      .holds_checked(tp_holds[7]),
      .collisions(tp_collisions[7]),
      .raw_checked(tp_raw[7]),
      .reached(tp_reached[7])
  );

  // Input buffer bank
  tb_ram_1r1w_lane #(
      .WIDTH(39),
      .DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_tp8 (
      .clk(clk),
      .done(tp_done[8]),
      .errors(tp_errors[8]),
      .reads_checked(tp_reads[8]),
      .holds_checked(tp_holds[8]),
      .collisions(tp_collisions[8]),
      .raw_checked(tp_raw[8]),
      .reached(tp_reached[8])
  );

  // Reorder buffer
  tb_ram_1r1w_lane #(
      .WIDTH(5),
      .DEPTH(128),
      .ADDR_WIDTH(7)
  ) u_tp9 (
      .clk(clk),
      .done(tp_done[9]),
      .errors(tp_errors[9]),
      .reads_checked(tp_reads[9]),
      .holds_checked(tp_holds[9]),
      .collisions(tp_collisions[9]),
      .raw_checked(tp_raw[9]),
      .reached(tp_reached[9])
  );

  // Ring with the registered write port
  tb_ram_1r1w_lane #(
      .WIDTH(48),
      .DEPTH(13690),
      .ADDR_WIDTH(14),
      .WRITE_STAGE(1)
  ) u_tp10 (
      .clk(clk),
      .done(tp_done[10]),
      .errors(tp_errors[10]),
      .reads_checked(tp_reads[10]),
      .holds_checked(tp_holds[10]),
      .collisions(tp_collisions[10]),
      .raw_checked(tp_raw[10]),
      .reached(tp_reached[10])
  );

  // Fold by eight, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(5),
      .DEPTH(1000),
      .ADDR_WIDTH(10),
      .WRITE_STAGE(1)
  ) u_tp11 (
      .clk(clk),
      .done(tp_done[11]),
      .errors(tp_errors[11]),
      .reads_checked(tp_reads[11]),
      .holds_checked(tp_holds[11]),
      .collisions(tp_collisions[11]),
      .raw_checked(tp_raw[11]),
      .reached(tp_reached[11])
  );

  // One macro, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(46),
      .DEPTH(100),
      .ADDR_WIDTH(7),
      .WRITE_STAGE(1)
  ) u_tp12 (
      .clk(clk),
      .done(tp_done[12]),
      .errors(tp_errors[12]),
      .reads_checked(tp_reads[12]),
      .holds_checked(tp_holds[12]),
      .collisions(tp_collisions[12]),
      .raw_checked(tp_raw[12]),
      .reached(tp_reached[12])
  );

  // Shallow wide, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(138),
      .DEPTH(32),
      .ADDR_WIDTH(5),
      .WRITE_STAGE(1)
  ) u_tp13 (
      .clk(clk),
      .done(tp_done[13]),
      .errors(tp_errors[13]),
      .reads_checked(tp_reads[13]),
      .holds_checked(tp_holds[13]),
      .collisions(tp_collisions[13]),
      .raw_checked(tp_raw[13]),
      .reached(tp_reached[13])
  );

  // Input buffer bank, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(39),
      .DEPTH(64),
      .ADDR_WIDTH(6),
      .WRITE_STAGE(1)
  ) u_tp14 (
      .clk(clk),
      .done(tp_done[14]),
      .errors(tp_errors[14]),
      .reads_checked(tp_reads[14]),
      .holds_checked(tp_holds[14]),
      .collisions(tp_collisions[14]),
      .raw_checked(tp_raw[14]),
      .reached(tp_reached[14])
  );

  // Flops, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(8),
      .DEPTH(16),
      .ADDR_WIDTH(4),
      .WRITE_STAGE(1)
  ) u_tp15 (
      .clk(clk),
      .done(tp_done[15]),
      .errors(tp_errors[15]),
      .reads_checked(tp_reads[15]),
      .holds_checked(tp_holds[15]),
      .collisions(tp_collisions[15]),
      .raw_checked(tp_raw[15]),
      .reached(tp_reached[15])
  );

  // Radix-4 ring, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(96),
      .DEPTH(6845),
      .ADDR_WIDTH(13),
      .WRITE_STAGE(1)
  ) u_tp16 (
      .clk(clk),
      .done(tp_done[16]),
      .errors(tp_errors[16]),
      .reads_checked(tp_reads[16]),
      .holds_checked(tp_holds[16]),
      .collisions(tp_collisions[16]),
      .raw_checked(tp_raw[16]),
      .reached(tp_reached[16])
  );

  // Radix-4 channel bank
  tb_ram_1r1w_lane #(
      .WIDTH(48),
      .DEPTH(3345),
      .ADDR_WIDTH(12)
  ) u_tp17 (
      .clk(clk),
      .done(tp_done[17]),
      .errors(tp_errors[17]),
      .reads_checked(tp_reads[17]),
      .holds_checked(tp_holds[17]),
      .collisions(tp_collisions[17]),
      .raw_checked(tp_raw[17]),
      .reached(tp_reached[17])
  );

  // Radix-4 extrinsic bank
  tb_ram_1r1w_lane #(
      .WIDTH(7),
      .DEPTH(2230),
      .ADDR_WIDTH(12)
  ) u_tp18 (
      .clk(clk),
      .done(tp_done[18]),
      .errors(tp_errors[18]),
      .reads_checked(tp_reads[18]),
      .holds_checked(tp_holds[18]),
      .collisions(tp_collisions[18]),
      .raw_checked(tp_raw[18]),
      .reached(tp_reached[18])
  );

  // Decision bank
  tb_ram_1r1w_lane #(
      .WIDTH(32),
      .DEPTH(279),
      .ADDR_WIDTH(9)
  ) u_tp19 (
      .clk(clk),
      .done(tp_done[19]),
      .errors(tp_errors[19]),
      .reads_checked(tp_reads[19]),
      .holds_checked(tp_holds[19]),
      .collisions(tp_collisions[19]),
      .raw_checked(tp_raw[19]),
      .reached(tp_reached[19])
  );

  // Radix-4 alpha buffer
  tb_ram_1r1w_lane #(
      .WIDTH(384),
      .DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_tp20 (
      .clk(clk),
      .done(tp_done[20]),
      .errors(tp_errors[20]),
      .reads_checked(tp_reads[20]),
      .holds_checked(tp_holds[20]),
      .collisions(tp_collisions[20]),
      .raw_checked(tp_raw[20]),
      .reached(tp_reached[20])
  );

  // Radix-4 input buffer bank
  tb_ram_1r1w_lane #(
      .WIDTH(78),
      .DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_tp21 (
      .clk(clk),
      .done(tp_done[21]),
      .errors(tp_errors[21]),
      .reads_checked(tp_reads[21]),
      .holds_checked(tp_holds[21]),
      .collisions(tp_collisions[21]),
      .raw_checked(tp_raw[21]),
      .reached(tp_reached[21])
  );

  // Radix-4 reorder buffer
  tb_ram_1r1w_lane #(
      .WIDTH(10),
      .DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_tp22 (
      .clk(clk),
      .done(tp_done[22]),
      .errors(tp_errors[22]),
      .reads_checked(tp_reads[22]),
      .holds_checked(tp_holds[22]),
      .collisions(tp_collisions[22]),
      .raw_checked(tp_raw[22]),
      .reached(tp_reached[22])
  );

  // Radix-4 input buffer bank, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(78),
      .DEPTH(32),
      .ADDR_WIDTH(5),
      .WRITE_STAGE(1)
  ) u_tp23 (
      .clk(clk),
      .done(tp_done[23]),
      .errors(tp_errors[23]),
      .reads_checked(tp_reads[23]),
      .holds_checked(tp_holds[23]),
      .collisions(tp_collisions[23]),
      .raw_checked(tp_raw[23]),
      .reached(tp_reached[23])
  );

  // Width and depth tails, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(65),
      .DEPTH(100),
      .ADDR_WIDTH(7),
      .WRITE_STAGE(1)
  ) u_tp24 (
      .clk(clk),
      .done(tp_done[24]),
      .errors(tp_errors[24]),
      .reads_checked(tp_reads[24]),
      .holds_checked(tp_holds[24]),
      .collisions(tp_collisions[24]),
      .raw_checked(tp_raw[24]),
      .reached(tp_reached[24])
  );

  // Width and depth tails
  tb_ram_1r1w_lane #(
      .WIDTH(65),
      .DEPTH(100),
      .ADDR_WIDTH(7)
  ) u_tp25 (
      .clk(clk),
      .done(tp_done[25]),
      .errors(tp_errors[25]),
      .reads_checked(tp_reads[25]),
      .holds_checked(tp_holds[25]),
      .collisions(tp_collisions[25]),
      .raw_checked(tp_raw[25]),
      .reached(tp_reached[25])
  );

  // One-word depth tail after an extra row at fold 64, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(1),
      .DEPTH(4097),
      .ADDR_WIDTH(13),
      .WRITE_STAGE(1)
  ) u_tp26 (
      .clk(clk),
      .done(tp_done[26]),
      .errors(tp_errors[26]),
      .reads_checked(tp_reads[26]),
      .holds_checked(tp_holds[26]),
      .collisions(tp_collisions[26]),
      .raw_checked(tp_raw[26]),
      .reached(tp_reached[26])
  );

  // Channel RAM shape on both ports
  tb_ram_1r1w_lane #(
      .WIDTH(48),
      .DEPTH(6690),
      .ADDR_WIDTH(13)
  ) u_tp27 (
      .clk(clk),
      .done(tp_done[27]),
      .errors(tp_errors[27]),
      .reads_checked(tp_reads[27]),
      .holds_checked(tp_holds[27]),
      .collisions(tp_collisions[27]),
      .raw_checked(tp_raw[27]),
      .reached(tp_reached[27])
  );

  // Channel RAM shape, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(48),
      .DEPTH(6690),
      .ADDR_WIDTH(13),
      .WRITE_STAGE(1)
  ) u_tp28 (
      .clk(clk),
      .done(tp_done[28]),
      .errors(tp_errors[28]),
      .reads_checked(tp_reads[28]),
      .holds_checked(tp_holds[28]),
      .collisions(tp_collisions[28]),
      .raw_checked(tp_raw[28]),
      .reached(tp_reached[28])
  );

  // Permutation RAM shape on both ports
  tb_ram_1r1w_lane #(
      .WIDTH(120),
      .DEPTH(1115),
      .ADDR_WIDTH(11)
  ) u_tp29 (
      .clk(clk),
      .done(tp_done[29]),
      .errors(tp_errors[29]),
      .reads_checked(tp_reads[29]),
      .holds_checked(tp_holds[29]),
      .collisions(tp_collisions[29]),
      .raw_checked(tp_raw[29]),
      .reached(tp_reached[29])
  );

  // Permutation RAM shape, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(120),
      .DEPTH(1115),
      .ADDR_WIDTH(11),
      .WRITE_STAGE(1)
  ) u_tp30 (
      .clk(clk),
      .done(tp_done[30]),
      .errors(tp_errors[30]),
      .reads_checked(tp_reads[30]),
      .holds_checked(tp_holds[30]),
      .collisions(tp_collisions[30]),
      .raw_checked(tp_raw[30]),
      .reached(tp_reached[30])
  );

  // Three levels with width tails and a one-word last level, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(65),
      .DEPTH(289),
      .ADDR_WIDTH(9),
      .WRITE_STAGE(1)
  ) u_tp31 (
      .clk(clk),
      .done(tp_done[31]),
      .errors(tp_errors[31]),
      .reads_checked(tp_reads[31]),
      .holds_checked(tp_holds[31]),
      .collisions(tp_collisions[31]),
      .raw_checked(tp_raw[31]),
      .reached(tp_reached[31])
  );

  // Four levels with width tails
  tb_ram_1r1w_lane #(
      .WIDTH(65),
      .DEPTH(4451),
      .ADDR_WIDTH(13)
  ) u_tp32 (
      .clk(clk),
      .done(tp_done[32]),
      .errors(tp_errors[32]),
      .reads_checked(tp_reads[32]),
      .holds_checked(tp_holds[32]),
      .collisions(tp_collisions[32]),
      .raw_checked(tp_raw[32]),
      .reached(tp_reached[32])
  );

  // Four levels from fold 32, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(78),
      .DEPTH(2224),
      .ADDR_WIDTH(12),
      .WRITE_STAGE(1)
  ) u_tp33 (
      .clk(clk),
      .done(tp_done[33]),
      .errors(tp_errors[33]),
      .reads_checked(tp_reads[33]),
      .holds_checked(tp_holds[33]),
      .collisions(tp_collisions[33]),
      .raw_checked(tp_raw[33]),
      .reached(tp_reached[33])
  );

  // Four levels with a one-word last level, registered write
  tb_ram_1r1w_lane #(
      .WIDTH(39),
      .DEPTH(4417),
      .ADDR_WIDTH(13),
      .WRITE_STAGE(1)
  ) u_tp34 (
      .clk(clk),
      .done(tp_done[34]),
      .errors(tp_errors[34]),
      .reads_checked(tp_reads[34]),
      .holds_checked(tp_holds[34]),
      .collisions(tp_collisions[34]),
      .raw_checked(tp_raw[34]),
      .reached(tp_reached[34])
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
        $fatal(1, "tb_ftd_ram: watchdog expired after %0d cycles", cycle);
      end
    end
  end

  // Count finished lanes
  function automatic int lanes_done();
    int total;
    total = 0;
    for (int lane = 0; lane < SP_LANES; lane++) begin
      total += int'(sp_done[lane]);
    end
    for (int lane = 0; lane < TP_LANES; lane++) begin
      total += int'(tp_done[lane]);
    end
    return total;
  endfunction

  initial begin
    int unsigned failed;
    int finished;

`ifdef FTD_ASAP7_MACROS
    $display("tb_ftd_ram: wrappers built on macro models");
`else
    $display("tb_ftd_ram: wrappers built on behavioral arrays");
`endif

    finished = 0;
    while (finished < SP_LANES + TP_LANES) begin
      repeat (5000) @(posedge clk);
      finished = lanes_done();
      $display("tb_ftd_ram: cycle %0d, %0d of %0d lanes finished", cycle, finished,
               SP_LANES + TP_LANES);
    end

    // Collect the level watchers, then let each lane check its own
    tb_ram_watch_pkg::collect = 1'b1;
    #1;
    tb_ram_watch_pkg::collected = 1'b1;
    #1;

    failed = 0;
    for (int lane = 0; lane < SP_LANES; lane++) begin
      $display("tb_ftd_ram: single-port lane %0d reads %0d holds %0d errors %0d", lane,
               sp_reads[lane], sp_holds[lane], sp_errors[lane]);
      if (sp_errors[lane] != 0 || sp_reads[lane] < 1000 || sp_holds[lane] < 1000) begin
        failed++;
      end
    end
    for (int lane = 0; lane < TP_LANES; lane++) begin
      $display(
          "tb_ftd_ram: 1R1W lane %0d reads %0d holds %0d collisions %0d after a write %0d/%0d/%0d errors %0d",
          lane, tp_reads[lane], tp_holds[lane], tp_collisions[lane], tp_raw[lane][0],
          tp_raw[lane][1], tp_raw[lane][2], tp_errors[lane]);
      if (tp_errors[lane] != 0 || tp_reads[lane] < 1000 || tp_holds[lane] < 1000 ||
          tp_collisions[lane] < 100 || tp_raw[lane][0] < RAW_MIN || tp_raw[lane][1] < RAW_MIN ||
          tp_raw[lane][2] < RAW_MIN) begin
        failed++;
      end
    end

    // Check that the lanes reach every macro tiling structure
    for (int bit_index = 0; bit_index < REACH_BITS; bit_index++) begin
      int lanes;
      lanes = 0;
      for (int lane = 0; lane < SP_LANES; lane++) begin
        lanes += int'(sp_reached[lane][bit_index]);
      end
      for (int lane = 0; lane < TP_LANES; lane++) begin
        lanes += int'(tp_reached[lane][bit_index]);
      end
      if (MACRO_TILING) begin
        $display("tb_ftd_ram: %0d lanes with %s", lanes, REACH_NAMES[bit_index]);
      end
      if (lanes == 0 && MACRO_TILING) begin
        failed++;
      end
    end

    if (failed != 0) begin
      $fatal(1, "tb_ftd_ram: FAIL, %0d of %0d lanes or structures", failed, SP_LANES + TP_LANES);
    end
    $display("tb_ftd_ram: PASS, %0d lanes, %0d cycles", SP_LANES + TP_LANES, cycle);
    $finish;
  end

endmodule
