// RAM level watcher

// Watch the edge words of one wrapper at its own ports
// The first word, the last word of its own rows, the first word of its depth
// tail and its last word must each be read and written. The watcher reads
// the ports where it is bound, because a hierarchical reference from the lane
// reaches no further than the first nested wrapper in this simulator, and
// slows the whole model down many times.
module tb_ram_watch #(
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6,
    parameter int TAIL_WORDS = 0,
    parameter int USE_MACRO = 0
) (
    input logic clk,
    input logic re,
    input logic [ADDR_WIDTH-1:0] raddr,
    input logic we,
    input logic [ADDR_WIDTH-1:0] waddr
);

  localparam int HELD = (USE_MACRO != 0) ? DEPTH - TAIL_WORDS : DEPTH;
  localparam logic [3:0] NO_TAIL = (HELD == DEPTH) ? 4'b0100 : 4'b0000;

  logic [3:0] seen_read;
  logic [3:0] seen_write;

  function automatic logic [3:0] marks(input int index);
    return {index == DEPTH - 1, index == HELD, index == HELD - 1, index == 0};
  endfunction

  initial begin
    seen_read  = NO_TAIL;
    seen_write = NO_TAIL;
  end

  always @(posedge clk) begin
    if (re) begin
      seen_read <= seen_read | marks(int'(raddr));
    end
    if (we) begin
      seen_write <= seen_write | marks(int'(waddr));
    end
  end

  // Report once the traffic has ended
  initial begin
    wait (tb_ram_watch_pkg::collect);
    tb_ram_watch_pkg::paths.push_back($sformatf("%m"));
    tb_ram_watch_pkg::words.push_back(DEPTH);
    tb_ram_watch_pkg::held.push_back(HELD);
    tb_ram_watch_pkg::on_macros.push_back(USE_MACRO != 0);
    tb_ram_watch_pkg::reads.push_back(seen_read);
    tb_ram_watch_pkg::writes.push_back(seen_write);
  end

endmodule

`ifdef FTD_ASAP7_MACROS
bind ftd_ram_1r1w tb_ram_watch #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH),
    .TAIL_WORDS(DEPTH_TAIL_WORDS),
    .USE_MACRO(USE_MACRO)
) u_ram_watch (
    .clk(clk),
    .re(re),
    .raddr(raddr),
    .we(we),
    .waddr(waddr)
);
`endif
