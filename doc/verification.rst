Verification
============

Fumaria-TDEC is verified against one transaction-level fixed-point model,
written from the interface and arithmetic chapters without reference to the
RTL. Every testbench is self-checking. Expected values come from the model
(``dv/model``) or from an independent implementation inside the testbench,
never from the design. Where the model and the RTL disagree, the
specification decides which one is fixed.

All tests run in Verilator with assertions on, with the bound SystemVerilog
checkers of the units under test compiled in, and from a random initial
state (``+verilator+rand+reset+2`` or the same setting made by the C++
testbench). Every run uses a fixed seed, so a failure can be repeated
exactly. A testbench fails on a model mismatch, on an assertion and on its
cycle watchdog.

Running the tests
-----------------

``make test`` runs every unit test and then every top-level test, and prints
a count of passed and failed targets. ``make test-unit`` runs the unit tests
alone. You can run any single target from the tables below by name, for
example ``make unit-llr``. ``make help`` lists the registered targets. All
build products go to ``$(BUILD)``, which is ``build`` unless you set it.

Without ``-j`` every target runs in turn. With ``make -j N`` up to N jobs run
at once, and a job is a test run, one compile of a Verilator build, a lint or
elaboration build or a formal proof. The Verilator builds join make's
jobserver, so N bounds the compiles of every build together. The mutant
copies run with job slots of their own (see Mutation campaign). The harness builds start first, because they are the
longest. ``TEST_JOBS`` sets the number of slots for the tests alone.
``BUILD_JOBS`` (2 unless set) is the number of compile jobs of a Verilator
build that runs without a jobserver. Each model's C++ is merged into four
files whatever the job counts, so the mutant builds reuse the cached objects
of the test builds. CI runs every stage with N equal to the number of
processors.

Reference models
----------------

=======================  ==========================================================
Model                    Contents
=======================  ==========================================================
``ftd_code``             Profiles, encoder, puncturing, derandomizer and labels
``ftd_channel``          AWGN channel and quantizer on fixed seeds
``ftd_engine_model``     Bit-exact decoder with a per-half trace of every step
``ftd_sync_model``       Correlator, acquisition, tracking and frame descriptors
``ftd_system_model``     Ring, scheduler, budget, output order and records
``ftd_float_model``      Floating-point log-MAP decoder for the accuracy bound
=======================  ==========================================================

``model_selftest`` checks the model against the encoder on clean frames and
the profile cases, and ``harness-model-check`` runs streams with slips,
flips, erased markers and a loss of lock through the system model alone.
It also ends streams with a flush right after a trailing marker, just before
one and inside a codeword, and checks the frames the model accepts there
against the blocks as sent. Its table case loads a table with an
uncorrectable word, decodes frames under it and under a clean table applied
after it, and checks which table reads the model keeps for the ECC counters
and interrupt bits across the apply, ``STATS_CLEAR``, ``IRQ_STATUS`` clears
and reset. Its slot cases send two slots that share one table (N = 256 at
rates 1/3 and 1/2) in register and in stream mode, alternating at
confirmation counts 1 to 4 and in random order. Every accepted frame must
carry the slot it was sent in, decode as sent, and follow the frame before
it with no sent frame skipped after the lock. With slot 1 never applied,
its frames must all be refused and counted. A late marker, sent two
symbols after a slip at a tenth of its amplitude, must be predicted and
must still switch the slot, as in the harness's ``predicted`` case.
``make model_accuracy`` measures the frame error rates of the fixed-point
and floating-point models. The frames of each point are sent as streams of
250 consecutive frames, and each stream starts from a restart of the marker
averaging, as after an acquisition. It is a long run and is not part of CI.

Unit testbenches
----------------

Only the units with the most state have a testbench of their own. The
others are covered through the unit that instances them and at the top
level.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Target
     - Unit and testbench
     - What it covers
   * - ``test-common-fifo``
     - ``ftd_fifo``, ``tb_ftd_fifo.sv``
     - Lanes of several depths and widths, full and empty at every depth,
       random push and pop, reset between clock edges in mid-traffic
   * - ``test-common-ram``, ``test-common-ram-macros``
     - RAM wrappers, ``tb_ftd_ram.sv``
     - Every RAM shape of the design, on behavioral arrays and on the ASAP7
       macro models, read-during-write and held read data, reads of a word in
       the cycle of its write and the two cycles after, and the registered
       write port of the ring on 15 shapes. Directed writes, reads and held
       reads meet both sides of every macro row and of every nested depth
       tail, down to four levels, and a watcher bound into each nested
       wrapper checks its size and that its edge words were read and written
   * - ``test-common-rst-sync``
     - ``ftd_rst_sync``, ``tb_ftd_rst_sync.sv``
     - Assertion between edges, release after two edges, a pulse shorter
       than a clock period
   * - ``test-csr-large``, ``test-csr-small``
     - ``ftd_csr``, ``tb_ftd_csr.sv``
     - Every register against a model of the register tables, every apply
       error code in four variants, the first of several failing checks,
       table load with injected errors, statistics with clear and wrap,
       interrupt races, accesses held through reset and taken in the first
       cycle after it, reset in the middle of accesses, the flush request,
       ``FLUSH_IDLE``, ``FLUSHING`` holding ``QUIESCED`` low and refusing an
       apply, an apply written together with a flush that raises
       ``FLUSHING`` before the commit, the ``FLUSHED`` interrupt, table reads taken with the write
       that stores a word and up to three cycles after it, one taken the
       cycle before it, and one taken between a store and a ``PI_ADDR``
       write
   * - ``test-bm``
     - ``ftd_bm``, ``tb_bm.cpp``
     - Copy-in with gaps and words for other engines, derandomizing, tail
       split, both step streams of every half against the model
   * - ``test-bm-r4``
     - ``ftd_bm`` at radix-4, ``tb_bm.cpp``
     - Received frames at every rate of the test profiles, again at odd N
       with the derandomizer on, and random LLRs under random puncturing of
       every period, copied 16 symbols per word with gaps. The tail bus and
       every pair of both constituents are compared with the model under
       random backpressure, and the second frame of each case is copied in
       after ``ftd_bm_read_done`` while the first one's last pairs still
       leave. ``test-bm-r4-long`` runs 2,000 cases outside CI
   * - ``unit-siso``
     - ``ftd_siso``, ``tb_ftd_siso.cpp``
     - Every V from 0 to 128, N a multiple of 64 and not, all four rates,
       N = 1,784 and 8,920, saturated inputs with kappa 63, input stalls,
       reset in the first window, in acquisition and in the drain, against
       the model trace. ``unit-siso-long`` sweeps further outside CI
   * - ``unit-siso-r4``
     - ``ftd_siso`` at ``RADIX`` 4, ``tb_ftd_siso.cpp``
     - Every output pair against the model trace in both arithmetics:
       alpha and beta of both steps, the stored inputs, the pair order, the
       last and single flags. Every V from 0 to 128 on short frames, V = 0,
       1, 79, 80, 127 and 128 on odd, even and whole-window N, one to three
       steps in the last window, N = 8,919 and 8,920, saturated inputs,
       reset under traffic, input gaps and random ``ftd_eng_hold`` pulses,
       two or more iterations so that both constituents use their seeds.
       The suite fails unless it holds, starves and meets single pairs, and
       unless every half without gaps or holds takes ceil(N/2) + L + 38
       cycles from ``ftd_seq_half_start`` to ``ftd_siso_half_done``, where
       L = max(2 ceil(V/2), 1). ``unit-siso-r4-long`` sweeps further outside
       CI
   * - ``unit-siso-radix4``
     - ``ftd_siso_acs_radix4``, ``tb_acs_radix4.cpp``
     - The radix-4 ACS in all four settings of FORWARD and LOGMAP against two
       radix-2 steps of the model: spreads at the bound and across the wrap,
       compare values of plus and minus 2,047, saturated branch metrics with
       kappa 63, 16 correction tables up to entries of 15, ties, every
       correction-index boundary, and chained runs of 2,048 radix-4 steps on
       real frames. The same suite also runs on two chained radix-2 ACS
       butterflies, as a check of the testbench
   * - ``unit-siso-unit-radix4``
     - ``ftd_siso_unit_radix4``, ``tb_siso_unit_radix4.cpp``
     - The radix-4 recursion unit in all four settings on frames of 1,023
       steps (AWGN and saturated with kappa 63, both constituents, other
       constituent-2 polynomials), zero, seed-like, random and frame start
       vectors, stalls, gaps, a load with a run, and single steps at the
       end and in the middle of a run, against the model's steps
   * - ``unit-llr``
     - ``ftd_llr``, ``tb_ftd_llr.cpp``
     - Extrinsic writes, S2 minimum, decisions, CRC-16 and CRC-32 pass and
       fail, channel-error counts, kappa 1 and 63 with saturated inputs,
       N = 257 (one step in the last window) and N = 320, reset in
       mid-half, the half done latency and results held until the next
       half, both builds
   * - ``unit-llr-r4``
     - ``ftd_llr`` at ``RADIX`` = 4, ``tb_ftd_llr.cpp``
     - Pairs built from the model's alpha and beta in both arithmetics,
       with bubbles and random ``ftd_eng_hold`` in bursts. Odd N (257,
       321, 701, 999, 1,001, 1,783 and 1,785) with a single last pair,
       puncture periods of one to four, CRC-16 and CRC-32 pass and fail,
       channel-error counts, kappa 1 and 63 with saturated inputs, reset in
       mid-half and a half abandoned in the middle. Every write of both
       lanes is checked for address, value and count, and the half done
       pulse against the latency budget
   * - ``test-pi``
     - ``ftd_pi``, ``tb_ftd_pi.sv``
     - Table lengths not a multiple of eight, single and double errors on
       data and check bits, restart and flush per engine, one and four
       engines, reset under traffic with an access in the first cycle after
       it. Two slots sharing one region and two disjoint regions that fill
       the RAM, with streams of both slots over the engines and every RAM
       word an engine reads checked against its slot's region. One slot's
       table loaded with single and double errors while the other slot
       streams at full rate, and register reads while both stream. The
       wait of every store and read is checked against the bound of the
       permutation port and every fetch wait against ``ENGINES`` cycles. A
       word read, rewritten and read again returns the old and then the new
       entry
   * - ``test-pi-r4``
     - ``ftd_pi`` at radix-4, ``tb_ftd_pi.sv``
     - The same suite with two entries per transfer and four-word prefetch
       FIFOs, one and four engines, odd table lengths, and at most eight
       stalled cycles per restart when every engine takes a pair in every
       cycle, plus one word of stalls (four cycles) for each cycle the
       register side takes the port
   * - ``test-pi-xbank``
     - ``ftd_pi_xbank``, ``tb_ftd_pi_xbank.sv``
     - Halves of both constituents on the harness table (N = 1,784, no hold
       and no starve in constituent-2 halves at full rate), random tables,
       the table pi(k) = 8(k mod M) + floor(k/M) at N = 1,784, N = 1,001 and
       256, every pair checked in order against the last value written to its
       address, every write counted, the hold checked against the occupancy
       of each write queue, flags on the low, high and both entries and an
       ignored flag on the unused entry of the last pair, reset in mid-half
       with a half started in the first cycle after it. The hold and starve
       cycles of every half are printed
   * - ``test-engine``
     - ``ftd_engine``, ``tb_engine.cpp``
     - Whole frames through one engine in both builds: fixed, S2, CRC,
       combined and budget stops, S2 and CRC met at the first evaluation,
       a table error, held decision banks, reset in the first frame. Every
       frame is copied at the first cycle the engine is free, with no wait
       after an apply. Two cases alternate frames of two code slots that
       share one table and differ in everything else the slots keep apart.
       Both slots are applied in consecutive cycles, and slot 1 is applied
       again during a half of a slot-0 frame. Each record is checked for
       its slot
   * - ``test-engine-r4``
     - ``ftd_engine`` at ``RADIX`` 4, ``tb_engine.cpp``
     - The cases of ``test-engine`` in both arithmetics with copy words of
       16 symbols and two table entries per transfer, and further odd N
       with V = 0 and 1, V = 127 and 128, a random table and the table
       ``pi(k) = 8(k mod M) + floor(k / M)``, M = N/8. Frames are also
       copied as soon as the engine is free, and the run fails unless the
       next frame overlaps every last half known in advance, and no other.
       The two-slot cases fail unless a frame of one slot is copied in
       during the last half of a frame of the other.
       Each case prints its hold and starve cycles.
       ``test-engine-r4-table`` runs the table error alone
   * - ``unit-in``
     - ``ftd_in``, ``tb_ftd_in.cpp``
     - Beat capture with its time, the symbol line, every quantized symbol
       against the model, the gain following located markers and queued
       gain changes, full-scale and fixed gain, an apply while a gain change
       waits, reset in mid-division with an apply in the first cycle after
       it, the symbol index wrapping inside a codeword and inside a marker,
       an idle period past the 24-bit idle count (preloaded) ended by a
       ``FLUSH_IDLE`` write, one and two lanes
   * - ``unit-sync``
     - ``ftd_in`` and ``ftd_sync``, ``tb_ftd_sync.cpp``
     - Acquisition at every confirmation count, slips, polarity flip, missed
       marker, loss and reacquisition, ties in acquisition, in the window
       and in confirmation, gain and SNR paths, fixed gain, full-scale
       input, acceptance toggled, reset in traffic, a new profile, the
       symbol index wrapping inside a codeword, a marker and the first
       search interval, seeded random streams, one and two lanes
   * - ``unit-sync-slots``
     - ``ftd_in`` and ``ftd_sync``, ``slot_cases.cpp``
     - Streams whose frames switch between two code slots of different
       length, in stream and register mode, each descriptor's start, slot,
       slip and sequence checked against the stream's marker positions by
       the rules of the arithmetic chapter. A slip, a polarity flip and a
       late, attenuated marker at a switch, a slot that refuses frames, a
       frame of an invalid slot, slot 1 valid alone, and acquisition on
       alternating slots at confirmation counts 1 to 4, on two slots of
       equal length and on frames of the shorter slot alone, each candidate
       following its own chain of markers, a chain that moves on inside the
       attempt's last window, a strongest complete candidate pushed out of
       the eight, random slot sequences at every count with exactly one
       lock, and slot 1 applied with a longer and a shorter codeword while
       a slot 1 frame of the old code is tracked (that frame refused, every
       other frame issued with slip 0). Slot 1 applied alone with its B
       lowered from 1,200 to 800, on frames of slot 0 alone, once the
       attempt's last search interval has covered about 1,000 offsets, at
       confirmation counts 1 and 2, where the interval must end at once and
       lock as predicted on the marker that the winner's chain has moved on
       to. Slot 1, the longer B, disabled at count 1 or shortened at count 3
       after a search interval has passed the last offset that the new
       ``B_max`` gives it, and shortened 500 offsets into the second
       interval at count 2, which must then end at its own last offset
       under the new ``B_max``
   * - ``unit-sync-sweep``
     - ``ftd_in`` and ``ftd_sync``, ``apply_sweep.cpp``
     - Seeded runs in which one slot is applied alone during an
       acquisition attempt (anywhere in it, or within 24 offsets of the old
       or new end of one of its search intervals) or in tracking, with its
       new B below, equal to or above the other slot's B, so that
       ``B_max`` falls, stays or rises, at confirmation counts 1 to 4. The
       stream carries the other slot's frames alone or frames of both
       slots, the applied slot's in its new code from the apply on, and
       some runs add idle cycles, slips or an inverted stream. The applied
       slot refuses frames from before the apply until a few beats after
       it. Every run is compared with the model in its descriptors, LLRs,
       locks, losses, misses, slipped and refused frames, sequence, state
       and polarity. A run whose outcome the model marks as order free is
       skipped, printed and counted, and the run of seeds 1 to 96 (the 96
       kinds of run, on one and two lanes) fails unless runs are compared
       in acquisition and in tracking for every change of ``B_max`` and
       every confirmation count. ``make unit-sync-sweep-long`` runs 960
       further seeds outside CI, and ``make unit-sync-sweep-open`` the
       seeds that the known issues list
   * - ``unit-sync-rate``
     - ``ftd_in`` and ``ftd_sync``, ``sync_rate.cpp``
     - 300 single-marker acquisition trials per build at 0 dB, every
       trial compared with the model (a short form of ``make sync-target``)
   * - ``test-ring-large``, ``test-ring-small``
     - ``ftd_ring`` and the scheduler, ``tb_ftd_ring.sv``
     - Every start lane with both polarities, input paused before a frame's
       end, drops past the guard and by a full queue while every engine is
       held, budget caps as the ring fills, several laps of the ring, input
       stopped and flushed after a frame's end with the part-filled word
       written and a second flush in the same word, reset in mid-traffic
       with a beat and a frame right after it, a frame that spans the wrap
       of the symbol index, frames of both code slots in every phase, and
       alternating and random slots with their own codeword lengths and
       iteration maxima, with and without the budget table, where the
       length, bound, job slot, context slot and drop slot follow each
       frame's own slot
   * - ``test-ring-large-r4``, ``test-ring-small-r4``
     - ``ftd_ring`` at ``RADIX`` = 4 and the scheduler, ``tb_ftd_ring.sv``
     - The cases of ``test-ring-large`` and ``test-ring-small`` with 16
       symbols per ring word and per copy word, every one of the 16 start
       lanes copied with both polarities
   * - ``test-out-large``, ``test-out-small``
     - ``ftd_out``, ``tb_ftd_out.sv``
     - Frames finishing in any order, drops between frames and in long runs,
       an unbroken run of ``(2 x ENGINES + 4) x 65,535 + 5,000`` drops under
       a held egress, which is split into records of 65,535 frames and then
       released, the largest N back to back,
       random backpressure, reset in mid-traffic with a frame in the first
       cycle after it, frames of both code slots with their own N, where the
       header, payload length, tail mask, slot in word 5 and frame record
       event follow each record's own slot, and an egress held for 3,000
       cycles while a frame record and then a drop record of five frames
       wait. In every cycle ``ftd_out_seq`` must lie between the counts of
       the records whose last word was taken 8 and 1 cycles before
   * - ``model_selftest``
     - Reference model
     - Model against the encoder and the profile cases

Symbol index wrap
~~~~~~~~~~~~~~~~~

The 32-bit symbol index would take 2^32 symbols to wrap, so the wrap cases
start it close to the wrap instead. You will find no switch for this in the
RTL. The ``ftd_in`` and ``ftd_sync`` testbenches write the index registers
(``ftd_in_symbols`` in ``ftd_in`` and ``count`` in ``ftd_sync_prep``) once,
after reset and before the first clock edge, through Verilator public
variables that ``dv/unit/sync/index_preload.vlt`` declares. The ring
testbench drives the index itself and starts it near the wrap after a reset,
and it preloads the symbol count of the plumbing checker by a hierarchical
assignment. The wrap point is always a multiple of eight, as it would be
after a long run from reset. Descriptor start positions and LLR indices are
compared with the model's positions plus the preloaded value, modulo 2^32.
LLRs that ``ftd_in`` puts out for indices before the preloaded value belong
to symbols that a long run would have sent, and they are skipped.

The ``wrap`` test of the top-level harness (option ``--index-wrap K``)
writes the same two registers and the symbol count of the plumbing checker
through the public variables of ``dv/harness/index_preload.vlt``. It does
this after the first reset and before the profile is applied, so that
acquisition starts at the preloaded index. The wrap is placed in the middle
of the codeword of frame K as sent (counted from 0), rounded down to a
multiple of eight. The model is given the same index, and ``SYMBOLS`` must
read the preloaded value before the first beat and the wrapped index after
the last. The record header carries no symbol position, so the index reaches
the records only through the ring positions of the frames. Besides the
comparison of every record with the model and of every undamaged frame with
the block as sent, the test fails unless a frame record whose codeword spans
the wrap has left and the input has run past the wrap.

