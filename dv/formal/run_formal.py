#!/usr/bin/env python3
"""Run SymbiYosys tasks in parallel and pass only when every task reports PASS.

A task given with --known is expected to fail: it passes the run only on a FAIL status, so a
counterexample is still shown, and it fails the run when it passes or ends undecided."""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

TASK_TIMEOUT_S = 3600


def sby_tasks(path):
    """Task names of the [tasks] section, in file order."""
    tasks = []
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line.startswith("["):
                section = line
                continue
            if section == "[tasks]" and line:
                tasks.append(line.split()[0].rstrip(":"))
    return tasks


def run_task(config, task, build):
    folder = os.path.abspath(os.path.join(build, f"{os.path.splitext(os.path.basename(config))[0]}_{task}"))
    log = folder + ".log"
    start = time.time()
    with open(log, "w") as out:
        try:
            subprocess.run(["sby", "-f", "-d", folder, os.path.basename(config), task], stdout=out,
                           stderr=subprocess.STDOUT, cwd=os.path.dirname(os.path.abspath(config)),
                           timeout=TASK_TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return task, "TIMEOUT", time.time() - start, log
    status = os.path.join(folder, "status")
    if not os.path.exists(status):
        return task, "NO STATUS", time.time() - start, log
    with open(status) as handle:
        words = handle.read().split()
    return task, (words[0] if words else "EMPTY STATUS"), time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("proofs", nargs="*",
                        help="FILE.sby, every task of the file, or FILE.sby:TASK,TASK")
    parser.add_argument("--known", nargs="*", default=[],
                        help="FILE.sby:TASK,TASK expected to end with a counterexample")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    if not args.proofs and not args.known:
        sys.exit("no proof given")
    work = []
    known = set()
    for proof in args.proofs + args.known:
        config, _, names = proof.partition(":")
        if not os.path.exists(config):
            sys.exit(f"{config}: no such proof file")
        listed = sby_tasks(config)
        tasks = names.split(",") if names else listed
        missing = [task for task in tasks if task not in listed]
        if not tasks or missing:
            sys.exit(f"{config}: no task {' '.join(missing) or 'listed'}")
        work += [(config, task) for task in tasks]
        if proof in args.known:
            known |= {(config, task) for task in tasks}
    if len(set(work)) != len(work):
        sys.exit("a task is listed twice")

    os.makedirs(args.build, exist_ok=True)
    passed = failed = 0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_task, config, task, args.build): (config, task)
                   for config, task in work}
        for future in concurrent.futures.as_completed(futures):
            task, status, seconds, log = future.result()
            if futures[future] in known:
                if status == "FAIL":
                    passed += 1
                    status = "KNOWN FAIL"
                else:
                    failed += 1
                    status = f"KNOWN {status}" if status != "PASS" else "KNOWN BUT PASSES"
            elif status == "PASS":
                passed += 1
            else:
                failed += 1
            print(f"{status:16s} {task:9s} {seconds:7.1f} s  {log}", flush=True)
    print(f"wall time {time.time() - start:.0f} s")
    print(f"formal: {passed} as expected, {failed} failed")
    return 1 if failed or passed != len(work) else 0


if __name__ == "__main__":
    sys.exit(main())
