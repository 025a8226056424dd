#!/usr/bin/env python3
"""Build and run the simulation tests listed in dv/tb/tests.txt and dv/unit/*/tests.txt.

With --coverage every build has Verilator's line and user coverage and every test writes its own
coverage data file. With --regress the random top-level tests run at ten times their length over
many seeds instead of the list.
"""

import argparse
import concurrent.futures
import fnmatch
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TEST_TIMEOUT_S = 900

# random top-level tests for --regress, and the length of each when its row gives no +requests
REGRESS_TESTS = {"rand": 300, "rand_nopressure": 300, "uc4": 500, "fab_random": 150,
                 "mem_errors": 150}

# tests for --regress that keep their own length and run on at most this many seeds
REGRESS_SEEDS_ONLY = {"perf_write": 5, "readpath": 20}


def read_tests():
    tests = []
    lists = sorted(ROOT.glob("dv/unit/*/tests.txt"))
    lists += sorted(ROOT.glob("dv/tb/tests.txt"))
    for path in lists:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 2:
                sys.exit(f"{path.relative_to(ROOT)}:{number}: expected '<test> <build> [plusargs]'")
            tests.append((fields[0], fields[1], fields[2:]))
            verilator_seed(fields[0], fields[2:])
    names = [name for name, _, _ in tests]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        sys.exit(f"duplicate test names: {' '.join(sorted(duplicates))}")
    return tests


def read_known_issues():
    """Test names listed in README's known-issues section, as `- ``name``: reason`."""
    known = {}
    text = (ROOT / "README.md").read_text()
    section = re.search(r"^## Known issues\n(.*?)(?=^## |\Z)", text, re.S | re.M)
    if not section:
        sys.exit("README.md has no '## Known issues' section")
    for match in re.finditer(r"^- `([\w.-]+)`: (.+)$", section.group(1), re.M):
        known[match.group(1)] = match.group(2)
    return known


def build(builds, build_dir, jobs, make_vars):
    targets = [f"sim-{b}" for b in sorted(builds)]
    failed = set()
    settings = [f"BUILD={build_dir}", f"JOBS={jobs}"] + make_vars
    result = subprocess.run(["make", "-k", f"-j{max(1, jobs // 2)}"] + settings + targets,
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        # a build whose target is still out of date failed, even where an older binary remains
        for b in builds:
            query = subprocess.run(["make", "-q"] + settings + [f"{build_dir}/sim/{b}/sim"],
                                   cwd=ROOT, capture_output=True, text=True)
            if query.returncode != 0:
                failed.add(b)
        print(result.stdout[-4000:], result.stderr[-4000:], sep="\n")
    return failed


def verilator_seed(name, plusargs):
    """The +verilator+seed to add, or None where the test gives its own.

    Under Verilator the testbench's $urandom(seed) reseeds only the shared generator. The test
    sequence and the processes it forks draw from their own, seeded by +verilator+seed, so a test
    with +seed=N also runs with +verilator+seed+N. Seed 0 would make Verilator seed from the system.
    """
    if any(arg.startswith("+verilator+seed+") for arg in plusargs):
        return None
    seed = "1"
    for arg in plusargs:
        if arg.startswith("+seed="):
            seed = arg[len("+seed="):]
            if not seed.isdigit() or int(seed) == 0:
                sys.exit(f"{name}: +seed must be a positive decimal number, not '{seed}'")
            seed = str(int(seed))
    return seed


def run_one(name, build_name, plusargs, build_dir, coverage=False, limit_s=TEST_TIMEOUT_S):
    log_dir = ROOT / build_dir / "tests"
    log_dir.mkdir(parents=True, exist_ok=True)
    log = log_dir / f"{name}.log"
    seed = verilator_seed(name, plusargs)
    cmd = [str(ROOT / build_dir / "sim" / build_name / "sim"), "+verilator+rand+reset+2"]
    if seed:
        cmd.append(f"+verilator+seed+{seed}")
    cmd += plusargs
    if coverage:
        data = ROOT / build_dir / "coverage" / f"{name}.dat"
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{data}")
    start = time.monotonic()
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=limit_s)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as err:
        output = (err.stdout or b"").decode(errors="replace") if isinstance(err.stdout, bytes) else (err.stdout or "")
        output += f"\nwall-clock limit of {limit_s} s reached\n"
        code = None
    elapsed = time.monotonic() - start
    log.write_text(" ".join(cmd) + "\n" + output)
    passed = code == 0 and re.search(r"^TEST PASSED", output, re.M) is not None
    if re.search(r"^TEST FAILED", output, re.M) or re.search(r"%Error|Assertion failed", output):
        passed = False
    reason = ""
    if not passed:
        failed_line = re.search(r"^(TEST FAILED.*|%Error.*|.*Assertion failed.*)$", output, re.M)
        if code is None:
            reason = "time-out"
        elif failed_line:
            reason = failed_line.group(1)[:160]
        else:
            reason = f"exit code {code}, no TEST PASSED line"
    return name, passed, reason, elapsed, " ".join(cmd)


