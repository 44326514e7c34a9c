// Input buffer banks

module ftd_siso_inbuf #(
    parameter RADIX = 2
) (
    clk,
    tick,
    write_en,
    write_bank,
    write_addr,
    write_data,
    read_en,
    read_bank,
    read_addr,
    read_data_s1
);

  `include "ftd_defs.vh"
  `include "ftd_siso_defs.vh"
  `include "ftd_radix4_defs.vh"

  // One entry holds one step at radix-2 and a step pair at radix-4
  localparam integer ENTRY_W = (RADIX / 2) * FTD_SISO_ENTRY_W;
  localparam integer DEPTH = (RADIX == 4) ? FTD_R4_WIN_PAIRS : FTD_WIN;
  localparam integer ADDR_W = (RADIX == 4) ? FTD_R4_WIN_PAIR_W : FTD_WIN_W;

  input wire clk;
  input wire tick;
  input wire write_en;
  input wire [FTD_SISO_BANK_W-1:0] write_bank;
  input wire [ADDR_W-1:0] write_addr;
  input wire [ENTRY_W-1:0] write_data;
  input wire [FTD_SISO_READERS-1:0] read_en;
  input wire [FTD_SISO_READERS*FTD_SISO_BANK_W-1:0] read_bank;
  input wire [FTD_SISO_READERS*ADDR_W-1:0] read_addr;
  output wire [FTD_SISO_READERS*ENTRY_W-1:0] read_data_s1;

  wire [ENTRY_W-1:0] bank_data[0:FTD_SISO_BANKS-1];
  reg [FTD_SISO_BANK_W-1:0] read_bank_s1[0:FTD_SISO_READERS-1];

  // Route each reader to its bank
  // The schedule keeps the readers in different banks, so an OR of the
  // addresses is enough.
  genvar bank;
  genvar reader;
  generate
    for (bank = 0; bank < FTD_SISO_BANKS; bank = bank + 1) begin : g_bank
      reg [ADDR_W-1:0] bank_raddr;
      reg bank_re;
      integer index;

      always @(*) begin
        bank_raddr = {ADDR_W{1'b0}};
        bank_re = 1'b0;
        for (index = 0; index < FTD_SISO_READERS; index = index + 1) begin
          if (read_en[index] && read_bank[index*FTD_SISO_BANK_W+:FTD_SISO_BANK_W] == bank) begin
            bank_raddr = bank_raddr | read_addr[index*ADDR_W+:ADDR_W];
            bank_re = 1'b1;
          end
        end
      end

      ftd_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH),
          .ADDR_WIDTH(ADDR_W)
      ) u_ram (
          .clk(clk),
          .re(tick && bank_re),
          .raddr(bank_raddr),
          .rdata(bank_data[bank]),
          .we(tick && write_en && write_bank == bank),
          .waddr(write_addr),
          .wdata(write_data)
      );
    end

    // Return each reader the bank it addressed
    for (reader = 0; reader < FTD_SISO_READERS; reader = reader + 1) begin : g_reader
      always @(posedge clk) begin
        if (tick && read_en[reader]) begin
          read_bank_s1[reader] <= read_bank[reader*FTD_SISO_BANK_W+:FTD_SISO_BANK_W];
        end
      end

      assign read_data_s1[reader*ENTRY_W+:ENTRY_W] = bank_data[read_bank_s1[reader]];
    end
  endgenerate

endmodule