Synchronization target
----------------------

``make sync-target`` measures the rate of wrong acquisition in
single-marker mode and compares it with the union bound on false
synchronization of "Turbo Decoder Implementation for the Deep Space
Network" (section "The Frame-Synchronization DSP"). It runs the RTL of
``ftd_in`` and ``ftd_sync`` in both builds, one and two symbols per cycle.
On a loaded machine the run took 27 minutes for the small build and 23 for
the large one, so it is not part of CI. Use ``make -j 2 sync-target`` to
run both builds at once, and set ``SYNC_RATE_TRIALS`` to change the number
of trials.

The profile is ``profile_r13_n1784.txt`` (N = 1,784, F = 96, C = 5,364,
B = 5,460) with confirmation count 1, acquisition and tracking thresholds 0,
and the code rate R = N/C = 0.3326. Symbols are sent as plus or minus 1 with
noise of variance ``sigma^2 = 1 / (2 R Eb/N0)``, so Es/N0 = R Eb/N0, and are
scaled by 20 and rounded to 8 bits. The bound is

``P <= (B - 1)/2 * erfc(sqrt(F / (2 (1 + 2 sigma^2))))``

and it equals 1e-2 at Eb/N0 = -0.634 dB (Es/N0 = -5.415 dB,
sigma^2 = 1.740). The testbench solves for this point itself.

Each trial resets both units and applies the profile in a cycle without a
beat, so acquisition starts at symbol 0 and the search interval holds
offsets 0 to B - 1. The true marker is placed at a random offset in the
interval and repeats every B symbols, and every other symbol is a fresh
random bit with fresh noise. A trial sends 2B + F + 16 symbols, enough for
the tracking window after the latest possible winner, and then flushes the
pipeline. The lock position is read from the first descriptor. It is the
start minus F for a left-justified frame, and the start minus F minus the
slip for a right-justified one. A wrong acquisition is a lock on any
position but the true one. A trial with no lock is counted apart. The same
symbols go through the synchronizer model, and the outcome, the lock
position, the number of locks and every descriptor field must agree with the
model in every trial.

The run uses 12,000 trials per build with a fixed seed. The target passes
when the standard error ``sqrt(p (1 - p) / n)`` of the measured rate p is
at most a tenth of the bound, p is at most the bound plus two standard
errors, and no trial disagrees with the model. Note that the synchronizer
compares correlation magnitudes, because the polarity is not known during
acquisition, while the bound counts one sign only. A wrong offset can
therefore win with either sign, so the measured rate lies closer to the
bound than it would for a detector that knows the polarity.

Top-level tests
---------------

The top-level harness (``dv/harness``) drives ``ftd_large`` or ``ftd_small``
through its ports with its own encoder and AWGN channel. It compares every
released record with the system model, word for word, and fails on a
missing, extra or reordered record. Each test below runs in both builds as
``harness-large-NAME`` and ``harness-small-NAME``. ``make harness-full`` runs
every one of them, and "CI on two cores" gives the part that runs in CI.

The harness drives ``rst_n`` high from time 0 and runs two clock cycles, so
that the reset synchronizer holds 1, before it asserts the first reset. Every
flop then sees a real reset edge, even one whose random initial state was
already low. The checkers are off during those two cycles only, because
nothing is defined before the first reset. From the first cycle of reset on,
the outputs are checked in every cycle: the ready, valid and ``irq`` outputs
must be low while the block is in reset.

=================  ==================================================================
NAME               Stimulus
=================  ==================================================================
``r12``            Rate 1/2, N = 1,000, clean decoding expected
``r13``            Rate 1/3, N = 256
``r14``            Rate 1/4, N = 1,784, 128-symbol marker
``r16``            Rate 1/6, N = 1,784, 192-symbol marker, 10 iterations at 0.4 dB
``invert``         Inverted stream
``slips``          Slips of -3 to +3 symbols between markers, each counted
``flip``           Polarity flip in mid-stream, seen in the records and in ``STATUS``
``misses``         Erased markers, one of them followed by a loss of lock
``backpressure``   Bursty egress ready
``gaps``           Sparse ingress beats (5 % duty)
``drops``          Line-rate input with a stalled egress, at least one drop
``reset``          Reset in mid-traffic, during a record on the egress, with a register
                   read, a register write and an ingress beat in the first cycle after it
``early``          Register access in the first cycle after reset
``registers``      AXI4-Lite rules, every apply error, read and write ordering
``change``         Quiesce, new N and rate, apply, resume
``saturated``      Full-scale symbols with kappa 63, symbols at both limits counted
``stops``          S2 stopping with theta 0 at N = 1,000, every frame stopped after iteration 1
``eccfix``         Single-bit permutation error, corrected
``ecctable``       Double-bit permutation error, frame abandoned with reason table
``eccchange``      Double-bit error in table word 3 at N = 256, then a profile change
                   with a clean table. ``STAT_ECC_UNCORR`` and ``IRQ_STATUS.ECC_UNCORR``
                   must keep the first table's errors
``eccfixchange``   As ``eccchange`` with a single-bit error, so ``STAT_ECC_CORR`` and
                   ``IRQ_STATUS.ECC_CORR`` must keep it
``budget``         Line-rate input with a budget table, capped bounds and budget stops
``acquire``        Confirmation over three markers after a failed attempt
``v128``           Acquisition length 128, channel-error counts against the model
``heldmax``        Every engine held at 32 iterations while the ring fills, drops at the head
``firstcrc``       CRC stopping at N = 1,000 with derandomizing, every frame stopped after iteration 1
``flush``          Input stopped right after the last trailing marker, ``CTRL.FLUSH``, new N and rate, a second stream ended the same way
``idleflush``      Input stopped halfway into a codeword, flush by ``FLUSH_IDLE``, new N and rate, a second stream ended the same way
``flushmiss``      Input stopped just before the last trailing marker with a miss limit of 1, ``CTRL.FLUSH``
``flushresume``    ``CTRL.FLUSH`` at a random point of a frame with the input running on, beats discarded during the flush, acquisition again on the same stream
``flushquiesced``  As ``flush``, with ``CTRL.QUIESCE`` set before the flush, so the frame it closes is not accepted
``wrap``           Symbol index preloaded after reset so that it wraps inside the codeword of the third frame sent
``longstall``      Egress stalls of up to 20,000 cycles, counters polled every 7 cycles
``lagsync``        Lock, erased markers, two losses, a slip and a polarity flip, each
                   register of the synchronizer read at its lag bound, the input
                   stopped on the beat that decides the last frame
``lagout``         CRC fails and drops under a stalled egress, each record counter
                   read at its lag bound
``nogap``          Random egress ready, records checked for gaps while the sink is
                   ready
``resets``         Six resets in traffic, one at each point of the table under "Resets in traffic"
``clearrunning``   ``CTRL`` written with ``APPLY`` and ``STATS_CLEAR`` while ``QUIESCE`` is 0, so
                   the apply is refused with ``APPLY_ERR`` = 1, then every counter
                   compared with the model
``clearquiesce``   As ``clearrunning``, with ``QUIESCE`` set by the same write
``clearprofile``   As ``clearrunning`` while quiesced, with N = 255 in the shadow, so
                   the apply is refused with ``APPLY_ERR`` = 3
=================  ==================================================================

A case with clean decoding expected (option ``--expect-clean``) fails unless
every undamaged frame record, with no slip and no table error, carries the
block as sent. The first frame after an acquisition (flag 4) is counted
apart and not held to it, because the interface chapter quantizes that frame
with the gain in force before the acquisition, which after an apply is
``PROF_GAIN_DEFAULT`` and need not suit the channel. The harness prints how
many of those frames decoded as sent, and the check fails when no other
undamaged frame record has left.

The interface chapter clears the statistics on a ``CTRL`` write whose
apply is refused, so the model clears them in the three ``clear`` cases. These cases stop the input
and drain the block before the write, because a clear is exact only when no
counted event is within its lag. Each fails unless ``STAT_FRAMES`` and
``STAT_LOCKS`` are nonzero before the write, the write is answered with
SLVERR and the expected ``APPLY_ERR``, ``PROFILE_VALID`` stays 1,
``CTRL.QUIESCE`` holds the written value, and every counter reads the
model's value after it. The block clears the counters in all three cases.

The counts of ``STAT_ECC_CORR`` and ``STAT_ECC_UNCORR`` depend on timing, so
the harness checks at the end of each run only whether each one is zero. A counter must be nonzero
once a word of its kind has been read through ``PI_DATA``, or a frame
accepted after the last clear has left under a table holding such a word
below N. It must be zero when no such read can have happened since reset or
``STATS_CLEAR``. The ECC bits of ``IRQ_STATUS`` are judged the same way from
their last clear. An apply clears none of them. A corrected word in a table
that also holds an uncorrectable one may go unread, because the engine
abandons the frame at the uncorrectable word, so its counter and bit are not
checked.

In the flush tests the harness stops the input at a stream position worked
out from the last marker the model decided (option ``--end marker``, ``--end
before`` or ``--end codeword``), so the model decides the last frame on the
cut-short window. In ``flushmiss`` no offset of that window holds a whole
marker, so the marker is predicted and counted as a miss, and the frame is
still accepted because the miss limit does not apply to a flush.

The harness works out from the interface chapter the cycle in which
``FLUSHING`` must rise (the second cycle after the ``CTRL.FLUSH`` write is
taken, or ``FLUSH_IDLE`` + 1 cycles after the last beat) and the cycle in
which it must fall, from the flush length the chapter gives for the build.
With ``irq`` showing ``FLUSHED`` alone, it polls ``STATUS`` and
``IRQ_STATUS`` from the stop of the input until the flush is over, and
checks that

* every read of ``STATUS.FLUSHING`` is 1 exactly between those two cycles,
  judged by the cycle after the one in which the read is taken;
* every read of ``IRQ_STATUS.FLUSHED`` is 0 before the fall and 1 from it
  on, and ``irq`` rises in that cycle or the next;
* ``STATUS.SYNC_STATE`` is acquiring and ``NEXT_SEQ`` equals the model's
  count once the flush is over;
* a second ``CTRL.FLUSH`` and a further idle period with no beat start no
  flush.

It then sets ``CTRL.QUIESCE`` and waits for ``STATUS.QUIESCED`` with the
input still stopped. Every accepted frame must have left by then, in
sequence and exactly once, and no record may follow. A record for the frame
cut in its codeword fails the test, because the model gives that frame no
sequence number. In ``flush`` and ``idleflush`` a new profile is then
applied, and the second stream must continue the sequence numbers. In
``flushresume`` the input is not stopped,
so the beats that meet the flush must be discarded, and the frames of the
new acquisition check that the ring goes on from the part-filled word.

Corner cases
~~~~~~~~~~~~

Each corner case of the requirements runs in CI in both builds. A clean
comparison with the model is not enough to show that a case happened, so
each of these tests is given a ``--check NAME`` option. The harness then
counts the case as it runs, prints the counts at the end and fails when the
case did not occur. Every run also checks that the records cover each
accepted sequence number exactly once and that no frame record shows more
iterations than its bound, or a bound above the iteration maximum.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Corner case
     - Test
     - Counted and asserted
   * - All engines held at maximum iterations while the ring fills
     - ``heldmax``
     - N = 900 at rate 1/6 (B = 5,488) on a line-rate input, fixed mode with
       32 iterations. ``STATUS`` and ``RING_FILL`` are read every 256
       cycles. The test fails unless every engine is busy while the fill is
       within 512 words of the 13,626-word guard, at least one frame is
       dropped, and every frame record shows 32 iterations with bound 32 and
       reason limit. It prints the frames held and the frames dropped.
   * - One to three symbols inserted or deleted between markers
     - ``slips``
     - For every frame the marker correlations are taken at the positions
       where the markers were sent. The slip field must equal the slip
       inserted, and flag 3 must be set exactly when the trailing marker is
       the stronger one. Each inserted slip must be seen once with its size
       and sign, and both justifications must occur. Where a marker was
       predicted, or the acquisition winner was confirmed over several
       markers, its strength is not one correlation, and flag 3 is then
       compared with the model only.
   * - Polarity flip in mid-stream
     - ``flip``
     - Flag 0 must follow the stronger marker of each frame, be clear before
       the frame that holds the flip and set after it, and change exactly
       once. ``STATUS.POLARITY`` is read while locked before and after the
       flip, at the lag bound after the marker decision. The flip must be placed in
       the third frame sent or later, so that it falls after the first
       accepted frame.
   * - Saturated inputs with kappa 63
     - ``saturated``
     - Over the codewords of the frame records, at least a quarter of the
       symbols must be at the 8-bit limit of 127 and at least a quarter of
       the LLRs, quantized by the model, at 31. kappa must read 63 in the
       active profile. Every frame must match the model and be decoded as
       sent.
   * - N not a multiple of the window, stopping rule met at its first
       evaluation
     - ``stops``, ``firstcrc``
     - N = 1,000 leaves 40 steps in the last window. With theta 0, S2 is met
       at its first evaluation, the constituent-2 half of iteration 1, so
       every frame record of ``stops`` must show 1 iteration and reason S2,
       besides matching the model. ``firstcrc`` does the same for the CRC
       rule at 8 dB, where the CRC passes in the constituent-1 half of
       iteration 1, and requires reason CRC.
   * - Reset in mid-traffic, access and beat in the first cycle after it
     - ``reset``
     - Beats are presented in every cycle of the reset and up to the first
       cycle after it, together with a read of ``ID`` and a write of
       ``PROF_N``. Both accesses must be taken in that first cycle, and
       ``SYMBOLS`` must then read exactly one beat of symbols. The reset
       itself cuts a record on the egress.

To mark a new test that fails as a known issue, add its target name to
``HARNESS_XFAIL`` in ``dv/harness/harness.mk`` and give the reason in the
README's known issues. The test still runs. A failed check is reported as
``XFAIL`` and does not fail ``make test``, any other exit status still
fails, and a pass is reported as ``XPASS`` so that you can take it off the
list.

``make harness-long`` runs longer cases outside CI: 40 frames at rate 1/6 and
0.4 dB, CRC and combined stopping, N = 8,920, slips with a flip under random
backpressure (with the ``slips`` and ``flip`` checks), line-rate input with
drops, the budget table, combined stopping met at its first evaluation
(``firstcombined``), and 80 frames of N = 512 with all engines held at
32 iterations. The frames of that last case are short, so the queue of 32
frames fills before the ring reaches its guard, and its drops are made by
the full queue. It also runs 300 frames of N = 256 with S2 stopping under
bursty backpressure (``stops300``), and 400 frames at line rate under
egress stalls of up to 30,000 cycles (``stalls400``), both with the counters
polled. ``make perf`` measures cycles per decoded bit at N = 8,920, rate 1/3 and 8 fixed iterations with a free egress,
at V = 80 against the targets of 4.3 (large) and 17.0 (small), and at
V = 128 for the record. It also measures the radix-4 configurations, as
described under "Radix-4 configurations" below.

``make harness-perf-long`` repeats the four perf runs that have a limit over
many more frames, with the same settings and limits, outside CI. A round is
one frame record from each engine, so in the small builds it is one frame
period. The first round is left out, as in the short runs, because the
engines start together. A long run fails unless it measures at least 8
whole rounds (``--perf-rounds 8``). It prints the cycles per bit of its
fastest and slowest round beside the mean, and every half and frame beside
the latency budget (``--halves``), at radix 2 as well. The run times below
are those of the harness alone, without its build, on a loaded 8-core machine.

.. list-table::
   :header-rows: 1

   * - Target
     - Frames sent
     - Frame records
     - Rounds measured
     - Cycles per bit
     - Short run (rounds)
     - Limit
     - Run time
   * - ``harness-perf-long-large``
     - 160
     - 60
     - 13
     - 4.221
     - 4.221 (2)
     - 4.3
     - 3 min 51 s
   * - ``harness-perf-long-small``
     - 220
     - 40
     - 38
     - 16.888
     - 16.888 (3)
     - 17.0
     - 1 min 49 s
   * - ``harness-perf-long-large-r4``
     - 100
     - 73
     - 17
     - 2.113
     - 2.113 (6)
     - 2.15
     - 4 min 48 s
   * - ``harness-perf-long-small-r4``
     - 120
     - 44
     - 42
     - 8.454
     - 8.454 (8)
     - 8.5
     - 1 min 55 s

Every round of every long run comes to its mean at three decimals, and
each mean equals that of the short run, taken again with the same harness. The half and frame counts are
those of the short runs, and every radix-4 frame has no hold cycle and 24
starve cycles, so the short runs already measure the steady state. The
frames beyond what the engines take leave as drop records, and every frame
record matches the model.

Two harness options serve the stress runs. ``--egress long`` alternates
ready windows of up to 3,000 cycles with stalls of up to ``--stall-max``
cycles. ``--poll C`` reads a statistics counter, ``NEXT_SEQ``, ``OUT_SEQ``,
``SYMBOLS``, ``RING_FILL`` or ``IRQ_STATUS`` every C cycles in traffic,
between the test's own accesses. Each read must be no lower than the last
read of the same register since reset or ``STATS_CLEAR``, no higher than the
events seen so far at the ports and in the model, and no lower than the
events whose lag bound has passed.

``make harness-sweep-large`` and ``make harness-sweep-small`` run a random
sweep with ``dv/harness/sweep.py``. Each seed from ``SWEEP_FIRST`` on
(``SWEEP_RUNS`` of them) draws one command line: N from 256 to 8,920, a
rate, a stop mode with or without a CRC-16 or CRC-32, an iteration maximum,
marker and acquisition lengths, an Eb/N0 from hopeless to clean, and one
scenario (backpressure, long or late-released stalls, line-rate or sparse
input, slips, a flip, an inverted stream, an erased marker, a reset in
traffic, a profile change, a flush, an idle flush, a flush in traffic, an
access in the first cycle after reset). Half of the runs poll the counters.
The log in ``$(BUILD)/sweep_BUILD.log`` gives each command line with its
result, so that a failing seed can be run again alone.

A sweep run is sized to a budget of symbol iterations, which gives only 3
frames at N = 8,920. ``SWEEP_SCALE`` multiplies that budget,
``SWEEP_MAX_FRAMES`` caps the frames of a run (60 unless set) and ``SWEEP_N``
fixes N while every other draw of the seed stays the same. The long runs at
the largest frame size were made with
``make harness-sweep-large SWEEP_N=8920 SWEEP_SCALE=3 SWEEP_MAX_FRAMES=12
SWEEP_FIRST=1001``. They gave 18 runs with 5 to 14 frame records each, 171
in all, with no failure, in 58 minutes on a loaded machine. The small build
was not run at this size.

Register lag and egress gaps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every run checks the update lags and the gap rule of the interface chapter.
The bench keeps, for each register of the lag table, the events it has seen
with the cycle by which each must show. A beat and the last word of a record
are timed at the ports. A synchronizer decision is timed at the beat that
carries its last symbol, which the model gives for every lock, loss, miss and
frame, and a decision of a flush is due when ``FLUSHING`` falls. After each
event the bench reads one of the registers that the event changes so that
the read returns the values of the bound cycle exactly. It picks the register
read least often at its bound so far, and it skips the read when the test's
own access holds the read channel. Every read of these registers, the
test's own and the polls included, is then checked against the events due by
the cycle it returns. A read of ``OUT_SEQ`` must also show no record whose
last word was taken in or after the cycle it returns, because the register
follows a record from that cycle on and never earlier. Decisions still
within their lag when an apply is taken may be discarded, so they are not
required. ``IRQ_STATUS`` bits are required only for events after the last
write that cleared them.

