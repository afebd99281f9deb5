#!/usr/bin/env python3
"""Run the test list on the simulator or on Verilator and print one summary line."""
import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TIMEOUT_S = int(os.environ.get("ULM_TEST_TIMEOUT", "900"))
BUILD_TIMEOUT_S = int(os.environ.get("ULM_BUILD_TIMEOUT", "3600"))


def parse_list(path, classes):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 8:
                sys.exit(f"{path}:{number}: expected 8 fields, found {len(fields)}")
            name, filelist, top, seed, defines, plusargs, kind, status = fields
            if kind not in ("short", "long"):
                sys.exit(f"{path}:{number}: class must be short or long")
            if status != "ok" and not status.startswith("known:"):
                sys.exit(f"{path}:{number}: status must be ok or known:<reason>")
            if kind not in classes:
                continue
            tests.append(dict(name=name, filelist=filelist, top=top, seed=int(seed),
                              defines="" if defines == "-" else defines,
                              plusargs="" if plusargs == "-" else plusargs,
                              known=status != "ok", reason=status[6:].strip()))
    return tests


def table_rows(path):
    """Line number and tab-separated fields of every line of a table that is not blank or a comment."""
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.strip() and not line.startswith("#"):
                yield number, line.split("\t")


def read_not_run(path):
    rows = {}
    for number, fields in table_rows(path):
        if len(fields) != 2 or not fields[1].strip():
            sys.exit(f"{path}:{number}: expected a test name and a reason, tab-separated")
        rows[fields[0].strip()] = fields[1].strip()
    return rows


def read_seconds(path, processor=False):
    """Expected wall-clock seconds, or processor seconds, of each test and build from an earlier run."""
    seconds = {}
    if not path:
        return seconds
    if not os.path.isfile(path):
        sys.exit(f"{path}: no such file of test times")
    column = 2 if processor else 1
    for number, fields in table_rows(path):
        try:
            seconds[fields[0]] = float(fields[column])
        except (IndexError, ValueError):
            sys.exit(f"{path}:{number}: expected a name and its seconds{' and processor seconds' if processor else ''}, "
                     "tab-separated")
    return seconds


def processor_slots(jobs):
    """The processor that each of the workers holds its tests to. Without taskset every test command
    would fail to start and count as a failed test, so the runner stops instead."""
    if not shutil.which("taskset"):
        sys.exit("taskset is missing, so no test can be held to its processor")
    processors = sorted(os.sched_getaffinity(0))
    return [processors[index % len(processors)] for index in range(max(1, jobs))]


def pinned(cmd, processor):
    """The command held to one processor. The simulator runs a second thread beside the one it is
    given, and four runs held to one processor each took a fifth less processor time and wall-clock
    time than four runs sharing the same four processors."""
    return f"taskset -c {processor} {cmd}"


def build_name(test):
    return f"build {test['top']} {test['defines'] or '(no defines)'}"


def run(cmd, log, cwd=None, limit=None, header=""):
    """Exit code, wall-clock seconds and processor seconds of a command and every process it waited for."""
    limit = limit or TIMEOUT_S
    start = time.time()
    with open(log, "w") as out:
        out.write(header)
        out.flush()
        # Its own process group, so that a time-out ends the compiler and simulator under the shell too.
        # Waited for by wait4 and not by Popen, so the processor time of this command alone is known.
        proc = subprocess.Popen(cmd, shell=True, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                start_new_session=True)
        expired = threading.Event()

        def kill():
            expired.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(limit, kill)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        code = proc.returncode
        if expired.is_set():
            out.write(f"\nRUNNER: wall-clock limit of {limit} s reached\n")
            code = -1
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def verdict(test, code, log):
    with open(log, errors="replace") as handle:
        text = handle.read()
    # An assertion or $error that the testbench did not count still fails the test.
    flagged = "%Error" in text or "Assertion failed" in text
    passed = code == 0 and not flagged and (f"RESULT: PASS {test['name']}\n" in text or
                                            f"RESULT: PASS {test['top']}\n" in text)
    return passed


def source_bytes(filelist, seen=None):
    """Bytes of the sources and include folders a file list names, as a guess at its build time."""
    seen = set() if seen is None else seen
    total = 0
    if filelist in seen or not os.path.isfile(filelist):
        return total
    seen.add(filelist)
    with open(filelist) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line.startswith("-f "):
                total += source_bytes(line[3:].strip(), seen)
            elif line.startswith("+incdir+"):
                for folder in line[len("+incdir+"):].split("+"):
                    if os.path.isdir(folder) and folder not in seen:
                        seen.add(folder)
                        total += sum(os.path.getsize(os.path.join(folder, name))
                                     for name in os.listdir(folder)
                                     if os.path.isfile(os.path.join(folder, name)))
            elif line and not line.startswith(("-", "+")) and os.path.isfile(line):
                total += os.path.getsize(line)
    return total


