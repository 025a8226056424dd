#!/usr/bin/env python3
"""Prove a mutant equivalent to the design with eqy: the original unit as gold, the mutated copy as gate."""

import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys

import run

EQY_LIMIT_S = 3600


def unit_sources(test):
    """RTL files of the build that runs a test, from its build.mk."""
    build = run.test_units()[test][0]
    for path in sorted(run.ROOT.glob("dv/*/*/build.mk")) + [run.ROOT / "dv/tb/build.mk"]:
        text = path.read_text().replace("\\\n", " ")
        variables = dict(re.findall(r"^(\w+)\s*:=\s*(.*)$", text, re.M))
        if f"{build}_SRCS" in variables:
            files = re.sub(r"\$\((\w+)\)", lambda m: variables.get(m.group(1), ""), variables[f"{build}_SRCS"])
            return [f for f in files.split() if f.startswith("rtl/")]
    raise SystemExit(f"no build.mk defines {build}_SRCS")


def prove(row, unmatched, work, jobs=1):
    """Returns (proved, message)."""
    mutant_id, file, number, _, old, new, test = row[:7]
    top = pathlib.Path(file).stem
    base = work / f"eqy_{mutant_id}"
    if base.exists():
        shutil.rmtree(base)
    for side in ("gold", "gate"):
        run.copy_repo(base / side)
    path = base / "gate" / file
    lines = path.read_text().splitlines(keepends=True)
    index, problem = run.locate(lines, int(number), old)
    if index is None:
        return False, f"not applied: {problem}"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))

    sources = unit_sources(test.split(",")[0])
    config = []
    for side in ("gold", "gate"):
        files = " ".join(str(base / side / f) for f in sources)
        config += [f"[{side}]", f"read_slang -DSYNTHESIS --top {top} {files}", f"prep -top {top}", ""]
    config += ["[match *]"] + [f"gold-nomatch {name}" for name in unmatched] + [""]
    # sat first, sby for the partitions that hold a memory
    config += ["[strategy sat]", "use sat", "depth 2", ""]
    config += ["[strategy sby]", "use sby", "depth 2", "engine smtbmc bitwuzla", ""]
    (base / "mutant.eqy").write_text("\n".join(config))
    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", "mutant.eqy"], cwd=base, capture_output=True, text=True,
                                timeout=EQY_LIMIT_S, env={**os.environ, "TMPDIR": "/tmp"})
    except subprocess.TimeoutExpired:
        return False, f"eqy did not finish in {EQY_LIMIT_S} s"
    (base / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    partitions = len(re.findall(r"Proved equivalence of partition", result.stdout))
    if proved:
        shutil.rmtree(base / "gold")
        shutil.rmtree(base / "gate")
        shutil.rmtree(base / "mutant", ignore_errors=True)
        return True, f"{partitions} partitions proved"
    return False, "eqy: " + (result.stdout + result.stderr).strip().splitlines()[-1][:100]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("id")
    parser.add_argument("unmatched", nargs="*", help="gold signals that differ and are left unmatched")
    args = parser.parse_args()
    rows = {line.split("\t")[0]: line.split("\t") for line in run.TABLE.read_text().splitlines()}
    work = pathlib.Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    proved, message = prove(rows[args.id], args.unmatched, work, args.jobs)
    print(f"{args.id} {'equivalent' if proved else 'not proved'}: {message}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
