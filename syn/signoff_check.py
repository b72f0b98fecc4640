"""Checks the layout results of make pnr against the sign-off rules."""

import functools
import json
import math
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

CORNERS = (("WC", "slow"), ("BC", "fast"))

# Each clock with the ports that can carry it and its period in ps
CLOCKS = {"clk": (("i_clk", "i_rd_clk"), 2715), "fe_clk": (("i_fe_clk", "i_wr_clk"), 16292)}

# The timer keeps a period as a single-precision float, so 16292 ps reads back
# as 16292.001 ps.
PERIOD_TOLERANCE = 0.01

# A port delay must be in the one-line form that write_sdc gives it. Any other
# command is refused, apart from those below, which set no port delay. The
# clocks are taken from the timer instead.
PORT_DELAY = re.compile(r"set_(input|output)_delay (-?[\d.]+) -clock \[get_clocks \{(\w+)\}\] "
                        r"-(min|max) -add_delay -reference_pin \[get_pins \{[^\s{}]+\}\] "
                        r"\[get_ports \{([^\s{}]+)\}\]")
OTHER_COMMANDS = ("current_design", "create_clock", "set_propagated_clock")

# The port budgets of syn/constraint.sdc as fractions of a period, by direction.
# A maximum delay is taken from the period of the port's clock, a minimum delay
# from the clk period on either clock, so that the hold credited to an input
# equals the hold to which the output that drives it is held.
MAX_BUDGETS = {"input": 0.30, "output": 0.30}
MIN_BUDGETS = {"input": 0.05, "output": -0.05}
DELAY_TOLERANCE = 0.01

# The only exceptions syn/constraint.sdc sets are between the two clocks, a
# one clk period bound without clock latency and a cut hold check.
CLOCK_MAX_DELAY = re.compile(r"set_max_delay -ignore_clock_latency -from \[get_clocks \{(\w+)\}\] "
                             r"-to \[get_clocks \{(\w+)\}\] ([\d.]+)")
CLOCK_FALSE_HOLD = re.compile(r"set_false_path -hold -from \[get_clocks \{(\w+)\}\] "
                              r"-to \[get_clocks \{(\w+)\}\]")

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