The bench fails a run at the first cycle inside a record (after its first
word and before its last) in which ``m_axis_tready`` is high and
``m_axis_tvalid`` is low. ``lagsync`` and ``lagout`` fail unless each of their
registers was read at its bound at least once, and ``nogap`` fails unless the
sink became ready inside a record at least 20 times. ``lagsync`` stops the
input on the beat that carries the last symbol of the last frame's decision
(option ``--end decision``), so that the decision must reach the registers
with no beat behind it, and fails unless a register was read at the bound
after it. Each run prints the reads checked in traffic and those taken at
the bound. In the CI set of both builds (``make test``), all 1,713 probes were
taken at their bound, none of the 42,509 reads checked in traffic missed a
due event, and no record had a gap.

Directed cases
~~~~~~~~~~~~~~

These cases (option ``--case``) set up one request of the interface
chapter's table of requests that meet, or one edge of the slot bit, at an
exact point of the stream. The two slot bit cases run in small and small-r4,
where one symbol arrives per cycle, and the others run in every
configuration as ``harness-BUILD-NAME`` and ``harness-r4-BUILD-NAME``. All
of them are in CI.

======================  ===========================================================================
NAME                    Stimulus and check
======================  ===========================================================================
``heldseq``             ``m_axis_tready`` held low from the start. While record 0 waits for
                        4,000 cycles, ``OUT_SEQ`` and ``STAT_FRAMES`` must read 0. The egress is
                        then released and ``OUT_SEQ`` must read 0 for every cycle up to the last
                        word of record 0 and 1 from its lag bound on
``trackedapply``        Two slots in stream mode. Slot 1 is quiesced, given N + 64 and a table in a
                        free region, and applied with ``QUIESCE`` at 0 after the slot sample of a
                        slot 1 frame in the old code, then ``QUIESCE1`` is cleared at once. That
                        frame must be refused and counted in ``STAT_REFUSED``, and every other
                        frame, a later slot 1 frame in the new code included, must be accepted
``applyflush``          The block quiesced with the input running, a profile of another N loaded,
                        then ``CTRL`` written with ``QUIESCE``, ``APPLY`` and ``FLUSH``. The write
                        must be answered OKAY with ``APPLY_ERR`` 0, a flush must run, and frame
                        records of the new N must follow
``slotedge``            Stream mode with slot 1 never applied, 65 noise symbols of slot 0 ahead of
                        frames of slot 1 (every fourth frame of slot 0). The first acquisition
                        attempt must keep offset 16, whose slot sample is the last noise symbol
``selecttoggle``        Register mode with frames alternating. For four frames ``SELECT`` is
                        inverted right after the beat of the frame's slot sample and written back
                        24 symbols later, with the input stopped around each write so that no beat
                        falls in the cycle whose slot bit is free
``acqapplylower``       Two slots in stream mode with frames of slot 0 alone (B0 = 668) and slot 1
                        at B 1,200, which sets ``B_max``. Slot 1 is quiesced, given N = 376
                        (B 800) and a table in a free region, and applied with ``QUIESCE`` at 0
                        at stream position 1,032, once the first search interval has covered
                        about 1,000 offsets, then ``QUIESCE1`` is cleared at once. The interval
                        must end at once, lock must be declared at the marker that the winner's
                        chain has moved on to, and every frame record up to a flush in the
                        codeword after the ninth marker must match the model
``acqapplylowerconf``   As ``acqapplylower`` at confirmation count 2, with the apply at stream
                        position 2,132, after the second search interval has covered about
                        900 offsets
======================  ===========================================================================

Long drop runs
~~~~~~~~~~~~~~

``make harness-droprun-small`` holds the egress from the first cycle while
frames come in at line rate. Once the decision banks are full, every accepted
frame is dropped, so one run grows until the test has seen 65,800 frames
accepted. The egress is then released and the stream drained. To make many
drops per cycle, the frames are short: N = 256, a 32-symbol marker and a
codeword punctured to the systematic symbol of each step (``punct = 0x01``,
C = 264, B = 296), which the apply checks allow. The drop rules do not
depend on the code rate. ``harness-droprun-large`` runs the same case in the
large build.

``make harness-droprun-edge-small`` puts the held run of the small build
exactly on the record limit (``harness-droprun-limit-small``) and one frame
past it (``harness-droprun-past-small``). While the egress is held, the
engine keeps the first two frames in its two decision banks and the queue
keeps the newest 32, and every frame accepted in between is dropped. A run
therefore covers the frames accepted less 34, so 65,569 and 65,570 accepted
frames give runs of 65,535 and 65,536 frames. The option ``--drop-run K``
states the run length that the test must reach.

With ``--check droprun`` the harness holds the egress until ``NEXT_SEQ``
shows the last frame accepted, so that its drop joins the run before a
decision bank is freed. It takes every drop record from the first one to the
first frame record after it as the held run, and fails unless

* the run covers more than 65,535 frames, or exactly K frames with
  ``--drop-run K``;
* every record covers at least one frame, and every record of the run but
  the last covers exactly 65,535 frames;
* every record carries the time of the run's first frame as the model gives
  it;
* the run starts no later than sequence number four times the number of
  engines, because the frame dropped is the head of the queue and the frames
  before it are held by the engines;
* the run reaches the frames accepted before the release, less 32 for the
  queue and four per engine.

With ``--drop-run K`` it also fails unless the run starts at sequence
2 x ``ENGINES``, covers exactly the frames accepted less 32 and
2 x ``ENGINES``, and that count is K. The run must then leave as
``ceil(K / 65,535)`` records.

As in every run, the records must cover the accepted sequence numbers with
no gap and no repeat, every covered frame must be one that the model accepted
and that a drop rule allows, and ``STAT_DROPPED`` must equal the frames
covered.

Some rules of the interface chapter (Records, Ring and drops) are not
exercised by this case:

* The bench tests each covered frame against the drop rules when its record
  leaves, not when the frame was dropped. By then the ring guard has passed
  for nearly every frame of a long run, so the test constrains only the last
  frames of the run.
* No frame is accepted after the release, so no frame is dropped while a drop
  record leaves, and the rule that a record is never extended once it has
  started to leave is not reached at the top level. The full output proof
  covers it with runs of up to 31 frames.
* The boundary runs are made in the small build only, and no run reaches
  twice the record limit (131,070 frames).
* Sequence numbers stay far below 2^32, so the wrap is not reached.

===============================  ====================================================
Target                           Result
===============================  ====================================================
``harness-droprun-small``        Pass. 65,800 frames accepted, 34 frame records, a
                                 held run of 65,766 frames from sequence 2 in two
                                 drop records (65,535 and 231 frames), 19.5 million
                                 cycles, 5.5 minutes (326 s of processor time,
                                 0.5 GB) on a loaded machine. It gives the same
                                 result with the wait for ``NEXT_SEQ`` at the
                                 release
``harness-droprun-large``        Pass. 65,800 frames accepted, 40 frame records, a
                                 held run of 65,760 frames from sequence 8 in two
                                 drop records (65,535 and 225 frames), 9.7 million
                                 cycles, 15 minutes (916 s of processor time,
                                 0.5 GB) on a loaded machine. It was run before
                                 the harness waited for ``NEXT_SEQ`` at the
                                 release
``harness-droprun-limit-small``  Pass. 65,569 frames accepted, 34 frame records, a
                                 held run of 65,535 frames from sequence 2 in one
                                 drop record, ``STAT_DROPPED`` 65,535, 19.4 million
                                 cycles, 6 minutes (0.5 GB) on a loaded machine
``harness-droprun-past-small``   Pass. 65,570 frames accepted, 34 frame records, a
                                 held run of 65,536 frames from sequence 2 in two
                                 drop records (65,535 and 1 frames),
                                 ``STAT_DROPPED`` 65,536, 19.4 million cycles,
                                 6 minutes (0.5 GB) on a loaded machine
===============================  ====================================================

No variant of this test is short enough for CI. Even the shortest frames
that the apply checks allow (B = 276) need 18 million cycles for 65,536
frames in the small build and 9 million in the large one, which takes many
minutes at the speeds above. In CI the split is covered by ``test-out-large``
and ``test-out-small`` only.

Resets in traffic
~~~~~~~~~~~~~~~~~

The harness option ``--resets R`` resets the block R times in mid-traffic.
Before each reset it waits for a frame record of the present configuration,
and in three cases of four also for a frame in flight. The reset then falls
at one of the points below, taken in a new random order for every six
resets, so that a run of six or more meets each of them.

=================  ==============================================================
Point              Where the reset falls
=================  ==============================================================
ingress            Any cycle within one frame period of the input
decoding           Up to 4,000 cycles after ``STATUS.ENGINE_BUSY`` read nonzero
egress stall       Within a stall of up to eight frame periods, half of the time
                   with a record partly sent
register write     0 to 5 cycles after a write was presented to ``IRQ_STATUS``,
                   ``IRQ_ENABLE``, ``CTRL`` (``QUIESCE``, ``STATS_CLEAR``),
                   ``FLUSH_IDLE``, ``PROF_N``, ``PROF_DEC`` or ``PI_DATA``
flush              Within the flush started by ``CTRL.FLUSH`` with the input running
configuration      A second reset during the configuration after the first, 0 to
                   5 cycles after one write of the table, the profile or the apply
                   was presented
=================  ==============================================================

The reset is a plain one in half of the cases, one with a read of ``ID`` and
a write of ``PROF_N`` held through it in a quarter, and in the last quarter
the reset of the ``reset`` test, with beats and both accesses in the first
cycle after it. The harness checks the control outputs in every cycle of the
reset, reads every register against its reset value afterwards, configures
the block again and requires a frame record that matches the model before
the next reset. A record cut by the reset, or any record of a frame from
before it, fails the comparison because sequence numbers restart at 0.

``make harness-resets-large`` and ``make harness-resets-small`` run seeds
from ``RESETS_FIRST`` on (``RESETS_RUNS`` of them) through ``sweep.py
--resets``. Each seed draws N from 256 to 3,568, a rate, a stop mode, 1 to 8
iterations, a marker length, an Eb/N0 from marginal to clean, the egress
pattern, sparse input in three runs of ten, counter polls in half of the
runs, and 6 to 16 resets. The log is ``$(BUILD)/resets_BUILD.log``.

The figures below were measured on a loaded machine. The sweeps ran from
seed 1. ``harness-large-resets`` runs in CI, and ``harness-small-resets``
runs in ``make harness-full``.

=========================  ====  ======  =============  ========  ===========
Target                     Runs  Resets  Frame records  Failures  Time
=========================  ====  ======  =============  ========  ===========
``harness-resets-large``   33    337     455            0         49 minutes
``harness-resets-small``   30    338     454            0         31 minutes
``harness-large-resets``   1     6       9              0         52 s
``harness-small-resets``   1     6       9              0         57 s
=========================  ====  ======  =============  ========  ===========

CI on two cores
---------------

``.ci/run`` must finish in about 90 minutes on two cores, so the test stage
runs part of the top-level set. The large build keeps every one-slot case,
and the small build, the code slot set and the radix-4 configurations keep
at least one case of every class. Every corner case of the requirements
stays in CI in both shipped builds, and every one-slot and code slot case
runs in CI in at least one of them. The macro path runs in CI in the two
shipped builds alone. The cases left out keep their arguments
and run in the targets of the last column. ``make harness-full`` runs every
case of the three sets in every build and configuration. Every unit test
runs in CI, as does ``harness-model-check``, and the longer runs of
``make harness-long``, ``harness-slots-long``, ``perf``, the harness sweeps
and the long and open runs of ``unit-sync-sweep`` stay outside it.

.. list-table::
   :header-rows: 1
   :widths: 16 30 28 26

   * - Set
     - In CI in both
     - In CI in one alone
     - Outside CI only
   * - One-slot cases (``harness-BUILD-NAME``)
     - ``r13``, ``slips``, ``flip``, ``gaps``, ``drops``, ``reset``,
       ``early``, ``registers``, ``saturated``, ``stops``, ``ecctable``,
       ``eccchange``, ``budget``, ``heldmax``, ``firstcrc``, ``flush``,
       ``flushmiss``, ``flushquiesced``, ``wrap``, ``lagout``,
       ``clearrunning``, ``clearquiesce``, ``clearprofile``
     - Large build: ``r12``, ``r14``, ``r16``, ``invert``, ``misses``,
       ``backpressure``, ``change``, ``eccfix``, ``eccfixchange``,
       ``acquire``, ``v128``, ``idleflush``, ``flushresume``,
       ``longstall``, ``lagsync``, ``nogap``, ``resets``
     - The small build's runs of the large-build cases, in
       ``make harness-full``
   * - Code slot cases (``harness-BUILD-slotNAME``)
     - ``alt``, ``altstream``, ``random``, ``randomstream``, ``randomown``,
       ``acq1``, ``acq2``, ``acq3``, ``acqstream1``, ``flip``,
       ``predicted``, ``reload``, ``refused``, ``unapplied``, ``quiesced``,
       ``disabled``, ``overlap``, ``end``, ``endinflight``, ``setup``
     - Large build: ``acq4``, ``acqstream2``, ``acqstream3``,
       ``acqstream4``, ``acqrandomstream``, ``slips``, ``predictedstream``,
       ``located``, ``liveaccess``, ``ecc``, ``resets``,
       ``resetsinflight``, ``endregister``. Small build: ``regions``,
       ``acqrandom``
     - The other build's runs of those cases, in ``make harness-slots``
       and ``make harness-full``
   * - Radix-4 cases (``harness-r4-CONFIG-NAME``)
     - ``oddn``, ``v0``, ``ecctable``, ``slipflip``, ``saturated``,
       ``stops``
     - large-r4: ``ringwrap``
     - ``ringwrap`` in small-r4 and the other 19 cases in both, in
       ``make harness-r4-full`` and ``make harness-full``
   * - Radix-4 slot cases (``harness-r4-CONFIG-slotNAME``)
     - ``altstream``, ``reload``, ``overlap``, ``setup``
     - small-r4: ``copyoverlap``
     - ``alt``, ``predicted`` and ``resets``, in ``make harness-slots`` and
       ``make harness-full``
   * - Directed cases (``harness-BUILD-NAME``, ``harness-r4-CONFIG-NAME``)
     - ``heldseq``, ``trackedapply``, ``applyflush``, ``leadapply``,
       ``leadapplydecided``, ``acqapply``, ``acqapplyconf``, ``acqapplybefore``,
       ``acqapplylower``, ``acqapplylowerconf``
     - small and small-r4: ``slotedge``, ``selecttoggle``
     - ``acqapplyearly`` in every configuration, outside any list target
   * - Handover cases (``harness-BUILD-handoverNAME``, ``harness-r4-CONFIG-handoverNAME``)
     - ``flush``
     - large and large-r4: ``late``, ``edge``
     - None
   * - Mixed frame length cases (``harness-BUILD-mixNAME``)
     - None
     - Large build: ``quickruns``, ``quickcrc``, ``quickdrops``,
       ``quickreset``. large-r4: ``quickruns``. Small build: ``quickend``
     - The other runs, in ``make harness-mix``
   * - Macro path cases (``harness-macros-CONFIG-NAME``)
     - ``fill``
     - None
     - ``line`` and ``r16`` in both builds and every case in large-r4 and
       small-r4, in ``make harness-macros``

Run time
~~~~~~~~

``.ci/run`` was timed on two cores on fc66ce2 (``taskset -c 6,7``, from a
clean clone with an empty HOME, every other process held to the other six
cores, which were busy with layouts and syntheses). It passed in 6,612 s
(1 hour 50 minutes): lint 85 s, elab 41 s, test 4,033 s, coverage 202 s,
formal 203 s, mutants 1,975 s and mutants-equiv 73 s. That is inside the
two hours but not well inside them. The CI set of that commit had 153 test
targets (32 unit tests and 121 top-level ones), and the present one has 235
(34 and 201). The present set has not been timed on two cores.

The test stage can be estimated from the processor time (user plus system)
of each target, measured with ``/usr/bin/time`` around ``make TARGET`` with
the harness builds from clean and without an object cache, as CI starts
with an empty one. On two cores that nothing else uses, the test stage takes
about half the processor time of its targets, plus about 100 s for the start
and the end of the stage, where one job runs alone. For the set of fc66ce2
(5,077 s of processor time, 1,368 s of it in the four harness builds and
2,332 s in the unit tests) this gives about 2,640 s. The measured
stage took about 1.5 times as long, because its two cores shared memory
bandwidth with the rest of the machine's load. A mutant row adds about 39 s
to the mutants stage.

Radix-4 configurations
----------------------

The harness also builds the two radix-4 configurations of the architecture
chapter. Each one is ``ftd_top`` itself, read from the file list of the build
it otherwise matches, with its parameters set on the Verilator command line,
so it has no wrapper file. You select it with ``--build large-r4`` or
``--build small-r4``. The model is the one the radix-2 builds use, unchanged,
and every frame record must match it bit for bit.

=============  ======================================  ===================
Configuration  Parameters of ``ftd_top``               File list
=============  ======================================  ===================
large-r4       ``ENGINES=4 LANES=2 LOGMAP=1 RADIX=4``  ``rtl/ftd_large.f``
small-r4       ``ENGINES=1 LANES=1 LOGMAP=0 RADIX=4``  ``rtl/ftd_small.f``
=============  ======================================  ===================

``make lint-large-r4``, ``lint-small-r4``, ``elab-large-r4`` and
``elab-small-r4`` run the lint and elaboration steps of the shipped builds on
these configurations, and ``make lint`` and ``make elab`` include them. Every target of a radix-4 configuration first checks that ``ftd_top``
declares each parameter it overrides, because slang and Yosys ignore an
override of a parameter that does not exist.

The tests below run in both configurations as ``harness-r4-large-NAME``
and ``harness-r4-small-NAME``. ``make harness-r4`` runs the reduced set,
``make harness-r4-full`` runs all of them, and the reduced set is part of
the top-level tests of ``make test`` (``HARNESS_RADIX4=0`` leaves it out).
``ringwrap`` is reduced in large-r4 alone. A NAME shared with the radix-2
table above has the same arguments as there.

=================  =======  ========================================================
NAME               Reduced  Stimulus
=================  =======  ========================================================
``oddn``           yes      N = 1,001 and V = 79 with a random table, so the last
                            pair of every half holds one step
``v0``             yes      V = 0 with the stride table at N = 1,000
``v128``                    V = 128 with the stride table at N = 2,000
``ringwrap``       yes      Twelve frames of N = 4,000 with the stride table, which
                            pass the end of the ring. Fails unless a codeword lies
                            across it (``--check ringwrap``)
``ecctable``       yes      Double-bit error in table word 60 at N = 1,001, frames
                            abandoned with reason table
``slipflip``       yes      Slips of -3 to +3 symbols and a polarity flip, with the
                            ``slips`` and ``flip`` checks
``saturated``      yes      As in the radix-2 builds
``stops``          yes      As in the radix-2 builds
``resets``                  As in the radix-2 builds
``r16``                     As in the radix-2 builds
``random``                  Random table at N = 1,784
``oddv``                    V = 127 at N = 1,784
``v1``                      V = 1 at N = 257
``eccfix``                  Single-bit error in table word 60 at N = 1,001, corrected
``ecclast``                 Double-bit error in the last table word at N = 1,001,
                            which holds only the entry of step N - 1
