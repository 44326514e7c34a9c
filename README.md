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

## Features

- Marker-aided gain and SNR estimate averaged over 1 to 128 markers, 6-bit LLRs
- Two-offset correlator, acquisition over 1 to 4 markers with eight candidates, flywheel tracking of plus or minus 16 symbols, polarity, slip handling
- Staging ring of 109,520 LLRs with a 32-frame descriptor queue and drop records, for an egress stall of any length
- End-of-stream flush by command or after a programmable idle time, so the last frames of a pass are decoded with the input stopped
- Windowed BCJR with W = 64 and acquisition length 0 to 128 seeded from the previous iteration, 12-bit modulo state metrics
- Fixed, S2, CRC and combined stopping, iteration budget from ring fill
- Permutation RAM with SECDED shared by all engines
- CRC-16 or CRC-32 with programmable polynomial, channel-error count, in-order release

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers, records, ordering, reset |
| `doc/algorithm.rst` | The arithmetic, bit exact |
| `doc/architecture.rst` | Units, schedule, memories, unit interfaces |
| `doc/design_review.rst` | Faults found in the plan and the tests that cover them |
| `doc/verification.rst` | Test plan and cover points |
| `doc/signoff.rst` | Timing before placement, unit layouts, gate-level tests |
| `sw/ftd_regs.h` | Register header for software |

## Build and test

The tools are Verilator 5, Icarus Verilog, Yosys with slang, slang, Verible,
SymbiYosys and OpenROAD with its ASAP7 platform (`FLOW_HOME`). `.ci/run`
installs the Debian packages it needs (make, g++, python3, perl, ccache) and
stops with an error when one of the EDA tools is not on `PATH`.

```
make lint        # Verilator -Wall and slang on both builds, with and without the checkers
make elab        # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test        # unit tests, then the top-level harness tests of both builds
make coverage    # line, branch and cover point coverage merged from the test runs
make mutants     # deliberate one-line bugs applied to copies of the RTL, each run against its test
make formal      # SymbiYosys proofs in dv/formal, each printed with its result and mode
make perf        # throughput at N = 8,920, rate 1/3, 8 fixed iterations, V = 80 and V = 128
make sync-target # wrong acquisition in single-marker mode against the union bound (long)
make synth       # ASAP7 synthesis of both builds, cells per unit, memory report and slow-corner timing
make synth-acs   # synthesis and slow-corner timing of one recursion unit and its ACS loop
make pnr         # unit layouts with the OpenROAD flow, timed at both corners (pnr-UNIT for one)
make gates       # gate-level tests of the small-build netlist: reset from X, one harness case
```

The test command used by CI is
`make lint elab test coverage formal mutants TEST_JOBS=N MUTANT_JOBS=N BUILD_JOBS=4`
with N half the number of processors, run one target at a time so that each
stage is timed, with ccache shared by the test and mutant builds
(`OBJCACHE=ccache`). `TEST_JOBS` runs that many test targets at once and
`MUTANT_JOBS` that many mutants, and both default to 1. `BUILD_JOBS` is the
number of compile jobs of each Verilator build (2 unless set). Every test binary carries coverage counters, so `make coverage` only
merges the data that `make test` leaves in `build/coverage`. The harness
can also be run alone, for example
`build/harness_large/ftd_harness --build large --n 1784 --rate 1/6 --ebn0 0.4 --frames 40 --seed 11`
after `make harness-large`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| ACS loop slack at 3.0 ns, slow corner, before placement | 0 or more | +1,304 ps (recursion unit, log-MAP) | `make synth-acs` |
| Throughput, large build, V = 80 | 4.3 cycles per bit or less | 4.221 | `make perf` |
| Throughput, small build, V = 80 | 17.0 cycles per bit or less | 16.888 | `make perf` |
| Throughput, large build, V = 128 | not claimed | 4.264 | `make perf` |
| Throughput, small build, V = 128 | not claimed | 17.060 | `make perf` |
| Storage arrays of 512 bits or more, large build | 2.6 Mbit or less | 2,583,976 bits in RAM arrays, plus the 1,536-bit ingress line | `make synth` |
| Storage arrays of 512 bits or more, small build | 1.25 Mbit or less | 1,241,520 bits in RAM arrays, plus the 1,536-bit ingress line | `make synth` |
| Worst slack at 3.0 ns before placement, slow corner, large build | 0 or more | +309 ps (into `ftd_sync`) | `make sta-large` |
| Same, small build | 0 or more | +521 ps (into `ftd_in`) | `make sta-small` |
| Unit layouts at 3.0 ns, routed and timed at the WC and BC corners | every unit passes | `ftd_ctl_sched`, `ftd_ctl_seq`, `ftd_bm` and `ftd_out` pass at full size (349, 269, 2,163 and 5,038 um2, no macros), the other units not finished | `make pnr` |
| Small-build netlist from X in Icarus: control outputs known after reset, ID read | pass | pass | `make gates-reset` |
| Cells, large build | reported | 773,047 (siso 522,415, llr 99,127, sync 48,627) | `make synth` |
| Cells, small build | reported | 248,011 (siso 125,392, sync 33,348, ring 21,874) | `make synth` |
| Wrong acquisition, single marker, N = 1,784, F = 96, B = 5,460, at Eb/N0 = -0.634 dB where the union bound is 1e-2 | bound plus two standard errors | 7.50e-3 small (limit 1.158e-2), 8.25e-3 large (limit 1.165e-2), 12,000 trials each, RTL and model agree in every trial | `make sync-target` |
| Gap to the floating-point decoder at FER 1e-2, N = 1,784, rate 1/2 | 0.2 dB (large), 0.35 dB (small) | 0.03 dB large, 0.16 dB small (2,000 frames per point) | `make model_accuracy` |
| Same at rate 1/6 | 0.2 dB (large), 0.35 dB (small) | 0.03 dB large, 0.25 dB small (2,000 frames per point) | `make model_accuracy` |
| Line coverage of the shipped RTL, both builds | 90 % or more | 100.0 % (544 of 544 line points) | `make coverage` |
| Branch coverage of the shipped RTL, both builds | 90 % or more | 99.7 % (1,011 of 1,014 branch points) | `make coverage` |
| Cover points of the test plan hit | all 52 | 52 of 52 | `make coverage` |

