Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations meeting on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Each fault below was
shown with its case and closed as stated. The last column names the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Log-MAP ACS built as add, modulo compare, select, look-up and add
       takes about 3.25 ns at the slow corner with 12-bit metrics, over the
       3.0 ns clock
     - major
     - Branch metric difference formed outside the loop, compare value from a
       3:2 compressor in parallel with the path sums, correction added to the
       selected sum. The ACS is timed alone before the core is built
     - ``make synth-acs`` (+1,596 ps). Timing of the whole core waits for ``make pnr``
   * - Lambda trees comparing modulo sums: the spread of alpha plus gamma plus
       beta reaches 3,422, beyond what a 12-bit compare orders, so saturated
       inputs with kappa 63 pick wrong maxima. Correction entries of 63 also
       break the ACS bound
     - major
     - Alpha and beta taken relative to state 0 (exact), branch sums in 14
       bits. Apply refuses correction entries over 15
     - Saturated-input cases of ``unit-siso``, ``unit-llr`` and
       ``harness-*-saturated``; spread assertion in the recursion units; apply
       error 8 in ``test-csr-*`` and ``harness-*-registers``
   * - Input buffer of single-port banks at V = 80: the writer and an
       acquisition unit share a bank 16 cycles in 64; for V under 32 the
       forward unit collides with the writer
     - major
     - Every bank has its own write port and one read port, and the four
       readers use four different banks for every V from 0 to 128
     - ``unit-siso`` sweeping V over 0 to 128 with the bank assertion
   * - A half was claimed to cost no extra time for any V, but it drains for
       N + W + 2V + P cycles, so the small build at V = 128 reaches about 17.09
       cycles per bit
     - major
     - Half budget stated as N + W + 2V + P. Throughput is claimed at the
       default V = 80, and the V = 128 figure is reported beside it
     - ``make perf`` at V = 80 for both builds and at V = 128
   * - Memory table mis-added, without the delay line, drop queue, prefetch
       FIFOs, reorder buffers and frame context
     - minor
     - Table recounted with every array of 512 bits or more. The 4-bit seed
       format is fixed by the specification. The ingress line doubles as
       correlator taps and delay line
     - ``make synth`` memory report with both totals against the limits
   * - Small build scaling the whole constituent-1 output by 3/4: with a
       systematic LLR of 20 and an extrinsic of -4, 12 is written where 17 is
       right
     - major
     - Only the extrinsic is scaled. Constituent 1 writes the systematic LLR
       plus the scaled extrinsic
     - Max-log cases of ``unit-llr`` and every ``harness-small-*`` test
   * - At V above about 121 the re-encoder reads received symbols from
       input-buffer entries already overwritten, so every channel-error count
       is wrong
     - major
     - The reorder buffer carries the received constituent-1 hard values with
       each decision
     - Channel-error counts in ``unit-llr``, ``test-engine`` and
       ``harness-*-v128``
   * - First frame after acquisition on an inverted link: most of its
       codeword passed the quantizer before its marker was confirmed, so it is
       stored with the wrong polarity and fails
     - major
     - The ring holds LLRs without polarity, and the copy-out negates an
       inverted frame
     - ``unit-sync`` acquisition on an inverted stream; negation in
       ``test-ring-*``; ``harness-*-invert`` and ``harness-*-flip``
   * - Bound read at every decision: with a maximum of 10 and a cap of 4 that
       applies in iteration 6, the frame leaves after 6 iterations, over the
       bound in force, and the count depends on timing
     - minor
     - Bound latched at assignment and reported. A later lower cap ends the
       frame at the next decision with reason budget
     - Sequencer assertion that iterations never exceed the latched bound;
       budget bounds in ``test-ring-*`` and ``test-engine``;
       ``harness-*-heldmax``, ``harness-long-*-budget`` and
       ``harness-long-*-heldmax``
   * - Double error in a permutation word: the flagged entry is still used as
       an address, so one address is never read or written and a flipped top
       bit addresses past the RAM
     - major
     - A flagged entry is never used. The frame is abandoned and leaves in
       sequence as a header-only record with reason table, counted, with an
       interrupt
     - ``test-pi`` with single and double errors; ``harness-*-eccfix`` and
       ``harness-*-ecctable`` through ``PI_INJECT``
   * - CRC mode: the CRC of a constituent-1 half is known 24 to 64 cycles after
       its last extrinsic write, when the next half has already taken
       permutation entries, so the next frame starts at pi(24)
     - major
     - In CRC and combined modes the next half waits for the CRC. The
       permutation stream restarts at pi(0) at every constituent-2 half and is
       flushed at a frame's end
     - Restart and flush cases of ``test-pi``; CRC-mode frames in
       ``test-engine`` and ``harness-long-*-r13crc``
   * - Slow or paused input: the trailing marker decides the frame about 80
       symbols after the codeword ends, but the last symbols are still in the
       delay line, so the copy reads words not yet written
     - major
     - A frame is copied only once its last codeword symbol is in the ring
     - Paused-input cases of ``test-ring-*``; ``harness-*-gaps``
   * - One missed marker in lock: no descriptor for the frame before it, and
       at the next marker the distance of 2B is taken as a slip, so a good
       frame disappears with no record
     - major
     - A miss takes the predicted position as the marker, with the previous
       polarity and strength 0, and the frame is issued. Justification is
       decided relative to that position
     - Predicted-marker cases of ``unit-sync``; ``harness-*-misses``
   * - Frame time latched at the synchronizer's decision: after acquisition
       the first frame's time is late by up to a frame, by an amount the
       user cannot see
     - major
     - The frame time is the time of the leading marker's last symbol, stored
       with every candidate and with the tracking peak
     - ``unit-sync`` and every harness test compare each frame time with the
       model

