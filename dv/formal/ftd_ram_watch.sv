// Watched-word RAM for proofs

// The proofs that read this in place of the RAM wrapper keep the data of one
// address only. That address and the data of every other read are left
// undriven, so the proof script makes them free inputs, and the wrapper
// holds the address of the watched bank to its own watched address.
module ftd_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = 6,
    parameter WRITE_STAGE = 0
) (
    input wire clk,
    input wire re,
    input wire [ADDR_WIDTH-1:0] raddr,
    output wire [WIDTH-1:0] rdata,
    input wire we,
    input wire [ADDR_WIDTH-1:0] waddr,
    input wire [WIDTH-1:0] wdata
);

  wire [ADDR_WIDTH-1:0] watched_addr;
  wire [WIDTH-1:0] free_data;

  reg [WIDTH-1:0] watched_data;
  reg [WIDTH-1:0] rdata_q;

  // Read before write, as the flop wrapper does
  always @(posedge clk) begin
    if (we && (waddr == watched_addr)) begin
      watched_data <= wdata;
    end
    if (re) begin
      rdata_q <= (raddr == watched_addr) ? watched_data : free_data;
    end
  end

  assign rdata = rdata_q;

endmodule
