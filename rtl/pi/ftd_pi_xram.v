// Extrinsic RAM of one engine

module ftd_pi_xram (
    clk,
    ftd_eng_xr_valid,
    ftd_eng_xr_addr,
    ftd_pi_xr_data,
    ftd_eng_xw_valid,
    ftd_llr_xw_addr,
    ftd_llr_xw_data
);

  `include "ftd_defs.vh"

  input wire clk;
  input wire ftd_eng_xr_valid;
  input wire [FTD_N_W-1:0] ftd_eng_xr_addr;
  output wire [FTD_EXT_W-1:0] ftd_pi_xr_data;
  input wire ftd_eng_xw_valid;
  input wire [FTD_N_W-1:0] ftd_llr_xw_addr;
  input wire [FTD_EXT_W-1:0] ftd_llr_xw_data;

  ftd_ram_1r1w #(
      .WIDTH(FTD_EXT_W),
      .DEPTH(FTD_N_MAX),
      .ADDR_WIDTH(FTD_N_W)
  ) u_ram (
      .clk(clk),
      .re(ftd_eng_xr_valid),
      .raddr(ftd_eng_xr_addr),
      .rdata(ftd_pi_xr_data),
      .we(ftd_eng_xw_valid),
      .waddr(ftd_llr_xw_addr),
      .wdata(ftd_llr_xw_data)
  );

endmodule
