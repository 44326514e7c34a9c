// Alpha buffer of the recursion core for layout

module ftd_siso_alpha #(
    parameter RADIX = 2
) (
    clk,
    re,
    raddr,
    rdata,
    we,
    waddr,
    wdata
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"
  `include "ftd_radix4_defs.vh"

  localparam integer STEPS = RADIX / 2;
  localparam integer ALPHA_W = STEPS * FTD_SM_VEC_W;
  localparam integer OFFSET_W = (RADIX == 4) ? FTD_R4_WIN_PAIR_W : FTD_WIN_W;
  localparam integer WINDOW_ENTRIES = (RADIX == 4) ? FTD_R4_WIN_PAIRS : FTD_WIN;

  input wire clk;
  input wire re;
  input wire [OFFSET_W-1:0] raddr;
  output wire [ALPHA_W-1:0] rdata;
  input wire we;
  input wire [OFFSET_W-1:0] waddr;
  input wire [ALPHA_W-1:0] wdata;

  ftd_ram_1r1w #(
      .WIDTH(ALPHA_W),
      .DEPTH(WINDOW_ENTRIES),
      .ADDR_WIDTH(OFFSET_W)
  ) u_alpha (
      .clk(clk),
      .re(re),
      .raddr(raddr),
      .rdata(rdata),
      .we(we),
      .waddr(waddr),
      .wdata(wdata)
  );

endmodule