``firstcrc``                As in the radix-2 builds
``firstcombined``           Combined stopping with theta 0 at 8 dB, every frame
                            stopped after iteration 1
``combined``                Combined stopping at 1.2 dB
``heldmax``                 As in the radix-2 builds
``budget``                  As in the radix-2 builds
``flush``                   As in the radix-2 builds
``flushresume``             As in the radix-2 builds
``wrap``                    As in the radix-2 builds
``reset``                   As in the radix-2 builds
``backpressure``            As in the radix-2 builds
``eccchange``               Double-bit error in table word 3 at N = 256, then a
                            profile change with a clean table. ``STAT_ECC_UNCORR``
                            and ``IRQ_STATUS.ECC_UNCORR`` must keep the first
                            table's errors
=================  =======  ========================================================

The stride table (``--set perm=stride``, N a multiple of 8) is
``pi(k) = 8(k mod M) + floor(k / M)`` with M = N/8. It sends M consecutive
steps to one extrinsic bank, which is the case that stalls a constituent-2
half in nearly every cycle. ``model_selftest`` checks that it is a
permutation whose longest run in one bank is exactly M, and the harness
refuses to start with any table that is not a permutation. The permutation
table is read only in constituent-2 halves, so the table errors of
``ecctable`` and ``ecclast`` strike there.

``harness-perf-large-r4`` (limit 2.15 cycles per bit) and
``harness-perf-small-r4`` (limit 8.5) run at the settings of the radix-2
perf targets and are part of ``make perf``. At radix 4 a perf run also
follows every half of every engine (option ``--halves``) through public
signals that ``dv/harness/half_probe.vlt`` declares. The harness looks them
up by name and fails the run unless it finds exactly one of each per engine.

==========================  ================  ==========================================
Signal                      Module            Use
==========================  ================  ==========================================
``ftd_seq_half_start``      ``ftd_ctl_seq``   Start of a half
``ftd_seq_half_c2``         ``ftd_ctl_seq``   Constituent of the half
``ftd_seq_half_first``      ``ftd_ctl_seq``   First half of its constituent, which
                                              marks a new frame
``ftd_pi_xw_done``          ``ftd_ctl_seq``   End of the half
``ftd_eng_hold``            ``ftd_pi_xbank``  Cycles counted as hold stalls
``ftd_eng_starve``          ``ftd_pi_xbank``  Cycles counted as starved
==========================  ================  ==========================================

The run prints one ``HALVES`` line per frame and engine with the cycles of
each half, counted from the start of the half to the start of the next half
of the frame (the last half to its end), and the cycles from the frame's
first half to the next frame's first half, with the hold and starve cycles.
A summary line per engine gives the range of each figure beside the latency
budget of the architecture chapter, worked out for the profile of the run.
With ``--halves`` a radix-2 build ends a half on ``ftd_llr_half_done`` and
prints no stall counts.

``make harness-perf-table`` runs the same measurement with a random table
(``harness-perf-random-CONFIG``) and with the stride table at N = 8,920
(``harness-perf-stride-CONFIG``), with no limit, to report the stall counts.
It is not part of CI.

To check the half counts against the budget at radix 2, both radix-2 builds
were run at the perf settings with ``--halves``, as
``make harness-perf-long`` does. Every half and frame of every engine
gave the same count.

==================  ==============  ============  ==============  ============
Figure              small measured  small budget  large measured  large budget
==================  ==============  ============  ==============  ============
Constituent-1 half  9,233           9,235         9,233           9,232
Constituent-2 half  9,172           9,171         9,169           9,168
Frame               150,638         150,648       150,614         150,600
==================  ==============  ============  ==============  ============

Radix-4 sweeps
~~~~~~~~~~~~~~

``make harness-sweep-large-r4`` and ``make harness-sweep-small-r4`` run the
random sweep on the two radix-4 configurations, and ``make
harness-resets-large-r4`` and ``make harness-resets-small-r4`` run the reset
sweep on them. They take the variables of the radix-2 targets and write
``$(BUILD)/sweep_CONFIG.log`` and ``$(BUILD)/resets_CONFIG.log``. A seed
draws the command line of the radix-2 build with the same engines, and a
second random stream then adds the draws that matter at radix 4:

* an odd N in a third of the runs, from 257 to 8,919 (to 3,567 in the reset
  sweep), so that the last pair of every half holds one step;
* an odd V in four runs of ten (1, 3, 33, 63, 79 or 127);
* the default table, a random table with its own seed or the stride table,
  each in a third of the runs. The stride table is taken only when every
  profile of the run has N a multiple of 8, and a random table otherwise.

Because every other draw is unchanged, you can run a failing radix-4 command
line with ``--build large`` or ``--build small`` to see whether the radix-2
build fails too. With ``SWEEP_ERRORS=1`` a third stream adds a permutation
table error of a random kind in a random word (``--inject``) to one run in
five, in any build. Without it no run carries a table error.

The radix-4 sweeps below were run from the harness binaries of both
configurations, at most three runs at a time on a loaded machine. Each row
gives the make target with its variables and the seeds that were run. The
rows with ``SWEEP_ERRORS=1`` ran only the seeds from 2,001 on whose draw holds
a table error.

.. list-table::
   :header-rows: 1
   :widths: 46 14 8 10 12 8 8

   * - Target
     - Seeds
     - Runs
     - Frame records
     - Drop records
     - Resets
     - Failures
   * - ``harness-sweep-large-r4``
     - 1 to 48
     - 48
     - 866
     - 4 (25 frames)
     - --
     - 0
   * - ``harness-sweep-large-r4 SWEEP_N=8920 SWEEP_SCALE=3 SWEEP_MAX_FRAMES=12``
     - 1001 to 1009
     - 9
     - 88
     - 0
     - --
     - 0
   * - ``harness-sweep-large-r4 SWEEP_ERRORS=1``
     - 2006 to 2103
     - 14
     - 240
     - 0
     - --
     - 1
   * - ``harness-resets-large-r4``
     - 1 to 30
     - 30
     - 420
     - 0
     - 310
     - 0
   * - ``harness-sweep-small-r4``
     - 1 to 93
     - 93
     - 1,522
     - 13 (69 frames)
     - --
     - 0
   * - ``harness-sweep-small-r4 SWEEP_ERRORS=1``
     - 2003 to 2126
     - 30
     - 628
     - 1 (2 frames)
     - --
     - 2
   * - ``harness-resets-small-r4``
     - 1 to 49
     - 49
     - 772
     - 0
     - 557
     - 0

The draws covered every rate, every stop mode and every scenario of the
sweep in both configurations. Of the 273 runs, 96 had an odd N, 119 an odd V,
28 had V = 0, 21 had V = 128 and 43 ran at N = 8,920. The stride table was
drawn in 44 runs and a random table in 127.

The three failures of the table are runs with a table error and a profile
change, in which every frame record matched the model but the end-of-run
check of the ECC counters and interrupt bit did not, on a fault of the
model. With the model as it is, they pass with the same command lines
(large-r4 seed 2013, small-r4 seeds 2040 and 2085), as do
``harness-r4-large-eccchange`` and ``harness-r4-small-eccchange``, which
repeat the case at N = 256.

``make harness-r4-full`` passed all 50 of its other cases in 21 minutes.

The stall figures below come from ``make harness-perf-table`` at the perf
settings (N = 8,920, rate 1/3, 8 fixed iterations, V = 80, line-rate input).
Frames beyond what the engines can take at line rate leave as drop records.
The half and frame cycles are those the harness prints for every half of
every engine, and the hold and starve cycles are summed over all engines.

.. list-table::
   :header-rows: 1
   :widths: 34 12 10 10 10 10 8 8

   * - Target
     - Frame records
     - Cycles per bit
     - Constituent-1 half
     - Constituent-2 half
     - Frame
     - Hold
     - Starve
   * - ``harness-perf-random-large-r4``
     - 31 of 40
     - 2.116
     - 4,628
     - 4,617
     - 75,513
     - 3,720
     - 744
   * - ``harness-perf-stride-large-r4``
     - 21 of 40
     - 3.132
     - 4,628
     - 9,148
     - 111,761
     - 60,816
     - 703,248
   * - ``harness-perf-random-small-r4``
     - 10 of 24
     - 8.468
     - 4,628
     - 4,620
     - 75,537
     - 1,200
     - 240
   * - ``harness-perf-stride-small-r4``
     - 7 of 24
     - 12.533
     - 4,628
     - 9,152
     - 111,793
     - 21,728
     - 233,016

The budget of the architecture chapter is 4,630 and 4,606 cycles per half
and 75,446 per frame in large-r4, and 4,633, 4,609 and 75,494 in small-r4,
for the harness's own table. With a random table a constituent-2 half runs
11 cycles over its budget. With the stride table every constituent-2 half
takes about twice its budget, which in small-r4 is 3,104 hold and 33,288
starve cycles per frame. Short runs at these settings (4 frames in
small-r4, 8 in large-r4) give the same half figures, but three of the four
fail, because the harness measures throughput only over two whole rounds of
the engines and the frames dropped at line rate leave too few records.

Code slots
----------

The slot cases run the same harness with two code slots configured. You
give slot 0 its code as usual and slot 1 its own with ``--slot1-n`` and
``--slot1-rate`` (or ``--slot1-profile``). Slot 1 always takes slot 0's link
settings, because the marker and the synchronizer settings are shared. The
two slots share one region and one table when their N is the same, and
slot 1's region follows slot 0's otherwise (``--slot-base S:W`` places a
region at word W). The harness writes both profiles, then the tables, then
applies slot 0 and slot 1 with ``CTRL.QUIESCE`` set, so that the first apply
takes the shared registers.

``--slots`` gives the slot of every frame sent: ``alternate``, ``random`` or
a list such as ``0,0,1`` that repeats. In stream mode (``--slot-mode
stream``) the harness drives the frame's slot on ``s_axis_tuser`` with every
symbol of its marker and codeword. In register mode it writes
``SLOT_CTRL.SELECT`` for each frame while the second half of the frame
before it is sent, and fails if that write is taken less than 16 symbols
before the codeword starts. In register mode ``s_axis_tuser`` carries the
other slot, because the block must ignore it there. Every frame record's
``SLOT`` bit is compared with the model as a header field and, apart from
the model, with the slot sent at symbol P + F + 16 of the frame, where P is
the leading marker the model decided. A drop record must carry ``SLOT`` 0.
At the end of every slot case the harness reads ``SLOT_STATUS`` and
``STAT_REFUSED`` against the model. Every case but ``regions`` and
``unapplied`` also fails unless frame records of both slots have left, with
at least one switch between consecutive records.

Every case below but ``copyoverlap`` runs in both builds as
``harness-large-slotNAME`` and ``harness-small-slotNAME``, and
``make harness-slots`` runs every one of them. The CI column gives the
builds whose run is part of ``make test`` (unless you set
``HARNESS_SLOTS=0``). The run in the other build is made only by
``make harness-slots`` and ``make harness-full``. A case with an entry in
the Radix-4 column also runs as ``harness-r4-large-slotNAME`` and
``harness-r4-small-slotNAME``, in CI where the entry says so.
``copyoverlap`` runs in small-r4 alone, as
``harness-r4-small-slotcopyoverlap``.

The full-rate cases send at line rate with one iteration at rates 1/4 and
1/6 (N = 512), which the single engine of the small build can decode as
fast as it arrives, so a drop fails them. The acquisition, refusal, reset
and end cases use N = 256 at rates 1/3 and 1/2 with one shared table, so
the two B differ. A frame is in flight from its acceptance until its record
has left.

.. list-table::
   :header-rows: 1
   :widths: 16 8 12 64

   * - NAME
     - CI
     - Radix-4
     - Stimulus and what must hold
   * - ``alt``
     - Both
     - Outside CI
     - Alternating slots at full rate in register mode. With
       ``--check slotchain`` every frame sent after the first accepted one
       must lead exactly one frame record, in order.
   * - ``altstream``
     - Both
     - In CI
     - As ``alt`` in stream mode.
   * - ``random``
     - Both
     -
     - A random slot per frame at full rate in register mode, with
       ``slotchain``.
   * - ``randomstream``
     - Both
     -
     - As ``random`` in stream mode.
   * - ``randomown``
     - Both
     -
     - Random slots in stream mode on a line-rate input with one iteration,
       slot 0 at N = 512 and rate 1/4, and slot 1 at N = 1,000 and rate 1/6
       in its own region, with ``slotchain``.
   * - ``acq1``
     - Both
     -
     - Acquisition on alternating slots in register mode at confirmation
       count 1, with ``slotchain``. Every frame after the lock must be
       accepted and decoded as sent.
   * - ``acq2``
     - Both
     -
     - As ``acq1`` at confirmation count 2.
   * - ``acq3``
     - Both
     -
     - As ``acq1`` at confirmation count 3.
   * - ``acq4``
     - Large
     -
     - As ``acq1`` at confirmation count 4.
   * - ``acqstream1``
     - Both
     -
     - As ``acq1`` in stream mode.
   * - ``acqstream2``
     - Large
     -
     - As ``acqstream1`` at confirmation count 2.
   * - ``acqstream3``
     - Large
     -
     - As ``acqstream1`` at confirmation count 3.
   * - ``acqstream4``
     - Large
     -
     - As ``acqstream1`` at confirmation count 4.
   * - ``acqrandom``
     - Small
     -
     - As ``acq3`` with a random slot per frame.
   * - ``acqrandomstream``
     - Large
     -
     - As ``acqstream4`` with a random slot per frame.
   * - ``slips``
     - Large
     -
     - Slips of -3 to +3 symbols on alternating slots (N = 640 at rates 1/2
       and 1/3), so every slip falls at a switch. Each slip must be seen
       with its size, as in the one-slot ``slips`` case, and with
       ``--check slipswitch`` a switch must follow a slipped frame at a
       located marker.
   * - ``flip``
     - Both
     -
     - In stream mode with the ``flip`` check, a polarity flip in the
       codeword of the fourth frame sent, a slot-1 frame, so the first
       inverted marker leads a switch to slot 0.
   * - ``predicted``
     - Both
     - Outside CI
     - Two symbols inserted late in the fourth frame sent and the next
       marker sent at 10 % of its amplitude with a tracking threshold of
       600, so the marker after the switch is late, missed and predicted.
       The case fails unless a switch happens at a predicted leading marker.
   * - ``predictedstream``
     - Large
     -
     - As ``predicted`` in stream mode.
   * - ``located``
     - Large
     -
     - The same late marker at full amplitude in stream mode. It is
       located, the frame before it carries a slip of 2, and
       ``slipswitch`` must count the switch there.
   * - ``reload``
     - Both
     - In CI
     - Slot 0 (N = 512) and slot 1 (N = 1,000 in its own region) at full
       rate, with ``slotchain``. The stream then sends slot 0 alone, slot 1
       is quiesced with ``SLOT_CTRL.QUIESCE1``, its profile is changed to
       N = 1,500, its table is loaded and it is applied with
       ``CTRL.QUIESCE`` at 0, and ``SLOT_STATUS`` is checked after each
       step. The synchronizer must keep its lock, every slot-0 frame sent
       from the quiesce to the apply must be accepted, no frame may be
       refused, and the alternating stream must then decode with the new
       code.
   * - ``refused``
     - Both
     -
     - Slots ``0,0,1`` with slot 1 never applied. ``SLOT_STATUS`` must show
       ``VALID0`` alone, and slot-1 frames must be refused, each of them
       starting a new acquisition. Slot 1 is then quiesced and applied with
       slot 0 running, so its frames must be refused as frames of a valid
       slot while the synchronizer tracks them, with no loss of lock, and
       every slot-0 frame sent meanwhile must be accepted. Once its quiesce
       is cleared, frames of slot 1 must be accepted.
   * - ``unapplied``
     - Both
     -
     - The first part of ``refused`` alone, so only slot-0 frame records
       leave. After one more slot-1 frame, ``STATUS.SYNC_STATE`` must read
       acquiring, and ``STAT_REFUSED`` and ``SYNC_STATE`` must match the
       model at a point where no synchronizer decision is within its lag.
   * - ``quiesced``
     - Both
     -
     - Slots ``0,0,1``, both applied. After the first frames, slot 1 is
       quiesced with ``SLOT_CTRL.QUIESCE1``, at a point where no
       synchronizer decision is within its lag, because a decision in the
       same cycle may go either way. Its frames must be refused as frames
       of a valid slot with no loss of lock, every slot-0 frame sent must
       be accepted, and ``STAT_REFUSED`` and ``STATUS.SYNC_STATE`` must
       match the model while slot 1 is still quiesced. Once the quiesce is
       cleared, frames of slot 1 must be accepted.
   * - ``setup``
     - Both
     - In CI
     - Alternating slots in stream mode at full rate with a 128-symbol
       marker, N = 512 in one shared table. Slot 1 is quiesced beside the
       running slot 0, given a new derandomizer seed and applied. It is then
       applied again, which starts its set-up again, so that the write that
       clears its quiesce request is taken just ahead of the beat that
       decides a frame. The first time the frame is a slot-0 frame, which is
       assigned while slot 1 sets up. The second time it is a slot-1 frame,
       which was tracked across the apply of its own slot and must be
       refused. Both slots are then reloaded together, slot 1's set-up
       pending behind slot 0's, ahead of a slot-0 frame, which is refused for
       the same reason. Every frame of the new codes is checked against the
       model, the first timed frame must be accepted, every slot-0
       frame sent while slot 1 alone is reloaded must be accepted, and the
       lock must hold. The harness times the applies from the first apply of
       each reload, and the case fails when a quiesce clear is taken less
       than 2 cycles ahead of its decision, where the decision could go
       either way.
   * - ``disabled``
     - Both
     -
     - Slots ``0,0,1``. With slot 0 running, slot 1 is quiesced and applied
       with ``PROF_SLOT.ENABLE`` at 0, which must be taken and leave
       ``TABLE_LOADED1`` set with ``VALID1`` and ``READY1`` clear. Each
       frame of the disabled slot must then be refused and start a new
       acquisition, and ``STAT_REFUSED`` and ``STATUS.SYNC_STATE`` must
       match the model. Slot 1 is then enabled again on the table it kept,
       and its frames must be accepted.
   * - ``regions``
     - Small
     -
     - Apply checks with no traffic. A shared region of N = 4,460 is taken.
       Slot 1 is disabled, its ``ENABLE`` is set again, and a ``PI_ADDR``
       write naming slot 1 must clear both table flags and keep ``READY0``.
       The apply of slot 1 must then be taken with ``TABLE_LOADED1`` still 0,
       because its region is exactly the active region of the ready slot 0
       (check 2 under "Apply of a slot" in the interface chapter). Two
       disjoint halves of 558 words are refused with ``APPLY_ERR`` 13
       because the second runs past word 1,114, and so are an overlap with
       the valid slot 0 and the same base with another N. With slot 1
       disabled, the exact fill of N = 1,784 and 7,136 is taken, and
       N = 8,920 in slot 0 is refused beside the valid slot 1 and taken once
       slot 1 is disabled. Two frames at N = 8,920 then run in slot 0.
   * - ``liveaccess``
     - Large
     -
     - With both slots running in their own regions, ``PI_ADDR`` into
       either live region and ``PI_COMMIT`` of a staged word there are
       refused, and ``PI_ADDR`` keeps its value. ``PI_DATA`` past word 1,114
       is refused and a read there returns 0, and a word outside both
       regions is read and written. ``PI_ADDR`` is then pointed into slot
       1's region while slot 1 is quiesced. Once slot 1 runs again, a
       ``PI_DATA`` read and a write there must be refused with SLVERR, the
       read must return 0, and ``PI_ADDR`` and ``READY1`` must be kept.
       Slot 1 is finally quiesced, reloaded and applied while slot 0 runs.
   * - ``ecc``
     - Large
     -
     - A double error in word 9 of slot 1's table (N = 1,000 in its own
       region beside slot 0 at N = 512), with ``slotchain``. Slot-1 frames
       must be abandoned with reason table and no slot-0 frame may be.
   * - ``overlap``
     - Both
     - In CI
     - Slots ``0,0,1`` at N = 1,000 on a line-rate input with two
       iterations, drops allowed. The period of three frames is prime to
       the four engines of the large build, so consecutive jobs of one
       engine differ in slot, and the input keeps a job waiting whenever a
       last half starts, which is where the next copy-in overlaps it. The
       harness does not see which engine took a frame, so it checks the
       records against the model but does not count the overlaps.
   * - ``copyoverlap``
     - --
     - small-r4 alone, in CI
     - The ``overlap`` stream with six iterations on the one engine of
       small-r4. With ``--check copyoverlap`` the harness follows the
       halves of the engine through the half signals that ``--halves``
       reads and pairs its frames with the frame records in order. The next
       frame's termination init waits for its whole copy-in, so a frame
       whose first half starts less than one copy-in (C/16 cycles, rounded
       up) after the last half of the frame before it was copied in during
       that half. The case fails unless such a copy-in is seen for a frame
       of the other slot, and unless the engine started as many frames as
       frame records left.
   * - ``resets``
     - Large
     - Outside CI
     - Four resets at random points of alternating traffic under a random
       egress. After each the registers must hold their reset values (both
       slots invalid) and both slots are configured again.
   * - ``resetsinflight``
     - Large
     -
     - As ``resets`` with ``--check slotsinflight``, which fails unless at
       least one reset falls with frames of both slots in flight.
   * - ``end``
     - Both
     -
     - The input stopped after the last trailing marker of alternating
       traffic in stream mode, ``CTRL.FLUSH``, and the drain, as in the
       one-slot ``flush`` case. The stop position is taken from the frames as
       sent, because the two slots differ in B.
   * - ``endinflight``
     - Both
     -
     - As ``end`` on a line-rate input with ``slotsinflight``, which fails
       unless frames of both slots are still in flight when the flush is
       over.
   * - ``endregister``
     - Large
     -
     - As ``endinflight`` in register mode.

