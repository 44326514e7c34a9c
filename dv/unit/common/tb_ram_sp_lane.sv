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
    output logic [6:0] reached
);

  logic en;
  logic we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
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

  `include "tb_ram_lane.svh"

  // Report the tiling the wrapper chose
  // The bits of reached are as in the one-read one-write lane. A register
  // file tiling is reported by that wrapper, so it sets none here.
`ifdef FTD_ASAP7_MACROS
  assign reached = {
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
`else
  assign reached = '0;
`endif

  // Check rdata against the model, then apply this cycle's access
  task automatic check_and_apply();
    if (expected_known) begin
      if (rdata !== expected) begin
        fail($sformatf("rdata %h, expected %h", rdata, expected));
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

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    expected_known = 1'b0;
    read_last_cycle = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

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
