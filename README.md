# Anticosti-ACQ

Anticosti-ACQ is an FFT-based GNSS acquisition engine in SystemVerilog. A job
searches every code phase of one-millisecond blocks over 42 Doppler cells
(plus and minus 10 kHz at 500 Hz spacing), integrates power noncoherently over
up to T blocks, and writes one result record over AXI4. The transform runs at
the native block length, 5,000 points (narrowband build, 8 x 625) or 20,000
points (wideband build, 32 x 625), as a Good-Thomas transform of radix-5 and
power-of-two Winograd passes in block floating point.

## Status

This revision has every feature listed under Features and specified in the
interface specification, in both builds, and no known data corruption. It is
not a release. A release also needs a passing `make pnr`, which lays out the
nine partitions that together hold the logic of every unit: the sequencer,
host, capture and replica whole, the transform with its kernels as hard
blocks, the store (at 800 points) and the detect (at 1,000 points) at
reduced sizes with their lanes as hard blocks, and the wideband sixteen-point
and two-point kernels. Five partitions pass, the store and detect tops fail,
and the transform and sixteen-point kernel tops have not been run to the end
(Anticosti-ACQ implementation and sign-off, section 4).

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

## Build and test

The make targets are listed below. `JOBS=N` sets how many test entries run at
once (all usable cores by default).

| Target | Runs |
| --- | --- |
| `make ci` | Lint, elaboration and every entry of `dv/testlist.txt` except those of `make long` and `make nb-sweep-200`, ending with `N passed, N failed` |
| `make lint` | The `lint_` entries: Verilator `-Wall` and slang on both builds, the shared wrappers, the units alone and the ASAP7 RAM tiles |
| `make elab` | The `elab_` entries: Yosys with `read_slang` on both builds, the shared wrappers and the units alone, with no latch, asynchronous reset, loop, undriven or multiply driven net |
| `make test` | Every entry of `make ci` but lint, elaboration and mutants, leaving coverage data |
| `make coverage` | Line, branch and cover point figures from the data of `make test`, failing when it is missing |
| `make formal` | The proofs of `dv/formal/sequencer` and `dv/formal/transform` |
| `make mutants` | The mutant entries `mutants.1` to `mutants.4` (deliberate test bugs, planted in copies) and `mutants`, their verdict |
| `make long` | `top_speed_long` (narrowband T = 64), `top_wb_t15` (wideband T = 15) and `top_wb_sweep` (40 wideband trials) |
| `make nb-sweep-200` | The narrowband detection sweep of 200 trials, in four parts and a combining check |
| `make -j3 wb-sweep-200` | The wideband detection sweep of 200 trials, in 20 parts and a combining run |
| `make synth` | The OpenROAD flow on ASAP7 to a timing report at the slow corner, for the narrowband `aq_top`, `SYN_BUILD=wb`, or another top through `SYN_TOP`, `SYN_FLIST` and `SYN_PARAMS`, failing unless the clocks run at the build's sign-off periods |
| `make pnr` | Every layout partition through routing, each checked at both corners and at the build's sign-off clock periods, failing unless all pass (`PNR_PARTS` selects some, and `SYN_TOP` with the variables of `make synth` lays out another top alone) |
| `make pnr-report` | The checks of finished `make pnr` runs, again |
| `make gate-reset` | The netlist of `make synth` from X through reset in Icarus Verilog (`GATE_BUILD=wb` for the wideband netlist) |
| `make gate-top` | Top-level tests on the netlist of `make synth` in Verilator |
| `make lint-asap7`, `make ram-asap7` | Lint of the tiled ASAP7 RAM wrappers, and a run of them against the behavioral wrappers |
| `make lint-nb`, `lint-wb`, `lint-common`, `elab-nb`, `elab-wb`, `elab-common` | Lint or elaboration of one build or of the shared wrappers, as the `lint_` and `elab_` entries call them |
| `make clean` | Removes the build folder |

`.ci/run` installs the tools and calls `make ci`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices
and Bitwuzla, Icarus Verilog, Python 3 with NumPy, GNU make, g++ and ccache.
The synthesis, layout and gate-level targets also need the OpenROAD flow
scripts with the ASAP7 platform in `FLOW_HOME`.

## Measured results

Each figure names the make target, or the entry of `dv/testlist.txt`, that
measured it.

