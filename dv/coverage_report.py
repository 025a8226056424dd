#!/usr/bin/env python3
"""Merge the coverage data files of make coverage and report the RTL lines and the cover points.

A line of rtl/ counts when a line or branch coverage point of Verilator spans it, and it is hit when
one of those points was reached. Lines between `ifndef SYNTHESIS and its `endif are assertion code
and are left out. Fails when the data cannot be read, when the line or branch figure is below its
target, or when a cover point of the testbench was not hit.
"""

import argparse
import collections
import functools
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_FILE = "dv/tb/bhm_tb_cover.sv"


def parse(path):
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"{path}:{number}: unreadable coverage line")
        keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        points.append((keys, int(match.group(2))))
    if not points:
        sys.exit(f"{path}: no coverage points")
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


@functools.lru_cache(maxsize=None)
def assertion_ranges(path):
    """Line ranges of `ifndef SYNTHESIS blocks, which hold the assertions of a module."""
    ranges = []
    depth = 0
    start = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith(("`ifdef", "`ifndef")):
            depth += 1
            if start is None and text.split()[:2] == ["`ifndef", "SYNTHESIS"]:
                start, start_depth = number, depth
        elif text.startswith("`endif"):
            if start is not None and depth == start_depth:
                ranges.append((start, number))
                start = None
            depth -= 1
    return ranges


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    args = parser.parse_args()

    cov_dir = ROOT / args.build / "coverage"
    data = sorted(p for p in cov_dir.glob("*.dat") if p.name != "merged.dat")
    if not data:
        sys.exit(f"no coverage data in {cov_dir}")
    merged = cov_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
                   check=True, cwd=ROOT)
    subprocess.run(["verilator_coverage", "--annotate", str(cov_dir / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, cwd=ROOT,
                   stdout=subprocess.DEVNULL)
    points = parse(merged)

    out = []
    logs = {p.stem for p in (ROOT / args.build / "tests").glob("*.log")}
    missing = sorted(logs - {p.stem for p in data})
    out.append(f"{len(data)} coverage data files merged: {' '.join(p.stem for p in data)}")
    if missing:
        out.append(f"tests without a data file (failed before writing it): {' '.join(missing)}")

    # rtl lines
    spans = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    branch_missed = collections.defaultdict(list)
    branch_places = collections.Counter()
    for keys, count in points:
        name = keys.get("f", "")
        if not name.startswith("rtl/") or keys.get("t") not in ("line", "branch"):
            continue
        excluded = assertion_ranges(ROOT / name)
        lines = line_set(keys.get("S", keys.get("l", "")))
        lines = {n for n in lines if not any(low <= n <= high for low, high in excluded)}
        for n in lines:
            spans[name][n] = max(spans[name].get(n, 0), count)
        if keys["t"] == "branch" and lines:
            branches[name][0] += count > 0
            branches[name][1] += 1
            arm = (name, int(keys.get("l") or min(lines)), keys.get("o", ""))
            branch_places[arm] += 1
            if count == 0:
                branch_missed[arm].append(keys.get("h", "?"))
    if not spans:
        sys.exit("no line coverage of rtl/ in the data")

    out.append("")
    out.append(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    total_hit = total_lines = 0
    unhit = []
    for name in sorted(spans):
        hit = sum(1 for c in spans[name].values() if c > 0)
        lines = len(spans[name])
        total_hit += hit
        total_lines += lines
        b_hit, b_all = branches[name]
        b_pct = f"{100.0 * b_hit / b_all:6.1f}" if b_all else "     -"
        out.append(f"{name:28s} {hit:6d}/{lines:<6d} {100.0 * hit / lines:6.1f} "
                   f"{b_hit:6d}/{b_all:<6d} {b_pct}")
        unhit += [f"{name}:{n}" for n, c in sorted(spans[name].items()) if c == 0]
    line_pct = 100.0 * total_hit / total_lines
    b_hit = sum(v[0] for v in branches.values())
    b_all = sum(v[1] for v in branches.values())
    branch_pct = 100.0 * b_hit / b_all if b_all else 0.0
    out.append(f"{'total':28s} {total_hit:6d}/{total_lines:<6d} {line_pct:6.1f} "
               f"{b_hit:6d}/{b_all:<6d} {branch_pct:6.1f}")
    out.append("")
    out.append("excluded as assertion code (`ifndef SYNTHESIS):")
    for name in sorted(spans):
        ranges = ", ".join(f"{low}-{high}" for low, high in assertion_ranges(ROOT / name))
        if ranges:
            out.append(f"  {name}: {ranges}")

    # cover points of the testbench
    bins = [(keys.get("h", ""), count) for keys, count in points
            if keys.get("t") == "covergroup" and keys.get("f", "").endswith(COVER_FILE)]
    out.append("")
    cover_missed = [name for name, count in sorted(bins) if count == 0]
    out.append(f"cover points: {len(bins) - len(cover_missed)} of {len(bins)} hit")
    for name in cover_missed:
        out.append(f"  not hit: {name}")

    out.append("")
    out.append(f"rtl lines not reached: {len(unhit)}")
    out += [f"  {u}" for u in unhit]

    # one row per branch arm, with the number of instances that did not take it, of all that
    # hold the arm, and the instances themselves
    out.append("")
    out.append(f"rtl branch points not reached: {sum(len(v) for v in branch_missed.values())}")
    for arm, places in sorted(branch_missed.items()):
        name, where, comment = arm
        out.append(f"  {name}:{where} {comment} ({len(places)} of {branch_places[arm]}): "
                   f"{' '.join(sorted(places))}")

    report = cov_dir / "report.txt"
    report.write_text("\n".join(out) + "\n")
    print("\n".join(line for line in out if not line.startswith("  rtl/")))
    print(f"full report with every line not reached: {report}")
    print(f"annotated source: {cov_dir / 'annotated'}")

    status = 0
    if not bins:
        print(f"no cover points of {COVER_FILE} in the data")
        status = 1
    if line_pct < LINE_TARGET:
        print(f"rtl line coverage {line_pct:.1f}% is below the target of {LINE_TARGET:.0f}%")
        status = 1
    if branch_pct < BRANCH_TARGET:
        print(f"rtl branch coverage {branch_pct:.1f}% is below the target of {BRANCH_TARGET:.0f}%")
        status = 1
    if cover_missed:
        print(f"{len(cover_missed)} cover points not hit")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
