// Decision banks

module ftd_llr_dec (
    clk,
    rst_n,
    ftd_llr_bank,
    ftd_llr_dw_valid,
    ftd_llr_dw_addr,
    ftd_llr_dw_data,
    ftd_out_dec_addr,
    ftd_out_dec_bank,
    ftd_eng_dec_data
);

  `include "ftd_defs.vh"
  `include "ftd_llr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ftd_llr_bank;
  input wire ftd_llr_dw_valid;
  input wire [FTD_LLR_DEC_RAM_ADDR_W-1:0] ftd_llr_dw_addr;
  input wire [FTD_DEC_WORD_W-1:0] ftd_llr_dw_data;
  input wire [FTD_DEC_ADDR_W-1:0] ftd_out_dec_addr;
  input wire ftd_out_dec_bank;
  output wire [FTD_DEC_WORD_W-1:0] ftd_eng_dec_data;

  localparam [31:0] WORDS_WIDE = FTD_DEC_WORDS;
  localparam [FTD_DEC_ADDR_W-1:0] WORDS = WORDS_WIDE[FTD_DEC_ADDR_W-1:0];

  reg read_bank_s1;
  wire read_in_range;
  wire [FTD_DEC_WORD_W-1:0] bank_data[0:FTD_DEC_BANKS-1];

  // Skip reads past the last word
  assign read_in_range = ftd_out_dec_addr < WORDS;

  genvar bank;
  generate
    for (bank = 0; bank < FTD_DEC_BANKS; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;

      ftd_ram_1r1w #(
          .WIDTH(FTD_DEC_WORD_W),
          .DEPTH(FTD_DEC_WORDS),
          .ADDR_WIDTH(FTD_LLR_DEC_RAM_ADDR_W)
      ) u_ram (
          .clk(clk),
          .re(read_in_range && (ftd_out_dec_bank == BANK_ID)),
          .raddr(ftd_out_dec_addr[FTD_LLR_DEC_RAM_ADDR_W-1:0]),
          .rdata(bank_data[bank]),
          .we(ftd_llr_dw_valid && (ftd_llr_bank == BANK_ID)),
          .waddr(ftd_llr_dw_addr),
          .wdata(ftd_llr_dw_data)
      );
    end
  endgenerate

  // Return the word of the bank read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_s1 <= 1'b0;
    end else begin
      read_bank_s1 <= ftd_out_dec_bank;
    end
  end

  assign ftd_eng_dec_data = bank_data[read_bank_s1];

endmodule
