// Traffic lane helpers

// Included inside a lane module, which declares WIDTH and errors. There is no
// include guard, because each module that includes this needs its own copy.

// Draw a random word of any width
function automatic logic [WIDTH-1:0] random_word();
  logic [WIDTH-1:0] word;
  word = '0;
  for (int i = 0; i < WIDTH; i += 32) begin
    word = (word << 32) | WIDTH'($urandom);
  end
  return word;
endfunction

// Report a mismatch
task automatic fail(input string what);
  errors++;
  if (errors <= 10) begin
    $display("ERROR %m at %0t: %s", $time, what);
  end
endtask
