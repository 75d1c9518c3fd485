# Anticosti-ACQ

Anticosti-ACQ is an FFT-based GNSS acquisition engine in SystemVerilog. A job
searches every code phase of one-millisecond blocks over 42 Doppler cells
(plus and minus 10 kHz at 500 Hz spacing), integrates power noncoherently over
up to T blocks, and writes one result record over AXI4. The transform runs at
the native block length, 5,000 points (narrowband build, 8 x 625) or 20,000
points (wideband build, 32 x 625), as a Good-Thomas transform of radix-5 and
power-of-two Winograd passes in block floating point.

## Status

This revision has every feature listed under Features and specified in
`doc/interface.rst`, in both builds, and no known data corruption or hang.
It is not a release. A release also needs a passing `make pnr` on every
unit, whole or through partitions that together hold all of its logic, and
the layout does not yet have that: some partitions fail or have no routed
result, and some logic is in no partition (see Layout and Known issues).
The table below sums up the present closure figures, each with the make
target that measured it.

| Area | Figure | Make target |
| --- | --- | --- |
| Tests | every entry of `make ci` passes, apart from the known failure `top_clip_reuse` | `make ci` |
| Transform | 88.75 dB and 86.74 dB SQNR, 5,374 and 26,150 cycles, at 5,000 and 20,000 points | `make ci` |
| Search time, narrowband | 240,315 to 245,223 cycles per code per block for T = 1 to 17, and 265,114 for T = 64 | `make ci`, `make long` |
| Detection, 200 scenarios at 40 dB-Hz | 99.50 % in both builds | `make nb-sweep-200`, `make wb-sweep-200` |
| Coverage | 98.8 % of lines, 98.8 % of branches, 89 of 96 cover points hit, 7 excluded | entries `coverage` and `cover_points` of `make ci` |
| Mutants | 30 of 30 killed | entries `mutants.1` to `mutants.4` and `mutants` of `make ci`, `make mutants` |
| Synthesis at 600 MHz, before placement | +30.8 ps (narrowband) and +113.6 ps (wideband) worst setup slack | `make synth`, `make synth SYN_BUILD=wb` |
| Layout at 600 MHz | with the present constraints the host, detect cell sum, detect merge, detect lane (with its 56 macros), wideband two-point kernel, radix-5 Winograd core, sequencer, replica carrier lane, detect top-K list and store product lane pass; with earlier constraints 3 more partitions passed (detect result, twiddle multiplier, eight-point kernel), and the capture failed setup by 41.6 ps and hold by 293.2 ps after global routing; the whole replica, sixteen-point kernel and the hierarchical transform, store and detect have no routed result (see Layout and Known issues) | `make pnr` |
| Gate level | reset from X passes on both netlists, `registers` and `basic` pass on the narrowband netlist, and `wb_registers` and `wb_basic` on the wideband netlist | `make gate-reset`, `make gate-top`, with `GATE_BUILD=wb` for the wideband netlist |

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

The repository holds the folders below.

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
(Yosys with `read_slang`, no latch, asynchronous reset, loop, undriven or
multiply driven net), and every test of `dv/testlist.txt` but the long runs
named below (unit and top-level testbenches, the proofs and coverage), and
it ends with the line
`N passed, N failed`. `.ci/run` checks and installs the tools and then calls
`make ci`. `make lint`, `make elab`, `make test`, `make coverage` and
`make formal` run the parts, and `make mutants` runs the mutant entries
(`mutants.1` to `mutants.4`, four parts of the mutant table, and `mutants`,
their verdict, described in Mutation tests). Three targets run outside
`make ci`, because `make ci` would otherwise take far longer than its time
on two cores: `make long` (the narrowband T = 64 speed run
`top_speed_long`, the wideband T = 15 run `top_wb_t15` and the wideband
sweep of 40 trials `top_wb_sweep`), and `make nb-sweep-200` and
`make wb-sweep-200` (the narrowband and wideband detection sweeps).
Every entry of these targets and of `make mutants` has run on the present
RTL. `top_wb_sweep` fails as listed in Known issues, and the others pass.

`dv/run_tests.py` runs as many entries at once as there are usable cores
(`nproc`, or `JOBS=N`), in list order, so the longest entries are listed
first, and prints the wall time and processor time of each entry and of the
whole run. Every simulation runs once, with assertions on. The top-level
tests share one model per build, which the entries `top_build_nb` and
`top_build_wb` compile with coverage into `build/models/top` before the tests
that wait for them. Coverage halves the simulation speed, so the sweeps and
the long runs (`make nb-sweep-200`, `make wb-sweep-200`, `make long`), whose
paths the other tests also take, run on models without coverage
(`top_build_nb_plain`, `top_build_wb_plain`), compiled at -O2. `make test` leaves the
coverage data of every other simulating entry in `build/coverage/data`, and
`make coverage` reports from that data and fails when it is missing. Two
entries at the end of the list run its parts: `coverage` checks the line and
branch figures, and `cover_points` lists the test plan's cover points with
their hits in each build. The narrowband sweep runs as four parts
(`top_sweep.1` to `top_sweep.4`) and a combining entry that checks all their
trials. A
listed known failure (`dv/known_failures.txt`) is reported as XFAIL on the
closing lines and does not fail the run.

`.ci/run` was last run in a clean clone on the eight-core machine, with
`CI=true` and an empty `HOME`. It took 27 minutes 4 seconds, and the
runner reported 1,623 s of wall time and 11,157 s of processor time in its
tests: 91 passed, none failed, and the known failure `top_clip_reuse`
failed as listed. The mutant verdict printed 30 of 30 killed, none waived,
and its four parts took 1,785 s of the processor time. It was not alone on
the machine. A layout with four threads ran beside it for the whole run,
so the time on eight free cores is not known.

The two-core time was measured with the mutant entries in the suite, in a
clean clone under `taskset -c 6,7` with `CI=true` and an empty `HOME`, while
a layout and other work ran on the other six cores: 92 minutes 54 seconds,
with 5,574 s of wall time and 11,045 s of processor time in the runner's
tests, 89 passed, none failed and the two known failures of that commit
(`top_clip_reuse` and `cover_points`) failing as listed. The four mutant
parts took 1,488 s of that processor time. That commit did not yet have
`transform_p8_shift` (2 s) or the count of the transform testbench in
`cover_points`.

`make -j3 wb-sweep-200` runs the wideband sweep over the 200 trials of the
requirement. The trials are drawn in five groups of 40, and the first group
is exactly the 40 trials of the test `wb_sweep`. The target runs 20
parts of one simulation each, as many at once as `-j` allows, with their logs
in `build/top/wb_sweep_long.K.log`, and then a combining run that fails when a
part left no trials or saved failures. On the model without coverage a part
of 8 trials took 364 to 397 CPU-seconds and a part of 12 took 568 to 677,
about 48 CPU-seconds per trial, so the 200 trials take about 2.7
CPU-hours. The last complete run took parts 1 and 3 to 10 on the model with
coverage, which gives the same records at about 1.5 times the time.

A new test is one line of `dv/testlist.txt`: a name and a command. A
top-level test takes the form

```
top_NAME   after:top_build_nb python3 dv/top/run_top_tests.py NAME --build-dir $AQ_BUILD/top/NAME --jobs 1
```

with `top_build_wb` for a wideband test. It then runs on the shared model,
and its simulations write their coverage data where `make coverage` reads
it. A long test goes near the top of the list. A new test that fails is
listed by its entry name in `dv/known_failures.txt` with the reason.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices
and Bitwuzla, Icarus Verilog, Python 3 with NumPy, GNU make, g++ and ccache.

## Measured results

Each figure names the entry of `dv/testlist.txt` or the make target that
measured it.

