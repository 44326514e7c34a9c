// RAM level watcher records

package tb_ram_watch_pkg;

  // One record per wrapper instance, filled when the traffic has ended
  string paths[$];
  int words[$];
  int held[$];
  bit on_macros[$];
  logic [3:0] reads[$];
  logic [3:0] writes[$];

  // Raised by the testbench when the traffic has ended, and once every
  // watcher has reported. A build without macros binds no watcher and checks
  // no level, so it only writes these.
  /* verilator lint_off UNUSEDSIGNAL */
  bit collect;
  bit collected;
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the record of one instance, or -1
  function automatic int find(input string path);
    foreach (paths[index]) begin
      if (paths[index] == path) begin
        return index;
      end
    end
    return -1;
  endfunction

endpackage
