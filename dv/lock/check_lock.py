"""Compare a lock monitor testbench log with the bit-exact model.

Usage: check_lock.py CASE_FILE LOG_FILE
       check_lock.py --model CASE_FILE

The model (``dv/model/sgn_lock.py``) replays the logged inputs in cycle
order: every report that entered the queue, LOCK and LPROF_CMD writes, the
cross-correlation settings and clears, snooped writes, mode array changes,
the stall clears that the logged stall level and ``LOCK_STALL`` give, the
holds of the sequencer and the strict peeks. The design must then give, bit
for bit:

* every action in the order the sequencer took it;
* every edge, in order;
* every register-array entry, as the sequence of values each channel's
  entry took;
* every nonzero stall loss map, in order;
* the final ``LOCK_DROP``, with each count of a report drop falling within
  80 cycles of a report (that report is then left out of the model), and
  each count during a hold taken as an action drop;
* every strict peek. A peek made while reports flow must show one of the
  channel's reports that may be the last one processed, and the channel's
  carrier rate.

Timing is left free wherever the specification leaves it free: the log
confirms that every input the model applies between two reports came when
the reports it must not overlap were ``quiet`` cycles old (see
``lock_cases.py``).

The register-array changes must also come in the order of the reports
that make them, and edges and actions in order with them (see
``check_entry_order`` and ``check_order``).

``expect`` lines of the case are checked on the design's outputs. With
``--model`` the case file is replayed through the model alone, with the
testbench's timing, and the ``expect`` lines are checked on the model's
outputs, which checks the stimulus and the model against the intent of the
case.
"""

import bisect
from dataclasses import dataclass, field
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))

import sgn_lock as lock  # noqa: E402
from sgn_tlp import Report, wrap  # noqa: E402

MIN_GAP = 80
DROP_WINDOW = 80
STALL_MARGIN = 2
SHOW = 8
RATE_WINDOW = 8
KINDS = {name: kind for kind, name in enumerate(lock.ACT_NAMES)}


@dataclass
class Log:
    widths: list = None
    reports: list = field(default_factory=list)  # (cycle, Report)
    inputs: list = field(default_factory=list)  # (cycle, kind, payload)
    stall: list = field(default_factory=list)  # (cycle, level)
    limits: list = field(default_factory=list)  # (cycle, value)
    holds: list = field(default_factory=list)  # (cycle, level)
    actions: list = field(default_factory=list)
    action_cycles: list = field(default_factory=list)
    edges: list = field(default_factory=list)
    edge_cycles: list = field(default_factory=list)
    stall_losses: list = field(default_factory=list)
    drops: list = field(default_factory=list)  # (cycle, value)
    entries: dict = field(default_factory=dict)  # ch -> [Entry]
    entry_cycles: dict = field(default_factory=dict)
    peek_requests: list = field(default_factory=list)  # (cycle, ch, strict)
    peek_answers: list = field(default_factory=list)  # (cycle, Peek)
    tb_result: tuple = None
    quiet: int = 20000


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL: %s" % message)
        return ok


def read_quiet(case_path):
    quiet = 20000
    with open(case_path) as source:
        for line in source:
            parts = line.split()
            if parts[:2] == ["option", "quiet"]:
                quiet = int(parts[2])
    return quiet


