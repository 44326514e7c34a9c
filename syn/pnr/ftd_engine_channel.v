// Engine channel RAM for layout

module ftd_engine_channel #(
    parameter WORDS = 0
) (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  `include "ftd_defs.vh"

  // Full depth unless a reduced one is given
  localparam DEPTH = (WORDS != 0) ? WORDS : FTD_CH_WORDS;

  input wire clk;
  input wire en;
  input wire we;
  input wire [FTD_CH_ADDR_W-1:0] addr;
  input wire [FTD_RING_WORD_W-1:0] wdata;
  output wire [FTD_RING_WORD_W-1:0] rdata;

  ftd_ram_sp #(
      .WIDTH(FTD_RING_WORD_W),
      .DEPTH(DEPTH),
      .ADDR_WIDTH(FTD_CH_ADDR_W)
  ) u_channel (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

endmodule