| Figure | Measured | Target | Measured by |
| --- | --- | --- | --- |
| Entries of `make ci` | every entry passes but the known failure `top_clip_reuse`. The last `.ci/run` gave 99 passed | every entry | `make ci` |
| `.ci/run` on two cores | 68 min 36 s (8,207 s of processor time in the tests), held to two cores beside layouts | 120 min | `.ci/run` |
| Transform SQNR, worst of 200 vectors, 5,000 and 20,000 points | 88.74 dB and 86.72 dB | at least 70 dB | `transform_sqnr_5000`, `transform_sqnr_20000` |
| Cycles per transform, 5,000 and 20,000 points | 5,357 and 26,130 | at most 6,000 and 27,500 | `transform_sqnr_5000`, `transform_sqnr_20000` |
| Worst transform span in the engine, narrowband and wideband | 5,357 and 26,130 | at most 6,000 and 27,500 | `top_` entries of both builds |
| Search cycles per code per block, narrowband, T = 1 / 8 / 9 / 16 / 17 | 244,332 / 239,439 / 240,927 / 239,841 / 242,768 | at most 280,000 | `top_speed` |
| Search cycles per code per block, narrowband, T = 64, before the two-stage multipliers (not run since) | 265,114 | at most 280,000 | `top_speed_long` in `make long` |
| Data and correlation transforms per job, narrowband T = 1, 8, 9, 16, 17, 64 and wideband T = 1, 4, 5, 15 | equal to the schedule in every job | schedule of Sequencer, section 4.2 | `top_speed`, `top_speed_long`, `top_wb_basic`, `top_wb_schedule`, `top_wb_t15` |
| Peak-cell agreement with the float64 model, 200 scenarios at 40 dB-Hz, narrowband | 99.50 % | at least 99 % | `top_sweep` in `make nb-sweep-200` |
| Worst peak-to-floor ratio error in the same sweep | 0.0079 dB | at most 0.1 dB | `top_sweep` in `make nb-sweep-200` |
| Peak-cell agreement, 200 scenarios at 40 dB-Hz, wideband | 99.50 % (one miss) | at least 99 % | `make wb-sweep-200` |
| Worst peak-to-floor ratio error in the same sweep | 0.0103 dB | at most 0.1 dB | `make wb-sweep-200` |
| Model's gap and resolution at each miss, narrowband and wideband | 0.00187 dB against 0.00068 dB rms, 0.00028 dB against 0.00063 dB rms, both near-ties | none | `top_sweep.4` with `top_sweep`, `make wb-sweep-200` |
| Bank-conflict freedom of every pass type, 8 x 25, 8 x 125, 32 x 25 | proved, k-induction | proof | `formal_transform` |
| Ordered, exactly-once job records (job intake unit, abstract neighbours) | proved, k-induction | proof | `formal_sequencer` |
| OK records against the detect reference on the recorded correlation outputs | equal in every field | bit-exact | `top_` entries of `make ci`, both builds |
| Line and branch coverage of the RTL, whole design | 99.0 % and 98.8 % | 90 % | `coverage` |
| Lowest unit coverage (host lines, store branches) | 97.1 % and 96.6 % | 90 % | `coverage` |
| Cover points of the test plan hit in every build where they apply | 90 of 97, 7 excluded as unreachable | every point | `cover_points` |
| Mutants killed, 30 rows over every unit, half in control logic | 30 of 30, none waived | every row killed or waived, at most two waived | `mutants` of `make ci`, `make mutants` |
| Worst setup slack at 600 MHz before placement, narrowband and wideband | +130.6 ps and +117.5 ps (a port-to-port path of the register port) | 0 ps or better | `make synth`, `make synth SYN_BUILD=wb` |
| Layout at 600 MHz, 9 partitions of `make pnr` | 5 of 9 pass (sequencer, host, capture, replica, two-point kernel), the worst at +22.8 ps setup at WC and +45.4 ps hold at BC (capture). The store and detect tops miss setup at WC after global routing by 19.4 ps and 313.6 ps, and the transform and sixteen-point kernel tops were not run to the end. All 6 hard blocks run pass | every partition | `make pnr` |
| Block completion, worst delay from the `fe_clk` edge of a block's last sample to the window registers, at 4.5 clk periods per `fe_clk` | 11 clk narrowband, 9 clk wideband | at most 1 `fe_clk` period and 8 clk (12.5 clk) | `top_capture_end_one_shot`, `top_capture_end_continuous`, `top_wb_capture_end` |
| Refusal of a START written about 8 clk after `rst_n`, to the attempt taken with OKAY | 7.0 `fe_clk` periods at 5 MHz, 6.4 at 8 clk periods, each refusal answered in at most 7 clk | at most 8 `fe_clk` periods | `top_capture_start_reset`, `top_capture_start_reset_fast`, `top_wb_capture_start_reset` |
| Gate level, reset from X | pass on both netlists | every output and control register known | `make gate-reset`, with `GATE_BUILD=wb` |
| Gate level, top-level tests | `registers` and `basic` pass on the narrowband netlist, `wb_registers` and `wb_basic` on the wideband one | pass | `make gate-top`, with `GATE_BUILD=wb` |

