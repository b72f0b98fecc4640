"""Checks the layout results of make pnr against the sign-off rules."""

import json
import math
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

CORNERS = (("WC", "slow"), ("BC", "fast"))

# The final database is read again, because the flow stops on an unrouted net
# but records no count of them.
UNROUTED_TCL = """
read_db {odb}
set signal 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {{
  if {{ [$net getSigType] in {{POWER GROUND}} }} {{
    continue
  }}
  if {{ [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 }} {{
    continue
  }}
  incr signal
  if {{ [$net getWire] == "NULL" }} {{
    incr unrouted
    puts "unrouted net [$net getName]"
  }}
}}
puts "signal nets $signal unrouted $unrouted"
"""


def read_metric(log_dir, file_name, key):
    path = log_dir / file_name
    try:
        value = json.loads(path.read_text())[key]
    except (OSError, ValueError, KeyError) as error:
        raise ValueError(f"cannot read {key} from {path} ({error})") from None
    if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
        raise ValueError(f"{key} in {path} is {value!r}, not a finite number")
    return value


def check_drc(log_dir):
    errors = read_metric(log_dir, "5_2_route.json", "detailedroute__route__drc_errors")
    return f"{errors}", errors == 0


def check_unrouted(log_dir):
    parts = log_dir.parts
    if "logs" not in parts:
        raise ValueError(f"{log_dir} is not a flow log folder")
    index = len(parts) - 1 - parts[::-1].index("logs")
    odb = Path(*parts[:index], "results", *parts[index + 1:]) / "6_final.odb"
    if not odb.is_file():
        raise ValueError(f"no final database at {odb}")
    if shutil.which("openroad") is None:
        raise ValueError("openroad is not on PATH")
    with tempfile.NamedTemporaryFile("w", suffix=".tcl") as script:
        script.write(UNROUTED_TCL.format(odb=odb))
        script.flush()
        run = subprocess.run(["openroad", "-no_splash", "-exit", script.name],
                             capture_output=True, text=True, timeout=3600, check=False)
    found = re.findall(r"^signal nets (\d+) unrouted (\d+)$", run.stdout, re.MULTILINE)
    if run.returncode != 0 or len(found) != 1:
        raise ValueError(f"openroad could not count the routed nets of {odb}: "
                         f"{(run.stdout + run.stderr).strip()[-300:]}")
    signal, unrouted = (int(count) for count in found[0])
    if signal == 0:
        raise ValueError(f"{odb} has no signal net")
    return f"{unrouted} of {signal} signal nets", unrouted == 0


def corners_loaded(log_dir):
    # The finish stage logs one read_liberty command per corner and library.
    path = log_dir / "6_report.log"
    try:
        text = path.read_text()
    except OSError as error:
        raise ValueError(f"cannot read {path} ({error})") from None
    return set(re.findall(r"^read_liberty -corner (\S+) ", text, re.MULTILINE)), path


def check_slack(log_dir, check, corner):
    # This ORFS version writes one worst slack per check, taken over every
    # corner of the finish stage, and no figure per corner. A corner meets
    # the check if the finish stage timed it and the worst of all corners is
    # not negative.
    key = f"finish__timing__{check}__ws"
    slack = read_metric(log_dir, "6_report.json", key)
    loaded, path = corners_loaded(log_dir)
    if corner not in loaded:
        raise ValueError(f"{path} shows no liberty read for corner {corner}"
                         f" (corners read: {' '.join(sorted(loaded)) or 'none'})")
    return f"at least {slack} ps ({key}, the worst of {' and '.join(sorted(loaded))})", slack >= 0


def main():
    if len(sys.argv) != 2:
        print("usage: signoff_check.py LOG_DIR")
        return 1
    log_dir = Path(sys.argv[1]).resolve()
    checks = [
        ("router DRC errors", lambda: check_drc(log_dir)),
        ("unrouted nets", lambda: check_unrouted(log_dir)),
    ]
    for corner, speed in CORNERS:
        for check in ("setup", "hold"):
            checks.append((f"worst {check} slack at {corner} ({speed})",
                           lambda check=check, corner=corner: check_slack(log_dir, check, corner)))
    failed = 0
    for label, run in checks:
        try:
            value, ok = run()
        except (ValueError, OSError, subprocess.SubprocessError) as error:
            print(f"{label}: {error} (FAIL)")
            failed += 1
            continue
        failed += not ok
        print(f"{label}: {value} ({'pass' if ok else 'FAIL'})")
    print(f"{len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
