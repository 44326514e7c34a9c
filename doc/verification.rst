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
``make model_accuracy`` measures the frame error rates of the fixed-point
and floating-point models. It is a long run and is not part of CI.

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
       macro models, read-during-write and held read data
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
       cycle after it, reset in the middle of accesses
   * - ``test-bm``
     - ``ftd_bm``, ``tb_bm.cpp``
     - Copy-in with gaps and words for other engines, derandomizing, tail
       split, both step streams of every half against the model
   * - ``unit-siso``
     - ``ftd_siso``, ``tb_ftd_siso.cpp``
     - Every V from 0 to 128, N a multiple of 64 and not, all four rates,
       N = 1,784 and 8,920, saturated inputs with kappa 63, input stalls,
       reset in the first window, in acquisition and in the drain, against
       the model trace. ``unit-siso-long`` sweeps further outside CI
   * - ``unit-llr``
     - ``ftd_llr``, ``tb_ftd_llr.cpp``
     - Extrinsic writes, S2 minimum, decisions, CRC-16 and CRC-32 pass and
       fail, channel-error counts, kappa 1 and 63 with saturated inputs,
       N = 257 (one step in the last window) and N = 320, reset in
       mid-half, both builds
   * - ``test-pi``
     - ``ftd_pi``, ``tb_ftd_pi.sv``
     - Table lengths not a multiple of eight, single and double errors on
       data and check bits, restart and flush per engine, one and four
       engines, reset under traffic with an access in the first cycle after
       it
   * - ``test-engine``
     - ``ftd_engine``, ``tb_engine.cpp``
     - Whole frames through one engine in both builds: fixed, S2, CRC,
       combined and budget stops, S2 and CRC met at the first evaluation,
       a table error, held decision banks, reset in the first frame
   * - ``unit-in``
     - ``ftd_in``, ``tb_ftd_in.cpp``
     - Beat capture with its time, the symbol line, every quantized symbol
       against the model, the gain following located markers and queued
       gain changes, full-scale and fixed gain, an apply while a gain change
       waits, reset in mid-division with an apply in the first cycle after
       it, one and two lanes
   * - ``unit-sync``
     - ``ftd_in`` and ``ftd_sync``, ``tb_ftd_sync.cpp``
     - Acquisition at every confirmation count, slips, polarity flip, missed
       marker, loss and reacquisition, ties in acquisition, in the window
       and in confirmation, gain and SNR paths, fixed gain, full-scale
       input, acceptance toggled, reset in traffic, a new profile, seeded
       random streams, one and two lanes
   * - ``test-ring-large``, ``test-ring-small``
     - ``ftd_ring`` and the scheduler, ``tb_ftd_ring.sv``
     - Every start lane with both polarities, input paused before a frame's
       end, drops past the guard and by a full queue while every engine is
       held, budget caps as the ring fills, several laps of the ring, reset
       in mid-traffic with a beat and a frame right after it
   * - ``test-out-large``, ``test-out-small``
     - ``ftd_out``, ``tb_ftd_out.sv``
     - Frames finishing in any order, drops between frames and in long runs,
       an unbroken run of ``(2 x ENGINES + 4) x 65,535 + 5,000`` drops under
       a held egress, which is split into records of 65,535 frames and then
       released, the largest N back to back,
       random backpressure, reset in mid-traffic with a frame in the first
       cycle after it
   * - ``model_selftest``
     - Reference model
     - Model against the encoder and the profile cases

Top-level tests
---------------

The top-level harness (``dv/harness``) drives ``ftd_large`` or ``ftd_small``
through its ports with its own encoder and AWGN channel. It compares every
released record with the system model, word for word, and fails on a
missing, extra or reordered record. Each test below runs in both builds as
``harness-large-NAME`` and ``harness-small-NAME``.

