#!/usr/bin/env python3
"""Run the upset campaign over several seeds in parallel and add up the strikes by unit."""
import argparse
import collections
import concurrent.futures
import datetime
import os
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import run_tests  # noqa: E402

OUTCOMES = ["none", "flagged", "silent", "later", "hang"]
UNITS = ["u_cmd_rx", "u_orbit_seq", "u_regfile", "u_port_rx", "u_group_reduce", "u_hist_acc", "u_aux_hist",
         "u_bkg_count", "u_mu", "u_afterglow", "u_formatter", "u_err_mgr"]
FILELIST = "dv/top/tb_top.f"
CONTROL = "dv/top/tb_top.vlt"
# The campaign uses no other fault hook, and without them the simulator runs about twice as fast
DEFINES = "+define+ULM_NUM_SLOTS=256 +define+ULM_UPSET +define+ULM_TB_NO_FAULTS"
NOT_STARTED = "RUNNER: not started, it would end after"
TIMING = "RUNNER: ended after"
COMMAND = "RUNNER: command"
TIMED = re.compile(r"^RUNNER: ended after ([0-9.]+) s wall, ([0-9.]+) s processor(?:, exit (-?\d+))?$")
# Verilator prints a literal chosen by ?: right-aligned to the longer one, so the window may be " any"
SETTINGS = re.compile(r"^L=\d+ n=(\d+) .*\bscan_mode=([01])\b")
STRIKE = re.compile(r"^UPSET_STRIKE (\d+) unit=(\S+) class=(\S+) reg=(\S+) cycle=(\d+) nibble=(\d+) "
                    r"struck=(\d+)\.\.(\d+) window= ?(\S+) outcome=(\S+) why=(.*)$")


def run(cmd, log, timeout, header=""):
    """Exit code, wall-clock seconds and processor seconds of one command."""
    code, seconds, processor = run_tests.run(cmd, log, limit=timeout, header=header)
    if code != -1:
        with open(log, "a") as out:
            out.write(f"{TIMING} {seconds:.1f} s wall, {processor:.1f} s processor, exit {code}\n")
    return code, seconds, processor


def clock_time(text):
    """Today's UTC time of an HH:MM argument."""
    hours, minutes = (int(part) for part in text.split(":"))
    now = datetime.datetime.now(datetime.timezone.utc)
    return now.replace(hour=hours, minute=minutes, second=0, microsecond=0).timestamp()


def others_running(binary):
    """Processes that run `binary`, from this invocation or any other."""
    found = subprocess.run(["pgrep", "-f", f"^{re.escape(binary)} "], capture_output=True, text=True)
    return len(found.stdout.split())


def parse(log):
    """Strikes of one log, whether the run reached its summary, and its wall and processor seconds."""
    strikes = []
    finished = False
    unparsed = []
    timing = None
    scan = False
    with open(log, errors="replace") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if SETTINGS.match(line):
                scan = SETTINGS.match(line).group(2) == "1"
            elif TIMED.match(line):
                timing = tuple(None if value is None else float(value) for value in TIMED.match(line).groups())
            elif line.startswith("UPSET_STRIKE"):
                match = STRIKE.match(line)
                if not match or match.group(10) not in OUTCOMES:
                    unparsed.append(line)
                    continue
                strikes.append(dict(unit=match.group(2), kind=match.group(3), reg=match.group(4),
                                    window=match.group(9), outcome=match.group(10), why=match.group(11),
                                    number=int(match.group(1)), cycle=int(match.group(5)),
                                    nibble=int(match.group(6)), scan=scan, log=log))
            elif line.startswith("upset campaign:") and " records, " in line:
                finished = True
    return strikes, finished, unparsed, timing


