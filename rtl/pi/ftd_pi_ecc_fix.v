// Permutation word correction

module ftd_pi_ecc_fix (
    data,
    syndrome,
    parity_error,
    fixed,
    corrected,
    uncorrectable
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  input wire [FTD_PI_DATA_W-1:0] data;
  input wire [FTD_PI_SYN_W-1:0] syndrome;
  input wire parity_error;
  output wire [FTD_PI_DATA_W-1:0] fixed;
  output wire corrected;
  output wire uncorrectable;

  // Number the data bits, skipping the powers of two that hold check bits
  function integer data_position;
    input integer index;
    integer position;
    integer rank;
    begin
      position = 3;
      rank = 0;
      while (rank < index) begin
        position = position + 1;
        if ((position & (position - 1)) != 0) begin
          rank = rank + 1;
        end
      end
      data_position = position;
    end
  endfunction

  localparam [FTD_PI_SYN_W-1:0] POS_MAX = FTD_PI_POS_MAX[FTD_PI_SYN_W-1:0];

  wire syndrome_zero;
  wire syndrome_used;
  wire [FTD_PI_DATA_W-1:0] flip;

  assign syndrome_zero = ~|syndrome;
  assign syndrome_used = syndrome <= POS_MAX;

  // Flip the data bit the syndrome names
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < FTD_PI_DATA_W; bit_index = bit_index + 1) begin : g_flip
      localparam integer POSITION_VALUE = data_position(bit_index);
      localparam [FTD_PI_SYN_W-1:0] POSITION = POSITION_VALUE[FTD_PI_SYN_W-1:0];

      assign flip[bit_index] = parity_error && (syndrome == POSITION);
    end
  endgenerate

  assign fixed = data ^ flip;

  // Treat an odd error count with an unused syndrome as uncorrectable
  assign corrected = parity_error && syndrome_used;
  assign uncorrectable = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_used);

endmodule