=================  ==================================================================
NAME               Stimulus
=================  ==================================================================
``r12``            Rate 1/2, N = 1,000, clean decoding expected
``r13``            Rate 1/3, N = 256
``r14``            Rate 1/4, N = 1,784, 128-symbol marker
``r16``            Rate 1/6, N = 1,784, 192-symbol marker, 10 iterations at 0.4 dB
``invert``         Inverted stream
``slips``          Slips of -3 to +3 symbols between markers
``flip``           Polarity flip in mid-stream
``misses``         Erased markers, one of them followed by a loss of lock
``backpressure``   Bursty egress ready
``gaps``           Sparse ingress beats (5 % duty)
``drops``          Line-rate input with a stalled egress, at least one drop
``reset``          Reset in mid-traffic, during a record on the egress
``early``          Register access in the first cycle after reset
``registers``      AXI4-Lite rules, every apply error, read and write ordering
``change``         Quiesce, new N and rate, apply, resume
``saturated``      Full-scale symbols with kappa 63
``stops``          S2 stopping with theta 0
``eccfix``         Single-bit permutation error, corrected
``ecctable``       Double-bit permutation error, frame abandoned with reason table
``budget``         Line-rate input with a budget table, capped bounds and budget stops
``acquire``        Confirmation over three markers after a failed attempt
``v128``           Acquisition length 128, channel-error counts against the model
=================  ==================================================================

``make harness-long`` runs longer cases outside CI: 40 frames at rate 1/6 and
0.4 dB, CRC and combined stopping, N = 8,920, slips with a flip under random
backpressure, line-rate input with drops, the budget table, and all engines
held at 32 iterations while the ring fills. ``make perf`` measures cycles per
decoded bit at N = 8,920, rate 1/3 and 8 fixed iterations with a free egress,
at V = 80 against the targets of 4.3 (large) and 17.0 (small), and at
V = 128 for the record.

Cover points
------------

Each cover point below names where it is sampled and the test that must
reach it. Until the coverage target runs, the last column is the test
designed to reach the point, not a measured hit.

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
     - ``test-engine`` r12_n1784_crc16 and r16_n1000_crc_first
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
   * - Codeword start offset mod 8, all eight values
     - ``ftd_sync_desc_start`` at the ring
     - ``test-ring-*`` every start lane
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
     - ``test-pi``, ``harness-*-eccfix``
   * - SECDED double error
     - ``ftd_pi_ecc_uncorr``
     - ``test-pi``, ``test-engine`` r13_n600_table_error,
       ``harness-*-ecctable``
   * - Egress backpressure in a record
     - ``m_axis_tvalid`` high with ``m_axis_tready`` low
     - ``test-out-*``, ``harness-*-backpressure``
   * - Reset in mid-traffic
     - ``rst_n`` asserted with a frame in flight
     - Every unit testbench with a reset case, ``harness-*-reset``
   * - Access in the first cycle after reset
     - Register or stream transfer in the cycle reset ends
     - ``test-csr-*``, ``test-pi``, ``test-ring-*``, ``test-out-*``,
       ``harness-*-early``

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
   * - ``ftd_out``
     - ``ftd_out`` with one engine, N = 40, ``RUN_W`` 17, ``RECORD_MAX`` 2
     - Records leave in sequence order with no gap or repeat, a drop record
       covers 1 to ``RECORD_MAX`` frames, the watched sequence number is
       covered exactly once by a record of its own kind after it was handed
       over, only the frame record of the watched number carries its time
       mark, every number handed over has left when the stage is idle, the
       egress holds while stalled
     - Bounded, depth 18 (abc bmc3). ``ftd_out_reach`` ends a whole frame
       record in step 14 and starts the second record of a split run in
       step 17
   * - ``ftd_csr``
     - ``ftd_csr`` with one engine, one lane, max-log
     - All ready and valid signals are low in reset, one write and one read
       at a time, a response only for a request taken, responses hold while
       stalled
     - Bounded, depth 24 (smtbmc yices). ``ftd_csr_reach`` takes a stalled
       write response in step 4 and a stalled read response in step 5

The assumptions are the rules of the neighbouring units: contexts and drops
never meet, a context goes only to an empty bank, an engine reports a bank
only once it holds a frame, a copy starts only on a free engine with a bound
of at least 1, a release names a bank whose frame has finished, and the AXI4
master holds a request until it is taken. The output proof also assumes that
no run of drops reaches the full count of ``RUN_W`` bits. Sequence numbers
are compared in their low 8 bits, which cannot wrap within 18 cycles.

