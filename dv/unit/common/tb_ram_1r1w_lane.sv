// One-read one-write RAM traffic lane

module tb_ram_1r1w_lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6,
    parameter int WRITE_STAGE = 0,
    parameter int RANDOM_CYCLES = 20000,
    parameter int RAW_ROUNDS = 400
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned reads_checked,
    output int unsigned holds_checked,
    output int unsigned collisions,
    output int unsigned raw_checked[3],
    output logic [10:0] reached
);

  logic re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  logic [ADDR_WIDTH-1:0] expected_addr;
  bit expected_known;
  bit read_last_cycle;
  int raw_distance;

  // Writes of the last two cycles, newest first
  bit history_write[2];
  logic [ADDR_WIDTH-1:0] history_addr[2];

  // Write taken but not yet in the array
  bit pending_write;
  logic [ADDR_WIDTH-1:0] pending_addr;
  logic [WIDTH-1:0] pending_data;

  ftd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH),
      .WRITE_STAGE(WRITE_STAGE)
  ) u_dut (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

  localparam bit SINGLE_PORT = 1'b0;

  `include "tb_ram_lane.svh"
  `include "tb_ram_levels.svh"

  // Report the tiling the wrapper chose
  // The bits of reached are fold 64, extra row, depth tail, split depth tail,
  // width tail, flops only, single-port macro, a nested tail on macros, three
  // levels, four levels and a registered write over a nested tail. The last
  // four count only once every level has seen its edge words.
`ifdef FTD_ASAP7_MACROS
  int levels_seen;

  assign reached = {
    WRITE_STAGE != 0 && CHAIN_LEVELS >= 2 && levels_seen >= 2,
    CHAIN_LEVELS >= 4 && levels_seen >= 4,
    CHAIN_LEVELS >= 3 && levels_seen >= 3,
    CHAIN_LEVELS >= 2 && LEVEL_MACROS[1] && levels_seen >= 2,
    1'b0,
    u_dut.USE_MACRO == 0,
    u_dut.USE_MACRO != 0 && u_dut.WIDTH_TAIL_BITS > 0,
    u_dut.USE_MACRO != 0 && u_dut.DEPTH_TAIL_WORDS * WIDTH > 4096,
    u_dut.USE_MACRO != 0 && u_dut.DEPTH_TAIL_WORDS > 0,
    u_dut.USE_MACRO != 0 && u_dut.EXTRA_ROW != 0,
    u_dut.USE_MACRO != 0 && u_dut.FOLD == 64
  };

  initial begin
    if (u_dut.USE_MACRO != 0) begin
      $display(
          "%m: %0dx%0d on macro %0d, fold %0d, %0d rows, extra row %0d, %0d columns, depth tail %0d words, width tail %0d bits",
          DEPTH, WIDTH, u_dut.MACRO, u_dut.FOLD, u_dut.ROWS, u_dut.EXTRA_ROW, u_dut.COLS,
          u_dut.DEPTH_TAIL_WORDS, u_dut.WIDTH_TAIL_BITS);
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
      check_levels({lane_path.substr(0, lane_path.len() - 8), ".u_dut"}, levels_seen);
    end
  end
`else
  assign reached = '0;
`endif

  // Draw a word unlike the one the address will hold before this write lands
  function automatic logic [WIDTH-1:0] fresh_word(input logic [ADDR_WIDTH-1:0] addr);
    logic [WIDTH-1:0] held;
    logic [WIDTH-1:0] word;
    held = (pending_write && pending_addr == addr) ? pending_data : model[addr];
    do begin
      word = random_word();
    end while (word === held);
    return word;
  endfunction

  // Put a write into the reference memory
  task automatic land(input logic [ADDR_WIDTH-1:0] addr, input logic [WIDTH-1:0] data);
    model[addr]   = data;
    written[addr] = 1'b1;
  endtask

  // Check rdata, then read the old word before applying the write
  // With WRITE_STAGE set, a write taken at one edge reaches the array at the
  // next, so a read in the cycle after the write still gets the old word.
  task automatic check_and_apply();
    if (expected_known) begin
      if (rdata !== expected) begin
        fail($sformatf("%s word %0d in range %0d: rdata %h, expected %h, %s %0d cycles before",
                       read_last_cycle ? "read of" : "held", expected_addr,
                       range_of(int'(expected_addr)), rdata, expected, "last write",
                       raw_distance));
      end else if (read_last_cycle) begin
        reads_checked++;
        if (raw_distance >= 0) begin
          raw_checked[raw_distance]++;
        end
      end else begin
        holds_checked++;
      end
    end

    read_last_cycle = re;
    if (re) begin
      expected_known = written[raddr];
      expected = model[raddr];
      expected_addr = raddr;
      raw_distance = -1;
      if (we && waddr == raddr) begin
        raw_distance = 0;
      end else if (history_write[0] && history_addr[0] == raddr) begin
        raw_distance = 1;
      end else if (history_write[1] && history_addr[1] == raddr) begin
        raw_distance = 2;
      end
    end
    if (re && we && raddr == waddr && written[raddr]) begin
      collisions++;
    end

    if (WRITE_STAGE != 0) begin
      if (pending_write) begin
        land(pending_addr, pending_data);
      end
      pending_write = we;
      pending_addr  = waddr;
      pending_data  = wdata;
    end else if (we) begin
      land(waddr, wdata);
    end

    history_write[1] = history_write[0];
    history_addr[1]  = history_addr[0];
    history_write[0] = we;
    history_addr[0]  = waddr;
  endtask

  // Drive one cycle's ports for the next edge
  task automatic drive(input bit read, input logic [ADDR_WIDTH-1:0] read_at, input bit write,
                       input logic [ADDR_WIDTH-1:0] write_at);
    re <= read;
    raddr <= read_at;
    we <= write;
    waddr <= write_at;
    wdata <= random_word();
  endtask

  // Drive a read and a write of chosen data
  task automatic drive_word(input bit read, input logic [ADDR_WIDTH-1:0] read_at, input bit write,
                            input logic [ADDR_WIDTH-1:0] write_at, input logic [WIDTH-1:0] data);
    re <= read;
    raddr <= read_at;
    we <= write;
    waddr <= write_at;
    wdata <= data;
  endtask

  // Advance one cycle and drive a read and a write of a fresh word
  task automatic step(input bit read, input logic [ADDR_WIDTH-1:0] read_at, input bit write,
                      input logic [ADDR_WIDTH-1:0] write_at);
    @(posedge clk);
    check_and_apply();
    drive_word(read, read_at, write, write_at, fresh_word(write_at));
  endtask

  // Write, read and hold two words on either side of a boundary
  // Each step gives the read enable, a read of the second word, the write
  // enable and a write of the second word, from the first step in the low
  // bits. The fifth and sixth steps do not read, so the second word read in
  // the fourth is held, first while it is written.
  localparam logic [31:0] CROSS_STEPS = 32'h0_e_0_7_c_b_a_e;

  task automatic cross_pair(input logic [ADDR_WIDTH-1:0] first,
                            input logic [ADDR_WIDTH-1:0] second);
    for (int index = 0; index < 8; index++) begin
      logic [3:0] code;
      code = CROSS_STEPS[4*index+:4];
      step(code[3], code[2] ? second : first, code[1], code[0] ? second : first);
    end
  endtask

  initial begin : traffic
    int unsigned boundary_reads;

    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    collisions = 0;
    raw_checked = '{default: 0};
    expected_known = 1'b0;
    expected_addr = '0;
    read_last_cycle = 1'b0;
    raw_distance = -1;
    history_write = '{default: 1'b0};
    history_addr = '{default: '0};
    pending_write = 1'b0;
    pending_addr = '0;
    pending_data = '0;
    re = 1'b0;
    raddr = '0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    $display("%m: %0dx%0d write stage %0d, ranges%s", DEPTH, WIDTH, WRITE_STAGE, ranges_text());

    // Fill every word while reading behind the writer
    for (int word = 0; word < DEPTH;) begin
      @(posedge clk);
      check_and_apply();
      if ($urandom_range(9) == 0) begin
        drive($urandom_range(1) == 1, random_addr(), 1'b0, random_addr());
      end else begin
        drive($urandom_range(1) == 1, ADDR_WIDTH'(word > 0 ? word - 1 : 0), 1'b1,
              ADDR_WIDTH'(word));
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

    // Read an address in the cycle of its write and in the two cycles after
    // Odd rounds write the address again in the next cycle, so that two
    // delayed writes to one word land in order.
    for (int round = 0; round < RAW_ROUNDS; round++) begin
      logic [ADDR_WIDTH-1:0] target;
      logic [ADDR_WIDTH-1:0] other;
      target = random_addr();
      other  = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      @(posedge clk);
      check_and_apply();
      drive_word(1'b1, target, 1'b1, target, fresh_word(target));
      @(posedge clk);
      check_and_apply();
      if (round % 2 == 1) begin
        drive_word(1'b1, target, 1'b1, target, fresh_word(target));
      end else begin
        drive_word(1'b1, target, other != target, other, random_word());
      end
      repeat (2) begin
        @(posedge clk);
        check_and_apply();
        drive(1'b1, target, 1'b0, random_addr());
      end
    end

    // Mix reads and writes, often to one address
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      logic [ADDR_WIDTH-1:0] read_at;
      logic [ADDR_WIDTH-1:0] write_at;
      @(posedge clk);
      check_and_apply();
      read_at  = random_addr();
      write_at = ($urandom_range(2) == 0) ? read_at : random_addr();
      drive($urandom_range(9) < 7, read_at, $urandom_range(9) < 6, write_at);
    end

    // Read every word back
    for (int word = 0; word < DEPTH;) begin
      @(posedge clk);
      check_and_apply();
      if ($urandom_range(3) == 0) begin
        drive(1'b0, random_addr(), 1'b0, random_addr());
      end else begin
        drive(1'b1, ADDR_WIDTH'(word), 1'b0, random_addr());
        word++;
      end
    end

    repeat (2) begin
      @(posedge clk);
      check_and_apply();
      drive(1'b0, '0, 1'b0, '0);
    end
    done = 1'b1;
  end

endmodule
