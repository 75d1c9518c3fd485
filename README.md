# Anticosti-ACQ

Anticosti-ACQ is an FFT-based GNSS acquisition engine in SystemVerilog. A job
searches every code phase of one-millisecond blocks over 42 Doppler cells
(plus and minus 10 kHz at 500 Hz spacing), integrates power noncoherently over
up to T blocks, and writes one result record over AXI4. The transform runs at
the native block length, 5,000 points (narrowband build, 8 x 625) or 20,000
points (wideband build, 32 x 625), as a Good-Thomas transform of radix-5 and
power-of-two Winograd passes in block floating point.

## Block diagram

```
              fe_clk                              clk (600 MHz)
  fe_data ──► packer ──► async FIFO ──► snapshot writer ──► snapshot RAM
                                         (epochs, pins)      40,000 x 64
                                                                 │
                                                                 ▼
  AXI4-Lite ──► aq_host ◄── jobs ──── aq_sequencer ───►  aq_replica (carrier and code NCOs)
  AXI4     ◄──► (regs, fetch,  records ─►   │                    │ lanes
  irq      ◄──   record ring)               │                    ▼
                                            ├────────────► lane mux ──► aq_transform ──► lanes
                                            │                 ▲        (R5, P8/P16+P2,    │
                                            │                 │         5 banks, BFP)     │
                                            ├──────────► aq_spectrum_store ◄──────────────┤
                                            │            (slots, code, conj multiply)     │
                                            └──────────► aq_detect ◄──────────────────────┘
                                                         (power, accumulate, top-K, floor)
```

## Features

- Two builds from one RTL, selected by the `aq_top` parameter `WIDEBAND`:
  2-bit real low-IF samples at 5 Msps with 1,023-chip codes, or 4-bit complex
  samples at 20 Msps with 10,230-chip codes.
- Exact circular correlation at the native length, with no padding or
  resampling.
- Banked transform: five points per clock in radix-5 passes and four per clock
  in power-of-two passes, with no bank conflicts, 20-bit working data, a shift
  per pass chosen from the previous pass's maximum, convergent rounding and a
  sticky saturation flag.
- Spectrum store of 16 (narrowband) or 4 (wideband) slots with slot tags, so
  that later jobs on the same blocks skip their data transforms.
- Detection with exponent-aligned accumulation, systolic top-K lists, the
  exact second peak outside one chip, a noise floor and a programmed
  peak-to-floor ratio.
- Host interface of AXI4-Lite registers, a level interrupt, descriptor and
  result rings in system memory, and a 64-bit AXI4 manager.
- Snapshot capture in stop, continuous and one-shot modes, with epoch pinning
  so that a running job never reads a block that changes under it.

The integration limit of the wideband build is 15 blocks, because the 2.56-Mbit
snapshot holds 16 wideband blocks and one of them is always being written. A
wideband descriptor with T above 15 gets a BAD_DESCRIPTOR record.

The interface specification is `doc/interface.rst`, and the register header is
`sw/aq_regs.h`.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `aq_rtl.f`, `aq_nb.f`, `aq_wb.f`, lint waivers |
| `dv/` | Testbenches, reference models, proofs, test list, checker list |
| `doc/` | Interface specification, design notes, unit datasheets, verification, design review |
| `syn/` | Synthesis configuration and constraints for the OpenROAD flow on ASAP7 |
| `scripts/` | Table generators and short wrappers around the tools |
| `sw/` | Register header |

## Build and test

The test command is

```
make ci
```

It runs lint (Verilator `-Wall` and slang on both builds), elaboration
(Yosys with `read_slang`, no latch, loop, undriven or multiply driven net), and
every test of `dv/testlist.txt` (unit and top-level testbenches, the proofs
and coverage), and it ends with the line `N passed, N failed`. A listed known
failure is reported as XFAIL and does not fail the run. On eight cores the run
takes about 30 minutes. `.ci/run` checks and installs the tools and then calls `make ci`.
`make lint`, `make elab` and `make test` run the parts.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices,
Icarus Verilog, Python 3 with NumPy, GNU make and g++.

## Measured results

Each figure names the test of `make test` that measured it.

