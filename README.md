# Fumaria-TDEC

Fumaria-TDEC is a turbo decoder subsystem for parallel-concatenated codes with
two 16-state recursive systematic constituents, blocks of 256 to 8,920
information bits and rates from 1/2 to 1/6. Soft symbols come in over
AXI4-Stream, frames are found by their attached markers, staged in a ring,
decoded by up to four iterative engines (log-MAP or max-log) and released in sequence order
with a header on a 32-bit AXI4-Stream port. Software configures it through
AXI4-Lite. The code itself (polynomials, puncturing, marker, derandomizer,
permutation) is run-time data, and the block claims conformance to no
standard.

```
                 time_in
                    |
 s_axis --> ftd_in --+--> ftd_ring ==copy==> ftd_engine x ENGINES --> ftd_out --> m_axis
   (8 x LANES)  |         ^   |                 | ftd_bm                ^
                v         |   v                 | ftd_siso              |
              ftd_sync ---+  ftd_ctl (scheduler)| ftd_llr               |
                                                | ftd_ctl (sequencer)   |
                                   ftd_pi ------+ (permutation, extrinsic)
 s_axil <--> ftd_csr (registers, profile, table load, quiesce, statistics) --> irq
```

## Builds

| Build | Top | Engines | Symbols per beat | Recursion |
|---|---|---|---|---|
| large | `ftd_large` | 4 | 2 | log-MAP, 8-entry correction table |
| small | `ftd_small` | 1 | 1 | max-log, extrinsics scaled by 3/4 |
| large-r4 (test configuration) | `ftd_top`, `RADIX = 4` | 4 | 2 | as large, two trellis steps per cycle |
| small-r4 (test configuration) | `ftd_top`, `RADIX = 4` | 1 | 1 | as small, two trellis steps per cycle |

The shipped builds are radix-2. The radix-4 configurations are `ftd_top`
with its parameters set on the tool's command line (`PARAMS_large-r4` and
`PARAMS_small-r4` in the Makefile), and they decode every frame bit for bit
as the radix-2 builds do.

## Features

- Marker-aided gain and SNR estimate averaged over 1 to 128 markers, 6-bit LLRs
- Two-offset correlator, acquisition over 1 to 4 markers with eight candidates, flywheel tracking of plus or minus 16 symbols, polarity, slip handling
- Staging ring of 109,520 LLRs with a 32-frame descriptor queue and drop records, for an egress stall of any length
- End-of-stream flush by command or after a programmable idle time, so the last frames of a pass are decoded with the input stopped
- Windowed BCJR with W = 64 and acquisition length 0 to 128 seeded from the previous iteration, 12-bit modulo state metrics
- Radix-4 recursion (`RADIX = 4`): two steps per cycle in every recursion unit, a 16-symbol copy-in, banked extrinsic RAM with read and write queues, and the next frame's copy-in started during a last half that is known in advance
- Fixed, S2, CRC and combined stopping, iteration budget from ring fill
- Permutation RAM with SECDED shared by all engines
- CRC-16 or CRC-32 with programmable polynomial, channel-error count, in-order release

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers, records, ordering, reset |
| `doc/algorithm.rst` | The arithmetic, bit exact, and the radix-4 step |
| `doc/architecture.rst` | Units, schedule, memories, unit interfaces, and the radix-4 configurations |
| `doc/design_review.rst` | Faults found in the plan and the tests that cover them |
| `doc/verification.rst` | Test plan and cover points |
| `doc/signoff.rst` | Timing before placement, unit layouts, gate-level tests |
| `sw/ftd_regs.h` | Register header for software |

## Build and test

The tools are Verilator 5, Icarus Verilog, Yosys with slang, slang, Verible,
SymbiYosys, eqy and OpenROAD with its ASAP7 platform (`FLOW_HOME`). `.ci/run`
installs the Debian packages it needs (make, g++, python3, perl, ccache) and
stops with an error when one of the EDA tools is not on `PATH`.

