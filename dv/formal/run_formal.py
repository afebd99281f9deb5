#!/usr/bin/env python3
"""Run SymbiYosys tasks in parallel and pass only when every task reports PASS.

A task given with --known is expected to fail: it passes the run only on a FAIL status, so a
counterexample is still shown, and it fails the run when it passes or ends undecided."""
import argparse
import concurrent.futures
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import run_tests  # noqa: E402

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
    """Status, wall-clock and processor seconds and log of one task."""
    folder = os.path.abspath(os.path.join(build, f"{os.path.splitext(os.path.basename(config))[0]}_{task}"))
    log = folder + ".log"
    code, seconds, processor = run_tests.run(f"sby -f -d {folder} {os.path.basename(config)} {task}", log,
                                             cwd=os.path.dirname(os.path.abspath(config)),
                                             limit=TASK_TIMEOUT_S)
    if code == -1:
        return task, "TIMEOUT", seconds, processor, log
    status = os.path.join(folder, "status")
    if not os.path.exists(status):
        return task, "NO STATUS", seconds, processor, log
    with open(status) as handle:
        words = handle.read().split()
    return task, (words[0] if words else "EMPTY STATUS"), seconds, processor, log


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
    total = 0.0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_task, config, task, args.build): (config, task)
                   for config, task in work}
        for future in concurrent.futures.as_completed(futures):
            task, status, seconds, processor, log = future.result()
            total += processor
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
            print(f"{status:16s} {task:9s} {seconds:7.1f} s {processor:7.1f} s processor  {log}", flush=True)
    print(f"wall time {time.time() - start:.0f} s, processor time of the tasks {total:.0f} s")
    print(f"formal: {passed} as expected, {failed} failed")
    return 1 if failed or passed != len(work) else 0


if __name__ == "__main__":
    sys.exit(main())
