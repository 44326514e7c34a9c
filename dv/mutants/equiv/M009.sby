# Mutant M009 against the sequencer

# Reset is assumed in the first cycle and is free afterwards, like every
# other input, so a reset in mid-traffic is covered. PDR finds its own
# invariant.

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_verilog -I. gold.v
rename ftd_ctl_seq gold
read_verilog -I. gate.v
rename ftd_ctl_seq gate
proc
miter -equiv -flatten -make_outputs gold gate miter
read_verilog -formal top.sv
prep -top top
flatten
setundef -undriven -anyseq

[file top.sv]
module top (
    clk,
    rst_n
);
  input wire clk;
  input wire rst_n;
  wire trigger;

  // Leave the other inputs open so that they are free in every cycle
  miter u_miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .trigger(trigger)
  );

  // Start from reset
  always @(*) begin
    if ($initstate) assume (!rst_n);
  end

  // Compare every output
  always @(*) begin
    assert (!trigger);
  end
endmodule

[files]
gold.v
gate.v
rtl/include/ftd_defs.vh
rtl/include/ftd_eng_defs.vh