```
make lint        # Verilator -Wall and slang on both builds and both radix-4 configurations, with and without the checkers
make elab        # Yosys elaboration of the same four: no latch, loop, undriven or multiply driven net
make test        # unit tests, then the top-level harness tests of both builds and a reduced radix-4 set
make coverage    # line, branch and cover point coverage merged from the test runs
make mutants     # deliberate one-line bugs applied to copies of the RTL, each run against its test
make mutants-equiv # proofs of the mutants marked equivalent, failing on any not proved
make formal      # SymbiYosys proofs in dv/formal, each printed with its result and mode
make formal-long # the radix-4 ACS second-level proofs, several minutes each, outside CI
make perf        # throughput at N = 8,920, rate 1/3, 8 fixed iterations, V = 80 and V = 128,
                 # with the cycles of every radix-4 half and frame beside the budget
make harness-r4-full # every radix-4 top-level case, both radix-4 configurations (long)
make harness-perf-table # radix-4 stall counts with a random and the stride table at N = 8,920
make harness-perf-long # the perf runs with a limit, over at least 8 rounds of the engines (long)
make sync-target # wrong acquisition in single-marker mode against the union bound (long)
make synth       # ASAP7 synthesis of both builds and both radix-4 configurations, cells per unit,
                 # memory report and slow-corner timing (synth-BUILD for one)
make synth-acs   # synthesis and slow-corner timing of one recursion unit and its ACS loop
                 # (ACS_TOP=ftd_siso_unit_radix4 for the radix-4 unit, ACS_LOGMAP=0 for max-log)
make pnr         # unit layouts with the OpenROAD flow, timed at both corners (pnr-UNIT for one)
make gates       # gate-level tests of the small-build netlist: reset from X, one harness case
make harness-sweep-large # seeded random harness runs, SWEEP_FIRST and SWEEP_RUNS (long)
make harness-resets-large # seeded runs with resets at random points of the traffic (long)
make harness-droprun-small # an unbroken drop run split over two drop records (long)
make harness-droprun-large # the same drop run in the large build (long)
make harness-droprun-edge-small # held runs of exactly 65,535 and 65,536 frames, small build (long)
make harness-sweep-large-r4 # seeded random runs of the large-r4 configuration (long)
make harness-sweep-small-r4 # seeded random runs of the small-r4 configuration (long)
make harness-resets-large-r4 # seeded runs of large-r4 with resets at random points (long)
make harness-resets-small-r4 # seeded runs of small-r4 with resets at random points (long)
```