Every multiplier of the datapath is one two-stage `aq_mul`, whose exact
product two clocks after its operands the test `mul` checks. The long runs of
`make long`, the wideband sweep and the gate-level runs were last made before
that change, which moved only the rounding of the twiddle products, by at
most one LSB. `make nb-sweep-200` was run again on the present RTL and gives
the same agreement and miss.

Anticosti-ACQ implementation and sign-off gives the synthesis, gate-level
and layout figures in full, and Anticosti-ACQ top-level verification gives
the sweeps, the misses and the schedule counts.

## Repository

The repository holds the folders below.

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `aq_rtl.f`, `aq_nb.f`, `aq_wb.f`, lint waivers |
| `dv/` | Testbenches, reference models, proofs, test list, checker list |
| `doc/` | Interface specification, design notes, unit datasheets, verification, implementation and sign-off, design review |
| `syn/` | Synthesis and layout configuration and constraints for the OpenROAD flow on ASAP7 |
| `scripts/` | Table generators and short wrappers around the tools |
| `sw/` | Register header |

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with
the document section that gives more.

- `top_clip_reuse` fails, as listed in `dv/known_failures.txt`, because no
  input within the specification's bounds clips a data transform
  (Anticosti-ACQ top-level verification, section 10.2).
- `top_wb_sweep` in `make long` fails, as listed, because 99 % of 40 trials
  allows no miss and it meets one near-tie. `make wb-sweep-200` passes
  (Anticosti-ACQ top-level verification, section 10.2).
- The tie tests reach ties of nonzero powers only in jobs of one block, and
  their cell tie is not exact by construction, so a change of rounding can
  break it (Anticosti-ACQ top-level verification, section 3.3).
- A code or data transform more than about 27 dB from the model is counted
  as a correlation, because the checker names a transform by its input
  (Anticosti-ACQ top-level verification, section 3).
- `make pnr` fails. The `store` top (wideband store at 800 points) misses
  setup at WC by 19.4 ps after global routing, from `wr_re` through the
  write rounding's clip test to `clip_sticky`, and the `detect` top (1,000
  points) by 313.6 ps, from a lane block's output to `ctl_ready`. The
  detailed router of each was stopped by the out-of-memory handler at 13.3 GB
  and 17.4 GB with other layouts beside it. The `transform` and `p16` tops
  were not run to the end, and the transform's Winograd core block was not
  run. Their blocks that ran pass (Anticosti-ACQ implementation and sign-off,
  section 4.5).
- The wideband units are laid out only through the wideband store at 800
  points and the sixteen-point and two-point kernels, and `aq_top` only in
  partitions, so a path between units is timed only before placement
  (Anticosti-ACQ implementation and sign-off, sections 2 and 4.2).
- A front-end reset sampled at the edge right after a block's last sample
  drops that block, and the restart keeps its epoch (interface specification,
  section 10, and Anticosti-ACQ design review, case 33).
- `make long`, `make wb-sweep-200` and the gate-level runs have not been
  run since every multiplier became two-stage, because each takes hours, so
  their figures are of the earlier RTL (Anticosti-ACQ implementation and
  sign-off, sections 2 and 3).
- The first tests of five mutant survivors appear in no commit, because rows
  9 to 23 were committed with their first results, and rows 1 to 8 cannot be
  redrawn from the committed RTL (Mutation tests, section 3.3).
- A held exponent sum on a first pass that writes only -1 would not set the
  saturation flag, because that pass has the bit count of zeros. The ports
  cannot reach it (Anticosti-ACQ design review, case 20).
- Only `registers`, `basic`, `wb_registers` and `wb_basic` have run at gate
  level, because a netlist model takes about half an hour to build and runs
  at most about 1,000 cycles per second (Anticosti-ACQ implementation and
  sign-off, section 3.1).
- A probe of `basic` on an earlier netlist gave a wrong record, and its
  likely cause, fixed since, was not confirmed (Anticosti-ACQ implementation
  and sign-off, section 3.4).
- The transform monitor is not bound at gate level, because the netlist has
  no RTL hierarchy, so the transform checks run on the RTL only
  (Anticosti-ACQ implementation and sign-off, section 3.3).
- The 8-point pass with shift 0 (`cp_xf_p8_shift_zero`) is hit only in the
  transform testbench, because no top-level input found gives the bit length
  it needs (Anticosti-ACQ top-level verification, section 7).
- The detection sweeps are not in `make ci`, because they would take it past
  its time on two cores, so CI does not check the detection rate on each
  landing (Anticosti-ACQ implementation and sign-off, section 5).
- The flat sizes that decide how each unit is laid out are from syntheses of
  earlier RTL, most of them before the two-stage multipliers (Anticosti-ACQ
  implementation and sign-off, section 4.2).
