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
- Two code slots, each a complete code with its own active profile and its own region of the permutation RAM (or one region shared by both), chosen frame by frame by `s_axis_tuser` or a register bit, with frames of both slots in the block at once and each slot quiesced, loaded and applied while the other runs. The permutation RAM has 1,115 words of eight entries, so two tables of their own fit when their word counts (N / 8, rounded up) add up to 1,115 or less, for example N = 1,784 with N = 7,136, and otherwise both slots share one table
- Fixed, S2, CRC and combined stopping, iteration budget from ring fill
- Permutation RAM with SECDED shared by all engines
- CRC-16 or CRC-32 with programmable polynomial, channel-error count, in-order release

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers, code slots, records, ordering, reset |
| `doc/algorithm.rst` | The arithmetic, bit exact, and the radix-4 step |
| `doc/architecture.rst` | Units, schedule, memories, unit interfaces, the radix-4 configurations and the code slots |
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
make test        # unit tests, then the CI part of the top-level cases of both builds and the radix-4 configurations
make coverage    # line, branch and cover point coverage merged from the test runs
make mutants     # deliberate one-line bugs applied to copies of the RTL, each run against its test
make mutants-equiv # proofs of the mutants marked equivalent, failing on any not proved
make formal      # SymbiYosys proofs in dv/formal, each printed with its result and mode
make formal-long # the radix-4 ACS second-level proofs, several minutes each, outside CI
make perf        # throughput at N = 8,920, rate 1/3, 8 fixed iterations, V = 80 and V = 128,
                 # with the cycles of every radix-4 half and frame beside the budget
make harness-full # every top-level case of both builds, the radix-4 cases and the code slot cases (long)
make harness-r4-full # every radix-4 top-level case, both radix-4 configurations (long)
make harness-slots # every code slot case, with the radix-4 ones that CI leaves out
make harness-slots-long # longer code slot runs of both builds (long)
make harness-perf-table # radix-4 stall counts with a random and the stride table at N = 8,920
make harness-macros # top-level cases on the ASAP7 macro models, both builds and both radix-4 configurations
make harness-perf-long # the perf runs with a limit, over at least 8 rounds of the engines (long)
make sync-target # wrong acquisition in single-marker mode against the union bound (long)
make unit-sync-sweep-long # seeded one-slot applies in acquisition and tracking against the model,
                 # SYNC_SWEEP_LONG_FIRST and SYNC_SWEEP_LONG_RUNS (long)
make synth       # ASAP7 synthesis of both builds and both radix-4 configurations, cells per unit,
                 # SRAM bits against the limit and slow-corner timing (synth-BUILD for one)
make memory-large # SRAM bits of the macros and flop arrays of one build from its elaboration, in seconds
make synth-acs   # synthesis and slow-corner timing of one recursion unit and its ACS loop
                 # (ACS_TOP=ftd_siso_unit_radix4 for the radix-4 unit, ACS_LOGMAP=0 for max-log)