def table(strikes, key, names):
    """Outcomes by unit or class, and the strikes made with scan mode on."""
    rows = collections.OrderedDict((name, collections.Counter()) for name in names)
    for strike in strikes:
        counts = rows.setdefault(strike[key], collections.Counter())
        counts[strike["outcome"]] += 1
        counts["scan"] += strike["scan"]
    lines = [f"{'':16s} {'strikes':>8s} {'no effect':>10s} {'flagged':>8s} {'silent':>8s} {'later':>8s} {'hang':>6s} "
             f"{'scan on':>8s}"]
    total = collections.Counter()
    for name, counts in list(rows.items()) + [("all", None)]:
        if counts is None:
            counts = total
        else:
            total.update(counts)
        lines.append(f"{name:16s} {sum(counts[outcome] for outcome in OUTCOMES):8d} {counts['none']:10d} "
                     f"{counts['flagged']:8d} {counts['silent']:8d} {counts['later']:8d} {counts['hang']:6d} "
                     f"{counts['scan']:8d}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--first-seed", type=int, default=101)
    parser.add_argument("--strikes", type=int, default=700, help="strikes per seed")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--sim", help="command template of the simulator")
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--scan", choices=["even", "on", "off"], default="even",
                        help="runs with scan mode on: those of even seeds, every run or none")
    parser.add_argument("--fail-on", default="silent,later,hang")
    parser.add_argument("--timeout", type=int, default=6 * 3600)
    parser.add_argument("--per-unit", action="store_true",
                        help="one build per unit with only its flips compiled, each seed striking that unit")
    parser.add_argument("--units", default="", help="comma-separated units of --per-unit, all when empty")
    parser.add_argument("--collect", action="store_true", help="only add up the logs already in --build")
    parser.add_argument("--keep-finished", action="store_true", help="do not rerun a run whose log is complete")
    parser.add_argument("--reuse-build", action="store_true", help="run the binaries already in --build")
    parser.add_argument("--until", help="UTC time HH:MM by which every run must end; a run that would end "
                        "later, judged by the longest run so far, is not started")
    parser.add_argument("--share", action="store_true",
                        help="count the runs of other invocations on the same binaries against the job limit")
    parser.add_argument("--every-log", action="store_true",
                        help="with --collect, add up every run log in --build instead of the given seeds")
    parser.add_argument("--expect", type=int, default=1800, help="seconds a run is taken to need for --until "
                        "before the first run has ended")
    parser.add_argument("--jobs-from", default="",
                        help="HH:MM=N[,HH:MM=N...]: from each UTC time on, up to N runs side by side")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)

    unknown = [unit for unit in args.units.split(",") if unit and unit not in UNITS]
    if unknown or args.units and not args.per_unit:
        sys.exit(f"--units takes units of {', '.join(UNITS)} and needs --per-unit")

    # One run per seed, or per unit and seed
    runs = []
    for number in range(args.seeds):
        seed = args.first_seed + number
        scan = args.scan == "on" or args.scan == "even" and seed % 2 == 0
        scan_plusarg = " +UPSET_SCAN=1" if scan else ""
        if args.per_unit:
            for index, unit in enumerate(UNITS):
                if args.units and unit not in args.units.split(","):
                    continue
                macro = f"ULM_UPSET_{unit[2:].upper()}"
                runs.append(dict(name=f"{unit}_{seed}", seed=seed * 100 + index,
                                 defines=f"{DEFINES} +define+ULM_UPSET_ONE_UNIT +define+{macro}",
                                 plusargs=f"+UPSET_UNIT={unit}{scan_plusarg}", binary=os.path.join(args.build, f"vl_{unit}", "sim")))
        else:
            runs.append(dict(name=f"{seed}", seed=seed, defines=DEFINES, plusargs=scan_plusarg.strip(),
                             binary=os.path.join(args.build, "vl", "sim")))
    for item in runs:
        item["log"] = os.path.join(args.build, f"upset_{item['name']}.log")
    if args.collect and args.every_log:
        names = sorted(name[len("upset_"):-len(".log")] for name in os.listdir(args.build)
                       if name.startswith("upset_") and name.endswith(".log"))
        runs = [dict(name=name, log=os.path.join(args.build, f"upset_{name}.log")) for name in names]

    if not args.collect:
        if not args.sim and not args.verilator:
            sys.exit("give --sim or --verilator")
        if args.verilator and args.reuse_build:
            missing = sorted({item["binary"] for item in runs if not os.path.exists(item["binary"])})
            if missing:
                sys.exit(f"no binary to reuse: {', '.join(missing)}")
        elif args.verilator:
            # One build per unit, side by side with one thread each, or one build of every unit
            builds = {item["defines"]: item["binary"] for item in runs}
            threads = 1 if len(builds) > 1 else args.jobs

            def build(defines):
                folder = os.path.dirname(builds[defines])
                cmd = (f"verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style {CONTROL} "
                       f"-MAKEFLAGS OPT_FAST=-O2 -O2 -j {threads} --top-module tb_top {defines} -f {FILELIST} --Mdir {folder} -o sim")
                code, seconds, _ = run(cmd, os.path.join(folder + ".log"), args.timeout)
                return defines, code, seconds

            with concurrent.futures.ThreadPoolExecutor(max_workers=min(args.jobs, len(builds))) as pool:
                failed = []
                for defines, code, seconds in pool.map(build, builds):
                    folder = os.path.dirname(builds[defines])
                    print(f"build {folder}: exit {code} after {seconds:.0f} s ({defines})", flush=True)
                    if code != 0:
                        failed.append(folder + ".log")
            if failed:
                sys.exit(f"a build failed, see {', '.join(failed)}")

        def one(item):
            seed = item["seed"]
            plusargs = (f"+TEST=upset_campaign +SEED={seed} +UPSET_STRIKES={args.strikes} "
                        f"+UPSET_FAIL_ON={args.fail_on} {item['plusargs']} {args.plusargs}")
            if args.verilator:
                cmd = f"{item['binary']} +verilator+seed+{seed} +verilator+rand+reset+2 {plusargs}"
            else:
                cmd = args.sim.format(filelist=FILELIST, top="tb_top", seed=seed, defines=item["defines"],
                                      plusargs=plusargs)
            code, seconds, processor = run(cmd, item["log"], args.timeout, f"{COMMAND} {cmd}\n")
            return item, code, seconds, processor

        todo = [item for item in runs
                if not (args.keep_finished and os.path.exists(item["log"]) and parse(item["log"])[1])]
        until = clock_time(args.until) if args.until else None
        steps = sorted((clock_time(when), int(count))
                       for when, count in (step.split("=") for step in args.jobs_from.split(",") if step))
        most = max([args.jobs] + [count for _, count in steps])
        longest = [float(args.expect)]
        finished_any = [False]
        lock = threading.Lock()

        def timed(item):
            item, code, seconds, processor = one(item)
            with lock:
                longest[0] = seconds if not finished_any[0] else max(longest[0], seconds)
                finished_any[0] = True
                print(f"run {item['name']}: exit {code} after {seconds:.0f} s, {processor:.0f} s processor",
                      flush=True)
            return item

        # Runs start in seed order while a job is free and the run can end in time
        running = set()
        with concurrent.futures.ThreadPoolExecutor(max_workers=most) as pool:
            while todo:
                now = time.time()
                limit = args.jobs
                for when, count in steps:
                    if now >= when:
                        limit = count
                running = {future for future in running if not future.done()}
                if until is not None and now + longest[0] > until:
                    break
                busy = len(running)
                if args.share and args.verilator:
                    binaries = {item["binary"] for item in runs}
                    busy = max(busy, sum(others_running(binary) for binary in binaries))
                if busy < limit:
                    running.add(pool.submit(timed, todo.pop(0)))
                    # Give the new run time to show up before counting again
                    if args.share:
                        time.sleep(3)
                    continue
                concurrent.futures.wait(running, timeout=10, return_when=concurrent.futures.FIRST_COMPLETED)
            # Said before the runs still going have ended
            for item in todo:
                with open(item["log"], "w") as out:
                    out.write(f"{NOT_STARTED} {args.until}\n")
                with lock:
                    print(f"run {item['name']}: not started, it would end after {args.until}", flush=True)

    strikes = []
    problems = []
    not_started = 0
    costs = {}
    for item in runs:
        if not os.path.exists(item["log"]):
            problems.append(f"run {item['name']}: no log")
            continue
        with open(item["log"], errors="replace") as handle:
            if handle.readline().startswith(NOT_STARTED):
                not_started += 1
                continue
        found, finished, unparsed, timing = parse(item["log"])
        strikes += found
        if timing and found:
            units = {strike["unit"] for strike in found}
            unit = units.pop() if len(units) == 1 else "mixed"
            cost = costs.setdefault((unit, found[0]["scan"]), [0, 0.0, 0.0])
            cost[0] += len(found)
            cost[1] += timing[0]
            cost[2] += timing[1]
        if not finished:
            problems.append(f"run {item['name']}: the run ended before its summary ({len(found)} strikes logged)")
        # A test error outside the strikes' outcomes fails only the exit code
        elif timing and timing[2] not in (None, 0) and not any(strike["outcome"] in args.fail_on.split(",") for strike in found):
            problems.append(f"run {item['name']}: exit {timing[2]:.0f} with no failing strike, see {item['log']}")
        for line in unparsed:
            problems.append(f"run {item['name']}: line not understood: {line}")

    print(f"{len(strikes)} strikes from {len(runs) - not_started} runs"
          f"{'' if args.every_log else f' of {args.strikes} strikes'}"
          f"{f', {not_started} runs not started for lack of time' if not_started else ''}")
    print("\n".join(table(strikes, "unit", UNITS)))
    print()
    print("\n".join(table(strikes, "kind", ["ff", "tmr", "ffram", "ram"])))
    print()
    scanned = [strike for strike in strikes if strike["scan"]]
    print(f"{len(scanned)} strikes with scan mode on and nibbles of 16 orbits, {len(strikes) - len(scanned)} with it off")
    busy = [strike for strike in strikes if strike["window"] == "busy"]
    print(f"{len(busy)} strikes in the processing window of the previous nibble, "
          f"{len(strikes) - len(busy)} anywhere in the nibble")

    offenders = collections.Counter((strike["outcome"], strike["unit"], re.sub(r"\[\d+\]$", "", strike["reg"]))
                                    for strike in strikes if strike["outcome"] in ("silent", "later", "hang"))
    if offenders:
        print("\nregisters with silent corruption, later-nibble errors or hangs (count, outcome, unit, register):")
        for (outcome, unit, reg), count in sorted(offenders.items(), key=lambda item: (-item[1], item[0])):
            example = next(strike["why"] for strike in strikes
                           if strike["outcome"] == outcome and re.sub(r"\[\d+\]$", "", strike["reg"]) == reg)
            print(f"{count:4d} {outcome:7s} {unit:15s} {reg}  ({example})")

    # Every strike with a bad outcome, with what reruns it
    cases = [strike for strike in strikes if strike["outcome"] in ("silent", "later", "hang")]
    for strike in cases:
        with open(strike["log"], errors="replace") as handle:
            first = handle.readline().rstrip("\n")
        print(f"\ncase: {strike['outcome']} {strike['reg']} {'scan mode on, ' if strike['scan'] else ''}strike {strike['number']} at cycle {strike['cycle']} "
              f"in nibble {strike['nibble']} ({strike['window']}), {strike['why']}\n  log {strike['log']}")
        if first.startswith(COMMAND):
            print(f"  rerun {first[len(COMMAND) + 1:]}")

    if costs:
        print("\nseconds per strike by unit and scan mode, from the runs that logged their time "
              "(strikes, wall, processor):")
        for unit in UNITS + ["mixed"]:
            for scan in (False, True):
                if (unit, scan) in costs:
                    count, wall, processor = costs[(unit, scan)]
                    print(f"{unit:16s} {'scan on' if scan else 'scan off':8s} {count:8d} {wall / count:8.1f} "
                          f"{processor / count:8.1f}")

    failing = [strike for strike in strikes if strike["outcome"] in args.fail_on.split(",")]
    for problem in problems:
        print(f"INCOMPLETE: {problem}")
    print(f"{len(failing)} strikes with an outcome in '{args.fail_on}'")
    return 1 if failing or problems else 0


if __name__ == "__main__":
    sys.exit(main())