Radix-4 recursion
-----------------

The radix-4 configurations were reviewed in the same way before their RTL,
and the architecture chapter (Radix-4 configurations) was changed as stated.
Every test named below exists and passes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Constituent-2 extrinsic reads issued out of order from bank queues,
       on the claim that the input buffer is filled a window ahead. At
       V = 80 an acquisition unit reads step 207 one cycle after it is
       written (the forward unit does so at V = 0), so a read of pi(206)
       still waiting in its queue leaves a stale a-priori in the entry, and
       beta, the seeds and the LLRs differ from the model with no error
     - major
     - Reads run a fixed lead of eight cycles ahead of the input-buffer
       writer into per-bank queues, each holds a reorder slot, pairs enter
       the input buffer in step order, and the engine stalls while the
       oldest pair is incomplete
     - ``harness-r4-*`` runs of large-r4 and small-r4 against the model at
       V = 0, 80 and 128 with the stride table, which keeps one bank busy
       for long runs, ``test-engine-r4``, ``test-pi-xbank``, and the
       assertion in ``ftd_siso_inbuf_sva`` that no input-buffer entry
       is read before its pair is written
   * - Small-r4 throughput. The built half of N + max(2V, 1) + 70 cycles
       halved to N/2 + max(V, 1) + 38, with the copy-in at C/16 and the other
       894 cycles per frame unchanged, gives 8.4996 cycles per bit before any
       queue stage, and the queue stages add at least 24 cycles per frame
     - major
     - Target kept at 8.5. Latency budget per half and per frame fixed
       before the RTL. The decision reorder releases two decisions per
       cycle, and the next frame's copy-in starts once a half known in
       advance to be the last has read its last channel word (budget 8.463)
     - ``make perf`` for large-r4 and small-r4, printing the cycles per half
       and per frame against the budget (2.113 and 8.454 cycles per bit)
   * - Bank queues claimed to keep full speed for any table. With eight
       banks, N = 8,920 and pi(k) = 8(k mod 1,115) + floor(k / 1,115) both
       steps of every constituent-2 pair share a bank, which gives about
       12.5 cycles per bit in small-r4
     - minor
     - Every table decodes correctly, and the targets are measured with the
       harness's table. Stall figures are reported for a random table and
       for this one, which with four banks still puts both steps of a pair
       in one bank
     - ``harness-r4-*`` runs with the random and stride tables against the
       model, and ``harness-perf-table`` with the stall counts printed
   * - ACS timing argument that the second level need not wait for the
       first level's correction, although it adds the difference of the two
       first-level corrections before its own look-up, so the loop is still
       compare, add, look-up, add, look-up and add, about 2.8 to 2.9 ns
       against 3.0 ns
     - minor
     - Argument and estimate restated. The radix-4 ACS is synthesized and
       timed alone first, never approximated or run on a slower clock.
       After two restructurings a miss is reported with its best slack and
       large-r4 is listed as missing the clock
     - ``make synth-acs`` for the radix-4 log-MAP and max-log units (met
       without a restructuring round)
   * - Flat four-way compare built from six pairwise modulo compares.
       Candidates from different groups differ by up to about 2,244, beyond
       what a 12-bit compare orders, so a wrong maximum is picked
     - minor
     - Both arithmetics use the grouped form, and cross-group compares are
       used only through the first-level decisions
     - Radix-4 ACS unit test against two radix-2 steps of the model, with
       saturated inputs, kappa 63 and correction entries of 15

