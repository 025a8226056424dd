#!/usr/bin/env python3
"""Apply mutants from mutants.tsv to copies of the committed repository and run each row's test."""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
WALL_LIMIT_S = 1800


def test_units():
    """Test name to (build, unit folder) from every tests.txt."""
    units = {}
    for path in sorted(ROOT.glob("dv/*/*/tests.txt")) + [ROOT / "dv/tb/tests.txt"]:
        for line in path.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 2:
                units[fields[0]] = (fields[1], path.parent.name)
    return units


def copy_repo(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(dest)], input=archive.stdout, check=True)


def locate(lines, number, old):
    """Index of the mutated line: the recorded number first, then a unique match of the old text."""
    # white space is compared folded, so a reformatted line is still found
    old = " ".join(old.split())
    if 0 < number <= len(lines) and " ".join(lines[number - 1].split()) == old:
        return number - 1, ""
    hits = [i for i, text in enumerate(lines) if " ".join(text.split()) == old]
    if len(hits) == 1:
        return hits[0], ""
    return None, "line gone" if not hits else f"old text on {len(hits)} lines"


def run_test(copy, test):
    """Run one test in a copy with the project's runner; returns (kind, reason)."""
    cmd = ["make", "--no-print-directory", "test", f"TESTS={test}", "BUILD=build", "JOBS=1"]
    try:
        result = subprocess.run(cmd, cwd=copy, capture_output=True, text=True, timeout=WALL_LIMIT_S)
    except subprocess.TimeoutExpired:
        return "time-out", f"wall-clock limit of {WALL_LIMIT_S} s"
    output = result.stdout + result.stderr
    if re.search(rf"^FAIL\s+{re.escape(test)}\s.*build \S+ failed", output, re.M):
        return "no build", "build failed"
    if re.search(rf"^PASS\s+{re.escape(test)}\s", output, re.M) and result.returncode == 0:
        return "pass", ""
    log = copy / "build/tests" / f"{test}.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if "wall-clock limit" in text:
        return "time-out", "runner wall-clock limit"
    check = re.search(r"^(TEST FAILED.*|.*Assertion failed.*)$", text, re.M)
    if check:
        return "fail", check.group(1).strip()[:100]
    failed = re.search(rf"^FAIL\s+{re.escape(test)}\s+\S+ s\s+(.*)$", output, re.M)
    return "other", (failed.group(1) if failed else output.strip().splitlines()[-1])[:100]


def run_row(row, work):
    mutant_id, file, number, _, old, new, test = row[:7]
    copy = work / mutant_id
    copy_repo(copy)
    path = copy / file
    lines = path.read_text().splitlines(keepends=True)
    index, problem = locate(lines, int(number), old)
    if index is None:
        shutil.rmtree(copy)
        return f"not applied: {problem}"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    start = time.monotonic()
    # later tests in the test column were added for survivors of the earlier ones
    passed = []
    for test in test.split(","):
        kind, reason = run_test(copy, test)
        if kind != "pass":
            break
        passed.append(test)
    elapsed = time.monotonic() - start
    (work / "logs").mkdir(exist_ok=True)
    log = copy / "build/tests" / f"{test}.log"
    if log.exists():
        shutil.copy(log, work / "logs" / f"{mutant_id}.log")
    shutil.rmtree(copy)
    print(f"{mutant_id} {test} {kind} {elapsed:.0f} s {reason}", flush=True)
    return {
        "fail": f"killed by {test}{' after ' + ', '.join(passed) + ' passed' if passed else ''}: {reason}",
        "pass": "survived",
        "no build": "no build",
        "time-out": f"not killed, {reason}",
        "other": f"not killed, {reason}",
    }[kind]


def baseline(tests, units, work, jobs):
    """Tests that pass on the unmutated copy."""
    copy = work / "base"
    copy_repo(copy)
    builds = sorted({f"sim-{units[t][0]}" for t in tests})
    subprocess.run(["make", "--no-print-directory", f"-j{jobs}", "-k", "BUILD=build"] + builds,
                   cwd=copy, capture_output=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        kinds = dict(zip(tests, pool.map(lambda t: run_test(copy, t)[0], tests)))
    for test, kind in sorted(kinds.items()):
        print(f"baseline {test} {kind}", flush=True)
    return {t for t, k in kinds.items() if k == "pass"}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--units", required=True, help="unit folders whose rows run, space separated")
    parser.add_argument("ids", nargs="*", help="rows to run, all when empty")
    args = parser.parse_args()
    work = pathlib.Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    units = test_units()
    joined = set(args.units.split())

    table = TABLE.read_text().splitlines()
    rows = {}
    for number, line in enumerate(table):
        fields = line.split("\t")
        if re.match(r"M\d+$", fields[0]) and (not args.ids or fields[0] in args.ids):
            if len(fields) != 8 or not all(t in units for t in fields[6].split(",")):
                sys.exit(f"mutants.tsv: row {fields[0]} is malformed or names an unknown test")
            rows[number] = fields

    results = {}
    run = {}
    for number, fields in rows.items():
        unit = units[fields[6].split(",")[0]][1]
        if fields[7].startswith(("equivalent", "waived")):
            results[number] = fields[7]
            continue
        if unit in joined:
            run[number] = fields
        else:
            results[number] = f"pending: joins when the {unit} unit tests pass"

    start = time.monotonic()
    # the baseline runs beside the rows; a row counts only if its tests pass without the mutant
    tests = sorted({t for f in run.values() for t in f[6].split(",")})
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as base_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = base_pool.submit(baseline, tests, units, work, args.jobs)
        futures = {number: pool.submit(run_row, fields, work) for number, fields in run.items()}
        passing = base.result()
        for number, future in futures.items():
            result = future.result()
            if set(run[number][6].split(",")) <= passing:
                results[number] = result
            else:
                results[number] = f"not run: {run[number][6]} fails without the mutant"

    for number, result in results.items():
        table[number] = "\t".join(rows[number][:7] + [result])
    TABLE.write_text("\n".join(table) + "\n")

    counts = {}
    for result in results.values():
        key = result.split(":")[0].split(",")[0]
        key = "killed" if key.startswith("killed") else key
        counts[key] = counts.get(key, 0) + 1
    summary = ", ".join(f"{n} {k}" for k, n in sorted(counts.items()))
    print(f"mutants: {summary} ({time.monotonic() - start:.0f} s)")

    # a survivor listed in README's known issues is reported but does not fail the run
    readme = (ROOT / "README.md").read_text()
    section = re.search(r"^## Known issues\n(.*?)(?=^## |\Z)", readme, re.S | re.M)
    known = set(re.findall(r"^- `(M\d+)`: ", section.group(1), re.M)) if section else set()
    bad = [rows[n][0] for n, r in results.items()
           if r.split(":")[0].split(",")[0].split(" ")[0] not in {"killed", "pending", "equivalent", "waived"}]
    for mutant in bad:
        print(f"{mutant}: {'known issue' if mutant in known else 'not killed'}")
    return 1 if set(bad) - known else 0


if __name__ == "__main__":
    sys.exit(main())