``make formal`` runs the proofs one at a time and takes about 2 minutes. The
proofs were checked against planted faults in copies of the RTL (an
off-by-one in the record split of ``ftd_out``, an inverted pointer wrap in
``ftd_fifo`` and a late limit stop in ``ftd_ctl_seq``), and each one failed.

Two proofs the test plan asks for are not written yet: the descriptor queue
of ``ftd_ring`` (nothing lost or duplicated, drops only when forced, no copy
before the last word is written) and the extrinsic accesses of ``ftd_pi``
with ``ftd_llr`` (each address read once and written once per half, the
write after the read).

Mutation campaign
-----------------

The mutation campaign checks the tests, not the design. Each mutant is a
deliberate one-line bug. It is applied only to a copy of the RTL in the build
folder, and the unit test of the changed file must then fail. The RTL in
``rtl/`` is not changed.

The 30 rows of ``dv/mutants/table.tsv`` were drawn once by
``dv/mutants/draw.sh`` with ``shuf`` on a byte stream derived from
``dv/mutants/seed``, so the draw can be repeated. Lines are taken from the
unit RTL under ``rtl/`` (not the common wrappers, include files or checkers)
in proportion to each unit's logic lines, half of them control lines and
half datapath lines. Comments, declarations, port lists, reset conditions
and the datapath values of reset arms are not drawn. A control line is a
condition, a case label, a comparison, or an assignment to a state,
handshake, counter, enable or flag. For each line the script picks one
operator that applies, then one place on the line for it.

===============  ==========================================
Operator         Fault
===============  ==========================================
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
===============  ==========================================

Every row holds the id, unit, file, line, old and new text, class,
operator, test target, status, draw number and a note. A row is pending
until its unit's own tests pass, and only rows that are not pending run in
CI. To run them, type::

   make mutants
   make mutants MUTANTS="M013 M014"

``run.sh`` takes one snapshot of the tree and runs each test target on it
unchanged. Then for each row it copies the snapshot to
``$(BUILD)/mutants/ID``, finds the old text, replaces that one line with the
new text and runs the target with its own build folder. The old text must be
at the row's line, or on exactly one line of the file when edits above have
moved it (the result then gives the new line number). When a row names
several targets, it is killed if any of them fails. The result is one of the
following.

============  =============================================================
Result        Meaning
============  =============================================================
killed        The test failed (a mismatch, an assertion or the cycle watchdog)
survived      The test passed
error         The mutant did not build, timed out or its clean run failed
line gone     The old text is no longer on exactly one line of the file
============  =============================================================

The target fails on any survivor that is not waived or equivalent, on any
error and on any line gone. A build error or a wall-clock time-out is not
a kill. The per-mutant limit is five times the clean run and at least 600 s,
or ``MUTANT_TIMEOUT`` seconds.

The table only grows. When a unit's tests pass, mark its rows with
``draw.sh --activate UNIT`` in the same change. A row leaves the table only
when it does not build or its line is gone (``draw.sh --remove ID
build|gone``), and you then draw a replacement of the same class with
``draw.sh --unit UNIT --class CLASS --count 1``. A survivor gets a new test,
or it is proved equivalent with eqy or mcy and marked ``draw.sh --set ID
equivalent REASON``. At most two rows may be waived, each with its reason.

Not yet run
-----------

Every unit's rows are active now, and CI runs them with ``make mutants``.
The three ``ftd_siso`` rows whose lines were rewritten were removed as gone
and redrawn (M031 to M033), and so was the ``ftd_engine`` row M011 (redrawn
as M034). Of the 30 rows, 27 were killed by their tests. M010 survived and
was proved equivalent with eqy (``dv/mutants/equiv/M010.eqy``). M009 and
M030 survived and are waived, each with its reason in the table: both change
the default of a register or net that is always assigned before it is read,
and neither has an equivalence proof. The coverage target (90 % of lines and branches
with the cover points above) does not exist yet, so no coverage figure has
been obtained.
