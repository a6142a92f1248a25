#!/usr/bin/env python3
"""Run the regression list: build each bench and build once, run every line, summarize."""
import argparse
import hashlib
import heapq
import os
import re
import shlex
import subprocess
import sys
import threading
import time

SOURCE_DIRS = ["rtl", "dv/tb", "dv/model"]

# Benches and builds of each block. A unit bench gets the build parameters it
# declares (the controller's unit benches take the fraction width only).
BLOCKS = {
    "psm": {
        "benches": [
            ("unit_estimator_", "rbl_psm_estimator_tb"),
            ("unit_timebase_core_", "rbl_psm_timebase_core_tb"),
        ],
        "top": "rbl_psm_tb",
        "unit_params": ["FRAC_WIDTH"],
        "builds": {
            "min": {"GRANT_DEPTH": 8, "NUM_CLASSES": 4, "NUM_DOMAINS": 4, "FRAC_WIDTH": 24, "BUILD": 0},
            "default": {"GRANT_DEPTH": 16, "NUM_CLASSES": 8, "NUM_DOMAINS": 6, "FRAC_WIDTH": 32,
                        "BUILD": 1},
            "max": {"GRANT_DEPTH": 32, "NUM_CLASSES": 16, "NUM_DOMAINS": 8, "FRAC_WIDTH": 32, "BUILD": 2},
            # Test build only: the default build with the local time starting 2^23 cycles before its wrap
            "wrap": {"GRANT_DEPTH": 16, "NUM_CLASSES": 8, "NUM_DOMAINS": 6, "FRAC_WIDTH": 32, "BUILD": 1,
                     "LOCAL_TIME_START": 4286578688},
        },
    },
    "dba": {
        "benches": [
            ("unit_ram_", "rbl_dba_ram_tb"),
            ("unit_tables_", "rbl_dba_tables_tb"),
            ("unit_map_out_", "rbl_dba_map_out_tb"),
            ("unit_frame_", "rbl_dba_frame_tb"),
            ("unit_regs_", "rbl_dba_regs_tb"),
            ("unit_onu_", "rbl_dba_onu_tb"),
            ("unit_report_", "rbl_dba_report_tb"),
            ("unit_layout_", "rbl_dba_layout_tb"),
            ("unit_pass_", "rbl_dba_pass_tb"),
        ],
        "top": "rbl_dba_tb",
        "unit_params": ["NUM_ALLOC", "NUM_ONU", "MAP_RECORDS", "G_START"],
        "builds": {
            "min": {"NUM_ALLOC": 64, "NUM_ONU": 16, "MAP_RECORDS": 64},
            "default": {"NUM_ALLOC": 256, "NUM_ONU": 64, "MAP_RECORDS": 256},
            "max": {"NUM_ALLOC": 1024, "NUM_ONU": 256, "MAP_RECORDS": 512},
            # Test build only: the default build with every grant counter starting 2^12 below its wrap
            "gwrap": {"NUM_ALLOC": 256, "NUM_ONU": 64, "MAP_RECORDS": 256, "G_START": 4096},
        },
    },
}
BENCHES = BLOCKS["psm"]["benches"]
TOP_BENCH = BLOCKS["psm"]["top"]
BUILD_PARAMS = BLOCKS["psm"]["builds"]
UNIT_PARAMS = BLOCKS["psm"]["unit_params"]


def declared_params(bench):
    """Parameter names a bench declares, so a unit bench gets only those."""
    path = os.path.join("dv", "tb", f"{bench}.sv")
    if not os.path.exists(path):
        return set()
    return set(re.findall(r"parameter\s+(?:int\s+|logic\s*(?:\[[^]]*\]\s*)?)?(\w+)\s*=",
                          open(path).read()))


def bench_of(test):
    for prefix, bench in BENCHES:
        if test.startswith(prefix):
            return bench
    return TOP_BENCH


def read_list(path, only):
    runs = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            build, test, seed = line.split()
            if only and not re.search(only, f"{build} {test}"):
                continue
            runs.append((build, test, int(seed)))
    return runs


def read_reasons(path):
    reasons = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    key, _, why = line.partition(" ")
                    reasons[key] = why.strip()
    return reasons


def read_times(path):
    """Expected seconds per <build>.<test>[.<seed>], for the order of the runs."""
    times = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            names = [line.split("#", 1)[0].split() for line in handle]
        names = [fields for fields in names if fields]
        # A line without seconds only ranks its run, above every timed line
        for rank, fields in enumerate(names):
            times[fields[0]] = float(fields[1]) if len(fields) > 1 else 1.0e6 - rank
    return times


