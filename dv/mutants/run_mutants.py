#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of rtl/ and run its test or its proof."""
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
EQUIVALENT = re.compile(r"equivalent:\s*(\S+)(?:\s+inputs\s+(\w+))?\s*$")
BLOCK_NAMES = {"psm": "controller", "dba": "allocation engine"}
WAIVER_LIMIT = 2

# make test's run list and known issues of each block: a row's test must be a run CI makes
REGRESSION = {
    "psm": ("dv/tests/cases/regress.list", "dv/tests/cases/known_issues.list"),
    "dba": ("dv/tests/cases/dba_regress.list", "dv/tests/cases/dba_known_issues.list"),
}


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


def proof_problem(config):
    """Why a row's proof config cannot prove it equivalent, or None."""
    if config.endswith(".mcy"):
        return f"{config} is an mcy config, and this runner has no mcy flow yet"
    if not config.endswith(".eqy"):
        return f"{config} is no eqy or mcy config, and only those prove a row equivalent"
    if not os.path.isfile(os.path.join(ROOT, config)):
        return f"{config} does not exist"
    if shutil.which("eqy") is None:
        return "eqy is not installed"
    return None


def prove(work, config, jobs, timeout):
    """Run the row's eqy config, which compares the copy under rtl/ with gold/."""
    os.symlink(os.path.relpath(os.path.join(ROOT, "rtl"), work), os.path.join(work, "gold"))
    log_path = os.path.join(work, "eqy.log")
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", "eqy",
                                    os.path.join(ROOT, config)], cwd=work, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "proof time-out", f"no proof in {timeout:.0f} s", time.time() - start
    elapsed = time.time() - start
    text = open(log_path, errors="replace").read()
    if (code == 0 and "Successfully proved designs equivalent" in text
            and re.search(r"DONE \(PASS", text)):
        return "proved", f"proved by {config}", elapsed
    failed = sorted(set(re.findall(r"Failed to prove equivalence of partition (\S+)", text)))
    detail = f"not proved: {', '.join(failed[:3])}" if failed else f"eqy exit {code}, no PASS"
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
    if not failed:
        return "no result", f"exit {code}, neither a PASS nor a failure line", elapsed
    return "fail", text[failed.start():].split("\n", 1)[0][:120], elapsed


