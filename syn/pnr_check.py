"""Pass or fail a finished layout from the flow's metrics: routed with no DRC violation and
no negative setup or hold slack at any corner."""

import json
import sys
from pathlib import Path


def main() -> int:
    logs = Path(sys.argv[1])
    metrics = {}
    for name in ("5_2_route.json", "6_report.json"):
        path = logs / name
        if not path.exists():
            print(f"FAIL: {path.name} missing, the layout did not finish")
            return 1
        metrics.update(json.loads(path.read_text()))

    checks = [
        ("detailedroute__route__drc_errors", lambda v: v == 0, "router DRC violations"),
        ("finish__timing__setup__ws", lambda v: v >= 0, "worst setup slack (ps)"),
        ("finish__timing__hold__ws", lambda v: v >= 0, "worst hold slack (ps)"),
    ]
    checks += [
        (key, lambda v: v >= 0, "worst slack (ps)")
        for key in sorted(metrics)
        if key.startswith("finish__timing__") and "__ws__corner" in key
    ]

    failed = False
    for key, good, what in checks:
        if key not in metrics:
            print(f"FAIL: metric {key} missing")
            failed = True
            continue
        verdict = "pass" if good(metrics[key]) else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{verdict}: {what}: {key} = {metrics[key]}")
    print("layout FAILED" if failed else "layout passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
