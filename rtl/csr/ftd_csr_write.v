// Register write channel

module ftd_csr_write (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    table_refused,
    table_done,
    apply_done,
    apply_error,
    write_en,
    write_addr,
    write_data,
    apply_start,
    apply_busy,
    stats_clear,
    ctrl_quiesce,
    quiesce_pending
);

  `include "ftd_regs.vh"

  localparam integer STATE_W = 2;

  localparam [FTD_CSR_RESP_W-1:0] RESP_OKAY = FTD_RESP_OKAY[FTD_CSR_RESP_W-1:0];
  localparam [FTD_CSR_RESP_W-1:0] RESP_SLVERR = FTD_RESP_SLVERR[FTD_CSR_RESP_W-1:0];
  localparam [FTD_APPLY_ERR_W-1:0] APPLY_OK = FTD_APPLY_OK[FTD_APPLY_ERR_W-1:0];
  localparam [FTD_CSR_STRB_W-1:0] STRB_ALL = {FTD_CSR_STRB_W{1'b1}};

  // Write channel states
  localparam [STATE_W-1:0] W_IDLE = 2'd0;
  localparam [STATE_W-1:0] W_APPLY = 2'd1;
  localparam [STATE_W-1:0] W_TABLE = 2'd2;
  localparam [STATE_W-1:0] W_RESP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [FTD_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [FTD_CSR_DATA_W-1:0] s_axil_wdata;
  input wire [FTD_CSR_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output reg [FTD_CSR_RESP_W-1:0] s_axil_bresp;
  input wire table_refused;
  input wire table_done;
  input wire apply_done;
  input wire [FTD_APPLY_ERR_W-1:0] apply_error;
  output wire write_en;
  output wire [FTD_CSR_ADDR_W-1:0] write_addr;
  output wire [FTD_CSR_DATA_W-1:0] write_data;
  output wire apply_start;
  output wire apply_busy;
  output wire stats_clear;
  output reg ctrl_quiesce;
  output reg quiesce_pending;

  reg [STATE_W-1:0] write_state;
  reg aw_held;
  reg [FTD_CSR_ADDR_W-1:0] aw_addr_held;
  reg w_held;
  reg [FTD_CSR_DATA_W-1:0] w_data_held;
  reg [FTD_CSR_STRB_W-1:0] w_strb_held;
  reg quiesce_written;
  wire aw_present;
  wire w_present;
  wire write_fire;
  wire [FTD_CSR_STRB_W-1:0] write_strb;
  wire write_whole;
  wire write_mapped;
  wire write_refused;
  wire table_store;

  // Accept one write at a time
  // The readies are gated by the reset itself, so they are low in reset and
  // an access held through reset is taken in the first cycle after it.
  assign s_axil_awready = rst_n && (write_state == W_IDLE) && !aw_held;
  assign s_axil_wready = rst_n && (write_state == W_IDLE) && !w_held;
  assign s_axil_bvalid = write_state == W_RESP;

  assign aw_present = aw_held || (s_axil_awvalid && s_axil_awready);
  assign w_present = w_held || (s_axil_wvalid && s_axil_wready);
  assign write_fire = (write_state == W_IDLE) && aw_present && w_present;
  assign write_addr = aw_held ? aw_addr_held : s_axil_awaddr;
  assign write_data = w_held ? w_data_held : s_axil_wdata;
  assign write_strb = w_held ? w_strb_held : s_axil_wstrb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      aw_held <= aw_present && !write_fire;
      w_held  <= w_present && !write_fire;
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr_held <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_held <= s_axil_wdata;
      w_strb_held <= s_axil_wstrb;
    end
  end

  // Decode the write
  assign write_whole = write_strb == STRB_ALL;
  assign write_mapped = mapped(write_addr);
  assign table_store = (write_addr == FTD_REG_PI_DATA) || (write_addr == FTD_REG_PI_COMMIT);
  assign write_refused = !write_whole || !write_mapped || table_refused;
  assign write_en = write_fire && !write_refused;

  assign apply_start = write_en && (write_addr == FTD_REG_CTRL) && write_data[FTD_CTRL_APPLY];
  assign stats_clear = write_en && (write_addr == FTD_REG_CTRL) && write_data[FTD_CTRL_STATS_CLEAR];

  // Answer at once, after the apply, or once the table port has the store
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state  <= W_IDLE;
      s_axil_bresp <= RESP_OKAY;
    end else begin
      case (write_state)
        W_IDLE: begin
          if (write_fire) begin
            if (apply_start) begin
              write_state <= W_APPLY;
            end else if (write_en && table_store) begin
              write_state <= W_TABLE;
            end else begin
              write_state <= W_RESP;
            end
            s_axil_bresp <= write_refused ? RESP_SLVERR : RESP_OKAY;
          end
        end

        W_APPLY: begin
          if (apply_done) begin
            write_state  <= W_RESP;
            s_axil_bresp <= (apply_error == APPLY_OK) ? RESP_OKAY : RESP_SLVERR;
          end
        end

        W_TABLE: begin
          if (table_done) write_state <= W_RESP;
        end

        default: begin
          if (s_axil_bready) write_state <= W_IDLE;
        end
      endcase
    end
  end

  assign apply_busy = write_state == W_APPLY;

  // Control register
  // The QUIESCE bit of a write that also applies is taken only after the
  // apply pulse, so the profile never changes while frames can be accepted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_quiesce <= 1'b1;
      quiesce_written <= 1'b1;
      quiesce_pending <= 1'b0;
    end else begin
      if (write_en && (write_addr == FTD_REG_CTRL)) begin
        quiesce_written <= write_data[FTD_CTRL_QUIESCE];
        if (!write_data[FTD_CTRL_APPLY]) ctrl_quiesce <= write_data[FTD_CTRL_QUIESCE];
      end
      quiesce_pending <= (write_state == W_APPLY) && apply_done;
      if (quiesce_pending) ctrl_quiesce <= quiesce_written;
    end
  end

  // Address map
  function mapped;
    input [FTD_CSR_ADDR_W-1:0] address;
    begin
      mapped = (address[1:0] == 2'b00) && ((address <= FTD_REG_SLOT_STATUS) ||
          ((address >= FTD_REG_PROF_N) && (address <= FTD_REG_PROF_SLOT)) ||
          ((address >= FTD_REG_PI_ADDR) && (address <= FTD_REG_PI_INJECT)) ||
          ((address >= FTD_REG_STAT_FRAMES) && (address <= FTD_REG_STAT_REFUSED)) ||
          ((address >= FTD_REG_PROF1_N) && (address <= FTD_REG_PROF1_PUNCT_CFG)) ||
          ((address >= FTD_REG_PROF1_DERAND_TAPS) && (address <= FTD_REG_PROF1_CRC_INIT)) ||
          (address == FTD_REG_PROF1_SLOT));
    end
  endfunction

endmodule
