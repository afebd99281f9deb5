#!/usr/bin/env python3
"""Line, branch and covergroup report from a merged Verilator coverage file."""
import argparse
import collections
import sys


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            if not line.startswith("C '"):
                sys.exit(f"{path}:{number}: line not understood")
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def expand_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_table(path, width):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != width or not fields[-1].strip():
                sys.exit(f"{path}:{number}: expected {width} tab-separated fields ending in a reason")
            rows.append(fields + [number])
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--gaps", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--prefix", default="rtl/")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_table(args.exclusions, 4)  # file, lines, kind, reason
    gaps = read_table(args.gaps, 2)  # covergroup bin, reason
    used = set()

    def excluded(path, line, kind):
        for file_name, lines, what, _, number in exclusions:
            if file_name == path and what in (kind, "any") and line in expand_lines(lines, 0):
                used.add(number)
                return True
        return False

    # Lines: covered when any block that holds the line ran, over every instance and testbench
    line_hit = collections.defaultdict(dict)
    branch_hit = collections.defaultdict(dict)
    bins = collections.OrderedDict()
    for point in points:
        kind = point.get("t")
        path = point.get("f", "")
        if kind == "covergroup":
            name = point.get("h", "").replace("__vlAnonCG_", "")
            bins[name] = bins.get(name, 0) + point["count"]
            continue
        if not path.startswith(args.prefix):
            continue
        first = int(point.get("l", "0"))
        if kind == "line":
            for line in expand_lines(point.get("S"), first):
                line_hit[path][line] = line_hit[path].get(line, False) or point["count"] > 0
        elif kind == "branch":
            where = (first, int(point.get("n", "0")), point.get("o", ""))
            branch_hit[path][where] = branch_hit[path].get(where, False) or point["count"] > 0

    if not line_hit or not branch_hit:
        print(f"no line or branch points under {args.prefix} in {args.data}")
        return 1

    totals = [0, 0, 0, 0]
    skipped = [0, 0]
    print("LINE AND BRANCH COVERAGE")
    print(f"{'file':50s} {'lines':>13s} {'branches':>13s}")
    uncovered = []
    for path in sorted(set(line_hit) | set(branch_hit)):
        counts = [0, 0, 0, 0]
        for line, hit in sorted(line_hit[path].items()):
            if excluded(path, line, "line"):
                skipped[0] += 1
                continue
            counts[0] += 1
            counts[1] += hit
            if not hit:
                uncovered.append((path, line, "line", ""))
        for (line, column, comment), hit in sorted(branch_hit[path].items()):
            if excluded(path, line, "branch"):
                skipped[1] += 1
                continue
            counts[2] += 1
            counts[3] += hit
            if not hit:
                uncovered.append((path, line, "branch", f"{comment} col {column}"))
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"{path:50s} {counts[1]:5d}/{counts[0]:<5d}  {counts[3]:5d}/{counts[2]:<5d}")
    line_pct = 100.0 * totals[1] / totals[0]
    branch_pct = 100.0 * totals[3] / totals[2]
    print(f"{'total':50s} {totals[1]:5d}/{totals[0]:<5d}  {totals[3]:5d}/{totals[2]:<5d}")
    print(f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%, threshold {args.threshold:.0f}%")
    print(f"excluded: {skipped[0]} lines and {skipped[1]} branches, listed in {args.exclusions}")

    print("\nUNCOVERED LINES AND BRANCHES")
    for path, line, kind, detail in uncovered:
        print(f"{path}:{line} {kind} {detail}".rstrip())

    stale = [row for row in exclusions if row[-1] not in used]
    for row in stale:
        print(f"{args.exclusions}:{row[-1]}: exclusion matches no point ({row[0]} {row[1]})")

    print("\nCOVERGROUP BINS")
    reasons = {row[0]: row[1] for row in gaps}
    missed = 0
    stale_gaps = 0
    for name, count in bins.items():
        state = "hit" if count else ("gap, " + reasons[name] if name in reasons else "NOT HIT")
        if not count and name not in reasons:
            missed += 1
        if count and name in reasons:
            # A listed reason that no longer holds must leave the list
            state = f"hit, but listed in {args.gaps}"
            stale_gaps += 1
        print(f"{name:70s} {count:8d}  {state}")
    for name in reasons:
        if name not in bins:
            print(f"{args.gaps}: bin {name} is not in the coverage data")
            missed += 1
    hit = sum(1 for count in bins.values() if count)
    print(f"bins hit {hit} of {len(bins)}, {len(bins) - hit - missed} listed gaps, "
          f"{missed} never hit without a listed reason, {stale_gaps} hit but listed")

    failed = (line_pct < args.threshold or branch_pct < args.threshold or stale or missed or stale_gaps
              or not bins)
    print("RESULT: " + ("FAIL" if failed else "PASS") + " coverage")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
