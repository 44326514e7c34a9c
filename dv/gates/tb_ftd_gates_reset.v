// Gate-level reset test

`timescale 1ns / 1ps

module tb_ftd_gates_reset;

  `include "ftd_defs.vh"
  `include "ftd_regs.vh"

  localparam integer RESET_CYCLES = 16;
  localparam integer RUN_CYCLES = 200;
  localparam integer READ_TIMEOUT = 32;

  reg clk;
  reg rst_n;
  reg s_axis_tvalid;
  reg [FTD_SYM_W-1:0] s_axis_tdata;
  reg [FTD_TIME_W-1:0] time_in;
  wire m_axis_tvalid;
  reg m_axis_tready;
  wire [FTD_OUT_W-1:0] m_axis_tdata;
  wire m_axis_tlast;
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [FTD_CSR_ADDR_W-1:0] s_axil_awaddr;
  reg [FTD_CSR_PROT_W-1:0] s_axil_awprot;
  reg s_axil_wvalid;
  wire s_axil_wready;
  reg [FTD_CSR_DATA_W-1:0] s_axil_wdata;
  reg [FTD_CSR_STRB_W-1:0] s_axil_wstrb;
  wire s_axil_bvalid;
  reg s_axil_bready;
  wire [FTD_CSR_RESP_W-1:0] s_axil_bresp;
  reg s_axil_arvalid;
  wire s_axil_arready;
  reg [FTD_CSR_ADDR_W-1:0] s_axil_araddr;
  reg [FTD_CSR_PROT_W-1:0] s_axil_arprot;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire [FTD_CSR_DATA_W-1:0] s_axil_rdata;
  wire [FTD_CSR_RESP_W-1:0] s_axil_rresp;
  wire irq;

  integer cycle;
  integer errors;
  reg read_done;
  reg address_taken;

  ftd_small u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(1'b0),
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

  always #1.5 clk = ~clk;

  // Check the control outputs on every falling edge after reset
  task check_controls;
    begin
      if (^{m_axis_tvalid, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_bresp,
            s_axil_arready, s_axil_rvalid, s_axil_rresp, irq} === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("FAIL cycle %0d: tvalid %b awready %b wready %b bvalid %b bresp %b", cycle,
                   m_axis_tvalid, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_bresp);
          $display("FAIL cycle %0d: arready %b rvalid %b rresp %b irq %b", cycle, s_axil_arready,
                   s_axil_rvalid, s_axil_rresp, irq);
        end
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = {FTD_SYM_W{1'b0}};
    time_in = {FTD_TIME_W{1'b0}};
    m_axis_tready = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = {FTD_CSR_ADDR_W{1'b0}};
    s_axil_awprot = {FTD_CSR_PROT_W{1'b0}};
    s_axil_wvalid = 1'b0;
    s_axil_wdata = {FTD_CSR_DATA_W{1'b0}};
    s_axil_wstrb = {FTD_CSR_STRB_W{1'b0}};
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = {FTD_CSR_ADDR_W{1'b0}};
    s_axil_arprot = {FTD_CSR_PROT_W{1'b0}};
    s_axil_rready = 1'b1;
    errors = 0;
    read_done = 1'b0;

    // Hold reset from an unknown state
    $display("reset: %0d cycles from X", RESET_CYCLES);
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Run idle and check every control output
    $display("run: %0d idle cycles after reset", RUN_CYCLES);
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_controls;
      time_in = time_in + 1'b1;
    end

    // Read the identification register
    $display("read: ID register");
    s_axil_araddr  = FTD_REG_ID;
    s_axil_arvalid = 1'b1;
    for (
        cycle = RUN_CYCLES; cycle < RUN_CYCLES + READ_TIMEOUT && !read_done; cycle = cycle + 1
    ) begin
      address_taken = s_axil_arvalid && s_axil_arready === 1'b1;
      if (s_axil_rvalid === 1'b1) begin
        read_done = 1'b1;
        if (s_axil_rdata !== FTD_ID_VALUE || s_axil_rresp !== FTD_RESP_OKAY) begin
          errors = errors + 1;
          $display("FAIL ID read %h response %b, expected %h", s_axil_rdata, s_axil_rresp,
                   FTD_ID_VALUE);
        end
      end
      @(negedge clk);
      if (address_taken) begin
        s_axil_arvalid = 1'b0;
      end
      check_controls;
    end
    if (!read_done) begin
      errors = errors + 1;
      $display("FAIL ID read timed out");
    end

    if (errors == 0) begin
      $display("gates reset: PASS");
    end else begin
      $display("gates reset: FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