Longer slot runs are outside CI and run with ``make harness-slots-long``:
random slots at N = 1,784 in both modes over 60 frames with a random and a
bursty egress (``slotrandom``, ``slotrandomstream``), the exact fill of
N = 1,784 and 7,136 under traffic (``slotfill``), and a reload of slot 1 from
N = 1,784 to N = 4,460 over 20 frames (``slotreload``). The reload runs at
line rate with two iterations, which the one engine of the small build cannot
keep up with, so it runs as ``harness-long-large-slotreload`` alone. The first
record of ``slotfill`` is the slot-1 frame after the lock (N = 7,136 at
1.5 dB). It is quantized with the default gain of 4,096, about 2.7 times
the gain that the marker estimate gives on that channel, and keeps residual
errors in the model as in the RTL, so it is one of the frames that the clean
decoding check counts apart.

Acquisition handover
~~~~~~~~~~~~~~~~~~~~

These cases check the moment the synchronizer passes from acquisition to
tracking, on streams that place their markers at exact offsets from j0.
``--handover NAME`` sends the case's own symbols ahead of the first frame in
place of the random prefix and runs the case. Each runs at rate 1/2 with
tail mask 0x33, F = 32 and confirmation count 1, at amplitude 20 and
Eb/N0 14 dB (noise sigma about 4). Every record is compared with the
model as in every other case. Before the first record leaves, the harness
also checks that the model's attempt gives the geometry of the case, so a
change of seed or code that moves a marker fails the case instead of
passing it unchecked.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - NAME
     - Builds
     - Stimulus and what must hold
   * - ``late``
     - large, large-r4
     - Two slots in register mode with ``SELECT`` 0 (B = 664 and 680),
       thresholds 256. Three noise symbols, then a marker at j0 + 3 raised
       to amplitude 26, then slot 0 frames. The chain of j0 + 3 moves on to
       X = j0 + 667, 12 offsets before E, whose window straddles E. Lock must
       be declared at X as predicted, record 0 must be the frame led by X
       with flags 0x1a and slip 0, and record k the frame led by X + 664k,
       with both markers located and slip 0.
   * - ``edge``
     - large, large-r4
     - As ``late`` with B = 756 and 760, so that X = E and X lies in the
       lower lane of the beat whose upper lane starts the next attempt.
   * - ``flush``
     - every build
     - One slot (B = 560), thresholds 0, miss limit 15. A marker of
       amplitude 10 at j0 + 7 between noise symbols, the strong marker at
       j0 + 60 with its codeword, and 2 symbols of the next marker, then
       ``CTRL.FLUSH``. The weak candidate must be kept to E, so that its
       window is the one followed when the lock is declared at j0 + 60. The
       flush must take the marker at j0 + 620 as a miss: record 0 with flags
       0x14 and slip 0, ``STAT_MISSES`` 1 within its lag, and the gain and
       estimate unchanged. The same stream then resumes, and the first
       record after the flush must report the SNR estimate 0 and match the
       model, which quantizes it with the default gain.

The case targets are ``harness-large-handoverNAME`` and
``harness-r4-large-handoverNAME``, and ``harness-small-handoverflush`` and
``harness-r4-small-handoverflush``. All of them are in ``make test``, and
``make harness-handover`` runs them alone.

Mixed frame lengths
~~~~~~~~~~~~~~~~~~~

These cases give the two slots own tables of very different N. A short
frame then finishes on one engine while an older long frame still decodes
on another, and its record must wait in the decision banks until the long
frame's record has left. Each case runs as ``harness-BUILD-mixNAME`` and
``harness-r4-large-mixNAME``, and ``make harness-mix`` runs every one of
them. Every record is compared with the model as in the other slot cases,
in sequence, content, flags and slot, and the register reads that the
bench times from each record are taken at their lag bound.

The quick cases use N = 256 and 2,048 at rate 1/3 (regions of 32 and 256
words), and the others N = 1,784 and 7,136 at rate 1/3, which fill the RAM
exactly. N = 40 cannot be applied (check 3 requires at least 256), and
N = 8,920 takes all 1,115 words, so no second table fits beside it
(check 13). The ``wide`` case therefore uses N = 256 and 8,664, which also
fill the RAM.

A record counts as held when ``m_axis_tvalid`` rises for it within 64
cycles of the last word of the record before it, so its frame was decoded,
or its drop run closed, before the record ahead of it had left. With
``--held-behind K`` the case fails unless some frame record is followed at
once by K held frame records of a smaller N. With ``--check helddrops`` it
fails unless a drop record is held right after at least one such record.
The thresholds apply in the four-engine configurations. In the small build
the one engine finishes its frames in order and holds two at most, so only
the stall cases ask for one held record there. ``--reset-held C`` holds the
egress for C cycles before the reset of ``--reset-at``, so that the engines
finish their frames and keep them, and ``slotsinflight`` then requires
frames of both slots in the block at the reset. ``--slot1-set`` gives slot 1
a profile line of its own, such as its stop mode or iteration maximum.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - NAME
     - CI
     - Stimulus and what must hold
   * - ``quickruns``
     - large, large-r4
     - One long frame and six short ones, repeated, in stream mode on a
       line-rate input with two iterations, with ``slotchain``.
   * - ``quickcrc``
     - large
     - Pattern ``1,0,0,0``. The short slot stops on its CRC-16 at the first
       evaluation (4 dB) and the long slot runs four fixed iterations, so
       younger frames finish long before the older one.
   * - ``quickdrops``
     - large
     - One long frame with six iterations, then 44 short ones with one, on
       a line-rate input. The queue overflows while the long frame decodes,
       so at least one frame must drop, and a drop record must be held
       after the short records held behind the long one.
   * - ``quickreset``
     - large
     - Pattern ``1,0,0,0`` on a line-rate input. The egress is held for
       20,000 cycles after the first frame is accepted, and the block is
       reset with frames of both slots in flight. The registers must hold
       their reset values, and the traffic after the new configuration
       must match the model.
   * - ``quickend``
     - small
     - Pattern ``1,0,0`` in stream mode on a line-rate input, the input
       stopped after the last trailing marker and ``CTRL.FLUSH``, as in
       ``endinflight``. Frames of both slots must still be in flight when
       the flush is over.
   * - ``quickstall``
     -
     - Pattern ``1,0,0,0`` with egress stalls of up to 20,000 cycles and the
       counters polled every 50 cycles.
   * - ``quickreload``
     -
     - Pattern ``1,0,0,0`` with ``slotchain``. Slot 1 is quiesced while its
       long frame decodes beside held short frames of slot 0, reloaded at
       N = 1,000 and rate 1/2 and applied with slot 0 running, as in the
       slot case ``reload``.
   * - ``alt``, ``random``
     -
     - Alternating and random slots, random in stream mode, with
       ``slotchain``.
   * - ``shortruns``
     -
     - Pattern ``1,0,0,0,0,0,0``, six short frames after each long one,
       with ``slotchain``.
   * - ``longruns``
     -
     - Pattern ``0,0,0,0,1,1`` in stream mode, two long frames after four
       short ones, with ``slotchain``.
   * - ``randomegress``, ``bursty``
     -
     - Random slots under a random egress, and alternating slots in stream
       mode under a bursty egress.
   * - ``longstall``
     -
     - Pattern ``1,0,0,0`` with egress stalls of up to 100,000 cycles and the
       counters polled every 50 cycles.
   * - ``end``
     -
     - As ``quickend`` at N = 1,784 and 7,136.
   * - ``heldreset``
     -
     - As ``quickreset`` with the egress held for 150,000 cycles, longer than
       a long frame's decoding. Drops are allowed, because the one engine
       of the small build falls behind the line-rate input.
   * - ``resets``
     -
     - Four resets at random points of alternating traffic under a random
       egress, at least one of them with frames of both slots in flight.
   * - ``crc``
     -
     - As ``quickcrc`` at N = 1,784 and 7,136 with eight iterations.
   * - ``s2``
     -
     - Random slots. The short slot stops on S2 with theta 0, so after its
       first iteration, and the long slot runs eight fixed iterations.
   * - ``longcrc``
     -
     - Random slots. The long slot stops on its CRC-16 at 1.6 dB, so its
       frames end after different iterations, and the short slot runs
       eight fixed iterations. Acquisition confirms on two markers.
   * - ``drops``
     -
     - Pattern ``1,0,0,0,0,0,0`` on a line-rate input with eight iterations,
       so that the ring drops runs while long frames decode. At least one
       frame must drop, and a drop record must be held among the short
       records held behind a long one.
   * - ``wide``
     -
     - N = 256 at rate 1/3 and N = 8,664 at rate 1/2 with four iterations,
       pattern ``1,0,0,0,0,0,0``.

The held-record thresholds of the cases that set them in the four-engine
configurations are 5 (``quickruns``, ``quickdrops``), 4 (``shortruns``,
``wide``), 3 (``quickcrc``, ``crc``, ``drops``, ``quickstall``,
``longstall``, ``quickreload``), 2 (``longruns``) and 1 (``alt``, ``random``,
``randomegress``, ``bursty``, ``s2``). The small build runs the seven
quick cases and ``alt``, ``longstall``, ``end``, ``heldreset`` and ``crc``.
The harness paces its input from the decoding time of a radix-2 engine.
The radix-4 runs of the paced cases therefore set twice the paced duty
(``--duty 0.31``, and 0.52 in ``quickreload``), so that the engines are as
busy as in the large build and short frames still pile up behind a long
one. The radix-4 run of ``quickdrops`` gives the long frame twelve
iterations, for the same reason.

Slot throughput
~~~~~~~~~~~~~~~

``make perf`` also runs ``harness-perf-slots-shared-BUILD`` and
``harness-perf-slots-own-BUILD`` for both builds and both radix-4
configurations. Each run has three phases, each after a reset on a fresh
line-rate stream with 8 fixed iterations: slot 0's frames alone, slot 1's
frames alone, and the two slots alternating. A phase is measured as the
perf runs are, over whole rounds of the engines after the first. The
reference for the alternating phase is the two single-slot figures, each
weighted by the bits of that slot's records measured in the alternating
phase, because frames dropped at line rate can change the mix. The run
prints all three figures and the difference in percent, and fails when the
alternating figure differs from its reference by more than 1 % either way.
The shared case is N = 4,460 at rates 1/3 and 1/2 with one table, and the
own-table case N = 1,784 and 7,136 at rate 1/3, which fills the RAM.

The figures below are in cycles per decoded bit, each from its own make
target on the RTL of a48cde0. On that RTL the one-slot perf runs gave 4.221
(``harness-perf-large``), 16.888 (``harness-perf-small``), 2.113
(``harness-perf-large-r4``) and 8.454 (``harness-perf-small-r4``).

.. list-table::
   :header-rows: 1

   * - Target
     - Slot 0 alone
     - Slot 1 alone
     - Alternating
     - Reference
     - Difference
   * - ``harness-perf-slots-shared-large``
     - 4.3487
     - 4.3174
     - 4.3331
     - 4.3321
     - +0.023 %
   * - ``harness-perf-slots-shared-small``
     - 17.4002
     - 17.2751
     - 17.3320
     - 17.3320
     - +0.000 %
   * - ``harness-perf-slots-shared-large-r4``
     - 2.1819
     - 2.1660
     - 2.1719
     - 2.1739
     - -0.092 %
   * - ``harness-perf-slots-shared-small-r4``
     - 8.7330
     - 8.6693
     - 8.6982
     - 8.6982
     - +0.000 %
   * - ``harness-perf-slots-own-large``
     - 4.7312
     - 4.2531
     - 5.1475
     - 4.3937
     - +17.156 %, fails
   * - ``harness-perf-slots-own-small``
     - 18.9383
     - 17.0158
     - 17.8991
     - 17.8991
     - +0.000 %
   * - ``harness-perf-slots-own-large-r4``
     - 2.3765
     - 2.1293
     - 2.4400
     - 2.1894
     - +11.447 %, fails
   * - ``harness-perf-slots-own-small-r4``
     - 9.5196
     - 8.5205
     - 8.6679
     - 8.6679
     - +0.000 %

The own-table case misses its target in the large build and in large-r4,
and the make targets of those two runs fail. In the large build an engine
takes exactly as long for a frame in the alternating phase as in the phase
of its slot alone (33,762 cycles from the first half of an N = 1,784 frame
to the first half of the next, and 121,401 for N = 7,136), so a switch
costs no cycles in the engine. These counts come from the half monitor,
with the run repeated with ``--halves``. The engines are idle for about
16 % of the alternating phase instead. Frames leave in sequence order, and
an engine is free only while one of its two decision banks is empty. An
engine that has finished two short frames behind an older long frame on
another engine waits until that frame's record has left, while the ring
drops the frames that arrive. Its periods alternate between 33,762 and
87,639 cycles, which add up to one long frame. The small builds have one
engine and no such wait, and the shared case has the same N in both slots.

Macro path
----------

Every other top-level test builds the RAM wrappers as flop arrays. The
macro-path builds define ``FTD_ASAP7_MACROS``, as synthesis and layout do,
and compile the macro models of ``syn/models``, so every array is tiled from
macros, depth tails and flops as given under RAM mapping in the sign-off chapter.
``make harness-macros-CONFIG`` builds one of them in
``$(BUILD)/harness_macros_CONFIG``, CONFIG being ``large``, ``small``,
``large-r4`` or ``small-r4``. The cases below run on these builds as
``harness-macros-CONFIG-NAME``, with the command lines and checks of the
other top-level tests, and every record must match the model.

==========  ==================================================================
NAME        Stimulus
==========  ==================================================================
``fill``    N = 8,920 at rate 1/6 with a 192-symbol marker, 2 fixed iterations
            at 2 dB, line-rate input, clean decoding expected. Six frames in
            the four-engine configurations and three in the one-engine ones
``line``    N = 8,920 at rate 1/3 with 8 fixed iterations and line-rate input,
            as in the perf runs, with the drops they cause. Ten frames in the
            four-engine configurations and six in the one-engine ones
``r16``     As in the radix-2 builds
==========  ==================================================================

At N = 8,920 a frame reads every word of the permutation table and every
word of its extrinsic RAM, decision bank and seed store, and at rate 1/6 it
also fills the channel RAM, so ``fill`` and ``line`` reach the depth tail of
each of those arrays. Both cases send 3,000 symbols of noise ahead of the
first marker (``--prefix 3000``), which places the codeword of a decoded
frame across the end of the ring and so in the ring's depth tail. They
run with ``--check ringwrap``, which fails the run unless such a frame
record leaves. ``r16`` is the ordinary rate 1/6 case at N = 1,784, which reaches no
depth tail and stays clear of the end of the ring.

The ``fill`` frames of the large build go to two engines, three frames
each, and those of large-r4 all to one engine, as the half monitor
(``--halves``) shows. The one-engine configurations decode all three, so
every configuration uses both decision banks of an engine.

``harness-macros-large-fill`` and ``harness-macros-small-fill`` are part of
``make test`` (``HARNESS_MACROS=0`` leaves them out), and their two builds
start with the other harness builds. They add about 890 s of processor time
to the test stage. ``make harness-macros`` runs every case in all four
configurations. The times below were measured on a loaded 8-core machine,
each build at ``HARNESS_JOBS=2`` without an object cache, with every case
passing.

=============  =================  ========  ========  ========
Configuration  Build              ``fill``  ``line``  ``r16``
=============  =================  ========  ========  ========
large          294 s (555 s)      83 s      116 s     39 s
small          119 s (216 s)      44 s      64 s      57 s
large-r4       1,095 s (1,682 s)  114 s     143 s     47 s
small-r4       130 s (223 s)      46 s      60 s      59 s
=============  =================  ========  ========  ========

A build is given as its wall time with its processor time (user plus
system) in parentheses. Each run is its wall time, which is nearly all
processor time.

Coverage
--------

Every test binary is built with Verilator line and branch coverage and with
the cover properties of ``rtl/sva/ftd_cover_*_sva.sv``, and every test run
writes its own data file to ``$(BUILD)/coverage``. ``make test`` removes the
old files first. ``make coverage`` runs the tests whose data is missing,
merges the files with ``verilator_coverage`` and counts the points of the
shipped RTL, which is ``rtl/`` without the checkers in ``rtl/sva``. Points in
testbenches and checkers are not counted. A point is hit when any instance of
it in any test is hit, so both builds count together. A line point is one
of Verilator's line coverage points, which stand for a procedural block or
one arm of a branch, so continuous assignments carry none and the top level
(``ftd_top`` and the two wrappers) has no points.

The target prints the lines and branches hit in each unit and the hits of
every cover point. It fails when lines or branches are under 90 % over the
shipped RTL, when a cover point of ``dv/coverage/cover_points.tsv`` is
missing or not hit, or when an exclusion matches no point. Every exclusion is
one row of ``dv/coverage/exclusions.tsv`` with its reason. Where coverage is
short, a test is added rather than an exclusion. The points that were not
hit are listed in ``$(BUILD)/coverage_report/missed.txt``.

