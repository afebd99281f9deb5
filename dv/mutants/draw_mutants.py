#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to the mutation table."""
import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_mutants  # noqa: E402

# Control logic lives in these units; the others form the data path.
CONTROL_UNITS = ("cmd_rx", "orbit_seq", "regfile", "err_mgr")

# Fixed operator list, tried in this order from a seeded start.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|import\b|localparam\b|parameter\b|typedef\b|"
                  r"input\b|output\b|logic\b|assert\b|assume\b|cover\b|property\b|\)|\(|end\b|"
                  r"begin\b|else\s*$|default\b|function\b|endfunction|return\b)")


def eligible(path):
    rows = []
    inside_assertion = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            code = text.split("//", 1)[0]
            if "property" in code or "assert" in code:
                inside_assertion = True
            if inside_assertion:
                if ";" in code:
                    inside_assertion = False
                continue
            if SKIP.match(code) or not code.strip():
                continue
            if any(re.search(old, code) for old, _ in OPERATORS):
                rows.append((path, number, text))
    return rows


def changed_lines(since, folders):
    """Lines of today's files that were added or changed since a commit, as (path, number)."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", *folders], capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    path = None
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            start, count = int(hunk.group(1)), int(hunk.group(2) or "1")
            lines.update((path, number) for number in range(start, start + count))
    return lines


def shuf_pick(lines, count, seed):
    data = "".join(f"{index}\n" for index in range(len(lines)))
    source = f"/tmp/ulm_mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=data, capture_output=True, text=True, check=True).stdout
    return [lines[int(index)] for index in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--units", required=True, help="comma-separated units to draw from")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--catch", required=True, help="unit=test pairs naming each unit's catching test")
    parser.add_argument("--since", help="draw only lines added or changed since this commit")
    parser.add_argument("--files", help="comma-separated files of the units to draw from, each "
                        "optionally with a line range (rtl/mu/ulm_mu.sv:200-300)")
    args = parser.parse_args()

    existing = set()
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                existing.add((fields[1], fields[2]))
                next_id = max(next_id, int(fields[0][1:]) + 1)

        # Rows are followed to where their lines are today, so a moved line is not drawn twice.
        commits = run_mutants.row_commits(args.table)
        for row in run_mutants.load_table(args.table):
            if not os.path.exists(row["file"]):
                continue
            with open(row["file"]) as handle:
                lines = handle.read().split("\n")
            index, _ = run_mutants.locate(lines, row, commits.get(row["id"]))
            if index is not None:
                existing.add((row["file"], str(index + 1)))

    catch = dict(pair.split("=") for pair in args.catch.split(","))
    units = args.units.split(",")
    control = [unit for unit in units if unit in CONTROL_UNITS]
    datapath = [unit for unit in units if unit not in CONTROL_UNITS]

    files = None
    if args.files:
        files = {}
        for item in args.files.split(","):
            path, _, span = item.partition(":")
            first, _, last = span.partition("-")
            files.setdefault(path, []).append((int(first or 1), int(last or sys.maxsize)))
    changed = None
    if args.since:
        changed = changed_lines(args.since, [os.path.join("rtl", unit) for unit in units])

    def pool(unit_list):
        rows = []
        for unit in unit_list:
            folder = os.path.join("rtl", unit)
            for name in sorted(os.listdir(folder)):
                path = os.path.join(folder, name)
                if files is not None and path not in files:
                    continue
                if name.endswith(".sv") and "checker" not in name:
                    rows.extend(eligible(path))
        if files is not None:
            rows = [row for row in rows
                    if any(first <= row[1] <= last for first, last in files[row[0]])]
        if changed is not None:
            rows = [row for row in rows if (row[0], row[1]) in changed]
        return [row for row in rows if (row[0], str(row[1])) not in existing]

    halves = [(control, args.count // 2), (datapath, args.count - args.count // 2)]
    if not control or not datapath:
        halves = [(units, args.count)]
    picked = []
    for unit_list, count in halves:
        candidates = pool(unit_list)
        if len(candidates) < count:
            sys.exit(f"only {len(candidates)} eligible lines in {unit_list}")
        picked.extend(shuf_pick(candidates, count, args.seed))

    new_rows = []
    for offset, (path, number, text) in enumerate(picked):
        code = text.split("//", 1)[0]
        choices = [(old, new) for old, new in OPERATORS if re.search(old, code)]
        old, new = choices[(args.seed + number + offset) % len(choices)]
        mutated = re.sub(old, new, code, count=1).rstrip()
        new_rows.append((f"M{next_id:02d}", path, str(number), text.strip(), mutated.strip(),
                         catch[path.split("/")[1]]))
        next_id += 1

    header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if header:
            handle.write("# id\tfile\tline\told text\tnew text\tcatching test\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))


if __name__ == "__main__":
    main()