def regress_tests(tests, seeds, scale):
    """Each random top-level test at scale times its length, once per seed."""
    runs = []
    for name, build_name, plusargs in tests:
        kind = next((a[len("+test="):] for a in plusargs if a.startswith("+test=")), "")
        if build_name == "tb" and kind in REGRESS_SEEDS_ONLY:
            kept = [a for a in plusargs if not a.startswith(("+seed=", "+verilator+seed+"))]
            for seed in range(1, min(seeds, REGRESS_SEEDS_ONLY[kind]) + 1):
                runs.append((f"{name}_s{seed}", build_name, kept + [f"+seed={seed}"]))
            continue
        if build_name != "tb" or kind not in REGRESS_TESTS:
            continue
        length = REGRESS_TESTS[kind]
        kept = []
        for arg in plusargs:
            if arg.startswith("+requests="):
                length = int(arg[len("+requests="):])
            elif not arg.startswith(("+seed=", "+verilator+seed+")):
                kept.append(arg)
        for seed in range(1, seeds + 1):
            runs.append((f"{name}_x{scale}_s{seed}", build_name,
                         kept + [f"+seed={seed}", f"+requests={length * scale}"]))
    # seed by seed, so that a run stopped early has covered every test at the first seeds
    runs.sort(key=lambda run: int(run[0].rsplit("_s", 1)[1]))
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--tests", default="*")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one data file per test")
    parser.add_argument("--regress", action="store_true",
                        help="random top-level tests at --scale times their length over --seeds seeds")
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--scale", type=int, default=10)
    args = parser.parse_args()

    patterns = args.tests.split()
    tests = [t for t in read_tests() if any(fnmatch.fnmatch(t[0], g) for g in patterns)]
    known = read_known_issues()
    limit_s = TEST_TIMEOUT_S
    if args.regress:
        tests = regress_tests(tests, args.seeds, args.scale)
        limit_s = TEST_TIMEOUT_S * args.scale
    if not tests:
        print(f"no test matches '{args.tests}'")
        return 1

    make_vars = ["COVERAGE=1"] if args.coverage else []
    broken = build({b for _, b, _ in tests}, args.build, args.jobs, make_vars)
    results = []
    runnable = []
    for name, build_name, plusargs in tests:
        if build_name in broken:
            results.append((name, False, f"build {build_name} failed", 0.0, ""))
        else:
            runnable.append((name, build_name, plusargs))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, n, b, p, args.build, args.coverage, limit_s)
                   for n, b, p in runnable]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    if args.regress:
        # every run with its seed and the command that repeats it; known issues count as failures
        failed = 0
        for name, ok, reason, elapsed, cmd in sorted(results):
            seed = name.rsplit("_s", 1)[1]
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL':5s} {name:44s} seed {seed:>3s} {elapsed:8.1f} s  {reason}")
            print(f"      {cmd}")
        print(f"{len(results) - failed} passed, {failed} failed")
        return 1 if failed else 0

    passed = failed = known_failed = 0
    for name, ok, reason, elapsed, _ in sorted(results):
        if ok:
            passed += 1
            note = " (listed as a known issue, now passes)" if name in known else ""
            print(f"PASS        {name:40s} {elapsed:7.1f} s{note}")
        elif name in known:
            known_failed += 1
            print(f"KNOWN-FAIL  {name:40s} {elapsed:7.1f} s  {reason}")
        else:
            failed += 1
            print(f"FAIL        {name:40s} {elapsed:7.1f} s  {reason}")
    print(f"known failures (README, Known issues): {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