def table_problems(rows, block):
    """Breaches of the table's own rules, over every row whatever is selected."""
    problems = []
    run_list, known_list = (os.path.join(ROOT, path) for path in REGRESSION[block])
    listed = {(build, test, str(seed)) for build, test, seed in run_regress.read_list(run_list, "")}
    known = {key.split(":", 1)[-1] for key in run_regress.read_reasons(known_list)}
    for row in rows:
        if EQUIVALENT.match(row["result"]):
            continue
        key = (row["build"], row["test"], row["seed"])
        if key not in listed:
            problems.append(f"{row['id']} runs {' '.join(key)}, which make test does not run")
        elif {".".join(key), ".".join(key[:2])} & known:
            problems.append(f"{row['id']} runs {' '.join(key)}, which stands in the known issues")
    ids = [row["id"] for row in rows]
    twice = sorted({name for name in ids if ids.count(name) > 1})
    if twice:
        problems.append(f"rows listed more than once: {' '.join(twice)}")
    waived = [row for row in rows if row["result"].startswith("waived")]
    if len(waived) > WAIVER_LIMIT:
        problems.append(f"{len(waived)} rows are waived ({' '.join(r['id'] for r in waived)}), "
                        f"at most {WAIVER_LIMIT} may be")
    for row in waived:
        if not re.match(r"waived:\s*\S", row["result"]):
            problems.append(f"{row['id']} is waived without a reason")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--block", choices=sorted(run_regress.BLOCKS), default="psm")
    parser.add_argument("--table", default="", help="the block's own table by default")
    parser.add_argument("--units", default="", help="run only the rows of these units")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="simulations and proofs at once")
    parser.add_argument("--timeout-factor", type=float, default=5.0,
                        help="wall-clock limit of a mutant run, times the clean run")
    parser.add_argument("--min-timeout", type=float, default=120.0)
    parser.add_argument("--clean-timeout", type=float, default=1800.0)
    parser.add_argument("--clean-logs", default="",
                        help="logs of make test, whose passing runs replace clean runs")
    parser.add_argument("--logged-time", type=float, default=120.0,
                        help="clean run time assumed for a run taken from those logs")
    parser.add_argument("--proof-jobs", type=int, default=1,
                        help="jobs of one proof, which also takes one of --jobs")
    parser.add_argument("--proof-timeout", type=float, default=600.0,
                        help="wall-clock limit of one proof")
    parser.add_argument("--reuse-recorded-proofs", action="store_true",
                        help="for quick local runs: take a row as equivalent without its proof "
                             "where its recorded digest matches its inputs")
    parser.add_argument("--record", action="store_true",
                        help="write the outcomes and new proof digests into the result column")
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
    name = BLOCK_NAMES[args.block]
    if not args.table:
        args.table = draw_mutants.BLOCKS[args.block]["table"]
    started = time.time()
    try:
        rows, notes = draw_mutants.read_table(args.table)
    except (OSError, ValueError) as error:
        print(f"{name}: cannot read the table: {error}")
        return 1
    problems = table_problems(rows, args.block)

    # Selection
    units = args.units.split()
    ids = args.ids.replace(",", " ").split()
    known_units = {unit for unit, _ in draw_mutants.BLOCKS[args.block]["units"]}
    unknown = [u for u in units if u not in known_units] + \
        [i for i in ids if i not in {row["id"] for row in rows}]
    if unknown:
        print(f"{name}: no such unit or row: {' '.join(unknown)}")
        return 1
    chosen = [r for r in rows if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    if not chosen:
        print(f"{name}: no rows selected")
        return 1
    if args.tests:
        args.record = False
        chosen = [dict(row, test=test, id=f"{row['id']}.{test}", result="not run")
                  for row in chosen for test in args.tests.split()]
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    def key_of(row):
        return row["build"], row["test"], row["seed"]

    # Clean runs of every test used, on an unchanged copy: a test that fails here kills nothing
    proofs = [row for row in chosen if row["result"].startswith("equivalent")]
    sims = [row for row in chosen if row not in proofs]
    runs = sorted({key_of(row) for row in sims if row["test"] != "to choose"})

    def clean_run(key):
        try:
            work = os.path.join(out, "clean", ".".join(key))
            prepare(None, work)
            return key, build_and_run(work, *key, args.clean_timeout, compile_cmd, run_cmd)
        except Exception as error:
            return key, ("crash", f"{type(error).__name__}: {error}", 0.0)

    # A passing run of make test on the same sources stands for the clean run
    clean = {}
    if args.clean_logs:
        since = newest_source()
        for key in [k for k in runs if regression_pass(args.clean_logs, k, since)]:
            runs.remove(key)
            clean[key] = ("pass", args.logged_time)
            print(f"clean {key[0]} {key[1]} {key[2]}: passes in make test", flush=True)

    stale = []
    reused = []

    def proof_run(row):
        proof = EQUIVALENT.match(row["result"])
        if not proof:
            return "no proof", "the result names no proof config", 0.0, None
        config, recorded = proof.groups()
        problem = proof_problem(config)
        if problem:
            return "no proof", problem, 0.0, None
        work = os.path.join(out, row["id"])
        used = prepare(row, work)
        if used is None:
            return "line gone", "the old text is on no line of the file", 0.0, None
        digest = proof_digest(config)
        if recorded == digest and args.reuse_recorded_proofs:
            reused.append(row["id"])
            return "equivalent", "proof not rerun, its recorded inputs are unchanged", 0.0, used
        outcome, detail, elapsed = prove(work, config, args.proof_jobs, args.proof_timeout)
        if recorded != digest:
            stale.append(row["id"])
            detail += (f", inputs changed since the recorded proof ({recorded} recorded, now "
                       f"{digest})" if recorded else f", no inputs recorded (now {digest})")
        if outcome != "proved":
            return outcome, detail, elapsed, used
        row["result"] = f"equivalent: {config} inputs {digest}"
        return "equivalent", detail, elapsed, used

    def sim_run(row):
        key = key_of(row)
        if row["test"] == "to choose":
            return "not run", "no test chosen", 0.0, None
        if clean[key][0] != "pass":
            return "not run", "its test does not pass on the clean copy", 0.0, None
        work = os.path.join(out, row["id"])
        used = prepare(row, work)
        if used is None:
            return "line gone", "the old text is on no line of the file", 0.0, None
        timeout = max(args.min_timeout, args.timeout_factor * clean[key][1])
        outcome, detail, elapsed = build_and_run(work, *key, timeout, compile_cmd, run_cmd)
        verdict = {"pass": "survived", "fail": "killed", "no build": "no build",
                   "time-out": "no kill", "no result": "no result"}[outcome]
        return verdict, detail, elapsed, used

    def guarded(task, row):
        try:
            return task(row)
        except Exception as error:
            return "crash", f"{type(error).__name__}: {error}", 0.0, None

    # Proofs are the longest tasks, so they start first and the simulations fill the other jobs
    futures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row in proofs:
            futures[row["id"]] = pool.submit(guarded, proof_run, row)
        for row in sims:
            if key_of(row) not in runs:
                futures[row["id"]] = pool.submit(guarded, sim_run, row)
        waiting = [pool.submit(clean_run, key) for key in runs]
        for done in concurrent.futures.as_completed(waiting):
            key, (outcome, detail, elapsed) = done.result()
            clean[key] = (outcome, elapsed)
            state = "passes" if outcome == "pass" else f"does not pass ({outcome}: {detail})"
            print(f"clean {key[0]} {key[1]} {key[2]}: {state}, {elapsed:.1f} s", flush=True)
            for row in sims:
                if key_of(row) == key:
                    futures[row["id"]] = pool.submit(guarded, sim_run, row)

        results = []
        for row in chosen:
            verdict, detail, elapsed, used = futures[row["id"]].result()
            waived = row["result"].startswith("waived")
            if waived:
                state = "killed by its test" if verdict == "killed" else "not killed by its test"
                detail = f"{detail}; waived, {state}" if detail else f"waived, {state}"
            moved = f" (now line {used})" if used and used != int(row["line"]) else ""
            what = EQUIVALENT.match(row["result"]).group(1) if row in proofs else \
                " ".join(key_of(row))
            print(f"{verdict.upper():9} {row['id']} {row['unit']} {row['file']}:{row['line']}"
                  f"{moved} {row['operator']} {what} {elapsed:.1f} s {detail}".rstrip(),
                  flush=True)
            if verdict in ("killed", "equivalent"):
                results.append((row, verdict, "passed"))
            elif waived and verdict == "survived" and not problems:
                results.append((row, verdict, "waived"))
            else:
                results.append((row, verdict, "failed"))

    if args.record:
        outcome = {row["id"]: (verdict, row["result"]) for row, verdict, _ in results}
        for row in rows:
            verdict, result = outcome.get(row["id"], (None, None))
            if verdict == "equivalent":
                row["result"] = result
            elif verdict and (verdict == "killed" or not row["result"].startswith(
                    ("waived", "equivalent"))):
                row["result"] = verdict
        draw_mutants.write_table(rows, notes, args.table)

    # Summary over the whole table
    for problem in problems:
        print(f"{name}: {problem}")
    waivers = [row for row in rows if row["result"].startswith("waived")]
    for row in waivers:
        print(f"{name}: {row['id']} {row['result']}")
    if stale:
        action = "written by --record" if args.record else "--record writes the new digests"
        print(f"{name}: proof inputs differ from those recorded for {' '.join(stale)}; {action}")
    tally = {kind: sum(1 for _, _, k in results if k == kind)
             for kind in ("passed", "waived", "failed")}
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    counts = (f"{killed} killed, {tally['passed'] - killed} equivalent, {tally['waived']} "
              f"waived, {tally['failed']} failed")
    if args.tests:
        print(f"{name}: rows run against {args.tests}, {counts}")
    elif len(chosen) == len(rows):
        print(f"{name}: {len(rows)} rows, {counts}")
    else:
        print(f"{name}: {len(chosen)} of the table's {len(rows)} rows run, {counts}")
    if reused:
        print(f"{name}: proofs of {' '.join(reused)} taken from the table, not rerun")
    print(f"{name}: {time.time() - started:.0f} s")
    return 0 if not tally["failed"] and not problems else 1


if __name__ == "__main__":
    sys.exit(main())