CONSTRAINTS_TCL = """
read_db {odb}
read_sdc {sdc}
foreach clock [all_clocks] {{
  set sources {{}}
  foreach source [get_property $clock sources] {{
    lappend sources [get_full_name $source]
  }}
  puts "clock [get_name $clock] [get_property $clock period] [lsort $sources]"
}}
foreach port [all_inputs] {{
  puts "input [get_full_name $port]"
}}
foreach port [all_outputs] {{
  puts "output [get_full_name $port]"
}}
puts "constraints read"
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


def results_file(log_dir, name):
    parts = log_dir.parts
    if "logs" not in parts:
        raise ValueError(f"{log_dir} is not a flow log folder")
    index = len(parts) - 1 - parts[::-1].index("logs")
    path = Path(*parts[:index], "results", *parts[index + 1:]) / name
    if not path.is_file():
        raise ValueError(f"no {name} at {path}")
    return path


def tail(output):
    return " ".join(output.split())[-300:]


def run_openroad(script_text, task):
    if shutil.which("openroad") is None:
        raise ValueError("openroad is not on PATH")
    with tempfile.NamedTemporaryFile("w", suffix=".tcl") as script:
        script.write(script_text)
        script.flush()
        run = subprocess.run(["openroad", "-no_splash", "-exit", script.name],
                             capture_output=True, text=True, timeout=3600, check=False)
    if run.returncode != 0:
        raise ValueError(f"openroad could not {task}: {tail(run.stdout + run.stderr)}")
    return run.stdout


def check_unrouted(log_dir):
    odb = results_file(log_dir, "6_final.odb")
    output = run_openroad(UNROUTED_TCL.format(odb=odb), f"count the routed nets of {odb}")
    found = re.findall(r"^signal nets (\d+) unrouted (\d+)$", output, re.MULTILINE)
    if len(found) != 1:
        raise ValueError(f"openroad gave no net count for {odb}: {tail(output)}")
    signal, unrouted = (int(count) for count in found[0])
    if signal == 0:
        raise ValueError(f"{odb} has no signal net")
    return f"{unrouted} of {signal} signal nets", unrouted == 0


@functools.lru_cache
def read_constraints(log_dir):
    sdc = results_file(log_dir, "6_final.sdc")
    delays = {}
    for line in sdc.read_text().replace("\\\n", " ").splitlines():
        line = " ".join(line.split())
        if not line or line.startswith("#"):
            continue
        match = PORT_DELAY.fullmatch(line)
        if match:
            direction, value, clock, bound, port = match.groups()
            delays.setdefault((direction, bound, port), []).append((clock, float(value)))
            continue
        max_delay = CLOCK_MAX_DELAY.fullmatch(line)
        match = max_delay or CLOCK_FALSE_HOLD.fullmatch(line)
        if match:
            crossing = {match.group(1), match.group(2)} == set(CLOCKS)
            if max_delay and abs(float(max_delay.group(3)) - CLOCKS["clk"][1]) > PERIOD_TOLERANCE:
                crossing = False
            if not crossing:
                raise ValueError(f"timing exception '{line[:100]}' in {sdc} is not one of the clock crossing")
        elif line.split()[0] not in OTHER_COMMANDS:
            raise ValueError(f"cannot read '{line[:100]}' in {sdc}")

    odb = results_file(log_dir, "6_final.odb")
    output = run_openroad(CONSTRAINTS_TCL.format(odb=odb, sdc=sdc), f"read {sdc} on {odb}")
    if not re.search(r"^constraints read$", output, re.MULTILINE):
        raise ValueError(f"openroad did not finish reading {sdc}: {tail(output)}")

    # The timer drops a command on a missing clock or port with only a warning.
    warnings = re.findall(r"^\[WARNING.*$", output, re.MULTILINE)
    if warnings:
        raise ValueError(f"openroad warned while reading {sdc}: {warnings[0]}")
    found = re.findall(r"^clock (\S+) (\S+)(.*)$", output, re.MULTILINE)
    clocks = {name: (float(period), sources.split()) for name, period, sources in found}
    inputs = re.findall(r"^input (\S+)$", output, re.MULTILINE)
    outputs = re.findall(r"^output (\S+)$", output, re.MULTILINE)
    return clocks, inputs, outputs, delays


def expected_delay(direction, bound, port, clocks):
    # The sample clock owns the FIFO write side and the front-end inputs.
    sample = "fe_clk" in clocks and (
        (direction == "input" and (port.startswith("i_fe_") or port.startswith("i_wr_")))
        or (direction == "output" and port.startswith("o_wr_")))
    clock = "fe_clk" if sample else "clk"
    if bound == "min":
        return clock, MIN_BUDGETS[direction] * CLOCKS["clk"][1]
    return clock, MAX_BUDGETS[direction] * CLOCKS[clock][1]


def describe_clocks(clocks):
    return ", ".join(f"{name} {period:.3f} ps on {' '.join(ports) or 'no port'}"
                     for name, (period, ports) in sorted(clocks.items())) or "none"


def check_clocks(log_dir):
    clocks, inputs, _, _ = read_constraints(log_dir)
    expected = {}
    for name, (ports, period) in CLOCKS.items():
        present = sorted(port for port in ports if port in inputs)
        if present:
            expected[name] = (period, present)
    if not expected:
        raise ValueError("the design has none of the clock ports")
    ok = clocks.keys() == expected.keys() and all(
        abs(clocks[name][0] - period) < PERIOD_TOLERANCE and sorted(clocks[name][1]) == ports
        for name, (period, ports) in expected.items())
    if ok:
        return describe_clocks(clocks), True
    return f"{describe_clocks(clocks)}, where the rule asks for {describe_clocks(expected)}", False


def check_port_delays(log_dir):
    clocks, inputs, outputs, delays = read_constraints(log_dir)
    clock_ports = {port for ports, _ in CLOCKS.values() for port in ports}
    data_inputs = [port for port in inputs if port not in clock_ports]
    missing = []
    for direction, ports in (("input", data_inputs), ("output", outputs)):
        for port in ports:
            for bound in ("min", "max"):
                clock, value = expected_delay(direction, bound, port, clocks)
                found = delays.get((direction, bound, port), [])
                if len(found) != 1 or found[0][0] != clock or abs(found[0][1] - value) > DELAY_TOLERANCE:
                    given = " ".join(f"{name} {delay}" for name, delay in found) or "none"
                    missing.append(f"-{bound} {direction} delay on {port} ({given},"
                                   f" the budget is {clock} {value:.2f})")
    if missing:
        more = f" and {len(missing) - 3} more" if len(missing) > 3 else ""
        return f"no budget {', '.join(missing[:3])}{more}", False
    return f"-min and -max on {len(data_inputs)} inputs and {len(outputs)} outputs", True


@functools.lru_cache
def report_text(log_dir):
    path = log_dir / "6_report.log"
    try:
        return path.read_text(), path
    except OSError as error:
        raise ValueError(f"cannot read {path} ({error})") from None


def report_lines(log_dir, pattern):
    text, path = report_text(log_dir)
    return re.findall(pattern, text, re.MULTILINE), path


def check_libraries(log_dir):
    # Every library read at the slow corner needs its fast twin: the
    # standard cells SS against FF, and a block's _WC model against _BC. The
    # memory macros have a single characterization, read at both corners.
    found, path = report_lines(log_dir, r"^read_liberty -corner (\S+) (\S+)$")
    libraries = {corner: {Path(name).name for c, name in found if c == corner} for corner, _ in CORNERS}
    missing = []
    for name in sorted(libraries["WC"]):
        if "_SS_" in name:
            twin_ok = name.replace("_SS_", "_FF_") in libraries["BC"]
        elif name.endswith("_WC.lib"):
            twin_ok = name[:-len("_WC.lib")] + "_BC.lib" in libraries["BC"]
        else:
            twin_ok = name in libraries["BC"]
        if not twin_ok:
            missing.append(name)
    if not libraries["WC"] or not libraries["BC"]:
        raise ValueError(f"{path} shows no liberty read for one of the corners")
    if missing:
        return f"no fast corner model for {', '.join(missing[:3])}", False
    return f"{len(libraries['WC'])} slow and {len(libraries['BC'])} fast libraries", True


def check_extraction(log_dir):
    found, path = report_lines(log_dir, r"^\[INFO RCX-0045\] Extract (\d+) nets")
    fallback, _ = report_lines(log_dir, r"^Falling back to global route-based estimates")
    if fallback or not found:
        raise ValueError(f"{path} shows no extraction of the routed nets")
    return f"{found[-1]} nets extracted", True


def check_untimed(log_dir):
    found, path = report_lines(log_dir, r"^signoff check_setup (\w+)$")
    if len(found) != 1:
        raise ValueError(f"{path} has no check_setup result from syn/signoff_report.tcl")
    return found[0], found[0] == "clean"


def check_slack(log_dir, check, corner):
    key = f"finish__timing__{check}__ws"
    worst = read_metric(log_dir, "6_report.json", key)
    found, path = report_lines(log_dir, rf"^signoff slack {corner} {check} (\S+)$")
    if len(found) != 1:
        raise ValueError(f"{path} has no {check} slack at {corner} from syn/signoff_report.tcl")
    if found[0] == "none":
        return "no timed path", False
    slack = float(found[0])
    if not math.isfinite(slack):
        raise ValueError(f"{check} slack at {corner} in {path} is {found[0]}")
    return f"{slack} ps (worst of every corner {worst} ps)", slack >= 0 and worst >= 0


def main():
    if len(sys.argv) != 2:
        print("usage: signoff_check.py LOG_DIR")
        return 1
    log_dir = Path(sys.argv[1]).resolve()
    checks = [
        ("router DRC errors", lambda: check_drc(log_dir)),
        ("unrouted nets", lambda: check_unrouted(log_dir)),
        ("clocks", lambda: check_clocks(log_dir)),
        ("port delays", lambda: check_port_delays(log_dir)),
        ("corner libraries", lambda: check_libraries(log_dir)),
        ("parasitics", lambda: check_extraction(log_dir)),
        ("untimed logic", lambda: check_untimed(log_dir)),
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