Two code slots
--------------

The two code slots were reviewed in the same way before their RTL, and the
interface and architecture chapters (Code slots, Two code slots) were
changed as stated. The slot cases that fail are listed in the README's
known issues.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - Acquisition with a confirmation count of 3 on a stream that
       alternates slot 0 (codeword B0) and slot 1 (B1). A candidate
       confirmed with its own slot looks at m + 2 B0, about B0 - B1 away
       from the true marker at m + B0 + B1, so no candidate collects three
       markers and the block never locks, or locks on a wrong offset at a
       low threshold
     - serious
     - Each candidate follows its own chain. At each confirmation it
       samples the slot of the frame that follows, and it looks for its
       next marker one codeword of that slot further on. The first search
       interval spans the longer codeword of the valid slots
     - ``unit-sync-slots`` and ``harness-*-slotacq1`` to ``slotacq4``
       and ``slotacqstream1`` to ``slotacqstream4`` in both slot modes,
       every frame accepted after lock
   * - Two slots at N = 4,460 need 558 + 558 words against the 1,115 of
       the permutation RAM, so the plan's own alternating example could
       never be applied
     - serious
     - Two slots may name exactly the same region (same base and N) and
       share one table, the usual case of a rate switch at one N. The
       disjoint example is N = 1,784 with 7,136, which fills the RAM
       exactly
     - ``test-csr-*`` and ``harness-*-slotregions`` (shared region
       accepted, 558 + 558 disjoint refused, exact fill accepted), and the
       slot throughput runs ``harness-perf-slots-shared-*``
   * - Loading the table of slot 1 while slot 0 runs. The one table-loaded
       flag falls at the first table write, acceptance stops for the whole
       block, and slot-0 frames go unaccepted for tens of thousands of
       cycles
     - serious
     - The table-loaded flag, the apply's table check and acceptance are
       per slot, and a load touches only the flag of the slot it names
     - ``harness-*-slotreload``: slot 1 quiesced, loaded and applied
       while slot 0 runs at full rate, with every slot-0 frame accepted and
       released within its bound
   * - After slot 0 at N = 1,784 and slot 1 at N = 7,136, slot 0 can never
       return to N = 8,920, because slot 1 stays valid until reset and any
       full-size region overlaps it
     - minor
     - Each slot has an enable, and an apply with the enable at 0 makes
       the slot invalid and frees its region
     - ``test-csr-*`` and ``harness-*-slotregions`` (disable slot 1,
       then apply slot 0 at N = 8,920)
   * - Slot sampled at the end of a leading marker that is predicted 2
       symbols early after an insertion. The sample falls inside the
       marker, where the stream still shows the previous frame's slot, so
       the frame is decoded with the wrong code and lock is lost
     - minor
     - The slot is sampled 16 symbols past the end of the located or
       predicted marker, inside the codeword for any marker in the
       tracking window, and the slot input must be steady over a frame
     - ``harness-*-slotpredicted`` (a switch at a late, attenuated
       leading marker that is predicted) and ``harness-*-slotlocated``

Two statements of the plan also disagreed with the specification and were
corrected. The termination init keeps its place after the last half, and
the CRC check and re-encoding run where the specification puts them, each
with its frame's own slot.