The synthesis and throughput figures were taken on the design as landed, with
the unit decisions recorded in the specification. `make synth` counts arrays
that Yosys infers as memories, so the ingress line, which is built as a shift
register, is added by hand above. The accuracy figures come from the
fixed-point model, which matches the RTL bit for bit in every top-level test.
They were taken with the gain averaged over 16 markers (the reset value of
`PROF_GAIN`), on three points per curve (1.1, 1.3 and 1.5 dB at rate 1/2,
and -0.2, 0.1 and 0.4 dB at rate 1/6) with 2,000 frames each. The points just
below FER 1e-2 hold only a few frame errors, so the gaps are good to a few
hundredths of a dB.

## Known issues

- The throughput figures rest on short runs: two rounds of the four engines
  in the large build and three frame periods in the small build, measured
  from the second round on because the engines start together.
- `make pnr` has laid out only `ftd_ctl_sched`, `ftd_ctl_seq`, `ftd_bm` and
  `ftd_out`, and all four pass. The first layout of `ftd_pi` stopped in
  clock tree synthesis because a hold buffer could not be placed at 35 %
  utilization, and its second attempt at 25 % had not finished routing.
  `ftd_in`, `ftd_csr`, `ftd_ring`, `ftd_sync`, `ftd_llr` and the `ftd_siso`
  sub-units have not been laid out.
- Timing before placement uses gain-based buffering in OpenSTA without
  placement or wires, so it is an estimate. The asynchronous reset is not
  timed there.
- `gates-harness` (the top-level harness on the gate-level netlist in
  Verilator) has not been run.
- Three branches of the shipped RTL are not reached by any test: the clamp
  of the statistics index and a table read while the permutation RAM is
  busy in `ftd_csr`, and the saturation of the idle count in `ftd_in`
  (2^24 idle cycles).
- Coverage counts Verilator's line points, which stand for procedural blocks
  and branch arms, so continuous assignments are not measured and the top
  level has no points. Toggle and expression coverage are not collected.
- `.ci/run` took 35 minutes on an 8-core machine from a clean clone with an
  empty HOME (lint 47 s, elab 26 s, test 1,303 s, coverage 46 s, formal
  170 s, mutants 515 s), with two layouts and a synthesis running beside it.
  It has not been timed on an idle machine or on two cores.
- Three of the formal proofs are bounded, not full: the output stage to a
  depth of 18 cycles, the AXI4-Lite handshakes of the register file to 24
  cycles and the ring queue to 15 cycles. A drop by a full queue lies beyond
  the ring proof's depth and is checked in simulation only. The extrinsic
  accesses of the permutation unit have no proof yet. The verification
  chapter lists what each proof covers.
- An unbroken run of more than 2^48 - 1 drops (over six years at the
  highest frame rate) is outside what the block supports. The output proof
  assumes no run reaches that count.
- The ring uses 107 small register-file macros on ASAP7 and each input-buffer
  bank (2,496 bits) is built from flops, about 10,500 um2 per engine. Both
  are placement and area risks for `make pnr`. A `fakeregfile_64x64` per
  bank would take about 2,400 um2 per engine with its halo, but the RAM
  wrapper keeps arrays of 4,096 bits or less in flops.
- Two mutants survive and are waived with their reasons (M009, a reset
  value in the sequencer, and M030, a default in the acquisition decision),
  without an equivalence proof. M010 survived and was proved equivalent.
- The interface chapter gives no lag for `STATUS.SYNC_STATE` and
  `STATUS.POLARITY` after a synchronizer decision. A read right after a
  marker decision can show the old polarity, so the top-level tests read it
  64 cycles later.
- The symbol-index wrap is tested in the unit testbenches of `ftd_in`,
  `ftd_sync` and `ftd_ring` only, with the index preloaded by the
  testbench. No top-level test crosses the wrap.
- The algorithmic permutation in the test profiles is typed from public facts
  and only checked to be a permutation.
