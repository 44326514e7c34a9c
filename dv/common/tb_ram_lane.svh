// RAM traffic lane helpers

// Included inside a RAM lane module, which declares WIDTH, DEPTH, ADDR_WIDTH
// and errors. There is no include guard, for the reason given in tb_lane.svh.

`include "tb_lane.svh"

// Draw an address, often from a few hot words
function automatic logic [ADDR_WIDTH-1:0] random_addr();
  if ($urandom_range(1) == 0) begin
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  end
  return ADDR_WIDTH'($urandom_range(3));
endfunction
