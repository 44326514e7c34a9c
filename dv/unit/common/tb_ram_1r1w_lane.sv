// One-read one-write RAM traffic lane

module tb_ram_1r1w_lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6,
    parameter int RANDOM_CYCLES = 20000
) (
    input logic clk,
    output logic done,
    output int unsigned errors,
    output int unsigned reads_checked,
    output int unsigned holds_checked,
    output int unsigned collisions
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
  bit expected_known;
  bit read_last_cycle;

  ftd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Draw a random word of any width
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Draw an address, often from a few hot words
  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    if ($urandom_range(1) == 0) begin
      return ADDR_WIDTH'($urandom_range(DEPTH - 1));
    end
    return ADDR_WIDTH'($urandom_range(3));
  endfunction

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %m at %0t: %s", $time, what);
    end
  endtask

  // Check rdata, then read the old word before applying the write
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

    read_last_cycle = re;
    if (re) begin
      expected_known = written[raddr];
      expected = model[raddr];
    end
    if (re && we && raddr == waddr && written[raddr]) begin
      collisions++;
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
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

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    collisions = 0;
    expected_known = 1'b0;
    read_last_cycle = 1'b0;
    re = 1'b0;
    raddr = '0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;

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
