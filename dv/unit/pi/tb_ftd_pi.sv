// Permutation table testbench

module tb_ftd_pi #(
    parameter int ENGINES = 4,
    parameter int RADIX   = 2
);

  localparam int STEPS = RADIX / 2;
  localparam int SLOTS = 2;
  localparam int ENTRY_W = 14;
  localparam int N_MAX = 8920;
  localparam int WORDS = 1115;
  localparam int CODE_W = 120;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int EVENT_LATENCY = 4;
  localparam int STARTUP_STALLS = 8;

  // Waits of the port, counted in cycles from the cycle of the request
  localparam int STAGE_WAIT = 1;
  localparam int STORE_BOUND = ENGINES + 2;
  localparam int READ_FREE = 4;
  localparam int READ_BOUND = ENGINES + 4;
  localparam int FETCH_BOUND = ENGINES;

  // Fault kinds of a stored word
  localparam int FAULT_NONE = 0;
  localparam int FAULT_SINGLE = 1;
  localparam int FAULT_DOUBLE = 2;

  // Slot choice at a restart
  localparam int PICK_SLOT0 = 0;
  localparam int PICK_SLOT1 = 1;
  localparam int PICK_EITHER = 2;

  logic clk;
  logic rst_n;
  logic [SLOTS*14-1:0] csr_n;
  logic [SLOTS*11-1:0] csr_base;
  logic [ENGINES-1:0] eng_slot;
  logic load_valid;
  logic [13:0] load_index;
  logic [ENTRY_W-1:0] load_data;
  logic commit;
  logic load_done;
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
      .ftd_csr_pi_base(csr_base),
      .ftd_eng_slot(eng_slot),
      .ftd_csr_pi_load_valid(load_valid),
      .ftd_csr_pi_load_index(load_index),
      .ftd_csr_pi_load_data(load_data),
      .ftd_csr_pi_commit(commit),
      .ftd_pi_load_done(load_done),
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

  // RAM contents as loaded, by absolute entry index and by word
  int unsigned ram_entry[WORDS*8];
  int word_fault[WORDS];
  int singles_loaded;
  int doubles_loaded;

  // Slot regions
  int slot_n[SLOTS];
  int slot_base[SLOTS];
  bit slot_loaded[SLOTS];

  // Scoreboard
  int unsigned errors;
  int unsigned cycle;
  int unsigned entries_checked;
  int unsigned flagged_entries;
  int unsigned flagged_by_slot[SLOTS];
  int unsigned streams_completed;
  int unsigned streams_by_slot[SLOTS];
  int unsigned restarts_issued;
  int unsigned flushes_issued;
  int unsigned corr_events;
  int unsigned uncorr_events;
  int unsigned corr_reads;
  int unsigned uncorr_reads;
  int unsigned stall_cycles;
  int unsigned stall_allowance;
  int unsigned store_cycles;
  int unsigned register_cycles;
  int unsigned region_faults;

  // Waits measured at the ports
  int unsigned store_count;
  int unsigned store_wait_max;
  int unsigned stores_delayed;
  int unsigned read_count;
  int unsigned read_wait_max;
  int unsigned reads_delayed;
  int unsigned fetch_wait[ENGINES];
  int unsigned fetch_wait_max;

  // Per-engine stream state
  bit streams_enabled;
  bit stream_on[ENGINES];
  int stream_slot[ENGINES];
  int next_k[ENGINES];
  int ready_percent[ENGINES];
  int idle_wait[ENGINES];
  int event_percent;
  int slot_pick;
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

  // Entry k of the stream of a slot
  function automatic int unsigned slot_entry(input bit slot, input int k);
    return ram_entry[8*slot_base[slot]+k];
  endfunction

  function automatic int slot_fault(input bit slot, input int k);
    return word_fault[slot_base[slot]+k/8];
  endfunction

  // Count port uses, events and the reads that must cause them
  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (u_dut.ram_en && u_dut.ram_we) store_cycles++;
        if (u_dut.ram_en && u_dut.register_grant) register_cycles++;
        if (ecc_corr) corr_events++;
        if (ecc_uncorr) uncorr_events++;
        if (u_dut.ram_en && !u_dut.ram_we) begin
          if (word_fault[u_dut.ram_addr] == FAULT_SINGLE) corr_reads++;
          if (word_fault[u_dut.ram_addr] == FAULT_DOUBLE) uncorr_reads++;
        end
      end
    end

  // Measure how long each engine's fetch waits for the port
  initial
    forever begin
      @(posedge clk);
      for (int e = 0; e < ENGINES; e++) begin
        if (!rst_n || !u_dut.fetch_request[e] || u_dut.fetch_grant[e]) begin
          fetch_wait[e] = 0;
        end else begin
          fetch_wait[e]++;
          if (fetch_wait[e] > fetch_wait_max) fetch_wait_max = fetch_wait[e];
          if (fetch_wait[e] == FETCH_BOUND + 1)
            fail($sformatf("engine %0d: fetch waited past %0d cycles", e, FETCH_BOUND));
        end
      end
    end

  // Check every entry handed to an engine and every word it reads
  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (u_dut.ram_en && !u_dut.ram_we && !u_dut.register_grant) begin
          int e;
          int word;
          int s;
          e = int'(u_dut.grant_engine);
          word = int'(u_dut.ram_addr);
          s = stream_slot[e];
          if (word < slot_base[s] || word >= slot_base[s] + (slot_n[s] + 7) / 8) begin
            region_faults++;
            fail($sformatf("engine %0d read word %0d outside the region of slot %0d", e, word, s));
          end
        end
        for (int e = 0; e < ENGINES; e++) begin
          int s;
          int n;
          s = stream_slot[e];
          n = slot_n[s];
          if (addr_valid[e] && (!stream_on[e] || next_k[e] >= n)) begin
            fail($sformatf(
                 "engine %0d: entry offered past its stream (k %0d, on %0d)",
                 e,
                 next_k[e],
                 stream_on[e]
                 ));
          end
          if (addr_valid[e] && addr_ready[e] && stream_on[e] && next_k[e] < n) begin
            // A transfer holds STEPS entries, and the high entry of the last
            // transfer of an odd table belongs to no step.
            for (int step = 0; step < STEPS && next_k[e] + step < n; step++) begin
              int k;
              int unsigned got;
              bit flagged;
              k = next_k[e] + step;
              got = 32'(addr_data[(e*STEPS+step)*ENTRY_W+:ENTRY_W]);
              flagged = addr_err[e*STEPS+step];
              if (slot_fault(1'(s), k) == FAULT_DOUBLE) begin
                flagged_entries++;
                flagged_by_slot[s]++;
                if (!flagged)
                  fail($sformatf(
                       "engine %0d slot %0d: entry %0d of a double-error word not flagged", e, s, k
                       ));
                if (got != 0)
                  fail($sformatf("engine %0d: flagged entry %0d carries %0d", e, k, got));
              end else begin
                if (flagged)
                  fail($sformatf(
                       "engine %0d slot %0d: entry %0d flagged without a double error", e, s, k));
                if (got != slot_entry(1'(s), k)) begin
                  fail($sformatf(
                       "engine %0d slot %0d: entry %0d is %0d, expected %0d",
                       e,
                       s,
                       k,
                       got,
                       slot_entry(
                           1'(s), k
                       )
                       ));
                end
              end
              entries_checked++;
            end
            next_k[e] = (next_k[e] + STEPS < n) ? next_k[e] + STEPS : n;
            if (next_k[e] == n) begin
              streams_completed++;
              streams_by_slot[s]++;
            end
          end
          if (full_ready && stream_on[e] && addr_ready[e] && !addr_valid[e] && next_k[e] < n) begin
            stall_cycles++;
          end
          if (restart[e]) begin
            next_k[e] = 0;
            stream_on[e] = 1'b1;
            stream_slot[e] = int'(eng_slot[e]);
          end
          if (flush[e]) stream_on[e] = 1'b0;
        end
      end
    end

  // Slot of a stream about to restart
  function automatic logic choose_slot();
    case (slot_pick)
      PICK_SLOT0: return 1'b0;
      PICK_SLOT1: return 1'b1;
      default: return 1'($urandom_range(1));
    endcase
  endfunction

  // Drive each engine: ready pattern, restarts with their slot, and flushes
  initial
    forever begin
      @(negedge clk);
      for (int e = 0; e < ENGINES && !manual_drive; e++) begin
        restart[e] = 1'b0;
        flush[e] = 1'b0;
        addr_ready[e] = 1'b0;
        if (rst_n && streams_enabled) begin
          if (!stream_on[e] || next_k[e] >= slot_n[stream_slot[e]]) begin
            if (idle_wait[e] > 0) begin
              idle_wait[e]--;
            end else begin
              restart[e]  = 1'b1;
              eng_slot[e] = choose_slot();
              restarts_issued++;
              if (full_ready) stall_allowance += STARTUP_STALLS;
            end
          end else if ($urandom_range(9999) < event_percent) begin
            if ($urandom_range(1) != 0) begin
              restart[e]  = 1'b1;
              eng_slot[e] = choose_slot();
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

  // Set the region of a slot
  task automatic set_region(input int slot, input int n, input int base);
    slot_n[slot] = n;
    slot_base[slot] = base;
    csr_n[slot*14+:14] = 14'(n);
    csr_base[slot*11+:11] = 11'(base);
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

  // Wait for a done pulse and check the wait against its bound
  // The caller has already waited the first cycle.
  task automatic wait_done(input bit read, input int low, input int bound, output int waited);
    waited = 1;
    do begin
      @(negedge clk);
      waited++;
    end while (!(read ? rd_done : load_done) && waited <= bound + 8);
    if (!(read ? rd_done : load_done)) begin
      fail($sformatf("%s not done %0d cycles after its request", read ? "read" : "load", waited));
    end else if (waited < low || waited > bound) begin
      fail($sformatf(
           "%s done after %0d cycles, bound %0d to %0d", read ? "read" : "load", waited, low, bound
           ));
    end
  endtask

  // Hand over one entry and wait until it is taken
  task automatic put_entry(input int index, input logic [13:0] value, input bit ends_word);
    int waited;
    load_valid = 1'b1;
    load_index = 14'(index);
    load_data  = value;
    @(negedge clk);
    load_valid = 1'b0;
    waited = 1;
    if (!load_done) wait_done(1'b0, 1, ends_word ? STORE_BOUND : STAGE_WAIT, waited);
    else if (ends_word)
      fail($sformatf("store of entry %0d done in the cycle of its request", index));
    if (ends_word) begin
      store_count++;
      if (waited > store_wait_max) store_wait_max = waited;
      if (waited > 2) stores_delayed++;
    end else if (waited != STAGE_WAIT) begin
      fail($sformatf("staged entry %0d done after %0d cycles", index, waited));
    end
  endtask

  // Commit the staged word and wait until it is written
  task automatic commit_word();
    int waited;
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    if (load_done) fail("commit done in the cycle of its request");
    wait_done(1'b0, 2, STORE_BOUND, waited);
    store_count++;
    if (waited > store_wait_max) store_wait_max = waited;
    if (waited > 2) stores_delayed++;
  endtask

  // Load a random permutation of 0 .. n - 1 into a slot's region
  task automatic load_slot(input int slot, input int n, input int fault_percent);
    int perm[];
    int words;
    int stores_before;
    int base;
    perm = new[n];
    for (int i = 0; i < n; i++) perm[i] = i;
    perm.shuffle();
    words = (n + 7) / 8;
    base = slot_base[slot];
    singles_loaded = 0;
    doubles_loaded = 0;
    stores_before = store_cycles;
    for (int w = 0; w < words; w++) begin
      int kind;
      int roll;
      roll = $urandom_range(99);
      kind = (roll < fault_percent) ? FAULT_SINGLE :
          (roll < 2 * fault_percent) ? FAULT_DOUBLE : FAULT_NONE;
      if (kind == FAULT_SINGLE) singles_loaded++;
      if (kind == FAULT_DOUBLE) doubles_loaded++;
      @(negedge clk);
      inject = fault_field(kind);
      for (int position = 0; position < 8 && 8 * w + position < n; position++) begin
        bit ends_word;
        repeat ($urandom_range(2)) @(negedge clk);
        ends_word = position == 7;
        ram_entry[8*(base+w)+position] = perm[8*w+position];
        if (ends_word) word_fault[base+w] = kind;
        put_entry(8 * (base + w) + position, 14'(perm[8*w+position]), ends_word);
      end
      if (n % 8 != 0 && w == words - 1) begin
        word_fault[base+w] = kind;
        commit_word();
      end
      inject = '0;
    end
    slot_loaded[slot] = 1'b1;
    repeat (4) @(negedge clk);
    if (store_cycles - stores_before != words)
      fail($sformatf("%0d stores while %0d words were written", store_cycles - stores_before, words
           ));
    $display(
        "[%0d] loaded slot %0d, N = %0d at word %0d: %0d words, %0d single and %0d double faults",
        cycle, slot, n, base, words, singles_loaded, doubles_loaded);
  endtask

  // Read one absolute entry through the register port and check it
  task automatic read_one(input int index, inout int unsigned expect_corr,
                          inout int unsigned expect_uncorr);
    int waited;
    @(negedge clk);
    rd_valid = 1'b1;
    rd_index = 14'(index);
    @(negedge clk);
    rd_valid = 1'b0;
    waited   = 1;
    if (!rd_done) wait_done(1'b1, READ_FREE, READ_BOUND, waited);
    else fail($sformatf("read of entry %0d done one cycle after its request", index));
    read_count++;
    if (waited > read_wait_max) read_wait_max = waited;
    if (waited > READ_FREE) reads_delayed++;
    if (!rd_done) return;
    case (word_fault[index/8])
      FAULT_DOUBLE: begin
        expect_uncorr++;
        if (rd_flags != 2'b10)
          fail($sformatf("read %0d: flags %b, expected uncorrectable", index, rd_flags));
      end
      FAULT_SINGLE: begin
        expect_corr++;
        if (rd_flags != 2'b01)
          fail($sformatf("read %0d: flags %b, expected corrected", index, rd_flags));
        if (rd_data != 14'(ram_entry[index]))
          fail($sformatf("read %0d: %0d, expected %0d", index, rd_data, ram_entry[index]));
      end
      default: begin
        if (rd_flags != 2'b00)
          fail($sformatf("read %0d: flags %b on a clean word", index, rd_flags));
        if (rd_data != 14'(ram_entry[index]))
          fail($sformatf("read %0d: %0d, expected %0d", index, rd_data, ram_entry[index]));
      end
    endcase
  endtask

  // Read entries of a slot, in order and then at random, and check the events
  task automatic read_entries(input int slot, input int count);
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
      k = (r < slot_n[slot]) ? r : $urandom_range(slot_n[slot] - 1);
      read_one(8 * slot_base[slot] + k, expect_corr, expect_uncorr);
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
    $display("[%0d] register reads of slot %0d: %0d entries, %0d corrected, %0d uncorrectable",
             cycle, slot, count, expect_corr, expect_uncorr);
  endtask

  // Read entries of loaded slots at random while the engines run
  task automatic read_during(input int count);
    int unsigned expect_corr;
    int unsigned expect_uncorr;
    expect_corr   = 0;
    expect_uncorr = 0;
    for (int r = 0; r < count; r++) begin
      bit slot;
      slot = slot_loaded[1] && ($urandom_range(1) != 0);
      repeat ($urandom_range(6)) @(negedge clk);
      read_one(8 * slot_base[slot] + $urandom_range(slot_n[slot] - 1), expect_corr, expect_uncorr);
    end
    $display("[%0d] register reads during prefetch: %0d entries, %0d corrected, %0d uncorrectable",
             cycle, count, expect_corr, expect_uncorr);
  endtask

  // Rewrite one clean word of an idle region between two reads of an entry
  task automatic rewrite_word(input int slot);
    int word;
    int position;
    int old_entry;
    int new_entry[8];
    int unsigned expect_corr;
    int unsigned expect_uncorr;
    int unsigned errors_before;
    expect_corr   = 0;
    expect_uncorr = 0;
    errors_before = errors;
    do
      word = slot_base[slot] + $urandom_range(slot_n[slot] / 8 - 1);
    while (word_fault[word] != FAULT_NONE);
    position  = $urandom_range(7);
    old_entry = ram_entry[8*word+position];
    for (int p = 0; p < 8; p++) new_entry[p] = ram_entry[8*word+(p+1)%8];
    read_one(8 * word + position, expect_corr, expect_uncorr);
    for (int p = 0; p < 8; p++) begin
      ram_entry[8*word+p] = new_entry[p];
      put_entry(8 * word + p, 14'(new_entry[p]), p == 7);
    end
    read_one(8 * word + position, expect_corr, expect_uncorr);
    if (ram_entry[8*word+position] == old_entry) fail("rewritten entry kept its value");
    if (expect_corr != 0 || expect_uncorr != 0) fail("rewritten word read with a fault");
    if (errors == errors_before)
      $display("[%0d] word %0d of slot %0d read, rewritten and read again", cycle, word, slot);
  endtask

  // Let the engines run for a while
  task automatic engines_run(input int cycles, input int ready_low, input int ready_high,
                             input int events);
    for (int e = 0; e < ENGINES; e++) ready_percent[e] = $urandom_range(ready_high, ready_low);
    event_percent = events;
    full_ready = (ready_low == 100) && (events == 0);
    @(negedge clk);
    streams_enabled = 1'b1;
    repeat (cycles) @(negedge clk);
    streams_enabled = 1'b0;
    flush_all();
  endtask

  // Run the engines, then compare events, stalls and progress
  // Every cycle the register port takes from a saturated port can cost one
  // engine a word, so each register access adds one word of stalls to the
  // allowance.
  task automatic run_streams(input int cycles, input int ready_low, input int ready_high,
                             input int events, input int reads);
    int unsigned checked_before;
    int unsigned completed_before;
    int unsigned register_before;
    stall_cycles = 0;
    stall_allowance = 0;
    checked_before = entries_checked;
    completed_before = streams_completed;
    register_before = register_cycles;
    if (reads == 0) begin
      engines_run(cycles, ready_low, ready_high, events);
    end else begin
      fork
        engines_run(cycles, ready_low, ready_high, events);
        begin
          repeat (20) @(negedge clk);
          read_during(reads);
        end
      join
    end
    stall_allowance += (register_cycles - register_before) * (8 / STEPS);
    repeat (EVENT_LATENCY) @(negedge clk);
    check_events();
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

  // Load one slot while the engines stream the other at full rate
  task automatic load_while_streaming(input int slot, input int n, input int fault_percent,
                                      input int cycles);
    int unsigned checked_before;
    int unsigned register_before;
    checked_before = entries_checked;
    register_before = register_cycles;
    stall_cycles = 0;
    stall_allowance = 0;
    slot_pick = (slot == 0) ? PICK_SLOT1 : PICK_SLOT0;
    slot_loaded[slot] = 1'b0;
    fork
      engines_run(cycles, 100, 100, 0);
      begin
        repeat (20) @(negedge clk);
        load_slot(slot, n, fault_percent);
        if (streams_enabled) rewrite_word(slot);
        if (!streams_enabled) fail("the load outlasted the streams; lengthen the phase");
      end
    join
    stall_allowance += (register_cycles - register_before) * (8 / STEPS);
    repeat (EVENT_LATENCY) @(negedge clk);
    check_events();
    if (stall_cycles > stall_allowance)
      fail($sformatf(
           "streams stalled %0d cycles during the load (allowed %0d)", stall_cycles, stall_allowance
           ));
    $display("[%0d] slot %0d loaded during prefetch of slot %0d: %0d entries, %0d stalls", cycle,
             slot, 1 - slot, entries_checked - checked_before, stall_cycles);
  endtask

  // Compare the event counts with the faulty words read
  task automatic check_events();
    if (corr_events != corr_reads)
      fail($sformatf(
           "%0d corrected events for %0d reads of single-error words", corr_events, corr_reads));
    if (uncorr_events != uncorr_reads)
      fail($sformatf(
           "%0d uncorrectable events for %0d reads of double-error words",
           uncorr_events,
           uncorr_reads
           ));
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

  task automatic clear_flag_counts();
    for (int s = 0; s < SLOTS; s++) flagged_by_slot[s] = 0;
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
    register_cycles = 0;
    region_faults = 0;
    store_count = 0;
    store_wait_max = 0;
    stores_delayed = 0;
    read_count = 0;
    read_wait_max = 0;
    reads_delayed = 0;
    fetch_wait_max = 0;
    streams_enabled = 1'b0;
    full_ready = 1'b0;
    manual_drive = 1'b0;
    event_percent = 0;
    slot_pick = PICK_SLOT0;
    csr_n = '0;
    csr_base = '0;
    eng_slot = '0;
    set_region(0, 256, 0);
    set_region(1, 256, 0);
    restart = '0;
    flush = '0;
    addr_ready = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_loaded[s] = 1'b0;
      streams_by_slot[s] = 0;
    end
    for (int e = 0; e < ENGINES; e++) stream_slot[e] = 0;
    for (int w = 0; w < WORDS; w++) word_fault[w] = FAULT_NONE;
    clear_flag_counts();
    quiet_inputs();
    clear_streams();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] reset released, %0d engines, radix %0d", cycle, ENGINES, RADIX);

    // One slot, table not a multiple of eight, all faults
    set_region(0, 1783, 0);
    load_slot(0, 1783, 6);
    read_entries(0, 1783);
    run_streams(20000, 100, 100, 0, 0);
    run_streams(30000, 25, 90, 3, 0);

    // Shortest table, clean, full-rate streams with register reads between
    set_region(0, 256, 0);
    load_slot(0, 256, 0);
    read_entries(0, 300);
    rewrite_word(0);
    run_streams(8000, 100, 100, 0, 0);
    run_streams(8000, 30, 100, 50, 200);

    // Two slots sharing one region, streams of both over the engines
    set_region(0, 4460, 300);
    set_region(1, 4460, 300);
    load_slot(0, 4460, 3);
    slot_loaded[1] = 1'b1;
    read_entries(1, 600);
    slot_pick = PICK_EITHER;
    clear_flag_counts();
    run_streams(30000, 100, 100, 0, 0);
    run_streams(30000, 100, 100, 0, 600);
    run_streams(30000, 30, 100, 2, 600);
    if (streams_by_slot[0] == 0 || streams_by_slot[1] == 0)
      fail("shared region: a slot completed no stream");

    // Two disjoint regions that fill the RAM exactly
    set_region(0, 1784, 0);
    set_region(1, 7136, 223);
    load_slot(0, 1784, 4);
    load_slot(1, 7136, 2);
    read_entries(0, 300);
    read_entries(1, 300);
    slot_pick = PICK_EITHER;
    clear_flag_counts();
    run_streams(40000, 100, 100, 0, 0);
    run_streams(40000, 100, 100, 0, 800);
    run_streams(40000, 30, 100, 2, 800);
    if (flagged_by_slot[0] == 0 || flagged_by_slot[1] == 0)
      fail("disjoint regions: a slot met no double-error word");

    // Reload slot 1 while slot 0 streams, then both slots meet the new faults
    set_region(0, 1784, 892);
    set_region(1, 7136, 0);
    load_slot(0, 1784, 0);
    clear_flag_counts();
    load_while_streaming(1, 7136, 4, 45000);
    if (flagged_by_slot[0] != 0)
      fail("a clean slot 0 stream was flagged during the load of slot 1");
    if (doubles_loaded == 0) fail("no double error was loaded into slot 1");
    slot_pick = PICK_EITHER;
    clear_flag_counts();
    run_streams(40000, 100, 100, 0, 0);
    if (flagged_by_slot[1] == 0) fail("no slot 1 stream met a double-error word");
    if (flagged_by_slot[0] != 0) fail("a slot 0 stream was flagged by slot 1's faults");

    // Load slot 0 while slot 1 streams
    clear_flag_counts();
    load_while_streaming(0, 1784, 6, 15000);
    slot_pick = PICK_EITHER;
    run_streams(30000, 30, 100, 2, 300);

    // Longest table with faults in one slot
    set_region(0, 8920, 0);
    set_region(1, 8920, 0);
    slot_loaded[1] = 1'b0;
    load_slot(0, 8920, 3);
    read_entries(0, 400);
    slot_pick = PICK_SLOT0;
    run_streams(40000, 100, 100, 0, 0);
    run_streams(60000, 30, 100, 1, 400);

    // Reset under traffic, then an access in the first cycle after it
    slot_pick = PICK_EITHER;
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
    restart  = '0;
    repeat (READ_BOUND) @(negedge clk);
    manual_drive = 1'b0;
    streams_enabled = 1'b1;
    repeat (40) @(negedge clk);
    streams_enabled = 1'b0;
    flush_all();
    repeat (EVENT_LATENCY + 8) @(negedge clk);
    sync_event_counts();
    read_entries(0, 64);
    run_streams(40000, 60, 100, 0, 0);

    // Reload while nothing streams, odd length
    set_region(0, 1001, 114);
    load_slot(0, 1001, 8);
    read_entries(0, 1001);
    slot_pick = PICK_SLOT0;
    run_streams(20000, 60, 100, 10, 200);

    $display("entries checked %0d, flagged %0d, streams %0d (slot 0 %0d, slot 1 %0d)",
             entries_checked, flagged_entries, streams_completed, streams_by_slot[0],
             streams_by_slot[1]);
    $display("restarts %0d, flushes %0d, events: %0d corrected, %0d uncorrectable",
             restarts_issued, flushes_issued, corr_events, uncorr_events);
    $display("stores %0d, longest %0d cycles (bound %0d), %0d delayed by prefetch", store_count,
             store_wait_max, STORE_BOUND, stores_delayed);
    $display("register reads %0d, longest %0d cycles (bound %0d), %0d delayed by prefetch",
             read_count, read_wait_max, READ_BOUND, reads_delayed);
    $display("longest fetch wait %0d cycles (bound %0d)", fetch_wait_max, FETCH_BOUND);
    if (flagged_entries == 0) fail("no flagged entry was delivered");
    if (region_faults != 0) fail($sformatf("%0d reads outside a stream's region", region_faults));
    if (ENGINES > 1 && (stores_delayed == 0 || reads_delayed == 0))
      fail("no register access met a prefetch on the port");
    if (errors == 0) $display("PASS tb_ftd_pi (%0d engines, radix %0d)", ENGINES, RADIX);
    else $display("FAIL tb_ftd_pi (%0d engines, radix %0d): %0d errors", ENGINES, RADIX, errors);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_ftd_pi failed");
  end

endmodule