| Figure | Measured | Target | Test |
| --- | --- | --- | --- |
| Transform SQNR, 5,000 points, worst of 200 vectors | 88.75 dB | at least 70 dB | `transform_sqnr_5000` |
| Transform SQNR, 20,000 points, worst of 200 vectors | 86.74 dB | at least 70 dB | `transform_sqnr_20000` |
| Cycles per 5,000-point transform | 5,374 | at most 6,000 | `transform_sqnr_5000` |
| Cycles per 20,000-point transform | 26,150 | at most 27,500 | `transform_sqnr_20000` |
| Worst transform span in the engine, narrowband and wideband | 5,374 and 26,150 | at most 6,000 and 27,500 | `top_` entries of both builds |
| Search cycles per code per block, narrowband, T = 1 / 8 / 9 / 16 / 17 | 245,223 / 240,315 / 241,803 / 240,716 / 243,650 | at most 280,000 | `top_speed` |
| Search cycles per code per block, narrowband, T = 64 | 265,114 | at most 280,000 | `top_speed_long` in `make long` |
| Data and correlation transforms per job, narrowband T = 1, 8, 9, 16, 17, 64 and wideband T = 1, 4, 5, 15 | equal to the schedule in every job | schedule of `doc/sequencer.rst` | `top_speed`, `top_speed_long`, `top_wb_basic`, `top_wb_schedule`, `top_wb_t15` |
| Peak-cell agreement with the float64 model, 200 scenarios at 40 dB-Hz, narrowband | 99.50 % | at least 99 % | `top_sweep` in `make nb-sweep-200` |
| Worst peak-to-floor ratio error in the same sweep | 0.0080 dB | at most 0.1 dB | `top_sweep` in `make nb-sweep-200` |
| Peak-cell agreement, 200 scenarios at 40 dB-Hz, wideband | 99.50 % (one miss) | at least 99 % | `make wb-sweep-200` |
| Worst peak-to-floor ratio error in the same sweep | 0.0103 dB | at most 0.1 dB | `make wb-sweep-200` |
| Model's gap and resolution at each miss, narrowband and wideband | 0.00187 dB against 0.00068 dB rms, 0.00028 dB against 0.00063 dB rms, both near-ties | none | `top_sweep.4` with `top_sweep`, `make wb-sweep-200` |
| Bank-conflict freedom of every pass type, 8 x 25, 8 x 125, 32 x 25 | proved, k-induction | proof | `formal_transform` |
| Ordered, exactly-once job records (job intake unit, abstract neighbours) | proved, k-induction | proof | `formal_sequencer` |
| OK records of the top-level tests against the detect reference on the recorded correlation outputs | equal in every field | bit-exact | `top_` entries of `make ci`, both builds |
| Line and branch coverage of the RTL, whole design | 98.8 % and 98.8 % | 90 % | `coverage` |
| Lowest unit coverage (host lines, store branches) | 96.9 % and 96.6 % | 90 % | `coverage` |
| Cover points of the test plan hit in every build where they apply | 89 of 96, 7 excluded as unreachable | every point | `cover_points` |
| Mutants killed, 30 rows over every unit, half in control logic | 30 of 30, none waived | every row killed or waived, at most two waived | `mutants` of `make ci` |