def verilator_build(key, test, build, jobs, coverage, quick=False):
    folder = os.path.join(build, key)
    os.makedirs(folder, exist_ok=True)
    defines = " ".join(test["defines"].split())
    options = "--coverage-line --coverage-user " if coverage else ""
    # A control file named after the top, beside the file list, is read first
    control = os.path.join(os.path.dirname(test["filelist"]), f"{test['top']}.vlt")
    if os.path.isfile(control):
        options += f"{control} "
    # The evaluation code at -O2 runs about twice as fast as at the default -Os. A quick build of tb_ctrl with
    # coverage took 90 to 134 processor-seconds against 163 to 173 at -O2, and the tests ran as fast.
    flags = "'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'" if quick else "OPT_FAST=-O2"
    cmd = (f"verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style {options}"
           f"-MAKEFLAGS {flags} -O2 -j {jobs} --top-module {test['top']} {defines} -f {test['filelist']} "
           f"--Mdir {folder} -o sim")
    code, _, processor = run(cmd, os.path.join(folder, "build.log"), limit=BUILD_TIMEOUT_S)
    return code, processor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--sim", help="command template of the simulator")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--classes", default="short")
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--coverage", default="",
                        help="folder for one line and branch coverage file per test (Verilator)")
    parser.add_argument("--build-jobs", type=int, default=4, help="threads of one Verilator build")
    parser.add_argument("--not-run", default="",
                        help="tab-separated list of test names left out of this run, each with its reason")
    parser.add_argument("--no-coverage", default="",
                        help="tab-separated list of tests that run and are checked but whose coverage data "
                             "is written apart from --coverage, each with its reason")
    parser.add_argument("--sim-rows", default="",
                        help="tab-separated list of tests that run on the simulator given by --sim while the "
                             "others run on Verilator, each with its reason")
    parser.add_argument("--quick", action="store_true",
                        help="compile every Verilator build at -O1 with its slow code at -O0")
    parser.add_argument("--seconds", default="",
                        help="tab-separated seconds of each test and build from an earlier run, to start "
                             "the longest first")
    args = parser.parse_args()
    slots = processor_slots(args.jobs)
    if args.coverage:
        args.verilator = True
        os.makedirs(args.coverage, exist_ok=True)
    if not args.sim and not args.verilator:
        sys.exit("give --sim or --verilator")

    tests = parse_list(args.list, args.classes.split(","))
    not_run = read_not_run(args.not_run) if args.not_run else {}
    names = {test["name"] for test in tests}
    for name in not_run:
        if name not in names:
            sys.exit(f"{args.not_run}: {name} is not a selected test of {args.list}")
    if args.only:
        wanted = set(args.only.split(","))
        tests = [test for test in tests if test["name"] in wanted]
    left_out = [test for test in tests if test["name"] in not_run]
    for test in left_out:
        print(f"NOT RUN {test['name']}  ({not_run[test['name']]})", flush=True)
    tests = [test for test in tests if test["name"] not in not_run]
    if not tests:
        sys.exit("no test selected")
    apart = read_not_run(args.no_coverage) if args.no_coverage else {}
    for name in apart:
        if name not in names:
            sys.exit(f"{args.no_coverage}: {name} is not a selected test of {args.list}")
    for test in tests:
        if test["name"] in apart:
            print(f"NO COVERAGE {test['name']}  ({apart[test['name']]})", flush=True)
    on_sim = read_not_run(args.sim_rows) if args.sim_rows else {}
    for name in on_sim:
        if name not in names:
            sys.exit(f"{args.sim_rows}: {name} is not a selected test of {args.list}")
    if on_sim and not (args.sim and args.verilator):
        sys.exit("--sim-rows needs both --sim and Verilator")
    for test in tests:
        test["sim"] = (not args.verilator) or test["name"] in on_sim
    os.makedirs(args.build, exist_ok=True)
    started = time.time()
    expected = read_seconds(args.seconds)
    measured = {}

    builds = {}
    if args.verilator:
        for test in tests:
            if test["sim"]:
                continue
            text = f"{test['filelist']}|{test['top']}|{test['defines']}"
            test["key"] = hashlib.sha1(text.encode()).hexdigest()[:10]
            builds.setdefault(test["key"], test)
    failed_builds = set()
    threads = max(1, min(args.build_jobs, args.jobs))

    def one(test, processor_index):
        log = os.path.join(args.build, f"{test['name']}.log")
        if not test["sim"]:
            if test["key"] in failed_builds:
                with open(log, "w") as out:
                    out.write("RUNNER: build failed, see build.log\n")
                return test, False, 0.0, 0.0
            binary = os.path.join(args.build, test["key"], "sim")
            cmd = (f"{binary} +verilator+seed+{test['seed']} +verilator+rand+reset+2 +verilator+error+limit+100000 "
                   f"{test['plusargs']}")
            if args.coverage:
                folder = args.coverage
                if test["name"] in apart:
                    folder = os.path.join(args.build, "no_coverage")
                    os.makedirs(folder, exist_ok=True)
                data = os.path.abspath(os.path.join(folder, f"{test['name']}.dat"))
                cmd += f" +verilator+coverage+file+{data}"
        else:
            cmd = args.sim.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                                  defines=test["defines"], plusargs=test["plusargs"])
        code, seconds, processor = run(pinned(cmd, processor_index), log)
        return test, verdict(test, code, log), seconds, processor

    # The longest tests start first, so that they do not end the list alone. A test without a time
    # from an earlier run counts as the median of those with one, or by its cycle watchdog when none has.
    known_times = sorted(expected[test["name"]] for test in tests if test["name"] in expected)
    median = known_times[len(known_times) // 2] if known_times else 0.0

    def weight(test):
        found = re.search(r"\+WATCHDOG=(\d+)", test["plusargs"])
        return (-expected.get(test["name"], median), -int(found.group(1)) if found else 0)

    # A build counts with its own time and that of its longest test
    def build_path(key):
        longest = max(expected.get(test["name"], median) for test in tests if test.get("key") == key)
        return expected.get(build_name(builds[key]), 0.0) + longest

    def build_weight(key):
        return (-build_path(key), -source_bytes(builds[key]["filelist"]), -rows[key])

    # Every build and test shares --jobs workers. A free worker takes the waiting test or build with the
    # longest time ahead of it, a build only while fewer than --jobs / --build-jobs builds run, so that a
    # long test of a late build does not start after the short tests of the others.
    results = []
    waiting_tests = []
    waiting_builds = []
    state = dict(builds_running=0, busy=0)
    build_limit = max(1, args.jobs // threads)
    wake = threading.Condition()

    def report(test, ok, seconds, processor):
        verdict_text = "PASS" if ok else (f"KNOWN FAIL ({test['reason']})" if test["known"] else "FAIL")
        print(f"{verdict_text:6s} {test['name']}  {seconds:7.1f} s  {processor:7.1f} s processor", flush=True)

    def build_job(key):
        start = time.time()
        code, processor = verilator_build(key, builds[key], args.build, threads, bool(args.coverage), args.quick)
        with wake:
            measured[build_name(builds[key])] = (time.time() - start, processor)
            print(f"BUILD  {builds[key]['top']} {builds[key]['defines'] or '(no defines)'}: "
                  f"{'done' if code == 0 else 'FAILED'} in {time.time() - start:.0f} s, {processor:.0f} s processor"
                  f"{' (quick)' if args.quick else ''}",
                  flush=True)
            if code != 0:
                failed_builds.add(key)
            waiting_tests.extend(test for test in tests if test.get("key") == key)
            waiting_tests.sort(key=weight)
            state["builds_running"] -= 1

    def worker(processor_index):
        while True:
            with wake:
                while True:
                    can_build = waiting_builds and state["builds_running"] < build_limit
                    if waiting_tests and not (can_build and build_path(waiting_builds[0]) >
                                              expected.get(waiting_tests[0]["name"], median)):
                        job = ("test", waiting_tests.pop(0))
                        break
                    if can_build:
                        job = ("build", waiting_builds.pop(0))
                        state["builds_running"] += 1
                        break
                    if not waiting_builds and state["busy"] == 0:
                        wake.notify_all()
                        return
                    wake.wait()
                state["busy"] += 1
            try:
                if job[0] == "build":
                    build_job(job[1])
                else:
                    outcome = one(job[1], processor_index)
                    with wake:
                        results.append(outcome)
                        measured[outcome[0]["name"]] = outcome[2:]
                        report(*outcome)
            finally:
                with wake:
                    state["busy"] -= 1
                    wake.notify_all()

    if args.verilator:
        rows = {key: sum(1 for test in tests if test.get("key") == key) for key in builds}
        waiting_builds = sorted(builds, key=build_weight)
    waiting_tests = sorted((test for test in tests if test["sim"]), key=weight)
    workers = [threading.Thread(target=worker, args=(slot,)) for slot in slots]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()

    # Wall-clock and processor seconds of this run, which a later run can take as its --seconds
    with open(os.path.join(args.build, "seconds.tsv"), "w") as out:
        for name in sorted(measured):
            out.write(f"{name}\t{measured[name][0]:.1f}\t{measured[name][1]:.1f}\n")

    passed = failed = known = 0
    for test, ok, _, _ in results:
        if ok:
            passed += 1
        elif test["known"]:
            known += 1
        else:
            failed += 1
    if len(results) != len(tests):
        failed += len(tests) - len(results)
        print(f"{len(tests) - len(results)} tests did not run")
    if known:
        print(f"{known} known failures, listed in the known issues")
    processor = sum(value[1] for value in measured.values())
    print(f"wall time {time.time() - started:.0f} s with {args.jobs} jobs, processor time of the builds and "
          f"tests {processor / 60:.1f} min")
    print(f"{passed} passed, {failed} failed" + (f", {len(left_out)} not run as listed in {args.not_run}"
                                                  if left_out else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