def read_log(path):
    log = Log()
    for ch in range(lock.NUM_CHANNELS):
        log.entries[ch] = [lock.Entry()]
        log.entry_cycles[ch] = [-1]
    with open(path) as source:
        for number, line in enumerate(source, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            try:
                if kind == "H":
                    log.widths = [int(value) for value in parts[1:]]
                    continue
                if kind == "END":
                    log.tb_result = (int(parts[1]), int(parts[2]))
                    continue
                cycle = int(parts[1])
                if kind == "R":
                    log.reports.append((cycle, Report.unpack(
                        int(parts[2], 16))))
                elif kind == "C":
                    log.inputs.append((cycle, "cfg", (
                        int(parts[2]),
                        lock.LockCfg.unpack(int(parts[3], 16)))))
                elif kind == "F":
                    log.inputs.append((cycle, "prof", (
                        int(parts[2]),
                        lock.LockProf.unpack(int(parts[3], 16)))))
                elif kind == "X":
                    log.inputs.append((cycle, "xc",
                                       lock.XcCfg.unpack(int(parts[2], 16))))
                elif kind == "Y":
                    log.inputs.append((cycle, "xc_clear", int(parts[2], 16)))
                elif kind == "SC":
                    log.inputs.append((cycle, "snoop_cfg", (
                        int(parts[2]), int(parts[3]), int(parts[4]),
                        int(parts[5], 16))))
                elif kind == "SA":
                    log.inputs.append((cycle, "snoop_arm", (
                        int(parts[2]), wrap(int(parts[3], 16), 32),
                        int(parts[4]), int(parts[5]))))
                elif kind == "SU":
                    log.inputs.append((cycle, "snoop_upd", (
                        int(parts[2]), wrap(int(parts[3], 16), 32))))
                elif kind == "L":
                    log.inputs.append((cycle, "loop", int(parts[2])))
                elif kind == "M":
                    log.inputs.append((cycle, "mode", (int(parts[2]),
                                       lock.Entry.unpack(int(parts[3], 16)))))
                elif kind == "T":
                    log.stall.append((cycle, int(parts[2])))
                elif kind == "TL":
                    log.limits.append((cycle, int(parts[2])))
                elif kind == "RH":
                    log.holds.append((cycle, int(parts[2])))
                elif kind == "A":
                    log.actions.append(lock.Action.unpack(int(parts[2], 16)))
                    log.action_cycles.append(cycle)
                elif kind == "E":
                    log.edges.append(lock.Edge.unpack(int(parts[2], 16)))
                    log.edge_cycles.append(cycle)
                elif kind == "Z":
                    log.stall_losses.append(int(parts[2], 16))
                elif kind == "D":
                    log.drops.append((cycle, int(parts[2])))
                elif kind == "G":
                    log.entries[int(parts[2])].append(
                        lock.Entry.unpack(int(parts[3], 16)))
                    log.entry_cycles[int(parts[2])].append(cycle)
                elif kind == "PQ":
                    log.peek_requests.append((cycle, int(parts[2]),
                                              int(parts[3])))
                elif kind == "PA":
                    log.peek_answers.append((cycle, lock.Peek.unpack(
                        int(parts[2], 16))))
                else:
                    raise ValueError("unknown line kind %s" % kind)
            except (ValueError, IndexError) as error:
                raise ValueError("%s line %d: %s (%s)" %
                                 (path, number, error, line.strip()))
    return log


# CASE FILE ALONE
def simulate_case(case_path):
    """The log the testbench would write for the case's inputs, with its
    timing (peeks answered at once), and no outputs."""
    log = Log()
    cycle = 4
    last_rep = -MIN_GAP
    stall_bg_end = None
    xc = lock.XcCfg()
    mode = [lock.Entry()] * lock.NUM_CHANNELS
    with open(case_path) as source:
        for line in source:
            parts = line.split()
            if not parts or parts[0] in ("case", "option", "expect", "#"):
                continue
            kind = parts[0]
            if stall_bg_end is not None and cycle >= stall_bg_end:
                log.stall.append((stall_bg_end, 0))
                stall_bg_end = None
            if kind == "rep":
                cycle = max(cycle, last_rep + max(int(parts[1]), MIN_GAP))
                log.reports.append((cycle, Report.unpack(int(parts[2], 16))))
                last_rep = cycle
            elif kind == "wait":
                cycle += int(parts[1]) - 1
            elif kind == "cfg":
                log.inputs.append((cycle, "cfg", (int(parts[1]),
                                   lock.LockCfg.unpack(int(parts[2], 16)))))
            elif kind == "prof":
                log.inputs.append((cycle, "prof", (int(parts[1]),
                                   lock.LockProf.unpack(int(parts[2], 16)))))
            elif kind == "xc":
                value = lock.XcCfg.unpack(int(parts[1], 16))
                if value != xc:
                    log.inputs.append((cycle, "xc", value))
                    xc = value
                if int(parts[2], 16):
                    log.inputs.append((cycle, "xc_clear", int(parts[2], 16)))
            elif kind == "scfg":
                log.inputs.append((cycle, "snoop_cfg", (
                    int(parts[1]), int(parts[2]), int(parts[3]),
                    int(parts[4], 16))))
            elif kind == "sarm":
                log.inputs.append((cycle, "snoop_arm", (
                    int(parts[1]), wrap(int(parts[2], 16), 32),
                    int(parts[3]), int(parts[4]))))
            elif kind == "supd":
                log.inputs.append((cycle, "snoop_upd", (
                    int(parts[1]), wrap(int(parts[2], 16), 32))))
            elif kind == "loop":
                log.inputs.append((cycle, "loop", int(parts[1])))
            elif kind == "mode":
                ch = int(parts[1])
                value = lock.Entry.unpack(int(parts[2], 16))
                if value != mode[ch]:
                    log.inputs.append((cycle, "mode", (ch, value)))
                    mode[ch] = value
            elif kind == "stall":
                length = int(parts[1])
                log.stall.append((cycle, 1))
                log.stall.append((cycle + length, 0))
                cycle += length
            elif kind == "stall_bg":
                log.stall.append((cycle + 1, 1))
                stall_bg_end = cycle + 1 + int(parts[1])
            elif kind == "limit":
                log.limits.append((cycle, int(parts[1])))
            elif kind == "hold":
                log.holds.append((cycle, 1))
            elif kind == "release":
                log.holds.append((cycle, 0))
            elif kind == "peek":
                log.peek_requests.append((cycle, int(parts[1]), 1))
            elif kind == "ready":
                pass
            else:
                raise ValueError("unknown case line: %s" % line.strip())
            cycle += 1
    if stall_bg_end is not None:
        log.stall.append((stall_bg_end, 0))
    log.stall.sort()
    return log


# STALLS, HOLDS AND DROPS
def stall_clears(tally, log):
    """Cycles at which the stall level has been high for LOCK_STALL
    cycles."""
    events = sorted([(cycle, "T", level) for cycle, level in log.stall] +
                    [(cycle, "L", value) for cycle, value in log.limits],
                    key=lambda item: (item[0], item[1]))
    limit = 0
    high_since = None
    limit_at_rise = 0
    clears = []
    for cycle, kind, value in events:
        if kind == "L":
            if high_since is not None and value != limit:
                tally.check(False, "LOCK_STALL changed at cycle %d during a "
                            "stall" % cycle)
            limit = value
            continue
        if value and high_since is None:
            high_since = cycle
            limit_at_rise = limit
        elif not value and high_since is not None:
            length = cycle - high_since
            if limit_at_rise:
                if abs(length - limit_at_rise) <= STALL_MARGIN:
                    tally.check(False, "stall of %d cycles at cycle %d is too "
                                "close to LOCK_STALL %d" %
                                (length, high_since, limit_at_rise))
                elif length > limit_at_rise:
                    clears.append(high_since + limit_at_rise)
            high_since = None
    if high_since is not None and limit_at_rise:
        tally.check(False, "the log ends during a stall")
    return clears


def hold_windows(log):
    windows = []
    start = None
    for cycle, level in log.holds:
        if level and start is None:
            start = cycle
        elif not level and start is not None:
            windows.append((start, cycle))
            start = None
    if start is not None:
        windows.append((start, float("inf")))
    return windows


def attribute_drops(tally, log, windows):
    """Split the LOCK_DROP counts into report drops (the indices of the
    reports dropped) and action drops."""
    dropped = set()
    action_drops = 0
    previous = 0
    cycles = [cycle for cycle, _ in log.reports]
    for cycle, value in log.drops:
        added = value - previous
        previous = value
        if added <= 0:
            tally.check(False, "LOCK_DROP went from %d to %d at cycle %d" %
                        (value - added, value, cycle))
            continue
        if any(start <= cycle <= end for start, end in windows):
            action_drops += added
            continue
        index = None
        for position in range(len(cycles) - 1, -1, -1):
            if cycles[position] <= cycle:
                index = position
                break
        if (index is None or cycle - cycles[index] > DROP_WINDOW or
                index in dropped or added != 1):
            tally.check(False, "LOCK_DROP count at cycle %d is no report "
                        "drop within %d cycles of a report" %
                        (cycle, DROP_WINDOW))
            continue
        dropped.add(index)
    return dropped, action_drops


# QUIET RULES
def check_quiet(tally, log, clears, windows, quiet):
    """Every input the model applies between reports came when the reports
    it must not overlap were ``quiet`` cycles old."""
    events = []
    for cycle, report in log.reports:
        events.append((cycle, 0, "report", report.ch))
    for cycle, kind, payload in log.inputs:
        events.append((cycle, 1, kind, payload))
    for cycle in clears:
        events.append((cycle, 1, "stall_clear", None))
    for start, end in windows:
        events.append((start, 1, "hold", None))
        if end != float("inf"):
            events.append((end, 1, "release", None))
    for cycle, ch, strict in log.peek_requests:
        if strict:
            events.append((cycle, 1, "peek", ch))
    events.sort(key=lambda item: (item[0], item[1]))
    last_any = None
    last_ch = {}
    rates = [0] * lock.NUM_CHANNELS
    table = set()
    rate_cycle = {}
    bad = []
    previous_report = None
    for cycle, _, kind, payload in events:
        if kind == "report":
            if previous_report is not None and cycle - previous_report < \
                    MIN_GAP:
                bad.append("reports %d cycles apart at cycle %d" %
                           (cycle - previous_report, cycle))
            previous_report = cycle
            last_any = cycle
            last_ch[payload] = cycle
            continue

        def channel_quiet(ch):
            return ch not in last_ch or cycle - last_ch[ch] >= quiet

        all_quiet = last_any is None or cycle - last_any >= quiet
        if kind in ("prof", "xc", "xc_clear", "stall_clear", "hold",
                    "release"):
            ok = all_quiet
        elif kind in ("cfg", "mode", "snoop_cfg"):
            ok = channel_quiet(payload[0])
        elif kind == "loop":
            ok = channel_quiet(payload)
        elif kind in ("snoop_arm", "snoop_upd"):
            ch, rate = payload[0], payload[1]
            ok = True
            if kind == "snoop_arm":
                ok = channel_quiet(ch)
            if rate != rates[ch]:
                ok = ok and (all_quiet if ch in table else channel_quiet(ch))
                rates[ch] = rate
                rate_cycle[ch] = cycle
        elif kind == "peek":
            ok = channel_quiet(payload) and \
                cycle - rate_cycle.get(payload, -quiet) > RATE_WINDOW
        else:
            ok = True
        if kind == "xc":
            table = {entry.ch for band in payload.entries for entry in band
                     if entry.valid}
        if not ok:
            bad.append("%s at cycle %d" % (kind, cycle))
    for message in bad[:SHOW]:
        print("FAIL: not at a quiet point: %s" % message)
    tally.check(not bad, "%d inputs not at a quiet point (quiet %d cycles)" %
                (len(bad), quiet))


# MODEL
def model_inputs(log, dropped, clears, windows):
    inputs = []
    for index, (cycle, report) in enumerate(log.reports):
        inputs.append((cycle, "report_drop" if index in dropped else
                       "report", report))
    inputs += log.inputs
    for cycle in clears:
        inputs.append((cycle, "stall_clear", None))
    for start, end in windows:
        inputs.append((start, "act_hold", True))
        if end != float("inf"):
            inputs.append((end, "act_hold", False))
    for cycle, ch, strict in log.peek_requests:
        if strict:
            inputs.append((cycle, "peek", ch))
    return inputs


def describe_report(result):
    report, _ = result
    return "ch %d tag %d epoch %d" % (report.ch, report.tag, report.epoch)


def compare_list(tally, name, expected, seen, show=str):
    equal = sum(1 for want, got in zip(expected, seen) if want == got)
    shown = 0
    for index, (want, got) in enumerate(zip(expected, seen)):
        if want != got and shown < SHOW:
            print("FAIL: %s %d: model %s, design %s" % (name, index,
                                                         show(want),
                                                         show(got)))
            shown += 1
    tally.passed += equal
    tally.failed += min(len(expected), len(seen)) - equal
    if len(expected) != len(seen):
        tally.failed += 1
        print("FAIL: %d %s from the model, %d from the design" %
              (len(expected), name, len(seen)))
        extra = expected[len(seen):] if len(expected) > len(seen) else \
            seen[len(expected):]
        for item in extra[:SHOW]:
            print("      %s %s" % ("missing" if len(expected) > len(seen)
                                   else "extra", show(item)))
    print("check: %d of %d %s equal to the model" % (equal, len(expected),
                                                     name))


def compare_entries(tally, expected, log):
    equal = 0
    total = 0
    shown = 0
    for ch in range(lock.NUM_CHANNELS):
        want = expected[ch]
        got = log.entries[ch]
        total += 1
        if want == got:
            equal += 1
            continue
        first = next((n for n, (a, b) in enumerate(zip(want, got))
                      if a != b), min(len(want), len(got)))
        if shown < SHOW:
            print("FAIL: register array ch %d differs at change %d of %d "
                  "(model) / %d (design): model %s, design %s" % (
                      ch, first, len(want) - 1, len(got) - 1,
                      want[first] if first < len(want) else "-",
                      got[first] if first < len(got) else "-"))
            shown += 1
    tally.passed += equal
    tally.failed += total - equal
    print("check: %d of %d register-array entry sequences equal to the "
          "model" % (equal, total))


def clean_answers(reports):
    """For each prefix of a channel's reports, the (tag, epoch, idx) of the
    last report with skip clear under the tag of the prefix's last report,
    or None."""
    answers = []
    last = None
    for position, report in enumerate(reports):
        if position and report.tag != reports[position - 1].tag:
            last = None
        if not report.flags & lock.SKIP_MASK:
            last = (report.tag, report.epoch, report.idx)
        answers.append(last)
    return answers


def check_entry_order(tally, log, replay, dropped):
    """Register-array changes leave in the order of the reports that make
    them, each after its report arrived."""
    sent = [cycle for index, (cycle, _) in enumerate(log.reports)
            if index not in dropped]
    changes = []
    for ch in range(lock.NUM_CHANNELS):
        if replay.entries[ch] != log.entries[ch]:
            continue
        changes += list(zip(replay.entry_keys[ch][1:],
                            log.entry_cycles[ch][1:],
                            [ch] * (len(log.entry_cycles[ch]) - 1)))
    changes.sort()
    bad = []
    for (key, cycle, ch), (next_key, next_cycle, next_ch) in zip(
            changes, changes[1:]):
        if next_cycle < cycle or (next_key != key and next_cycle == cycle):
            bad.append("ch %d at cycle %d (report %s) and ch %d at cycle %d "
                       "(report %s)" % (ch, cycle, key, next_ch, next_cycle,
                                        next_key))
    for key, cycle, ch in changes:
        if key == int(key) and cycle <= sent[int(key)]:
            bad.append("ch %d at cycle %d, before its report arrived at %d" %
                       (ch, cycle, sent[int(key)]))
    for message in bad[:SHOW]:
        print("FAIL: register array out of order: %s" % message)
    tally.check(not bad, "%d register-array changes out of report order" %
                len(bad))


def check_order(tally, log, replay):
    """Edges and actions against the register-array writes of their own
    channel: an edge of report n comes after the entry changes of the
    channel's earlier reports and no later than the first change from
    report n on; an action comes after the changes of earlier reports."""
    late = []
    for kind, items, keys, cycles in (
            ("edge", replay.edges, replay.edge_keys, log.edge_cycles),
            ("action", replay.actions, replay.action_keys,
             log.action_cycles)):
        for item, key, cycle in zip(items, keys, cycles):
            ch = item.ch
            if replay.entries[ch] != log.entries[ch]:
                continue
            changes = list(zip(replay.entry_keys[ch],
                               log.entry_cycles[ch]))[1:]
            lower = max([when for at, when in changes if at < key],
                        default=-1)
            upper = min([when for at, when in changes if at >= key],
                        default=float("inf"))
            if not lower < cycle or (kind == "edge" and cycle > upper):
                late.append("%s %s at cycle %d, expected after %d%s" % (
                    kind, item, cycle, lower, "" if kind == "action" else
                    " and by %s" % upper))
    for message in late[:SHOW]:
        print("FAIL: out of order: %s" % message)
    tally.check(not late, "%d edges and actions out of order with the "
                "register array" % len(late))


def check_peeks(tally, log, replay, dropped, quiet):
    requests = log.peek_requests
    answers = log.peek_answers
    if not tally.check(len(answers) == len(requests),
                       "%d peek requests, %d answers" % (len(requests),
                                                         len(answers))):
        return
    dropped_channels = {log.reports[index][1].ch for index in dropped}
    sent = {}
    for when, report in log.reports:
        sent.setdefault(report.ch, []).append((when, report))
    prefixes = {ch: clean_answers([report for _, report in items])
                for ch, items in sent.items()}
    times = {ch: [when for when, _ in items] for ch, items in sent.items()}
    rates = {}
    for when, kind, payload in sorted(log.inputs, key=lambda item: item[0]):
        if kind in ("snoop_arm", "snoop_upd"):
            rates.setdefault(payload[0], []).append((when, payload[1]))
    strict_index = 0
    equal = 0
    for (cycle, ch, strict), (_, answer) in zip(requests, answers):
        if strict:
            want = replay.peeks[strict_index]
            strict_index += 1
            if ch in dropped_channels:
                continue
            same = want.valid == answer.valid and \
                want.carr_rate == answer.carr_rate
            if want.valid:
                same = same and (want.tag, want.epoch, want.idx, want.sync,
                                 want.period_m1) == \
                    (answer.tag, answer.epoch, answer.idx, answer.sync,
                     answer.period_m1)
                same = same and (not want.sync or want.phase == answer.phase)
            if tally.check(same, "strict peek of ch %d at cycle %d: model "
                           "%s, design %s" % (ch, cycle, want, answer)):
                equal += 1
            continue
        if ch in dropped_channels:
            continue
        # Any report of the channel from the last one that is surely
        # processed up to the request may be the last one processed.
        before = bisect.bisect_left(times.get(ch, []), cycle)
        settled = bisect.bisect_right(times.get(ch, []), cycle - quiet)
        allowed = set(prefixes[ch][max(0, settled - 1):before]) \
            if ch in prefixes else set()
        if settled == 0:
            allowed.add(None)
        seen = (answer.tag, answer.epoch, answer.idx) if answer.valid \
            else None
        ok = seen in allowed
        rate_set = {0}
        for when, rate in rates.get(ch, []):
            if when <= cycle - RATE_WINDOW:
                rate_set = {rate}
            elif when <= cycle + RATE_WINDOW:
                rate_set.add(rate)
        ok = ok and answer.carr_rate in rate_set
        if tally.check(ok, "peek of ch %d at cycle %d answered %s, not the "
                       "last clean report of the channel" % (ch, cycle,
                                                             answer)):
            equal += 1
    print("check: %d of %d peeks as expected" % (equal, len(requests)))


# EXPECTATIONS
@dataclass
class Outputs:
    actions: list
    edges: list
    final: dict
    stall_losses: list
    drop_count: int
    report_drops: int
    report_counts: dict


def check_expects(tally, case_path, outputs, model_only=False):
    with open(case_path) as source:
        lines = [line.split()[1:] for line in source
                 if line.startswith("expect ")]
    for args in lines:
        kind = args[0]
        values = args[1:]
        text = " ".join(args)
        if kind == "entry_tag":
            ch, tag = int(values[0]), int(values[1])
            tally.check(outputs.final[ch].tag == tag,
                        "%s: entry %s" % (text, outputs.final[ch]))
        elif kind in ("count", "action", "no_action", "side"):
            ch = int(values[0])
            action_kind = KINDS[values[1]] if kind != "side" else \
                lock.ACT_SIDE_PEAK
            own = [action for action in outputs.actions
                   if action.ch == ch and action.kind == action_kind]
            if kind == "count":
                low, high = int(values[2]), int(values[3])
                tally.check(low <= len(own) <= high,
                            "%s: %d actions" % (text, len(own)))
            elif kind == "action":
                tally.check(any(action.arg == int(values[2])
                                for action in own),
                            "%s: none among %d" % (text, len(own)))
            elif kind == "no_action":
                tally.check(not own, "%s: %d, first %s" % (
                    text, len(own), own[0] if own else ""))
            else:
                direction = int(values[1])
                tally.check(own and all(action.arg == direction
                                        for action in own),
                            "%s: directions %s" % (
                                text, sorted({a.arg for a in own})))
        elif kind == "flags":
            ch, mask, value = int(values[0]), int(values[1], 16), \
                int(values[2], 16)
            tally.check(outputs.final[ch].flags & mask == value,
                        "%s: entry %s" % (text, outputs.final[ch]))
        elif kind in ("edge", "no_edge"):
            ch = int(values[0])
            own = [edge.epoch for edge in outputs.edges if edge.ch == ch]
            if kind == "no_edge":
                tally.check(not own, "%s: edges at %s" % (text, own[:4]))
            else:
                modulus, residue = int(values[1]), int(values[2])
                tally.check(own and all(epoch % modulus == residue
                                        for epoch in own),
                            "%s: edges at %s" % (text, own[:4]))
        elif kind == "pair":
            ch, first, second = int(values[0]), KINDS[values[1]], \
                KINDS[values[2]]
            own = [action for action in outputs.actions if action.ch == ch]
            found = any(a.kind == first and b.kind == second and
                        a.epoch == b.epoch
                        for a, b in zip(own, own[1:]))
            tally.check(found, "%s: no such pair among %d actions" %
                        (text, len(own)))
        elif kind == "edges":
            ch, low, high = (int(value) for value in values)
            count = sum(1 for edge in outputs.edges if edge.ch == ch)
            tally.check(low <= count <= high, "%s: %d edges" % (text, count))
        elif kind == "sec":
            ch, length, base, offset = (int(value) for value in values)
            own = [edge.epoch for edge in outputs.edges if edge.ch == ch]
            sets = [action for action in outputs.actions if action.ch == ch
                    and action.kind == lock.ACT_SEC_SET]
            tally.check(own and all((epoch + base) % length == 0
                                    for epoch in own),
                        "%s: edges at %s" % (text, own[:4]))
            if offset:
                tally.check(sets and all(action.arg == (action.epoch + 2 +
                                                        base) % length
                                         for action in sets),
                            "%s: SEC_SET %s" % (text, [str(a) for a in
                                                       sets[:2]]))
            else:
                tally.check(not sets, "%s: SEC_SET %s" % (
                    text, [str(a) for a in sets[:2]]))
        elif kind == "cn0":
            ch, low, high = (int(value) for value in values)
            entry = outputs.final[ch]
            tally.check(entry.cn0_valid and low <= entry.cn0 <= high,
                        "%s: entry %s" % (text, entry))
        elif kind == "xcorr":
            weak, strong, first, last = (int(value) for value in values)
            own = [action for action in outputs.actions if action.ch == weak
                   and action.kind == lock.ACT_XCORR]
            tally.check(own and own[0].arg == strong and
                        first <= own[0].epoch <= last,
                        "%s: %s" % (text, own[0] if own else "no XCORR"))
        elif kind == "stall_loss":
            number, mask = int(values[0]), int(values[1], 16)
            seen = outputs.stall_losses
            tally.check(len(seen) >= number and seen[number - 1] == mask,
                        "%s: %s" % (text, ["%x" % value for value in seen]))
        elif kind == "count_stall_loss":
            tally.check(len(outputs.stall_losses) == int(values[0]),
                        "%s: %d" % (text, len(outputs.stall_losses)))
        elif kind == "drops":
            tally.check(int(values[0]) <= outputs.drop_count <=
                        int(values[1]), "%s: %d" % (text,
                                                   outputs.drop_count))
        elif kind == "report_drops" and model_only:
            print("expect %s: not checked on the model, which drops no "
                  "report" % text)
        elif kind == "report_drops":
            tally.check(outputs.report_drops >= int(values[0]),
                        "%s: %d" % (text, outputs.report_drops))
        elif kind == "reports":
            ch = int(values[0])
            tally.check(outputs.report_counts.get(ch, 0) >= int(values[1]),
                        "%s: %d" % (text, outputs.report_counts.get(ch, 0)))
        else:
            tally.check(False, "unknown expect line: %s" % text)


def report_counts(log, dropped):
    counts = {}
    for index, (_, report) in enumerate(log.reports):
        if index not in dropped:
            counts[report.ch] = counts.get(report.ch, 0) + 1
    return counts


def summary(replay):
    kinds = {}
    for action in replay.actions:
        kinds[lock.ACT_NAMES[action.kind]] = \
            kinds.get(lock.ACT_NAMES[action.kind], 0) + 1
    syncs = sum(1 for _, result in replay.results
                if result.bit_sync or result.sec_found is not None)
    estimates = sum(1 for _, result in replay.results if result.estimate)
    bits = sum(1 for _, result in replay.results if result.bit is not None)
    print("model: %d reports, %d dropped, actions %s, %d dropped, %d edges, "
          "%d syncs, %d estimates, %d bit events, %d stall clears" % (
              len(replay.results), replay.report_drops, kinds,
              len(replay.dropped_actions), len(replay.edges), syncs,
              estimates, bits, len(replay.stall_losses)))


def run_model_only(case_path):
    tally = Tally()
    log = simulate_case(case_path)
    quiet = read_quiet(case_path)
    clears = stall_clears(tally, log)
    windows = hold_windows(log)
    check_quiet(tally, log, clears, windows, quiet)
    replay = lock.replay(model_inputs(log, set(), clears, windows))
    summary(replay)
    final = {ch: entries[-1] for ch, entries in replay.entries.items()}
    check_expects(tally, case_path, Outputs(
        actions=replay.actions, edges=replay.edges, final=final,
        stall_losses=replay.stall_losses, drop_count=replay.drop_count,
        report_drops=0, report_counts=report_counts(log, set())),
        model_only=True)
    return tally


def run_check(case_path, log_path):
    tally = Tally()
    log = read_log(log_path)
    want = [lock.REPORT_W, lock.LockCfg.width(), lock.LockProf.width(),
            lock.XcCfg.width(), lock.Action.width(), lock.Edge.width(),
            lock.Peek.width(), lock.Entry.width()]
    if not tally.check(log.widths == want, "struct widths %s, model has %s" %
                       (log.widths, want)):
        return tally
    quiet = read_quiet(case_path)
    clears = stall_clears(tally, log)
    windows = hold_windows(log)
    dropped, action_drops = attribute_drops(tally, log, windows)
    check_quiet(tally, log, clears, windows, quiet)
    replay = lock.replay(model_inputs(log, dropped, clears, windows))
    summary(replay)
    print("design: %d reports, %d report drops, %d action drops, %d peeks" %
          (len(log.reports), len(dropped), action_drops,
           len(log.peek_requests)))

    compare_list(tally, "actions", replay.actions, log.actions)
    compare_list(tally, "edges", replay.edges, log.edges)
    compare_list(tally, "stall loss maps", replay.stall_losses,
                 log.stall_losses, show=lambda value: "%015x" % value)
    compare_entries(tally, replay.entries, log)
    check_entry_order(tally, log, replay, dropped)
    if replay.edges == log.edges and replay.actions == log.actions:
        check_order(tally, log, replay)
    final_drops = log.drops[-1][1] if log.drops else 0
    tally.check(final_drops == replay.drop_count,
                "LOCK_DROP %d, model %d (%d report drops, %d action drops)" %
                (final_drops, replay.drop_count, replay.report_drops,
                 len(replay.dropped_actions)))
    tally.check(action_drops == len(replay.dropped_actions),
                "%d action drops counted during holds, model %d" %
                (action_drops, len(replay.dropped_actions)))
    check_peeks(tally, log, replay, dropped, quiet)

    final = {ch: entries[-1] for ch, entries in log.entries.items()}
    check_expects(tally, case_path, Outputs(
        actions=log.actions, edges=log.edges, final=final,
        stall_losses=log.stall_losses, drop_count=final_drops,
        report_drops=len(dropped), report_counts=report_counts(log,
                                                               dropped)))
    if log.tb_result is None:
        tally.check(False, "the testbench log has no END line")
    else:
        tally.passed += log.tb_result[0]
        tally.failed += log.tb_result[1]
        if log.tb_result[1]:
            print("FAIL: %d testbench checks failed" % log.tb_result[1])
    return tally


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--model":
        tally = run_model_only(sys.argv[2])
    elif len(sys.argv) == 3:
        tally = run_check(sys.argv[1], sys.argv[2])
    else:
        sys.exit("usage: check_lock.py CASE_FILE LOG_FILE | --model CASE_FILE")
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    sys.exit(1 if tally.failed else 0)


if __name__ == "__main__":
    main()