The test command used by CI is
`make -j N lint elab test coverage formal mutants mutants-equiv MUTANT_JOBS=N`
with N the number of processors, run one target at a time so that each
stage is timed, with ccache shared by the test and mutant builds
(`OBJCACHE=ccache`). The test runs, Verilator compiles and proofs share
make's N job slots, and `MUTANT_JOBS` sets how many mutant copies run at
once (1 unless set). `TEST_JOBS` can cap the test targets run at once, and
`BUILD_JOBS` sets the compile jobs of a Verilator build run without `-j`.
Every test binary carries coverage counters, so `make coverage` only merges the data that `make test` leaves in `build/coverage`. The harness
can also be run alone, for example
`build/harness_large/ftd_harness --build large --n 1784 --rate 1/6 --ebn0 0.4 --frames 40 --seed 11`
after `make harness-large`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| ACS loop slack at 3.0 ns, slow corner, before placement | 0 or more | +1,596 ps (recursion unit, log-MAP) | `make synth-acs` |
| Radix-4 ACS loop slack at 3.0 ns, slow corner, before placement | 0 or more | +872 ps log-MAP, +1,828 ps max-log (radix-4 recursion unit, 32,047 and 25,310 cells) | `make synth-acs ACS_TOP=ftd_siso_unit_radix4 ACS_LOGMAP=1` (and `=0`) |
| Throughput, large build, V = 80 | 4.3 cycles per bit or less | 4.221 | `make perf` |
| Throughput, small build, V = 80 | 17.0 cycles per bit or less | 16.888 | `make perf` |
| Throughput, large build, V = 128 | not claimed | 4.264 | `make perf` |
| Throughput, small build, V = 128 | not claimed | 17.060 | `make perf` |
| Throughput, large-r4, V = 80 | 2.15 cycles per bit or less | 2.113 (75,385 cycles per engine frame against a budget of 75,446, no hold, 24 starve cycles per frame) | `make perf` (`harness-perf-large-r4`) |
| Throughput, small-r4, V = 80 | 8.5 cycles per bit or less | 8.454 (75,409 cycles per frame against a budget of 75,494) | `make perf` (`harness-perf-small-r4`) |
| Throughput over at least 8 rounds of the engines after the first, V = 80 | 4.3 (large), 17.0 (small), 2.15 (large-r4) and 8.5 (small-r4) cycles per bit or less | 4.221 over 13 rounds (large), 16.888 over 38 (small), 2.113 over 17 (large-r4), 8.454 over 42 (small-r4), each equal to its short run, with every round at the mean | `make harness-perf-long` |
| Throughput at N = 8,920 with a random and with the stride table | reported | random 2.116 (large-r4) and 8.468 (small-r4), stride 3.132 and 12.533, with the stall counts in the verification chapter | `make harness-perf-table` |
| Cells, area and slow-corner slack at 3.0 ns before placement, large-r4 | reported, slack 0 or more | 1,000,095 cells, 235,867 um2 (siso 601,809, llr 196,526, sync 46,520 cells), worst slack +290 ps (into `ftd_sync`, `ftd_siso` +718 ps, `ftd_llr` +1,640 ps), on the RTL of 51021e1 | `make synth-large-r4` |
| Cells, area and slow-corner slack at 3.0 ns before placement, small-r4 | reported, slack 0 or more | 284,334 cells, 85,804 um2 (siso 121,022, llr 41,758, sync 33,187 cells), worst slack +521 ps (into `ftd_in`, `ftd_siso` +926 ps), on the RTL of 06fa018 before the radix-4 copies were merged | `make synth-small-r4` |
| Storage arrays, large-r4 | 2.6 Mbit or less | 2,583,976 bits in arrays of 512 bits or more (as the large build), plus the 1,536-bit ingress line and 10,578 bits in smaller arrays: 2,596,090 in all, on the RTL of 51021e1 | `make synth-large-r4` |
| Storage arrays, small-r4 | 1.25 Mbit or less | 1,241,520 bits in arrays of 512 bits or more (as the small build), plus the ingress line and 4,229 bits in smaller arrays: 1,247,285 in all, measured with the former six-entry write queues | `make synth-small-r4` |
| Radix-4 frames against the model | every frame bit for bit | 18 CI runs and the 52 runs of the full set pass (the two `eccchange` runs again after the model's fix for table errors across a profile change, the other 50 before it); 273 random and reset sweep runs (4,536 frame records, 867 resets) match in every record, and the three that failed the end-of-run counter check through that model fault pass when run again | `make test`, `make harness-r4-full`, `make harness-sweep-large-r4` and the other radix-4 sweeps |
| Storage arrays of 512 bits or more, large build | 2.6 Mbit or less | 2,583,976 bits in RAM arrays, plus the 1,536-bit ingress line | `make synth` |
| Storage arrays of 512 bits or more, small build | 1.25 Mbit or less | 1,241,520 bits in RAM arrays, plus the 1,536-bit ingress line | `make synth` |
| Worst slack at 3.0 ns before placement, slow corner, large build | 0 or more | +326 ps (into `ftd_sync`), on the RTL before the `ftd_sync` boundary registers and the ring's write stage | `make sta-large` |
| Same, small build | 0 or more | +521 ps (into `ftd_in`, `ftd_sync` +678 ps, `ftd_siso` +926 ps) | `make sta-small` |
| Cells and area (cells plus macros), large build | reported | 492,937 cells, 167,243 um2 (siso 250,568, llr 86,996, sync 48,457 cells), on the RTL before the `ftd_sync` boundary registers and the ring's write stage | `make synth` |
| Cells and area (cells plus macros), small build | reported | 184,766 cells, 71,586 um2 (siso 57,279, sync 33,222, ring 24,841 cells) | `make synth-small` |
| Unit layouts at 3.0 ns with 50 ps setup and 20 ps hold uncertainty, routed and timed at the WC and BC corners | every block of `PNR_BLOCKS` passes | 18 of 26 pass: `ftd_ctl_sched`, `ftd_ctl_seq`, `ftd_bm`, `ftd_out`, `ftd_csr`, `ftd_in`, `ftd_siso_sched`, `ftd_siso_inbuf`, `ftd_siso_seed`, `ftd_siso_unit`, `ftd_siso_unit_backward`, `ftd_pi`, `ftd_llr` (35 ps hold margin), `ftd_ring_reduced`, `ftd_sync_prep`, `ftd_sync_decide`, `ftd_sync_frame` and the radix-4 recursion unit with its capture flops `ftd_siso_unit_radix4_capture` (dies of 269 to 33,589 um2, worst slack +7.1 ps setup and +4.3 ps hold). The others are in the release status below | `make pnr` |
| Small-build netlist from X in Icarus: control outputs known after reset, ID read | pass | pass, on the netlist of the RTL of 51021e1 | `make gates-reset` |
| Small-build netlist in the top-level harness (rate 1/3, N = 256, 3 frames) | matches the model | 3 frame records, all match the model and decode as sent, no gap inside a record, 8 register reads at their lag bound, on the netlist of the RTL of 51021e1 | `make gates-harness` |
| Wrong acquisition, single marker, N = 1,784, F = 96, B = 5,460, at Eb/N0 = -0.634 dB where the union bound is 1e-2 | bound plus two standard errors | 7.50e-3 small (limit 1.158e-2), 8.25e-3 large (limit 1.165e-2), 12,000 trials each, RTL and model agree in every trial | `make sync-target` |
| Gap to the floating-point decoder at FER 1e-2, N = 1,784, rate 1/2 | 0.2 dB (large), 0.35 dB (small) | 0.03 dB large, 0.16 dB small (2,000 frames per point) | `make model_accuracy` |
| Same at rate 1/6 | 0.2 dB (large), 0.35 dB (small) | 0.03 dB large, 0.25 dB small (2,000 frames per point) | `make model_accuracy` |
| Line coverage of the RTL, both builds and both radix-4 configurations | 90 % or more | 100.0 % (630 of 630 line points) | `make coverage` |
| Branch coverage of the RTL, both builds and both radix-4 configurations | 90 % or more | 100.0 % (1,260 of 1,260 branch points) | `make coverage` |
| Cover points of the test plan hit | all 60 | 60 of 60 | `make coverage` |
| Formal proofs | pass, full where possible | 11 full: `ftd_fifo`, `ftd_ctl` and `ftd_csr` handshakes, `ftd_ctl_radix4` and the first level of `ftd_siso_acs_radix4` against a radix-2 step (abc pdr), `ftd_ring` and `ftd_ring_r4` (induction, bitwuzla), `ftd_pi_llr` at N = 20 (induction, yices), `ftd_out_full` with runs of up to 31 drops, `ftd_pi_xbank` and `ftd_pi_xbank_progress` at N = 12 to 20 (induction, bitwuzla). 1 bounded: `ftd_out` to 18 cycles. 5 cover runs reach their targets | `make formal` |
| Radix-4 ACS second level (`next_metrics`) against two radix-2 steps, all four parameter sets | pass | pass: four facts proofs of 204 to 353 s (abc pdr) and the second-level proof of 442 s (bitwuzla, depth 1, full because the wrapper has no state), 17 minutes at `-j2` | `make formal-long` |
| Mutants | killed, or proved equivalent, at most two waived | 40 run (10 of them drawn on the radix-4 RTL), 37 killed, 3 proved equivalent, none waived | `make mutants`, `make mutants-equiv` |
| `.ci/run` on this 8-core machine | about 30 minutes | 27.5 minutes held to four cores (`taskset -c 0-3`) beside a 14 GB layout: lint 41 s, elab 19 s, test 1,086 s with 130 targets, coverage 33 s, formal 114 s, mutants 346 s, mutants-equiv 10 s | `.ci/run` |
| `.ci/run` held to two cores | well inside 2 hours | 61 minutes on an earlier commit, before the parallel stages and the new tests (lint 36 s, elab 22 s, test 2,030 s, coverage 42 s, formal 261 s, mutants 1,274 s) | `.ci/run` under `taskset -c 6,7` |
| Release sweep: seeded random harness runs | no mismatch, loss or hang | 131 runs (86 small, 45 large), 2,580 frame records and 24 drop records, no failure | `make harness-sweep-large`, `make harness-sweep-small` |
| Drop run split over records, small build | records split as the interface chapter states, every frame covered once | 65,766 dropped frames in one held run, left as two drop records of 65,535 and 231 frames with the time of the first, 34 frame records matching the model, 19.5 million cycles in 5.5 minutes | `make harness-droprun-small` |
| Drop run split over records, large build | records split as the interface chapter states, every frame covered once | 65,760 dropped frames in one held run from sequence 8, left as two drop records of 65,535 and 225 frames with the time of the first, 40 frame records matching the model, 9.7 million cycles in 15 minutes | `make harness-droprun-large` |
| Drop run on the record limit and one frame past it, small build | one record of 65,535 frames, then records of 65,535 and 1 frames | 65,535 dropped frames from sequence 2 in one drop record (65,569 accepted), and 65,536 in two records of 65,535 and 1 (65,570 accepted), 34 frame records matching the model in each, 19.4 million cycles in 6 minutes each | `make harness-droprun-edge-small` |
| `STATS_CLEAR` in a `CTRL` write whose apply is refused | every counter cleared, as the interface chapter states | cleared in both builds with the apply refused for `QUIESCE` 0, for `QUIESCE` set by the same write and for N = 255 | `make test` (`harness-BUILD-clearrunning`, `-clearquiesce`, `-clearprofile`) |
| Resets at random points of the traffic | no mismatch, loss or hang, reset values after every reset | 33 runs with 337 resets and 455 frame records in the large build, 30 runs with 338 resets and 454 frame records in the small build, no failure | `make harness-resets-large`, `make harness-resets-small` |
| Sweep at N = 8,920, large build | no mismatch, loss or hang | 18 runs, 171 frame records (5 to 14 per run), no failure | `make harness-sweep-large SWEEP_N=8920 SWEEP_SCALE=3 SWEEP_MAX_FRAMES=12 SWEEP_FIRST=1001` |

The small-build synthesis figures come from `make synth-small` on the RTL
of 51021e1, with the `RADIX` parameter at 2, and the large-build ones from `make synth` on the RTL before
the `ftd_sync` boundary registers and the ring's registered write port,
with the RAM mapping of the sign-off chapter. `make synth` counts arrays that Yosys
infers as memories, so the ingress line, which is built as a shift register,
is added by hand above. The throughput figures were taken again on the
present RTL and are unchanged. The accuracy figures come from the fixed-point model, which matches the RTL bit for bit
in every top-level test. They were taken with the gain averaged over 16
markers (the reset value of `PROF_GAIN`), on three points per curve (1.1,
1.3 and 1.5 dB at rate 1/2, and -0.2, 0.1 and 0.4 dB at rate 1/6) with 2,000
frames each. The points just below FER 1e-2 hold only a few frame errors, so
the gaps are good to a few hundredths of a dB. The CI times were taken from
clean clones with an empty HOME while layouts ran on the other cores. The
27.5-minute run is of the present tests, proofs and RTL, held to four of
the 8 cores, and has not been repeated on an idle machine. The two-core run is older and has not been repeated, so the
two-hour bound on two cores is not shown for the present tests.

## Release status

Release 1.0 is withheld until every block of `PNR_BLOCKS` passes `make pnr`
at both corners under the present unit constraints, which add 50 ps of
setup and 20 ps of hold uncertainty. The gate-level tests pass on the
small-build netlist of the present RTL, and no data corruption or hang is
known. The
layouts still missing, with their best figures (see the sign-off chapter):

| Block | Best figure | Make target |
|---|---|---|
| `ftd_sync` | +50 ps setup after global routing, detailed route stopped in its second pass (12,211 violations); a run at 40 % utilization was ended by the kernel in its first pass at 14.6 GB | `make pnr-ftd_sync` |
| `ftd_sync_corr` (sub-unit of `ftd_sync`, whose `ftd_sync_prep`, `ftd_sync_decide` and `ftd_sync_frame` pass) | 46,186 cells, stopped at the start of detailed routing for memory, not run again | `make pnr-ftd_sync_corr` |
| `ftd_ring` at full depth | +638 ps setup after clock tree synthesis, global routing stopped in its overflow iterations; at a third of its depth (`ftd_ring_reduced`) the layout passes | `make pnr-ftd_ring` |
| `ftd_engine_channel` | +14.5 ps setup after global routing, detailed route stopped in its first pass | `make pnr-ftd_engine_channel` |
| `ftd_siso` (flat) | +487 ps setup after clock tree synthesis, stopped in global routing | `make pnr-ftd_siso` |
| `ftd_siso_unit_radix4_backward` | not run | `make pnr-ftd_siso_unit_radix4_backward` |
| `ftd_llr_radix4` (`ftd_llr` at `RADIX = 4`, 57,960 cells) | +584 ps setup after global routing, detailed route stopped for memory past 16 GB at the end of its first pass | `make pnr-ftd_llr_radix4` |
| `ftd_pi_radix4` (`ftd_pi` at `RADIX = 4`) | +875 ps setup after global routing, detailed route stopped for memory in its first pass | `make pnr-ftd_pi_radix4` |

## Known issues

- The small-r4 synthesis ran on the RTL before the radix-4 copies were
  merged back into the radix-2 modules, and its figures have not been taken
  again on the present RTL. The radix-4 units of the present RTL are timed
  in the large-r4 synthesis, which took 1 hour 42 minutes and 5.4 GB.
- The radix-4 recursion unit is laid out only with the select and flop
  that each of its combinational next-metric outputs feeds in `ftd_siso`
  (`ftd_siso_unit_radix4_capture` and `_backward`), because those outputs
  are two-step paths that do not fit the port budget of a unit alone.
- After an apply with the derandomizer on, `ftd_bm` at radix-4 needs 48
  cycles to set up its derandomizer (32 at radix-2). The engine does not
  wait for it, so the engine testbench waits 64 cycles after an apply. At
  the top level a frame cannot reach an engine that soon after an apply,
  because the ring must first receive its codeword.
- `ftd_siso_acs_radix4` selects from three-entry vectors with a two-bit
  carry. The carry never reaches 3, and the ACS proofs pass with that
  entry left free, but a simulation that reached it would read X.
- The proof of the second level of the radix-4 ACS runs only under
  `make formal-long`, outside CI, because it takes about 25 minutes of
  processor time. `make formal` proves the first level alone. No simulation
  assertion restates the equivalence; in simulation it rests on
  `unit-siso-radix4` against the model.
- `ftd_ram_1r1w` holds a second copy of its macro tiling (about 55 lines) for
  the registered write port of the ring, so that every other instance keeps
  its netlist. A new macro shape must be added to both copies.
- Acquisition follows each candidate's own chain of markers, but only the
  window of the best complete candidate so far is followed during an
  attempt, and only when it closes after the attempt ends. When the
  winner's next window was not followed and has already opened at the
  lock, the synchronizer starts a new attempt instead of taking that marker
  as predicted. This can happen only with two valid slots of different
  codeword length, and it costs one attempt.
- A candidate whose chain meets a frame of an invalid slot keeps its place
  in the candidate list without confirming again, so a weaker offset does
  not take its place. If it was already the strongest complete candidate it
  can still win, and its first frame is then refused and acquisition starts
  again. A candidate that completes within the first search interval (a
  count of 1 or 2 with a shorter slot) and is later pushed out by eight
  stronger offsets can also still win. Both need two valid slots of
  different codeword length.
- `ftd_out.v` and `ftd_csr.v` are 623 and 616 lines long, of which 546 and
  550 are logic.
- Only the four perf runs with a limit have been repeated over long runs
  (`make harness-perf-long`, 13 to 42 rounds of the engines), each with
  the harness's own table and one seed. The V = 128 runs of `make perf`
  and the table runs of `make harness-perf-table` still rest on short runs
  of 24 to 40 frames sent.
- Detailed routing needs over 16 GB for `ftd_llr` at `RADIX = 4`, about
  15 GB for the radix-4 recursion unit with its capture flops, about 15 GB
  for `ftd_sync` and for the ring at a third of its depth, and 8 to 9 GB
  for `ftd_llr`, `ftd_pi` and `ftd_engine_channel`, so on this 23 GB
  machine only one or two of them fit at once, and none beside a full set
  of test builds. Of the
  layouts in the release table, several were stopped to give another
  layout memory or for time, and two were ended by the kernel. Runs stopped
  for memory are not counted as attempts.
- `ftd_llr` passes only with a hold margin of 35 ps of its own
  (`PNR_FLOW_ftd_llr`), because its decision-bank macros take their clock
  about 27 ps after the flops that drive their write enables. With the
  shared 10 ps margin it failed hold at BC by 2.4 ps.
- The full ring has no passing layout. Its two layouts under the former
  constraints failed, and the third, with the registered write port,
  needed 7,561 hold buffers against the new hold uncertainty and was still
  removing global routing overflow after an hour. The ring passes at a
  third of its depth (`ftd_ring_reduced`), with the same macro shapes and
  columns.
- The clock uncertainty (50 ps setup, 20 ps hold) is the budget for skew
  between units on the subsystem's tree. That tree has not been built, so
  the budget is assumed, not measured.
- Timing before placement uses gain-based buffering in OpenSTA without
  placement or wires, so it is an estimate. The asynchronous reset is not
  timed there.
- The engine's own level outside its channel RAM (the join and the control
  registers) is in no layout. A layout of `ftd_siso` with its sub-units as
  hard blocks was tried in an earlier round and did not land: the abstracts
  block M7 over the sub-units' M6 supply pins, and the block inputs needed
  230 to 270 ps of hold repair.
