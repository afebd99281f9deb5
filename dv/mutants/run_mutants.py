#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its catching test."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import run_tests  # noqa: E402

COMPILE_ERROR = re.compile(r"^[^\s:]+:\d+: error: ", re.MULTILINE)


def load_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            ident, file, number, old, new, test = line.rstrip("\n").split("\t")
            rows.append(dict(id=ident, file=file, line=int(number), old=old, new=new, test=test))
    return rows


def load_waivers(path):
    waivers = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                ident, reason = line.rstrip("\n").split("\t", 1)
                waivers[ident] = reason
    return waivers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--known", default="dv/mutants/known.tsv",
                        help="survivors listed as known issues, with their reasons")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--sim", required=True, help="command template of the simulator")
    args = parser.parse_args()

    with open(args.units) as handle:
        units = {line.strip() for line in handle if line.strip() and not line.startswith("#")}
    rows = [row for row in load_table(args.table) if row["file"].split("/")[1] in units]
    if not rows:
        sys.exit("no mutant selected")
    tests = {test["name"]: test for test in run_tests.parse_list(args.tests, ["short", "long"])}
    waivers = load_waivers(args.waivers)
    known = load_waivers(args.known)
    root = os.getcwd()

    def one(row):
        folder = os.path.abspath(os.path.join(args.build, row["id"]))
        shutil.rmtree(folder, ignore_errors=True)
        for part in ("rtl", "dv"):
            shutil.copytree(os.path.join(root, part), os.path.join(folder, part))
        target = os.path.join(folder, row["file"])
        with open(target) as handle:
            lines = handle.read().split("\n")
        text = lines[row["line"] - 1]
        if text.strip() != row["old"]:
            return row, "LINE GONE"
        lines[row["line"] - 1] = text.replace(row["old"], row["new"])
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
        test = tests.get(row["test"])
        if test is None:
            return row, "NO TEST"
        lint = (f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --timing "
                f"--top-module {test['top']} {test['defines']} -f {test['filelist']}")
        if subprocess.run(lint, shell=True, cwd=folder, capture_output=True).returncode != 0:
            return row, "NO BUILD"
        cmd = args.sim.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                              defines=test["defines"], plusargs=test["plusargs"])
        log = os.path.join(folder, "run.log")
        code, _ = run_tests.run(cmd, log, cwd=folder)
        if run_tests.verdict(test, code, log):
            return row, "SURVIVED"
        with open(log, errors="replace") as handle:
            text = handle.read()
        # A wall-clock limit or a compile error of the simulator is no kill.
        if "RUNNER: wall-clock limit" in text:
            return row, "TIMEOUT"
        if COMPILE_ERROR.search(text):
            return row, "NO BUILD"
        return row, "KILLED"

    killed = survived = other = known_count = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state in pool.map(one, rows):
            if state == "KILLED":
                killed += 1
            elif state == "SURVIVED" and row["id"] in waivers:
                state = f"WAIVED ({waivers[row['id']]})"
                killed += 1
            elif state == "SURVIVED" and row["id"] in known:
                state = f"KNOWN SURVIVOR ({known[row['id']]})"
                known_count += 1
            elif state == "SURVIVED":
                survived += 1
            else:
                other += 1
            print(f"{row['id']} {state:9s} {row['file']}:{row['line']} by {row['test']}", flush=True)
    if known_count:
        print(f"{known_count} surviving mutants listed as known issues")
    print(f"mutants: {killed} passed, {survived + other} failed")
    return 1 if survived or other else 0


if __name__ == "__main__":
    sys.exit(main())
