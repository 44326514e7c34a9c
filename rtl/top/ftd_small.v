// Small build

module ftd_small (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tuser,
    time_in,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq
);

  `include "ftd_defs.vh"
  `include "ftd_regs.vh"

  localparam integer ENGINES = 1;
  localparam integer LANES = 1;
  localparam integer LOGMAP = 0;
  localparam integer BEAT_W = LANES * FTD_SYM_W;

  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire [BEAT_W-1:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire [FTD_TIME_W-1:0] time_in;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [FTD_OUT_W-1:0] m_axis_tdata;
  output wire m_axis_tlast;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [FTD_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire [FTD_CSR_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [FTD_CSR_DATA_W-1:0] s_axil_wdata;
  input wire [FTD_CSR_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [FTD_CSR_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [FTD_CSR_ADDR_W-1:0] s_axil_araddr;
  input wire [FTD_CSR_PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [FTD_CSR_DATA_W-1:0] s_axil_rdata;
  output wire [FTD_CSR_RESP_W-1:0] s_axil_rresp;
  output wire irq;

  ftd_top #(
      .ENGINES(ENGINES),
      .LANES  (LANES),
      .LOGMAP (LOGMAP)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .time_in(time_in),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq)
  );

endmodule