The narrowband sweep misses one of 200 trials (PRN 30 of snapshot 3011, where
the record names cell 25 and the model cell 7), and the wideband sweep one of
its 200 (PRN 46 of snapshot 2000, cell 29 against the model's cell 40). The
sweeps follow every miss through the design's stages and print the model's
gap between the two positions and the resolution that the rounding of the
stored spectra and of the power word gives there. Both misses are near-ties,
with gaps below three times that resolution, and in both the carrier table's
phase rounding in the wipe-off moves the gap most. Section 9 of
`doc/verification_top.rst` gives the method and the figures. The narrowband
figures come from a rerun of the sweep part that holds snapshot 3011
(`top_sweep.4`, 838 CPU-seconds for its 48 trials).

Every OK record of the top-level tests is also compared bit for bit with
the detect reference, run on the correlation outputs that the transform
monitor records, beside the float64 comparison. Section 3.1 of
Anticosti-ACQ top-level verification gives the method.

The transform counts are checked in order, kind, epoch and offset
against a replay of the specified schedule. For S < T < 2S the plan's table
gives only an upper bound (102 data transforms at T = 17), and the design
does fewer (42) because it reuses tagged slots.

## Synthesis

`make synth` runs the stock OpenROAD flow on ASAP7 up to a timing report at the
slow corner, with the configuration and constraints in `syn/`. RAMs over 4,096
bits are mapped to the platform's RAM macros by the wrappers when `AQ_ASAP7` is
defined. `SYN_BUILD` selects the narrowband (`nb`, the default) or wideband
(`wb`) build, and the netlist and logs are left in `build/syn/aq_top_nb` or
`build/syn/aq_top_wb`. Synthesis is not part of `make ci`.

The figures below are from `make synth` and `make synth SYN_BUILD=wb` on the
full-size designs of the present RTL, before placement, with ideal clocks.
Paths from the reset ports are left out of the setup figures, because
placement buffers the reset nets. An earlier narrowband run missed 600 MHz by
2,096 ps, mostly on the detect lane index, the transform multipliers and the
store bank enables, and those paths were then pipelined or duplicated.

| Figure | Narrowband, `make synth` | Wideband, `make synth SYN_BUILD=wb` | Target |
| --- | --- | --- | --- |
| Standard cells | 374,790 | 387,007 | none |
| Macros | 405 (85 fakeram7_2048x39, 320 fakeregfile_128x64) | 413 (90 fakeram7_2048x39, 323 fakeregfile_128x64) | none |
| Area | 429,506 um2 (macros 377,780 um2) | 449,586 um2 (macros 395,557 um2) | none |
| Worst setup slack at 600 MHz | +30.8 ps | +113.6 ps | 0 ps or better |
| Setup TNS | 0 ps, no failing endpoint | 0 ps, no failing endpoint | 0 ps |
| Worst hold slack, fast corner, ideal clocks | -6.8 ps | -6.8 ps | repaired in layout |
| Synthesis run time and peak memory | 48 min, 2.0 GB | 52 min, 2.2 GB | none |

Run times are the wall-clock times of the flow's synthesis step on a shared
eight-core machine, each run on one core that it shared with other jobs. The
reset ports, left out above, have a worst setup slack of +61.4 ps
(narrowband) and +57.5 ps (wideband) before placement buffers their nets.

The worst narrowband path runs in lane 3 of the store's conjugate product,
from the read register `x_word` through the first stage of a multiplier to
its `low_product` register, and the next eleven endpoints are in the same
multipliers. The product lane alone meets the clock by +338.3 ps before
placement and by +290.3 ps after routing (Layout). Earlier narrowband runs
gave 373,164 cells and +144.3 ps before the registered snapshot read, and
374,682 cells and +120.5 ps with it but before the held exponent sum of the
transform. That change touched only the transform's sequencer, so the drop
to +30.8 ps comes from a different mapping of the unchanged store
multipliers, not from the new logic.

## Gate-level simulation

Two checks run on the netlist that `make synth` leaves, with behavioral
models of the two RAM macros in `syn/models`. Neither is part of `make ci`,
and both need `FLOW_HOME` and a finished `make synth` of the same build.
`GATE_BUILD` selects the build, as the table below gives.

| `GATE_BUILD` | Netlist from | Top-level tests (`GATE_TESTS`) | Reset register list (`GATE_REGISTERS`) | Output folder |
| --- | --- | --- | --- | --- |
| `nb` (default) | `make synth` | `registers`, `basic` | `dv/gate/reset_registers.txt` | `build/gate` |
| `wb` | `make synth SYN_BUILD=wb` | `wb_registers`, `wb_basic` | `dv/gate/reset_registers.txt` | `build/gate_wb` |

`make gate-top` fails a test of the other build before it reads the
netlist. A netlist of the wrong build also fails `registers` and
`wb_registers`, which read the build register.

The next table gives the last run of each check. Both netlists are those of
the Synthesis section, made from the present RTL (374,790 standard cells and
405 macros narrowband, 387,007 and 413 wideband).

| Check | Target | Simulator and cells | Result | Run time | Peak memory |
| --- | --- | --- | --- | --- | --- |
| Reset from X, narrowband | `make gate-reset` | Icarus Verilog, the flow's ASAP7 Verilog cell models | pass, 2,337 checks, none unknown | 2.6 min (compile 89 s, run 61 s) | 4.2 GB |
| Top-level test `registers` | `make gate-top GATE_TESTS="registers basic"` | Verilator, flat netlist of Liberty functions | pass, 495 cycles | 29 min (netlist rewrite 178 s, model build 1,543 s, run 2 s) | 5.1 GB |
| Top-level test `basic` | the same run | Verilator, flat netlist of Liberty functions | pass, one job from descriptor to record, 261,976 cycles | 742 s (model of the run above) | 0.03 GB |
| Reset from X, wideband | `make gate-reset GATE_BUILD=wb` | Icarus Verilog, the flow's ASAP7 Verilog cell models | pass, 2,333 checks, none unknown | 2.4 min (compile 78 s, run 60 s) | 4.4 GB |
| Top-level test `wb_registers` | `make gate-top GATE_BUILD=wb` | Verilator, flat netlist of Liberty functions | pass, 495 cycles | 33 min (netlist rewrite 178 s, model build 1,823 s, run 2 s) | 5.6 GB |
| Top-level test `wb_basic` | the same run | Verilator, flat netlist of Liberty functions | pass, one job from descriptor to record, 1,251,581 cycles | 37 min (model of the run above) | 0.03 GB |

Both narrowband tests ran in one `make gate-top` of 41 minutes and both
wideband tests in one `make gate-top GATE_BUILD=wb` of 71 minutes, in which
the second test used the model built for the first. The records of `basic`
and `wb_basic` match the float64 model in every field but the power
mantissas, which differ by at most 0.0036 dB. On the shared machine the
narrowband model simulated 353 cycles per second and the wideband model 558,
where an earlier, less loaded run of the narrowband model gave 1,042. Run
times are wall-clock times on the shared machine described under Synthesis,
with two cores allowed. Peak memory is the largest resident set of one
process, from `/usr/bin/time -v` and from sampling every 2 s.

The reset check starts every flip-flop and macro output at X, holds the inputs
idle, and releases `rst_n` after 16 clocks and `fe_rst_n` after 4 front-end
clocks. It then requires every output port of `aq_top` to be known at the
release and over the next 64 clocks, and the flip-flops of the control
registers in `dv/gate/reset_registers.txt` to be known at the release and at
the end. The list holds 29 registers of the sequencer, the host fetch,
record and register units, the capture writer and packer, and the transform
sequencer, and a listed name that matches no flip-flop fails the check. The
registers have the same names in both builds and come to 96 flip-flops in the
narrowband netlist and 94 in the wideband netlist, whose packer fill count is
two bits narrower. On copies of the testbench with one output
(`m_axi_arvalid`) or one state bit (`u_sequencer.u_job.state[2]`) forced to
X, the check failed on the narrowband netlist as it should. On the wideband
netlist a copy with that state bit forced to X and a copy of the list with
one name that matches no flip-flop failed together in one run, with the
name reported and 338 of 2,333 checks unknown, among them three bits of the
job state and the write address and write data outputs.

`make gate-top` runs the top-level tests of `GATE_TESTS` on the netlist with
the testbench of the RTL tests. The transform monitor and the bound checkers
are left out, because they bind into RTL hierarchy that the netlist no longer
has. The records are still compared with the float64 model, and the memory traffic, register port and interrupt checks
stay on. The transform SQNR, span and schedule checks do not run at gate
level, and a test that waits on the transform monitor (`WAITXF`) fails there.
In `basic` the record names cell 27 and code phase index 1,235, as the model
does. In `wb_basic` the record names cell 27 and code phase index 4,938, as
the model does. `GATE_WALL_LIMIT` sets the wall-clock limit of each
simulation (4 hours by default).

Verilator does not get through the flow's Verilog cell models, which make the
netlist hundreds of thousands of instances of small modules. A build with
them was still in module inlining after 90 minutes. `make gate-top`
therefore has Yosys rewrite the netlist first, in the model folder
(`tb_nb_gate` or `tb_wb_gate` under `build/models/top`):

1. The Liberty files that synthesis maps to (the ASAP7 RVT files of the
   slow corner in the flow's platform folder) are read with their cell
   functions.
2. Every cell of the netlist is replaced by its Liberty function, and the
   netlist is flattened into one module of gates and flip-flops. A cell left
   without a function fails the step.
3. `opt_clean -purge` removes what drives nothing, which is the inverted
   state that each flip-flop's Liberty view also declares, and the names of
   the cell pins.
4. The module is written as assignments and always blocks, with the macros
   left as instances of the models in `syn/models`.

No cell function is changed, and the Verilog cell models are not used. The
step gives one flip-flop for each DFFHQx4 cell of the netlist, as the table
below gives.

| Netlist | Flip-flops | Assignments | Processor time | Peak memory |
| --- | --- | --- | --- | --- |
| Narrowband | 51,527 | 892,102 | 189 s | 4.2 GB |
| Wideband | 51,124 | 980,140 | 177 s | 4.2 GB |

Verilator then writes the model as 197 C++ files (179 MB) in 408 s and
5.0 GB, and the files are compiled with two processes in 1,087 s, at -O1
for the code of each cycle and -O0 for the start-up code. By default
Verilator joins its C++ files into one file per build job, and an earlier
build with one job did not finish the compile of its single file of 92 MB.
`make gate-top` therefore passes `--output-groups 0`, so that every file is
compiled on its own. `GATE_BUILD_JOBS` sets Verilator's threads and compiler
processes (2 by default). The wideband model came to 224 files (204 MB),
written in 458 s and 5.3 GB and compiled with two processes in 1,840 s,
while other jobs held the load average of the machine near 14.

A probe run of `basic` on the netlist of an earlier RTL gave a wrong record
(cell 0 and exponent 26 against the model's cell 27 and exponent 12). That
RTL predates the unsigned index of the spectrum store's shift views, without
which synthesis leaves the read settings of negative shifts undefined while
Verilator simulates them as intended. This is the likely cause, but it was
not confirmed. The RTL of that netlist with the ASAP7 RAM wrappers and the
macro models in place of the behavioral RAMs passed `registers` and `basic`
in Verilator. The present RTL, built the same way with the bound checkers
(the files of `rtl/aq_rtl.f` and `dv/aq_chk.f`, the ASAP7 wrappers, the macro
models and `AQ_ASAP7` defined, given to `dv/top/run_top_tests.py` through
`--standin`), passed `registers`, `basic` and `wb_basic`.

## Layout

`make pnr` takes one partition through the stock OpenROAD flow on ASAP7 to a
routed layout, with the configuration `syn/config.mk` and the constraints
`syn/constraints.sdc` that `make synth` uses. The variables of `make synth`
select the partition, for example a unit through its flat-port shell in
`rtl/lint`:

```
make pnr SYN_TOP=aq_sequencer_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0"
```

The flow runs under `build/pnr/<top>` (`PNR_WORK` moves it). The script
`syn/pnr_report.tcl` then loads the final database with the extracted
parasitics and prints the figures below, and `make pnr` fails unless it ends
with a pass. `make pnr-report` repeats the check on a finished run. A run
passes only if every condition below holds, and a missing report, section or
figure is a failure.

| Check | Pass condition |
| --- | --- |
| Routing | every signal net with two or more pins has a route |
| Router DRC | zero violations in the last router iteration and in `5_route_drc.rpt` |
| Setup and hold, WC and BC | worst slack 0 ps or better, with propagated clocks and extracted parasitics |
| Clocks | clk at 1,666 ps (600 MHz), fe_clk at 200,000 ps (5 MHz) or, in the wideband build, 50,000 ps (20 MHz) |
| Port delays | every connected port that is not tied to a constant starts or ends a setup path and a hold path, from its own minimum and maximum delay |
| Clock crossings | where fe_clk exists, every crossing bound of the constraints finds at least one register |

The macros of a partition are placed by `syn/macro_place.tcl`, which the
flow runs just before its own macro placer. The macros stand in columns of
back-to-back pairs, one in R0 and one in MY, so that the pin edge of every
macro faces a channel, and each column holds as many tiers as the core height
allows. The spare width and height are shared evenly among the channels and
the gaps between tiers, the core edges included. The script stops with an
error when a channel would be narrower than the two halos plus one vertical
routing track for each pin that faces it. Every macro is fixed, so the
flow's own placer finds nothing to place and skips. A partition without
macros does not run the script.

Layout is not part of `make ci`. A layout of 60,000 cells needs about 18 GB,
so the design is laid out in partitions of up to about 50,000 cells. A
partition is a unit through its flat-port shell, possibly at reduced
parameters, or one of a unit's own sub-modules, which has flat ports and the
narrowband parameters by default. The counts below come from `make synth`
with `SYN_FLIST=syn/aq_syn_units.f` and the top and parameters shown, before
placement and with ideal clocks. Every row was run on the present RTL and
constraints, so the store and the detect result have the port budgets given
under Port budgets of partitions.

| Unit or sub-module | Top and parameters | Standard cells | Macros | Worst setup slack |
| --- | --- | --- | --- | --- |
| Capture, with the fe_clk side | `aq_capture_flat`, `WIDEBAND=0` | 13,518 | 40 | +535.7 ps |
| Replica | `aq_replica_flat`, `WIDEBAND=0` | 38,489 | 0 | +280.1 ps |
| Replica carrier lane | `aq_replica_carrier` | 2,974 | 0 | +295.6 ps |
| Transform | `aq_transform_flat`, `N1=8 R5_DIGITS=4` | 122,955 | 40 | +674.7 ps |
| Transform | `aq_transform_flat`, `N1=8 R5_DIGITS=2` | 154,368 | 0 | +676.9 ps |
| Radix-5 kernel | `aq_xf_r5`, `N2=25` | 75,795 | 0 | +793.7 ps |
| Radix-5 twiddle multiplier | `aq_xf_cmul` | 12,537 | 0 | +323.2 ps |
| Radix-5 Winograd core | `aq_xf_wino5` | 18,301 | 0 | +299.5 ps |
| Eight-point kernel | `aq_xf_p8` | 21,627 | 0 | +738.3 ps |
| Spectrum store | `aq_spectrum_store_flat`, `WIDEBAND=0` | 83,241 | 45 | +251.6 ps |
| Spectrum store | `aq_spectrum_store_flat`, `WIDEBAND=0 R5_DIGITS=2` | 106,340 | 5 | +78.0 ps |
| Spectrum store | `aq_spectrum_store_flat`, `WIDEBAND=1 R5_DIGITS=2` | 58,147 | 10 | +188.3 ps |
| Store product lane | `aq_store_cmul`, `LEFT_MAX=16 AMOUNT_W=5` | 8,613 | 0 | +338.3 ps |
| Detect | `aq_detect_flat`, `WIDEBAND=0` | 104,975 | 280 | +558.4 ps |
| Detect | `aq_detect_flat`, `WIDEBAND=1 R5_DIGITS=2` | 59,117 | 10 | +454.8 ps |
| Detect lane | `aq_detect_lane` | 9,702 | 56 | +125.8 ps |
| Detect top-K list | `aq_detect_topk` | 6,041 | 0 | +571.0 ps |
| Detect cell sum | `aq_detect_cell_sum` | 1,267 | 0 | +739.9 ps |
| Detect merge | `aq_detect_merge` | 19,419 | 0 | +661.9 ps |
| Detect result | `aq_detect_result` | 9,748 | 0 | +163.7 ps |
| Sequencer | `aq_sequencer_flat`, `WIDEBAND=0` | 11,533 | 0 | +155.4 ps |
| Host | `aq_host_flat`, `WIDEBAND=0` | 8,627 | 0 | +46.6 ps |

Fewer transform points do not make a unit smaller. An array of 4,096 bits
or less is built from flip-flops instead of a macro, so the store at 200
points has more cells than at 5,000. The radix-5 kernel alone has 75,795
cells at its shortest length, and the wideband detect still has 59,117. The
transform and detect are therefore split at their sub-modules. The replica
and the store are represented by one of the five identical lanes of their
own sub-modules, the carrier lane and the conjugate product, because the
whole replica (38,489 cells) and the smallest store whose banks are all
macros (the wideband build at 800 points, 58,147 cells) would each take
longer than the other partitions together.

Each partition, its reason and the state of its layout are listed below.

| Partition | Top and parameters | Why | Layout |
| --- | --- | --- | --- |
| Sequencer | `aq_sequencer_flat`, `WIDEBAND=0` | whole unit | pass, present constraints (second run) |
| Host | `aq_host_flat`, `WIDEBAND=0` | whole unit, with the AXI ports | pass, present constraints |
| Capture | `aq_capture_flat`, `WIDEBAND=0` | whole unit with its 40 snapshot macros, the only partition with fe_clk and the clock crossings | fails, three runs, the third on the registered read path with setup -41.6 ps and hold -293.2 ps after global routing with earlier constraints; clock tree synthesis on its placement with the present constraints meets setup and hold (see below), and it has not been laid out again |
| Replica carrier lane | `aq_replica_carrier` | one of five carrier NCO and wipe-off lanes | pass, present constraints (second run) |
| Transform twiddle multiplier | `aq_xf_cmul` | one of the four identical multipliers of the radix-5 kernel | pass |
| Transform eight-point kernel | `aq_xf_p8` | the narrowband power-of-two kernel | pass |
| Transform Winograd core | `aq_xf_wino5` | the rest of the radix-5 kernel's arithmetic | passes, second run, with the present constraints (the first failed hold at BC by 1.4 ps) |
| Transform two-point kernel | `aq_xf_p2` | the two twiddled radix-2 butterflies of the wideband 32-point pass | pass, present constraints |
| Transform sixteen-point kernel | `aq_xf_p16` | the split-radix 16-point kernel of the wideband build | not run |
| Store product lane | `aq_store_cmul`, `LEFT_MAX=16 AMOUNT_W=5` | one of five conjugate multipliers, with the parameters of the store | pass, present constraints (second run) |
| Detect lane | `aq_detect_lane` | one of five lanes, at full size with seven accumulator slots of 1,000 words | passes, second run, alone on the machine (the first was stopped in detailed routing) |
| Detect merge | `aq_detect_merge` | whole sub-module | pass, present constraints |
| Detect result | `aq_detect_result` | whole sub-module | pass |
| Detect top-K list | `aq_detect_topk` | one of five lists | pass, present constraints (second run) |
| Detect cell sum | `aq_detect_cell_sum` | whole sub-module | pass, present constraints |

Some logic is in no partition, because it shares a module with a larger
sub-module or was not run: the transform's own sequencer, address generator,
bank crossbar, banks and maximum tracker, the rounding and twiddle lookup of
the kernels and the Winograd core, the replica's word fetch, code generators
and beat control, the store's banks, settings table, narrowing and scan, and
the merge, job state, exponent table and context registers of `aq_detect`.

### Hard blocks

`PNR_BLOCKS` lays out a unit whole, with some of its sub-modules as hard
macros, through the flow's hierarchical mode (`BLOCKS`). `make pnr` first
lays out each named sub-module once, alone and flat, in the run
`<top>_<block>` under `build/pnr/<top>`, with the port budgets of its own
partition and with its default parameters or those that `syn/config.mk`
gives it (`SYN_BLOCK_PARAMS`). Each block run ends with an abstract, a LEF
view and a Liberty timing model per corner. The top is then synthesized with
every instance of a block left unelaborated, and `syn/synth_blocks.tcl`
stops the synthesis unless each instance has exactly the parameters that the
block was built with. The top sees a block only through its timing model, so
the paths inside a block are checked in the block's own run alone.
`syn/pnr_report.tcl` therefore checks every block run and then the top, where
it also requires an instance of each block and a timing model at each
corner, and `make pnr` passes only if all of them pass.

A block keeps its wiring and power grid at M5 and below
(`syn/pdn_block.tcl`), and its top straps M6 across it
(`syn/pdn_parent.tcl`). In a top with blocks the flow's own macro placer
places the blocks and the RAM macros, because `syn/macro_place.tcl` needs the
pins of every macro on one vertical edge and the pin placer puts a block's
pins on all four sides. The flow takes one level of blocks. A block is laid
out flat, and the platform's power grids have one level for a block and one
for its parent. The transform therefore has the four twiddle multipliers of
the radix-5 kernel and the eight-point kernel as blocks, with the rest of
the radix-5 kernel in the top, and the radix-5 kernel with its multipliers
as blocks is a partition of its own.

The commands for the three units and the radix-5 kernel are given below.
Each builds its own blocks before its top, and they can run in any order.

```
make pnr SYN_TOP=aq_spectrum_store_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0" \
         PNR_BLOCKS=aq_store_cmul
make pnr SYN_TOP=aq_detect_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="WIDEBAND=0" \
         PNR_BLOCKS="aq_detect_lane aq_detect_topk"
make pnr SYN_TOP=aq_transform_flat SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS="N1=8 R5_DIGITS=4" \
         PNR_BLOCKS="aq_xf_cmul aq_xf_p8"
make pnr SYN_TOP=aq_xf_r5 SYN_FLIST=syn/aq_syn_units.f SYN_PARAMS= PNR_BLOCKS=aq_xf_cmul
```

No hierarchical layout has been run. The synthesis of each unit's top with
its blocks has been run (the flow's `synth` target with the variables of
`make pnr`), on abstracts taken from the blocks' pin placement instead of a
routed layout, and gave the figures below before placement, with ideal
clocks. Every instance of a block was found and kept, and the setup slack
includes the paths into and out of the blocks through their models.

The first table gives the top of each unit, with the blocks left out. The
flat counts are those of the table under Layout, on the same RTL.

| Top | Standard cells | Macros | Worst setup slack | Flat standard cells |
| --- | --- | --- | --- | --- |
| `aq_spectrum_store_flat`, `WIDEBAND=0` | 42,321 | 45 RAM macros and 5 blocks | +197.5 ps | 83,241 |
| `aq_detect_flat`, `WIDEBAND=0` | 29,752 | 10 blocks | +441.9 ps | 104,975 |
| `aq_transform_flat`, `N1=8 R5_DIGITS=4` | 53,307 | 40 RAM macros and 5 blocks | +594.7 ps | 122,955 |
| `aq_xf_r5` (625 points) | 33,257 | 4 blocks | +594.7 ps | not run at this length |

The second table gives the blocks, each laid out once for all its instances.

| Block | Instances | Standard cells | Macros |
| --- | --- | --- | --- |
| `aq_store_cmul`, `LEFT_MAX=16 AMOUNT_W=5` | 5 in the store | 8,613 | 0 |
| `aq_detect_lane` | 5 in the detect | 9,702 | 56 |
| `aq_detect_topk` | 5 in the detect | 6,041 | 0 |
| `aq_xf_cmul` | 4 in the transform or the radix-5 kernel | 12,537 | 0 |
| `aq_xf_p8` | 1 in the transform | 21,627 | 0 |

With their blocks the store comes to 85,386 standard cells against 83,241
flat, the detect to 108,467 against 104,975 and the transform to 125,082
against 122,955, so each unit is within 4 % of its flat count.

The floorplan of the detect top was started on the same abstracts, on one
core (`NUM_CORES=1`). Its die came to 773.7 um square, and the flow's macro
placer was stopped after 3.5 minutes on the 10 blocks, because it was using
more than the one core it was given.

### Port budgets of partitions

A partition sees its neighbours only through the port budgets of the
constraints, 40 % of the cycle on each side by default. The store alone
fails with these budgets on the path from the port `cmd_read_slot` through
the settings table to the port `cmd_src_exp`, which leaves 333 ps for the
table. In `aq_top` this path is real, but it starts at the sequencer's
read-field registers and ends at the transform's exponent register, after
only the sequencer's source mux. The
constraints therefore give the store's read fields 10 % and its read
settings 25 % of the cycle, and with those budgets the full-size store meets
the clock before placement (+251.6 ps above). The threshold ratio of
`aq_detect_result` comes straight from a register of `aq_detect` and gets
10 % for the same reason, and so do the operands and shift amount of the
store's product lane (`aq_store_cmul`), which come from the store's read
registers. Each override names its reason in
`syn/constraints.sdc`. The whole path across the sequencer, store and
transform is timed only by `make synth` on `aq_top`, before placement,
because `aq_top` has no layout.

The budgets count from the clock edge at the neighbours' registers, which
sit behind a clock tree as deep as the partition's own. While clocks are
ideal, the engine-domain ports are timed against a virtual clock `clk_io`
with the period of `clk`. After clock tree synthesis the hook
`syn/cts_io_latency.tcl` sets the same budgets again (both read them from
`syn/port_delays.tcl`), now counted from the arrival of `clk` at the
partition's median register clock pin (`-reference_pin`). OpenSTA takes that
arrival from the built tree at each corner and for early and late paths
alike, so setup and hold at WC and BC each see the port clock where the
partition's own registers see theirs. The hook then runs the timing repair
that the flow would otherwise have run before the budgets were known
(`SKIP_CTS_REPAIR_TIMING`). The flow log prints the pin and its arrival as
`io latency:`. The period of `clk` is unchanged.

The minimum delays make one contract across a partition boundary: an output
holds its value for 50 ps after the edge, and an input is taken to change
no sooner than 50 ps after it. Hold is repaired with a margin of 60 ps
(`HOLD_SLACK_MARGIN`), because the extracted parasitics after routing took
up to 31 ps from output paths that the repair had left at +30 ps on its
estimates. Every output driven straight from a register needs hold buffers
for that, which in a small partition is more than the repair's default cap
of 20 % of the instances, so the hook raises the cap to 60 %.

An earlier form of the hook set a source latency on `clk_io` instead, the
latest median arrival for setup and the earliest for hold. OpenSTA applies
the late value to every late clock and the early one to every early clock,
whatever the corner, so the difference between the WC and BC trees (303 ps
in the capture) landed on every port path. The capture's port-to-port setup
failure in the run below came from that, and so did part of its hold
failures on outputs.
The Winograd core and the first cell sum run had that form as well.

The partitions laid out before either form (sequencer, host, detect
result, top-K list, twiddle multiplier, eight-point kernel, carrier lane and
store product lane) were timed from the ideal edge with no clock latency on
the ports, and their figures below are of those runs. Those laid out again
with the present constraints are in the second table of Results, and the
others have not been rerun.

### Results

The figures below are printed by `make pnr` for each partition whose run has
finished. Slacks are the worst slack and the total negative slack with
propagated clocks and extracted parasitics. The first table gives the runs
with the present constraints, whose port budgets count from the median
register pin (Port budgets of partitions) and whose hold repair aims 60 ps
past zero. All are of the present RTL.

| Figure | Host | Detect cell sum | Detect merge | Wideband two-point kernel | Radix-5 Winograd core | Detect lane |
| --- | --- | --- | --- | --- | --- | --- |
| Top and parameters | `aq_host_flat`, `WIDEBAND=0` | `aq_detect_cell_sum` | `aq_detect_merge` | `aq_xf_p2` | `aq_xf_wino5` | `aq_detect_lane` |
| Result | pass | pass | pass | pass | pass | pass |
| Port reference pin, arrival late and early | 191.9 ps, 111.8 ps | 133.9 ps, 67.0 ps | 244.0 ps, 147.1 ps | 253.4 ps, 158.4 ps | 229.8 ps, 136.3 ps | 450.6 ps, 291.6 ps |
| Hold buffers after clock tree synthesis | 1,992 | 511 | 2,960 | 4,677 | 3,306 | 2,564 |
| Standard cells | 10,776 | 1,990 | 24,097 | 29,828 | 21,684 | 19,325 |
| Macros | 0 | 0 | 0 | 0 | 0 | 56 |
| Area, cells and macros | 1,386 um2 | 298 um2 | 3,292 um2 | 4,151 um2 | 3,120 um2 | 17,589 um2 |
| Die area | 3,424 um2 | 811 um2 | 7,794 um2 | 10,134 um2 | 7,671 um2 | 44,045 um2 |
| Setup at WC, worst and TNS | +62.1 ps, 0.0 ps | +595.3 ps, 0.0 ps | +332.4 ps, 0.0 ps | +525.1 ps, 0.0 ps | +257.0 ps, 0.0 ps | +25.8 ps, 0.0 ps |
| Setup at BC, worst and TNS | +209.9 ps, 0.0 ps | +816.5 ps, 0.0 ps | +627.3 ps, 0.0 ps | +804.5 ps, 0.0 ps | +655.8 ps, 0.0 ps | +530.1 ps, 0.0 ps |
| Hold at WC, worst and TNS | +71.8 ps, 0.0 ps | +70.3 ps, 0.0 ps | +68.4 ps, 0.0 ps | +83.6 ps, 0.0 ps | +75.0 ps, 0.0 ps | +71.3 ps, 0.0 ps |
| Hold at BC, worst and TNS | +55.4 ps, 0.0 ps | +57.2 ps, 0.0 ps | +56.7 ps, 0.0 ps | +53.8 ps, 0.0 ps | +52.5 ps, 0.0 ps | +37.8 ps, 0.0 ps |
| Routed nets | 11,230 of 11,230 | 2,128 of 2,128 | 26,014 of 26,014 | 29,843 of 29,843 | 21,743 of 21,743 | 21,004 of 21,004 |
| Router DRC violations | 0 | 0 | 0 | 0 | 0 | 0 |
| Ports with both delays | 951 (60 constant, 22 unconnected, 0 untimed) | 197 (0 constant, 0 unconnected, 0 untimed) | 2,282 (0 constant, 0 unconnected, 0 untimed) | 342 (0 constant, 0 unconnected, 0 untimed) | 470 (10 constant, 0 unconnected, 0 untimed) | 117 (0 constant, 0 unconnected, 0 untimed) |
| Run time and peak memory | 31 min, 4.4 GB, `PNR_CORES=6` | 8 min, 2.2 GB, `PNR_CORES=5` | 82 min, 8.6 GB, `PNR_CORES=6` | 65 min, 9.9 GB, `PNR_CORES=6` | 50 min, 7.4 GB, `PNR_CORES=4` | 74 min, 12.9 GB, `PNR_CORES=4` |

The second table gives the partitions that passed with earlier constraints
and were laid out again with the present ones.

| Figure | Replica carrier lane | Detect top-K list | Store product lane | Sequencer |
| --- | --- | --- | --- | --- |
| Top and parameters | `aq_replica_carrier` | `aq_detect_topk` | `aq_store_cmul`, `LEFT_MAX=16 AMOUNT_W=5` | `aq_sequencer_flat`, `WIDEBAND=0` |
| Result | pass | pass | pass | pass |
| Port reference pin, arrival late and early | 134.0 ps, 67.3 ps | 151.9 ps, 85.3 ps | 147.0 ps, 85.8 ps | 201.9 ps, 118.9 ps |
| Hold buffers after clock tree synthesis | 339 | 1,505 | 347 | 2,902 |
| Standard cells | 3,241 | 7,589 | 8,782 | 14,706 |
| Macros | 0 | 0 | 0 | 0 |
| Area, cells and macros | 379 um2 | 963 um2 | 1,103 um2 | 1,998 um2 |
| Die area | 1,136 um2 | 2,450 um2 | 3,114 um2 | 4,809 um2 |
| Setup at WC, worst and TNS | +129.6 ps, 0.0 ps | +466.5 ps, 0.0 ps | +166.7 ps, 0.0 ps | +91.2 ps, 0.0 ps |
| Setup at BC, worst and TNS | +592.8 ps, 0.0 ps | +752.5 ps, 0.0 ps | +870.9 ps, 0.0 ps | +220.1 ps, 0.0 ps |
| Hold at WC, worst and TNS | +82.3 ps, 0.0 ps | +79.0 ps, 0.0 ps | +104.2 ps, 0.0 ps | +80.3 ps, 0.0 ps |
| Hold at BC, worst and TNS | +58.3 ps, 0.0 ps | +55.0 ps, 0.0 ps | +58.3 ps, 0.0 ps | +54.6 ps, 0.0 ps |
| Routed nets | 3,363 of 3,363 | 7,587 of 7,587 | 8,824 of 8,824 | 15,048 of 15,048 |
| Router DRC violations | 0 | 0 | 0 | 0 |
| Ports with both delays | 177 (0 constant, 0 unconnected, 0 untimed) | 454 (0 constant, 0 unconnected, 0 untimed) | 110 (0 constant, 0 unconnected, 0 untimed) | 928 (7 constant, 0 unconnected, 0 untimed) |
| Run time and peak memory | 23 min, 2.4 GB, `PNR_CORES=4` | 25 min, 3.3 GB, `PNR_CORES=4` | 20 min, 3.7 GB, `PNR_CORES=4` | 40 min, 5.4 GB, `PNR_CORES=4` |

The hold buffers are most of the growth over the cell counts of synthesis.
Every port is now held for 50 ps plus the 60 ps margin against a clock that
arrives with the partition's own registers, so every register-driven output
and every short input path gets a chain of buffers. The earlier runs of the
cell sum gave +546.7 ps and +13.6 ps at BC hold with a `clk_io` source
latency and a 30 ps margin, and +644.8 ps and +10.0 ps at WC with no port
clock latency. The earlier host run is in the next table.

The tables below give the runs with earlier constraints. The sequencer, the
host, the detect result and the top-K list were timed from the ideal edge
with no clock latency on the ports, and the host run is of the RTL before
CAP_BLOCKS was widened to eight bits, which adds one flip-flop and one
register read bit to the host.

| Figure | Sequencer | Host, earlier run | Detect result |
| --- | --- | --- | --- |
| Result | pass | pass | pass |
| Standard cells | 12,352 | 9,354 | 9,825 |
| Macros | 0 | 0 | 0 |
| Area, cells and macros | 1,826 um2 | 1,286 um2 | 1,376 um2 |
| Die area | 4,809 um2 | 3,437 um2 | 3,818 um2 |
| Setup at WC, worst and TNS | +98.5 ps, 0.0 ps | +91.8 ps, 0.0 ps | +202.6 ps, 0.0 ps |
| Setup at BC, worst and TNS | +223.2 ps, 0.0 ps | +219.0 ps, 0.0 ps | +653.1 ps, 0.0 ps |
| Hold at WC, worst and TNS | +27.8 ps, 0.0 ps | +24.7 ps, 0.0 ps | +27.8 ps, 0.0 ps |
| Hold at BC, worst and TNS | +46.3 ps, 0.0 ps | +39.6 ps, 0.0 ps | +28.7 ps, 0.0 ps |
| Routed nets | 12,694 of 12,694 | 9,811 of 9,811 | 9,921 of 9,921 |
| Router DRC violations | 0 | 0 | 0 |
| Ports with both delays | 928 (7 constant, 0 unconnected, 0 untimed) | 950 (60 constant, 22 unconnected, 0 untimed) | 262 (0 constant, 0 unconnected, 0 untimed) |

The table goes on with the top-K list and the Winograd core. The Winograd
core was laid out with the `clk_io` source latency and a hold margin of
30 ps.

| Figure | Detect top-K list | Transform Winograd core |
| --- | --- | --- |
| Result | pass | fail, hold at BC |
| Port clock, late and early | ideal edge | `clk_io` latency, 229.8 ps, 137.4 ps |
| Standard cells | 6,163 | 21,444 |
| Macros | 0 | 0 |
| Area, cells and macros | 859 um2 | 3,102 um2 |
| Die area | 2,450 um2 | 7,671 um2 |
| Setup at WC, worst and TNS | +533.9 ps, 0.0 ps | +205.9 ps, 0.0 ps |
| Setup at BC, worst and TNS | +770.1 ps, 0.0 ps | +527.8 ps, 0.0 ps |
| Hold at WC, worst and TNS | +21.7 ps, 0.0 ps | +60.0 ps, 0.0 ps |
| Hold at BC, worst and TNS | +49.6 ps, 0.0 ps | -1.4 ps, -4.4 ps (5 endpoints) |
| Routed nets | 6,161 of 6,161 | 21,503 of 21,503 |
| Router DRC violations | 0 | 0 |
| Ports with both delays | 454 (0 constant, 0 unconnected, 0 untimed) | 470 (10 constant, 0 unconnected, 0 untimed) |
| Run time and peak memory | see below | 92 min, 7.6 GB, `PNR_CORES=4` |

The Winograd core failed hold at BC by 1.4 ps on five outputs driven
straight from registers (`out_re[19]` the worst), which the repair had left
at +30 ps on estimated parasitics. Its second run, with the present
constraints and the 60 ps hold margin, passes (first table).

The table goes on with the transform, replica and store partitions.

| Figure | Transform twiddle multiplier | Transform eight-point kernel | Replica carrier lane | Store product lane |
| --- | --- | --- | --- | --- |
| Result | pass | pass | pass | pass |
| Standard cells | 12,577 | 23,845 | 2,900 | 8,435 |
| Macros | 0 | 0 | 0 | 0 |
| Area, cells and macros | 1,803 um2 | 3,616 um2 | 354 um2 | 1,077 um2 |
| Die area | 4,950 um2 | 9,103 um2 | 1,136 um2 | 3,114 um2 |
| Setup at WC, worst and TNS | +307.5 ps, 0.0 ps | +458.4 ps, 0.0 ps | +116.8 ps, 0.0 ps | +290.3 ps, 0.0 ps |
| Setup at BC, worst and TNS | +681.0 ps, 0.0 ps | +732.4 ps, 0.0 ps | +582.7 ps, 0.0 ps | +869.8 ps, 0.0 ps |
| Hold at WC, worst and TNS | +30.5 ps, 0.0 ps | +55.6 ps, 0.0 ps | +15.2 ps, 0.0 ps | +44.2 ps, 0.0 ps |
| Hold at BC, worst and TNS | +30.8 ps, 0.0 ps | +23.6 ps, 0.0 ps | +30.1 ps, 0.0 ps | +33.1 ps, 0.0 ps |
| Routed nets | 12,615 of 12,615 | 23,982 of 23,982 | 3,022 of 3,022 | 8,477 of 8,477 |
| Router DRC violations | 0 | 0 | 0 | 0 |
| Ports with both delays | 158 (0 constant, 0 unconnected, 0 untimed) | 652 (0 constant, 0 unconnected, 0 untimed) | 177 (0 constant, 0 unconnected, 0 untimed) | 110 (0 constant, 0 unconnected, 0 untimed) |

The sequencer and host figures come from `make pnr-report` on their finished
`make pnr` runs, repeated after a fix to the port check of
`syn/pnr_report.tcl`. The other figures come from `make pnr` itself, on two
cores each (`PNR_CORES=2`) that other jobs shared, in 28 minutes (top-K list
and carrier lane), 47 minutes (detect result), 54 minutes (twiddle
multiplier), 61 minutes (store product lane) and 2 hours 15 minutes
(eight-point kernel, 7.9 GB at its peak in detailed routing). The eight-point
kernel and the twiddle multiplier passed on their second runs. Their first
runs were stopped in detailed routing, with 5,927 and 1,171 violations after
the first router iteration, to free cores for a CI measurement.

The capture and the detect lane, the partitions with macros, have no column,
because none of their `make pnr` runs (two cores each, `PNR_CORES=2`)
reached the final check. A first run of the capture, before
`syn/macro_place.tcl` existed, was stopped after more than an hour in the
flow's own macro placer. The figures below come from the
logs of those runs and from the flow's clock tree report `4_cts_final.rpt`,
with estimated parasitics and propagated clocks.

| Figure | Capture | Detect lane |
| --- | --- | --- |
| Macros, placement | 40 in 7 pairs of 3 tiers, channels of 35.7 um | 56 in 6 pairs of 5 tiers, channels of 13.3 um |
| Setup at WC, worst and TNS | -1,286.7 ps, -140,818 ps | +46.7 ps, 0.0 ps |
| Hold, worst over WC and BC | +0.1 ps | +0.1 ps |
| Clock latency on the worst skew path, register and macro | 513 ps and 881 ps | 530 ps and 358 ps |
| End of the run | stopped in the timing repair after global routing, at -964.5 ps with 504 failing endpoints | stopped in detailed routing at 20 % of the first iteration, with no violation and over 8 GB of memory |

The capture runs failed on paths from clk registers to output ports. Its 40
macros span most of the 589 um die, so the clock reaches them late, and the
tree adds six delay buffers ahead of the registers to match. An output port
leaves about 1,000 ps of the cycle, and on the worst path the clock reaches the
`read_row` register only after 1,032 ps. The snapshot read path to
`snap_rdata` then takes about 1,250 ps, through the multiplexer over the 20
macro rows. Hold repair after clock tree synthesis found 1,035 failing
endpoints and inserted 3,819 hold buffers. No other macro placement of the
capture has been run to the end.

Since those runs the snapshot read data are registered twice after the
macros. The row multiplexer is split into groups of four rows ahead of the
first register and the five groups ahead of the second, and each group has
its own copy of the row select, so `snap_rdata` leaves from a register and
no path runs from a macro output to a port of the capture. In `aq_top` the
replica's fetch takes the read data from that register. A snapshot read now
returns four clocks after its grant instead of two, and the fetch takes that
latency from its parameter `SNAP_LATENCY` (Capture and replica units,
sections 2.5 and 3.1). The first beat of a data transform leaves two clocks
later, which adds four or five cycles per code per block to the narrowband
search in `top_speed`, and the records that test writes are the same, word
for word, as before the change.

The read paths of the other macro wrappers were timed at synthesis in the
same way (`make synth` on `aq_detect_lane` and on `aq_spectrum_store_flat`
with `WIDEBAND=0`). There the row multiplexer of `aq_ram_1r1w_asap7` (detect
accumulators) and of `aq_ram_sp_asap7` (store banks) ends at a register
inside the partition, and no macro output reaches a port. The worst macro
read path is the row select of the store's slot banks, at +989.7 ps before
placement, and the detect accumulators' read path has +1,201.9 ps. The
transform banks, whose read data `aq_xf_bank_xbar` registers, and the
wideband replica's chip buffer were read in the RTL only, not timed. No
read register was added to these wrappers. The worst paths of the detect
lane run from its input ports to its first multiplier stage (+125.8 ps),
with no macro on them.

A third run of the capture (`make pnr`, `PNR_CORES=4`) took the registered
read path and the port clock latency of the constraints. Its clock tree put
the median register at 969.0 ps (late) and 666.6 ps (early), and those became
the latency of the port clock. After the repair that follows global routing,
with estimated parasitics, one setup path was left failing, by 41.6 ps at
WC: `snap_req` to `snap_gnt`, a gate across the die between an input and an
output port, which the default budgets of 40 % on each side leave 333 ps.
In `aq_top` the request comes straight from a register of the replica's
fetch, so that budget is smaller than the design's, but no override has
been given for it. Hold on outputs was left failing by up to 293.2 ps
(`ctl_oldest_epoch[18]` the worst) after 731 hold buffers. The hold check
of those outputs took the port clock at its late latency of 969.0 ps, from
placement and WC, against a launch at BC with the parasitics of global
routing. Those parasitics make the whole tree about 200 ps faster at BC
than the estimate from placement, and the register of
`ctl_oldest_epoch[18]` is then clocked at 461.4 ps against 468.8 ps at the
median register pin, so it is not early against the median. At that stage
no path from the macros to `snap_rdata` failed, where the earlier runs
failed by up to 964.5 ps. The run was still in detailed routing when these
figures were written down, so it has no routed result.

Clock tree synthesis was run again on the placement of the third run with
the present constraints (the flow's `cts` target on its `3_place.odb`, with
the SDC written by the flow's `synth` target from the same netlist). The
table below gives the figures after the repair of `syn/cts_io_latency.tcl`,
with estimated parasitics, for the flow's default clustering and for the
clustering of each macro pair alone, which `syn/config.mk` now selects for
the capture. Arrivals are those of the rising edge of clk at the clock
pins.

| Figure | Default clustering | Macros clustered in pairs |
| --- | --- | --- |
| Port reference pin, arrival late and early | 969.0 ps, 666.6 ps | 954.6 ps, 662.2 ps |
| Register clock pins, WC late | 890.2 ps to 1,269.6 ps | 875.8 ps to 1,255.2 ps |
| Register clock pins, BC early | 604.5 ps to 889.9 ps | 600.1 ps to 885.5 ps |
| Macro clock pins, WC late | 775.8 ps to 1,280.3 ps | 780.8 ps to 1,157.7 ps |
| Macro clock pins, BC early | 557.1 ps to 934.1 ps | 547.0 ps to 815.0 ps |
| Hold buffers | 3,812 | 3,240 |
| Setup at WC, worst and TNS | +113.5 ps, 0.0 ps | +121.9 ps, 0.0 ps |
| Setup at BC, worst and TNS | +549.9 ps, 0.0 ps | +549.1 ps, 0.0 ps |
| Hold at WC, worst and TNS | +60.4 ps, 0.0 ps | +61.1 ps, 0.0 ps |
| Hold at BC, worst and TNS | +56.1 ps, 0.0 ps | +59.7 ps, 0.0 ps |

With the default clustering and before the repair, the 169 registers that
drive output ports were clocked at BC between 34.5 ps ahead of the
reference pin and 37.0 ps behind it, and the worst output hold slack was
+5.9 ps. Most hold buffers go elsewhere. In both trees 1,084 follow the
outputs of the sample FIFO's 1,088 slot registers, whose loops back through
their own enable multiplexers have 52.1 ps to 60.8 ps of hold slack at BC,
below the 60 ps margin although both ends share the clock. The write data
registers get 856 with the default clustering and 294 with the pairs, for
the macros' late clock and their hold time of 50 ps. The fe_clk inputs
count from the ideal edge of fe_clk, whose tree adds at least 458 ps at BC,
so they need hold buffers as well. With the pairs, two buffers of the macro
tree exceed the slew limit of 320 ps with estimated parasitics, by up to
19.6 ps, where the default tree has one, by 4.4 ps, and one register leaf
exceeds it by 0.6 ps in both. Global routing was not run on either tree. On
the global routing of the third run, whose tree is the default one, every
register pin arrives 169 ps to 291 ps earlier at BC than on the estimate
from placement, and the reference pin 201 ps earlier, so the port budgets
move with the registers that face the ports.

The detect lane met setup and hold after clock tree synthesis, with no
global routing overflow, but its router grew past the memory allowed for
the run and was stopped. Its second run, with the present constraints and
alone on the machine, passes (first table of Results). Its router reached
12.9 GB, and its worst setup path at WC has +25.8 ps. The whole replica
and the whole store have not been run.

## Known issues

Each line is a failing test, a missed target or a feature not yet built.

- `top_clip_reuse` (failing, listed in `dv/known_failures.txt`): no data
  transform clips on full-scale constant input, and the bounds of the
  specification keep every first pass below the clip. The reuse of a clipped
  spectrum therefore cannot be exercised from the ports. The proof
  `formal_seq_saturated` checks the sequencer's part, that a record carries
  SATURATED when the loop or detect flag was set, and the testbench
  `store_saturation` checks the store's part at its own ports, that a clipped
  write sets the slot's bit, every later read of the slot gives `read_sat`,
  and a clean write of the slot clears it. `formal_store_saturated` proves the
  store's part at 8 x 25 and 32 x 25 points with transform exponents kept to
  -40 .. 40. No test joins the two parts with a clipped spectrum at the top
  level.
- `top_wb_sweep` (failing, listed in `dv/known_failures.txt`) applies the
  99 % target to the first 40 wideband trials alone, where it allows no
  miss, and fails on the near-tie of PRN 46 of snapshot 2000 (a model gap of
  0.00028 dB against a resolution of 0.00063 dB rms). It runs in `make long`,
  not in `make ci`. On the present RTL it gives a peak-cell agreement of
  97.50 % (39 of 40 trials) with that miss alone, and its 40 OK records
  equal the exact detect reference (`top_wb_sweep` in `make long`).
  `make wb-sweep-200` measures the requirement over all 200 trials and
  passes.
- The exact detect check of the top-level tests holds every OK record to the
  tie rule on the design's own correlation values, but a tie decides a
  record only where those values tie at the job's peak. `ties`, `wb_ties`
  and `wb_lane_ties` reach ties of nonzero powers between cells 15 and 26
  (the lower cell searched later) and within one lane list, at the peak and
  for the second peak, in both builds, and fail when the captured powers do
  not tie (Anticosti-ACQ top-level verification, section 3.3). Deliberate
  test bugs 2 and 6 of section 3.2, planted again in copies of the present
  RTL, are caught by `ties` and `wb_ties`, and bug 6 also by
  `wb_lane_ties`. Their cell tie comes from conjugate data bins of two
  transforms and is not exact by construction, so a change of the store or
  power rounding can break it, and the tests then fail. Every tie they reach
  is in a job of one block, so none of them ties powers summed over several
  blocks. The detect testbench compares its tie jobs with its bit-exact
  reference.
- The transform checker names a transform by matching its input with the
  case's code replicas and wiped blocks and takes every other transform for
  a correlation, whose input is not compared with the model. A code or data
  transform whose input is farther than about 27 dB from the model is
  therefore counted as a correlation. Only the tests with the schedule check
  (`basic`, `wb_basic`, `speed`, `speed_long`, the sweeps, `wb_schedule`,
  `wb_t15` and `stored_after_wrap`) fail on the changed counts, and the
  others catch such an input through the record tolerances alone.
- Layout covers partitions only (see Layout). `aq_top` has not been laid
  out, so a path between units is timed only before placement, where the
  whole narrowband design has a setup margin of 30.8 ps (see Synthesis).
- The capture partition fails at 600 MHz after three layout runs. Its best
  figures come from the third, on the registered snapshot read path with a
  `clk_io` source latency: after the repair that follows global routing,
  with estimated parasitics, setup fails by 41.6 ps at WC on the
  port-to-port path `snap_req` to `snap_gnt`, and hold fails by up to
  293.2 ps on register-driven outputs. The constraints of that run put the
  WC-to-BC spread of the clock tree (303 ps) on every port path, which alone
  explains the setup failure. The hold check of that run took the port
  clock at the late latency of 969.0 ps from placement, while global
  routing made the whole tree about 200 ps faster at BC, so the registers
  of the worst outputs were within 8 ps of the median register pin at that
  stage. `snap_req` now has the budget of a register output. Clock tree
  synthesis on the same placement with the present constraints meets setup
  and hold at both corners after the repair, with estimated parasitics and
  3,240 hold buffers (see Layout). The capture, with
  its macros now clustered in pairs for the clock tree, has not been laid
  out again.
- The narrowband build of the present RTL meets 600 MHz before placement by
  only 30.8 ps, on a path through the first stage of a store product
  multiplier (see Synthesis).
- Rows 9 to 23 of the mutant table were committed together with the results
  of their first run, not before it, so the first tests of their five
  survivors appear in no commit. Row 23 came from a second draw of the
  sequencer's control lines, which shuffled the free lines again instead of
  taking the next line of the first order (the draw script now keeps the
  first order). The draw does not reproduce the
  transform rows 1 to 8 from the committed RTL (Mutation tests, section 3.3).
- The whole replica (38,489 cells),
  the whole store (58,147 cells at 800 points) and the wideband sixteen-point
  kernel have not been laid out. Of the partitions that passed before the
  present constraints, the host, cell sum, sequencer, carrier lane, top-K
  list and store product lane have been run with them and pass, and the
  detect result, twiddle multiplier and eight-point kernel have not.
- The kernel multipliers of the transform span three pipeline stages, and a
  twiddle multiply adds two more, where the requirement has every
  multiplier span two. The replica and store multipliers span two.
- The transform takes a first pass whose bit count b is 0 as a pass of
  zeros when it decides whether a held exponent sum is exact. A first pass
  that writes only the value -1 also has b = 0, so with an input exponent
  near -128 a held sum on nonzero data would not set the saturation flag.
  Code and data transforms are never held, and a nonzero correlation input
  makes the first pass write a component of at least 2^12, so the case
  cannot be reached from the ports (design review, case 20).
- Some logic is in no layout partition, because it shares a module with a
  larger sub-module or its partition was not run: the transform's
  sequencer, address generator, bank crossbar, banks and maximum tracker,
  the rounding and twiddle lookup of the transform kernels and the Winograd
  core, the replica's word fetch, code generators and beat control, the
  store's banks, settings table, narrowing and scan, and the merge, job
  state, exponent table and context registers of `aq_detect`. The
  hierarchical layouts under Hard blocks would cover it, and have not been
  run. The wideband sixteen-point kernel (`aq_xf_p16`) has not been laid
  out either.
- No hierarchical layout (`PNR_BLOCKS`) has been run, only the synthesis of
  each top with its blocks on unrouted abstracts. Blocks cannot contain
  blocks, so the radix-5 kernel is not a block of the transform. In a top
  with blocks the flow's own macro placer places the 45 macros of the store
  or the transform, and that placer was stopped after more than an hour on
  the capture's 40 macros. On the detect top it used more than the one core
  that the flow was given. The transform top has 53,307 cells, more than the
  50,000 that other partitions were kept to. The detect lane as a block
  routes on M2 to M5 only, while its flat layout on M2 to M7 took 12.9 GB
  and 74 minutes, most of it in detailed routing. A store product lane as a block has about 3,600
  cells more than in the flat store.
- At gate level only `registers` and `basic` have run on the narrowband
  netlist, and `wb_registers` and `wb_basic` on the wideband netlist. A model
  build with the netlist rewrite takes 29 minutes (narrowband) and 33 minutes
  (wideband), and the models simulate a few hundred to about 1,000 cycles
  per second, so the longer top-level tests have not been run on a netlist.
- A probe of `basic` on the netlist of an earlier RTL gave a wrong record.
  The likely cause, the store's signed shift index, was fixed before the
  narrowband netlist of the gate-level runs was made, but it was not
  confirmed as the cause (see Gate-level simulation). The test passes on that
  netlist.
- At gate level the transform monitor is not bound, so the transform SQNR,
  span and schedule checks run on the RTL only.
- The narrowband 8-point pass with shift 0 (`cp_xf_p8_shift_zero`) is hit
  only in the transform testbench (`transform_p8_shift`), with impulses at
  n2 = 0 that the pass before it writes as -32,768, whose bit length is 15.
  `cover_points` counts the transform testbench runs at a build's own size
  with that build (Coverage, section 2). No top-level test reaches it. A
  search with a float64 model of the narrowband passes on data blocks at the
  offset carrier word, where the inputs are real multiples of {1, 3}, left
  the largest second-pass component at best 4 % above the value that gives
  b = 15 (8.33 against 8.0 input units), and code and correlation inputs
  were shown to give b = 16 by their value sets. The bounds do not rule a
  top-level input out. Seven points are excluded as unreachable, with the
  reasons in `dv/coverage/exclusions.txt`: the stall of R and B by the
  manager, a clipped stored component, the wideband 16-point pass with shift
  0, a negative shift of the first radix-5 pass (the sources give 0, 2 or 3),
  a clipping pass and a record with SATURATED (the bounds keep every pass,
  exponent and power word in range). The transform testbench at 8 x 625
  hits the negative first-pass shift and the clipping pass with inputs
  beyond what the sources give, so those two exclusions apply to the
  wideband build alone. `sparse_spectra` reaches the narrowband tie by cell,
  ZERO_POWER record and 8-point and last radix-5 passes with negative
  shifts, through the constant code and blocks whose data bins at most cells
  are zero. The other wideband points of the test plan are reached by
  `wb_host_cover` and `wb_capture_cover`.
- The narrowband detection sweep (`top_sweep.1` to `top_sweep.4` and
  `top_sweep`, about 2,300 s of processor time) is not part of `make ci`,
  which would otherwise not finish well inside its time on two cores.
  `make nb-sweep-200` runs it, and CI does not check the narrowband
  detection rate on each landing.
- `.ci/run` took 92 minutes 54 seconds on two cores (see Build and test),
  which leaves 27 minutes of the 120-minute limit. Its time on eight free
  cores has not been measured.