The only exclusions are the constant functions of the RAM wrappers and of
the SECDED check and fix, which are evaluated at elaboration and never run.

The figures below were measured by ``make coverage`` after ``make test`` on
both builds and both radix-4 configurations, in the CI run of 510170b.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Line points hit
     - Branch points hit
   * - ``ftd_in``
     - 56 of 56
     - 70 of 70
   * - ``ftd_sync``
     - 130 of 130
     - 232 of 232
   * - ``ftd_ring``
     - 44 of 44
     - 78 of 78
   * - ``ftd_ctl``
     - 40 of 40
     - 68 of 68
   * - ``ftd_bm``
     - 57 of 57
     - 174 of 174
   * - ``ftd_siso``
     - 54 of 54
     - 190 of 190
   * - ``ftd_llr``
     - 63 of 63
     - 122 of 122
   * - ``ftd_pi``
     - 59 of 59
     - 112 of 112
   * - ``ftd_out``
     - 44 of 44
     - 80 of 80
   * - ``ftd_csr``
     - 127 of 127
     - 210 of 210
   * - ``ftd_engine``
     - 5 of 5
     - 10 of 10
   * - Common blocks
     - 17 of 17
     - 38 of 38
   * - Top level
     - none
     - none
   * - Total
     - 696 of 696 (100 %)
     - 1,384 of 1,384 (100 %)

In that run every one of the 88 cover points of the list was hit. The
scheduler's set-up hold, which no top-level run can reach, is not in the
list (see the end of Cover points).

The counters make a test build slower, because the generated model is 14 %
(``ftd_csr``) to 55 % (``ftd_fifo``) larger. Built and run back to back on
the same two cores, ``test-common-fifo`` took 71 % to 83 % longer with them,
``test-out-small`` 58 % and ``test-bm`` 4 % to 68 %, and the ``ftd_csr``
testbench ran 30 % longer.

``COVERAGE=0`` builds the tests without the counters. A binary built with
coverage writes ``coverage.dat`` in the current folder when it is run by hand
without ``+verilator+coverage+file+NAME``.

Cover points
------------

Each cover point below is a cover property in a checker bound to the unit
that samples it (``rtl/sva/ftd_cover_*_sva.sv``, or the scheduler or decision
unit checker where the row names it), and
``dv/coverage/cover_points.tsv`` names the property of each row. The last
column is the test designed to reach the point. ``make coverage`` reports
the hits of every property.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Cover point
     - Sampled at
     - Reached by
   * - Stop reason limit (0)
     - ``ftd_eng_done_reason``
     - ``test-engine`` r13_n1784_fixed, ``harness-*-r12``
   * - Stop reason S2 (1)
     - ``ftd_eng_done_reason``
     - ``test-engine`` r13_n1792_s2, ``harness-*-stops``
   * - Stop reason CRC (2)
     - ``ftd_eng_done_reason``
     - ``test-engine`` r12_n1784_crc16 and r16_n1000_crc_first,
       ``harness-*-firstcrc``
   * - Stop reason combined (3)
     - ``ftd_eng_done_reason``
     - ``test-engine`` r16_n256_combined_derand
   * - Stop reason budget (4)
     - ``ftd_eng_done_reason``
     - ``test-engine`` r14_n1000_s2_budget
   * - Stop reason table (5)
     - ``ftd_eng_done_reason``
     - ``test-engine`` r13_n600_table_error, ``harness-*-ecctable``
   * - Stop reason dropped (6)
     - Egress header word 0, record type 2
     - ``test-out-*``, ``harness-*-drops``
   * - Apply error codes 1 to 11
     - ``STATUS.APPLY_ERR`` after each apply
     - ``test-csr-*``, ``harness-*-registers``
   * - Ring write address wraps
     - ``ftd_ring`` write word address at its last word
     - ``test-ring-*`` random traffic over several laps
   * - Drop by the guard
     - ``ftd_ring`` drop with the head past the guard
     - ``test-ring-*`` long frames with every engine held
   * - Drop by a full queue
     - ``ftd_ring`` drop with 32 frames queued
     - ``test-ring-*`` short frames with every engine held, ``harness-*-drops``
   * - Consecutive drops in one record
     - Egress header word 0, count over 1
     - ``test-out-*`` long stalls
   * - Start lane of a copy, 0 to 7, and 8 to 15 in the radix-4
       configurations
     - Start lane of the head frame in ``ftd_ring`` while ``ftd_ctl_assign``
       is asserted
     - ``test-ring-*`` every start lane, ``test-ring-*-r4`` for lanes 8 to 15
   * - Both polarities
     - ``ftd_sync_desc_flags`` bit 0
     - ``test-ring-*``, ``unit-sync`` inverted_stream, ``harness-*-invert``
   * - Slips of -3 to +3
     - ``ftd_sync_desc_slip``
     - ``unit-sync`` slips_inserted_and_deleted, ``harness-*-slips``
   * - Predicted marker
     - ``ftd_sync`` miss in tracking
     - ``unit-sync`` missed_marker, ``harness-*-misses``
   * - Loss of lock
     - ``ftd_sync`` loss event
     - ``unit-sync`` loss_and_reacquire, ``harness-*-misses``
   * - V = 0, 64, 80 and 128
     - ``ftd_csr_acq_len`` at a half start
     - ``unit-siso`` V sweep, profiles at 64, 80 and 128 in ``unit-llr`` and
       ``test-engine``
   * - N not a multiple of 64
     - ``ftd_csr_n`` at a half start
     - ``unit-siso``, ``unit-llr`` N = 257, ``test-engine`` N = 1,000
   * - Saturated inputs with kappa 63
     - Channel LLR at 31 with ``ftd_csr_kappa`` = 63
     - ``unit-siso`` saturated, ``unit-llr`` r16_n1784_kappa63_sat,
       ``harness-*-saturated``
   * - SECDED single error
     - ``ftd_pi_ecc_corr``
     - ``test-pi``, ``harness-*-eccfix``, ``harness-*-eccfixchange``
   * - SECDED double error
     - ``ftd_pi_ecc_uncorr``
     - ``test-pi``, ``test-engine`` r13_n600_table_error,
       ``harness-*-ecctable``, ``harness-*-eccchange``
   * - Egress backpressure in a record
     - ``m_axis_tvalid`` high with ``m_axis_tready`` low
     - ``test-out-*``, ``harness-*-backpressure``
   * - Symbol index wrap
     - ``ftd_in_symbols`` passing 2^32 with a frame open
     - ``unit-in`` and ``unit-sync`` index_wrap cases, ``test-ring-*`` wrap
       phase, ``harness-*-wrap``
   * - Reset in mid-traffic
     - ``rst_n`` asserted with a frame in flight
     - Every unit testbench with a reset case, ``harness-*-reset``,
       ``harness-*-resets``
   * - Frame accepted on a cut-short window
     - ``ftd_sync`` trailing marker decided by a flush
     - ``harness-model-check``, ``harness-*-flush``
   * - Frame cut in its codeword and discarded
     - ``ftd_sync`` flush with the codeword incomplete
     - ``harness-model-check``, ``harness-*-idleflush``
   * - Trailing marker predicted by a flush
     - ``ftd_sync`` flush with no whole marker in the window
     - ``harness-model-check``, ``harness-*-flushmiss``
   * - Flush by ``FLUSH_IDLE``
     - ``ftd_in`` idle count reaching ``FLUSH_IDLE``
     - ``harness-*-idleflush``
   * - Access in the first cycle after reset
     - Register or stream transfer in the cycle reset ends
     - ``test-csr-*``, ``test-pi``, ``test-ring-*``, ``test-out-*``,
       ``harness-*-early``
   * - Apply error codes 12 and 13
     - ``STATUS.APPLY_ERR`` after each apply
     - ``test-csr-*``
   * - Slot apply refused with codes 1 to 5, 7, 10, 11 and 13
     - ``APPLY_ERR`` of an apply made without ``CTRL.QUIESCE``, which takes
       one slot's code registers only
     - ``test-csr-*``
   * - Table write or read into a live region refused
     - ``PI_ADDR``, ``PI_DATA`` or ``PI_COMMIT`` write, or ``PI_DATA`` read
       answered, whose word lies in the active region of a live slot
     - ``test-csr-*``, ``harness-*-slotliveaccess``
   * - Slot quiesced while the other slot has frames in the block
     - ``SLOT_STATUS.QUIESCED`` of one slot with a frame of the other in flight
     - ``test-csr-*``, ``harness-*-slotreload``
   * - Slot-1 frame accepted
     - ``ftd_sync`` descriptor with slot 1
     - ``unit-sync-slots``, ``harness-*-slotalt``
   * - Slot switch at a located and at a predicted marker
     - ``ftd_sync`` descriptor whose slot differs from the frame before it in
       the same lock, with ``LEAD_PREDICTED`` 0 or 1
     - ``unit-sync-slots`` slots_track_alternate and
       slots_late_predicted_at_switch, ``harness-*-slotlocated`` and
       ``harness-*-slotpredicted``
   * - Slot switch at a slipped marker, and a polarity flip at a switch
     - The same descriptor with a slip, or with the other polarity
     - ``unit-sync-slots`` slots_slip_at_switch and slots_flip_at_switch,
       ``harness-*-slotslips`` and ``harness-*-slotflip``
   * - Frame refused for a quiesced slot
     - ``ftd_sync`` frame closed for a valid slot that is not accepting
     - ``unit-sync`` and ``unit-sync-slots`` slots_refused_slot
   * - Frame refused for an invalid slot
     - ``ftd_sync`` slot sampled for an invalid slot
     - ``unit-sync-slots`` slots_invalid_slot
   * - Search interval ended past its last offset
     - ``ftd_sync_decide`` lane walk in acquisition with the search position
       past the interval's last offset, which an apply of one slot alone
       that lowers ``B_max`` leaves (decision unit checker, whose
       ``a_interval_ends_past_last`` requires the interval to end at that
       lane)
     - ``unit-sync-slots`` slots_apply_lowers_b_max_past_end_conf1 and
       conf2, slots_disable_longer_past_end_conf1 and
       slots_shorten_longer_past_first_interval_conf3
   * - Slot-1 frame decoded
     - ``ftd_eng_done`` with ``ftd_eng_done_slot`` 1
     - ``test-engine``, ``test-engine-r4``
   * - Two slots in one engine during the copy-in overlap
     - ``ftd_engine`` copy-in of a frame of the other slot during the last half
       (radix-4 only)
     - ``test-engine-r4``, ``harness-r4-*-slotoverlap``
   * - Slot set-up during a half
     - ``ftd_bm_setup_busy`` while a half runs
     - ``test-engine``, ``test-engine-r4``, ``harness-*-slotreload``
   * - Frame of the other slot assigned during a set-up
     - ``ftd_ctl_assign`` to an engine that sets up the other slot than the
       head frame's (scheduler checker)
     - ``harness-*-slotsetup``, ``harness-r4-*-slotsetup``
   * - Slot-1 frame record released
     - ``ftd_out_frame_left`` with ``ftd_out_frame_slot`` 1
     - ``test-out-*``
   * - Results of both slots held in the egress
     - ``ftd_out`` banks holding finished frames of slot 0 and of slot 1
     - ``test-out-*``