make pnr         # layouts of every block of both shipped builds with the OpenROAD flow, timed at
                 # both corners, PNR_JOBS at once (pnr-UNIT for one, pnr-radix4 for the radix-4
                 # blocks, pnr-small for the small build's blocks alone)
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
make's N job slots. `MUTANT_JOBS` sets how many mutant copies run at once
(1 unless set), each with `BUILD_JOBS` slots of its own and within a memory
budget. `TEST_JOBS` can cap the test targets run at once, and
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
| Slot switching with one shared table (N = 4,460 at rates 1/3 and 1/2, 8 fixed iterations) | within 1 % of each slot alone | large 4.3331 against 4.3321 (+0.023 %), small 17.3320 against 17.3320 (+0.000 %), large-r4 2.1719 against 2.1739 (-0.092 %), small-r4 8.6982 against 8.6982 (+0.000 %) | `harness-perf-slots-shared-large`, `-small`, `-large-r4` and `-small-r4` (`make harness-perf`) |
| Slot switching with own tables (N = 1,784 and 7,136 at rate 1/3, 8 fixed iterations) | within 1 % of each slot's frames alone | small 17.8991 against 17.8991 (+0.000 %), small-r4 8.6679 against 8.6679 (+0.000 %); missed in the four-engine builds: large 5.1475 against 4.3937 (+17.156 %), large-r4 2.4400 against 2.1894 (+11.447 %), see the known issues | `harness-perf-slots-own-large`, `-small`, `-large-r4` and `-small-r4` (`make harness-perf`) |
| Throughput at N = 8,920 with a random and with the stride table | reported | random 2.116 (large-r4) and 8.468 (small-r4), stride 3.132 and 12.533, with the stall counts in the verification chapter | `make harness-perf-table` |
| Cells, area and slow-corner slack at 3.0 ns before placement, large-r4 | reported, slack 0 or more | 1,000,095 cells, 235,867 um2 (siso 601,809, llr 196,526, sync 46,520 cells), worst slack +290 ps (into `ftd_sync`, `ftd_siso` +718 ps, `ftd_llr` +1,640 ps), on the RTL of 51021e1 | `make synth-large-r4` |
| Cells, area and slow-corner slack at 3.0 ns before placement, small-r4 | reported, slack 0 or more | 392,756 cells, 100,426 um2 (siso 158,594, llr 51,270, sync 39,838 cells), worst slack +64.4 ps (into `ftd_out`, `ftd_in` +521 ps), on the present RTL (a92daf1) | `make synth-small-r4` |
| SRAM bits of the netlist, large-r4 | 2.6 Mbit or less | met: 2,590,888 bits (2,515,840 in 506 macros and 75,048 in macro tails and flop arrays of 512 bits or more), 9,112 under; the arrays hold 2,584,008 logical bits | `make memory-large-r4` |
| SRAM bits of the netlist, small-r4 | 1.25 Mbit or less | met: 1,243,824 bits (1,220,608 in 206 macros and 23,216 in macro tails and flop arrays), 6,176 under; 1,241,552 logical bits | `make memory-small-r4` |
| Radix-4 frames against the model | every frame bit for bit | 18 CI runs and the 52 runs of the full set pass (the two `eccchange` runs again after the model's fix for table errors across a profile change, the other 50 before it); 273 random and reset sweep runs (4,536 frame records, 867 resets) match in every record, and the three that failed the end-of-run counter check through that model fault pass when run again | `make test`, `make harness-r4-full`, `make harness-sweep-large-r4` and the other radix-4 sweeps |
| SRAM bits of the netlist, large build | 2.6 Mbit or less | met: 2,597,544 bits (2,569,344 in 374 macros and 28,200 in macro tails and flop arrays of 512 bits or more), 2,456 under. The arrays hold 2,584,008 logical bits, and the 1,536-bit ingress line is a shift register outside the count | `make memory-large` |
| SRAM bits of the netlist, small build | 1.25 Mbit or less | met: 1,245,488 bits (1,233,984 in 173 macros and 11,504 in macro tails and flop arrays), 4,512 under; 1,241,552 logical bits | `make memory-small` |
| Worst slack at 3.0 ns before placement, slow corner, large build | 0 or more | +40.7 ps (into `ftd_out`, `ftd_sync` +431 ps, `ftd_in` +521 ps), on the present RTL (a92daf1) | `make sta-large` |
| Same, small build | 0 or more | +64.4 ps (into `ftd_out`, `ftd_in` +521 ps, `ftd_csr` +675 ps), on the present RTL (a92daf1) | `make sta-small` (in `make synth-small`) |
| Cells and area (cells plus macros), large build | reported | 646,913 cells and 83,555 flops, 180,107 um2 (siso 280,406, llr 139,902, sync 54,490 cells), on the present RTL (a92daf1) | `make synth-large` |
| Cells and area (cells plus macros), small build | reported | 239,225 cells and 36,789 flops, 77,313 um2 (siso 65,094, sync 39,269 cells), on the present RTL (a92daf1) | `make synth-small` |
| Layouts of both shipped builds' blocks at 3.0 ns with 50 ps setup and 20 ps hold uncertainty, routed and timed at the WC and BC corners | every block of `PNR_BLOCKS` and `PNR_SMALL_BLOCKS` passes | 27 of 35 pass on the present RTL (worst +82.8 ps setup at WC in `ftd_sync_corr_reduced`, +0.7 ps hold at BC in `ftd_siso_join_alpha`), each run on the commit that the sign-off chapter gives, whose sources of the block are those of the present RTL. Eight have not been laid out on it, see the known issues. `ftd_llr` passed with a hold margin of 35 ps of its own | `make pnr` (run block by block as `make pnr-BLOCK`) |
| Layouts of the radix-4 blocks, the same way | reported | 4 of 9 pass: `ftd_siso_unit_radix4_capture` (+7.1 ps setup), `ftd_llr_ext`, `ftd_llr_reorder_radix4` and `ftd_llr_check_radix4`. `ftd_pi_radix4` (+875 ps setup after global routing) was ended by the kernel for lack of memory in detailed routing twice, `ftd_llr_lambda` and `ftd_llr_dec` were stopped for memory, and `ftd_siso_unit_radix4_backward` and `ftd_pi_xbank` have not been run | `make pnr-radix4` |
| Small-build netlist from X in Icarus: control outputs known after reset, ID read | pass | pass, on the netlist of the present RTL (a92daf1) | `make gates-reset` |
| Small-build netlist in the top-level harness (rate 1/3, N = 256, 3 frames) | matches the model | 3 frame records that match the model, all 3 decoded as sent, no gap inside a record, 8 register reads at their lag bound, on the netlist of the present RTL (a92daf1) | `make gates-harness` |
| Wrong acquisition, single marker, N = 1,784, F = 96, B = 5,460, at Eb/N0 = -0.634 dB where the union bound is 1e-2 | bound plus two standard errors | 7.50e-3 small (limit 1.158e-2), 8.25e-3 large (limit 1.165e-2), 12,000 trials each, RTL and model agree in every trial | `make sync-target` |
| Gap to the floating-point decoder at FER 1e-2, N = 1,784, rate 1/2 | 0.2 dB (large), 0.35 dB (small) | 0.03 dB large, 0.16 dB small (2,000 frames per point) | `make model_accuracy` |
| Same at rate 1/6 | 0.2 dB (large), 0.35 dB (small) | 0.03 dB large, 0.25 dB small (2,000 frames per point) | `make model_accuracy` |
| Line coverage of the RTL, both builds and both radix-4 configurations | 90 % or more | 100.0 % (702 of 702 line points), on dec34fd | `make coverage` |
| Branch coverage of the RTL, both builds and both radix-4 configurations | 90 % or more | 100.0 % (1,392 of 1,392 branch points), on dec34fd | `make coverage` |
| Cover points of the test plan hit | all 88 | all 88, on 510170b. The scheduler's set-up hold cannot be reached from the ports and is not in the list (see the known issues) | `make coverage` |
| Formal proofs | pass, full where possible | 11 full: `ftd_fifo`, `ftd_ctl` and `ftd_csr` handshakes, `ftd_ctl_radix4` and the first level of `ftd_siso_acs_radix4` against a radix-2 step (abc pdr), `ftd_ring` and `ftd_ring_r4` (induction, bitwuzla), `ftd_pi_llr` at N = 20 (induction, yices), `ftd_out_full` with runs of up to 31 drops, `ftd_pi_xbank` and `ftd_pi_xbank_progress` at N = 12 to 20 (induction, bitwuzla). 1 bounded: `ftd_out` to 18 cycles. 5 cover runs reach their targets | `make formal` |
| Radix-4 ACS second level (`next_metrics`) against two radix-2 steps, all four parameter sets | pass | pass on the RTL with the total carry select (a48cde0): four facts proofs of 269 to 643 s (abc pdr) and the second-level proof of 1,300 s (bitwuzla, depth 1, full because the wrapper has no state), 36 minutes at `-j2` on a loaded machine | `make formal-long` |
| Mutants | killed, or proved equivalent, at most two waived | 52 rows (10 drawn on the radix-4 RTL, 13 on the code slot RTL and M059 written by hand): 46 killed, 4 proved equivalent, 2 waived, in the CI run of 510170b | `make mutants`, `make mutants-equiv` |
| `.ci/run` on this 8-core machine | about 30 minutes | 42 minutes (2,540 s) on dec34fd, passed, from a clean clone with an empty HOME: lint 43 s, elab 28 s, test 1,345 s (235 targets), coverage 366 s, formal 96 s, mutants 623 s, mutants-equiv 38 s, at most 10.5 GB in use on the machine. The later commits change documents only | `.ci/run` |
| `.ci/run` held to two cores | well inside 2 hours | 1 hour 50 minutes (6,612 s) on fc66ce2, passed, with every other process held to the other six cores, which were loaded throughout (lint 85 s, elab 41 s, test 4,033 s, coverage 202 s, formal 203 s, mutants 1,975 s, mutants-equiv 73 s). Inside 2 hours, but not well inside, see the known issues | `.ci/run` under `taskset -c 6,7` |
| Release sweep: seeded random harness runs | no mismatch, loss or hang | 131 runs (86 small, 45 large), 2,580 frame records and 24 drop records, no failure | `make harness-sweep-large`, `make harness-sweep-small` |
| Drop run split over records, small build | records split as the interface chapter states, every frame covered once | 65,766 dropped frames in one held run, left as two drop records of 65,535 and 231 frames with the time of the first, 34 frame records matching the model, 19.5 million cycles in 5.5 minutes | `make harness-droprun-small` |
| Drop run split over records, large build | records split as the interface chapter states, every frame covered once | 65,760 dropped frames in one held run from sequence 8, left as two drop records of 65,535 and 225 frames with the time of the first, 40 frame records matching the model, 9.7 million cycles in 15 minutes | `make harness-droprun-large` |
| Drop run on the record limit and one frame past it, small build | one record of 65,535 frames, then records of 65,535 and 1 frames | 65,535 dropped frames from sequence 2 in one drop record (65,569 accepted), and 65,536 in two records of 65,535 and 1 (65,570 accepted), 34 frame records matching the model in each, 19.4 million cycles in 6 minutes each | `make harness-droprun-edge-small` |
| `STATS_CLEAR` in a `CTRL` write whose apply is refused | every counter cleared, as the interface chapter states | cleared in both builds with the apply refused for `QUIESCE` 0, for `QUIESCE` set by the same write and for N = 255 | `make test` (`harness-BUILD-clearrunning`, `-clearquiesce`, `-clearprofile`) |
| Resets at random points of the traffic | no mismatch, loss or hang, reset values after every reset | 33 runs with 337 resets and 455 frame records in the large build, 30 runs with 338 resets and 454 frame records in the small build, no failure | `make harness-resets-large`, `make harness-resets-small` |
| Sweep at N = 8,920, large build | no mismatch, loss or hang | 18 runs, 171 frame records (5 to 14 per run), no failure | `make harness-sweep-large SWEEP_N=8920 SWEEP_SCALE=3 SWEEP_MAX_FRAMES=12 SWEEP_FIRST=1001` |

The synthesis figures of both builds and of small-r4 come from `make synth-large`, `make synth-small` and `make synth-small-r4` on the present RTL (a92daf1), with the RAM mapping of the sign-off chapter. In `make synth-large` the synthesis and the SRAM check passed, and its timing step was ended by the kernel for memory beside the layouts and run again alone as `make sta-large`, which passes. The SRAM rows count the bits of the macros that the netlist instantiates
(macros times their depth and width), the flops that a RAM wrapper and the
smaller wrappers of its depth tail keep beside their macros, whatever their
size, and the other arrays of 512
bits or more that stay in flops, on the RTL of this release. `make memory-BUILD` reads them from
an elaboration with the macros in seconds, and `make synth-BUILD` checks the
same count on its netlist, failing on a build over its limit. The logical
bits of the arrays are reported beside them. The one-slot and slot throughput figures were taken on the RTL of a48cde0. The accuracy figures come from the fixed-point model, which matches the RTL bit for bit
in every top-level test. They were taken with the gain averaged over 16
markers (the reset value of `PROF_GAIN`), on three points per curve (1.1,
1.3 and 1.5 dB at rate 1/2, and -0.2, 0.1 and 0.4 dB at rate 1/6) with 2,000
frames each. The points just below FER 1e-2 hold only a few frame errors, so
the gaps are good to a few hundredths of a dB. The CI times were taken from
clean clones with an empty HOME while layouts ran on the machine, and
neither has been repeated on an idle machine.

## Release status

Release 1.0 covers the two shipped radix-2 builds. It is signed off on
one RTL when every block of `PNR_BLOCKS` (the large build) and of
`PNR_SMALL_BLOCKS` (the small build's units at its own parameters) passes
`make pnr` at both corners under the unit constraints (50 ps of setup and
20 ps of hold uncertainty), the gate-level tests pass on the small-build
netlist, the SRAM limits are met, and no data corruption or hang is
known. Every unit is laid out whole, except the units past 40,000 cells,
which are laid out at reduced size or unit by unit from the one config and
SDC, as the requirements allow:

| Unit | Laid out as |
|---|---|
| `ftd_sync`, large build (54,512 cells in `make synth-large`) | unit by unit: `ftd_sync_boundary`, `ftd_sync_prep`, `ftd_sync_decide`, `ftd_sync_frame`, and the correlator, past 40,000 cells alone, at reduced size (`ftd_sync_corr_reduced`, a largest marker of 128 symbols instead of 192) |
| `ftd_siso` | unit by unit: `ftd_siso_sched`, `ftd_siso_seed`, `ftd_siso_inbuf`, `ftd_siso_unit`, `ftd_siso_unit_backward`, `ftd_siso_term` and `ftd_siso_join_alpha` |
| Engine level | unit by unit: `ftd_engine_seq_slot` (the sequencer with the decode slot select it drives), `ftd_engine_join`, `ftd_pi_xram`, `ftd_engine_channel` (the channel RAM), `ftd_bm`, `ftd_llr` and the `ftd_siso` blocks |

The ring (`ftd_ring`, `ftd_ring_small`), the channel RAM and the small
build's `ftd_sync` (`ftd_sync_small`, 39,269 cells) are under 40,000 cells
and are laid out whole. The reset synchronizer of the top level is the
block `ftd_rst_sync`. The smaller runs of the ring and the channel RAM at
reduced depth, and of the small build's synchronizer unit by unit, are
kept outside `make pnr` (`PNR_REFERENCE_BLOCKS`).

Release 1.0 is withheld. The RTL of 33f5168, whose 24 blocks passed their
layouts and whose small netlist passed `make gates`, is not released,
because a first frame after acquisition can be misframed there and
`OUT_SEQ` can step before a record has left, and its netlist misses the
SRAM limits (see the known issues). The present RTL is the release
candidate. It meets the SRAM limits, and `make pnr` does not pass on it
yet, because some of its blocks have not been laid out on it (see the
known issues).

### Layouts of the present RTL

The sign-off chapter gives every figure with its commit. On the present
RTL:

| Blocks | State | Make target |
|---|---|---|
| `ftd_siso_inbuf`, `ftd_siso_join_alpha`, `ftd_pi_xram`, `ftd_engine_channel` (whole), `ftd_engine_seq_slot`, `ftd_rst_sync` | pass at both corners on the present RAM tiling (worst +143 ps setup at WC in `ftd_engine_channel`, +0.7 ps hold at BC in `ftd_siso_join_alpha`) | `make pnr-BLOCK` |
| The 15 large-build blocks and 6 small-build blocks without a RAM macro (`ftd_ctl_sched`, `ftd_out`, `ftd_bm`, `ftd_in`, `ftd_csr`, the `ftd_sync` units, the `ftd_siso` units without macros, `ftd_engine_join` and their small-build forms) | pass at both corners on earlier commits whose sources of the block are those of the present RTL (worst +82.8 ps setup at WC in `ftd_sync_corr_reduced`, +1.8 ps hold at BC in `ftd_csr`) | `make pnr-BLOCK` |
| `ftd_ring`, `ftd_ring_small`, `ftd_sync_small`, `ftd_pi`, `ftd_pi_small`, `ftd_llr`, `ftd_llr_small`, `ftd_siso_seed` | not laid out on the present RTL (see the known issues) | `make pnr-BLOCK` |
| `make gates` | pass on the small netlist of the present RTL (reset from X, and 3 frame records that match the model), from `make synth-small` on a92daf1 | `make gates` |

## Known issues

- `make pnr` does not pass on the present RTL, because these release
  blocks have not been laid out on it: `ftd_ring` and `ftd_ring_small`
  (whole), `ftd_sync_small` (whole), `ftd_pi`, `ftd_pi_small`, `ftd_llr`,
  `ftd_llr_small` and `ftd_siso_seed`. Every other release block passes on it, as the sign-off
  chapter lists. The ring and the small build's synchronizer are under
  40,000 cells, so they are signed off whole. The ring at a third of its
  depth (`ftd_ring_reduced`, 29,109 cells, 31 macros) needed 15.5 GB to
  end its first pass of detailed routing (8,237 violations) and 16.8 GB in
  its second, where it was stopped to give the release blocks memory, so
  the whole ring (85 macros) may not route in 24 GB. Earlier whole-ring
  attempts, on the former tiling, are in the sign-off chapter. `make pnr`
  has not been run end to end. Its blocks were run one by one with
  `make pnr-BLOCK`, each on the commit the sign-off chapter gives, so the
  run time of the whole set with its route slots has not been measured.
- `make synth-large-r4` has not been run on the present RTL, because its
  synthesis (about a million cells) did not fit in the time and memory
  left beside the layouts, so `make synth` as a whole has not been run on
  it. The large-r4 figures above are of 51021e1. `make memory-large-r4`
  passes on the present RTL, and `make synth-small` and `synth-small-r4`
  pass on it. `make synth-large` passed its synthesis and SRAM check, and
  its timing step, ended by the kernel for memory beside the layouts,
  passes when run again as `make sta-large`.
- The radix-4 recursion unit is laid out only with the select and flop
  that each of its combinational next-metric outputs feeds in `ftd_siso`
  (`ftd_siso_unit_radix4_capture` and `_backward`), because those outputs
  are two-step paths that do not fit the port budget of a unit alone.
- The proof of the second level of the radix-4 ACS runs only under
  `make formal-long`, outside CI, because it takes about 25 minutes of
  processor time. `make formal` proves the first level alone. No simulation
  assertion restates the equivalence; in simulation it rests on
  `unit-siso-radix4` against the model.
- When the strongest complete candidate of an attempt is dropped at a frame
  of an invalid slot or pushed out of the eight, the attempt ends with no
  lock, even if a weaker complete candidate is still kept. The synchronizer
  keeps the marker and time of the strongest candidate only. Falling back
  to the next one would need a 64-bit time and a 32-bit marker offset for
  each of the eight, 768 more flops.
- The slot throughput target for two slots with their own tables
  (N = 1,784 and 7,136 at rate 1/3, within 1 % of each slot alone) is
  missed in the four-engine builds: `harness-perf-slots-own-large` gives
  5.1475 cycles per bit alternating against 4.3937 (+17.156 %), and
  `harness-perf-slots-own-large-r4` 2.4400 against 2.1894 (+11.447 %). The
  one-engine builds meet it. A switch costs no engine cycles (every frame
  takes as long as in its slot alone), but the engines are idle for about
  16 % of the alternating phase. Frames leave in sequence order, and an
  engine takes a frame only while one of its two decision banks is free,
  so an engine that has finished two short frames waits behind an older
  long frame on another engine, and the ring drops frames meanwhile. More
  decision banks would take memory that the limit does not leave (one more
  bank per engine is 35,712 bits against a margin of 15,992). A bank of
  279 words holds the decisions of one frame of up to 8,920 bits, so it
  could hold several short frames, which would give the short slot a deeper
  reorder without more memory, or a scheduling rule could keep long and
  short frames from sharing the engines this way. No fix has been tried.
- The long slot runs of `make harness-slots-long` have not been run on the
  present RTL and bench. On the RTL of d4bcda0, `harness-long-large-slotreload`
  passed, and `harness-long-large-slotfill` matched the model in all 12 of
  its frame records but failed the clean decoding check on the first of
  them, the slot 1 frame after the lock. That frame is quantized with the
  default gain, and the check now counts the first frame after an
  acquisition apart, as the verification chapter states.
  `harness-long-small-slotfill` has not been run.
- `ftd_csr.v`, `ftd_out.v`, `ftd_sync_decide.v`, `ftd_siso_sched.v` and
  `ftd_engine.v` are 712, 651, 617, 687 and 610 lines long, past the
  600 lines of logic at which a module is split. About half of `ftd_csr.v`
  is ports and declarations, and `ftd_top.v` (692 lines) is instances and
  wires.
- A frame refused by an apply of its slot alone has its trailing window
  placed with either length, as the interface chapter allows. When the
  stream still carries the old code and the tracking threshold is low
  enough to locate data peaks (256 at amplitude 20 and F = 32 in
  `harness-*-leadapply`), the following frames are framed on data peaks
  until lock is lost. They carry their slot's own N, so only their CRC
  shows them.
- The model cannot follow the RTL's choice where the specification leaves
  an apply of one slot alone order free (a leading marker within 8 symbols
  of `j_a`, a trailing marker that the two lengths place differently, a
  trailing decision within the RTL's pipeline delay of the apply, or a
  candidate's slot sample within 12 symbols before `j_a`). It can fail a
  run that enters the first two or the last, and the apply cases keep out
  of the first three by changing N by only 4, so their check of a frame
  decoded with the wrong code rests on N 324 against 320. The last is why
  `unit-sync-sweep-open` fails: at seed 1922 of the long sweep (two lanes;
  it passes with one) a candidate chain crosses a slot 1 frame whose slot
  sample lies 8 symbols before `j_a` of an apply of slot 1, the design
  places the chain's next marker with the new length and the model with
  the old one. The seed stays outside CI and is an expected failure of
  `unit-sync-sweep-long`.
- `harness-small-acqapplyearly` fails. Its apply lands 5 symbols after the
  marker of the frame it should refuse, inside the order-free band of the
  apply refusal, so the model flags the run. The case stays outside CI in
  every configuration (the large build passes it).
- The refusal of a frame led from before an apply reads the apply's first
  symbol six cycles after the apply, the fixed latency from the ingress to
  the synchronizer's received count, and must follow any change of that
  pipeline.
- The scheduler's set-up interlock (a head frame held by its own slot's
  set-up) cannot be reached from the ports, because a frame tracked across
  an apply of its slot is refused, so its cover point is not in the test
  plan. The interlock stays as a guard.
- `harness-small-slotedge` and the handover flush cases depend on their
  seeds for the stream they need (offset 16 kept by the first attempt, and
  the weak marker kept among the eight candidates). Each case checks that
  geometry and fails, rather than passing quietly, when a change of seed or
  code loses it.
- Two mutant rows drawn on the code slot RTL are waived, which is the
  most the project allows: M053 (the reset value of an engine's decode
  slot, which the sequencer writes before any reader uses it) and M057
  (the drop count field of a frame record, which no port shows between
  drop pulses), each with its reason in the table. M030 and M050 are
  proved equivalent with eqy, and M058 replaces M049, whose line is gone.
  M003, whose line is also gone, has no replacement row.
- The bench checks `SLOT_STATUS.QUIESCED0` and `QUIESCED1` only in runs
  that cannot drop frames, because a slot counts as quiesced once the ring
  drops its frame, which the ports show only when the drop record leaves.
- The equivalence of `ftd_siso` before and after its own level moved into
  `ftd_siso_join` was proved at `RADIX` = 2 only. At radix-4 it rests on
  `unit-siso-r4` and the radix-4 top-level tests.
- Only the four perf runs with a limit have been repeated over long runs
  (`make harness-perf-long`, 13 to 42 rounds of the engines), each with
  the harness's own table and one seed. The V = 128 runs of `make perf`
  and the table runs of `make harness-perf-table` still rest on short runs
  of 24 to 40 frames sent.
- Detailed routing needs over 16 GB for `ftd_llr` at `RADIX = 4`, about
  15 GB for the radix-4 recursion unit with its capture flops, about 15 GB
  for `ftd_sync`, 16.8 GB for the ring at a third of its depth (its second
  pass, when it was stopped), 13.6 GB for `ftd_pi` (its second pass), and
  8 to 11 GB for `ftd_llr` and `ftd_siso_join_alpha`, so on this 23 GB machine only one or two of them
  fit at once, and none beside a full set of test builds. `make pnr` routes
  at most two blocks at once, and a heavy block alone, for this reason.
  Several layouts were stopped to give another layout memory or for time.
  Runs stopped for memory are not counted as attempts.
- `ftd_llr` passes only with a hold margin of 35 ps of its own
  (`PNR_FLOW_ftd_llr`), because its decision-bank macros take their clock
  about 27 ps after the flops that drive their write enables. With the
  shared 10 ps margin it failed hold at BC by 2.4 ps.
- `ftd_sync` of the large build, the correlator and the flat `ftd_siso`
  have no passing layout at full size. They are past 40,000 cells and are
  signed off at reduced size or unit by unit as the release status
  states, and their full-size attempts are in the sign-off chapter.
- The clock uncertainty (50 ps setup, 20 ps hold) is the budget for skew
  between units on the subsystem's tree. That tree has not been built, so
  the budget is assumed, not measured.
- Timing before placement uses gain-based buffering in OpenSTA without
  placement or wires, so it is an estimate. The asynchronous reset is not
  timed there.
- The own levels of `ftd_siso` and `ftd_engine` are laid out as the blocks
  `ftd_siso_term`, `ftd_siso_join_alpha`, `ftd_engine_join`,
  `ftd_engine_seq_slot` and `ftd_pi_xram`. The decode slot select is
  combinational from the profile registers to the sub-units, so it is
  timed with the sequencer that drives its select and with port budgets on
  its other inputs and outputs, not with the units it feeds. At radix-4,
  `ftd_pi_xbank` has not been laid out, and `ftd_siso_join` takes the
  units' combinational outputs, so it is in no radix-4 layout. The blocks
  are laid out one by one, not as hard blocks of one layout. A layout of
  `ftd_siso` with its sub-units as hard blocks did not land, because the
  abstracts block M7 over the sub-units' M6 supply pins and the block
  inputs needed 230 to 270 ps of hold repair.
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
- `.ci/run` held to two cores took 1 hour 50 minutes on fc66ce2, inside
  the two hours but not well inside them. The six other cores were loaded
  with layouts and syntheses, which share memory bandwidth with the two,
  so an idle two-core machine should be faster, but that has not been
  measured. The mutant stage (1,975 s) is the next to cut. The present CI
  set has 233 test targets against 153 in that run and has not been timed
  on two cores.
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
