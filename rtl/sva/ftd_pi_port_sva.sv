// Permutation RAM port checker

module ftd_pi_port_sva #(
    parameter int ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic write_trigger,
    input logic write_pending,
    input logic read_pending,
    input logic [ENGINES-1:0] fetch_request,
    input logic [ENGINES-1:0] fetch_grant,
    input logic ftd_csr_pi_load_valid,
    input logic ftd_csr_pi_commit,
    input logic ftd_csr_pi_rd_valid,
    input logic ftd_pi_rd_done
);

  logic [ENGINES-1:0] waited;

  // One user of the port per cycle, the register read first
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_grant));

  // A store held behind a register read keeps its word
  a_held_store_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (write_pending && read_pending) |-> !write_trigger);

  a_store_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) (write_pending && read_pending) |=> write_pending);

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) write_pending |-> fetch_grant == '0);

  a_register_read_next :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> fetch_grant == '0);

  // A register read completes in bounded time
  a_read_completes :
  assert property (@(posedge clk) disable iff (!rst_n) ftd_csr_pi_rd_valid |-> ##[1:6] ftd_pi_rd_done);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ftd_csr_pi_load_valid, ftd_csr_pi_commit, ftd_csr_pi_rd_valid}
  ));

  // No requester waits more than one round
  genvar engine;
  for (engine = 0; engine < ENGINES; engine++) begin : g_wait
    int unsigned wait_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_cycles <= 0;
      else if (!fetch_request[engine] || fetch_grant[engine]) wait_cycles <= 0;
      else if (!write_pending && !read_pending) wait_cycles <= wait_cycles + 1;
    end

    assign waited[engine] = wait_cycles >= ENGINES;

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) !waited[engine]);
  end

endmodule

bind ftd_pi ftd_pi_port_sva #(
    .ENGINES(ENGINES)
) u_pi_port_sva (
    .clk(clk),
    .rst_n(rst_n),
    .write_trigger(write_trigger),
    .write_pending(write_pending),
    .read_pending(read_pending),
    .fetch_request(fetch_request),
    .fetch_grant(fetch_grant),
    .ftd_csr_pi_load_valid(ftd_csr_pi_load_valid),
    .ftd_csr_pi_commit(ftd_csr_pi_commit),
    .ftd_csr_pi_rd_valid(ftd_csr_pi_rd_valid),
    .ftd_pi_rd_done(ftd_pi_rd_done)
);
