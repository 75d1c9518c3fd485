#!/usr/bin/env python3
# =============================================================================
# run_top_tests.py  Build, run and check the top-level tests
# =============================================================================

import argparse
import fcntl
import hashlib
import json
import os
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path
from types import SimpleNamespace

# One BLAS thread: the machine is shared, and threaded BLAS spins on small vectors
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "top"))

import aq_detect_check as exact  # noqa: E402
import aq_miss as miss  # noqa: E402
import aq_model as model  # noqa: E402
import aq_scenario as scenario  # noqa: E402
import aq_schedule as schedule  # noqa: E402
import aq_top_check as check  # noqa: E402

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
SEARCH_CYCLES_TARGET = 280000
AGREEMENT_TARGET = 0.99
SWEEP_CN0 = 40.0
SWEEP_COUNT = 200
SWEEP_CODES_PER_SNAPSHOT = 4
SWEEP_SATELLITES = 6
SPEED_BLOCKS = (1, 8, 9, 16, 17)
SPEED_BLOCKS_LONG = (64,)
SPEED_REPEATED = (8, 9)
WB_SCHEDULE_BLOCKS = (4, 5)
WB_SWEEP_COUNT = 40

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
DESC_BASE = 0x020
DESC_SIZE = 0x024
DESC_PROD = 0x028
DESC_CONS = 0x02C
RES_BASE = 0x030
RES_SIZE = 0x034
RES_CONS = 0x038
RES_PROD = 0x03C
CAP_CTRL = 0x040
CAP_BLOCKS = 0x044
NEWEST_EPOCH = 0x048
OLDEST_EPOCH = 0x04C
ABORT = 0x050
ABORT_SEQ = 0x054
JOB_SEQ = 0x058

ID_VALUE = 0x41510100
ENABLE = 0x1
RESUME = 0x2
BUSY = 0x1
HALTED = 0x2
CAPTURE_RUNNING = 0x4
EPOCH_VALID = 0x8
IRQ_RECORD = 0x01
IRQ_ERROR = 0x02
IRQ_CAPTURE_DONE = 0x04
IRQ_CAPTURE_OVERFLOW = 0x08
IRQ_ABORT_DROPPED = 0x10
IRQ_CAPTURE_GAP = 0x20
IRQ_OVERRUN = 0x40
IRQ_ZERO_POWER = 0x80
CAP_STOP = 0
CAP_CONTINUOUS = 1
CAP_ONE_SHOT = 2
CAP_START = 0x10
CAP_BLOCKS_MASK = 0xFF

OKAY = 0
SLVERR = 2
DECERR = 3
MASK32 = 0xFFFFFFFF
MASK16 = 0xFFFF

# -----------------------------------------------------------------------------
# System memory map
# -----------------------------------------------------------------------------
DESC_RING = 0x1000_0000
RESULT_RING = 0x2000_0000
CHIP_AREA = 0x3000_0000
CHIP_SPACING = 0x2000
BAD_CHIP_AREA = 0x3F00_0000

# -----------------------------------------------------------------------------
# Clocks and budgets
# -----------------------------------------------------------------------------
CLK_HALF_PS = 833
CLK_PERIOD_PS = 2 * CLK_HALF_PS
FE_FAST_HALF_PS = 1083
FE_REAL_HALF_PS = {False: 100000, True: 25000}

# Watchdog budgets are twice the search target, so a slow engine still reports
# its cycle count instead of hitting the watchdog.
JOB_CYCLES = {False: 2 * SEARCH_CYCLES_TARGET, True: 2 * 45 * 27500}
JOB_OVERHEAD = {False: 200000, True: 600000}

RATIO_DEFAULT = 0x0E00
SIM_SEED = 1


def job_budget(build, blocks=1):
    return JOB_CYCLES[build.wideband] * max(blocks, 1) + JOB_OVERHEAD[build.wideband]


def capture_budget(samples, fe_half_ps, gap=0):
    per_sample = 2.0 * fe_half_ps / CLK_PERIOD_PS * 1000.0 / max(1000 - gap, 1)
    return int(samples * per_sample * 1.2) + 20000


# -----------------------------------------------------------------------------
# Host sequences
# -----------------------------------------------------------------------------
class Job:
    def __init__(self, host, desc, status, label, saturated, saturated_either, lost_ok):
        self.desc = desc
        self.status = status
        self.label = label
        self.seq = host.seq
        self.index = host.desc_prod
        self.segment = host.segment
        self.saturated = saturated
        self.saturated_either = saturated_either
        self.lost_ok = lost_ok
        self.prn = host.chip_prn.get(desc.chip_addr)
        self.blocks = None
        self.record = None
        self.result = None
        self.expected = None
        epochs = range(desc.start_epoch, desc.start_epoch + desc.blocks)
        missing = [e for e in epochs if e not in host.epochs]
        if not missing:
            self.blocks = [host.epochs[e] for e in epochs]
        if status == model.OK:
            if missing:
                raise ValueError("job %s uses epochs with no known samples: %s" % (label, missing))
            if self.prn is None:
                raise ValueError("job %s has no code at %08x" % (label, desc.chip_addr))

    def describe(self):
        return "%s (seq %d, desc %d, epoch %d, T %d, prn %s)" % (
            self.label or "job", self.seq, self.index, self.desc.start_epoch, self.desc.blocks,
            self.prn)


