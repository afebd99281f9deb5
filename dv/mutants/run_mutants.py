#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its catching test or its proof."""
import argparse
import concurrent.futures
import difflib
import os
import queue
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import run_tests  # noqa: E402

COMPILE_ERROR = re.compile(r"^[^\s:]+:\d+: error: ", re.MULTILINE)

# The RTL moves under the table. A row's line is followed from the commit that added the row to
# the tree of today through a line diff. Without that commit, the old text is looked for this many
# lines either side of the row's number, and exactly one match is taken.
SEARCH_WINDOW = 150

# The proofs read both trees at 8 slots.
PROOF_DEFINES = "-DULM_NUM_SLOTS=8"
PROOF_TIMEOUT_S = 1200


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


def load_proofs(path):
    proofs = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                ident, method, top, files, reason = line.rstrip("\n").split("\t")
                if method not in ("matched", "miter"):
                    sys.exit(f"{path}: {ident}: the method must be matched or miter")
                proofs[ident] = dict(method=method, top=top, files=files.split(), reason=reason)
    return proofs


def row_commits(table):
    """Commit that added each row of the table, from git blame, or {} outside a repository."""
    blame = subprocess.run(["git", "blame", "--line-porcelain", table], capture_output=True,
                           text=True)
    commits = {}
    if blame.returncode != 0:
        return commits
    commit = None
    for line in blame.stdout.split("\n"):
        if re.match(r"^[0-9a-f]{40} ", line):
            commit = line.split()[0]
        elif line.startswith("\t") and not line.startswith("\t#") and commit:
            if commit.strip("0"):
                commits[line[1:].split("\t", 1)[0]] = commit
    return commits


def enclosing(lines, index):
    """Texts of the block openers around a line, found by indentation, innermost first."""
    chain = []
    depth = len(lines[index]) - len(lines[index].lstrip())
    for number in range(index - 1, -1, -1):
        text = lines[number]
        if not text.strip() or text.lstrip().startswith("//"):
            continue
        indent = len(text) - len(text.lstrip())
        if indent < depth:
            chain.append(text.strip())
            depth = indent
            if depth == 0:
                break
    return chain


def moved_line(then, lines, row):
    """Index of a line that the diff shows as removed and added again elsewhere, or None.

    The diff cannot match a line that moved past its neighbours, for example when the statements
    of a reset branch were reordered. Such a line is followed only when its text is unique in the
    old and in today's file and the block openers around it are the same in both.
    """
    old_found = [index for index, text in enumerate(then) if text.strip() == row["old"]]
    new_found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(old_found) != 1 or len(new_found) != 1:
        return None
    if enclosing(then, old_found[0]) != enclosing(lines, new_found[0]):
        return None
    return new_found[0]


def locate(lines, row, commit):
    """Index of the row's line in today's file, or None with the reason."""
    if commit:
        shown = subprocess.run(["git", "show", f"{commit}:{row['file']}"], capture_output=True,
                               text=True)
        then = shown.stdout.split("\n") if shown.returncode == 0 else []
        if len(then) >= row["line"] and then[row["line"] - 1].strip() == row["old"]:
            matcher = difflib.SequenceMatcher(None, then, lines, autojunk=False)
            for tag, old_low, old_high, new_low, _ in matcher.get_opcodes():
                if tag == "equal" and old_low <= row["line"] - 1 < old_high:
                    return new_low + row["line"] - 1 - old_low, None
            moved = moved_line(then, lines, row)
            if moved is not None:
                return moved, None
            return None, f"line {row['line']} of {commit[:12]} was changed or removed since"
    low = max(0, row["line"] - 1 - SEARCH_WINDOW)
    high = min(len(lines), row["line"] + SEARCH_WINDOW)
    found = [index for index in range(low, high) if lines[index].strip() == row["old"]]
    if len(found) == 1:
        return found[0], None
    if not found:
        return None, f"no line within {SEARCH_WINDOW} lines of {row['line']} holds the old text"
    numbers = ", ".join(str(index + 1) for index in found)
    return None, f"the old text is on lines {numbers}, so the row is ambiguous"


