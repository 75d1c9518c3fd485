#!/usr/bin/env python3
# =============================================================================
# gate_reset.py  Reset from X of a netlist in Icarus Verilog
# =============================================================================

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
CELL_FILES = ["asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "asap7sc7p5t_AO_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_SEQ_RVT_TT_220101.v", "empty.v"]
RAM_MODELS = ["syn/models/fakeram7_2048x39.sv", "syn/models/fakeregfile_128x64.sv"]
TESTBENCH = "dv/gate/tb_gate_reset.sv"
REGISTER_LIST = "dv/gate/reset_registers.txt"

# Flip-flop instance and its output pin, Q or QN
INSTANCE = re.compile(r"^\s*(DFF\w+_ASAP7_75t_R)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
OUTPUT_PIN = re.compile(r"\.(QN?)\s*\(")


def registers(path):
    names = []
    for line in path.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            names.append(line)
    return names


def flops(netlist):
    found = []
    for _, name, pins in INSTANCE.findall(netlist.read_text()):
        pin = OUTPUT_PIN.search(pins)
        if pin:
            found.append((name.lstrip("\\"), pin.group(1)))
    return found


# A flip-flop belongs to a register when its name carries the register path
# followed by a bit index, a synthesis suffix or nothing
def matcher(register):
    return re.compile(r"(^|[\\$])" + re.escape(register) + r"(\[|\$|_reg|$)")


def write_checks(path, matched):
    lines = []
    for register, names in matched:
        for name, pin in names:
            label = "%s (%s)" % (register, name)
            lines.append('      `AQ_KNOWN("%s", dut.\\%s .%s, when);' % (label[:96], name, pin))
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="reset from X of the aq_top netlist")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("build_dir", type=Path)
    parser.add_argument("--registers", type=Path, default=REPO / REGISTER_LIST,
                        help="control registers to check (default %s)" % REGISTER_LIST)
    args = parser.parse_args()
    register_list = args.registers.resolve()
    args.build_dir.mkdir(parents=True, exist_ok=True)

    flow = os.environ.get("FLOW_HOME")
    cells = Path(flow or "") / "platforms" / "asap7" / "verilog" / "stdcell"
    models = [cells / name for name in CELL_FILES]
    if not flow or not all(m.exists() for m in models):
        print("FAIL gate_reset: ASAP7 cell models not found (FLOW_HOME %r)" % flow)
        return 1
    if not args.netlist.exists():
        print("FAIL gate_reset: netlist %s not found, run make synth first" % args.netlist)
        return 1
    if not register_list.exists() or not registers(register_list):
        print("FAIL gate_reset: register list %s missing or empty" % register_list)
        return 1

    # Registers by name
    all_flops = flops(args.netlist)
    matched = []
    missing = []
    for register in registers(register_list):
        pattern = matcher(register)
        names = [(name, pin) for name, pin in all_flops if pattern.search(name)]
        if names:
            matched.append((register, names))
        else:
            missing.append(register)
    print("netlist %s: %d flip-flops, %d registers listed in %s, %d flip-flops checked" % (
        args.netlist, len(all_flops), len(matched) + len(missing), register_list.name,
        sum(len(n) for _, n in matched)))
    for register, names in matched:
        print("  %-36s %3d flip-flops" % (register, len(names)))
    for register in missing:
        print("  %-36s no flip-flop of this name" % register)
    write_checks(args.build_dir / "gate_registers.svh", matched)

    # Compile and run
    started = time.time()
    image = args.build_dir / "tb_gate_reset.vvp"
    compile_command = ["iverilog", "-g2012", "-o", str(image), "-s", "tb_gate_reset",
                       "-I", str(args.build_dir), "-I", str(REPO / "dv" / "top"),
                       str(REPO / TESTBENCH), str(args.netlist)] \
        + [str(m) for m in models] + [str(REPO / m) for m in RAM_MODELS]
    result = subprocess.run(compile_command, capture_output=True, text=True)
    (args.build_dir / "compile.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        errors = [l for l in (result.stdout + result.stderr).splitlines() if "error" in l.lower()]
        print("FAIL gate_reset: iverilog failed\n  " + "\n  ".join(errors[:10]))
        return 1
    compiled = time.time()
    result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    output = result.stdout + result.stderr
    (args.build_dir / "sim.log").write_text(output)
    print("compile %.0f s, simulation %.0f s" % (compiled - started, time.time() - compiled))

    summary = re.search(r"^GATE_RESET checked=(\d+) errors=(\d+)", output, re.M)
    unknown = [l for l in output.splitlines() if l.startswith("X ")]
    for line in unknown[:60]:
        print("  " + line)
    if len(unknown) > 60:
        print("  ... %d more" % (len(unknown) - 60))
    if summary is None:
        print("FAIL gate_reset: simulation ended without its summary line")
        return 1
    checked, errors = int(summary.group(1)), int(summary.group(2))
    print("%d checks, %d unknown" % (checked, errors))
    if missing or errors or checked == 0:
        print("FAIL gate_reset")
        return 1
    print("PASS gate_reset")
    return 0


if __name__ == "__main__":
    sys.exit(main())
