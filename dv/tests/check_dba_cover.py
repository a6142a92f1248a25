#!/usr/bin/env python3
"""Sum the allocation engine's cover points over the logs of a regression run."""

import argparse
import re
import sys
from pathlib import Path

COVER_LINE = re.compile(r"^METRIC cover (\w+) (\d+)\s*$")
PLAN_NAME = re.compile(r"^``(\w+)``")


def fail(message):
    print(f"check_dba_cover: {message}", file=sys.stderr)


def plan_points(path):
    """Cover points named in the first column of the plan's cover point table."""
    lines = Path(path).read_text().splitlines()
    heading = None
    for index in range(len(lines) - 1):
        if lines[index].strip() == "Cover points" and re.fullmatch(r"-{4,}", lines[index + 1].strip()):
            heading = index
            break
    if heading is None:
        raise ValueError(f"{path}: no 'Cover points' section")

    # A simple table: a border, the column titles, a border, rows, a border
    borders = []
    for index in range(heading + 2, len(lines)):
        if re.fullmatch(r"=+( +=+)+", lines[index].strip()):
            borders.append(index)
            if len(borders) == 3:
                break
        elif re.fullmatch(r"-{4,}", lines[index].strip()):
            break
    if len(borders) != 3:
        raise ValueError(f"{path}: no table in the 'Cover points' section")

    points = []
    for line in lines[borders[1] + 1:borders[2]]:
        if not line.strip() or line.startswith(" "):
            continue
        match = PLAN_NAME.match(line)
        if not match:
            raise ValueError(f"{path}: cover point row not understood: {line.strip()}")
        points.append(match.group(1))
    if not points:
        raise ValueError(f"{path}: the cover point table is empty")
    if len(set(points)) != len(points):
        raise ValueError(f"{path}: a cover point is listed twice")
    return points


def list_logs(folder, list_paths):
    """Logs of the runs of the given lists, or every log in the folder."""
    if not list_paths:
        return sorted(folder.glob("*.log")), []
    logs = []
    missing = []
    for list_path in list_paths:
        for line in Path(list_path).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 3:
                raise ValueError(f"{list_path}: line not understood: {line}")
            build, test, seed = fields
            log = folder / f"{build}.{test}.{seed}.log"
            if log.exists():
                logs.append(log)
            else:
                missing.append(log.name)
    return logs, missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="output folder of the run list, holding <build>.<test>.<seed>.log")
    parser.add_argument("--plan", required=True, help="test plan that names the cover points")
    parser.add_argument("--list", action="append", default=[],
                        help="run list whose logs are read; every one must exist (repeatable)")
    args = parser.parse_args()

    problems = 0
    try:
        points = plan_points(args.plan)
    except (OSError, ValueError) as error:
        fail(str(error))
        return 1

    folder = Path(args.folder)
    if not folder.is_dir():
        fail(f"no log folder {folder}")
        return 1
    try:
        logs, missing = list_logs(folder, args.list)
    except (OSError, ValueError) as error:
        fail(str(error))
        return 1
    for name in missing:
        fail(f"no log {name} in {folder}")
        problems += 1
    if not logs:
        fail(f"no log in {folder}")
        return 1

    hits = {}
    tests = {}
    unknown = {}
    for log in logs:
        test = log.name.split(".")[1] if log.name.count(".") >= 3 else log.stem
        for number, line in enumerate(log.read_text(errors="replace").splitlines(), 1):
            if "METRIC cover" not in line:
                continue
            match = COVER_LINE.match(line)
            if not match:
                fail(f"{log.name}:{number}: cover line not understood: {line.strip()}")
                problems += 1
                continue
            name, count = match.group(1), int(match.group(2))
            if name not in points:
                unknown.setdefault(name, set()).add(log.name)
                continue
            hits[name] = hits.get(name, 0) + count
            if count > 0:
                tests.setdefault(name, set()).add(test)

    width = max(len(name) for name in points + list(unknown))
    print(f"{'cover point':{width}}  {'hits':>8}  tests")
    for name in points:
        print(f"{name:{width}}  {hits.get(name, 0):>8}  {' '.join(sorted(tests.get(name, ()))) or '-'}")
    print(f"{len(logs)} logs read from {folder}")

    for name in points:
        if name not in hits:
            fail(f"cover point {name} printed by no run")
            problems += 1
        elif hits[name] == 0:
            fail(f"cover point {name} hit 0 times")
            problems += 1
    for name, names in sorted(unknown.items()):
        fail(f"cover point {name} is not in the test plan (printed in {', '.join(sorted(names))})")
        problems += 1
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