def run_queue(jobs, tasks):
    """Run tasks on jobs threads, most expensive first. A task is (cost, name,
    work) and work() returns further tasks that are ready to start."""
    heap = []
    order = 0
    lock = threading.Condition()
    running = 0

    def push(items):
        nonlocal order
        for cost, name, work in items:
            heapq.heappush(heap, (-cost, order, name, work))
            order += 1

    def worker():
        nonlocal running
        while True:
            with lock:
                while not heap and running:
                    lock.wait()
                if not heap:
                    lock.notify_all()
                    return
                _, _, _, work = heapq.heappop(heap)
                running += 1
            more = work()
            with lock:
                push(more)
                running -= 1
                lock.notify_all()

    push(tasks)
    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def source_stamp(command):
    """Digest of a compile command and of every source it can read."""
    digest = hashlib.sha256(command.encode())
    for top in SOURCE_DIRS:
        for folder, _, names in sorted(os.walk(top)):
            for name in sorted(names):
                path = os.path.join(folder, name)
                digest.update(path.encode())
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def fill(template, **values):
    return template.format(**values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="psm")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default="")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--known", default="")
    parser.add_argument("--simulator", default="",
                        help="name of the simulator, for known issues that hold in one only")
    parser.add_argument("--reuse", action="store_true",
                        help="keep a build whose command and sources are unchanged")
    parser.add_argument("--reuse-runs", default="", metavar="DATA",
                        help="with --reuse, take over a run whose passing log and data file in DATA are newer "
                             "than its unchanged build")
    parser.add_argument("--allow-empty", action="store_true", help="pass when --only selects nothing")
    parser.add_argument("--skip", default="", help="runs left out of this list, <build>.<test>[.<seed>] <reason>")
    parser.add_argument("--times", default="",
                        help="expected seconds per run, <build>.<test>[.<seed>] <seconds>; longest start first")
    parser.add_argument("--write-times", default="", help="write the seconds each run took to this file")
    args = parser.parse_args()

    global BENCHES, TOP_BENCH, BUILD_PARAMS, UNIT_PARAMS
    block = BLOCKS[args.block]
    BENCHES, TOP_BENCH = block["benches"], block["top"]
    BUILD_PARAMS, UNIT_PARAMS = block["builds"], block["unit_params"]

    compile_cmd = os.environ["SIM_COMPILE"]
    run_cmd = os.environ["SIM_RUN"]
    runs = read_list(args.list, args.only)
    skipped = read_reasons(args.skip)
    kept = []
    for build, test, seed in runs:
        why = skipped.get(f"{build}.{test}.{seed}", skipped.get(f"{build}.{test}"))
        if why is None:
            kept.append((build, test, seed))
        else:
            print(f"SKIP {build}.{test}.{seed} {why}")
    runs = kept
    if not runs:
        print("no runs selected")
        return 0 if args.allow_empty else 1

    os.makedirs(args.out, exist_ok=True)
    targets = sorted({(bench_of(test), build) for build, test, _ in runs})

    def params_of(bench, build):
        wanted = BUILD_PARAMS[build].items()
        if bench != TOP_BENCH:
            declared = declared_params(bench)
            wanted = [(k, v) for k, v in wanted if k in UNIT_PARAMS and k in declared]
        return " ".join(f"-G{k}={v}" for k, v in wanted)

    def build_one(target):
        bench, build = target
        work = os.path.join(args.out, f"{bench}_{build}")
        os.makedirs(work, exist_ok=True)
        params = params_of(bench, build)
        cmd = fill(compile_cmd, bench=bench, work=work, params=params)
        stamp_path = os.path.join(work, "build.stamp")
        stamp = source_stamp(cmd)
        if args.reuse and os.path.exists(stamp_path) and open(stamp_path).read() == stamp:
            reused_builds[target] = os.path.getmtime(stamp_path)
            return target, 0
        if os.path.exists(stamp_path):
            os.remove(stamp_path)
        with open(os.path.join(work, "build.log"), "w") as log:
            result = subprocess.run(cmd, shell=True, stdout=log, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            with open(stamp_path, "w") as handle:
                handle.write(stamp)
        return target, result.returncode

    failed_builds = set()
    reused_builds = {}

    def taken_over(name, build, bench, log_path):
        """True where --reuse-runs finds this run's log and data newer than its reused build."""
        built = reused_builds.get((bench, build))
        if not args.reuse_runs or built is None:
            return False
        data = os.path.join(args.reuse_runs, f"{name}.dat")
        return all(os.path.exists(path) and os.path.getmtime(path) > built for path in (log_path, data))

    def run_one(entry):
        build, test, seed = entry
        bench = bench_of(test)
        work = os.path.join(args.out, f"{bench}_{build}")
        name = f"{build}.{test}.{seed}"
        if (bench, build) in failed_builds:
            return name, False, "build failed", 0.0, []
        cmd = fill(run_cmd, bench=bench, work=work, test=test, seed=seed,
                   params=params_of(bench, build), name=name)
        start = time.time()
        log_path = os.path.join(args.out, f"{name}.log")
        reused = taken_over(name, build, bench, log_path)
        if reused:
            code = 0
        else:
            try:
                with open(log_path, "w") as log:
                    result = subprocess.run(
                        cmd, shell=True, stdout=log, stderr=subprocess.STDOUT, timeout=args.timeout
                    )
                code = result.returncode
            except subprocess.TimeoutExpired:
                return name, False, "wall-clock time-out", time.time() - start, []
        elapsed = time.time() - start
        text = open(log_path, errors="replace").read()
        passed = re.search(rf"^RESULT PASS {re.escape(test)}\b", text, re.M) is not None
        failed = re.search(r"^RESULT FAIL|%Error|^ERROR|Assertion failed|\$fatal|FATAL", text, re.M)
        metrics = re.findall(r"^METRIC .*$", text, re.M)
        if code != 0 or failed or not passed:
            reason = (failed.group(0) if failed else f"exit {code}, no PASS line")
            return name, False, reason, elapsed, metrics
        return name, True, "(run of make test taken over)" if reused else "", elapsed, metrics

    known = read_reasons(args.known)
    times = read_times(args.times)
    results = []
    known_failures = 0
    took = {}
    print_lock = threading.Lock()

    def expected(entry):
        build, test, seed = entry
        name = f"{build}.{test}.{seed}"
        return times.get(name, times.get(f"{build}.{test}", default_seconds))

    # A run missing from the table is taken as short
    timed = [seconds for seconds in times.values() if seconds < 1.0e5]
    default_seconds = min(timed) if timed else 0.0

    def report(name, ok, reason, elapsed, metrics):
        nonlocal known_failures
        # A known issue names <build>.<test> or one seed of it, and may be limited to
        # one simulator by a "<simulator>:" prefix
        keys = [name, name.rsplit(".", 1)[0]]
        keys = [f"{args.simulator}:{k}" for k in keys] + keys
        key = next((k for k in keys if k in known), keys[-1])
        status = "PASS" if ok else "FAIL"
        if key in known:
            status = "KNOWN-FAIL" if not ok else "PASS (listed as a known issue)"
            if not ok:
                known_failures += 1
        print(f"{status} {name} {elapsed:.1f}s {reason}".rstrip(), flush=True)
        for metric in metrics:
            print(f"  {metric}")
        took[name] = elapsed
        if key in known and not ok:
            print(f"  known issue: {known[key]}")
            return
        results.append(ok)

    def run_task(entry):
        def work():
            outcome = run_one(entry)
            with print_lock:
                report(*outcome)
            return []
        return expected(entry), "run", work

    def build_task(target):
        own = [entry for entry in runs if (bench_of(entry[1]), entry[0]) == target]

        def work():
            _, code = build_one(target)
            if code != 0:
                failed_builds.add(target)
                with print_lock:
                    print(f"BUILD FAIL {target[0]} {target[1]} (see {args.out}/{target[0]}_{target[1]}/build.log)",
                          flush=True)
            return [run_task(entry) for entry in own]

        # Builds go before any run, the one with the longest runs first
        return 1.0e9 + max(expected(entry) for entry in own), "build", work

    # Each run starts as soon as its own build is done, so the longest runs of
    # a build need not wait for the other builds
    run_queue(args.jobs, [build_task(target) for target in targets])

    if args.write_times:
        with open(args.write_times, "w") as handle:
            handle.write(f"# Seconds per run, written by dv/scripts/run_regress.py --write-times from a run of\n"
                         f"# {os.path.basename(args.list)} on {args.jobs} jobs; runs under 20 s are left out\n")
            for name, seconds in sorted(took.items(), key=lambda item: -item[1]):
                if seconds >= 20.0:
                    handle.write(f"{name} {seconds:.0f}\n")

    passed = sum(results)
    failed = len(results) - passed
    if known_failures:
        print(f"{known_failures} runs failed that stand in the known-issues list")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