The scheduler checker also has the cover point ``c_held_by_setup`` (the
head frame held by its own slot's set-up), but it is not in the list. A
frame of slot s that is accepted after an apply of s has its leading marker
after the apply, because a frame led from before the apply is refused. Its
decision then comes at least B / ``LANES`` cycles after the apply, far past
the 32 to 96 cycles of the set-up, so no top-level run can reach the point.
The scheduler keeps the interlock as a guard.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof in ``dv/formal`` and prints the
result and mode of each. It fails on any proof that fails, ends undecided or
stops with an error, and when a tool is missing. Each proof has its own small
wrapper that drives the unit from free inputs, constrains them to the
interface rules with assumptions, and states the properties as immediate
assertions. The same properties are written as concurrent assertions in the
bound checkers, so they also run in every simulation.

The exactly-once properties follow one watched item. In a proof the watched
sequence number or FIFO word is chosen freely by the solver, so the proof
holds for all of them. In the checkers the next item after the previous
watched one has left is taken.

A full proof holds in every reachable state. A bounded proof holds for every
input sequence up to its depth, counted in clock cycles from reset. A cover
run shows that the depth reaches one complete operation of the unit: the
step in which the operation ends is given in the table.

.. list-table::
   :header-rows: 1
   :widths: 14 20 40 26

   * - Proof
     - Unit and size
     - Properties
     - Mode
   * - ``ftd_fifo``
     - ``ftd_fifo`` at depths 1, 3 and 4, 1-bit words
     - The count follows the transfers, ready and valid follow the count,
       the watched word leaves unchanged after exactly the words ahead of
       it, the head holds while stalled
     - Full (abc pdr)
   * - ``ftd_ctl``
     - ``ftd_ctl_sched`` with two engines and one ``ftd_ctl_seq``
     - An engine is assigned only while free and not claimed, one at a
       time, a context follows its assignment with a bound no larger than
       the iteration maximum, a frame is given only a decision bank that
       has been released, and every frame ends with the bank and bound
       latched at its start and with at least one and at most the bound
       iterations
     - Full (abc pdr)
   * - ``ftd_ctl_radix4``
     - As ``ftd_ctl``, with the sequencer at ``RADIX`` 4
     - The properties of ``ftd_ctl``, with frames leaving in the order they
       were taken. A second frame is taken only during a last
       constituent-1 half after ``ftd_bm_read_done``, or after that half
       ends, never behind an abandoned frame, and its termination init and
       first half wait until the frame before has left. A permutation
       restart never meets a flush, and a frame's stream restarts after the
       previous flush. Table errors are assumed only in constituent-2
       halves
     - Full (abc pdr)
   * - ``ftd_siso_acs_radix4``
     - ``ftd_siso_acs_radix4`` with FORWARD 0 and 1 and LOGMAP 0 and 1,
       each beside 32 ``ftd_siso_acs`` in two chained steps, every input
       free
     - The first level (``mid_metrics``) equals the first radix-2 step bit
       for bit
     - Full (abc pdr). The wrapper has no state, so one step covers every
       input
   * - ``ftd_siso_acs_radix4_facts_*`` and ``ftd_siso_acs_radix4_second``
       (``make formal-long``)
     - As ``ftd_siso_acs_radix4``, one facts proof per parameter set
     - The second level (``next_metrics``) equals the second radix-2 step
       bit for bit, through the step facts described below
     - Full. Facts by abc pdr, second level by smtbmc bitwuzla at depth 1,
       which covers every input because the wrapper has no state
   * - ``ftd_out``
     - ``ftd_out`` with one engine, N = 40, ``RUN_W`` 17, ``RECORD_MAX`` 2
     - Records leave in sequence order with no gap or repeat, a drop record
       covers 1 to ``RECORD_MAX`` frames, the watched sequence number is
       covered exactly once by a record of its own kind after it was handed
       over, only the frame record of the watched number carries its time
       mark, every number handed over has left when the stage is idle, the
       egress holds while stalled
     - Bounded, depth 18 (abc bmc3). ``ftd_out_reach`` ends a whole frame record in step 14 and starts the
       second record of a split run in step 17
   * - ``ftd_out_full``
     - As ``ftd_out``, with drop runs of at most 31 frames
     - The properties of ``ftd_out``, a frame record carries the time of
       its own frame, ``ftd_out_seq`` counts exactly the records whose last
       word has been taken, and the invariants listed below
     - Full (smtbmc bitwuzla, induction of depth 1)
   * - ``ftd_csr``
     - ``ftd_csr`` with one engine, one lane, max-log
     - All ready and valid signals are low in reset, one write and one read
       at a time, a response only for a request taken, responses hold while
       stalled
     - Full (abc pdr). ``ftd_csr_reach`` takes a stalled write response in
       step 4 and a stalled read response in step 5
   * - ``ftd_ring``
     - ``ftd_ring`` and ``ftd_ctl_sched`` with two engines and two lanes,
       full ring size (109,520 symbols) and full queue depth (32) with the
       ring RAM replaced by free read data
     - The frames waiting in the ring always equal the descriptors accepted
       less those handed on, a held descriptor is never overwritten, every
       pop takes the oldest frame in arrival order, a drop happens only with
       the head 109,008 or more symbols old or with 32 frames queued and
       another waiting, and a frame is assigned only once the word holding
       its last codeword symbol is written, a word part-filled by a flush
       included
     - Full (smtbmc bitwuzla, induction of depth 1). ``ftd_ring_reach`` drops
       a frame at the guard in step 7 and ends a whole copy in step 13
   * - ``ftd_ring_r4``
     - As ``ftd_ring``, with ``RADIX`` = 4 (16 symbols per ring word)
     - The properties of ``ftd_ring``
     - Full (smtbmc bitwuzla, induction of depth 1)
   * - ``ftd_pi_llr``
     - ``ftd_pi`` with two engines and one ``ftd_engine`` (its sequencer,
       join and ``ftd_llr``), N = 20, with ``ftd_bm`` and ``ftd_siso`` cut
       free
     - In every half the watched extrinsic address is read exactly once and
       written exactly once, the write comes after the read, every read and
       write falls inside a running half and below N, and the engines read
       the permutation RAM only inside the table
     - Full (smtbmc yices, induction over 3 steps). ``ftd_pi_llr_reach``
       ends a whole constituent-2 half with the watched address written,
       and an abandoned half, in step 62
   * - ``ftd_pi_xbank``
     - ``ftd_pi_xbank`` alone, N from 12 to 20, RAM banks that keep one
       watched word
     - Every bank access falls inside a running half and below N.
       The watched address is read once and written once in a half that is
       not abandoned, never twice, and the write comes after the read. No
       read or write queue overflows or pops empty. A reorder slot is
       allocated only while free, filled only by its own read and freed
       exactly once. Pairs reach the core in step order with the addresses
       of their steps and the a-priori last written to them.
       ``ftd_pi_xw_done`` comes only after ``ftd_llr_half_done``, with every
       accepted write landed and every slot free, and at most 5 cycles
       after it. A complete pair is offered in every cycle in which the
       core is ready, ``ftd_bm`` offers its pair and neither a hold nor the
       read lead stops it, and ``ftd_eng_starve`` follows exactly the cycles
       in which the core was ready for an incomplete pair
     - Full (smtbmc bitwuzla, induction of depth 1). ``ftd_pi_xbank_reach``
       (N = 12) checks the watched a-priori in a second half that ends in
       step 25, and ends an abandoned half in step 18
   * - ``ftd_pi_xbank_progress``
     - As ``ftd_pi_xbank``, with its assertions taken as assumptions
     - While the core is ready, the pair stream is valid and the permutation
       stream is valid whenever the half still needs an entry, a pair is
       taken within 10 cycles
     - Full (smtbmc bitwuzla, induction of depth 11)

The assumptions are the rules of the neighbouring units: contexts and drops
never meet, a context goes only to an empty bank, an engine reports a bank
only once it holds a frame, a copy starts only on a free engine with a bound
of at least 1, a release names a bank whose frame has finished, and the AXI4
master holds a request until it is taken. The output proofs also assume that
no run of drops reaches the full count of ``RUN_W`` bits.

``ftd_out`` is the bounded run. It compares sequence numbers in their low 8
bits, which cannot wrap within 18 cycles, and lets a run of drops grow to the
full count of ``RUN_W`` bits less one. ``ftd_out_full`` proves the same
properties in every reachable state by induction. Its wrapper
(``ftd_out_full_formal.sv``) is read with ``read_slang``, because its
invariants name the state inside ``ftd_out``. It also compares sequence
numbers in their low 8 bits, which wrap as the 32-bit counter does, and it
tags every frame it hands over with its 8-bit number in the upper word of its
time, so a frame record must carry its own frame's number there. When the
watched number comes round again, 256 frames later, the watch starts again,
since its earlier record has left by then. The proof assumes that no run of
drops exceeds 31 frames. The frames between the egress and the last frame
handed over then number under 256, so their 8-bit numbers never meet.

At this size the full proof covers every step of each record, the split of
a run into records, the joining of drops into a run, and the closing of a
run by a frame or by its due record. The upper 24 bits of the sequence
number, runs longer than 31 frames, records of 65,535 frames, more than one
engine, the payload words, the summary outputs and the header fields other
than type, count, sequence and time are left to ``test-out-large``,
``test-out-small`` and the plumbing checker, which compares whole sequence
numbers in every simulation.

The invariants tie every token, run, bank and output word of ``ftd_out`` to
the frames handed over:

- The four FIFOs of the stage keep their count, flags and pointers in
  agreement.
- Every word in the egress queue and in the word stage carries, in the
  wrapper only, its place in its record and the record's sequence number,
  span and kind. Its data, last flag and payload, tail and release flags
  agree with them, and each word follows the one before it in the same
  record or starts the next record at the next number.
- The parser's position and sequence numbers agree with the oldest word,
  the record sequencer continues the last word, and the number after the
  last record started equals the stage's next sequence number.
- The summary count equals the records started whose last word has not
  left, each summary entry gives the kind and span of its record, and the
  egress queue with the word stage never holds more than
  four words.
- The held token and the tokens in the queue cover the numbers from the
  next sequence number to the last frame handed over, in order and without
  a gap. A frame token points to a bank that holds a context with that
  frame's number, and each held context has exactly one token. A drop token
  points to the run of its rank in the run queue, or to the open run after
  the last queued one, and the head run has frames left after the part
  already sent.
- Two drop tokens stand next to each other only at the head, after a run
  was closed because its record was due. The open run belongs to the last
  token and never counts more drops than the wrapper has seen in a row.
- A bank is held from its context to its release, and between its start
  and its release it is found in exactly one place: the record sequencer,
  the word stage with its release flag, or the release output.
- The watched number, while handed over and not yet covered, lies between
  the parser's next number and the last frame handed over, and any token
  or record whose numbers include it has its kind.

Each invariant holds in every reachable state and is checked like a
property. Together they are strong enough that every assertion follows from
all of them one cycle earlier. Note that a run is measured from its first
frame (its tag) to its last, with the part already sent as a lower bound,
because sums of the form (a + b) + (c - b) stall the solvers. With whole
sequence numbers the induction did not decide in the time tried (5 to 10
minutes in bitwuzla and yices, 6 minutes in ``abc pdr``), so the full proof
stays at 8 bits.

``make formal`` ran ``ftd_out_full`` in 198 s on a machine loaded to three
times its cores, and a run of the proof alone took 100 s of processor time,
so it runs in CI with the other proofs.

The invariants were checked against faults planted one at a time in copies
of ``ftd_out`` (and of ``ftd_fifo`` for the pointer fault). Each fault was
run through the induction step of the full proof, except the first five,
which were run from reset and give the step of the failure. The table gives
the checks that failed. These runs are not part of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Checks that failed
   * - Last record of a run one frame early (``run_left < PIECE_MAX``)
     - Runs of the tokens, part of the head run sent (from reset, step 5)
   * - Open run closed as due with runs still queued
     - Closing of a due run (from reset, step 4)
   * - Sequence number stepped by 2 after a frame record
     - Next number after the sequencer, counter after a start, token chain
       (from reset, step 5)
   * - Start of a drop record clears bank 0
     - Tokens per bank, place of a held bank (from reset, step 4)
   * - Header sequence number one too high
     - Parser against the oldest word, next number, watched record,
       counter in the cycle after a start (from reset, step 4)
   * - Release names the other bank
     - Place of a held bank, bank held from start to release
   * - Word issued into a full egress queue (``<=`` in ``can_issue``)
     - Room in the egress queue
   * - Tail flag on every payload word
     - Flags of the word stage
   * - Next token loaded at every start of a split run
     - Token chain, runs of the tokens
   * - Frame record takes the time of the run
     - Time of the frame in the sequencer
   * - Frame token names the other bank
     - Token chain, tokens per bank
   * - FIFO read pointer wraps to 1
     - FIFO flags and pointers, token chain
   * - Release flag on drop records
     - Flags of the word stage, bank of the release
   * - Drop extends a run that is not open
     - Token chain
   * - Last flag on the last header word of a frame with payload
     - Flags of the word stage
   * - Header index stepped by 2
     - Word chain
   * - Payload state encoded as 3
     - Legal sequencer state
   * - Sequence number advanced only after the last record of a run
     - Next number after the sequencer, counter after a start, token chain
   * - Context stored in the other bank
     - Token chain, tokens per bank, place of a held bank
   * - Result stored in the other bank
     - Result flag against the finished bank
   * - Every record formatted as a frame
     - Header type, time of the frame in the sequencer, token chain, bank
       held from start to release
   * - New run counted from 2
     - Token chain
   * - Time bit 0 of a context cleared
     - Time mark of a held context
   * - Summary entry only for frame records
     - Summary count
   * - Header ended one word late
     - Word flags and chain, summary count, header index
   * - Payload ended one word late
     - Word flags and chain, summary count, payload index, place of a held
       bank
   * - Next token loaded only at a start
     - Next token held while the token queue fills
   * - Open run never marked open
     - Token chain, runs of the tokens, a closed run as the last token

Two faults were not caught. A run closed by a frame but not by a new run
(``close_open`` without ``new_run``) passed 10 cycles from reset. It is
equivalent under the proof's rules, because a new run starts while another
is open only at the full count. A start allowed with two records in the
summary queue left the induction step undecided after 150 s. No fault was
tried that fails these invariants: the release flag implying a valid word,
the engine bit of the sequencer's bank, adjacent drop tokens, the watched
number inside a token, the open run as the last token, the bounds of the
open run, the held bank of a context, a result only for a held context, a
finished bank being held, and the window of the watched number.

The ring wrapper reads the queue state inside ``ftd_ring`` by hierarchical
names, so its proofs are read with ``read_slang``. It replaces the ring RAM
wrapper with a model whose read data is free in every cycle, because the
properties concern the queue and the pointers only. The proof follows
symbol indices in 20 bits, of which the ring keeps 19. Its inputs keep to
these rules: beats carry consecutive indices from 0,
a flush never coincides with a beat, descriptors are at least two cycles
apart, the codeword length is between 16 and 53,544 symbols and does not
change, and a codeword start is less than 2^17 symbols behind the write
index or less than 4,088 symbols ahead of it. The last rule is tighter than
the ahead window of 4,096 symbols because readiness is measured from the
word boundary, so a start that leads by 4,089 to 4,095 symbols would read as
a frame a whole lap old. At radix-4 the ring word holds 16 symbols, so the
lead is kept below 4,080 symbols. The synchronizer leads by about 120
symbols. A start far behind the write index is allowed so that the cover run
reaches a guard drop within its depth.

The ring proof closes by induction because the wrapper also asserts how the
ring's state matches its own counts. Each of these invariants holds in
every reachable state and is checked like a property, and together they are
strong enough that every assertion follows from all of them one cycle
earlier:

- The write position, write index, lane and commit position of the ring
  equal the wrapper's counts of symbols written and committed.
- The queue's count, full and empty flags and pointers agree, and the read
  pointer equals the frames handed on modulo 32, so slot s holds arrival
  number s or s + 32.
- Every held entry, the entry waiting for the queue and the descriptor in
  the intake stage carry their own arrival number and the ring position of
  their own start.
- While the head status is valid, the sampled head start equals the head
  entry, and the sampled write and commit distances equal the wrapper's
  distances of the head frame.
- A sampled guard or ready flag of a valid head status implies the age or
  committed length that the drop and assignment checks ask for.

The wrapper measures a frame's age in its own count of symbols modulo
438,080, which is two laps of the ring position, with a lead of up to 4,088
symbols read as a negative age. The age is exact up to 433,992 symbols. An
older frame would read younger, which can only fail a drop or assignment
check that its true age passes, so a pass holds for the true age. A drop by
a full queue needs 33 frames and lies beyond the cover run's depth. The
plumbing checker (``a_drop_forced``) sees 172 such drops in
``test-ring-large``.

``make formal`` runs the proofs one at a time, or side by side under
``make -j``. The ``ftd_ring`` proof took
59 s held to one core and the full ``ftd_csr`` proof 46 s (12 s of processor
time) on a loaded machine. The proofs were checked against planted faults in
copies of the RTL (an off-by-one in the record split of ``ftd_out``, an
inverted pointer wrap in ``ftd_fifo``, a late limit stop in ``ftd_ctl_seq``,
and in ``ftd_csr`` a write address taken while another is held and a write
response raised while an apply runs), and each one failed. The full ``ftd_ring`` proof was checked against five faults in a
copy of ``ftd_ring``, and its induction step failed on each:

- readiness measured from the write position instead of the committed word
- a full-queue drop without a full queue
- a head status kept valid across a pop
- a guard drop one word early
- a start position of exactly one lap left unwrapped

The first, third and fourth also fail the 15-cycle bounded check from
reset, at steps 6, 7 and 6. The other two need a full queue or a write
position near the end of its lap, which lie beyond that depth. The induction
step of ``ftd_ring_r4`` fails when the radix-4 ring commits its words at
eight-symbol boundaries. Run side by side under ``make -j2``, ``ftd_ring``
took 27 s and ``ftd_ring_r4`` 29 s.

Extrinsic accesses
~~~~~~~~~~~~~~~~~~

``ftd_pi_llr`` proves the invariant of the extrinsic RAM: each address is
read once and written once per half-iteration, and always written after its
read. The wrapper places the real ``ftd_pi`` and ``ftd_engine`` side by side,
so the sequencer, the step join, the join FIFO and all of ``ftd_llr`` run as
in the product. The second engine of ``ftd_pi`` takes its restarts, flushes
and entries freely, so the engine under test competes for the RAM port. The
proof is read with ``read_slang``, which flattens the design, and its script
then cuts these parts free:

* ``ftd_bm`` and ``ftd_siso``, whose outputs are constrained to their
  interface rules below;
* the read data of the permutation RAM and the outputs of the SECDED
  decoder;
* ``ftd_llr_min_abs`` and ``ftd_llr_crc_pass``, so that the S2 and CRC
  stopping decisions are free and every sequence of halves is covered.

The wrapper keeps its inputs to these rules:

* the permutation table is fixed, every entry is below N, and the watched
  address is held by exactly one entry, which is what a permutation of
  0 .. N - 1 gives. The slot of that entry is a free input as well, so that
  the solver need not argue by counting;
* the RAM returns the table words, and the decoder either returns the word
  as read or flags it uncorrectable, so errors reach the engine as flagged
  entries in any read;
* the profile is fixed, a frame goes only to a free engine with a bound of 1
  to 32, and table reads by software come only while the block is quiesced;
* ``ftd_bm`` hands out steps 0 to N - 1 in order within a half, with any
  gaps;
* ``ftd_siso`` returns every step it has taken exactly once, last step
  first, with the address that came with it and the last flag on step 0.

N is 20, which is below one window of 64 steps, so the core returns the
steps of a half in descending order. The table then spans three words, more
than the two-word prefetch FIFO holds, and its last word is part-filled. The
load path of the table (staging, encoding and error injection) is not part
of the proof. It is covered by ``test-pi``.

The properties alone are not inductive, so the wrapper also asserts the
state that ties them together: the position of the stream against the
entries taken, the FIFO words and the words in flight against the table, the
addresses in the join FIFO and in the eleven stages of the output stage
against the step they belong to, and the sequencer and output stage against
the half. With these, induction over three steps closes. The same
properties run in every simulation as ``a_read_once``,
``a_write_after_read``, ``a_read_in_range``, ``a_write_in_half`` and
``a_every_address`` in the engine checker, which keeps one flag per address
instead of a watched one.

In a ``make formal`` stage of ``.ci/run`` on a loaded 8-core machine,
``ftd_pi_llr`` took 55 s and ``ftd_pi_llr_reach`` 79 s.

The proof was run against three faults planted in copies of the RTL, and
it failed on each. With the dummy steps of an abandoned half reading the
extrinsic RAM in ``ftd_engine`` (``ftd_eng_xr_valid`` without
``!ftd_eng_dummy``), a run from reset first breaks the fact that ties the
watched read to the entries taken, in step 8, and then reads the watched
address a second time in step 16. With the stream of ``ftd_pi_stream``
fetching one word past the table (``fetch_last`` one word late), a run from
reset breaks the fact that a stream fetches only inside the table in step
14. With ``ftd_llr`` keeping the writes of an abandoned half,
induction fails on the fact that an abandoned half writes nothing. These
runs are not part of ``make formal``.

Radix-4 extrinsic accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ftd_pi_xbank`` proves the extrinsic access unit of a radix-4 engine on its
own. The wrapper (``ftd_pi_xbank_formal.sv``) drives every input of the unit
freely within the rules below and reads the unit's state by hierarchical
names, so the proof is read with ``read_slang``. The four RAM banks are
replaced by ``ftd_ram_watch.sv``, which keeps the word of the watched
address and returns free data for every other read. N is a free input from
12 to 20 that holds from reset on, so both parities and a single last pair
are covered. A half then has 6 to 10 pairs, so the eight reorder entries
and every bank queue can fill. The watched address and the step that
carries it in a constituent-2 half are free as well.

The inputs keep to the rules of the neighbouring units:

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Neighbour
     - Rule
     - Reason
   * - ``ftd_ctl_seq``
     - A half starts only after ``ftd_pi_xw_done`` of the one before, and
       ``ftd_seq_half_c2`` and ``ftd_seq_half_first`` hold for the whole
       half
     - The sequencer decides the next half after the end of the last one
   * - ``ftd_bm``
     - Pairs come in ascending order with their index, single flag and last
       flag, and none after the last pair of the half
     - The channel words of a half are read in order
   * - ``ftd_pi``
     - In a constituent-2 half every entry of an unflagged transfer is
       below N, and the watched address is the entry of exactly one step.
       Entries of a flagged transfer are free
     - The table is a permutation of 0 to N - 1, and a flagged entry is
       never used
   * - ``ftd_siso``
     - Ready is free
     - The core may wait in any cycle
   * - ``ftd_llr``
     - Writes come only inside the half and before ``ftd_llr_half_done``,
       to addresses below N. The watched address is written only after the
       core has taken its pair, and is offered in at most one cycle
       without ``ftd_eng_hold``. ``ftd_llr_half_done`` comes once, after
       the last pair and after the watched write
     - The output stage writes each step of the half once, and signals the
       end after its last write

The other write addresses are free, so ``ftd_llr`` may fill the write queues
faster than it could in the engine. The a-priori of a pair is compared with
the value of the last accepted write of the watched address in an earlier
half. It must be zero in the first constituent-2 half and for a pair past a
flagged transfer, which must also carry its own step indices.

The properties are made inductive by facts that tie the unit to the pairs
of the half: the issuer, writer and slot pointers against the pairs issued
and taken, the flags, addresses and read data of every slot in use, every
queued request against the slot that waits for it, the write queues against
the accepted writes, and the watched word in its bank. With these,
induction of depth 1 closes.

The end of the half is bounded because a write queue never holds more than
four entries. ``ftd_eng_hold`` is high exactly when one of them holds four,
so no write enters it in that cycle. After ``ftd_llr_half_done`` the queues
drain in at most four cycles, and ``ftd_pi_xw_done`` follows in the next.

``ftd_pi_xbank_progress`` proves that the unit keeps feeding the core. It
takes every assertion of the wrapper as an assumption, which is sound
because ``ftd_pi_xbank`` proves them in every reachable state, and proves
the wait bound by induction over 11 steps. The bound of 10 cycles is
exact. With a bound of 9 and N = 12, a run from reset fails in step 11,
where a constituent-2 half waits 8 cycles for the read lead and one more for
a hold.

The wait bound alone allows a pair to be held back for a few cycles. The
architecture chapter rules this out in two places: the writer takes each
pair once it is complete (section Extrinsic access), and every cycle in
which the core waits for a missing pair is counted on ``ftd_eng_starve``
(section Engine signals at radix-4). So in a cycle in which the core is
ready, ``ftd_bm`` offers its pair, ``ftd_eng_hold`` is low and the read lead
has passed, a complete pair must be offered, and ``ftd_eng_starve`` must be
high in the next cycle exactly when the pair was not complete. The wrapper
counts the read lead from the first request of the half and ties its count
to the unit's own, so both properties close in the same induction.

The cover run ``ftd_pi_xbank_reach`` also takes the assertions as
assumptions and fixes N at 12, which brings its depth within reach. The same
properties run in every simulation as ``a_read_once``, ``a_write_once``,
``a_write_after_read``, ``a_half_complete``, ``a_slots_freed_once``,
``a_pair_address``, ``a_pair_apri``, ``a_pair_past_flag``,
``a_done_after_writes``, ``a_done_in_time``, ``a_pair_progress``,
``a_read_in_half``, ``a_write_in_half``, ``a_read_below_n``,
``a_write_below_n``, ``a_pair_offered`` and ``a_starve_count`` in the
checker of ``ftd_pi_xbank``, and as ``a_room`` and ``a_pop_has_entry`` in
the checker of ``ftd_pi_xqueue``. In the checker, as in the wrapper, a half
runs from the cycle after ``ftd_seq_half_start`` to the cycle of
``ftd_pi_xw_done``, and N is the value of ``ftd_csr_n`` at the start of the
half. ``test-pi-xbank`` runs them on the unit alone, and ``test-engine-r4``
and the radix-4 top-level tests on every engine.

On a machine loaded to about 12 on its 8 cores, ``ftd_pi_xbank`` took 89 s
and ``ftd_pi_xbank_reach`` 66 s, run side by side under ``make -j2``, and
``ftd_pi_xbank_progress`` took 70 s alone.

The proofs were run against faults planted one at a time in copies of
``ftd_pi_xbank``, and every fault in the table below made them fail. Each
fault was run through the
induction step of the full proof, and then from reset with N = 12 and only
the assertions of the property it breaks, which gives the step of the
failure. The fault in the read lead was run through
``ftd_pi_xbank_progress`` instead. These runs are not part of
``make formal``. The last two faults of the table were run from reset
with every assertion on, and the property named failed first. The last one
needs an odd N, so it was run with N = 13.

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Fault
     - Induction step fails on
     - Run from reset fails on
   * - High address of a constituent-1 pair equal to the low one
     - Slot addresses
     - Watched address read twice, step 4
   * - High write queued with the address of the low write
     - Watched write after its read, watched writes held, data of a held
       write
     - Watched address written before its read, step 3
   * - No low read in a constituent-2 half
     - Slot read flags
     - Write before its read, step 12
   * - One more request let into a read queue
     - Read queue overflow
     - Read queue overflow, step 5
   * - Writes taken during a hold
     - Writes held against writes accepted
     - Write queue overflow, step 7
   * - High slot marked filled when it is allocated
     - Slot fill flags
     - Pair taken before its read returned, step 11
   * - Addresses of a pair swapped
     - Pair addresses
     - Pair addresses, step 5
   * - Low a-priori taken from the high slot
     - A-priori of the watched step
     - Not reached in 5 minutes. ``a_pair_apri`` fails on the first pair
       of the second half of ``test-pi-xbank``
   * - End of half without looking at the write queues
     - Writes landed and queues empty at the end
     - Writes landed and queues empty at the end, step 12
   * - Write queues not popped during a hold
     - Queue drain after ``ftd_llr_half_done``
     - End later than 5 cycles after ``ftd_llr_half_done``, step 16
   * - Read lead one cycle longer than the count reaches
     - Wait bound
     - Wait bound, step 12
   * - Pair withheld in the cycle after ``ftd_eng_starve``
     - Complete pair offered
     - Complete pair offered, step 5
   * - High entry of the single last pair read
     - Bank read below N, slot read flags
     - Bank read below N, step 9

The pair withheld after ``ftd_eng_starve`` still meets the wait bound of
``ftd_pi_xbank_progress``, because the longest wait, the read lead followed
by a hold, has no starve cycle in it. It costs one cycle after every run of
starve cycles and leaves the data unchanged, so only the offer rule catches
it. In simulation the same two faults fail ``test-pi-xbank`` on
``a_pair_offered`` and ``a_read_below_n``.

Radix-4 ACS
~~~~~~~~~~~

``ftd_siso_acs_radix4`` is combinational, so its proofs need no reset and
no depth. The wrapper (``ftd_siso_acs_radix4_formal.sv``) drives the unit in
each parameter set from the same free metrics, branch metrics of both steps
and correction table, and chains two rows of 16 radix-2 ACS wired from the
recursion rules of the arithmetic chapter. No input is constrained, so the
results hold beyond the spread bound of the state metrics. Each script fails
if Yosys finds a flip-flop, latch or memory in the design. An out-of-range
bit select may take any value in the proofs, which is stricter than the
synthesized logic. The wrapper reads internal signals of both units by
hierarchical names, so it is read with ``read_slang``.

The first level is compared directly in ``make formal``. A direct
comparison of the second level does not decide: one log-MAP state alone
was still open after 5 minutes in ABC ``dsat`` and after 3 minutes in
bitwuzla and yices. The second level is therefore proved in two stages,
which run outside CI under ``make formal-long``:

- Each facts proof checks, for every second-level state, that the unit's
  first level matches the radix-2 one (decisions, winners, corrections),
  that each of the four outcome compare values of the unit equals the
  radix-2 difference of the matching winners, reached through a chain of
  single regroupings of modulo sums, that the radix-2 second compare value
  equals the picked difference plus the first-level corrections by a
  similar chain, and that the unit decodes sign, near flag and index from
  its own picked compare value. Every fact is a separate assertion, so
  ``abc pdr`` solves it alone. Asserted together in one query, the facts
  of one parameter set were still open after 3 minutes in bitwuzla.
- ``ftd_siso_acs_radix4_second`` takes all facts as assumptions and
  asserts both levels of all four parameter sets.

A pass of ``ftd_siso_acs_radix4_second`` proves nothing unless the four
facts proofs pass as well, and ``make formal-long`` fails unless all five
pass.

The times below were taken with ``make -j2`` on a machine shared with other
jobs.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Run
     - Result
     - Time
   * - ``make formal-ftd_siso_acs_radix4``
     - PASS
     - 6 s
   * - Facts proofs, one per parameter set
     - PASS
     - 204 to 353 s each
   * - ``ftd_siso_acs_radix4_second``
     - PASS
     - 442 s
   * - ``make -j2 formal-long``
     - 5 of 5 PASS
     - 17 minutes

The proofs were checked against faults planted in a copy of the unit.
With the first-level correction index taken one bit higher
(``compare[3 +: 3]``), ``ftd_siso_acs_radix4`` failed in 13 s. With the second-level correction index taken one bit higher
(``low_sum[3 +: 3]``), ``ftd_siso_acs_radix4_facts_fwd_logmap`` failed on
the index fact after 22 s of search. With the two corrected paths swapped
at the final select of the second level, no fact changes, and
``ftd_siso_acs_radix4_second`` failed on ``next_metrics`` after 38 s of
search. These runs are not part of ``make formal``.

Mutation campaign
-----------------

The mutation campaign checks the tests, not the design. Each mutant is a
deliberate one-line bug. It is applied only to a copy of the RTL in the build
folder, and the unit test of the changed file must then fail. The RTL in
``rtl/`` is not changed.

The first 30 rows of ``dv/mutants/table.tsv`` were drawn at once by
``dv/mutants/draw.sh`` with ``shuf`` on a byte stream derived from
``dv/mutants/seed``, so a draw can be repeated on the same RTL. Lines are
taken from the unit RTL under ``rtl/`` (not the common wrappers, include
files, checkers or top level) in proportion to each unit's candidate lines,
half of them control lines and half datapath lines. Comments, declarations,
port lists, reset conditions and the datapath values of reset arms are not
drawn. A control line is a condition, a case label, a comparison, or an
assignment to a state, handshake, counter, enable or flag. For each line the
script picks one operator that applies, then one place on the line for it.
The script never picks ``ge-eq``, the operator of the one row written by
hand (M059).

===============  ===========================================================
Operator         Fault
===============  ===========================================================
``eq-ne``        ``==`` and ``!=`` swapped
``lt-le``        ``<`` and ``<=``, or ``>`` and ``>=``, swapped
``add-sub``      Binary ``+`` and ``-`` swapped
``and-or``       ``&`` and ``|``, or ``&&`` and ``||``, swapped
``xor-xnor``     ``^`` and ``~^`` swapped
``invert-if``    An ``if`` condition inverted
``const-inc``    A literal replaced by its value plus one, in its own width
``drop-not``     A ``~`` or ``!`` removed
``swap-mux``     The two arms of a conditional operator swapped
``stuck-0/1``    An enable held at 0 or 1
``ge-eq``        ``>=`` replaced by ``==``, written by hand and never drawn
===============  ===========================================================

Every row holds the id, unit, file, line, old and new text, class,
operator, test target, status, draw number and a note. A row is pending
until its unit's own tests pass, and only rows that are not pending run in
CI. To run them, type::

   make mutants
   make mutants MUTANTS="M013 M014"

``run.sh`` takes one snapshot of the tree and runs each test target on a
copy of it unchanged. Then for each row it copies the snapshot to
``$(BUILD)/mutants/ID``, finds the old text, replaces that one line with the
new text and runs the target with a build folder inside the copy. Every copy
has the layout and build flags of the tree, so with ccache
(``OBJCACHE=ccache``) the clean runs reuse the objects of ``make test`` and a
mutant recompiles only the files that its fault changes. The old text must
be at the row's line, or on exactly one line of the file when edits above
have moved it (the result then gives the new line number). When a row names
several targets, it is killed if any of them fails.

Each copy runs its own make with ``BUILD_JOBS`` job slots (2 unless set),
which the targets of the row and their Verilator builds share. A copy never
takes job slots from the calling make. A copy stopped at its time limit
takes the slots it holds with it, and with shared slots the rest of the
stage would run with fewer. Up to ``MUTANT_JOBS`` copies run at once (1
unless set), within a memory budget. ``MUTANT_MEMORY_NEEDS`` in
``dv/mutants/mutants.mk`` gives the peak memory of each test target, built
from scratch with two job slots, and a copy reserves the sum over its
targets. A target that is not listed reserves as much as the largest one
listed. A spare of 15% of the machine's memory (or ``MUTANT_MEMORY_SPARE``
megabytes) is left to other work, and the budget is the memory available
when the stage starts less the spare (or ``MUTANT_MEMORY`` megabytes). A
copy starts only when its reservation fits in the budget beside the copies
under way, and the machine has that much memory available beyond the spare
once the copies under way reach their reservations. When nothing runs, the
next copy waits for its memory for at most ``MUTANT_MEMORY_WAIT`` seconds
(600 unless set) and then starts, so a copy that needs more than the whole
budget runs alone. The clean runs start first, heaviest first, and then the
rows, heaviest first, each as soon as the clean run of its targets is done.

