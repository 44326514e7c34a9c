// Scheduler checker

module ftd_ctl_sched_sva #(
    parameter int ENGINES = 4
) (
    clk,
    rst_n,
    ftd_ring_head_ready,
    ftd_ring_head_slot,
    ftd_eng_free,
    ftd_eng_setup_busy,
    ftd_ctl_assign,
    ftd_ctl_assign_engine
);

  localparam int CODE_SLOTS = 2;

  input logic clk;
  input logic rst_n;
  input logic ftd_ring_head_ready;
  input logic ftd_ring_head_slot;
  input logic [ENGINES-1:0] ftd_eng_free;
  input logic [ENGINES*CODE_SLOTS-1:0] ftd_eng_setup_busy;
  input logic ftd_ctl_assign;
  input logic [ENGINES-1:0] ftd_ctl_assign_engine;

  logic [ENGINES-1:0] same_slot_setup;
  logic [ENGINES-1:0] other_slot_setup;

  // Split each engine's set-up bits by the head frame's slot
  always_comb begin
    for (int engine = 0; engine < ENGINES; engine++) begin
      same_slot_setup[engine]  = ftd_eng_setup_busy[engine*CODE_SLOTS+ftd_ring_head_slot];
      other_slot_setup[engine] = ftd_eng_setup_busy[engine*CODE_SLOTS+!ftd_ring_head_slot];
    end
  end

  // No job of a slot starts during that slot's set-up
  a_no_job_during_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_ctl_assign |-> (ftd_ctl_assign_engine & same_slot_setup) == '0);

  // Assign only with a frame at the head
  a_assign_with_head :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_ctl_assign |-> ftd_ring_head_ready);

  // A set-up of the other slot holds no frame
  c_assign_beside_setup :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_ctl_assign && ((ftd_ctl_assign_engine & other_slot_setup) != '0));

  c_held_by_setup :
  cover property (@(posedge clk) disable iff (!rst_n)
      ftd_ring_head_ready && ((ftd_eng_free & same_slot_setup) != '0));

endmodule

bind ftd_ctl_sched ftd_ctl_sched_sva #(
    .ENGINES(ENGINES)
) u_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ftd_ring_head_ready(ftd_ring_head_ready),
    .ftd_ring_head_slot(ftd_ring_head_slot),
    .ftd_eng_free(ftd_eng_free),
    .ftd_eng_setup_busy(ftd_eng_setup_busy),
    .ftd_ctl_assign(ftd_ctl_assign),
    .ftd_ctl_assign_engine(ftd_ctl_assign_engine)
);
