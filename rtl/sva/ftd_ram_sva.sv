// RAM port checker

module ftd_ram_sva #(
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic clk,
    input logic read_en,
    input logic write_en,
    input logic [ADDR_WIDTH-1:0] read_addr,
    input logic [ADDR_WIDTH-1:0] write_addr
);

  // Check the address width
  if ((1 << ADDR_WIDTH) < DEPTH) begin : g_addr_width
    $error("ftd_ram: ADDR_WIDTH %0d cannot address DEPTH %0d", ADDR_WIDTH, DEPTH);
  end

  // Known controls
  a_enables_known :
  assert property (@(posedge clk) !$isunknown({read_en, write_en}));

  a_read_addr_known :
  assert property (@(posedge clk) read_en |-> !$isunknown(read_addr));

  a_write_addr_known :
  assert property (@(posedge clk) write_en |-> !$isunknown(write_addr));

  // Addresses in range
  a_read_addr_in_range :
  assert property (@(posedge clk) read_en |-> int'(read_addr) < DEPTH);

  a_write_addr_in_range :
  assert property (@(posedge clk) write_en |-> int'(write_addr) < DEPTH);

endmodule
