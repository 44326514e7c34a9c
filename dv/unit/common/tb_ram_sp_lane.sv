// Single-port RAM traffic lane

module tb_ram_sp_lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 256,
    parameter int ADDR_WIDTH = 8,
    parameter int RANDOM_CYCLES = 20000
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned reads_checked,
    output int unsigned holds_checked,
    output logic [10:0] reached
);

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [ADDR_WIDTH-1:0] expected_addr;
  bit expected_known;
  bit read_last_cycle;

  ftd_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  localparam bit SINGLE_PORT = 1'b1;

  `include "tb_ram_lane.svh"
  `include "tb_ram_levels.svh"

  // Report the tiling the wrapper chose
  // The bits of reached are as in the one-read one-write lane. A register
  // file tiling is reported by that wrapper, so only its levels are set here.
`ifdef FTD_ASAP7_MACROS
  int levels_seen;

  assign reached = {
    1'b0,
    CHAIN_LEVELS >= 4 && levels_seen >= 4,
    CHAIN_LEVELS >= 3 && levels_seen >= 3,
    CHAIN_LEVELS >= 2 && LEVEL_MACROS[1] && levels_seen >= 2,
    u_dut.USE_MACRO != 0,
    u_dut.USE_MACRO == 0 && u_dut.USE_REGFILE == 0,
    1'b0,
    u_dut.USE_MACRO != 0 && u_dut.DEPTH_TAIL_WORDS * WIDTH > 4096,
    u_dut.USE_MACRO != 0 && u_dut.DEPTH_TAIL_WORDS > 0,
    2'b00
  };

  initial begin
    if (u_dut.USE_MACRO != 0) begin
      $display("%m: %0dx%0d on single-port macro %0d, %0d rows, %0d columns, depth tail %0d words",
               DEPTH, WIDTH, u_dut.MACRO, u_dut.ROWS, u_dut.COLS, u_dut.DEPTH_TAIL_WORDS);
    end else if (u_dut.USE_REGFILE != 0) begin
      $display("%m: %0dx%0d on register files", DEPTH, WIDTH);
    end else begin
      $display("%m: %0dx%0d in flops", DEPTH, WIDTH);
    end
  end

  // Check every level once all lanes have finished
  initial begin : levels
    string lane_path;
    levels_seen = 0;
    lane_path = $sformatf("%m");
    wait (tb_ram_watch_pkg::collected);
    if (CHAIN_LEVELS > 0) begin
      check_levels({lane_path.substr(0, lane_path.len() - 8), ".u_dut.g_regfile.u_ram"},
                   levels_seen);
    end
  end
`else
  assign reached = '0;
`endif

  // Check rdata against the model, then apply this cycle's access
  task automatic check_and_apply();
    if (expected_known) begin
      if (rdata !== expected) begin
        fail($sformatf("%s word %0d in range %0d: rdata %h, expected %h",
                       read_last_cycle ? "read of" : "held", expected_addr,
                       range_of(int'(expected_addr)), rdata, expected));
      end else if (read_last_cycle) begin
        reads_checked++;
      end else begin
        holds_checked++;
      end
    end

    read_last_cycle = en && !we;
    if (en && !we) begin
      expected_known = written[addr];
      expected = model[addr];
      expected_addr = addr;
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end
  endtask

  // Drive one access for the next edge
  task automatic drive(input bit enable, input bit write, input logic [ADDR_WIDTH-1:0] where);
    en <= enable;
    we <= write;
    addr <= where;
    wdata <= random_word();
  endtask

  // Advance one cycle and drive an access, writing a word unlike the one held
  task automatic step(input bit enable, input bit write, input logic [ADDR_WIDTH-1:0] where);
    logic [WIDTH-1:0] word;
    @(posedge clk);
    check_and_apply();
    do begin
      word = random_word();
    end while (word === model[where]);
    en <= enable;
    we <= write;
    addr <= where;
    wdata <= word;
  endtask

  // Write, read and hold two words on either side of a boundary
  // Each step gives the enable, the write enable and an access to the second
  // word, from the first step in the low bits. The read of the second step
  // is held through writes to the other word and to itself.
  localparam logic [23:0] CROSS_STEPS = {3'o3, 3'o4, 3'o5, 3'o0, 3'o6, 3'o7, 3'o4, 3'o6};

  task automatic cross_pair(input logic [ADDR_WIDTH-1:0] first,
                            input logic [ADDR_WIDTH-1:0] second);
    for (int index = 0; index < 8; index++) begin
      logic [2:0] code;
      code = CROSS_STEPS[3*index+:3];
      step(code[2], code[1], code[0] ? second : first);
    end
  endtask

  initial begin : traffic
    int unsigned boundary_reads;

    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    expected_known = 1'b0;
    expected_addr = '0;
    read_last_cycle = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    $display("%m: %0dx%0d single port, ranges%s", DEPTH, WIDTH, ranges_text());

    // Fill every word, with idle cycles
    for (int word = 0; word < DEPTH;) begin
      @(posedge clk);
      check_and_apply();
      if ($urandom_range(9) == 0) begin
        drive(1'b0, $urandom_range(1) == 1, random_addr());
      end else begin
        drive(1'b1, 1'b1, ADDR_WIDTH'(word));
        word++;
      end
    end

    // Meet every row and level boundary from both sides
    if (int'(BOUNDARIES[31:0]) >= BOUNDARIES_MAX) begin
      fail("more boundaries than the lane follows");
    end
    boundary_reads = reads_checked;
    for (int index = 0; index < int'(BOUNDARIES[31:0]); index++) begin
      for (int pass = 0; pass < 4; pass++) begin
        int first;
        int second;
        boundary_pair(int'(BOUNDARIES[32*(index+1)+:32]), 1 + pass / 2, first, second);
        if (pass % 2 == 1) begin
          {first, second} = {second, first};
        end
        if (first != second) begin
          cross_pair(ADDR_WIDTH'(first), ADDR_WIDTH'(second));
        end
      end
    end
    boundary_reads = reads_checked - boundary_reads;
    if (boundary_reads == 0) begin
      fail("no read checked at the boundaries");
    end

    // Mix reads, writes and idle cycles
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      int unsigned pick;
      @(posedge clk);
      check_and_apply();
      pick = $urandom_range(9);
      drive(pick < 8, pick < 4, random_addr());
    end

    // Read every word back
    for (int word = 0; word < DEPTH;) begin
      @(posedge clk);
      check_and_apply();
      if ($urandom_range(3) == 0) begin
        drive(1'b0, 1'b0, random_addr());
      end else begin
        drive(1'b1, 1'b0, ADDR_WIDTH'(word));
        word++;
      end
    end

    repeat (2) begin
      @(posedge clk);
      check_and_apply();
      drive(1'b0, 1'b0, '0);
    end
    done = 1'b1;
  end

endmodule
