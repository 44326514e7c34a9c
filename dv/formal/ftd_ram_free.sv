// Free-data RAM for proofs

// The proofs that read this in place of the RAM wrapper check control and
// pointers only, so the read data is left free in every cycle.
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

  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
