// Register read channel

module ftd_csr_read (
    clk,
    rst_n,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    read_addr,
    read_word,
    read_hit,
    read_stall,
    table_read,
    table_start,
    table_reading,
    table_word,
    ftd_pi_rd_done
);

  `include "ftd_regs.vh"

  localparam integer STATE_W = 2;

  localparam [FTD_CSR_RESP_W-1:0] RESP_OKAY = FTD_RESP_OKAY[FTD_CSR_RESP_W-1:0];
  localparam [FTD_CSR_RESP_W-1:0] RESP_SLVERR = FTD_RESP_SLVERR[FTD_CSR_RESP_W-1:0];

  // Read channel states
  localparam [STATE_W-1:0] R_IDLE = 2'd0;
  localparam [STATE_W-1:0] R_DECODE = 2'd1;
  localparam [STATE_W-1:0] R_TABLE = 2'd2;
  localparam [STATE_W-1:0] R_RESP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [FTD_CSR_ADDR_W-1:0] s_axil_araddr;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output reg [FTD_CSR_DATA_W-1:0] s_axil_rdata;
  output reg [FTD_CSR_RESP_W-1:0] s_axil_rresp;
  output reg [FTD_CSR_ADDR_W-1:0] read_addr;
  input wire [FTD_CSR_DATA_W-1:0] read_word;
  input wire read_hit;
  input wire read_stall;
  input wire table_read;
  output wire table_start;
  output wire table_reading;
  input wire [FTD_CSR_DATA_W-1:0] table_word;
  input wire ftd_pi_rd_done;

  reg [STATE_W-1:0] read_state;

  // Request the table word in the decode cycle
  // The request is never delayed, because a store taken after the read
  // address must not reach the word read.
  assign table_start = (read_state == R_DECODE) && !read_stall && table_read;

  // Answer from the registers, or from the table once its word is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state <= R_IDLE;
      read_addr <= {FTD_CSR_ADDR_W{1'b0}};
      s_axil_rdata <= {FTD_CSR_DATA_W{1'b0}};
      s_axil_rresp <= RESP_OKAY;
    end else begin
      case (read_state)
        R_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            read_addr  <= s_axil_araddr;
            read_state <= R_DECODE;
          end
        end

        R_DECODE: begin
          if (!read_stall) begin
            if (table_read) begin
              read_state <= R_TABLE;
            end else begin
              s_axil_rdata <= read_hit ? read_word : {FTD_CSR_DATA_W{1'b0}};
              s_axil_rresp <= read_hit ? RESP_OKAY : RESP_SLVERR;
              read_state   <= R_RESP;
            end
          end
        end

        R_TABLE: begin
          if (ftd_pi_rd_done) begin
            s_axil_rdata <= table_word;
            s_axil_rresp <= RESP_OKAY;
            read_state   <= R_RESP;
          end
        end

        default: begin
          if (s_axil_rready) read_state <= R_IDLE;
        end
      endcase
    end
  end

  assign s_axil_arready = rst_n && (read_state == R_IDLE);
  assign s_axil_rvalid  = read_state == R_RESP;
  assign table_reading  = read_state == R_TABLE;

endmodule
