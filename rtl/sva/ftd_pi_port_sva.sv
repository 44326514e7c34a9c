// Permutation RAM port checker

module ftd_pi_port_sva #(
    parameter int ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic write_trigger,
    input logic write_pending,
    input logic read_pending,
    input logic register_grant,
    input logic [ENGINES-1:0] fetch_request,
    input logic [ENGINES-1:0] fetch_grant,
    input logic ftd_csr_pi_load_valid,
    input logic ftd_csr_pi_commit,
    input logic ftd_pi_load_done,
    input logic ftd_csr_pi_rd_valid,
    input logic ftd_pi_rd_done
);

  // Cycles from the handover of a register access to its done pulse
  localparam int STORE_BOUND = ENGINES + 2;
  localparam int READ_BOUND = ENGINES + 4;

  logic handover;
  logic access_open;
  logic register_request;
  int unsigned register_wait;

  assign handover = ftd_csr_pi_load_valid || ftd_csr_pi_commit || ftd_csr_pi_rd_valid;
  assign register_request = write_pending || read_pending;

  // Track the access handed over until its done pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) access_open <= 1'b0;
    else if (write_trigger || ftd_csr_pi_rd_valid) access_open <= 1'b1;
    else if (ftd_pi_load_done || ftd_pi_rd_done) access_open <= 1'b0;
  end

  // One user of the port per cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({register_grant, fetch_grant}));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) register_grant |-> register_request);

  // One register access at a time
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover |-> !access_open || ftd_pi_load_done || ftd_pi_rd_done);

  a_single_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ftd_csr_pi_load_valid || ftd_csr_pi_commit, ftd_csr_pi_rd_valid}
  ));

  a_not_both_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_pending && read_pending));

  // A register access completes within its bound
  a_stage_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_csr_pi_load_valid && !write_trigger |=> ftd_pi_load_done);

  a_store_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_trigger |-> ##[2:STORE_BOUND] ftd_pi_load_done);

  a_read_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_csr_pi_rd_valid |-> ##[4:READ_BOUND] ftd_pi_rd_done);

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      ftd_pi_load_done || ftd_pi_rd_done |-> access_open || $past(
      ftd_csr_pi_load_valid
  ));

  // The register port waits at most one grant of each engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) register_wait <= 0;
    else if (!register_request || register_grant) register_wait <= 0;
    else register_wait <= register_wait + 1;
  end

  a_register_fair :
  assert property (@(posedge clk) disable iff (!rst_n) register_wait <= ENGINES);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ftd_csr_pi_load_valid, ftd_csr_pi_commit, ftd_csr_pi_rd_valid}
  ));

  // A prefetch waits at most one grant of each other engine and one register access
  genvar engine;
  for (engine = 0; engine < ENGINES; engine++) begin : g_wait
    int unsigned wait_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_cycles <= 0;
      else if (!fetch_request[engine] || fetch_grant[engine]) wait_cycles <= 0;
      else wait_cycles <= wait_cycles + 1;
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= ENGINES);

    c_waited_for_register :
    cover property (@(posedge clk) disable iff (!rst_n)
        fetch_request[engine] && register_grant && (wait_cycles == ENGINES - 1));
  end

  c_register_waited :
  cover property (@(posedge clk) disable iff (!rst_n) register_grant && (register_wait == ENGINES));

endmodule

bind ftd_pi ftd_pi_port_sva #(
    .ENGINES(ENGINES)
) u_pi_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .write_trigger(write_trigger),
    .write_pending(write_pending),
    .read_pending(read_pending),
    .register_grant(register_grant),
    .fetch_request(fetch_request),
    .fetch_grant(fetch_grant),
    .ftd_csr_pi_load_valid(ftd_csr_pi_load_valid),
    .ftd_csr_pi_commit(ftd_csr_pi_commit),
    .ftd_pi_load_done(ftd_pi_load_done),
    .ftd_csr_pi_rd_valid(ftd_csr_pi_rd_valid),
    .ftd_pi_rd_done(ftd_pi_rd_done)
);
