// Extrinsic access testbench

module tb_ftd_pi_xbank;

  localparam int N_MAX = 8920;
  localparam int PAIRS_MAX = N_MAX / 2;
  localparam int EXT_W = 7;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int HALF_TIMEOUT = 80_000;
  localparam int DONE_LATENCY = 12;
  localparam int WINDOW_PAIRS = 32;
  localparam int SCATTER_REACH = 48;
  localparam int BANKS = 4;
  localparam int WRITE_QUEUE = 6;
  localparam int HOLD_LEVEL = 4;

  // Table kinds of the model
  localparam int TABLE_RANDOM = 0;
  localparam int TABLE_HARNESS = 1;
  localparam int TABLE_ADVERSE = 2;

  // Write orders of the output stage model
  localparam int ORDER_WINDOW = 0;
  localparam int ORDER_SCATTER = 1;

  import "DPI-C" function int tb_xbank_load_table(
    input int kind,
    input int n,
    input int seed
  );
  import "DPI-C" function int tb_xbank_table_entry(input int k);

  logic clk;
  logic rst_n;
  logic [13:0] csr_n;
  logic half_start;
  logic half_c2;
  logic half_first;
  logic pi_valid;
  logic pi_ready;
  logic [27:0] pi_data;
  logic [1:0] pi_err;
  logic bm_valid;
  logic bm_ready;
  logic [11:0] bm_rs;
  logic [11:0] bm_r1;
  logic [11:0] bm_r2;
  logic [11:0] bm_r3;
  logic [7:0] bm_tx;
  logic [13:0] bm_k;
  logic bm_single;
  logic bm_last;
  logic in_valid;
  logic in_ready;
  logic [13:0] in_apri;
  logic [11:0] in_rs;
  logic [11:0] in_r1;
  logic [11:0] in_r2;
  logic [11:0] in_r3;
  logic [7:0] in_tx;
  logic [27:0] in_addr;
  logic in_single;
  logic [1:0] xw_valid;
  logic [27:0] xw_addr;
  logic [13:0] xw_data;
  logic half_done;
  logic hold;
  logic starve;
  logic xw_done;
  logic abandoned;
  logic table_err;

  ftd_pi_xbank u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n(csr_n),
      .ftd_seq_half_start(half_start),
      .ftd_seq_half_c2(half_c2),
      .ftd_seq_half_first(half_first),
      .ftd_pi_addr_valid(pi_valid),
      .ftd_pi_addr_ready(pi_ready),
      .ftd_pi_addr_data(pi_data),
      .ftd_pi_addr_err(pi_err),
      .ftd_bm_pair_valid(bm_valid),
      .ftd_bm_pair_ready(bm_ready),
      .ftd_bm_pair_rs(bm_rs),
      .ftd_bm_pair_r1(bm_r1),
      .ftd_bm_pair_r2(bm_r2),
      .ftd_bm_pair_r3(bm_r3),
      .ftd_bm_pair_tx(bm_tx),
      .ftd_bm_pair_k(bm_k),
      .ftd_bm_pair_single(bm_single),
      .ftd_bm_pair_last(bm_last),
      .ftd_siso_in_valid(in_valid),
      .ftd_siso_in_ready(in_ready),
      .ftd_siso_in_apri(in_apri),
      .ftd_siso_in_rs(in_rs),
      .ftd_siso_in_r1(in_r1),
      .ftd_siso_in_r2(in_r2),
      .ftd_siso_in_r3(in_r3),
      .ftd_siso_in_tx(in_tx),
      .ftd_siso_in_addr(in_addr),
      .ftd_siso_in_single(in_single),
      .ftd_llr_xw_valid(xw_valid),
      .ftd_llr_xw_addr(xw_addr),
      .ftd_llr_xw_data(xw_data),
      .ftd_llr_half_done(half_done),
      .ftd_eng_hold(hold),
      .ftd_eng_starve(starve),
      .ftd_pi_xw_done(xw_done),
      .ftd_eng_abandoned(abandoned),
      .ftd_eng_table_err(table_err)
  );

  // Frame and half settings
  int n;
  int pairs;
  int table_pi[N_MAX];
  bit c2;
  bit first;
  int flag_pair;
  logic [1:0] flag_bits;
  int abandon_pair;
  int pi_percent;
  int bm_percent;
  int core_percent;
  int write_percent;
  int write_order;

  // Reference extrinsic memory, as the writes taken have left it
  logic [EXT_W-1:0] memory[N_MAX];
  bit memory_known[N_MAX];

  // Step stream contents of the half
  logic [11:0] pair_rs[PAIRS_MAX];
  logic [11:0] pair_r1[PAIRS_MAX];
  logic [11:0] pair_r2[PAIRS_MAX];
  logic [11:0] pair_r3[PAIRS_MAX];
  logic [7:0] pair_tx[PAIRS_MAX];

  // Write queue occupancy as the bank rule gives it
  int queue_level[BANKS];

  // Progress of the half
  bit running;
  int pi_next;
  int bm_next;
  int core_next;
  bit pi_taken;
  bit bm_taken;
  bit writes_taken;
  int write_addr_pending[$];
  int write_window_pending[$];
  int writes_expected;
  int writes_landed;
  int done_delay;
  bit done_sent;
  int done_cycle;
  int xw_done_count;
  int table_err_count;
  bit abandoned_seen;
  int half_cycles;
  int hold_cycles;
  int starve_cycles;

  // Scoreboard
  int unsigned errors;
  int unsigned cycle;
  int unsigned pairs_checked;
  int unsigned halves_run;
  int unsigned total_hold;
  int unsigned total_starve;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, what);
  endtask

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_ftd_pi_xbank: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Expected address of one step of pair j
  function automatic int step_address(input int j, input int high);
    int k;
    k = 2 * j + high;
    if (c2 && !(abandon_pair >= 0 && j >= abandon_pair)) return table_pi[k];
    return k;
  endfunction

  // Check a pair handed to the core
  task automatic check_pair();
    int j;
    bit single;
    bit dummy;
    j = core_next;
    single = (n % 2 == 1) && (j == pairs - 1);
    dummy = c2 && abandon_pair >= 0 && j >= abandon_pair;
    if (j >= pairs) begin
      fail($sformatf("pair %0d handed past the %0d pairs of the half", j, pairs));
      return;
    end
    if (in_single != single) fail($sformatf("pair %0d: single %0d", j, in_single));
    if ({in_rs, in_r1, in_r2, in_r3, in_tx} != {pair_rs[j], pair_r1[j], pair_r2[j], pair_r3[j], pair_tx[j]})
      fail($sformatf("pair %0d: channel values differ from the step stream", j));
    for (int high = 0; high < 2 - int'(single); high++) begin
      int address;
      int got_address;
      logic [EXT_W-1:0] want;
      logic [EXT_W-1:0] got;
      address = step_address(j, high);
      got_address = int'(in_addr[14*high+:14]);
      got = in_apri[EXT_W*high+:EXT_W];
      if (got_address != address)
        fail($sformatf("pair %0d step %0d: address %0d, expected %0d", j, high, got_address, address
             ));
      if ((c2 && first) || dummy) begin
        want = '0;
      end else begin
        if (!memory_known[address]) fail($sformatf("address %0d read before any write", address));
        want = memory[address];
      end
      if (got !== want)
        fail($sformatf(
             "pair %0d step %0d: a-priori %0d at %0d, expected %0d", j, high, got, address, want));
      if (!dummy && !abandoned_seen && !abandoned) write_addr_pending.push_back(address);
      if (!dummy && !abandoned_seen && !abandoned) write_window_pending.push_back(j / WINDOW_PAIRS);
    end
    if (dummy && !abandoned) fail($sformatf("pair %0d of an abandoned half without the flag", j));
    pairs_checked++;
    core_next++;
  endtask

  // Sample every interface at the clock edge
  initial
    forever begin
      @(posedge clk);
      if (rst_n && running) begin
        half_cycles++;
        if (hold) hold_cycles++;
        if (starve) starve_cycles++;

        // Permutation stream
        pi_taken = pi_valid && pi_ready;
        if (pi_taken) begin
          if (pi_next == abandon_pair) fail($sformatf("flagged transfer %0d was taken", pi_next));
          pi_next++;
        end

        // Step stream and core
        bm_taken = bm_valid && bm_ready;
        if (in_valid && hold) fail("pair offered while the engine is held");
        if (bm_taken != (in_valid && in_ready)) fail("step stream and core transfer disagree");
        if (in_valid && in_ready) check_pair();
        if (bm_taken) bm_next++;

        // Hold follows the occupancy of the write queues
        begin
          bit level_reached;
          level_reached = 1'b0;
          for (int bank = 0; bank < BANKS; bank++) begin
            if (queue_level[bank] >= HOLD_LEVEL) level_reached = 1'b1;
          end
          if (hold != level_reached)
            fail($sformatf(
                 "hold %0d with write queue levels %0d %0d %0d %0d",
                 hold,
                 queue_level[0],
                 queue_level[1],
                 queue_level[2],
                 queue_level[3]
                 ));
          for (int bank = 0; bank < BANKS; bank++) begin
            if (queue_level[bank] > 0) queue_level[bank]--;
          end
        end

        // Extrinsic writes land while the engine is not held
        writes_taken = !hold;
        if (!hold) begin
          for (int step = 0; step < 2; step++) begin
            if (xw_valid[step] && !abandoned) begin
              logic [13:0] address;
              address = xw_addr[14*step+:14];
              memory[address] = xw_data[EXT_W*step+:EXT_W];
              memory_known[address] = 1'b1;
              writes_landed++;
              queue_level[int'(address[1:0])]++;
              if (queue_level[int'(address[1:0])] > WRITE_QUEUE)
                fail($sformatf("write queue %0d over %0d entries", int'(address[1:0]), WRITE_QUEUE
                     ));
            end
          end
        end

        // Abandon and end of half
        if (table_err) table_err_count++;
        if (abandoned && !half_start) abandoned_seen = 1'b1;
        if (xw_done) begin
          xw_done_count++;
          if (!done_sent) fail("end of half before the output stage finished");
          else if (cycle - done_cycle > DONE_LATENCY)
            fail($sformatf("end of half %0d cycles after the output stage", cycle - done_cycle));
          if (xw_valid != 2'b00 || write_addr_pending.size() != 0)
            fail("end of half with writes outstanding");
          for (int bank = 0; bank < BANKS; bank++) begin
            if (queue_level[bank] != 0)
              fail($sformatf("end of half with write queue %0d busy", bank));
          end
        end
      end
    end

  // Drive the permutation stream, holding an offer until it is taken
  initial
    forever begin
      @(negedge clk);
      if (!rst_n || !running || !c2 || pi_next >= pairs) begin
        pi_valid = 1'b0;
      end else if (!pi_valid || pi_taken) begin
        int j;
        j = pi_next;
        pi_valid = ($urandom_range(99) < pi_percent) || (j == flag_pair);
        pi_err = (j == flag_pair) ? flag_bits : 2'b00;
        if (j == flag_pair && flag_bits != 2'b10) begin
          pi_data = '0;
        end else begin
          pi_data[13:0]  = 14'(table_pi[2*j]);
          pi_data[27:14] = (2 * j + 1 < n) ? 14'(table_pi[2*j+1]) : 14'($urandom_range(16383));
        end
      end
      pi_taken = 1'b0;
    end

  // Drive the step stream
  initial
    forever begin
      @(negedge clk);
      if (!rst_n || !running || bm_next >= pairs) begin
        bm_valid = 1'b0;
      end else if (!bm_valid || bm_taken) begin
        int j;
        j = bm_next;
        bm_valid = ($urandom_range(99) < bm_percent);
        bm_rs = pair_rs[j];
        bm_r1 = pair_r1[j];
        bm_r2 = pair_r2[j];
        bm_r3 = pair_r3[j];
        bm_tx = pair_tx[j];
        bm_k = 14'(2 * j);
        bm_single = (n % 2 == 1) && (j == pairs - 1);
        bm_last = (j == pairs - 1);
      end
      bm_taken = 1'b0;
    end

  // Core readiness
  initial
    forever begin
      @(negedge clk);
      in_ready = rst_n && running && ($urandom_range(99) < core_percent);
    end

  // Output stage: two writes per cycle, kept while the engine is held
  initial
    forever begin
      @(negedge clk);
      half_done = 1'b0;
      if (!rst_n || !running) begin
        xw_valid = 2'b00;
        write_addr_pending.delete();
        write_window_pending.delete();
      end else if (xw_valid == 2'b00 || writes_taken) begin
        xw_valid = 2'b00;
        if (abandoned) begin
          write_addr_pending.delete();
          write_window_pending.delete();
        end else if (write_addr_pending.size() != 0 && $urandom_range(99) < write_percent) begin
          if (write_order == ORDER_WINDOW) begin
            // Release a window once the core has taken all of it, newest pair first
            int window;
            int last;
            window = write_window_pending[0];
            if (core_next >= pairs || core_next >= (window + 1) * WINDOW_PAIRS) begin
              last = 0;
              while (last + 1 < write_window_pending.size() &&
                     write_window_pending[last+1] == window)
              last++;
              // The two steps of a pair sit next to each other, low step first
              if (last > 0 && (last % 2 == 1)) begin
                xw_valid = 2'b11;
                xw_addr  = {14'(write_addr_pending[last]), 14'(write_addr_pending[last-1])};
                xw_data  = {7'($urandom_range(127)), 7'($urandom_range(127))};
                write_addr_pending.delete(last);
                write_window_pending.delete(last);
                write_addr_pending.delete(last - 1);
                write_window_pending.delete(last - 1);
              end else begin
                xw_valid = 2'b01;
                xw_addr  = {14'd0, 14'(write_addr_pending[last])};
                xw_data  = {7'd0, 7'($urandom_range(127))};
                write_addr_pending.delete(last);
                write_window_pending.delete(last);
              end
            end
          end else begin
            // Any two of the oldest writes, in either slot
            for (int step = 0; step < 2 && write_addr_pending.size() != 0; step++) begin
              int pick;
              pick = $urandom_range((write_addr_pending.size() < SCATTER_REACH) ? write_addr_pending.size() - 1 :
                  SCATTER_REACH - 1);
              if ($urandom_range(3) != 0) begin
                xw_valid[step] = 1'b1;
                xw_addr[14*step+:14] = 14'(write_addr_pending[pick]);
                xw_data[EXT_W*step+:EXT_W] = 7'($urandom_range(127));
                write_addr_pending.delete(pick);
                write_window_pending.delete(pick);
              end
            end
          end
        end
      end
      writes_taken = 1'b0;

      // Finish the half once every pair is through and every write is out
      if (rst_n && running && !done_sent && core_next >= pairs && xw_valid == 2'b00 &&
          write_addr_pending.size() == 0) begin
        if (done_delay > 0) begin
          done_delay--;
        end else begin
          half_done  = 1'b1;
          done_sent  = 1'b1;
          done_cycle = cycle;
        end
      end
    end

  // Load a table from the model
  task automatic load_table(input int kind, input int table_n, input int seed);
    if (tb_xbank_load_table(kind, table_n, seed) == 0) begin
      fail($sformatf("model gave no table of kind %0d for N = %0d", kind, table_n));
      return;
    end
    for (int k = 0; k < table_n; k++) table_pi[k] = tb_xbank_table_entry(k);
    n = table_n;
    pairs = (n + 1) / 2;
    csr_n = 14'(n);
  endtask

  // Run one half and check how it ended
  task automatic run_half(input bit half_is_c2, input bit half_is_first, input int flagged,
                          input logic [1:0] bits, input string label);
    int expected_abandon;
    string kind;
    string outcome;
    c2 = half_is_c2;
    first = half_is_first;
    flag_pair = half_is_c2 ? flagged : -1;
    flag_bits = bits;
    expected_abandon = -1;
    if (flag_pair >= 0 && (bits[0] || (bits[1] && !(n % 2 == 1 && flag_pair == pairs - 1))))
      expected_abandon = flag_pair;
    abandon_pair = expected_abandon;
    for (int j = 0; j < pairs; j++) begin
      pair_rs[j] = 12'($urandom());
      pair_r1[j] = 12'($urandom());
      pair_r2[j] = 12'($urandom());
      pair_r3[j] = 12'($urandom());
      pair_tx[j] = 8'($urandom());
    end
    pi_next = 0;
    bm_next = 0;
    core_next = 0;
    writes_landed = 0;
    writes_expected = (expected_abandon >= 0) ? -1 : n;
    done_delay = $urandom_range(3);
    done_sent = 1'b0;
    xw_done_count = 0;
    table_err_count = 0;
    abandoned_seen = 1'b0;
    half_cycles = 0;
    hold_cycles = 0;
    starve_cycles = 0;

    // Start the half
    @(negedge clk);
    half_start = 1'b1;
    half_c2 = c2;
    half_first = first;
    running = 1'b1;
    @(negedge clk);
    half_start = 1'b0;
    while (xw_done_count == 0 && half_cycles < HALF_TIMEOUT) @(negedge clk);
    repeat (4) @(negedge clk);
    running = 1'b0;

    // Check the outcome
    if (xw_done_count != 1) fail($sformatf("%s: %0d ends of half", label, xw_done_count));
    if (core_next != pairs)
      fail($sformatf("%s: %0d of %0d pairs reached the core", label, core_next, pairs));
    if (expected_abandon >= 0) begin
      if (table_err_count != 1) fail($sformatf("%s: %0d table errors", label, table_err_count));
      if (!abandoned_seen) fail($sformatf("%s: flagged entry did not abandon the half", label));
      if (pi_next != expected_abandon)
        fail($sformatf(
             "%s: %0d transfers taken before the flag at %0d", label, pi_next, expected_abandon));
    end else begin
      if (table_err_count != 0 || abandoned_seen)
        fail($sformatf("%s: abandoned without a flag", label));
      if (writes_landed != writes_expected)
        fail($sformatf("%s: %0d writes landed, expected %0d", label, writes_landed, writes_expected
             ));
      if (c2 && pi_next != pairs)
        fail($sformatf("%s: %0d of %0d transfers taken", label, pi_next, pairs));
    end
    halves_run++;
    total_hold += hold_cycles;
    total_starve += starve_cycles;
    kind = c2 ? (first ? "constituent 2, first" : "constituent 2") : "constituent 1";
    outcome = (expected_abandon >= 0) ? ", abandoned" : "";
    $display("[%0d] %s: N %0d, %s, %0d cycles, hold %0d, starve %0d%s", cycle, label, n, kind,
             half_cycles, hold_cycles, starve_cycles, outcome);
  endtask

  // Run a frame of whole iterations, optionally with a flagged transfer
  task automatic run_frame(input int iterations, input int flag_half, input int flagged,
                           input logic [1:0] bits, input string label);
    for (int half = 0; half < 2 * iterations; half++) begin
      bit flag_here;
      flag_here = (half == flag_half);
      run_half(half % 2 == 0, half == 0, flag_here ? flagged : -1, bits, $sformatf(
               "%s half %0d", label, half));
      if (flag_here && (bits[0] || (bits[1] && !(n % 2 == 1 && flagged == pairs - 1)))) break;
    end
  endtask

  // Set the traffic of the streams around the unit
  task automatic set_traffic(input int pi_rate, input int bm_rate, input int core_rate,
                             input int write_rate, input int order);
    pi_percent = pi_rate;
    bm_percent = bm_rate;
    core_percent = core_rate;
    write_percent = write_rate;
    write_order = order;
  endtask

  // Require the harness table to run without stalls at full rate
  task automatic expect_no_stall(input string label);
    if (hold_cycles != 0 || starve_cycles != 0)
      fail($sformatf(
           "%s: %0d hold and %0d starve cycles on the harness table",
           label,
           hold_cycles,
           starve_cycles
           ));
  endtask

  initial begin
    // Assert the reset with an edge, so the flops leave their random state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    pairs_checked = 0;
    halves_run = 0;
    total_hold = 0;
    total_starve = 0;
    running = 1'b0;
    half_start = 1'b0;
    half_c2 = 1'b0;
    half_first = 1'b0;
    half_done = 1'b0;
    pi_valid = 1'b0;
    pi_data = '0;
    pi_err = '0;
    bm_valid = 1'b0;
    in_ready = 1'b0;
    xw_valid = 2'b00;
    xw_addr = '0;
    xw_data = '0;
    flag_pair = -1;
    abandon_pair = -1;
    for (int k = 0; k < N_MAX; k++) memory_known[k] = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) queue_level[bank] = 0;
    csr_n = 14'd256;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released", cycle);

    // Harness table at full rate never stalls in constituent-2 halves
    load_table(TABLE_HARNESS, 1784, 0);
    set_traffic(100, 100, 100, 100, ORDER_WINDOW);
    run_half(1'b1, 1'b1, -1, 2'b00, "harness full rate half 0");
    expect_no_stall("harness full rate half 0");
    run_half(1'b0, 1'b0, -1, 2'b00, "harness full rate half 1");
    if (hold_cycles != 0) fail("harness table held a constituent-1 half");
    run_half(1'b1, 1'b0, -1, 2'b00, "harness full rate half 2");
    expect_no_stall("harness full rate half 2");
    run_half(1'b0, 1'b0, -1, 2'b00, "harness full rate half 3");

    // Harness table with gaps everywhere
    set_traffic(70, 80, 60, 70, ORDER_SCATTER);
    run_frame(2, -1, -1, 2'b00, "harness gaps");

    // Random tables, full rate and with gaps, both write orders
    load_table(TABLE_RANDOM, 2000, 7);
    set_traffic(100, 100, 100, 100, ORDER_WINDOW);
    run_frame(2, -1, -1, 2'b00, "random window");
    set_traffic(100, 100, 100, 100, ORDER_SCATTER);
    run_frame(2, -1, -1, 2'b00, "random scatter");
    set_traffic(50, 90, 40, 100, ORDER_SCATTER);
    run_frame(1, -1, -1, 2'b00, "random slow core");

    // Adversarial table at a smaller N
    load_table(TABLE_ADVERSE, 1784, 0);
    set_traffic(100, 100, 100, 100, ORDER_WINDOW);
    run_frame(2, -1, -1, 2'b00, "adverse");

    // Odd N, shortest N, and an ignored flag on the unused high entry
    load_table(TABLE_RANDOM, 1001, 9);
    set_traffic(90, 90, 90, 90, ORDER_SCATTER);
    run_frame(2, 2, (1001 + 1) / 2 - 1, 2'b10, "odd");
    load_table(TABLE_RANDOM, 256, 3);
    run_frame(2, -1, -1, 2'b00, "short");

    // Flagged entries: low, high and both, in a later and in the first half
    load_table(TABLE_RANDOM, 1784, 11);
    set_traffic(100, 100, 100, 100, ORDER_WINDOW);
    run_frame(2, 2, 300, 2'b01, "flag low");
    run_frame(1, -1, -1, 2'b00, "after flag");
    set_traffic(80, 80, 80, 80, ORDER_SCATTER);
    run_frame(2, 2, 45, 2'b10, "flag high");
    run_frame(1, 0, 0, 2'b11, "flag first");
    run_frame(1, -1, -1, 2'b00, "after flag");

    // Reset in mid-half, then a half in the first cycle after it
    load_table(TABLE_RANDOM, 2000, 13);
    set_traffic(100, 100, 100, 100, ORDER_SCATTER);
    fork
      run_half(1'b1, 1'b1, -1, 2'b00, "interrupted");
    join_none
    repeat ($urandom_range(900, 300)) @(negedge clk);
    disable fork;
    #2 rst_n = 1'b0;
    running = 1'b0;
    half_start = 1'b0;
    repeat (2) @(negedge clk);
    for (int bank = 0; bank < BANKS; bank++) queue_level[bank] = 0;
    #2 rst_n = 1'b1;
    $display("[%0d] reset under traffic released", cycle);
    for (int k = 0; k < N_MAX; k++) memory_known[k] = 1'b0;
    run_frame(2, -1, -1, 2'b00, "after reset");

    $display("halves %0d, pairs checked %0d, hold %0d, starve %0d", halves_run, pairs_checked,
             total_hold, total_starve);
    if (errors == 0) $display("PASS tb_ftd_pi_xbank");
    else $display("FAIL tb_ftd_pi_xbank: %0d errors", errors);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_ftd_pi_xbank failed");
  end

endmodule
