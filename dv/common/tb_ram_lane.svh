// RAM traffic lane helpers

// Included inside a RAM lane module, which declares WIDTH, DEPTH, ADDR_WIDTH
// and errors. There is no include guard, for the reason given in tb_lane.svh.

`include "tb_lane.svh"

// Draw an address, often from a few hot words
// Half the hot words are the last ones, which a macro wrapper keeps in flops.
function automatic logic [ADDR_WIDTH-1:0] random_addr();
  int unsigned hot;
  if ($urandom_range(1) == 0) begin
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  end
  hot = $urandom_range(7);
  if (hot < 4 || DEPTH < 8) begin
    return ADDR_WIDTH'(hot % 4);
  end
  return ADDR_WIDTH'(DEPTH - 8 + hot);
endfunction
