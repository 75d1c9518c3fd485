#!/usr/bin/env python3
# =============================================================================
# run_tests.py  Parallel test runner for dv/testlist.txt
# =============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
FIGURE_PREFIX = "FIGURE:"
TAIL_LINES = 20


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------
def read_entries(path, what):
    """Lines of NAME REST, with # comments and blank lines skipped."""
    entries = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        name = parts[0]
        rest = parts[1].strip() if len(parts) > 1 else ""
        if not NAME_PATTERN.match(name):
            raise SystemExit("%s:%d: bad %s name %r" % (path, number, what, name))
        if not rest:
            raise SystemExit("%s:%d: %s %s has no %s" % (
                path, number, what, name, "command" if what == "test" else "reason"))
        if name in entries:
            raise SystemExit("%s:%d: %s %s listed twice" % (path, number, what, name))
        entries[name] = rest
    return entries


# A command may start with after:GLOB,GLOB to wait for the selected tests it names
def split_after(command):
    match = re.match(r"after:(\S+)\s+(.*)$", command)
    if not match:
        return [], command
    return match.group(1).split(","), match.group(2)


def select(tests, only, exclude):
    chosen = []
    for name in tests:
        if only and not any(fnmatch.fnmatch(name, pattern) for pattern in only):
            continue
        if any(fnmatch.fnmatch(name, pattern) for pattern in exclude):
            continue
        chosen.append(name)
    return chosen


def core_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
def child_environment(build, name):
    environment = dict(os.environ)
    environment["AQ_BUILD"] = str(build)
    environment["AQ_COVERAGE_DIR"] = str(build / "coverage" / "data" / name)
    environment["TMPDIR"] = "/tmp"
    # Tests that call make start a make of their own, outside any jobserver
    for key in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(key, None)
    return environment


def run_one(name, command, log_path, environment, timeout):
    # Coverage data of an earlier run of this test must not survive a failed run
    shutil.rmtree(environment["AQ_COVERAGE_DIR"], ignore_errors=True)
    started = time.monotonic()
    expired = threading.Event()
    with open(log_path, "w") as log:
        log.write("$ %s\n" % command)
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=REPO, env=environment,
                                   stdin=subprocess.DEVNULL, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)

        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()

        # wait4 gives the processor time of the test and of every process it waited for
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = code = os.waitstatus_to_exitcode(status)
    note = "" if code == 0 else "exit %d" % code
    if expired.is_set():
        code, note = None, "timed out after %d s" % timeout
    elapsed = time.monotonic() - started
    cpu = usage.ru_utime + usage.ru_stime
    text = log_path.read_text(errors="replace").splitlines()
    figures = [line.strip() for line in text if line.strip().startswith(FIGURE_PREFIX)]
    return name, code == 0, note, elapsed, cpu, figures, text[-TAIL_LINES:]


def failure_lines(log_path, most=12):
    pattern = re.compile(r"^(FAIL|KNOWN)\b|%Error|%Fatal|Traceback|crash|killed|signal|"
                         r"failed|exceeded|time-out|timed out", re.IGNORECASE)
    text = log_path.read_text(errors="replace").splitlines()
    return [line.strip() for line in text if pattern.search(line)][:most]


# Status of every test run so far, read by the coverage report
def record_results(path, updates):
    results = {}
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) == 3:
                results[fields[0]] = fields[1:]
    results.update(updates)
    path.write_text("test\tstatus\tseconds\n" + "".join(
        "%s\t%s\t%s\n" % (name, status, seconds) for name, (status, seconds) in results.items()))


