#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of rtl/, build it and run its test."""
import argparse
import concurrent.futures
import hashlib
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
import draw_mutants  # noqa: E402

# Benches and build parameters come from the regression runner, so both build alike
_spec = importlib.util.spec_from_file_location(
    "run_regress", os.path.join(ROOT, "dv", "scripts", "run_regress.py"))
run_regress = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(run_regress)

FAILURE = re.compile(r"^RESULT FAIL|%Error|^ERROR|Assertion failed|\$fatal|FATAL", re.M)


def declared_params(bench):
    """Parameter names a bench declares, so a unit bench gets only those."""
    path = os.path.join(ROOT, "dv", "tb", f"{bench}.sv")
    if not os.path.exists(path):
        return set()
    return set(re.findall(r"parameter\s+(?:int\s+|logic\s*(?:\[[^]]*\]\s*)?)?(\w+)\s*=",
                          open(path).read()))


def select_block(name):
    """Benches, top bench and builds of one block, as the regression runner takes them."""
    block = run_regress.BLOCKS[name]
    run_regress.BENCHES, run_regress.TOP_BENCH = block["benches"], block["top"]
    run_regress.BUILD_PARAMS, run_regress.UNIT_PARAMS = block["builds"], block["unit_params"]


def params_of(bench, build):
    wanted = run_regress.BUILD_PARAMS[build].items()
    if bench != run_regress.TOP_BENCH:
        declared = declared_params(bench)
        wanted = [(k, v) for k, v in wanted if k in run_regress.UNIT_PARAMS and k in declared]
    return " ".join(f"-G{k}={v}" for k, v in wanted)


def locate(lines, row):
    """Index of the row's line in the copy, or None where the line is gone."""
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1].strip() == row["old_text"]:
        return number - 1
    same = [i for i, line in enumerate(lines) if line.strip() == row["old_text"]]
    if not same:
        return None
    return min(same, key=lambda i: abs(i + 1 - number))


def prepare(row, work):
    """Copy rtl/ into work and plant the row's fault; returns the line used or None."""
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    os.symlink(os.path.relpath(os.path.join(ROOT, "dv"), work), os.path.join(work, "dv"))
    if row is None:
        return 0
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new_text"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


def proof_digest(config):
    """Digest of a proof's inputs: its config and every file its scripts read."""
    digest = hashlib.sha256()
    text = open(os.path.join(ROOT, config)).read()
    digest.update(text.encode())
    for path in sorted(set(re.findall(r"\b(?:gold|dv)/\S+\.sv", text))):
        real = os.path.join(ROOT, "rtl" + path[4:] if path.startswith("gold/") else path)
        digest.update(path.encode())
        digest.update(open(real, "rb").read())
    return digest.hexdigest()[:16]


def newest_source():
    """Latest change to anything a simulation reads, the mutant files aside."""
    newest = os.path.getmtime(os.path.join(ROOT, "Makefile"))
    for top in ("rtl", "dv", "tools"):
        for folder, dirs, files in os.walk(os.path.join(ROOT, top)):
            dirs[:] = [d for d in dirs if os.path.join(folder, d) != HERE]
            for name in files:
                newest = max(newest, os.path.getmtime(os.path.join(folder, name)))
    return newest


def regression_pass(folder, key, since):
    """True where make test left a passing log of this run, newer than every source."""
    build, test, seed = key
    path = os.path.join(folder, f"{build}.{test}.{seed}.log")
    if not os.path.exists(path) or os.path.getmtime(path) <= since:
        return False
    text = open(path, errors="replace").read()
    return (re.search(rf"^RESULT PASS {re.escape(test)}\b", text, re.M) is not None
            and not FAILURE.search(text))


