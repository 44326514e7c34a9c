// Permutation table testbench

module tb_ftd_pi #(
    parameter int ENGINES = 4,
    parameter int RADIX   = 2
);

  localparam int STEPS = RADIX / 2;
  localparam int ENTRY_W = 14;
  localparam int N_MAX = 8920;
  localparam int WORDS = 1115;
  localparam int CODE_W = 120;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int EVENT_LATENCY = 4;
  localparam int STARTUP_STALLS = 8;

  // Fault kinds of a stored word
  localparam int FAULT_NONE = 0;
  localparam int FAULT_SINGLE = 1;
  localparam int FAULT_DOUBLE = 2;

  logic clk;
  logic rst_n;
  logic [13:0] csr_n;
  logic load_valid;
  logic [13:0] load_index;
  logic [ENTRY_W-1:0] load_data;
  logic commit;
  logic [17:0] inject;
  logic rd_valid;
  logic [13:0] rd_index;
  logic rd_done;
  logic [ENTRY_W-1:0] rd_data;
  logic [1:0] rd_flags;
  logic [ENGINES-1:0] restart;
  logic [ENGINES-1:0] flush;
  logic [ENGINES-1:0] addr_valid;
  logic [ENGINES-1:0] addr_ready;
  logic [ENGINES*STEPS*ENTRY_W-1:0] addr_data;
  logic [ENGINES*STEPS-1:0] addr_err;
  logic ecc_corr;
  logic ecc_uncorr;

  ftd_pi #(
      .ENGINES(ENGINES),
      .RADIX  (RADIX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ftd_csr_n(csr_n),
      .ftd_csr_pi_load_valid(load_valid),
      .ftd_csr_pi_load_index(load_index),
      .ftd_csr_pi_load_data(load_data),
      .ftd_csr_pi_commit(commit),
      .ftd_csr_pi_inject(inject),
      .ftd_csr_pi_rd_valid(rd_valid),
      .ftd_csr_pi_rd_index(rd_index),
      .ftd_pi_rd_done(rd_done),
      .ftd_pi_rd_data(rd_data),
      .ftd_pi_rd_flags(rd_flags),
      .ftd_seq_pi_restart(restart),
      .ftd_seq_pi_flush(flush),
      .ftd_pi_addr_valid(addr_valid),
      .ftd_pi_addr_ready(addr_ready),
      .ftd_pi_addr_data(addr_data),
      .ftd_pi_addr_err(addr_err),
      .ftd_pi_ecc_corr(ecc_corr),
      .ftd_pi_ecc_uncorr(ecc_uncorr)
  );

  // Table as loaded
  int table_n;
  int unsigned table_entry[N_MAX];
  int word_fault[WORDS];
  int singles_loaded;
  int doubles_loaded;

  // Scoreboard
  int unsigned errors;
  int unsigned cycle;
  int unsigned entries_checked;
  int unsigned flagged_entries;
  int unsigned streams_completed;
  int unsigned restarts_issued;
  int unsigned flushes_issued;
  int unsigned corr_events;
  int unsigned uncorr_events;
  int unsigned corr_reads;
  int unsigned uncorr_reads;
  int unsigned stall_cycles;
  int unsigned stall_allowance;
  int unsigned store_cycles;

  // Per-engine stream state
  bit streams_enabled;
  bit stream_on[ENGINES];
  int next_k[ENGINES];
  int ready_percent[ENGINES];
  int idle_wait[ENGINES];
  int event_percent;
  bit full_ready;
  bit manual_drive;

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
      $display("FAIL tb_ftd_pi: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Count events and the reads that must cause them
  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (u_dut.ram_en && u_dut.ram_we) store_cycles++;
        if (ecc_corr) corr_events++;
        if (ecc_uncorr) uncorr_events++;
        if (u_dut.ram_en && !u_dut.ram_we) begin
          if (word_fault[u_dut.ram_addr] == FAULT_SINGLE) corr_reads++;
          if (word_fault[u_dut.ram_addr] == FAULT_DOUBLE) uncorr_reads++;
        end
      end
    end

  // Check every entry handed to an engine
  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int e = 0; e < ENGINES; e++) begin
          if (addr_valid[e] && (!stream_on[e] || next_k[e] >= table_n)) begin
            fail($sformatf(
                 "engine %0d: entry offered past its stream (k %0d, on %0d)",
                 e,
                 next_k[e],
                 stream_on[e]
                 ));
          end
          if (addr_valid[e] && addr_ready[e] && stream_on[e] && next_k[e] < table_n) begin
            // A transfer holds STEPS entries, and the high entry of the last
            // transfer of an odd table belongs to no step.
            for (int s = 0; s < STEPS && next_k[e] + s < table_n; s++) begin
              int k;
              int unsigned got;
              bit flagged;
              k = next_k[e] + s;
              got = 32'(addr_data[(e*STEPS+s)*ENTRY_W+:ENTRY_W]);
              flagged = addr_err[e*STEPS+s];
              if (word_fault[k/8] == FAULT_DOUBLE) begin
                flagged_entries++;
                if (!flagged)
                  fail($sformatf("engine %0d: entry %0d of a double-error word not flagged", e, k));
                if (got != 0)
                  fail($sformatf("engine %0d: flagged entry %0d carries %0d", e, k, got));
              end else begin
                if (flagged)
                  fail($sformatf("engine %0d: entry %0d flagged without a double error", e, k));
                if (got != table_entry[k]) begin
                  fail($sformatf(
                       "engine %0d: entry %0d is %0d, expected %0d", e, k, got, table_entry[k]));
                end
              end
              entries_checked++;
            end
            next_k[e] = (next_k[e] + STEPS < table_n) ? next_k[e] + STEPS : table_n;
            if (next_k[e] == table_n) streams_completed++;
          end
          if (full_ready && stream_on[e] && addr_ready[e] && !addr_valid[e] &&
            next_k[e] < table_n) begin
            stall_cycles++;
          end
          if (restart[e]) begin
            next_k[e] = 0;
            stream_on[e] = 1'b1;
          end
          if (flush[e]) stream_on[e] = 1'b0;
        end
      end
    end

  // Drive each engine: ready pattern, restarts and flushes
  initial
    forever begin
      @(negedge clk);
      for (int e = 0; e < ENGINES && !manual_drive; e++) begin
        restart[e] = 1'b0;
        flush[e] = 1'b0;
        addr_ready[e] = 1'b0;
        if (rst_n && streams_enabled) begin
          if (!stream_on[e] || next_k[e] >= table_n) begin
            if (idle_wait[e] > 0) begin
              idle_wait[e]--;
            end else begin
              restart[e] = 1'b1;
              restarts_issued++;
              if (full_ready) stall_allowance += STARTUP_STALLS;
            end
          end else if ($urandom_range(9999) < event_percent) begin
            if ($urandom_range(1) != 0) begin
              restart[e] = 1'b1;
              restarts_issued++;
            end else begin
              flush[e] = 1'b1;
              flushes_issued++;
              idle_wait[e] = $urandom_range(40);
            end
          end else begin
            addr_ready[e] = ($urandom_range(99) < ready_percent[e]);
          end
        end
      end
    end

  // Idle inputs
  task automatic quiet_inputs();
    load_valid = 1'b0;
    load_index = '0;
    load_data = '0;
    commit = 1'b0;
    inject = '0;
    rd_valid = 1'b0;
    rd_index = '0;
  endtask

  task automatic clear_streams();
    for (int e = 0; e < ENGINES; e++) begin
      stream_on[e] = 1'b0;
      next_k[e] = 0;
      idle_wait[e] = 0;
    end
  endtask

  // Pick an injection for one word
  function automatic logic [17:0] fault_field(input int kind);
    int a;
    int b;
    a = $urandom_range(CODE_W - 1);
    do b = $urandom_range(CODE_W - 1); while (b == a);
    case (kind)
      FAULT_SINGLE:
      if ($urandom_range(1) != 0) return 18'(a) | (18'd1 << 16);
      else return (18'(b) << 8) | (18'd1 << 17);
      FAULT_DOUBLE: return 18'(a) | (18'(b) << 8) | (18'd3 << 16);
      default: begin
        // Disabled fields must not flip anything
        return 18'(a) | (18'(b) << 8);
      end
    endcase
  endfunction

  // Load a random permutation, faults on some words, commit the last one
  task automatic load_table(input int n, input int fault_percent);
    int perm  [];
    int words;
    perm = new[n];
    for (int i = 0; i < n; i++) perm[i] = i;
    perm.shuffle();
    words   = (n + 7) / 8;
    table_n = n;
    for (int w = 0; w < WORDS; w++) word_fault[w] = FAULT_NONE;
    singles_loaded = 0;
    doubles_loaded = 0;
    store_cycles   = 0;
    @(negedge clk);
    csr_n = 14'(n);
    for (int w = 0; w < words; w++) begin
      int kind;
      int roll;
      roll = $urandom_range(99);
      kind = (roll < fault_percent) ? FAULT_SINGLE :
          (roll < 2 * fault_percent) ? FAULT_DOUBLE : FAULT_NONE;
      word_fault[w] = kind;
      if (kind == FAULT_SINGLE) singles_loaded++;
      if (kind == FAULT_DOUBLE) doubles_loaded++;
      inject = fault_field(kind);
      for (int s = 0; s < 8 && 8 * w + s < n; s++) begin
        repeat ($urandom_range(2)) @(negedge clk);
        load_valid = 1'b1;
        load_index = 14'(8 * w + s);
        load_data = 14'(perm[8*w+s]);
        table_entry[8*w+s] = perm[8*w+s];
        @(negedge clk);
        load_valid = 1'b0;
      end
      if (n % 8 != 0 && w == words - 1) begin
        commit = 1'b1;
        @(negedge clk);
        commit = 1'b0;
      end
      inject = '0;
    end
    repeat (4) @(negedge clk);
    if (store_cycles != words)
      fail($sformatf("%0d stores while %0d words were written", store_cycles, words));
    $display("[%0d] loaded N = %0d: %0d words, %0d single and %0d double faults", cycle, n, words,
             singles_loaded, doubles_loaded);
  endtask

  // Read entries through the register port and check data, flags and events
  task automatic read_entries(input int count);
    int unsigned corr_before;
    int unsigned uncorr_before;
    int unsigned expect_corr;
    int unsigned expect_uncorr;
    corr_before   = corr_events;
    uncorr_before = uncorr_events;
    expect_corr   = 0;
    expect_uncorr = 0;
    for (int r = 0; r < count; r++) begin
      int k;
      int waited;
      k = (r < table_n) ? r : $urandom_range(table_n - 1);
      @(negedge clk);
      rd_valid = 1'b1;
      rd_index = 14'(k);
      @(negedge clk);
      rd_valid = 1'b0;
      waited   = 0;
      while (!rd_done && waited < 20) begin
        @(negedge clk);
        waited++;
      end
      if (!rd_done) begin
        fail($sformatf("register read of entry %0d never completed", k));
        continue;
      end
      case (word_fault[k/8])
        FAULT_DOUBLE: begin
          expect_uncorr++;
          if (rd_flags != 2'b10)
            fail($sformatf("read %0d: flags %b, expected uncorrectable", k, rd_flags));
        end
        FAULT_SINGLE: begin
          expect_corr++;
          if (rd_flags != 2'b01)
            fail($sformatf("read %0d: flags %b, expected corrected", k, rd_flags));
          if (rd_data != 14'(table_entry[k]))
            fail($sformatf("read %0d: %0d, expected %0d", k, rd_data, table_entry[k]));
        end
        default: begin
          if (rd_flags != 2'b00) fail($sformatf("read %0d: flags %b on a clean word", k, rd_flags));
          if (rd_data != 14'(table_entry[k]))
            fail($sformatf("read %0d: %0d, expected %0d", k, rd_data, table_entry[k]));
        end
      endcase
    end
    repeat (EVENT_LATENCY) @(negedge clk);
    if (corr_events - corr_before != expect_corr) begin
      fail($sformatf(
           "register reads: %0d corrected events, expected %0d",
           corr_events - corr_before,
           expect_corr
           ));
    end
    if (uncorr_events - uncorr_before != expect_uncorr) begin
      fail($sformatf(
           "register reads: %0d uncorrectable events, expected %0d",
           uncorr_events - uncorr_before,
           expect_uncorr
           ));
    end
    $display("[%0d] register reads: %0d entries, %0d corrected, %0d uncorrectable", cycle, count,
             expect_corr, expect_uncorr);
  endtask

  // Rewrite a clean word with a register read requested around its store
  // A read requested up to the cycle of the store's last load returns the old
  // entry, and a read requested later returns the new one.
  task automatic read_around_store();
    for (int offset = -2; offset <= 2; offset++) begin
      int word;
      int slot;
      int old_entry;
      int new_entry [8];
      int want;
      int answered;
      do word = $urandom_range(table_n / 8 - 1); while (word_fault[word] != FAULT_NONE);
      slot = $urandom_range(7);
      old_entry = table_entry[8*word+slot];
      for (int s = 0; s < 8; s++) new_entry[s] = table_entry[8*word+(s+1)%8];

      // Load the word, with the read placed relative to the last load
      want = (offset <= 0) ? old_entry : new_entry[slot];
      answered = 0;
      for (int cycle_index = 0; cycle_index < 20; cycle_index++) begin
        @(negedge clk);
        if (rd_done) begin
          answered++;
          if (rd_data != 14'(want))
            fail($sformatf(
                 "read %0d cycles from the store: %0d, expected %0d", offset, rd_data, want));
        end
        load_valid = cycle_index < 8;
        load_index = 14'(8 * word + cycle_index % 8);
        load_data  = 14'(new_entry[cycle_index%8]);
        rd_valid   = cycle_index == 7 + offset;
        rd_index   = 14'(8 * word + slot);
      end
      for (int s = 0; s < 8; s++) table_entry[8*word+s] = new_entry[s];
      if (answered != 1)
        fail($sformatf("read %0d cycles from the store answered %0d times", offset, answered));
    end
    $display("[%0d] register reads around a store checked", cycle);
  endtask

  // Run the engines for a while, then let the streams drain and compare events
  task automatic run_streams(input int cycles, input int ready_low, input int ready_high,
                             input int events);
    int unsigned checked_before;
    int unsigned completed_before;
    for (int e = 0; e < ENGINES; e++) ready_percent[e] = $urandom_range(ready_high, ready_low);
    event_percent = events;
    full_ready = (ready_low == 100) && (events == 0);
    stall_cycles = 0;
    stall_allowance = 0;
    checked_before = entries_checked;
    completed_before = streams_completed;
    @(negedge clk);
    streams_enabled = 1'b1;
    repeat (cycles) @(negedge clk);
    streams_enabled = 1'b0;
    flush_all();
    repeat (EVENT_LATENCY) @(negedge clk);
    if (corr_events != corr_reads)
      fail($sformatf(
           "%0d corrected events for %0d reads of single-error words", corr_events, corr_reads));
    if (uncorr_events != uncorr_reads)
      fail($sformatf(
           "%0d uncorrectable events for %0d reads of double-error words",
           uncorr_events,
           uncorr_reads
           ));
    if (full_ready && stall_cycles > stall_allowance) begin
      fail($sformatf(
           "streams stalled %0d cycles with every engine ready (allowed %0d)",
           stall_cycles,
           stall_allowance
           ));
    end
    if (events == 0 && streams_completed == completed_before)
      fail("no stream completed in the phase");
    if (entries_checked - checked_before < cycles / 10)
      fail("streams moved fewer than one entry in ten cycles");
    $display("[%0d] streams: ready %0d..%0d%%, %0d entries, %0d streams completed, %0d stalls",
             cycle, ready_low, ready_high, entries_checked - checked_before,
             streams_completed - completed_before, stall_cycles);
  endtask

  // Flush every engine for one cycle
  task automatic flush_all();
    manual_drive = 1'b1;
    @(negedge clk);
    restart = '0;
    addr_ready = '0;
    flush = '1;
    @(negedge clk);
    flush = '0;
    manual_drive = 1'b0;
    clear_streams();
  endtask

  // Match the event counters to the reads seen so far
  task automatic sync_event_counts();
    corr_reads   = corr_events;
    uncorr_reads = uncorr_events;
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    entries_checked = 0;
    flagged_entries = 0;
    streams_completed = 0;
    restarts_issued = 0;
    flushes_issued = 0;
    corr_events = 0;
    uncorr_events = 0;
    corr_reads = 0;
    uncorr_reads = 0;
    streams_enabled = 1'b0;
    full_ready = 1'b0;
    manual_drive = 1'b0;
    event_percent = 0;
    csr_n = 14'd256;
    restart = '0;
    flush = '0;
    addr_ready = '0;
    table_n = 0;
    for (int w = 0; w < WORDS; w++) word_fault[w] = FAULT_NONE;
    quiet_inputs();
    clear_streams();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released, %0d engines, radix %0d", cycle, ENGINES, RADIX);

    // Table not a multiple of eight, all faults
    load_table(1783, 6);
    read_entries(1783);
    run_streams(20000, 100, 100, 0);
    run_streams(30000, 25, 90, 3);

    // Shortest table, clean, full-rate streams
    load_table(256, 0);
    read_entries(300);
    read_around_store();
    run_streams(8000, 100, 100, 0);
    run_streams(8000, 30, 100, 50);

    // Longest table with faults
    load_table(8920, 3);
    read_entries(400);
    run_streams(40000, 100, 100, 0);
    run_streams(60000, 30, 100, 1);

    // Reset under traffic, then an access in the first cycle after it
    streams_enabled = 1'b1;
    for (int e = 0; e < ENGINES; e++) ready_percent[e] = 70;
    event_percent = 0;
    full_ready = 1'b0;
    repeat ($urandom_range(3000, 500)) @(negedge clk);
    #2 rst_n = 1'b0;
    streams_enabled = 1'b0;
    clear_streams();
    repeat (2) @(negedge clk);
    manual_drive = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset under traffic released", cycle);
    sync_event_counts();
    rd_valid = 1'b1;
    rd_index = 14'd5;
    restart = '1;
    addr_ready = '1;
    @(negedge clk);
    rd_valid = 1'b0;
    restart = '0;
    manual_drive = 1'b0;
    streams_enabled = 1'b1;
    repeat (40) @(negedge clk);
    streams_enabled = 1'b0;
    flush_all();
    repeat (EVENT_LATENCY + 8) @(negedge clk);
    sync_event_counts();
    read_entries(64);
    run_streams(40000, 60, 100, 0);

    // Reload while nothing streams, odd length
    load_table(1001, 8);
    read_entries(1001);
    run_streams(20000, 60, 100, 10);

    $display("entries checked %0d, flagged %0d, streams %0d, restarts %0d, flushes %0d",
             entries_checked, flagged_entries, streams_completed, restarts_issued, flushes_issued);
    $display("events: %0d corrected, %0d uncorrectable", corr_events, uncorr_events);
    if (flagged_entries == 0) fail("no flagged entry was delivered");
    if (errors == 0) $display("PASS tb_ftd_pi (%0d engines, radix %0d)", ENGINES, RADIX);
    else $display("FAIL tb_ftd_pi (%0d engines, radix %0d): %0d errors", ENGINES, RADIX, errors);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_ftd_pi failed");
  end

endmodule