The result is one of the following.

============  =============================================================
Result        Meaning
============  =============================================================
killed        A test failed (a mismatch, an assertion, a crash of the test
              or the cycle watchdog)
survived      Every test passed
error         The mutant did not build, a recipe was stopped from outside
              its test, the row timed out, or its clean run failed
line gone     The old text is no longer on exactly one line of the file
============  =============================================================

The target fails on any survivor that is not waived or equivalent, on any
error and on any line gone. A row has not built when its log shows a
Verilator error, a compiler error, a compiler that reported a fatal error,
died (``Killed signal terminated program cc1plus``) or ran out of memory, a
failed link or a missing rule. A recipe that ends on a hang-up, an
interrupt, SIGKILL or SIGTERM was stopped from outside its test, for example
by the kernel when memory ran out. The per-mutant limit is five times the
clean run and at least 1,800 s, or ``MUTANT_TIMEOUT`` seconds. Each row's
line of the output gives its run time, from the copy of the snapshot to the
end of its targets. At the end the output lists every row that is not
killed, in table order, with its result and reason.

The table only grows. The status and note columns are edited by hand, and
the line of a row is moved when edits above its old text move it. A row's
test can be cut to the targets whose tests kill it, with the reason in its
note, but never to one that lets it survive. When a
unit's tests pass, set the status of its rows to ``active`` in
the same change. A row leaves the table only when it does not build or its
line is gone. You then replace the row with a line ``# removed ID (build)``
or ``# removed ID (gone)`` and draw a replacement of the same class::

   dv/mutants/draw.sh UNIT control|data 1

A later draw can be kept to the files of a unit whose names match a pattern,
and further to the lines whose old text matches an extended regular
expression::

   dv/mutants/draw.sh UNIT control|data COUNT FILE_PATTERN [TEXT_PATTERN]

A survivor gets a new test, or it is proved equivalent with eqy or mcy and
its status set to ``equivalent`` with the proof in its note. At most two
rows may be waived, each with its reason in its note.

Status
------

The table holds 52 rows, and CI runs every one of them with
``make mutants``. 46 are killed by their tests, four are proved equivalent
(M009, M010, M030 and M050) and two are waived (M053 and M057), which is the
most the campaign allows. Seven rows have left the table because their lines
are gone. M031 to M035 and M058 replace six of them (M023 to M025, M011,
M017 and M049) with rows of the same unit and class. M003, a control row of
``ftd_csr``, has no replacement, so the first draw keeps 29 rows.

Ten rows (M036 to M045) were drawn later on the radix-4 RTL, with
``draw.sh UNIT CLASS COUNT PATTERN`` restricted to the radix-4 files of
``ftd_siso``, ``ftd_pi``, ``ftd_bm`` and ``ftd_llr``, six on control lines
and four on data lines. All ten are killed. Six of them name lines of
``ftd_siso_sched.v``, ``ftd_bm_derand.v`` and ``ftd_llr_check.v``, which hold
the text of the radix-4 files they were drawn in.

Thirteen rows (M046 to M058) were drawn on the code slot RTL, one draw per
row, in the order below, which gives the arguments of ``draw.sh``. M058
replaces M049, whose line is gone. M059, the last row below, was written by
hand. Where a file holds more than its code slot logic, the text pattern
keeps the draw to the lines that name a code slot. Eleven of the drawn rows
are on control lines and two on data lines, and M059 is a control row. The
synchronizer rows run ``unit-sync-slots`` as well as ``unit-sync``, because
the streams of two slots are sent by ``unit-sync-slots``.

=====  ======================================================  ==========  ========
Row    Draw                                                    Result      Run time
=====  ======================================================  ==========  ========
M046   ``csr control 1 ftd_csr_slots.v``                       killed      262 s
M047   ``csr data 1 ftd_csr_slots.v``                          killed      371 s
M048   ``csr control 1 ftd_csr_table.v '\[slot'``              killed      224 s
M049   ``csr control 1 ftd_csr_profile.v slot``                line gone   227 s
M050   ``sync control 1 ftd_sync_list.v``                      equivalent  150 s
M051   ``sync control 1 ftd_sync_frame.v slot``                killed      103 s
M052   ``sync data 1 ftd_sync_frame.v slot``                   killed      150 s
M053   ``ctl control 1 ftd_ctl_seq.v slot``                    waived      34 s
M054   ``engine control 1 ftd_engine.v slot``                  killed      127 s
M055   ``bm control 1 ftd_bm_derand.v slot``                   killed      11 s
M056   ``pi control 1 ftd_pi.v '\[slot'``                      killed      40 s
M057   ``out control 1 ftd_out.v code_slot``                   waived      58 s
M058   ``csr control 1 ftd_csr_profile.v slot``                killed      --
M059   Written by hand, operator ``ge-eq``                     killed      179 s
=====  ======================================================  ==========  ========

The first twelve rows and the six clean runs of their targets took 1,424 s of
wall time under ``make -j2 mutants MUTANT_JOBS=2`` with ccache, on a machine
shared with other builds. The run times of the rows add up to 1,757 s, so
on two cores they add about 15 minutes to the CI stage, and the four
register file rows take half of it. The clean runs took 19 s (``test-bm``) to 495 s (both
``test-csr`` targets).

M050 changes the step of a count in the candidate list from 0 or 1 to 14
or 15. The count sums over the eight entries, so the fault adds 112, which
is 0 modulo the 16 of its 4-bit width, and the row is proved equivalent.

M053 sets the reset value of the decode slot to 1. The sequencer writes the
decode slot in the cycle it takes a job, and by inspection every reader of
the slot in the engine, the permutation stream and the output stage uses it
only while a job runs, so the fault is not seen at any port. It survives
``test-engine``. The sequencer's own miter cannot prove it, because the
decode slot is one of its outputs, and a miter of the whole engine is far
too large for PDR, so the row is waived.

M057 fills the drop count field of a frame record's summary with ones. The
summary's low bits reach only ``ftd_out_drop_count``, which the architecture
chapter pairs with ``ftd_out_drop_left``, and that pulse is low after a frame
record. The register file reads the count only with the pulse, so
``STAT_DROPPED`` is unchanged and the fault is not seen outside
``ftd_out``. A miter of ``ftd_out`` at ``ENGINES`` = 1 that compares only the
pulse and, with it, the count did not decide under ``abc pdr`` in 15
minutes. No test can kill it without a rule for the
count between pulses, and the specification gives none, so the row is
waived. M053 and M057 are the two waived rows that the campaign allows.

M059 puts back the equality compare that ended a search interval in
``ftd_sync_decide`` (``rel_walk == last_rel`` in place of ``>=``). With it,
an apply of one slot alone that lowers ``B_max`` below the offsets an
attempt has covered leaves the attempt running until its position wraps.
The row was written by hand for that mend, so it has no draw number and is
not one of the drawn rows. It was run alone with
``make mutants MUTANTS=M059``, and ``unit-sync-slots`` killed it in 179 s.
The whole table runs in ``.ci/run``.

Register file rows
~~~~~~~~~~~~~~~~~~

The nine register file rows (M004 to M008, M046 to M048 and M058) run
``test-csr-large`` alone, and each row's note says so. Built from scratch
with two job slots, each register file testbench takes about 6 minutes and
4.3 GB (``make test-csr-large``, ``make test-csr-small``), because its
Verilator process stays at about 1.25 GB while two C++ compiles of about
1.3 GB each run. ``test-csr-small`` builds the same testbench at the small
build's parameters, so running both targets doubled the time and memory of
these rows and of their clean run.

The needs in ``MUTANT_MEMORY_NEEDS`` are the peak resident memory of each
target's processes, sampled every 2 s while ``make -j2 TARGET`` built and ran
it from scratch in a copy of the tree without an object cache, with a tenth
added. The two register file targets need 4.3 GB each before that margin,
and every other target between 0.5 and 0.9 GB.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Every row marked ``equivalent`` is proved by its scripts in
``dv/mutants/equiv``, which are named after the row. To run them, type::

   make mutants-equiv

``dv/mutants/equiv/run.sh`` copies the row's file to
``$(BUILD)/mutants_equiv/ID/gold.v``, puts the row's new text on the line
that holds its old text in ``gate.v`` and runs each script of the row in that
folder. A proof passes only when the tool exits cleanly and reports
``PASS``. The target fails when a tool is missing, when a row has no script
or its old text cannot be found, and on any proof that fails, times out
(``EQUIV_TIMEOUT``, 900 s unless set) or ends undecided. CI runs the target
after ``make mutants``. ``ftd_ctl_seq`` and ``ftd_sync_decide`` have no
parameters, so their proofs hold for the large and the small build alike.

=====  ========================  ===================================  ==========================================
Row    Script                    Tool and mode                        Result
=====  ========================  ===================================  ==========================================
M009   ``M009.sby``              sby, miter, ``abc pdr``, prove       Outputs equal from reset for every input sequence
M010   ``M010_large.eqy``,       eqy, sat strategy, depth 1, with     Equal for ENGINES 4 and 1, every partition
       ``M010_small.eqy``        sby at depth 2 as the fallback       proved by the sat strategy
M030   ``M030.eqy``              eqy, sat strategy, depth 1, with     Every partition equal, registers matched,
                                 sby at depth 2 as the fallback       candidate list flattened
M050   ``M050.eqy``              eqy, sat strategy, depth 1, with     Every partition equal, registers matched
                                 sby at depth 2 as the fallback
=====  ========================  ===================================  ==========================================

The five proofs took 248 s under ``make mutants-equiv`` on the shared
machine (M030 137 s and M050 84 s). The target was also run on a copy of the
table in which M009, M010 and M030 held faults that are not equivalent (a
reset value of 1 for ``ftd_eng_done``, a default of all ones for ``taken``
in the scheduler and ``lane_insert[lane] = 1'b1`` in the walk), and all four
of their proofs failed.

M050 adds 14 in place of 0 to each step of the count of entries ahead of
the second lane's offset in the candidate list. Both designs are read whole
and every register is matched, so each partition is a combinational check.
Counting with the step negated in place of the fault fails the partition of
the count.

M009 changes the reset value of ``s2_met`` in the sequencer. The register
is read only in the decision after a constituent-1 half and in the hand-over
after it, and the sequencer reaches both only through a constituent-2
decision, which writes the register. eqy cannot show this, because it
matches the register in both designs and compares it right after reset.
The script therefore builds a Yosys miter of the whole sequencer, assumes
reset in the first cycle and leaves reset and every other input free
afterwards, so a reset in mid-traffic is covered. PDR then proves that no
output ever differs, with no invariant written by hand. To check that the
proof can fail, put another fault in the gate copy. A reset value of all
ones for ``ftd_seq_bound`` fails at once, and ``s2_met`` set to 1 at the
constituent-2 decision fails after eight cycles.

M030 changes the default of ``lane_insert`` in the acquisition decision.
Each bit is read only together with ``lane_acq`` of the same lane, and the
lane walk assigns both in the same branch, so the default never reaches a
register or an output. The lane walk and the nets of the best value must be
left unmatched (``gold-nomatch`` in the script). Otherwise eqy compares
``lane_insert`` itself, or cuts ``lane_acq`` off from it, and reports a
difference. The candidate list is flattened into the decision and its
input ports are left unmatched as well. A port of the list, or of a list
read as a black box, is a cut point at which eqy compares ``lane_acq &
lane_insert`` with ``lane_acq`` taken as a free input, and the fault then
shows there. Equality for every register state implies equality from reset,
since gold and gate have the same registers with the same reset values.
Every other default on the line is equivalent for the same reason, so the
failing checks change nearby lines instead. ``lane_insert[lane] = 1'b1`` in
the walk fails 24 partitions, and an OR in place of the AND on the list's
insert input fails the two partitions of the list's insert decisions.