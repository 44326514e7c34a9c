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

- Marker-aided SNR estimate and per-frame gain, 6-bit LLRs
- Two-offset correlator, acquisition over 1 to 4 markers with eight candidates, flywheel tracking of plus or minus 16 symbols, polarity, slip handling
- Staging ring of 109,520 LLRs with a 32-frame descriptor queue and drop records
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
installs the Debian packages it needs (make, g++, python3) and stops with an
error when one of the EDA tools is not on `PATH`.

```
make lint        # Verilator -Wall and slang on both builds, with and without the checkers
make elab        # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test        # unit tests, then the top-level harness tests of both builds
make mutants     # deliberate one-line bugs applied to copies of the RTL, each run against its test
make perf        # throughput at N = 8,920, rate 1/3, 8 fixed iterations, V = 80 and V = 128
make synth       # ASAP7 synthesis of both builds, cells per unit, memory report and slow-corner timing
make synth-acs   # synthesis and slow-corner timing of one recursion unit and its ACS loop
make pnr         # unit layouts with the OpenROAD flow, timed at both corners (pnr-UNIT for one)
make gates       # gate-level tests of the small-build netlist: reset from X, one harness case
```

The test command used by CI is `make lint elab test mutants`. The harness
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
| Storage arrays of 512 bits or more, large build | 2.6 Mbit or less | 2,583,656 bits in RAM arrays, plus the 1,536-bit ingress line | `make synth` |
| Storage arrays of 512 bits or more, small build | 1.25 Mbit or less | 1,241,520 bits in RAM arrays, plus the 1,536-bit ingress line | `make synth` |
| Worst slack at 3.0 ns before placement, slow corner, large build | 0 or more | +342 ps (into `ftd_sync`) | `make sta-large` |
| Same, small build | 0 or more | +619 ps (into `ftd_in`) | `make sta-small` |
| Unit layouts at 3.0 ns, routed and timed at the WC and BC corners | every unit passes | `ftd_ctl_sched`, `ftd_ctl_seq` and `ftd_bm` pass at full size (349, 269 and 2,163 um2, no macros), the other units not finished | `make pnr` |
| Small-build netlist from X in Icarus: control outputs known after reset, ID read | pass | pass | `make gates-reset` |
| Cells, large build | reported | 766,243 (siso 523,265, llr 99,148, sync 48,964) | `make synth` |
| Cells, small build | reported | 240,850 (siso 125,516, sync 33,101, ring 21,780) | `make synth` |
| Gap to the floating-point decoder at FER 1e-2, N = 1,784, rate 1/2 | 0.2 dB (large), 0.35 dB (small) | 0.26 dB large, 0.12 dB small (500 frames per point) | `make model_accuracy` |
| Same at rate 1/6 | 0.2 dB (large), 0.35 dB (small) | 0.16 dB large, 0.20 dB small (500 frames per point) | `make model_accuracy` |

The synthesis and throughput figures were taken on the design as landed, with
the unit decisions recorded in the specification. `make synth` counts arrays
that Yosys infers as memories, so the ingress line, which is built as a shift
register, is added by hand above. The accuracy figures come from the
fixed-point model, which matches the RTL bit for bit in every top-level test.

## Known issues

- The large build misses the accuracy target at rate 1/2 by about 0.06 dB
  (0.26 dB against 0.2 dB). With the gain taken from the true noise variance
  the gap is near 0, so the cause is the gain estimated from one marker per
  frame, which varies by about 22 percent. Smoothing the gain over several
  markers is the likely fix and needs a change of the specification.
- The accuracy runs used 500 frames per point, not the 2,000 the target asks
  for, so the gaps are good to a few hundredths of a dB only.
- The rate of wrong acquisition in single-marker mode has not been measured
  against the union bound.
- The throughput figures rest on short runs: two rounds of the four engines
  in the large build and three frame periods in the small build, measured
  from the second round on because the engines start together.
- `make pnr` has laid out only `ftd_ctl_sched`, `ftd_ctl_seq` and `ftd_bm`
  so far, and all three pass. The first layout of `ftd_pi` stopped in clock tree
  synthesis because a hold buffer could not be placed at 35 % utilization,
  and it is being repeated at 25 %. `ftd_out` was still routing, and `ftd_in`, `ftd_csr`, `ftd_ring`, `ftd_sync`, `ftd_llr` and
  the `ftd_siso` sub-units have not been laid out.
- Timing before placement uses gain-based buffering in OpenSTA without
  placement or wires, so it is an estimate. The asynchronous reset is not
  timed there.
- `gates-harness` (the top-level harness on the gate-level netlist in
  Verilator) has not been run.
- The coverage and formal targets do not exist yet.
- The ingress must keep running for the last frames of a pass to be decoded
  and for `STATUS.QUIESCED` to be reached, because the delay line and a
  part-filled ring word are not flushed when the input stops.
- An egress stall long enough to drop more than `(2 x ENGINES + 2) x 65,535`
  frames in a row overflows the drop-record queue, after which the egress
  hangs. The interface chapter states the limit.
- The ring uses 107 small register-file macros on ASAP7 and each input-buffer
  bank (2,496 bits) is built from flops, about 10,500 um2 per engine. Both
  are placement and area risks for `make pnr`. A `fakeregfile_64x64` per
  bank would take about 2,400 um2 per engine with its halo, but the RAM
  wrapper keeps arrays of 4,096 bits or less in flops.
- The harness skips its output checks for the first two clock edges of the
  first reset, because with random initial state a flop whose reset already
  starts low sees no reset edge until the first clock.
- Two mutants survive and are waived with their reasons (M009, a reset
  value in the sequencer, and M030, a default in the acquisition decision),
  without an equivalence proof. M010 survived and was proved equivalent.
- The wrap of the 32-bit symbol index is not tested.
- The algorithmic permutation in the test profiles is typed from public facts
  and only checked to be a permutation.