| Figure | Measured | Target | Test |
| --- | --- | --- | --- |
| Transform SQNR, 5,000 points, worst of 200 vectors | 88.75 dB | at least 70 dB | `transform_sqnr_5000` |
| Transform SQNR, 20,000 points, worst of 200 vectors | 86.74 dB | at least 70 dB | `transform_sqnr_20000` |
| Cycles per 5,000-point transform | 5,361 | at most 6,000 | `transform_sqnr_5000` |
| Cycles per 20,000-point transform | 26,135 | at most 27,500 | `transform_sqnr_20000` |
| Search cycles per code per block, narrowband, T = 1 / 8 / 16 / 17 | 242,451 / 237,296 / 236,926 / 239,432 | at most 280,000 | `top_nb_speed` |
| Search cycles per code per block, narrowband, T = 64 | 258,179 | at most 280,000 | `top_nb_speed` |
| Peak-cell agreement with the float64 model, 200 scenarios at 40 dB-Hz | 99.00 % | at least 99 % | `top_nb_sweep` |
| Worst peak-to-floor ratio error in the same sweep | 0.0122 dB | at most 0.1 dB | `top_nb_sweep` |
| Bank-conflict freedom of every pass type, 8 x 25, 8 x 125, 32 x 25 | proved, k-induction | proof | `formal_transform` |
| Ordered, exactly-once job records (job intake unit, abstract neighbours) | proved, k-induction | proof | `formal_sequencer` |
| Line and branch coverage of the RTL, whole design | 98.5 % and 97.7 % | 90 % | `coverage` |
| Lowest unit coverage (capture lines, store branches) | 83.3 % and 85.7 % | 90 % | `coverage` |

The 200-scenario sweep agrees on exactly 99 % of trials. Its two misses are
near-ties within 0.02 dB and are printed as a list by the test.

## Synthesis

`make synth` runs the stock OpenROAD flow on ASAP7 up to a timing report at the
slow corner, with the configuration and constraints in `syn/`. RAMs over 4,096
bits are mapped to the platform's RAM macros by the wrappers when `AQ_ASAP7` is
defined. Synthesis is not part of `make ci`. Table figures are from one run of
the full-size narrowband design, before placement, with ideal clocks.

| Figure | Measured | Target |
| --- | --- | --- |
| Standard cells | 334,884 | none |
| Macros | 400 (85 fakeram7_2048x39, 315 fakeregfile_128x64) | none |
| Area | 420,687 um2 (macros 376,375 um2) | none |
| Worst setup slack at 600 MHz | -2,096 ps | 0 ps or better |
| Failing endpoints | 4,679 | none |

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- `zero_constant`, `wb_zero_constant` (failing, listed in
  `dv/top/known_issues.txt`): correlation transforms of constant input reach
  only 26.5 dB (narrowband) and 34.7 dB (wideband) SQNR, because their input
  uses 11 of the 20 bits and the first pass still shifts right by 2. PEAK is
  0.12 dB above the model. The all-zero cases pass.
- `clip_reuse` (failing): a full-scale constant input does not make any data
  transform clip, so reuse of a clipped spectrum is not exercised from the
  ports. The sticky saturation bit per slot exists in the RTL but is not
  covered by a top-level test.
- Timing at 600 MHz is missed by 2,096 ps after synthesis (`make synth`, one
  run). The worst path is the detect lane's sample index, which drives 277
  loads in the top-K lists. Other long paths are the partial products of
  `aq_xf_mul`, the three-operand add of `aq_xf_wino5`, the power sum of
  `aq_detect_lane`, the 32-bit carrier phase add of `aq_replica_carrier` and
  the unregistered bank enables of `aq_spectrum_store`. None is fixed yet.
- Mutation testing covers the transform only (8 rows in
  `dv/mutants/mutants.tsv`). Mutant 4 survives, because the test `reset` builds
  no 32-point size, so `make mutants` fails and is not part of `make ci`. The
  other units have no mutant rows yet.
- The wideband detection sweep (`wb_sweep`) has not completed a run and is not
  part of `make ci`, so there is no wideband detection-agreement figure.
- A job across a restart is tested for a restart after a front-end reset
  (`tag_gap`), but not for the restart that ends an overrun pause.
- Coverage misses 90 % in two units (`coverage`, listed in
  `dv/known_failures.txt`): capture lines reach 83.3 % and store branches
  85.7 %, because no test starts capture at an unaligned epoch, drops a word at
  a full FIFO or makes a data transform clip. `doc/coverage.rst` lists the
  exclusions with their reasons.
- Place and route (`make pnr`) and gate-level simulation have not been run.
- The specification allows a stored spectrum to make its block available after
  the block has left the snapshot ring. The sequencer reuses stored spectra
  that way only when 2T <= S.