def design_script(root, files, top, name):
    """Yosys commands that read one tree, open a wrapper's interfaces and name the module."""
    # A word that starts with a dash is an option of the front end, passed as it stands.
    sources = " ".join(file if file.startswith("-") else os.path.join(root, file)
                       for file in files)
    commands = [
        f"read_slang {PROOF_DEFINES} {sources} --top {top}",
        f"hierarchy -check -top {top}",
        "proc",
        "flatten",
    ]
    if top.endswith("_equiv"):
        # A wrapper holds the unit's interfaces: undriven signals become inputs and the
        # others outputs, so the miter compares every interface signal. The front end drives
        # a signal that nothing assigns from a buffer of x, which hides it from setundef, so
        # buffers of constants are deleted first. Without this the inputs stay x and are
        # optimized to constants.
        commands += [
            "delete t:$buf t:$buf %ci1:+[A] w:* %i %co1:+[A] t:$buf %i %d",
            "setundef -undriven -expose",
            "expose w:* w:dut.* %d w:$* %d x:* %d",
        ]
    commands += [
        "memory -nomap",
        "memory_map",
        "opt_clean",
        f"rename {top} {name}",
        f"design -stash {name}",
    ]
    return commands


def prove(row, proof, root, folder):
    """Prove the mutated unit equal to the original, by induction over the registers matched by
    name (matched) or by a miter of the two units from equal start states (miter). Gives the
    state and the processor seconds."""
    work = os.path.join(folder, "proof")
    os.makedirs(work, exist_ok=True)
    designs = design_script(root, proof["files"], proof["top"], "gold")
    designs += design_script(folder, proof["files"], proof["top"], "gate")

    if proof["method"] == "matched":
        script = designs + [
            "design -copy-from gold -as gold gold",
            "design -copy-from gate -as gate gate",
            "equiv_make gold gate equiv",
            "hierarchy -top equiv",
            "async2sync",
            "equiv_simple -seq 5",
            "equiv_induct -seq 5",
            "equiv_status -assert",
        ]
        matched = os.path.join(work, "matched.ys")
        with open(matched, "w") as handle:
            handle.write("\n".join(script) + "\n")
        code, _, processor = run_tests.run(f"yosys -q -l matched.log -s {matched}",
                                           os.path.join(work, "matched.out"), cwd=work,
                                           limit=PROOF_TIMEOUT_S)
        if code == -1:
            return "PROOF TIMEOUT", processor
        return ("EQUIVALENT" if code == 0 else "PROOF FAIL"), processor

    script = list(designs)
    # Both copies start with every register at zero, so the untouched registers merge and
    # only the mutated logic is left to prove. The keep marks of the triplicated copies are
    # dropped for the same reason. The miter must not ignore x outputs of the original,
    # because setundef turns the x of that mask into 0 and the miter then sees only one
    # direction of every difference.
    script += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "miter -equiv -flatten -make_assert gold gate miter",
        "hierarchy -top miter",
        "setattr -unset keep",
        "setundef -zero -init",
        "opt -full",
        "opt_merge -share_all",
        "opt_clean",
    ]
    # Signal correspondence merges the registers that are equal in both copies before pdr
    # runs. Without it the proof of M13 took 54 processor seconds instead of 4.
    config = os.path.join(work, f"{row['id']}.sby")
    with open(config, "w") as handle:
        handle.write("[options]\nmode prove\n\n[engines]\nabc scorr; pdr\n\n[script]\n")
        handle.write("\n".join(script) + "\n")
    code, _, processor = run_tests.run(f"sby -f -d run {config}", os.path.join(work, "sby.log"),
                                       cwd=work, limit=PROOF_TIMEOUT_S)
    if code == -1:
        return "PROOF TIMEOUT", processor
    status = os.path.join(work, "run", "status")
    if not os.path.exists(status):
        return "PROOF ERROR", processor
    with open(status) as handle:
        words = handle.read().split()
    state = "EQUIVALENT" if words[:1] == ["PASS"] else f"PROOF {(words or ['ERROR'])[0]}"
    return state, processor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--units", default="dv/mutants/ci_units")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--known", default="dv/mutants/known.tsv",
                        help="survivors listed as known issues, with their reasons")
    parser.add_argument("--proofs", default="dv/mutants/proofs.tsv",
                        help="mutants proved equivalent, with the unit the proof reads")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--only", help="comma-separated mutant ids")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--sim", required=True, help="command template of the simulator")
    parser.add_argument("--planted", action="store_true",
                        help="the table holds deliberate test bugs, each of which its test must catch")
    args = parser.parse_args()

    # Every simulated mutant would fail its test and count as killed if its command could not start
    free_processors = queue.Queue()
    for slot in run_tests.processor_slots(args.jobs):
        free_processors.put(slot)
    rows = load_table(args.table)
    if args.planted:
        waivers = known = proofs = {}
    else:
        with open(args.units) as handle:
            units = {line.strip() for line in handle if line.strip() and not line.startswith("#")}
        rows = [row for row in rows if row["file"].split("/")[1] in units]
        waivers = load_waivers(args.waivers)
        known = load_waivers(args.known)
        proofs = load_proofs(args.proofs)
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        sys.exit("no mutant selected")
    tests = {test["name"]: test for test in run_tests.parse_list(args.tests, ["short", "long"])}
    commits = row_commits(args.table)
    root = os.getcwd()

    def one(row):
        folder = os.path.abspath(os.path.join(args.build, row["id"]))
        shutil.rmtree(folder, ignore_errors=True)
        for part in ("rtl", "dv"):
            shutil.copytree(os.path.join(root, part), os.path.join(folder, part))
        target = os.path.join(folder, row["file"])
        with open(target) as handle:
            lines = handle.read().split("\n")
        index, reason = locate(lines, row, commits.get(row["id"]))
        if index is None:
            return row, f"LINE GONE ({reason})", 0.0
        row["found"] = index + 1
        lines[index] = lines[index].replace(row["old"], row["new"])
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
        if row["id"] in proofs:
            return (row, *prove(row, proofs[row["id"]], root, folder))
        test = tests.get(row["test"])
        if test is None:
            return row, "NO TEST", 0.0
        # The testbench's own Verilator control file, as the test runner passes it.
        control = os.path.join(os.path.dirname(test["filelist"]), f"{test['top']}.vlt")
        control = control if os.path.isfile(os.path.join(folder, control)) else ""
        lint = (f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style --timing {control} "
                f"--top-module {test['top']} {test['defines']} -f {test['filelist']}")
        code, _, processor = run_tests.run(lint, os.path.join(folder, "lint.log"), cwd=folder)
        if code != 0:
            return row, "NO BUILD", processor
        cmd = args.sim.format(filelist=test["filelist"], top=test["top"], seed=test["seed"],
                              defines=test["defines"], plusargs=test["plusargs"])
        log = os.path.join(folder, "run.log")
        processor_index = free_processors.get()
        try:
            code, _, seconds = run_tests.run(run_tests.pinned(cmd, processor_index), log, cwd=folder)
        finally:
            free_processors.put(processor_index)
        processor += seconds
        if run_tests.verdict(test, code, log):
            return row, "SURVIVED", processor
        with open(log, errors="replace") as handle:
            text = handle.read()
        # A wall-clock limit or a compile error of the simulator is no kill.
        if "RUNNER: wall-clock limit" in text:
            return row, "TIMEOUT", processor
        if COMPILE_ERROR.search(text):
            return row, "NO BUILD", processor
        return row, "KILLED", processor

    killed = survived = other = known_count = equivalent = 0
    total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state, processor in pool.map(one, rows):
            total += processor
            if args.planted:
                # A deliberate test bug passes only when its test fails on it.
                if state == "KILLED":
                    state = "CAUGHT"
                    killed += 1
                elif state == "SURVIVED":
                    state = "NOT CAUGHT"
                    survived += 1
                else:
                    other += 1
            elif state == "KILLED":
                killed += 1
            elif state == "EQUIVALENT":
                proof = proofs[row["id"]]
                state = f"EQUIVALENT by {proof['method']} proof ({proof['reason']})"
                equivalent += 1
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
            where = f"{row['file']}:{row.get('found', row['line'])}"
            if row.get("found", row["line"]) != row["line"]:
                where += f" (table line {row['line']})"
            check = "proof" if row["id"] in proofs else row["test"]
            print(f"{row['id']} {state:9s} {where} by {check}, {processor:.1f} s processor", flush=True)
    if known_count:
        print(f"{known_count} surviving mutants listed as known issues")
    if equivalent:
        print(f"{equivalent} mutants proved equivalent")
    kind = "deliberate test bugs" if args.planted else "mutants"
    print(f"{kind}: {killed + equivalent} passed, {survived + other} failed, "
          f"{total:.0f} s processor in all")
    return 1 if survived or other else 0


if __name__ == "__main__":
    sys.exit(main())