- The flop area of 0.76 um2 per bit that decides between flops and a macro
  for small arrays was measured on one array (the input-buffer bank) and is
  compared with the macro footprint including its halo, not with die area
  at the target utilization.
- The output proofs compare sequence numbers in their low 8 bits, and the
  full one (`ftd_out_full`) assumes drop runs of at most 31 frames. With
  whole sequence numbers its induction did not decide in 5 to 10 minutes.
  The upper 24 bits rest on simulation, and longer runs on the bounded
  proof (18 cycles) and on simulation.
  Ten of the full proof's invariants were not shown to fail on any planted
  fault (listed in the verification chapter), and two planted faults were
  not caught (one equivalent under the proof's rules, one undecided).
- The extrinsic-access proof (`ftd_pi_llr`) is full but runs at N = 20,
  within one window, with `ftd_bm`, `ftd_siso` and the SECDED decoder
  replaced by their interface rules. The table load path is left to
  `test-pi`.
- The ring proof is full but leaves the ring RAM's read data free, so copy
  contents are checked in simulation only. Its cover run does not reach a
  drop by a full queue (33 frames), which the plumbing checker sees in
  simulation.
- Coverage counts Verilator's line points, which stand for procedural blocks
  and branch arms, so continuous assignments are not measured and the top
  level has no points. Toggle and expression coverage are not collected.
- M009 is proved equivalent by a SymbiYosys miter from reset, not by eqy or
  mcy, because eqy starts its partitions from an arbitrary state.
- `make lint` reads the RAM wrappers without `FTD_ASAP7_MACROS`, so their
  macro path is compiled only by `test-common-ram-macros` at its own sizes and
  by the syntheses.
- `.ci/run` has not been timed on an idle machine or on two cores since the
  radix-4 tests joined. Its last run was held to four cores beside a
  layout.
- The full output proof (`dv/formal/ftd_out_full_formal.sv`) repeats about
  70 lines of the bounded proof's wrapper (the unit's instance and its
  input rules), and the two must be kept in step by hand.
