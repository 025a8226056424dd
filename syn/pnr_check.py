"""Pass or fail a finished layout: every net routed, no router DRC violation, and no negative
setup or hold slack at the slow and the fast corner. A missing file, line or corner fails."""

import json
import math
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NO_PATH = 1e29


def read_signoff(path: Path) -> dict:
    figures = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] == "routed":
            figures["routed"] = fields[1]
        elif len(fields) == 4 and fields[0] in ("setup", "hold"):
            figures[tuple(fields[:3])] = float(fields[3])
        else:
            raise ValueError(f"unexpected line in {path.name}: {line!r}")
    return figures


def main() -> int:
    if len(sys.argv) != 3:
        print("usage: pnr_check.py <flow log folder> <flow report folder>")
        return 1
    logs, reports = Path(sys.argv[1]), Path(sys.argv[2])
    failed = False

    def verdict(good: bool, text: str) -> None:
        nonlocal failed
        failed |= not good
        print(f"{'pass' if good else 'FAIL'}: {text}")

    metrics = {}
    for path in (logs / "5_2_route.json", logs / "6_report.json"):
        if not path.exists():
            print(f"FAIL: {path.name} missing, the layout did not finish")
            return 1
        metrics.update(json.loads(path.read_text()))

    key = "detailedroute__route__drc_errors"
    if key in metrics:
        verdict(metrics[key] == 0, f"router DRC violations: {metrics[key]}")
    else:
        verdict(False, f"metric {key} missing")

    signoff_path = reports / "bhm_signoff.txt"
    if not signoff_path.exists():
        print(f"FAIL: {signoff_path.name} missing, the sign-off step did not run")
        return 1
    route_time = (logs / "5_2_route.json").stat().st_mtime
    if min(signoff_path.stat().st_mtime, (logs / "6_report.json").stat().st_mtime) < route_time:
        print("FAIL: the final report is older than the routing, the last layout did not finish")
        return 1
    try:
        signoff = read_signoff(signoff_path)
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1

    verdict(signoff.get("routed") == "1", f"every net routed: {signoff.get('routed', 'missing')}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            for figure in ("ws", "tns", "input_ws", "output_ws"):
                value = signoff.get((check, corner, figure))
                name = f"{check} {figure} at {corner} (ps)"
                if value is None:
                    verdict(False, f"{name} missing")
                elif figure == "tns":
                    verdict(value >= 0, f"{name}: {value:.1f}")
                elif math.isnan(value) or value >= NO_PATH:
                    verdict(False, f"{name}: no constrained path")
                else:
                    verdict(value >= 0, f"{name}: {value:.1f}")

    print("layout FAILED" if failed else "layout passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