def main():
    default_jobs = core_count()
    parser = argparse.ArgumentParser(description="Run the tests of dv/testlist.txt")
    parser.add_argument("-j", "--jobs", type=int, default=default_jobs,
                        help="tests run at once (default: the usable cores, %d)" % default_jobs)
    parser.add_argument("--only", action="append", default=[], metavar="PATTERN",
                        help="run tests whose name matches this glob (repeatable)")
    parser.add_argument("--exclude", action="append", default=[], metavar="PATTERN",
                        help="skip tests whose name matches this glob (repeatable)")
    parser.add_argument("--build", default=os.environ.get("AQ_BUILD", "build"),
                        help="build folder (default $AQ_BUILD or build)")
    parser.add_argument("--timeout", type=int, default=7200,
                        help="seconds before a test counts as failed (default 7200)")
    parser.add_argument("--testlist", default=str(REPO / "dv" / "testlist.txt"))
    parser.add_argument("--known", default=str(REPO / "dv" / "known_failures.txt"))
    args = parser.parse_args()

    tests = read_entries(Path(args.testlist), "test")
    known_path = Path(args.known)
    known = read_entries(known_path, "known failure") if known_path.exists() else {}
    stale = sorted(set(known) - set(tests))
    if stale:
        raise SystemExit("%s names tests that are not in the test list: %s" % (
            known_path, ", ".join(stale)))

    chosen = select(tests, args.only, args.exclude)
    build = Path(args.build)
    build = build if build.is_absolute() else REPO / build
    log_folder = build / "tests"
    log_folder.mkdir(parents=True, exist_ok=True)
    results_path = log_folder / "results.tsv"

    # Tests start in list order as soon as a slot is free and what they wait for is done
    waits = {}
    commands = {}
    for name in chosen:
        patterns, commands[name] = split_after(tests[name])
        waits[name] = {other for other in chosen if other != name
                       and any(fnmatch.fnmatch(other, pattern) for pattern in patterns)}

    print("running %d tests, %d at a time, logs in %s" % (
        len(chosen), args.jobs, os.path.relpath(log_folder, REPO)), flush=True)
    if not chosen:
        print("no test matches the selection")

    results = {}
    lock = threading.Lock()
    pending = list(chosen)
    running = {}
    started = time.monotonic()
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        while pending or running:
            for name in list(pending):
                if len(running) >= max(args.jobs, 1):
                    break
                if waits[name] <= set(results):
                    pending.remove(name)
                    running[pool.submit(run_one, name, commands[name],
                                        log_folder / (name + ".log"),
                                        child_environment(build, name), args.timeout)] = name
            if not running:
                # Only a cycle of after: entries can leave tests that never start
                for name in pending:
                    results[name] = "FAIL"
                    print("FAIL  %-28s  (waits for itself through after:)" % name)
                break
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                del running[future]
                name, passed, note, elapsed, cpu, figures, tail = future.result()
                cpu_total += cpu
                if name in known:
                    status = "XPASS" if passed else "XFAIL"
                else:
                    status = "PASS" if passed else "FAIL"
                with lock:
                    results[name] = status
                    record_results(results_path, {name: (status, "%.1f" % elapsed)})
                line = "%-5s %-28s %7.1f s  cpu %7.1f s" % (status, name, elapsed, cpu)
                if note:
                    line += "  (%s)" % note
                if status == "XFAIL":
                    line += "  known: %s" % known[name]
                print(line)
                # Failure lines come first, because long outputs get cut in the middle
                if status == "FAIL":
                    for text in failure_lines(log_folder / (name + ".log")):
                        print("      ! %s" % text)
                for figure in figures:
                    print("      %s" % figure)
                if status == "FAIL":
                    print("      log %s, last lines:" % os.path.relpath(
                        log_folder / (name + ".log"), REPO))
                    for text in tail:
                        print("      | %s" % text)
                sys.stdout.flush()

    passed = sum(1 for status in results.values() if status in ("PASS", "XPASS"))
    failed = sorted(name for name, status in results.items() if status == "FAIL")
    xfailed = sorted(name for name, status in results.items() if status == "XFAIL")
    xpassed = sorted(name for name, status in results.items() if status == "XPASS")

    print("wall time %.0f s with %d jobs, processor time of the tests %.0f s" % (
        time.monotonic() - started, args.jobs, cpu_total))
    if xpassed:
        print("XPASS %d (now passing, remove from %s): %s" % (
            len(xpassed), os.path.relpath(known_path, REPO), ", ".join(xpassed)))
    if failed:
        print("FAIL %d: %s" % (len(failed), ", ".join(failed)))
    print("XFAIL %d%s" % (len(xfailed), (": " + ", ".join(xfailed)) if xfailed else ""))
    if not results:
        print("no test ran")
    print("%d passed, %d failed" % (passed, len(failed)))
    sys.exit(1 if failed or not results else 0)


if __name__ == "__main__":
    main()