- An unbroken run of more than 2^48 - 1 drops (over six years at the
  highest frame rate) is outside what the block supports. The output proofs
  assume no run reaches that count. A drop run split over several drop
  records has been run at the top level in each build, outside CI
  (`harness-droprun-small`, 5.5 minutes, and `harness-droprun-large`,
  15 minutes), on frames punctured to the systematic symbols to shorten the
  run. In CI the split is covered only by `test-out-large` and
  `test-out-small`. Held runs of exactly 65,535 and 65,536 frames have been
  run in the small build only (`harness-droprun-edge-small`, 6 minutes each),
  and no run reaches twice the record limit. No top-level run drops a frame
  while a drop record leaves, and the bench tests the drop rules only when a
  record leaves, which constrains little in a long run.
- The update lags of the interface chapter are checked by one read after
  each event, taken at the bound, of one of the registers the event changes.
  A register is therefore read at its bound only as often as the tests give
  it events, at least once for each register in `lagsync` and `lagout`. The
  lags of `RING_FILL`, `STATUS.ENGINE_BUSY`, `STAT_ECC_CORR` and
  `STAT_ECC_UNCORR` are not specified, because their events cannot be timed
  at the ports.
- The interface chapter forbids gaps inside a record while the sink is
  ready, but does not bound when a record starts after its frame has been
  decoded, since that moment cannot be seen at the ports.
- The symbol-index wrap is reached only by preloading the index from the
  testbench, in the unit testbenches of `ftd_in`, `ftd_sync` and `ftd_ring`
  and in `harness-*-wrap`, never by a run of 2^32 symbols. The top-level
  test crosses the wrap once, inside a codeword, with paced input and no
  drops or flush near the wrap.
- The random sweep is short: 3 to 60 frames per run. At N = 8,920 the large
  build has had 18 runs of 5 to 14 frames and the small build 3 frames per
  run. The reset sweep draws N up to 3,568 only, and no reset run has
  dropped a frame.
- The algorithmic permutation in the test profiles is typed from public facts
  and only checked to be a permutation.
