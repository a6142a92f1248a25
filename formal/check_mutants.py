#!/usr/bin/env python3
"""Run each formal proof on a broken copy of its unit and expect it to fail."""

import argparse
import configparser
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def run_mutant(name, entry, out):
    work = out / name
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "formal"):
        shutil.copytree(ROOT / folder, work / folder)

    target = work / entry["file"]
    text = target.read_text()
    if text.count(entry["from"]) != 1:
        return "no unique match", 0.0
    target.write_text(text.replace(entry["from"], entry["to"]))

    proof, task = entry["run"].split(".")
    start = time.monotonic()
    subprocess.run(
        ["sby", "-f", "-d", str(work / "run"), f"{proof}.sby", task],
        cwd=work / "formal",
        env={**__import__("os").environ, "TMPDIR": "/tmp"},
        stdout=subprocess.DEVNULL,
        stderr=subprocess.DEVNULL,
        check=False,
    )
    seconds = time.monotonic() - start
    status_file = work / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    return ("caught" if status == "FAIL" else f"missed ({status})"), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    table = configparser.ConfigParser(interpolation=None)
    table.read(args.table)
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    failed = 0
    for name in table.sections():
        result, seconds = run_mutant(name, table[name], out)
        print(f"{name:32} {table[name]['run']:20} {result:16} {seconds:6.1f} s", flush=True)
        failed += result != "caught"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