class Host:
    def __init__(self, build):
        self.build = build
        self.lines = []
        self.image = {}
        self.jobs = []
        self.chip_prn = {}
        self.chip_slots = 0
        self.segment = 0
        self.segments = []
        self.samples = []
        self.mark_count = 0
        self.budget = 0
        self.fe_half_ps = FE_FAST_HALF_PS
        self.reset_state()

    # Engine state as the host knows it after rst_n
    def reset_state(self):
        self.seq = 0
        self.desc_prod = 0
        self.desc_size = None
        self.res_size = None
        self.res_cons = 0
        self.records_expected = 0
        self.epochs = {}
        self.epoch_next = 0
        self.segments.append({"res_size": None})

    def cmd(self, op, *args):
        self.lines.append(op + "".join(" %x" % (int(a) & 0xFFFFFFFFFFFFFFFF) for a in args))

    def spend(self, cycles):
        self.budget += int(cycles)

    # Registers
    def write(self, reg, value, resp=OKAY):
        if resp == OKAY:
            self.cmd("WR", reg, value)
        else:
            self.cmd("WRR", reg, value, resp)
        self.spend(40)

    def read(self, reg, expect, mask=MASK32, resp=OKAY):
        if resp == OKAY:
            self.cmd("RD", reg, expect, mask)
        else:
            self.cmd("RDR", reg, expect, mask, resp)
        self.spend(40)

    # Write of any response, logged with its clocks. Returns the index of its WRLOG line.
    def write_logged(self, reg, value):
        self.cmd("WRLOG", reg, value)
        self.spend(40)
        return self.count("WRLOG") - 1

    def log_read(self, reg):
        self.cmd("RDL", reg)
        self.spend(40)

    def poll(self, reg, expect, mask, timeout):
        self.cmd("POLL", reg, expect, mask, timeout)
        self.spend(timeout)

    # Poll with no gap between reads. Returns the index of its POLLNOW log line.
    def poll_now(self, reg, expect, mask, timeout):
        self.cmd("POLLNOW", reg, expect, mask, timeout)
        self.spend(timeout)
        return self.count("POLLNOW") - 1

    # Write repeated after every SLVERR until OKAY, within limit clocks, logging the
    # sample at the given fe_clk edge after the acceptance of the OKAY attempt,
    # with an optional probe read beside it
    def write_timed(self, reg, value, limit, edges, probe=None):
        self.cmd("WRTIMED", reg, value, limit, edges, 0x1000 if probe is None else probe)
        self.spend(limit + 100)
        return self.count("WRTIMED") - 1

    def count(self, op):
        return sum(1 for line in self.lines if line.split()[0] == op)

    def wait(self, cycles):
        self.cmd("WAIT", cycles)
        self.spend(cycles)

    def mark(self):
        self.mark_count += 1
        self.cmd("MARK", self.mark_count)
        return self.mark_count

    def setup(self, desc_size=64, res_size=64, irq_enable=0):
        self.desc_size = desc_size
        self.res_size = res_size
        self.segments[-1]["res_size"] = res_size
        self.cmd("DESCAREA", DESC_RING, DESC_RING + 32 * desc_size)
        self.write(DESC_BASE, DESC_RING)
        self.write(DESC_SIZE, desc_size)
        self.write(RES_BASE, RESULT_RING)
        self.write(RES_SIZE, res_size)
        self.write(IRQ_ENABLE, irq_enable)
        self.write(CTRL, ENABLE)

    # Codes
    def code(self, prn, offset=None):
        slot = self.chip_slots
        self.chip_slots += 1
        if offset is None:
            offset = (0x1000 - 0x40 if not self.build.wideband else 0x1000 - 0x400) \
                if slot % 2 else 0
        addr = CHIP_AREA + slot * CHIP_SPACING + offset
        words = model.chip_words(scenario.code_bits(prn, self.build), self.build)
        for i, word in enumerate(words):
            self.image[addr + 8 * i] = word
        self.chip_prn[addr] = prn
        return addr

    def bad_code(self):
        addr = BAD_CHIP_AREA + self.chip_slots * CHIP_SPACING
        self.chip_slots += 1
        words = model.chip_words(scenario.code_bits(1, self.build), self.build)
        for i, word in enumerate(words):
            self.image[addr + 8 * i] = word
        return addr

    # Samples and capture
    def add_samples(self, values):
        self.samples.append(np.asarray(values))
        return len(self.samples) - 1

    def play(self, file, first=0, count=None, gap=0):
        if count is None:
            count = len(self.samples[file]) - first
        self.cmd("FEPLAY", file, first, count, gap)
        return capture_budget(count, self.fe_half_ps, gap)

    # Index of the FELAST log line of the latest play
    def last_play(self):
        return self.count("FEPLAY") - 1

    def fe_wait(self, timeout):
        self.cmd("FEWAIT", timeout)
        self.spend(timeout)

    def start_capture(self, mode, blocks=None):
        if blocks is not None:
            self.write(CAP_BLOCKS, blocks)
        self.write(CAP_CTRL, CAP_START | mode)

        # Let the start reach the front-end clock before samples flow
        self.wait(self.settle_cycles())

    def settle_cycles(self):
        return max(400, 40 * self.fe_half_ps // CLK_PERIOD_PS)

    # Idle share of fe_clk cycles that keeps a fast front end near the real rate
    def slow_gap(self):
        return 900 if self.fe_half_ps < FE_REAL_HALF_PS[self.build.wideband] // 10 else 0

    def map_epochs(self, first_epoch, values):
        for k, block in enumerate(scenario.blocks_of(values, self.build)):
            self.epochs[first_epoch + k] = block

    def one_shot(self, values):
        blocks = len(values) // self.build.points
        if not 1 <= blocks <= self.build.ring_blocks - 1:
            raise ValueError("one-shot capture of %d blocks" % blocks)
        if self.epoch_next % self.build.align:
            raise ValueError("capture start at an unaligned epoch")
        first = self.epoch_next
        self.start_capture(CAP_ONE_SHOT, blocks)

        # Samples keep coming after the last block, as from a real front end,
        # because a narrowband block can end inside a snapshot word.
        file = self.add_samples(np.concatenate([values, values[:self.build.points // 2]]))
        budget = self.play(file)
        self.fe_wait(budget)
        self.poll(STATUS, EPOCH_VALID, CAPTURE_RUNNING | EPOCH_VALID, 20000)
        self.read(NEWEST_EPOCH, first + blocks - 1)
        self.map_epochs(first, values)
        self.epoch_next = first + blocks
        return first

    # Jobs
    def descriptor(self, epoch, blocks, chip_addr, centre=None, ratio=RATIO_DEFAULT, tag=None,
                   reserved=(0, 0, 0, 0)):
        if centre is None:
            centre = scenario.centre_word(self.build)
        if tag is None:
            tag = (0x100 + len(self.jobs) * 37) & MASK16
        return model.Descriptor(epoch, blocks, centre, ratio, chip_addr, tag, reserved)

    def submit(self, descs, status=None, label="", saturated=False, saturated_either=False,
               lost_ok=False):
        # Write every descriptor, then publish them with one producer write
        if not isinstance(descs, (list, tuple)):
            descs = [descs]
        jobs = []
        for n, desc in enumerate(descs):
            state = status[n] if isinstance(status, (list, tuple)) else status
            if desc.bad(self.build):
                state = model.BAD_DESCRIPTOR
            elif state is None:
                state = model.OK
            name = label[n] if isinstance(label, (list, tuple)) else label
            job = Job(self, desc, state, name, saturated, saturated_either, lost_ok)
            base = DESC_RING + 32 * self.desc_prod
            for i, word in enumerate(desc.words()):
                self.cmd("MEMW", base + 8 * i, word)
            self.jobs.append(job)
            jobs.append(job)
            self.seq += 1
            self.desc_prod = (self.desc_prod + 1) % self.desc_size
            self.records_expected += 1
            if state == model.OK:
                self.spend(job_budget(self.build, desc.blocks))
        self.write(DESC_PROD, self.desc_prod)
        return jobs

    # rst_n for the given clocks, with a read of ID and a write valid as it rises,
    # so both reach the engine in its first clock out of reset
    def reset_with_requests(self, clocks, reg, value):
        self.cmd("RSTREQ", clocks, ID, ID_VALUE, MASK32, reg, value)
        self.spend(2000)
        self.segment += 1
        self.reset_state()

    def wait_records(self, timeout=None):
        if timeout is None:
            timeout = job_budget(self.build)
        self.poll(RES_PROD, self.records_expected % self.res_size, MASK16, timeout)

    def consume(self, count):
        self.res_cons = (self.res_cons + count) % self.res_size
        self.write(RES_CONS, self.res_cons)

    def abort(self):
        self.write(ABORT, 1)

    def finish(self):
        self.read(DESC_CONS, self.desc_prod, MASK16)
        self.read(STATUS, 0, BUSY | HALTED)


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
TB_FILES = ["dv/top/aq_tb_pkg.sv", "dv/top/aq_tb_axi_mem.sv", "dv/top/aq_tb_frontend.sv",
            "dv/top/aq_tb_xf_monitor.sv", "dv/top/tb_top.sv"]

# Gate-level runs leave out the transform monitor, which binds into RTL
# hierarchy that a netlist no longer has, and the bound checkers
GATE_TB_FILES = [f for f in TB_FILES if not f.endswith("aq_tb_xf_monitor.sv")]
GATE_RAM_MODELS = ["syn/models/fakeram7_2048x39.sv", "syn/models/fakeregfile_128x64.sv"]
TB_INCLUDES = ["dv/top/aq_tb_clocks.svh"]

# Liberty views that synthesis maps to, at the slow corner
GATE_LIB_FILES = ["asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
                  "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
                  "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
                  "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
                  "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"]

# Verilator does not finish a build of the netlist with the flow's Verilog
# cell models, hundreds of thousands of instances of small modules. Yosys
# therefore replaces every cell by the function of its Liberty view and
# flattens the netlist into one module of gates and flip-flops. opt_clean
# then drops only what drives nothing, such as the unused inverted state of
# each flip-flop, and the names of the cell pins, which would double
# Verilator's memory. The macros stay instances of the models in syn/models.
GATE_FLATTEN = """
{liberty}
read_verilog -sv -lib {models}
read_verilog {netlist}
hierarchy -check -top aq_top
flatten -noscopeinfo
select -assert-none t:*_ASAP7_75t_R
opt_clean -purge
write_verilog -noattr {output}
"""


def file_list(path, seen=None):
    seen = set() if seen is None else seen
    files = []
    for raw in (REPO / path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("-G") or line.startswith("+"):
            continue
        if line.startswith("-f"):
            files += file_list(line[2:].strip(), seen)
            continue
        if line not in seen:
            seen.add(line)
            files.append(line)
    return files


def design_sources(standin=None):
    if standin:
        interfaces = [str(p.relative_to(REPO)) for p in sorted((REPO / "rtl" / "if").glob("*.sv"))]
        return ["rtl/pkg/aq_pkg.sv"] + interfaces + [str(p) for p in standin]
    files = file_list("rtl/aq_rtl.f")
    for extra in sorted((REPO / "rtl" / "if").glob("*.sv")):
        name = str(extra.relative_to(REPO))
        if name not in files:
            files.insert(1, name)
    if "rtl/top/aq_top.sv" not in files:
        files.append("rtl/top/aq_top.sv")
    checkers = file_list("dv/aq_chk.f") if (REPO / "dv" / "aq_chk.f").exists() else []
    return files + [c for c in checkers if c not in files]


# Tests run on a build with assertions and coverage on, so the tests and the
# coverage report share their runs. Coverage halves the simulation speed, so
# the sweeps and the long speed runs, which repeat paths that other tests
# cover, use a model without it (--no-coverage). gcc -O2 takes over 20 minutes
# on the instrumented classes file and -O1 under a minute. The report counts
# line and branch points of the design files only, so the coverage scope file
# turns line coverage off in the testbench and the bound checkers, whose
# counters would only slow the simulation. Their cover properties stay.
# The models without coverage compile at -O2, which makes wb_basic 17 % faster
# than at -O1 for about 90 s more of compile time.
COVERAGE_SCOPE = "dv/top/aq_tb_coverage.vlt"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", COVERAGE_SCOPE]
COMPILER_FLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
PLAIN_COMPILER_FLAGS = "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

# A model for a few short runs (the mutants) compiles faster at -O1
QUICK_COMPILER_FLAGS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"


# Plusargs for every simulation, from the environment (the mutant runs select
# their fault in the schema copy this way)
def extra_plusargs():
    return os.environ.get("AQ_SIM_PLUSARGS", "").split()


def model_root():
    return Path(os.environ.get("AQ_BUILD", REPO / "build")).resolve() / "models" / "top"


def coverage_file(case_folder, name):
    """Data file of one simulation, in the runner's coverage folder when it gives one."""
    folder = os.environ.get("AQ_COVERAGE_DIR")
    if not folder:
        return case_folder / "coverage.dat"
    Path(folder).mkdir(parents=True, exist_ok=True)
    return Path(folder) / (name + ".dat")


class Builder:
    """One model per build, shared by every test and process through a file lock."""

    def __init__(self, root, standin=None, coverage=True, gate=None, build_jobs=2,
                 gate_build="nb", quick=False):
        self.root = root
        self.quick = quick and not coverage and gate is None
        self.build_jobs = build_jobs
        self.standin = standin
        self.coverage = coverage and gate is None
        self.gate = gate
        self.gate_build = gate_build
        self.built = {}
        self.lock = threading.Lock()

    # Flat netlist of cell functions from the flow's Liberty files, and macro models
    def gate_sources(self, folder):
        libraries = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "lib" \
            / "NLDM"
        liberty = [libraries / name for name in GATE_LIB_FILES]
        if not os.environ.get("FLOW_HOME") or not all(lib.exists() for lib in liberty):
            raise BuildError("ASAP7 Liberty files not found (FLOW_HOME %r)" %
                             os.environ.get("FLOW_HOME"))
        if not self.gate.exists():
            raise BuildError("netlist %s not found, run make synth first" % self.gate)

        flat = folder / "aq_top_flat.v"
        script = GATE_FLATTEN.format(
            liberty="\n".join("read_liberty -ignore_miss_func %s" % lib for lib in liberty),
            models=" ".join(str(REPO / m) for m in GATE_RAM_MODELS),
            netlist=self.gate, output=flat)
        digest = hashlib.sha256(script.encode())
        digest.update(self.gate.read_bytes())
        stamp = folder / "flat.stamp"
        if not (stamp.exists() and flat.exists() and stamp.read_text() == digest.hexdigest()):
            stamp.unlink(missing_ok=True)
            (folder / "flatten.ys").write_text(script)
            print("FLATTEN %s" % self.gate, flush=True)
            started = time.time()
            result = subprocess.run(["yosys", "-q", "-l", str(folder / "flatten.log"),
                                     str(folder / "flatten.ys")], capture_output=True, text=True)
            if result.returncode != 0 or not flat.exists():
                errors = [line for line in (result.stdout + result.stderr).splitlines()
                          if "ERROR" in line][:8]
                raise BuildError("yosys failed to flatten the netlist:\n  " + "\n  ".join(errors))
            stamp.write_text(digest.hexdigest())
            print("FLATTEN done in %.0f s" % (time.time() - started), flush=True)
        return ["rtl/pkg/aq_pkg.sv", str(flat)] + GATE_RAM_MODELS

    def executable(self, build):
        with self.lock:
            if build.name not in self.built:
                folder = self.root / ("tb_" + build.name + ("_standin" if self.standin else "")
                                      + ("_gate" if self.gate else "")
                                      + ("" if self.coverage or self.gate else "_plain")
                                      + ("_quick" if self.quick else ""))
                folder.mkdir(parents=True, exist_ok=True)
                with open(folder / "build.lock", "w") as lock:
                    fcntl.flock(lock, fcntl.LOCK_EX)
                    self.built[build.name] = self._executable(build, folder)
            return self.built[build.name]

    def _executable(self, build, folder):
        if self.gate and build.name != self.gate_build:
            raise BuildError("the netlist is of the %s build and the test of the %s build" % (
                self.gate_build, build.name))
        if self.gate:
            sources = self.gate_sources(folder) + GATE_TB_FILES
            tb_count = len(GATE_TB_FILES)
        else:
            sources = design_sources(self.standin) + TB_FILES
            tb_count = len(TB_FILES)
        missing = [s for s in sources if not (REPO / s).exists()]
        if missing:
            raise BuildError("missing sources: %s" % ", ".join(missing))
        command = ["verilator", "--binary", "--timing", "--assert", "-O3"] + (
            COVERAGE_FLAGS if self.coverage else []) + [
                   "--x-assign", "unique", "--x-initial", "unique",
                   "--timescale", "1ps/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-j", str(self.build_jobs), "--build-jobs", str(self.build_jobs),
                   "--top-module", "tb_top", "-GWIDEBAND=%d" % int(build.wideband),
                   "+incdir+dv/top",
                   "-MAKEFLAGS", COMPILER_FLAGS if self.coverage or self.gate
                   else QUICK_COMPILER_FLAGS if self.quick else PLAIN_COMPILER_FLAGS,
                   "--Mdir", str(folder / "obj"), "-o", "tb_top"]
        if self.gate:
            # Keep every C++ file of the netlist model its own compile. Verilator
            # otherwise joins them into one file per build job, and the compiler
            # does not finish a single file of 90 MB.
            command += ["+define+AQ_GATE", "--output-groups", "0"]
        elif (REPO / "rtl" / "lint" / "aq_lint.vlt").exists():
            command.insert(1, "rtl/lint/aq_lint.vlt")
        digest = hashlib.sha256(" ".join(command + sources).encode())
        for source in [c for c in command if c.endswith(".vlt")] + sources + TB_INCLUDES:
            digest.update((REPO / source).read_bytes())
        stamp = folder / "stamp"
        exe = folder / "obj" / "tb_top"
        if not (stamp.exists() and exe.exists() and stamp.read_text() == digest.hexdigest()):
            stamp.unlink(missing_ok=True)
            print("BUILD %s (%d design files)" % (build.name, len(sources) - tb_count),
                  flush=True)
            started = time.time()
            result = subprocess.run(command + sources, cwd=REPO, capture_output=True, text=True)
            (folder / "build.log").write_text(result.stdout + result.stderr)
            if result.returncode != 0 or not exe.exists():
                errors = [line for line in (result.stdout + result.stderr).splitlines()
                          if "%Error" in line][:8]
                raise BuildError("verilator failed:\n  " + "\n  ".join(errors))
            stamp.write_text(digest.hexdigest())
            print("BUILD %s done in %.0f s" % (build.name, time.time() - started), flush=True)
        return exe


class BuildError(Exception):
    pass


# -----------------------------------------------------------------------------
# Running and checking one case
# -----------------------------------------------------------------------------
class Outcome:
    def __init__(self, name):
        self.name = name
        self.failures = []
        self.figures = []
        self.notes = []
        self.seconds = 0.0

    def fail(self, text):
        self.failures.append(text)

    def figure(self, text):
        self.figures.append(text)

    def note(self, text):
        self.notes.append(text)

    def merge(self, other, prefix=""):
        self.failures += [prefix + f for f in other.failures]
        self.figures += other.figures
        self.notes += [prefix + n for n in other.notes]


class Case:
    def __init__(self, ctx, name, wideband=False, fe_half_ps=FE_FAST_HALF_PS):
        self.ctx = ctx
        self.name = name
        self.build = model.build_of(wideband)
        self.fe_half_ps = fe_half_ps
        self.host = Host(self.build)
        self.host.fe_half_ps = fe_half_ps
        self.folder = ctx.case_root / name
        if self.folder.exists():
            shutil.rmtree(self.folder)
        self.case = scenario.CaseFolder(self.folder, self.build)
        self.log = None
        self.transforms = None
        self.keep_dump = False
        self.stdout = ""
        self.cycles = None

        # Called with the case and the outcome once the log is read, for blocks
        # known only from the log. Returns the jobs whose blocks it set.
        self.resolve = None

    # Write the case folder, run the simulator and parse what it left
    def run(self, outcome, expect_transforms=True):
        host = self.host
        host.finish()
        for values in host.samples:
            self.case.add_samples(values)
        self.case.write_memory(host.image)
        self.case.write_commands(host.lines)
        for prn in sorted(set(host.chip_prn.values())):
            self.case.write_chips(prn, model.chip_words(scenario.code_bits(prn, self.build),
                                                        self.build))
        self.case.write_descriptors([(j.seq, j.index, j.desc) for j in host.jobs])
        for job in host.jobs:
            self.expect(job)
        self.case.write_expected([j.expected for j in host.jobs])

        # WAITXF counts transforms through the monitor, which a netlist run lacks
        if self.ctx.gate and any(line.split()[0] == "WAITXF" for line in host.lines):
            outcome.fail("WAITXF needs the transform monitor, which the gate-level run leaves out")
            return False

        try:
            exe = self.ctx.builder.executable(self.build)
        except BuildError as error:
            outcome.fail("build: %s" % error)
            return False
        max_cycles = int(host.budget * 1.5) + 100000
        command = [str(exe), "+case=%s" % self.folder, "+xf=%s" % (self.folder / "xf.bin"),
                   "+max_cycles=%d" % max_cycles, "+clk_half_ps=%d" % CLK_HALF_PS,
                   "+fe_half_ps=%d" % self.fe_half_ps, "+verilator+rand+reset+2",
                   "+verilator+seed+%d" % self.ctx.seed,
                   "+verilator+coverage+file+%s" % coverage_file(self.folder, "top_%s_%s" % (
                       self.build.name, self.name))] + extra_plusargs()
        started = time.time()
        returncode = None
        try:
            with self.ctx.sim_slots:
                started = time.time()
                result = subprocess.run(command, cwd=self.folder, capture_output=True,
                                        text=True, timeout=self.ctx.wall_limit)
            self.stdout = result.stdout + result.stderr
            returncode = result.returncode
        except subprocess.TimeoutExpired as timeout:
            self.stdout = (timeout.stdout or b"").decode(errors="replace") \
                if isinstance(timeout.stdout, bytes) else (timeout.stdout or "")
            outcome.fail("simulation exceeded the wall-clock limit of %d s" % self.ctx.wall_limit)
        elapsed = time.time() - started
        (self.folder / "sim.log").write_text(self.stdout)
        outcome.note("%s: simulated in %.0f s" % (self.name, elapsed))

        errors, error_count, cycles = check.parse_stdout(self.stdout)
        self.cycles = cycles
        if self.ctx.gate and cycles:
            outcome.figure("gate_sim_speed %s %d cycles in %.0f s, %.0f cycles/s" % (
                self.name, cycles, elapsed, cycles / max(elapsed, 1e-3)))
        for line in errors[:20]:
            outcome.fail(line)
        if len(errors) > 20:
            outcome.fail("... %d more testbench errors" % (len(errors) - 20))
        if cycles is None:
            outcome.fail("simulation ended without TB_DONE (crash or wall-clock limit)")
            for line in [l for l in self.stdout.splitlines() if "%Error" in l][:3]:
                outcome.fail("simulator: %s" % line.strip())
        elif error_count != len(errors):
            outcome.fail("TB_DONE counts %d testbench errors, %d were printed" % (
                error_count, len(errors)))
        if returncode:
            outcome.fail("simulator exited with code %d" % returncode)
        log_path = self.folder / "log.txt"
        if not log_path.exists():
            outcome.fail("no simulation log")
            return False
        self.log = check.SimLog(log_path)
        for line in self.log.unparsed[:5]:
            outcome.fail("unparsed log line: %s" % line)

        if self.resolve is not None:
            for job in self.resolve(self, outcome):
                self.expect(job)
        self.check_memory_traffic(outcome)
        if self.ctx.gate:
            outcome.note("%s: gate level, transform monitor left out, transforms not checked" %
                         self.name)
        else:
            self.check_transforms(outcome, expect_transforms)
        return True

    def check_memory_traffic(self, outcome):
        host = self.host
        allowed = [(DESC_RING, DESC_RING + 32 * 65536)]
        words = self.build.chip_words
        for addr in host.chip_prn:
            allowed.append((addr, addr + 8 * words))
        allowed.append((BAD_CHIP_AREA, BAD_CHIP_AREA + 0x0100_0000))
        for cycle, addr, beats in self.log.reads:
            if not any(low <= addr and addr + 8 * beats <= high for low, high in allowed):
                outcome.fail("read of %d beats at %08x outside descriptors and chips" % (beats, addr))
            elif allowed[0][0] <= addr < allowed[0][1] and (beats != 4 or addr % 32):
                outcome.fail("descriptor read of %d beats at %08x, not one four-beat burst" % (
                    beats, addr))
        for burst in self.log.writes:
            if not RESULT_RING <= burst.addr < RESULT_RING + 32 * 65536:
                outcome.fail("write at %08x outside the result ring" % burst.addr)

    def check_transforms(self, outcome, expect_transforms):
        candidates = check.Candidates()
        build = self.build
        for prn in sorted(set(self.host.chip_prn.values())):
            candidates.add("code:%d" % prn, model.code_replica(scenario.code_bits(prn, build),
                                                               build))
        seen = set()
        for job in self.host.jobs:
            if job.blocks is None:
                continue
            for k, block in enumerate(job.blocks):
                key = (job.segment, job.desc.start_epoch + k, job.desc.centre_freq)
                if key in seen:
                    continue
                seen.add(key)
                for sign in (-1, 1):
                    word = model.offset_word(job.desc.centre_freq, sign, build)
                    candidates.add("data:%d:%d:%08x" % (key[1], sign, key[2]),
                                   model.wipe_off(block, word, build))
        dump = self.folder / "xf.bin"
        if not dump.exists():
            if expect_transforms:
                outcome.fail("no transform dump")
            return
        report = check.check_transforms(dump, candidates)
        self.transforms = report
        for line in report.protocol + report.failures[:10]:
            outcome.fail(line)
        if len(report.failures) > 10:
            outcome.fail("... %d more transforms below %.0f dB" % (len(report.failures) - 10,
                                                                  check.XF_SQNR_MIN_DB))
        if expect_transforms and report.count == 0:
            outcome.fail("no transform was recorded by the monitor")
        outcome.note("%s: transforms %s, abandoned %d" % (self.name, report.summary(),
                                                          report.abandoned))
        for kind, value in sorted(report.worst.items()):
            outcome.figure("transform_sqnr_worst_%s %s %.1f dB (limit %.0f dB)" % (
                kind, build.name, value, check.XF_SQNR_MIN_DB))
        for kind, value in sorted(report.input_worst.items()):
            outcome.figure("transform_input_sqnr_worst_%s %s %.1f dB (limit %.0f dB)" % (
                kind, build.name, value, check.XF_INPUT_MIN_DB))
        for kind, span in sorted(report.spans.items()):
            outcome.figure("transform_cycles_worst_%s %s %d (target <= %d)" % (
                kind, build.name, span, check.XF_CYCLES_MAX[build.wideband]))
        for line in check.span_failures(report, build.wideband):
            outcome.fail(line)
        if not (self.ctx.keep or self.keep_dump):
            dump.unlink()

    # Records of each reset segment, in write order
    def segment_writes(self):
        resets = self.log.reset_cycles()
        bounds = [0] + resets + [1 << 62]
        segments = []
        for k in range(len(bounds) - 1):
            segments.append([w for w in self.log.writes if bounds[k] < w.cycle <= bounds[k + 1]])
        return segments

    def check_records(self, outcome, saturated_transforms_ok=False):
        host = self.host
        segments = self.segment_writes()
        if len(segments) != host.segment + 1:
            outcome.fail("%d engine resets in the log, %d issued" % (len(segments) - 1,
                                                                     host.segment))
            return
        for number, writes in enumerate(segments):
            jobs = [j for j in host.jobs if j.segment == number]
            size = host.segments[number]["res_size"] or 1
            done = [w for w in writes if w.resp == OKAY]
            if len(done) > len(jobs):
                outcome.fail("segment %d: %d records written for %d jobs" % (number, len(done),
                                                                            len(jobs)))
            expected_count = len(jobs)
            lost = [j for j in jobs if j.lost_ok]
            if len(done) < expected_count and len(done) >= expected_count - len(lost) \
                    and all(j.lost_ok for j in jobs[len(done):]):
                expected_count = len(done)
            if len(done) < expected_count:
                outcome.fail("segment %d: %d records written for %d jobs" % (number, len(done),
                                                                            len(jobs)))
            for k, burst in enumerate(done[:len(jobs)]):
                job = jobs[k]
                slot = k % size
                if burst.beats != 4 or burst.addr != RESULT_RING + 32 * slot:
                    outcome.fail("record %d written as %d beats at %08x, expected 4 at %08x" % (
                        k, burst.beats, burst.addr, RESULT_RING + 32 * slot))
                    continue
                job.record = model.Record.from_words(burst.data)
                self.compare(outcome, job)
        exact.check_case(outcome, self)

    def expect(self, job):
        build = self.build
        if job.status == model.OK and job.blocks is not None:
            job.result = model.search(job.blocks, scenario.code_bits(job.prn, build),
                                      job.desc.centre_freq, job.desc.ratio, build)
        job.expected = model.expected_record(job.desc, job.seq, job.index, job.status,
                                             job.result, job.saturated)

    def compare(self, outcome, job):
        errors = model.compare_record(job.record, job.expected, job.result,
                                      job.saturated_either)
        for error in errors:
            outcome.fail("%s: %s" % (job.describe(), error))
        if errors:
            outcome.note("  seen     %r" % job.record)
            outcome.note("  expected %r" % job.expected)
        if job.result is not None:
            job.result.drop_grid()

    # Transform order of every OK job against the slot tags of the schedule
    def check_schedule(self, outcome, per_job=True):
        report = self.transforms
        build = self.build
        if self.ctx.gate:
            outcome.note("%s: gate level, transform schedule not checked" % self.name)
            return
        if report is None:
            outcome.fail("schedule: no transform report")
            return
        jobs = [j for j in self.host.jobs if j.status == model.OK]
        if self.host.segment or any(j.status == model.ABORTED for j in self.host.jobs):
            raise ValueError("the schedule check takes one reset segment and no abort")
        tags = schedule.SlotTags(build)
        expected = [tags.job(j.desc.start_epoch, j.desc.blocks, j.desc.centre_freq)
                    for j in jobs]

        # The code transform opens each job
        seen = []
        for _, kind, label in report.sequence:
            if kind == schedule.CODE:
                seen.append([])
            elif not seen:
                outcome.fail("schedule: %s transform before the first code transform" % kind)
                return
            if kind == schedule.DATA:
                epoch, sign = label.split(":")[1:3]
                seen[-1].append((kind, (int(epoch), int(sign))))
            else:
                seen[-1].append((kind, None))
        if len(seen) != len(jobs):
            outcome.fail("schedule: %d code transforms for %d OK jobs" % (len(seen), len(jobs)))
            return

        totals = [0, 0, 0, 0]
        for job, want, got in zip(jobs, expected, seen):
            blocks = job.desc.blocks
            data = schedule.data_count(got)
            correlations = schedule.correlation_count(got)
            data_want = schedule.data_count(want)
            correlations_want = schedule.correlation_count(want)
            bound = schedule.plan_data_bound(blocks, build)
            for k, value in enumerate((data, data_want, correlations, correlations_want)):
                totals[k] += value
            if per_job:
                outcome.figure("data_transforms %s T=%d %d (schedule %d, plan %s%d)%s" % (
                    build.name, blocks, data, data_want,
                    "at most " if build.slots < blocks < 2 * build.slots else "", bound,
                    job.label and ", " + job.label))
                outcome.figure("correlation_transforms %s T=%d %d (schedule %d)" % (
                    build.name, blocks, correlations, correlations_want))
            if data != data_want or correlations != correlations_want:
                outcome.fail("schedule: %s ran %d data and %d correlation transforms, expected "
                             "%d and %d" % (job.describe(), data, correlations, data_want,
                                            correlations_want))
            elif got != want:
                where = next(k for k, pair in enumerate(zip(got, want)) if pair[0] != pair[1])
                outcome.fail("schedule: %s transform %d is %s %s, expected %s %s" % (
                    job.describe(), where, got[where][0], got[where][1] or "",
                    want[where][0], want[where][1] or ""))
        if not per_job:
            outcome.figure("data_transforms %s %s %d in %d jobs (schedule %d), correlation %d "
                           "(schedule %d)" % (build.name, self.name, totals[0], len(jobs),
                                              totals[1], totals[2], totals[3]))

    def record_cycle(self, job):
        for burst in self.log.writes:
            if burst.resp == OKAY and burst.beats == 4 and burst.data \
                    and model.Record.from_words(burst.data).seq == job.seq:
                return burst.response_cycle
        return None


# -----------------------------------------------------------------------------
# Scenario helpers
# -----------------------------------------------------------------------------
def satellites_basic(build, cn0=45.0):
    # Data bits change 7, 13 and 3 ms into the stream
    scale = build.points / 5000
    return [scenario.Satellite(3, 1234.4 * scale, 3100.0, cn0, 0.3, bit_offset_ms=13, seed=1),
            scenario.Satellite(11, 3717.8 * scale, -6420.0, cn0 - 2, 1.1, bit_offset_ms=7,
                               seed=2),
            scenario.Satellite(19, 402.1 * scale, 8875.0, cn0 - 4, 2.0, bit_offset_ms=17,
                               seed=3)]


def new_case(ctx, name, wideband=False, fe_half_ps=FE_FAST_HALF_PS):
    return Case(ctx, name, wideband, fe_half_ps)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def test_model(ctx):
    outcome = Outcome("model")
    for problem in scenario.self_test():
        outcome.fail(problem)
    for wideband in (False, True):
        build = model.build_of(wideband)
        expect_off = {False: 214748, True: 53687}[wideband]
        expect_rate = {False: 878750309, True: 2196875772}[wideband]
        if build.offset_word != expect_off or build.code_rate_word != expect_rate:
            outcome.fail("%s offset or code rate word" % build.name)
        cases = [(1234.0, 3100.0, 27), (build.points - 1.0, -10250.0, 0), (0.0, 10250.0, 41),
                 (2000.0, 250.0 + 1000.0 * 3, 27)]
        for tau, doppler, cell in cases:
            sat = scenario.Satellite(7, tau, doppler, 60.0, data=False, code_doppler=False)
            values = scenario.stream(build, [sat], 1, seed=5)
            result = model.search(scenario.blocks_of(values, build), scenario.code_bits(7, build),
                                  scenario.centre_word(build), RATIO_DEFAULT, build)
            if (result.peak_cell, result.peak_index) != (cell, int(tau)) or not result.detect:
                outcome.fail("%s: planted tau %g at %g Hz found at cell %d index %d" % (
                    build.name, tau, doppler, result.peak_cell, result.peak_index))
            d = model.circular_distance(result.second_index, result.peak_index, build.points)
            if d <= build.exclusion:
                outcome.fail("%s: second peak %d inside the exclusion" % (build.name, d))
        # Record and descriptor layout round trips
        record = model.Record(status=0, flags=5, tag=0xBEEF, seq=77, peak=0x80000001,
                              peak_index=4999, peak_cell=41, exp=-3, second=12, second_index=7,
                              desc_index=65535, floor=99, start_epoch=0xFFFFFFFF)
        again = model.Record.from_words(record.words())
        if again.words() != record.words() or again.exp != -3:
            outcome.fail("record round trip")
        desc = model.Descriptor(5, 64, 0x12345678, 0x0A00, 0x30000000, 0xABCD)
        if desc.words()[0] != (5 | (64 << 32) | (0xABCD << 48)) or desc.bad(build) \
                != (64 > build.max_blocks):
            outcome.fail("descriptor layout")
        # The exact power of a noise-free code against itself is N^2 x N^2
        sat_bits = scenario.code_bits(9, build)
        replica = model.code_replica(sat_bits, build)
        word = model.offset_word(0, -1, build)
        block = replica * np.exp(2j * np.pi * ((np.arange(build.points) * word) % 2 ** 32)
                                 / 2 ** 32)
        grid = model.correlation_grid([block], sat_bits, 0, build)
        peak = grid[20, 0]
        if abs(peak / float(build.points) ** 4 - 1.0) > 1e-9:
            outcome.fail("%s: self-correlation power %.6g, expected N^4" % (build.name, peak))
        # A zero grid gives ZERO_POWER and no detection
        zero = model.search([np.zeros(build.points)], sat_bits, 0, RATIO_DEFAULT, build)
        if not zero.zero_power or zero.detect or zero.peak != 0.0:
            outcome.fail("%s: zero input" % build.name)
    check_checker(ctx, outcome)
    check_schedule_model(outcome)
    for problem in exact.self_test(lambda: Outcome("exact check self-test")):
        outcome.fail(problem)
    for problem in top_tie_tests.self_test(sys.modules[__name__]):
        outcome.fail(problem)
    return outcome


def check_schedule_model(outcome):
    # The slot tag model must give the closed form of the sequencer's table
    for wideband in (False, True):
        build = model.build_of(wideband)
        for blocks in range(1, build.max_blocks + 1):
            order = schedule.SlotTags(build).job(0, blocks, 0)
            data = schedule.data_count(order)
            if data != schedule.table_data_count(blocks, build) \
                    or schedule.correlation_count(order) != model.CELLS * blocks:
                outcome.fail("%s T=%d: slot model gives %d data transforms, table %d" % (
                    build.name, blocks, data, schedule.table_data_count(blocks, build)))
            tags = schedule.SlotTags(build)
            tags.job(0, blocks, 0)
            again = schedule.data_count(tags.job(0, blocks, 0))
            if 2 * blocks <= build.slots and again:
                outcome.fail("%s T=%d: %d data transforms with every spectrum stored" % (
                    build.name, blocks, again))

    # The order check must pass the replay itself and fail an extra or a swapped data transform
    build = model.build_of(False)
    centre = scenario.centre_word(build)
    host = SimpleNamespace(segment=0, jobs=[
        SimpleNamespace(status=model.OK, desc=model.Descriptor(0, 2, centre, RATIO_DEFAULT, 0, 0),
                        label="", describe=lambda: "T=2 job")])
    order = schedule.SlotTags(build).job(0, 2, centre)
    sequence = [(k, kind, "data:%d:%d:%08x" % (item[0], item[1], centre) if item else kind)
                for k, (kind, item) in enumerate(order)]
    extra = sequence[:2] + [sequence[1]] + sequence[2:]
    swapped = sequence[:1] + [sequence[2], sequence[1]] + sequence[3:]
    for name, trial, failing in (("replay", sequence, False), ("extra data", extra, True),
                                 ("swapped data", swapped, True)):
        probe = Outcome("schedule probe")
        fake = SimpleNamespace(transforms=SimpleNamespace(sequence=trial), build=build,
                               ctx=SimpleNamespace(gate=None),
                               host=host, name="probe")
        Case.check_schedule(fake, probe)
        if bool(probe.failures) != failing:
            outcome.fail("schedule check on the %s: failures %s" % (name, probe.failures))


def check_checker(ctx, outcome):
    # The transform checker must pass an accurate transform and fail a wrong one
    build = model.build_of(False)
    rng = np.random.default_rng(3)
    bits = scenario.code_bits(2, build)
    code_input = np.rint(model.code_replica(bits, build) * 2 ** 17)
    block = scenario.stream(build, satellites_basic(build), 1, seed=4)
    centre = scenario.centre_word(build)
    data_input = np.rint(model.wipe_off(block, model.offset_word(centre, 1, build), build)
                         * 2 ** 16)
    noise_input = np.rint(rng.normal(0, 2 ** 16, build.points)
                          + 1j * rng.normal(0, 2 ** 16, build.points))
    transforms = []
    for x, span in ((code_input, 5000), (data_input, 6000), (noise_input, 5999)):
        exact = np.fft.fft(x) / 2 ** 4
        transforms.append((-2, x, -2 + 4, np.rint(exact), 0, span))
    broken = np.rint(np.fft.fft(noise_input) / 2 ** 4)
    broken[17] += 2 ** 24
    transforms.append((0, noise_input, 4, broken, 1, 6001))
    transforms.append((-2, code_input, None, None, 0, 3000))
    transforms.append((-2, code_input[:build.points // 2], None, None, 0, 2000))
    path = ctx.root / "checker_dump.bin"
    check.write_dump(path, transforms)
    candidates = check.Candidates()
    candidates.add("code:2", model.code_replica(bits, build))
    for sign in (-1, 1):
        candidates.add("data:0:%d:%08x" % (sign, centre),
                       model.wipe_off(block, model.offset_word(centre, sign, build), build))
    report = check.check_transforms(path, candidates)
    if report.count != 4 or report.kinds != {"code": 1, "data": 1, "correlation": 2}:
        outcome.fail("checker counted %d transforms as %s" % (report.count, report.kinds))
    if len(report.failures) != 1 or "transform 3 " not in report.failures[0]:
        outcome.fail("checker failures %s, expected transform 3 only" % report.failures)
    if report.saturated != [(3, "correlation")]:
        outcome.fail("checker saturation list %s" % report.saturated)
    if min(report.worst["code"], report.worst["data"]) < 90.0:
        outcome.fail("checker worst SQNR %s for exact transforms" % report.worst)
    spans = check.span_failures(report, False)
    if report.spans != {"code": 5000, "data": 6000, "correlation": 6001} or len(spans) != 1 \
            or not spans[0].startswith("correlation"):
        outcome.fail("checker transform spans %s, failures %s" % (report.spans, spans))
    labels = [label for _, _, label in report.sequence]
    if labels[:2] != ["code:2", "data:0:1:%08x" % centre]:
        outcome.fail("checker transform labels %s" % labels)

    # Start and end of each transform, the abandoned ones named from a complete input only
    kinds = ["code", "data", "correlation", "correlation", "code", None]
    ends = [5000, 6000, 5999, 6001, 3000, 2000]
    timeline = [(k, 999 + 10000 * k, 1000 + 10000 * k + ends[k], kinds[k]) for k in range(6)]
    if report.abandoned != 2 or report.timeline != timeline:
        outcome.fail("checker timeline %s, %d abandoned" % (report.timeline, report.abandoned))
    if report.windows("code") != [(999, 6000), (40999, 44000)]:
        outcome.fail("checker code windows %s" % report.windows("code"))
    if report.protocol:
        outcome.fail("checker protocol failures %s on a complete dump" % report.protocol)

    # A transform that starts and never ends must fail
    check.write_dump(path, transforms[:1] + [(-2, code_input, None, None, 0, None)])
    report = check.check_transforms(path, candidates)
    if len(report.protocol) != 1 or "transform 1 " not in report.protocol[0]:
        outcome.fail("checker protocol failures %s, expected transform 1 never finished" %
                     report.protocol)
    path.unlink()


def test_registers(ctx, wideband=False):
    name = "wb_registers" if wideband else "registers"
    outcome = Outcome(name)
    case = new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    host.read(ID, ID_VALUE)
    host.read(BUILD, int(build.wideband) | (build.max_blocks << 8) | (build.slots << 16),
              0x00FFFF01)
    host.log_read(BUILD)
    host.read(STATUS, 0, 0xF)
    host.read(IRQ_STATUS, 0, 0xFF)
    host.read(CTRL, 0, ENABLE | RESUME)
    host.read(DESC_CONS, 0, MASK16)
    host.read(RES_PROD, 0, MASK16)

    # Read-write fields and read-only bits
    host.write(DESC_BASE, 0x1234567F)
    host.read(DESC_BASE, 0x12345660)
    host.write(RES_BASE, 0x89ABCDFF)
    host.read(RES_BASE, 0x89ABCDE0)
    host.write(DESC_SIZE, 0x0001FFFF)
    host.read(DESC_SIZE, 0xFFFF, MASK16)
    host.write(RES_SIZE, 7)
    host.read(RES_SIZE, 7, MASK16)
    host.write(IRQ_ENABLE, 0xA5)
    host.read(IRQ_ENABLE, 0xA5, 0xFF)
    host.write(CAP_BLOCKS, 5)
    host.read(CAP_BLOCKS, 5, CAP_BLOCKS_MASK)
    host.write(ID, 0)
    host.read(ID, ID_VALUE)
    host.write(STATUS, 0xF)
    host.read(STATUS, 0, 0xF)

    # Unmapped offsets
    for offset in (0x018, 0x01C, 0x05C, 0x100, 0xFFC):
        host.read(offset, 0, MASK32, SLVERR)
        host.write(offset, 0xFFFFFFFF, SLVERR)
    host.read(IRQ_ENABLE, 0xA5, 0xFF)

    # Ring registers hold while enabled
    host.write(DESC_BASE, DESC_RING)
    host.write(DESC_SIZE, 4)
    host.write(CTRL, ENABLE)
    host.read(CTRL, ENABLE, ENABLE | RESUME)
    host.write(DESC_BASE, 0x4000_0000)
    host.write(DESC_SIZE, 9)
    host.write(RES_BASE, 0x4000_0000)
    host.write(RES_SIZE, 9)
    host.read(DESC_BASE, DESC_RING)
    host.read(DESC_SIZE, 4, MASK16)
    host.read(RES_BASE, 0x89ABCDE0)
    host.read(RES_SIZE, 7, MASK16)
    host.write(CTRL, ENABLE | RESUME)
    host.read(CTRL, ENABLE, ENABLE | RESUME)
    host.write(CTRL, 0)
    host.write(DESC_SIZE, 8)
    host.read(DESC_SIZE, 8, MASK16)

    # Idle abort, interrupt and W1C
    host.write(IRQ_ENABLE, IRQ_ABORT_DROPPED)
    host.cmd("IRQ", 0)
    host.abort()
    host.read(IRQ_STATUS, IRQ_ABORT_DROPPED, IRQ_ABORT_DROPPED)
    host.cmd("IRQ", 1)
    host.write(IRQ_STATUS, IRQ_ABORT_DROPPED)
    host.read(IRQ_STATUS, 0, IRQ_ABORT_DROPPED)
    host.cmd("IRQ", 0)
    host.abort()
    host.read(IRQ_STATUS, IRQ_ABORT_DROPPED, IRQ_ABORT_DROPPED)
    host.write(IRQ_ENABLE, 0)
    host.cmd("IRQ", 0)
    host.write(IRQ_STATUS, 0xFF)

    # Capture control fields. K has eight bits in both builds, and the
    # narrowband one-shot reaches D - 1 = 255.
    host.write(CAP_CTRL, CAP_ONE_SHOT)
    host.read(CAP_CTRL, CAP_ONE_SHOT, 0x13)
    host.read(STATUS, 0, CAPTURE_RUNNING)
    for blocks in (128, 200, build.ring_blocks - 1, CAP_BLOCKS_MASK):
        host.write(CAP_BLOCKS, 0xFFFFFF00 | blocks)
        host.read(CAP_BLOCKS, blocks, CAP_BLOCKS_MASK)

    # One-shot START with K = 0 stops at once with CAPTURE_DONE
    host.write(CAP_BLOCKS, 0)
    host.read(CAP_BLOCKS, 0, CAP_BLOCKS_MASK)
    host.write(CAP_CTRL, CAP_START | CAP_ONE_SHOT)
    host.wait(100)
    host.read(STATUS, 0, CAPTURE_RUNNING | EPOCH_VALID)
    host.read(IRQ_STATUS, IRQ_CAPTURE_DONE, 0xFF)
    host.write(IRQ_STATUS, IRQ_CAPTURE_DONE)
    host.read(IRQ_STATUS, 0, 0xFF)

    # Read and write in the same clock
    for value in (0x5A, 0xC3, 0x3C):
        host.cmd("WRRD", IRQ_ENABLE, value, value, 0xFF)
    host.write(IRQ_ENABLE, 0)
    case.run(outcome, expect_transforms=False)
    if case.log is not None:
        values = case.log.read_values(BUILD)
        if not values:
            outcome.fail("BUILD was not read, so its cells per set are not checked")
        else:
            cells = values[0] >> 24
            if cells == 0 or CELLS_PER_OFFSET % cells:
                outcome.fail("BUILD cells per set %d does not divide 21" % cells)
            outcome.note("BUILD reads %08x" % values[0])
        same = [c for c in case.log.concurrent if c[3] >= c[2]]
        outcome.note("concurrent read and write: %d of %d reads in or after the write's clock" %
                     (len(same), len(case.log.concurrent)))
        if not same:
            outcome.fail("cover point: no read was accepted in or after its write's clock")
        if case.log.writes:
            outcome.fail("memory writes with no job")
    return outcome


CELLS_PER_OFFSET = model.CELLS_PER_OFFSET


def test_basic(ctx, wideband=False):
    name = "wb_basic" if wideband else "basic"
    outcome = Outcome(name)
    case = new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=50.0 if wideband else 45.0)
    values = scenario.stream(build, sats, 2, seed=11)
    host.setup(irq_enable=IRQ_RECORD)
    code = host.code(sats[0].prn)
    host.one_shot(values)
    host.cmd("IRQ", 0)
    host.submit(host.descriptor(0, 1, code), label="three satellites")
    host.cmd("WAITIRQ", job_budget(build))
    host.read(IRQ_STATUS, IRQ_RECORD, IRQ_RECORD)
    host.read(RES_PROD, 1, MASK16)
    host.write(IRQ_STATUS, IRQ_RECORD)
    host.cmd("IRQ", 0)
    host.consume(1)
    case.run(outcome)
    if case.transforms is not None:
        missing = {"code", "data", "correlation"} - set(case.transforms.kinds)
        if missing:
            outcome.fail("cover point: no %s transform recognised" % ", ".join(sorted(missing)))
    if case.log is not None:
        case.check_records(outcome)
        case.check_schedule(outcome)
        job = host.jobs[0]
        if job.record is not None and job.result is not None:
            sat = sats[0]
            outcome.note("prn %d planted at %.1f samples, %.0f Hz: record cell %d index %d, "
                         "model ratio %.2f dB" % (sat.prn, sat.code_phase, sat.doppler,
                                                 job.record.peak_cell, job.record.peak_index,
                                                 job.result.ratio_db()))
    return outcome


# Detection sweep ---------------------------------------------------------------
def sweep_batch(ctx, index, snapshots, prns, codes, seed, wideband, cn0):
    name = "sweep_%s_%02d" % ("wb" if wideband else "nb", index)
    outcome = Outcome(name)
    case = new_case(ctx, name, wideband)
    case.keep_dump = True
    host = case.host
    build = case.build
    rng = np.random.default_rng(seed)
    streams = []
    plans = []
    for s in range(snapshots):
        sats = scenario.random_satellites(build, rng, len(prns[s]), cn0, prns=prns[s])
        streams.append(scenario.stream(build, sats, 1, seed=int(rng.integers(1 << 30))))
        plans.append(sats)
    values = np.concatenate(streams)
    jobs_total = sum(len(c) for c in codes)
    host.setup(desc_size=max(jobs_total + 2, 4), res_size=max(jobs_total + 2, 4))
    addresses = {}
    for s in range(snapshots):
        for prn in codes[s]:
            if prn not in addresses:
                addresses[prn] = host.code(prn)
    host.one_shot(values)
    descs = []
    labels = []
    for s in range(snapshots):
        for prn in codes[s]:
            descs.append(host.descriptor(s, 1, addresses[prn], ratio=RATIO_DEFAULT))
            present = [sat for sat in plans[s] if sat.prn == prn]
            labels.append("snapshot %d: %s" % (index * 1000 + s, present[0].describe()))
    host.submit(descs, label=labels)
    host.wait_records(job_budget(build) * len(descs))
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
        case.check_schedule(outcome, per_job=False)

    # The miss analysis of the combining run reads the dump and the block of every miss
    misses = [job for job in case.host.jobs if missed(job)]
    for job in misses:
        np.save(case.folder / ("block_%d.npy" % job.seq), job.blocks[0])
    if not misses and not ctx.keep:
        (case.folder / "xf.bin").unlink(missing_ok=True)
    return outcome, case


def missed(job):
    return job.record is not None and job.result is not None and job.record.status == model.OK \
        and (job.record.peak_cell, job.record.peak_index) != (job.result.peak_cell,
                                                              job.result.peak_index)


def test_sweep(ctx, wideband=False, count=SWEEP_COUNT, name=None, group=None):
    name = name or ("wb_sweep" if wideband else "sweep")
    outcome = Outcome(name)
    count = ctx.count or count
    group = min(group or count, count)
    per = SWEEP_CODES_PER_SNAPSHOT

    # Trials are drawn in groups on seeds from 2024 on, so a longer sweep starts with a shorter one
    plans = []
    for first in range(0, count, group):
        rng = np.random.default_rng(2024 + first // group)
        remaining = min(group, count - first)
        snapshots = (remaining + per - 1) // per
        batches = max(1, min(ctx.batches, snapshots))
        for b in range(batches):
            share = snapshots // batches + (1 if b < snapshots % batches else 0)
            prns = []
            codes = []
            for s in range(share):
                take = min(per, remaining)
                remaining -= take
                chosen = [int(p) for p in rng.choice(np.arange(1, 64), size=SWEEP_SATELLITES,
                                                     replace=False)]
                prns.append(chosen)
                codes.append(chosen[:take])
            plans.append((len(plans), share, prns, codes, int(rng.integers(1 << 30))))

    # Every searched code is one of the snapshot's satellites
    def run(plan):
        b, share, prns, codes, seed = plan
        return sweep_batch(ctx, b, share, prns, codes, seed, wideband, SWEEP_CN0)

    # A part runs every N-th batch and saves its trials, and the combining run checks them all
    if ctx.combine:
        trials_seen = []
        for index in range(1, ctx.combine + 1):
            path = ctx.part_root / name / ("part_%d.json" % index)
            if not path.exists():
                outcome.fail("no trials of part %d/%d (%s)" % (index, ctx.combine, path))
                continue
            content = json.loads(path.read_text())
            trials_seen += content["trials"]
            for line in content["failures"]:
                outcome.fail("part %d/%d: %s" % (index, ctx.combine, line))
    else:
        if ctx.part:
            index, total = ctx.part
            plans = [plan for plan in plans if plan[0] % total == index - 1]
            saved = ctx.part_root / name / ("part_%d.json" % index)
            saved.unlink(missing_ok=True)
        try:
            ctx.builder.executable(model.build_of(wideband))
        except BuildError as error:
            outcome.fail("build: %s" % error)
            return outcome
        with ThreadPoolExecutor(max_workers=ctx.jobs) as pool:
            results = list(pool.map(run, plans))
        trials_seen = []
        for batch_outcome, case in results:
            outcome.merge(batch_outcome)
            for job in case.host.jobs:
                if job.record is None or job.result is None or job.record.status != model.OK:
                    continue
                record = job.record
                result = job.result
                error = None
                if record.floor and record.peak and result.floor > 0:
                    error = model.db_error(record.peak / record.floor, result.peak / result.floor)
                trial = dict(label=job.label, record=[int(record.peak_cell),
                                                      int(record.peak_index)],
                             model=[int(result.peak_cell), int(result.peak_index)],
                             detected=bool(record.flags & model.FLAG_DETECT),
                             error=None if error is None else float(error))
                if missed(job):
                    trial.update(case=str(case.folder), seq=int(job.seq), prn=int(job.prn),
                                 centre=int(job.desc.centre_freq), wideband=wideband,
                                 peak=float(record.power(record.peak)))
                trials_seen.append(trial)
        if ctx.part:
            saved.parent.mkdir(parents=True, exist_ok=True)
            saved.write_text(json.dumps(dict(trials=trials_seen, failures=outcome.failures)))
            outcome.note("part %d/%d: %d trials saved in %s" % (index, total, len(trials_seen),
                                                                saved))
            return outcome

    trials = 0
    agree = 0
    cell_agree = 0
    misses = []
    worst_ratio = 0.0
    ratio_bad = 0
    detections = 0
    for trial in trials_seen:
        trials += 1
        same = trial["record"] == trial["model"]
        agree += same
        cell_agree += trial["record"][0] == trial["model"][0]
        detections += trial["detected"]
        if trial["error"] is not None:
            worst_ratio = max(worst_ratio, abs(trial["error"]))
            ratio_bad += abs(trial["error"]) > model.POWER_TOL_DB
        if not same:
            misses.append(trial)
    if trials < count:
        outcome.fail("only %d of %d trials produced an OK record" % (trials, count))
    share = agree / trials if trials else 0.0
    outcome.figure("detection_agreement %s %.2f %% of %d trials at %.0f dB-Hz (target >= %.0f %%)"
                   % ("wb" if wideband else "nb", 100.0 * share, trials, SWEEP_CN0,
                      100.0 * AGREEMENT_TARGET))
    outcome.figure("detection_cell_agreement %s %.2f %%" % ("wb" if wideband else "nb",
                                                           100.0 * (cell_agree / trials
                                                                    if trials else 0.0)))
    outcome.figure("peak_to_floor_error_worst %s %.4f dB (limit %.1f dB)" % (
        "wb" if wideband else "nb", worst_ratio, model.POWER_TOL_DB))
    outcome.note("detections flagged: %d of %d" % (detections, trials))
    if share < AGREEMENT_TARGET:
        outcome.fail("peak agreement %.2f %% below %.0f %%" % (100.0 * share,
                                                             100.0 * AGREEMENT_TARGET))
    if ratio_bad:
        outcome.fail("%d trials with peak-to-floor ratio off by more than %.1f dB" % (
            ratio_bad, model.POWER_TOL_DB))
    for trial in misses:
        try:
            result = miss.analyse(trial)
        except Exception as error:  # an analysis that cannot run fails the sweep
            outcome.fail("miss analysis of %s: %s: %s" % (trial["label"], type(error).__name__,
                                                          error))
            continue
        for line in miss.describe(trial, result):
            outcome.note(line)
        outcome.figure("detection_miss %s %s prn %d gap %.5f dB resolution %.5f dB, %s" % (
            "wb" if wideband else "nb", trial["label"].split(":")[0], trial["prn"],
            result["gap"], result["resolution"], result["cause"]))
    return outcome


# Search speed ------------------------------------------------------------------
def test_speed(ctx, lengths=None, name="speed"):
    outcome = Outcome(name)
    case = new_case(ctx, name)
    host = case.host
    build = case.build
    lengths = lengths or ctx.speed_blocks
    total = sum(lengths)
    if total > build.ring_blocks - 1:
        raise ValueError("speed blocks exceed the snapshot")
    sats = satellites_basic(build, cn0=42.0)
    values = scenario.stream(build, sats, total, seed=21)
    host.setup()
    code = host.code(sats[1].prn)
    other = host.code(sats[0].prn)
    host.one_shot(values)
    marks = []
    epoch = 0
    for blocks in lengths:
        mark = host.mark()
        jobs = host.submit(host.descriptor(epoch, blocks, code), label="T=%d" % blocks)
        host.wait_records(job_budget(build, blocks))
        marks.append((blocks, mark, jobs[0]))

        # Same blocks with another code, so the stored spectra are used again. Not timed.
        if blocks in SPEED_REPEATED:
            host.submit(host.descriptor(epoch, blocks, other), label="repeated, other code")
            host.wait_records(job_budget(build, blocks))
        epoch += blocks
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    case.check_schedule(outcome)
    for blocks, mark, job in marks:
        start = case.log.marks.get(mark)
        end = case.record_cycle(job)
        if start is None or end is None:
            outcome.fail("T=%d: no record to time" % blocks)
            continue
        per_block = (end - start) / blocks
        outcome.figure("search_cycles_per_block nb T=%d %.0f (target <= %d)" % (
            blocks, per_block, SEARCH_CYCLES_TARGET))
        if per_block > SEARCH_CYCLES_TARGET:
            outcome.fail("T=%d: %.0f cycles per code per block above %d" % (
                blocks, per_block, SEARCH_CYCLES_TARGET))
    return outcome


# Corner cases ------------------------------------------------------------------
def test_corners(ctx):
    outcome = Outcome("corners")
    case = new_case(ctx, "corners")
    host = case.host
    build = case.build
    n = build.points
    sats = [scenario.Satellite(5, n - 1.0, 1700.0, 50.0, 0.4, data=False, code_doppler=False),
            scenario.Satellite(8, n - 0.45, -3300.0, 50.0, 1.9, data=False, code_doppler=False),
            scenario.Satellite(13, 2000.0, -10250.0, 48.0, 0.7, data=False),
            scenario.Satellite(17, 3000.0, 10250.0, 48.0, 2.2, data=False),
            scenario.Satellite(22, 4100.0, 1000.0, 48.0, 1.0, data=False),
            scenario.Satellite(26, 777.0, -5750.0, 60.0, 0.1, seed=7),
            scenario.Satellite(29, 2222.0, 4321.0, 40.0, 2.8, seed=8)]
    values = scenario.stream(build, sats, 4, seed=31)
    host.setup()
    codes = {sat.prn: host.code(sat.prn) for sat in sats}
    host.one_shot(values)
    labels = ["peak at index %d" % (n - 1), "peak across the wrap", "Doppler at -10,250 Hz",
              "Doppler at +10,250 Hz", "Doppler midway between cells", "strong satellite",
              "weak satellite 20 dB below"]
    descs = [host.descriptor(0, 1, codes[5]), host.descriptor(0, 1, codes[8]),
             host.descriptor(0, 1, codes[13]), host.descriptor(0, 1, codes[17]),
             host.descriptor(0, 1, codes[22]), host.descriptor(0, 4, codes[26]),
             host.descriptor(0, 4, codes[29])]
    host.submit(descs, label=labels)
    host.wait_records(job_budget(build, 12))
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    intents = [(0, n - 1), (1, None), (2, 0), (3, 41), (4, None), (5, None), (6, None)]
    for k, index_or_cell in intents:
        job = host.jobs[k]
        if job.result is None:
            continue
        result = job.result
        if k == 0 and result.peak_index != n - 1:
            outcome.fail("scenario: model peak of '%s' at index %d" % (labels[k],
                                                                     result.peak_index))
        if k == 1 and result.peak_index not in (n - 1, 0):
            outcome.fail("scenario: model peak of '%s' at index %d" % (labels[k],
                                                                     result.peak_index))
        if k in (2, 3) and result.peak_cell != index_or_cell:
            outcome.fail("scenario: model peak of '%s' in cell %d" % (labels[k],
                                                                     result.peak_cell))
        if k == 4 and result.peak_cell not in (22, 23):
            outcome.fail("scenario: model peak of '%s' in cell %d" % (labels[k],
                                                                     result.peak_cell))
        outcome.note("%s: model cell %d index %d, ratio %.2f dB" % (
            labels[k], result.peak_cell, result.peak_index, result.ratio_db()))
    return outcome


def test_constant(ctx, wideband=False):
    name = "wb_zero_constant" if wideband else "zero_constant"
    outcome = Outcome(name)
    case = new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    host.setup(irq_enable=IRQ_ZERO_POWER)
    code = host.code(4)
    if wideband:
        streams = [scenario.constant_stream(build, 0, 1), scenario.constant_stream(build, 3 - 2j, 1),
                   scenario.constant_stream(build, -8 - 8j, 1)]
        labels = ["all-zero input", "constant input", "constant full-scale input"]
        statuses = [True, False, False]
    else:
        streams = [scenario.constant_stream(build, 1, 1), scenario.constant_stream(build, -3, 1)]
        labels = ["constant +1 input", "constant -3 input"]
        statuses = [False, False]
    values = np.concatenate(streams)
    host.one_shot(values)

    # Centre words that put the carrier of one offset at DC and at a bin edge.
    # Wideband jobs are long, so each wideband input gets one centre word.
    centres = [scenario.centre_word(build), build.offset_word, (build.offset_word * 3) % 2 ** 32]
    descs = []
    names = []
    for k, label in enumerate(labels):
        for centre in (centres[k:k + 1] if wideband else centres):
            descs.append(host.descriptor(k, 1, code, centre=centre))
            names.append("%s, centre word %08x" % (label, centre))
    host.submit(descs, label=names)
    host.wait_records(job_budget(build) * len(descs))
    if wideband:
        host.read(IRQ_STATUS, IRQ_ZERO_POWER, IRQ_ZERO_POWER)
        host.cmd("IRQ", 1)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    for job in host.jobs:
        if job.result is None:
            continue
        zero = statuses[labels.index(job.label.split(",")[0])]
        if job.result.zero_power != zero or (not zero and job.result.detect):
            outcome.fail("scenario: model of '%s' gives zero power %d, detect %d" % (
                job.label, job.result.zero_power, job.result.detect))
    return outcome


def test_back_to_back(ctx):
    outcome = Outcome("back_to_back")
    case = new_case(ctx, "back_to_back")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 2, seed=41)
    host.setup()
    codes = [host.code(sat.prn) for sat in sats] + [host.code(40)]
    host.one_shot(values)

    # Slow memory on every channel while four jobs are queued at once
    host.cmd("LAT", 150, 600, 100, 400)
    host.cmd("BP", 600, 700, 600, 700, 600)
    descs = [host.descriptor(0, 1, codes[0]), host.descriptor(1, 1, codes[1]),
             host.descriptor(0, 1, codes[2]), host.descriptor(1, 1, codes[3])]
    host.submit(descs, label=["prn %d" % s.prn for s in sats] + ["prn 40 absent"])
    host.wait_records(job_budget(build, 4) * 2)
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
        read_count = len(case.log.reads)
        outcome.note("%d read bursts under slow memory" % read_count)

        # Every kind of transfer must have waited on the model's backpressure
        for kind, channel in STALLED_CHANNELS:
            count = case.log.stalls.get((kind, channel))
            if count is None:
                outcome.fail("memory model gave no stall count for %s %s" % (kind, channel))
                continue
            stalled, total = count
            outcome.figure("stalled_handshakes %s %s %d of %d" % (kind, channel, stalled, total))
            if stalled == 0:
                outcome.fail("no %s handshake on %s met backpressure (%d handshakes)" % (
                    kind, channel.upper(), total))
    return outcome


# Transfer kinds and channels of the memory model's stall counts
STALLED_CHANNELS = [("chip", "ar"), ("chip", "r"), ("desc", "ar"), ("desc", "r"),
                    ("record", "aw"), ("record", "w"), ("record", "b")]


def test_clip_reuse(ctx):
    outcome = Outcome("clip_reuse")
    case = new_case(ctx, "clip_reuse")
    host = case.host
    build = case.build

    # Full-scale constant input, wiped to DC by the even offset, puts the
    # whole block energy into one bin of the data spectrum.
    values = scenario.constant_stream(build, 3, 1)
    host.setup()
    code_a = host.code(6)
    code_b = host.code(9)
    host.one_shot(values)
    centre = build.offset_word
    first = host.submit(host.descriptor(0, 1, code_a, centre=centre), label="clip",
                        saturated_either=True)
    host.wait_records()
    second = host.submit(host.descriptor(0, 1, code_b, centre=centre), label="reuse",
                         saturated_either=True)
    host.wait_records()
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    report = case.transforms
    clipped = report.saturated if report is not None else []
    outcome.note("transforms that clipped: %s" % (clipped or "none"))
    if not [seq for seq, kind in clipped if kind == "data"]:
        outcome.fail("no data transform clipped, so the reuse of a clipped spectrum is not "
                     "exercised")
    for job in (first[0], second[0]):
        if job.record is not None and not job.record.flags & model.FLAG_SATURATED:
            outcome.fail("%s: SATURATED not set" % job.describe())
    return outcome


def test_disparate(ctx):
    outcome = Outcome("disparate")
    case = new_case(ctx, "disparate")
    host = case.host
    build = case.build
    values = disparate_stream(build, 4, seed=51)
    host.setup()
    code = host.code(12)
    host.one_shot(values)
    host.submit(host.descriptor(0, 4, code), label="loud and quiet blocks")
    host.wait_records(job_budget(build, 4))
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


def disparate_stream(build, blocks, seed):
    # Alternate blocks of magnitude 3 and magnitude 1, so block exponents differ
    sats = [scenario.Satellite(12, 1500.3, 2600.0, 50.0, 0.5, seed=9)]
    values = scenario.stream(build, sats, blocks, seed=seed)
    if build.wideband:
        return values
    values = np.sign(values)
    for b in range(0, blocks, 2):
        values[b * build.points:(b + 1) * build.points] *= 3
    return values.astype(np.int64)


# Errors ------------------------------------------------------------------------
def test_desc_error(ctx):
    outcome = Outcome("desc_error")
    case = new_case(ctx, "desc_error")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 1, seed=61)
    host.setup()
    code = host.code(sats[0].prn)
    host.one_shot(values)
    host.cmd("ERR", 0, DESC_RING + 32 * 1, DESC_RING + 32 * 2, 0, SLVERR, 0xFFFFFFFF)
    host.cmd("ERR", 1, DESC_RING + 32 * 2 + 16, DESC_RING + 32 * 2 + 24, 0, DECERR, 0xFFFFFFFF)
    descs = [host.descriptor(0, 1, code), host.descriptor(0, 1, code), host.descriptor(0, 1, code),
             host.descriptor(0, 1, code, tag=0x7777)]
    host.submit(descs, status=[None, model.DESC_ERROR, model.DESC_ERROR, None],
                       label=["before", "SLVERR", "DECERR on one beat", "after"])
    host.wait_records(job_budget(build, 2))
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


def test_code_error(ctx):
    outcome = Outcome("code_error")
    case = new_case(ctx, "code_error")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 1, seed=71)
    host.setup()
    good = host.code(sats[1].prn)
    bad = host.bad_code()
    host.one_shot(values)
    host.cmd("ERR", 0, bad + 8 * (build.chip_words - 1), bad + 8 * build.chip_words, 0, SLVERR,
             0xFFFFFFFF)
    descs = [host.descriptor(0, 1, bad), host.descriptor(0, 1, good)]
    host.submit(descs, status=[model.CODE_ERROR, None], label=["chip SLVERR", "after"])
    host.wait_records(job_budget(build, 2))
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


def test_bad_descriptor(ctx, wideband=False):
    name = "wb_limits" if wideband else "bad_descriptor"
    outcome = Outcome(name)
    case = new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    values = scenario.stream(build, satellites_basic(build), 1, seed=81)

    # Rings of four entries, so both wrap during the test
    host.setup(desc_size=4, res_size=4)
    code = host.code(3)
    host.one_shot(values)
    cases = [("T=0", 0, (0, 0, 0, 0)), ("T above maximum", build.max_blocks + 1, (0, 0, 0, 0)),
             ("T=127", 127, (0, 0, 0, 0)), ("word 0 bit 39", 1, (1 << 39, 0, 0, 0)),
             ("word 0 bit 47", 1, (1 << 47, 0, 0, 0)), ("word 1 bit 48", 1, (0, 1 << 48, 0, 0)),
             ("word 1 bit 63", 1, (0, 1 << 63, 0, 0)), ("word 2 bit 32", 1, (0, 0, 1 << 32, 0)),
             ("word 3 bit 0", 1, (0, 0, 0, 1)), ("word 3 bit 63", 1, (0, 0, 0, 1 << 63))]
    descs = [host.descriptor(0, blocks, code, reserved=reserved) for _, blocks, reserved in cases]
    labels = [label for label, _, _ in cases]
    descs.append(host.descriptor(0, 1, code))
    labels.append("good")
    for first in range(0, len(descs), 3):
        host.submit(descs[first:first + 3], label=labels[first:first + 3])
        host.wait_records(job_budget(build, 2))
        host.consume(len(descs[first:first + 3]))
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


def test_wb_t15(ctx):
    outcome = Outcome("wb_t15")
    case = new_case(ctx, "wb_t15", True)
    host = case.host
    build = case.build
    blocks = build.max_blocks
    sats = satellites_basic(build, cn0=38.0)
    values = scenario.stream(build, sats, blocks + 3, seed=91)
    host.setup()
    code = host.code(sats[0].prn)

    # Continuous capture, paused once the window holds the job's 15 blocks
    host.start_capture(CAP_CONTINUOUS)
    file = host.add_samples(values)
    head = blocks * build.points + build.points // 2
    host.fe_wait(host.play(file, 0, head))
    host.read(NEWEST_EPOCH, blocks - 1)
    host.read(OLDEST_EPOCH, 0)
    host.map_epochs(0, values[:blocks * build.points])
    host.cmd("XFMARK")
    host.submit(host.descriptor(0, blocks, code), label="T=15 in continuous capture")
    host.cmd("WAITXF", 2, job_budget(build))
    host.fe_wait(host.play(file, head, len(values) - head, gap=host.slow_gap()))
    host.wait_records(job_budget(build, blocks))
    host.read(IRQ_STATUS, IRQ_OVERRUN, IRQ_OVERRUN)
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
        case.check_schedule(outcome)
    return outcome


def test_wb_schedule(ctx):
    outcome = Outcome("wb_schedule")
    case = new_case(ctx, "wb_schedule", True)
    host = case.host
    build = case.build
    total = sum(WB_SCHEDULE_BLOCKS) + 1
    sats = satellites_basic(build, cn0=45.0)
    values = scenario.stream(build, sats, total, seed=93)
    host.setup()
    codes = [host.code(sats[0].prn), host.code(sats[1].prn)]
    host.one_shot(values)
    marks = []
    epoch = 0
    for blocks in WB_SCHEDULE_BLOCKS:
        mark = host.mark()
        jobs = host.submit(host.descriptor(epoch, blocks, codes[0]), label="T=%d" % blocks)
        host.wait_records(job_budget(build, blocks))
        marks.append((blocks, mark, jobs[0]))
        epoch += blocks

    # Both spectra of a T = 1 block stay stored for the next code
    host.submit([host.descriptor(epoch, 1, codes[0]), host.descriptor(epoch, 1, codes[1])],
                label=["T=1", "T=1 repeated, other code"])
    host.wait_records(job_budget(build, 2))
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    case.check_schedule(outcome)
    for blocks, mark, job in marks:
        start = case.log.marks.get(mark)
        end = case.record_cycle(job)
        if start is None or end is None:
            outcome.fail("T=%d: no record to time" % blocks)
            continue
        outcome.figure("search_cycles_per_block wb T=%d %.0f (no target)" % (
            blocks, (end - start) / blocks))
    return outcome


def test_data_unavailable(ctx):
    outcome = Outcome("data_unavailable")
    case = new_case(ctx, "data_unavailable")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    first = scenario.stream(build, sats, 4, seed=101)
    second = scenario.stream(build, sats, 4, seed=102, first=4 * build.points)
    host.setup()
    code = host.code(sats[0].prn)
    host.one_shot(first)
    host.read(OLDEST_EPOCH, 0)

    # A restart makes the first capture's epochs non-resident
    host.one_shot(second)
    host.read(OLDEST_EPOCH, 4)
    for epoch in range(4):
        del host.epochs[epoch]
    host.submit([host.descriptor(2, 1, code), host.descriptor(5, 1, code),
                 host.descriptor(3, 2, code), host.descriptor(8, 1, code)],
                status=[model.DATA_UNAVAILABLE, None, model.DATA_UNAVAILABLE,
                        model.DATA_UNAVAILABLE],
                label=["older than OLDEST_EPOCH", "resident", "straddles the restart",
                       "after a stopped one-shot capture"])
    host.wait_records(job_budget(build, 2))

    # A job waits for a block, then capture stops
    host.start_capture(CAP_CONTINUOUS)
    file = host.add_samples(scenario.stream(build, sats, 1, seed=103))
    host.fe_wait(host.play(file, 0, build.points // 2))
    host.submit(host.descriptor(9, 1, code), status=model.DATA_UNAVAILABLE,
                label="waiting when capture stops")
    host.wait(20000)
    host.read(RES_PROD, 4, MASK16)
    host.write(CAP_CTRL, CAP_STOP)
    host.read(STATUS, 0, CAPTURE_RUNNING)
    host.wait_records(job_budget(build))
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


def test_record_error(ctx):
    outcome = Outcome("record_error")
    case = new_case(ctx, "record_error")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 1, seed=111)
    host.setup(irq_enable=IRQ_ERROR)
    codes = [host.code(sat.prn) for sat in sats]
    host.one_shot(values)
    host.cmd("ERR", 0, RESULT_RING + 32, RESULT_RING + 64, 1, SLVERR, 1)
    host.submit([host.descriptor(0, 1, c) for c in codes], label=["first", "write error",
                                                                 "after resume"])
    host.cmd("WAITIRQ", job_budget(build, 3))
    host.read(STATUS, HALTED, HALTED)
    host.read(IRQ_STATUS, IRQ_ERROR, IRQ_ERROR)
    host.read(RES_PROD, 1, MASK16)

    # Halted: nothing more is written until RESUME
    host.wait(job_budget(build))
    host.read(RES_PROD, 1, MASK16)
    host.read(STATUS, HALTED, HALTED)
    host.write(IRQ_STATUS, IRQ_ERROR)
    host.cmd("IRQ", 0)
    host.write(CTRL, ENABLE | RESUME)
    host.wait_records(job_budget(build, 2))
    host.read(STATUS, 0, HALTED)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    failed = [w for w in case.log.writes if w.resp != OKAY]
    if len(failed) != 1 or failed[0].addr != RESULT_RING + 32:
        outcome.fail("expected one failed record write at entry 1, saw %d" % len(failed))
    else:
        rewrite = [w for w in case.log.writes if w.resp == OKAY and w.addr == failed[0].addr]
        if len(rewrite) != 1 or rewrite[0].data != failed[0].data:
            outcome.fail("the record after RESUME differs from the one that failed")
        halted = [w for w in case.log.writes if failed[0].cycle < w.cycle
                  and w.cycle < rewrite[0].cycle] if rewrite else []
        if halted:
            outcome.fail("%d record writes while halted" % len(halted))
    return outcome


def test_ring_full(ctx):
    outcome = Outcome("ring_full")
    case = new_case(ctx, "ring_full")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 1, seed=121)
    host.setup(res_size=2)
    codes = [host.code(sat.prn) for sat in sats]
    host.one_shot(values)
    host.submit([host.descriptor(0, 1, c) for c in codes], label=["first", "second", "third"])
    host.poll(RES_PROD, 1, MASK16, job_budget(build))

    # A size-2 ring holds one record, so the engine must wait for the host
    host.wait(2 * job_budget(build))
    host.read(RES_PROD, 1, MASK16)
    host.consume(1)
    host.poll(RES_PROD, 0, MASK16, job_budget(build, 2))
    host.wait(job_budget(build))
    host.read(RES_PROD, 0, MASK16)
    host.consume(1)
    host.poll(RES_PROD, 1, MASK16, job_budget(build))
    host.read(STATUS, 0, BUSY)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    records = [w for w in case.log.writes if w.resp == OKAY]
    consumes = [c for c, op in command_cycles(case, "WR") if op == RES_CONS]
    if len(records) != 3 or len(consumes) < 2:
        outcome.fail("ring full: %d records and %d RES_CONS writes logged, expected 3 and 2" % (
            len(records), len(consumes)))
    elif records[1].cycle < consumes[0] or records[2].cycle < consumes[1]:
        outcome.fail("a record was written into a full ring")
    return outcome


def command_cycles(case, op):
    # Register writes as (cycle, offset), taken from the command echo
    found = []
    lines = case.host.lines
    echo = [line.split() for line in (case.folder / "log.txt").read_text().splitlines()
            if line.startswith("C ")]
    k = 0
    for entry in echo:
        while k < len(lines) and lines[k].split()[0] != entry[2]:
            k += 1
        if k >= len(lines):
            break
        parts = lines[k].split()
        if parts[0] == op:
            found.append((int(entry[1]), int(parts[1], 16)))
        k += 1
    return found


def test_abort(ctx):
    outcome = Outcome("abort")
    case = new_case(ctx, "abort")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    values = np.concatenate([scenario.stream(build, sats, 2, seed=131),
                             disparate_stream(build, 4, seed=132)])
    host.setup(irq_enable=IRQ_ABORT_DROPPED)
    codes = [host.code(sat.prn) for sat in sats]
    host.one_shot(values)

    # Idle
    host.abort()
    host.read(IRQ_STATUS, IRQ_ABORT_DROPPED, IRQ_ABORT_DROPPED)
    host.cmd("IRQ", 1)
    host.write(IRQ_STATUS, IRQ_ABORT_DROPPED)

    # After the last correlation transform of a fresh T = 1 job has started
    host.cmd("XFMARK")
    host.submit(host.descriptor(0, 1, codes[0]), label="abort after last transform")
    host.cmd("WAITXF", 1 + 2 + model.CELLS, job_budget(build))
    host.abort()
    host.wait_records()
    host.read(IRQ_STATUS, IRQ_ABORT_DROPPED, IRQ_ABORT_DROPPED)
    host.write(IRQ_STATUS, IRQ_ABORT_DROPPED)

    # During the record write
    host.cmd("WATCH", RESULT_RING, RESULT_RING + 32 * 64)
    host.cmd("LAT", 2, 2, 3000, 3000)
    host.submit(host.descriptor(1, 1, codes[1]), label="abort during record write")
    host.cmd("WAITAW", 1, job_budget(build))
    host.abort()
    host.wait_records()
    host.read(IRQ_STATUS, IRQ_ABORT_DROPPED, IRQ_ABORT_DROPPED)
    host.write(IRQ_STATUS, IRQ_ABORT_DROPPED)
    host.cmd("LAT", 2, 2, 2, 2)

    # Mid-search, with a job queued behind the target
    target_seq = host.seq + 1
    host.cmd("XFMARK")
    host.submit([host.descriptor(2, 1, codes[1]), host.descriptor(2, 4, codes[2]),
                        host.descriptor(3, 1, codes[0])],
                       status=[None, model.ABORTED, None],
                       label=["before the target", "aborted mid-search", "queued behind"])
    host.cmd("WAITXF", 1 + 2 + model.CELLS + 1 + 8 + 20, job_budget(build, 2))
    host.log_read(JOB_SEQ)
    host.abort()
    host.read(ABORT_SEQ, target_seq)
    host.wait_records(job_budget(build, 3))
    host.read(IRQ_STATUS, 0, IRQ_ABORT_DROPPED)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    seen = case.log.read_values(JOB_SEQ)
    if not seen:
        outcome.fail("JOB_SEQ was not read before the mid-search abort")
    elif seen[-1] != target_seq:
        outcome.fail("JOB_SEQ read %d before the abort, the target is %d" % (seen[-1],
                                                                           target_seq))
    return outcome


# Resets ------------------------------------------------------------------------
def test_reset_engine(ctx):
    outcome = Outcome("reset_engine")
    case = new_case(ctx, "reset_engine")
    host = case.host
    build = case.build
    sats = satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, 1, seed=141)

    def reset_checks():
        host.read(ID, ID_VALUE)
        host.read(STATUS, 0, 0xF)
        host.read(IRQ_STATUS, 0, 0xFF)
        host.read(DESC_CONS, 0, MASK16)
        host.read(RES_PROD, 0, MASK16)

    # Reset in a read burst, with slow memory
    host.setup()
    code = host.code(sats[0].prn)
    host.one_shot(values)
    host.cmd("LAT", 100, 300, 100, 300)
    host.cmd("BP", 300, 800, 300, 800, 300)
    host.submit(host.descriptor(0, 1, code), label="cut by reset in a read burst",
                lost_ok=True)
    host.cmd("RSTBEAT", 0, 2, 20, job_budget(build))
    host.cmd("SPIN", STATUS, job_budget(build))
    host.segment += 1
    host.reset_state()
    reset_checks()

    # Full job after the reset
    host.cmd("LAT", 2, 2, 2, 2)
    host.cmd("BP", 0, 0, 0, 0, 0)
    host.setup()
    host.one_shot(values)
    host.submit(host.descriptor(0, 1, code), label="after reset, cut in the record write",
                lost_ok=True)

    # Reset in the record write burst
    host.cmd("BP", 0, 0, 0, 950, 0)
    host.cmd("RSTBEAT", 1, 1, 20, job_budget(build))
    host.cmd("SPIN", STATUS, job_budget(build))
    host.segment += 1
    host.reset_state()
    reset_checks()
    host.cmd("BP", 0, 0, 0, 0, 0)
    host.setup()
    host.one_shot(values)
    host.submit(host.descriptor(0, 1, code), label="full job after two resets")
    host.wait_records()
    case.run(outcome)
    if case.log is None:
        return outcome
    if len(case.log.reset_cycles()) != 2:
        outcome.fail("expected two engine resets, saw %d" % len(case.log.reset_cycles()))
    case.check_records(outcome)
    return outcome


def periodic_values(build, seed, blocks):
    # One block repeated: carrier at a whole number of kHz, no data, no code Doppler
    sats = [scenario.Satellite(14, 1717.0 * build.points / 5000, 2000.0, 47.0, 0.9, data=False,
                               code_doppler=False)]
    if not build.wideband:
        intermediate = 1.25e6
    else:
        intermediate = 0.0
    block = scenario.stream(build, sats, 1, seed=seed, intermediate=intermediate)
    return scenario.periodic_stream(block, blocks), intermediate


def test_reset_frontend(ctx):
    outcome = Outcome("reset_frontend")
    case = new_case(ctx, "reset_frontend", fe_half_ps=FE_REAL_HALF_PS[False])
    host = case.host
    build = case.build
    n = build.points
    values, intermediate = periodic_values(build, 151, 12)
    centre = scenario.centre_word(build, intermediate=intermediate)
    host.setup(irq_enable=IRQ_CAPTURE_GAP)
    code = host.code(14)
    file = host.add_samples(values)

    # Reset in mid-capture, in the middle of epoch 2
    # The front end offers nothing at the edge that samples fe_rst_n high and
    # plays from the next edge, so the sample at the eighth edge, the first
    # taken, is the seventh played. The front end checks that it presents it.
    first_taken = 6
    host.start_capture(CAP_CONTINUOUS)
    host.fe_wait(host.play(file, 0, 2 * n + n // 3))
    host.read(NEWEST_EPOCH, 1)
    host.cmd("FERSTFIRST", 24, 1, file, first_taken)
    host.fe_wait(host.play(file, 0, 6 * n))
    host.read(IRQ_STATUS, IRQ_CAPTURE_GAP, IRQ_CAPTURE_GAP)
    host.cmd("IRQ", 1)
    host.write(IRQ_STATUS, IRQ_CAPTURE_GAP)
    host.read(STATUS, CAPTURE_RUNNING | EPOCH_VALID, CAPTURE_RUNNING | EPOCH_VALID)
    host.log_read(OLDEST_EPOCH)
    host.log_read(NEWEST_EPOCH)
    host.read(OLDEST_EPOCH, 4)
    for epoch in range(4, 8):
        host.epochs[epoch] = values[first_taken:first_taken + n]
    host.epochs[0] = values[:n]
    host.submit([host.descriptor(1, 1, code, centre=centre),
                 host.descriptor(4, 2, code, centre=centre)],
                status=[model.DATA_UNAVAILABLE, None],
                label=["epoch before the gap", "epochs after the gap"])
    host.wait_records(job_budget(build, 2))

    # Reset while a job runs on pinned blocks
    host.cmd("XFMARK")
    host.submit(host.descriptor(5, 2, code, centre=centre), label="job across a front-end reset")
    host.cmd("WAITXF", 10, job_budget(build))
    host.cmd("FERST", 24, 1)
    host.wait_records(job_budget(build, 2))
    host.read(IRQ_STATUS, IRQ_CAPTURE_GAP, IRQ_CAPTURE_GAP)
    host.write(IRQ_STATUS, IRQ_CAPTURE_GAP)

    # Reset while a job waits for a block that has not arrived
    host.submit(host.descriptor(200, 1, code, centre=centre), status=model.DATA_UNAVAILABLE,
                label="waiting across a front-end reset")
    host.wait(20000)
    host.read(RES_PROD, 3, MASK16)
    host.cmd("FERST", 24, 0)
    host.wait_records(job_budget(build))
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


def test_capture_modes(ctx):
    outcome = Outcome("capture_modes")
    case = new_case(ctx, "capture_modes", fe_half_ps=FE_REAL_HALF_PS[False])
    host = case.host
    build = case.build
    n = build.points
    sats = satellites_basic(build, cn0=47.0)
    host.setup(irq_enable=IRQ_CAPTURE_DONE)
    code = host.code(sats[0].prn)

    # One-shot of three blocks
    values = scenario.stream(build, sats, 3, seed=161)
    host.write(CAP_BLOCKS, 3)
    host.read(CAP_BLOCKS, 3, CAP_BLOCKS_MASK)
    host.write(CAP_CTRL, CAP_START | CAP_ONE_SHOT)
    host.read(CAP_CTRL, CAP_ONE_SHOT, CAP_START | 0x3)
    host.read(STATUS, CAPTURE_RUNNING, CAPTURE_RUNNING | EPOCH_VALID)
    host.wait(host.settle_cycles())
    host.cmd("IRQ", 0)
    file = host.add_samples(np.concatenate([values, values[:n // 2]]))
    host.fe_wait(host.play(file))
    host.cmd("WAITIRQ", 20000)
    host.read(IRQ_STATUS, IRQ_CAPTURE_DONE, IRQ_CAPTURE_DONE)
    host.write(IRQ_STATUS, IRQ_CAPTURE_DONE)
    host.read(STATUS, EPOCH_VALID, CAPTURE_RUNNING | EPOCH_VALID)
    host.read(NEWEST_EPOCH, 2)
    host.read(OLDEST_EPOCH, 0)
    host.map_epochs(0, values)
    host.epoch_next = 3
    host.submit(host.descriptor(1, 2, code), label="one-shot blocks")
    host.wait_records(job_budget(build, 2))

    # Continuous capture of a periodic stream, with a job waiting for its blocks
    periodic, intermediate = periodic_values(build, 162, 4)
    centre = scenario.centre_word(build, intermediate=intermediate)
    host.write(CAP_CTRL, CAP_START | CAP_CONTINUOUS)
    host.wait(host.settle_cycles())
    code14 = host.code(14)
    for epoch in range(4, 8):
        host.epochs[epoch] = periodic[:n]
    host.submit(host.descriptor(5, 1, code14, centre=centre), label="waits for its block")
    file = host.add_samples(periodic)
    host.fe_wait(host.play(file, 0, len(periodic) - n // 2, gap=host.slow_gap()))
    host.wait_records(job_budget(build))
    host.read(STATUS, CAPTURE_RUNNING, CAPTURE_RUNNING)
    host.log_read(NEWEST_EPOCH)

    # Stop drops the partial block
    host.write(CAP_CTRL, CAP_STOP)
    host.read(STATUS, 0, CAPTURE_RUNNING)
    host.fe_wait(host.play(file, 0, n))
    host.log_read(NEWEST_EPOCH)
    host.read(IRQ_STATUS, 0, IRQ_CAPTURE_OVERFLOW | IRQ_CAPTURE_GAP)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)
    newest = case.log.read_values(NEWEST_EPOCH)
    if len(newest) != 2:
        outcome.fail("NEWEST_EPOCH read %d times around the stop, expected 2" % len(newest))
    elif newest[0] != newest[1]:
        outcome.fail("NEWEST_EPOCH moved from %d to %d after stop" % tuple(newest))
    return outcome


def test_residency(ctx, wideband=False):
    name = "wb_residency" if wideband else "residency"
    outcome = Outcome(name)
    case = new_case(ctx, name, wideband)
    host = case.host
    build = case.build
    n = build.points
    depth = build.ring_blocks
    played = depth + 4
    oldest = played - 1 - (depth - 2)
    sats = satellites_basic(build, cn0=47.0)
    values = scenario.stream(build, sats, played + 2, seed=171)
    host.setup(irq_enable=IRQ_OVERRUN)
    code = host.code(sats[2].prn)
    host.start_capture(CAP_CONTINUOUS)
    file = host.add_samples(values)

    # Pause in the middle of the block that is overwriting epoch oldest - 1
    head = played * n + n // 2
    host.fe_wait(host.play(file, 0, head))
    host.read(NEWEST_EPOCH, played - 1)
    host.read(OLDEST_EPOCH, oldest)
    host.read(STATUS, CAPTURE_RUNNING | EPOCH_VALID, CAPTURE_RUNNING | EPOCH_VALID)
    host.map_epochs(0, values[:played * n])
    host.cmd("XFMARK")
    host.submit([host.descriptor(oldest, 1, code), host.descriptor(oldest - 1, 1, code)],
                status=[None, model.DATA_UNAVAILABLE],
                label=["at OLDEST_EPOCH", "one older than OLDEST_EPOCH"])
    host.cmd("WAITXF", 2, job_budget(build))

    # Samples flow again: the block in progress would push the pinned block out
    host.fe_wait(host.play(file, head, len(values) - head, gap=host.slow_gap()))
    host.wait_records(job_budget(build))
    host.read(IRQ_STATUS, IRQ_OVERRUN, IRQ_OVERRUN)
    case.run(outcome)
    if case.log is not None:
        case.check_records(outcome)
    return outcome


def test_tag_gap(ctx):
    outcome = Outcome("tag_gap")
    case = new_case(ctx, "tag_gap")
    host = case.host
    build = case.build
    n = build.points
    values, intermediate = periodic_values(build, 181, 7)
    centre = scenario.centre_word(build, intermediate=intermediate)
    host.setup(irq_enable=IRQ_CAPTURE_GAP)
    code = host.code(14)
    file = host.add_samples(values)

    # Spectra of epochs 2 and 3 stored by a first job
    host.start_capture(CAP_CONTINUOUS)
    host.fe_wait(host.play(file, 0, 4 * n + n // 3))
    host.read(NEWEST_EPOCH, 3)
    host.read(OLDEST_EPOCH, 0)
    host.read(IRQ_STATUS, 0, IRQ_CAPTURE_GAP | IRQ_CAPTURE_OVERFLOW)
    for epoch in range(4):
        host.epochs[epoch] = values[:n]
    host.submit(host.descriptor(2, 2, code, centre=centre), label="stores epochs 2 and 3")
    host.wait_records(job_budget(build, 2))
    host.cmd("IRQ", 0)

    # Front-end reset in the middle of epoch 4
    # The front end stays idle for a while after the reset, so the first sample
    # taken is the first one played whatever the engine's start-up latency.
    host.cmd("FERST", 24, 1)
    host.fe_wait(20000)
    host.wait(host.settle_cycles())

    # The restart epoch is 4 or 8, and epochs 8 and 9 are complete either way
    host.fe_wait(host.play(file, 0, 6 * n + n // 2))
    host.read(IRQ_STATUS, IRQ_CAPTURE_GAP, IRQ_CAPTURE_GAP)
    host.cmd("IRQ", 1)
    host.write(IRQ_STATUS, IRQ_CAPTURE_GAP)
    host.read(STATUS, CAPTURE_RUNNING | EPOCH_VALID, CAPTURE_RUNNING | EPOCH_VALID)
    host.log_read(OLDEST_EPOCH)
    host.log_read(NEWEST_EPOCH)
    for epoch in (8, 9):
        host.epochs[epoch] = values[:n]
    host.submit([host.descriptor(2, 4, code, centre=centre),
                 host.descriptor(8, 2, code, centre=centre)],
                status=[model.DATA_UNAVAILABLE, None],
                label=["same centre across the gap", "epochs after the gap"])
    host.wait_records(job_budget(build, 2))
    host.read(IRQ_STATUS, 0, IRQ_CAPTURE_GAP | IRQ_CAPTURE_OVERFLOW | IRQ_OVERRUN)
    case.run(outcome)
    if case.log is None:
        return outcome
    case.check_records(outcome)

    # Restart window seen after the gap
    oldest = case.log.read_values(OLDEST_EPOCH)
    newest = case.log.read_values(NEWEST_EPOCH)
    if len(oldest) != 1 or len(newest) != 1:
        outcome.fail("OLDEST_EPOCH and NEWEST_EPOCH not read once each after the gap")
    else:
        outcome.note("tag_gap: OLDEST_EPOCH %d, NEWEST_EPOCH %d after the gap" % (oldest[0],
                                                                                  newest[0]))
        if oldest[0] not in (4, 8):
            outcome.fail("OLDEST_EPOCH %d after the gap, expected the restart epoch 4 or 8"
                         % oldest[0])
        if not (oldest[0] <= 8 and newest[0] >= 9):
            outcome.fail("epochs 8 and 9 outside the window %d to %d" % (oldest[0], newest[0]))
    return outcome


# -----------------------------------------------------------------------------
# Test table
# -----------------------------------------------------------------------------
TESTS = [
    ("model", test_model, False, "float64 model self-check, no simulation"),
    ("registers", test_registers, False, "register map, responses, W1C, concurrent access"),
    ("basic", test_basic, False, "one job, three satellites"),
    ("corners", test_corners, False, "wrap, Doppler edges and midway, strong and weak"),
    ("zero_constant", test_constant, False, "constant inputs"),
    ("disparate", test_disparate, False, "T=4 with blocks at disparate exponents"),
    ("back_to_back", test_back_to_back, False, "queued jobs, different codes, slow memory"),
    ("clip_reuse", test_clip_reuse, False, "clipped spectrum reused by a second job"),
    ("desc_error", test_desc_error, False, "descriptor SLVERR and DECERR"),
    ("code_error", test_code_error, False, "chip SLVERR"),
    ("bad_descriptor", test_bad_descriptor, False, "T=0, T above maximum, reserved bits"),
    ("data_unavailable", test_data_unavailable, False, "non-resident and never-arriving blocks"),
    ("record_error", test_record_error, False, "record SLVERR, halt and RESUME"),
    ("ring_full", test_ring_full, False, "result ring full"),
    ("abort", test_abort, False, "idle, last transform, record write, mid-search"),
    ("reset_engine", test_reset_engine, False, "rst_n in read and write bursts"),
    ("reset_frontend", test_reset_frontend, False, "fe_rst_n mid-capture and mid-job"),
    ("capture_modes", test_capture_modes, False, "one-shot, continuous, stop, waiting job"),
    ("residency", test_residency, False, "ring wrap, OLDEST_EPOCH and one older, overrun"),
    ("tag_gap", test_tag_gap, False, "stored spectra dropped by a front-end reset"),
    ("speed", test_speed, False, "search cycles per block at T = 1, 8, 9, 16, 17"),
    ("speed_long", lambda ctx: test_speed(ctx, SPEED_BLOCKS_LONG, "speed_long"), True,
     "search cycles per block at T = 64"),
    ("sweep", test_sweep, False, "detection agreement at 40 dB-Hz"),
    ("wb_registers", lambda ctx: test_registers(ctx, True), False,
     "wideband register map, CAP_BLOCKS width"),
    ("wb_limits", lambda ctx: test_bad_descriptor(ctx, True), False, "wideband T=16 and others"),
    ("wb_basic", lambda ctx: test_basic(ctx, True), False, "wideband job, three satellites"),
    ("wb_zero_constant", lambda ctx: test_constant(ctx, True), False, "wideband zero input"),
    ("wb_residency", lambda ctx: test_residency(ctx, True), True, "wideband ring wrap"),
    ("wb_t15", test_wb_t15, True, "wideband T=15 in continuous capture"),
    ("wb_schedule", test_wb_schedule, False, "wideband T = 4, 5 and a stored T = 1"),
    ("wb_sweep", lambda ctx: test_sweep(ctx, True, WB_SWEEP_COUNT), True,
     "wideband detection sweep, %d trials" % WB_SWEEP_COUNT),
    ("wb_sweep_long", lambda ctx: test_sweep(ctx, True, SWEEP_COUNT, "wb_sweep_long",
                                             WB_SWEEP_COUNT), True,
     "wideband detection sweep, %d trials, the first %d those of wb_sweep" % (SWEEP_COUNT,
                                                                             WB_SWEEP_COUNT)),
]

# Capture and snapshot tests live in their own file and use the helpers above
import top_capture_tests  # noqa: E402

TESTS += top_capture_tests.tests(sys.modules[__name__])

# Tests written for the test plan's cover points, also on the helpers above
import top_cover_tests  # noqa: E402

TESTS += top_cover_tests.tests(sys.modules[__name__])

# Wideband tests for the cover points that only the narrowband tests reached
import top_wb_cover_tests  # noqa: E402

TESTS += top_wb_cover_tests.tests(sys.modules[__name__])

# Records decided by exact ties of nonzero powers
import top_tie_tests  # noqa: E402

TESTS += top_tie_tests.tests(sys.modules[__name__])


class Context:
    def __init__(self, args):
        self.root = args.build_dir
        self.case_root = args.build_dir / "cases"
        self.case_root.mkdir(parents=True, exist_ok=True)
        self.gate = getattr(args, "gate", None)
        self.builder = Builder(getattr(args, "model_dir", None) or model_root(), args.standin,
                               not args.no_coverage, self.gate, getattr(args, "build_jobs", 2),
                               getattr(args, "gate_build", "nb"),
                               getattr(args, "quick_build", False))
        self.seed = args.seed
        self.keep = args.keep
        self.count = args.count
        self.jobs = args.jobs
        self.batches = args.batches
        self.wall_limit = args.wall_limit
        self.speed_blocks = args.speed_blocks
        self.part = getattr(args, "part", None)
        self.combine = getattr(args, "combine", None)
        self.part_root = self.root.parent / "parts"
        self.sim_slots = threading.Semaphore(self.jobs)


def part_of(text):
    index, _, total = text.partition("/")
    if not (index.isdigit() and total.isdigit() and 1 <= int(index) <= int(total)):
        raise argparse.ArgumentTypeError("a part is K/N with 1 <= K <= N")
    return int(index), int(total)


def main():
    parser = argparse.ArgumentParser(description="aq_top top-level tests")
    parser.add_argument("tests", nargs="*", help="test names, 'all' or 'long'")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "top_verify")
    parser.add_argument("--seed", type=int, default=SIM_SEED)
    parser.add_argument("--count", type=int, default=None,
                        help="detection sweep trials, in place of each sweep's own")
    parser.add_argument("--batches", type=int, default=4, help="sweep simulations")
    parser.add_argument("--jobs", type=int, default=2, help="parallel simulations (at most 2)")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="Verilator threads and compiler processes of a model build")
    parser.add_argument("--speed-blocks", type=lambda s: [int(x) for x in s.split(",")],
                        default=list(SPEED_BLOCKS))
    parser.add_argument("--wall-limit", type=int, default=3600)
    parser.add_argument("--model-dir", type=Path, default=None,
                        help="folder of the shared models (default $AQ_BUILD/models/top)")
    parser.add_argument("--part", type=part_of, default=None,
                        help="run part K/N of a sweep's batches and save its trials")
    parser.add_argument("--combine", type=int, default=None, metavar="N",
                        help="check a sweep from the trials of its N saved parts")
    parser.add_argument("--build-only", choices=["nb", "wb"], action="append", default=[],
                        help="build the shared model of a build and stop")
    parser.add_argument("--keep", action="store_true", help="keep transform dumps")
    parser.add_argument("--no-coverage", action="store_true",
                        help="use a model without coverage, which simulates twice as fast")
    parser.add_argument("--quick-build", action="store_true",
                        help="with --no-coverage, compile the model at -O1")
    parser.add_argument("--standin", type=Path, action="append", default=[],
                        help="replace the RTL by behavioral files, to debug the testbench")
    parser.add_argument("--gate", type=Path, default=None,
                        help="run on this synthesized netlist instead of the RTL")
    parser.add_argument("--gate-build", choices=["nb", "wb"], default="nb",
                        help="build of the --gate netlist (default nb)")
    args = parser.parse_args()
    args.jobs = max(1, min(args.jobs, 2))
    args.build_dir = args.build_dir.resolve()
    args.model_dir = args.model_dir.resolve() if args.model_dir else None
    args.standin = [p.resolve() for p in args.standin]
    args.gate = args.gate.resolve() if args.gate else None

    if args.list:
        for name, _, long_run, text in TESTS:
            print("%-18s %-5s %s" % (name, "long" if long_run else "", text))
        return 0

    if args.build_only:
        builder = Builder(args.model_dir or model_root(), args.standin, not args.no_coverage,
                          build_jobs=args.build_jobs, quick=args.quick_build)
        try:
            for name in args.build_only:
                print("model %s" % builder.executable(model.build_of(name == "wb")))
        except BuildError as error:
            print("FAIL build: %s" % error)
            return 1
        return 0

    names = args.tests or ["all"]
    selected = []
    for name in names:
        if name == "all":
            selected += [t for t in TESTS if not t[2]]
        elif name == "long":
            selected += [t for t in TESTS if t[2]]
        else:
            match = [t for t in TESTS if t[0] == name]
            if not match:
                print("unknown test %s" % name)
                return 2
            selected += match

    ctx = Context(args)
    passed = failed = 0

    def run(entry):
        name, function, _, _ = entry
        started = time.time()
        try:
            outcome = function(ctx)
        except Exception as error:  # a crash in a test is a failure, never a skip
            outcome = Outcome(name)
            outcome.fail("test crashed: %s: %s" % (type(error).__name__, error))
        outcome.name = name
        outcome.seconds = time.time() - started
        return outcome

    # Tests run side by side, and every simulation takes one of the job slots
    pool = ThreadPoolExecutor(max_workers=ctx.jobs)
    futures = [pool.submit(run, entry) for entry in selected]
    for future in as_completed(futures):
        outcome = future.result()
        name = outcome.name
        for line in outcome.notes:
            print("  %s" % line)
        for line in outcome.figures:
            print("FIGURE: %s" % line)
        if outcome.failures:
            for line in outcome.failures[:40]:
                print("  %s" % line)
            if len(outcome.failures) > 40:
                print("  ... %d more" % (len(outcome.failures) - 40))
            print("FAIL %s (%.0f s)" % (name, outcome.seconds), flush=True)
            failed += 1
        else:
            print("PASS %s (%.0f s)" % (name, outcome.seconds), flush=True)
            passed += 1
    pool.shutdown()
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
