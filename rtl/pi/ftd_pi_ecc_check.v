// Permutation word check bits

module ftd_pi_ecc_check (
    data,
    check
);

  `include "ftd_defs.vh"
  `include "ftd_eng_defs.vh"

  input wire [FTD_PI_DATA_W-1:0] data;
  output wire [FTD_PI_SYN_W-1:0] check;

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

  // Data bits covered by one Hamming check bit
  function [FTD_PI_DATA_W-1:0] cover_mask;
    input integer check_bit;
    integer index;
    integer position;
    begin
      cover_mask = {FTD_PI_DATA_W{1'b0}};
      for (index = 0; index < FTD_PI_DATA_W; index = index + 1) begin
        position = data_position(index);
        cover_mask[index] = ((position >> check_bit) & 1) != 0;
      end
    end
  endfunction

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < FTD_PI_SYN_W; bit_index = bit_index + 1) begin : g_check
      localparam [FTD_PI_DATA_W-1:0] COVER = cover_mask(bit_index);

      assign check[bit_index] = ^(data & COVER);
    end
  endgenerate

endmodule
