#!/usr/bin/env python3
"""Run the test list on the simulator or on Verilator and print one summary line."""
import argparse
import concurrent.futures
import hashlib
import os
import signal
import subprocess
import sys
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


def run(cmd, log, cwd=None, limit=None):
    limit = limit or TIMEOUT_S
    start = time.time()
    with open(log, "w") as out:
        # Its own process group, so that a time-out ends the compiler and simulator under the shell too
        proc = subprocess.Popen(cmd, shell=True, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"\nRUNNER: wall-clock limit of {limit} s reached\n")
            code = -1
    return code, time.time() - start


def verdict(test, code, log):
    with open(log, errors="replace") as handle:
        text = handle.read()
    # An assertion or $error that the testbench did not count still fails the test.
    flagged = "%Error" in text or "Assertion failed" in text
    passed = code == 0 and not flagged and (f"RESULT: PASS {test['name']}\n" in text or
                                            f"RESULT: PASS {test['top']}\n" in text)
    return passed


def verilator_build(key, test, build, jobs, coverage):
    folder = os.path.join(build, key)
    os.makedirs(folder, exist_ok=True)
    defines = " ".join(test["defines"].split())
    options = "--coverage-line --coverage-user " if coverage else ""
    cmd = (f"verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style {options}"
           f"-O2 -j {jobs} --top-module {test['top']} {defines} -f {test['filelist']} "
           f"--Mdir {folder} -o sim")
    code, _ = run(cmd, os.path.join(folder, "build.log"), limit=BUILD_TIMEOUT_S)
    return code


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
    args = parser.parse_args()
    if args.coverage:
        args.verilator = True
        os.makedirs(args.coverage, exist_ok=True)
    if not args.sim and not args.verilator:
        sys.exit("give --sim or --verilator")

    tests = parse_list(args.list, args.classes.split(","))
    if args.only:
        wanted = set(args.only.split(","))
        tests = [test for test in tests if test["name"] in wanted]
    if not tests:
        sys.exit("no test selected")
    os.makedirs(args.build, exist_ok=True)

    builds = {}
    if args.verilator:
        for test in tests:
            text = f"{test['filelist']}|{test['top']}|{test['defines']}"
            test["key"] = hashlib.sha1(text.encode()).hexdigest()[:10]
            builds.setdefault(test["key"], test)
        failed_builds = set()
        threads = max(1, min(args.build_jobs, args.jobs))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // threads)) as pool:
            futures = {pool.submit(verilator_build, key, test, args.build, threads,
                                   bool(args.coverage)): key
                       for key, test in builds.items()}
            for future in concurrent.futures.as_completed(futures):
                if future.result() != 0:
                    failed_builds.add(futures[future])

    def one(test):
        log = os.path.join(args.build, f"{test['name']}.log")
        if args.verilator:
            if test["key"] in failed_builds:
                with open(log, "w") as out:
                    out.write("RUNNER: build failed, see build.log\n")
                return test, False, 0.0
            binary = os.path.join(args.build, test["key"], "sim")
            cmd = (f"{binary} +verilator+seed+{test['seed']} +verilator+rand+reset+2 +verilator+error+limit+100000 "
                   f"{test['plusargs']}")
            if args.coverage:
                data = os.path.abspath(os.path.join(args.coverage, f"{test['name']}.dat"))
                cmd += f" +verilator+coverage+file+{data}"
        else:
            cmd = args.sim.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                                  defines=test["defines"], plusargs=test["plusargs"])
        code, seconds = run(cmd, log)
        return test, verdict(test, code, log), seconds

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok, seconds in pool.map(one, tests):
            if ok:
                passed += 1
                state = "PASS"
            elif test["known"]:
                known += 1
                state = f"KNOWN FAIL ({test['reason']})"
            else:
                failed += 1
                state = "FAIL"
            print(f"{state:6s} {test['name']}  {seconds:7.1f} s", flush=True)
    if known:
        print(f"{known} known failures, listed in the known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
