#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from merged coverage data."""
import argparse
import collections
import glob
import os
import sys

RTL_PREFIX = "rtl/"
TARGET = 90.0


def read_points(path):
    """Sum every point over instances, builds and runs, keyed by its place in the source."""
    points = collections.Counter()
    spans = {}
    with open(path) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            kind = fields.get("t") or fields.get("page", "").split("/")[0]
            place = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
            points[place] += int(count)
            spans[place] = fields.get("S", fields["l"])
    return points, spans


def cover_hits_by_run(folder):
    """Runs that hit each cover point, from the data each run wrote."""
    runs = collections.defaultdict(set)
    for path in sorted(glob.glob(os.path.join(folder, "*.dat"))):
        name = os.path.basename(path)[:-len(".dat")]
        points, _ = read_points(path)
        for (_, _, _, kind, comment), count in points.items():
            if kind == "user":
                runs.setdefault(comment, set())
                if count:
                    runs[comment].add(name)
    return runs


def short_names(names):
    """Tests by name, with the builds and seeds that reached each."""
    tests = collections.defaultdict(list)
    for name in sorted(names):
        build, _, rest = name.partition(".")
        test, _, seed = rest.rpartition(".")
        tests[test or name].append(f"{build}.{seed}" if test else "")
    return ", ".join(f"{test} ({' '.join(where)})".replace(" ()", "") for test, where in sorted(tests.items()))


def expand(span):
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    lines = collections.defaultdict(dict)
    covers = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not parts[2].strip():
                sys.exit(f"{path}:{number}: an exclusion needs a place and a reason")
            if parts[0] == "cover":
                covers[parts[1]] = parts[2]
                continue
            low, _, high = parts[1].partition("-")
            for line in range(int(low), int(high or low) + 1):
                lines[parts[0]][line] = parts[2]
    return lines, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="?", default="")
    parser.add_argument("--exclusions", default="")
    parser.add_argument("--holes", action="store_true", help="list the uncovered lines and branches")
    parser.add_argument("--runs", default="", help="folder of per-run data: list the runs that hit each cover point")
    args = parser.parse_args()

    if args.runs:
        for name, hits in sorted(cover_hits_by_run(args.runs).items()):
            print(f"{name}: {short_names(hits) if hits else 'not hit'}")
        return 0
    if not args.data or not args.exclusions:
        parser.error("merged data and --exclusions are needed for the figures")

    points, spans = read_points(args.data)
    excluded, cover_reasons = read_exclusions(args.exclusions)
    used_exclusions = set()

    # Lines: a source line is hit when every block that holds it ran
    line_state = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    covers = {}
    for place, count in points.items():
        path, line, column, kind, comment = place
        if kind == "user":
            covers[comment] = covers.get(comment, 0) + count
            continue
        if not path.startswith(RTL_PREFIX):
            continue
        if kind == "line":
            for number in expand(spans[place]):
                if number in excluded[path]:
                    used_exclusions.add((path, number))
                    continue
                line_state[path][number] = line_state[path].get(number, True) and count > 0
        elif kind == "branch":
            if line in excluded[path]:
                used_exclusions.add((path, line))
                continue
            branches[path].append((line, column, comment, count > 0))

    if not line_state:
        print("no RTL line points in the coverage data")
        return 1

    # Figures per file and in total
    print(f"{'file':34} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    below = []
    for path in sorted(set(line_state) | set(branches)):
        line_hit = sum(line_state[path].values())
        line_total = len(line_state[path])
        branch_hit = sum(1 for *_, ok in branches[path] if ok)
        branch_total = len(branches[path])
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        line_pc = percent(line_hit, line_total)
        branch_pc = percent(branch_hit, branch_total)
        print(f"{path:34} {line_hit:5}/{line_total:<5} {line_pc:5.1f}% "
              f"{branch_hit:5}/{branch_total:<5} {branch_pc:5.1f}%")
        if line_pc < TARGET or branch_pc < TARGET:
            below.append(path)
        if args.holes:
            missed = sorted(number for number, ok in line_state[path].items() if not ok)
            if missed:
                print("    lines missed: " + compact(missed))
            for line, column, comment, ok in sorted(branches[path]):
                if not ok:
                    print(f"    branch missed: {line}:{column} {comment}")
    line_pc = percent(totals[0], totals[1])
    branch_pc = percent(totals[2], totals[3])
    print(f"{'total':34} {totals[0]:5}/{totals[1]:<5} {line_pc:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_pc:5.1f}%")
    print(f"COVERAGE lines {line_pc:.1f}% branches {branch_pc:.1f}% (target {TARGET:.0f}%)")
    if below:
        print("files below target: " + " ".join(below))
    failed = line_pc < TARGET or branch_pc < TARGET
    if failed:
        print("total below target")

    for path, numbers in excluded.items():
        for reason in set(numbers.values()):
            lines = [n for n, why in numbers.items() if why == reason]
            if not any((path, n) in used_exclusions for n in lines):
                print(f"exclusion matches no point: {path} {compact(sorted(lines))}")

    # Cover points
    if not covers:
        print("no cover points in the coverage data")
        return 1
    print(f"{'cover point':44} {'hits':>10}")
    for name in sorted(covers):
        note = ""
        if covers[name] == 0:
            if name in cover_reasons:
                note = "  not hit: " + cover_reasons[name]
            else:
                note = "  NOT HIT and not listed"
                failed = True
        elif name in cover_reasons:
            note = "  hit, but listed as not hit"
        print(f"{name:44} {covers[name]:10}{note}")
    hit = sum(1 for count in covers.values() if count)
    print(f"COVER points {hit}/{len(covers)} hit")
    for name in cover_reasons:
        if name not in covers:
            print(f"exclusion names an unknown cover point: {name}")
            failed = True
    return 1 if failed else 0


def compact(numbers):
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


if __name__ == "__main__":
    sys.exit(main())