def prove(work, config, jobs, timeout):
    """Run the row's equivalence proof against the copy; returns (outcome, detail, seconds).

    An eqy config compares the copy with gold/. An sby config proves a property of
    the unchanged unit under gold/ that makes the row's change invisible."""
    os.symlink(os.path.relpath(os.path.join(ROOT, "rtl"), work), os.path.join(work, "gold"))
    tool = "sby" if config.endswith(".sby") else "eqy"
    start = time.time()
    with open(os.path.join(work, f"{tool}.log"), "w") as log:
        process = subprocess.Popen([tool, "-f", "-j", str(jobs), "-d", tool,
                                    os.path.join(ROOT, config)], cwd=work, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out", f"no proof in {timeout:.0f} s", time.time() - start
    elapsed = time.time() - start
    text = open(os.path.join(work, f"{tool}.log"), errors="replace").read()
    if code == 0 and re.search(r"DONE \(PASS", text):
        return "proved", f"equivalent by {config}", elapsed
    failed = re.findall(r"Failed to prove equivalence of partition (\S+)", text)
    failed += re.findall(r"Assert failed in \S+: (\S+)", text)
    detail = f"not proved: {', '.join(failed[:3])}" if failed else f"{tool} exit {code}"
    return "not proved", detail, elapsed


def build_and_run(work, build, test, seed, timeout, compile_cmd, run_cmd):
    """Build the copy in work and run one test; returns (outcome, detail, seconds)."""
    bench = run_regress.bench_of(test)
    params = params_of(bench, build)
    out = os.path.join(work, "work")
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(work, "build.log"), "w") as log:
        code = subprocess.run(compile_cmd.format(bench=bench, work=out, params=params),
                              shell=True, cwd=work, stdout=log,
                              stderr=subprocess.STDOUT).returncode
    if code != 0:
        return "no build", f"build exit {code}", 0.0
    command = run_cmd.format(bench=bench, work=out, test=test, seed=seed, params=params)
    log_path = os.path.join(work, "run.log")
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, shell=True, cwd=work, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out", f"no result in {timeout:.0f} s", time.time() - start
    elapsed = time.time() - start
    text = open(log_path, errors="replace").read()
    passed = re.search(rf"^RESULT PASS {re.escape(test)}\b", text, re.M) is not None
    failed = FAILURE.search(text)
    if code == 0 and passed and not failed:
        return "pass", "", elapsed
    line = failed.group(0) if failed else f"exit {code}, no PASS line"
    if failed:
        whole = text[failed.start():].split("\n", 1)[0]
        line = whole[:120]
    return "fail", line, elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(run_regress.BLOCKS), default="psm")
    parser.add_argument("--table", default="", help="the block's own table by default")
    parser.add_argument("--units", default="", help="run only the rows of these units")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout-factor", type=float, default=5.0,
                        help="wall-clock limit of a mutant run, times the clean run")
    parser.add_argument("--min-timeout", type=float, default=120.0)
    parser.add_argument("--clean-timeout", type=float, default=1800.0)
    parser.add_argument("--clean-logs", default="",
                        help="logs of make test, whose passing runs replace clean runs")
    parser.add_argument("--logged-time", type=float, default=120.0,
                        help="clean run time assumed for a run taken from those logs")
    parser.add_argument("--proof-jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--proof-timeout", type=float, default=1800.0)
    parser.add_argument("--reprove", action="store_true",
                        help="rerun every equivalence proof, even where its inputs are unchanged")
    parser.add_argument("--record", action="store_true",
                        help="write the outcomes into the table's result column")
    parser.add_argument("--tests", default="",
                        help="run the rows against these tests instead of their own, to find "
                             "a test that kills a survivor; never recorded")
    args = parser.parse_args()

    compile_cmd = os.environ.get("SIM_COMPILE", "")
    run_cmd = os.environ.get("SIM_RUN", "")
    if not compile_cmd or not run_cmd:
        print("SIM_COMPILE and SIM_RUN must be set, as make passes them")
        return 2
    select_block(args.block)
    if not args.table:
        args.table = draw_mutants.BLOCKS[args.block]["table"]
    started = time.time()
    rows, notes = draw_mutants.read_table(args.table)
    units = set(args.units.split())
    ids = set(args.ids.replace(",", " ").split())
    chosen = [r for r in rows if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    if not chosen:
        print("no mutants selected")
        return 1
    if args.tests:
        args.record = False
        chosen = [dict(row, test=test, id=f"{row['id']}.{test}") for row in chosen
                  for test in args.tests.split()]
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    # Clean runs of every test used, on an unchanged copy: a test that fails here kills nothing
    runs = sorted({(r["build"], r["test"], r["seed"]) for r in chosen
                   if r["test"] != "to choose" and not r["result"].startswith("equivalent:")})

    def clean_run(key):
        build, test, seed = key
        work = os.path.join(out, "clean", f"{build}.{test}.{seed}")
        prepare(None, work)
        return key, build_and_run(work, build, test, seed, args.clean_timeout, compile_cmd,
                                  run_cmd)

    # A passing run of make test on the same sources stands for the clean run
    clean = {}
    if args.clean_logs:
        since = newest_source()
        for key in [k for k in runs if regression_pass(args.clean_logs, k, since)]:
            runs.remove(key)
            clean[key] = ("pass", args.logged_time)
            print(f"clean {key[0]} {key[1]} {key[2]}: passes in make test", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for key, (outcome, detail, elapsed) in pool.map(clean_run, runs):
            clean[key] = (outcome, elapsed)
            state = "passes" if outcome == "pass" else f"does not pass ({outcome}: {detail})"
            print(f"clean {key[0]} {key[1]} {key[2]}: {state}, {elapsed:.1f} s", flush=True)

    def mutant_run(row):
        key = (row["build"], row["test"], row["seed"])
        proof = re.match(r"equivalent: (\S+)(?: inputs (\w+))?", row["result"])
        if not proof and row["test"] == "to choose":
            return row, "not run", "no test chosen", 0.0, None
        if not proof and clean[key][0] != "pass":
            return row, "not run", "its test does not pass on the clean copy", 0.0, None
        work = os.path.join(out, row["id"])
        used = prepare(row, work)
        if used is None:
            return row, "line gone", "the old text is on no line of the file", 0.0, None

        # A row proved equivalent reruns its proof when any of its inputs changed
        if proof:
            digest = proof_digest(proof.group(1))
            if proof.group(2) == digest and not args.reprove:
                return row, "equivalent", "proof inputs unchanged", 0.0, used
            outcome, detail, elapsed = prove(work, proof.group(1), args.proof_jobs,
                                             args.proof_timeout)
            if outcome == "proved":
                row["result"] = f"equivalent: {proof.group(1)} inputs {digest}"
                return row, "equivalent", detail, elapsed, used
            return row, "survived", detail, elapsed, used

        timeout = max(args.min_timeout, args.timeout_factor * clean[key][1])
        outcome, detail, elapsed = build_and_run(work, *key, timeout, compile_cmd, run_cmd)
        verdict = {"pass": "survived", "fail": "killed", "no build": "no build",
                   "time-out": "no kill"}[outcome]
        return row, verdict, detail, elapsed, used

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, detail, elapsed, used in pool.map(mutant_run, chosen):
            moved = f" (now line {used})" if used and used != int(row["line"]) else ""
            print(f"{verdict.upper():9} {row['id']} {row['unit']} {row['file']}:{row['line']}"
                  f"{moved} {row['operator']} {row['build']} {row['test']} {row['seed']} "
                  f"{elapsed:.1f} s {detail}".rstrip(), flush=True)
            results.append((row, verdict, detail))

    done = ("killed", "equivalent")
    passed = [r for r, v, _ in results if v in done]
    waived = [(r, v) for r, v, _ in results if v not in done and r["result"].startswith("waived")]
    failed = [(r, v) for r, v, _ in results
              if v not in done and not r["result"].startswith("waived")]
    if waived:
        print("waived:")
        for row, verdict in waived:
            print(f"  {row['id']} {verdict}: {row['result']}")
    if args.record:
        outcome = {row["id"]: verdict for row, verdict, _ in results}
        recorded = {row["id"]: row["result"] for row, _, _ in results}
        for row in rows:
            verdict = outcome.get(row["id"])
            if verdict == "equivalent":
                row["result"] = recorded[row["id"]]
            elif verdict and (verdict == "killed" or not row["result"].startswith(
                    ("waived", "equivalent"))):
                row["result"] = verdict
        draw_mutants.write_table(rows, notes, args.table)
    counts = {}
    for _, verdict, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{counts[v]} {v}" for v in sorted(counts)) +
          f", total run time {time.time() - started:.0f} s")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
