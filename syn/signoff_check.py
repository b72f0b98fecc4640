"""Checks the layout results of make pnr against the sign-off rules."""

import json
import sys
from pathlib import Path

RULES = [
    ("5_2_route.json", "detailedroute__route__drc_errors", lambda value: value == 0, "router DRC errors"),
    ("6_report.json", "finish__timing__setup__ws", lambda value: value >= 0, "worst setup slack"),
    ("6_report.json", "finish__timing__hold__ws", lambda value: value >= 0, "worst hold slack"),
]


def main():
    log_dir = Path(sys.argv[1])
    failed = 0
    for file_name, key, accept, label in RULES:
        path = log_dir / file_name
        try:
            value = json.loads(path.read_text())[key]
        except (OSError, ValueError, KeyError) as error:
            print(f"{label}: cannot read {key} from {path} ({error})")
            failed += 1
            continue
        ok = accept(value)
        failed += not ok
        print(f"{label}: {value} ({'pass' if ok else 'FAIL'})")
    print(f"{len(RULES) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
