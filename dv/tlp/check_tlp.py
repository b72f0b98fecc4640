"""Compare a loop processor testbench log with the bit-exact model.

Usage: check_tlp.py CASE_FILE LOG_FILE

The model replays the logged inputs (every dump taken from the queue, LOOP
and PROF commands, snooped ARM and ASSIGN writes, aiding factors, CORR_EN)
in cycle order. Every rate update, loop report and forwarded dump the
design gave must equal the model's, in order, and every logged mode array
entry of a channel that has had a dump must hold its tag and flags.

The ``expect`` lines of the case add checks on the design's own outputs,
taken from the specification rather than from the model:

* ``pullin CH LAST CODE CARR``: FLL, FLL-assisted PLL, PLL in that order, PLL
  by dump LAST, and final errors within CODE chip and CARR cycle;
* ``ontime CH``: no dump of the channel is ``late``, and two closes with no
  ``LOOP`` command between them are exactly one interval apart;
* ``align CH``: every close ends an interval of the settings in force, with
  the edge distance taken as a signed 16-bit value, and the first close after
  a ``LOOP`` command or the start covers only dumps from then on;
* ``realign CH ROUND``: the dump of round ROUND is the first after a
  ``LOOP`` command, the channel stays in PLL mode through it, and its next
  update keeps the carrier rate within ``REALIGN_RATE`` of the last one;
* ``mode CH FIRST LAST MODE``: every report of rounds FIRST to LAST shows
  MODE;
* ``step CH ROUND FROM TO``: the first close from round ROUND on switches
  the mode from FROM to TO;
* ``lowered CH PROFILE``: a ``PROF_CMD`` to the channel's profile set
  ``LCNT`` at or below the count the channel had reached (in the model);
* ``close_period CH FIRST LAST L EDGE``: in rounds FIRST to LAST every close
  of the channel ends an interval of L epochs from EDGE (the epoch distance
  taken as a signed 16-bit value), and at most one such interval ends
  without a close.

A round is the channel's epoch count since its ARM, from the ``J`` lines.
"""

from dataclasses import dataclass, field, fields
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

import sgn_tlp as tlp  # noqa: E402

NUM_CHANNELS = tlp.NUM_CHANNELS
SHOW = 8
MIN_CLOSES = 10
REALIGN_RATE = 350  # 2^-32 cycle per sample, about 5 Hz


@dataclass
class Log:
    inputs: list = field(default_factory=list)
    updates: list = field(default_factory=list)
    reports: list = field(default_factory=list)
    forwards: list = field(default_factory=list)
    locks: list = field(default_factory=list)
    errors: dict = field(default_factory=dict)  # ch -> [(epoch, code, carr)]
    bursts: list = field(default_factory=list)
    tb_result: tuple = None


def read_log(path):
    log = Log()
    with open(path) as source:
        for number, line in enumerate(source, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            try:
                if kind == "H":
                    widths = [int(value) for value in parts[1:]]
                    want = [tlp.DUMP_W, tlp.UPD_W, tlp.REP_W, 27, 207,
                            tlp.LOCK_W]
                    if widths != want:
                        raise ValueError("struct widths %s, model has %s" %
                                         (widths, want))
                    continue
                if kind == "J":
                    ch, epoch, count = (int(value) for value in parts[1:4])
                    log.errors.setdefault(ch, []).append(
                        (epoch, count, float(parts[4]), float(parts[5])))
                    continue
                if kind == "T":
                    log.bursts.append(tuple(int(value) for value in parts[1:]))
                    continue
                if kind == "END":
                    log.tb_result = (int(parts[1]), int(parts[2]))
                    continue
                cycle = int(parts[1])
                if kind == "P":
                    log.inputs.append((cycle, "dump",
                                       tlp.Dump.unpack(int(parts[2], 16))))
                elif kind == "R":
                    log.reports.append(tlp.Report.unpack(int(parts[2], 16)))
                elif kind == "U":
                    log.updates.append(tlp.Update.unpack(int(parts[2], 16)))
                elif kind == "W":
                    log.forwards.append(tlp.Dump.unpack(int(parts[2], 16)))
                elif kind == "L":
                    log.inputs.append((cycle, "loop", (
                        int(parts[2]), tlp.LoopCfg.unpack(int(parts[3], 16)))))
                elif kind == "D":
                    value = int(parts[2], 16)
                    log.inputs.append((cycle, "edge", (
                        (value >> 24) & 0x3F, (value >> 16) & 0xFF,
                        value & 0xFFFF)))
                elif kind == "F":
                    log.inputs.append((cycle, "prof", (
                        int(parts[2]), tlp.Profile.unpack(int(parts[3], 16)))))
                elif kind == "A":
                    log.inputs.append((cycle, "arm", (
                        int(parts[2]), int(parts[3], 16), int(parts[4], 16))))
                elif kind == "C":
                    log.inputs.append((cycle, "cfg", (int(parts[2]),
                                                      int(parts[3]))))
                elif kind == "G":
                    log.inputs.append((cycle, "aid", (int(parts[2], 16),
                                                      int(parts[3], 16))))
                elif kind == "E":
                    log.inputs.append((cycle, "corr_en", int(parts[2], 16)))
                elif kind == "K":
                    value = int(parts[2], 16)
                    entries = [tlp.LockEntry.unpack(
                        (value >> (25 * ch)) & ((1 << 25) - 1))
                        for ch in range(NUM_CHANNELS)]
                    log.inputs.append((cycle, "lock", None))
                    log.locks.append(entries)
                else:
                    raise ValueError("unknown line kind %s" % kind)
            except (ValueError, IndexError) as error:
                raise ValueError("%s line %d: %s (%s)" %
                                 (path, number, error, line.strip()))
    return log


def read_expects(path):
    expects = []
    with open(path) as source:
        for line in source:
            parts = line.split()
            if parts and parts[0] == "expect":
                expects.append(parts[1:])
    return expects


def differences(expected, seen):
    names = [item.name for item in fields(expected)]
    return ", ".join("%s %s/%s" % (name, getattr(expected, name),
                                   getattr(seen, name))
                     for name in names
                     if getattr(expected, name) != getattr(seen, name))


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


def compare_stream(tally, name, expected, seen):
    shown = 0
    equal = 0
    for index, (want, got) in enumerate(zip(expected, seen)):
        if want == got:
            equal += 1
            continue
        if shown < SHOW:
            print("FAIL: %s %d (ch %d epoch %s): model/design %s" % (
                name, index, want.ch, getattr(want, "epoch", "-"),
                differences(want, got)))
        shown += 1
    tally.passed += equal
    tally.failed += min(len(expected), len(seen)) - equal
    if len(expected) != len(seen):
        tally.failed += abs(len(expected) - len(seen))
        print("FAIL: %d %s from the model, %d from the design" %
              (len(expected), name, len(seen)))
    print("check: %d of %d %s equal to the model" %
          (equal, len(expected), name))


def compare_locks(tally, expected, seen, dumped):
    """Entries of channels that have had a dump hold the model's tag and
    flags with C/N0 not valid, and the others are still all zero."""
    equal = 0
    total = 0
    shown = 0
    for index, (want, got) in enumerate(zip(expected, seen)):
        for ch in range(NUM_CHANNELS):
            total += 1
            if ch in dumped[index]:
                ok = (want[ch].tag == got[ch].tag and
                      got[ch].cn0_valid == 0 and
                      want[ch].flags == got[ch].flags)
            else:
                ok = got[ch] == tlp.LockEntry()
            if ok:
                equal += 1
            elif shown < SHOW:
                shown += 1
                print("FAIL: mode array %d ch %d: model tag %d flags %d, "
                      "design tag %d flags %d cn0_valid %d cn0 %d" % (
                          index, ch, want[ch].tag, want[ch].flags,
                          got[ch].tag, got[ch].flags, got[ch].cn0_valid,
                          got[ch].cn0))
    tally.passed += equal
    tally.failed += total - equal
    print("check: %d of %d mode array entries equal to the model" %
          (equal, total))


def check_pullin(tally, log, args):
    ch, last_round = int(args[0]), int(args[1])
    code_tol, carr_tol = float(args[2]), float(args[3])
    modes = [rep.mode for rep in log.reports if rep.ch == ch]
    sequence = [mode for index, mode in enumerate(modes)
                if index == 0 or mode != modes[index - 1]]
    reached = modes.index(tlp.MODE_PLL) if tlp.MODE_PLL in modes else None
    tally.check(sequence == [tlp.MODE_FLL, tlp.MODE_FLL_PLL, tlp.MODE_PLL],
                "ch %d mode sequence %s, expected FLL, FLL-PLL, PLL" %
                (ch, [tlp.MODE_NAMES[mode] for mode in sequence]))
    tally.check(reached is not None and reached <= last_round,
                "ch %d reached PLL at dump %s, limit %d" %
                (ch, reached, last_round))
    _, _, code, carr = log.errors[ch][-1]
    carr_wrapped = carr - round(carr * 2) / 2
    tally.check(abs(code) < code_tol and abs(carr_wrapped) < carr_tol,
                "ch %d final code error %.4f chip (limit %g), carrier "
                "error %.4f cycle modulo a half (limit %g)" %
                (ch, code, code_tol, carr_wrapped, carr_tol))
    print("pullin: ch %d PLL from dump %s, final code error %.4f chip, "
          "carrier %.4f cycle" % (ch, reached, code, carr_wrapped))


@dataclass
class Entry:
    """One dump of a channel as the design handled it."""

    dump: object
    report: object
    cfg: object
    after_loop: bool
    round: int
    update: object = None


def channel_entries(log):
    """Per channel, its dumps in order with the design's report, the loop
    settings in force and the update of each close."""
    rounds = {}
    for ch, values in log.errors.items():
        rounds[ch] = {epoch: count for epoch, count, _, _ in values}
    cfg = [tlp.LoopCfg() for _ in range(NUM_CHANNELS)]
    loop_seen = [False] * NUM_CHANNELS
    dumps = {}
    for _, kind, payload in sorted(log.inputs, key=lambda item: item[0]):
        if kind == "loop":
            cfg[payload[0]] = payload[1]
            loop_seen[payload[0]] = True
        elif kind == "dump":
            ch = payload.ch
            dumps.setdefault(ch, []).append(
                (payload, cfg[ch], loop_seen[ch],
                 rounds.get(ch, {}).get(payload.epoch, -1)))
            loop_seen[ch] = False
    reports = {}
    for report in log.reports:
        reports.setdefault(report.ch, []).append(report)
    updates = {}
    for update in log.updates:
        updates.setdefault(update.ch, []).append(update)
    entries = {}
    for ch, items in dumps.items():
        pending = list(updates.get(ch, []))
        entries[ch] = []
        for (dump, setting, after_loop, number), report in zip(
                items, reports.get(ch, [])):
            entry = Entry(dump=dump, report=report, cfg=setting,
                          after_loop=after_loop, round=number)
            if report.closed and pending:
                entry.update = pending.pop(0)
            entries[ch].append(entry)
    return entries


def epoch_diff(a, b):
    return tlp.wrap(a - b, tlp.EPOCH_W)


def check_ontime(tally, entries, ch):
    late = sum(1 for entry in entries
               if entry.dump.flags >> tlp.FLAG_LATE & 1)
    tally.check(late == 0, "ch %d: %d dumps late at the engine" % (ch, late))
    wrong = []
    previous = None
    for entry in entries:
        if entry.after_loop:
            previous = None
        if not entry.report.closed:
            continue
        if previous is not None:
            gap = epoch_diff(entry.dump.epoch, previous)
            if gap != entry.cfg.length():
                wrong.append((previous, entry.dump.epoch))
        previous = entry.dump.epoch
    tally.check(not wrong, "ch %d: closes not one interval apart, at %s" %
                (ch, wrong[:4]))


def check_align(tally, entries, ch):
    closes = 0
    wrong = []
    start = None
    for entry in entries:
        if start is None or entry.after_loop:
            start = entry.dump.epoch
        if not entry.report.closed:
            continue
        closes += 1
        length = entry.cfg.length()
        epoch = entry.dump.epoch
        pos = epoch_diff(epoch, entry.cfg.edge_epoch) % length
        if pos != length - 1 or epoch_diff(epoch - length + 1, start) < 0:
            wrong.append(epoch)
    tally.check(closes >= MIN_CLOSES and not wrong,
                "ch %d: %d closes, %d of them at the wrong epoch (%s)" %
                (ch, closes, len(wrong), wrong[:4]))


def check_realign(tally, entries, ch, first):
    index = next((n for n, entry in enumerate(entries)
                  if entry.round == first), None)
    if index is None or index == 0:
        tally.check(False, "ch %d: no dump in round %d" % (ch, first))
        return
    entry = entries[index]
    tally.check(entry.after_loop, "ch %d: the dump of round %d is not the "
                "first after a LOOP command" % (ch, first))
    modes = (entries[index - 1].report.mode, entry.report.mode,
             entries[-1].report.mode)
    tally.check(modes == (tlp.MODE_PLL,) * 3,
                "ch %d: modes %s before, at and after the realignment in "
                "round %d, all PLL expected" %
                (ch, [tlp.MODE_NAMES[mode] for mode in modes], first))
    before = [item.update for item in entries[:index] if item.update]
    after = [item.update for item in entries[index:] if item.update]
    if not before or not after:
        tally.check(False, "ch %d: no update on both sides of round %d" %
                    (ch, first))
        return
    step = after[0].carr_rate - before[-1].carr_rate
    tally.check(abs(step) <= REALIGN_RATE,
                "ch %d: the carrier rate moved by %d at the realignment "
                "(limit %d)" % (ch, step, REALIGN_RATE))


def check_mode(tally, entries, ch, first, last, mode):
    seen = [entry.report.mode for entry in entries
            if first <= entry.round <= last]
    wrong = sum(1 for value in seen if value != mode)
    tally.check(seen and not wrong,
                "ch %d: %d of %d reports of rounds %d to %d not in %s" %
                (ch, wrong, len(seen), first, last, tlp.MODE_NAMES[mode]))


def check_step(tally, entries, ch, first, before, after):
    index = next((n for n, entry in enumerate(entries)
                  if entry.round >= first and entry.report.closed), None)
    if index is None or index == 0:
        tally.check(False, "ch %d: no close from round %d" % (ch, first))
        return
    seen = (entries[index - 1].report.mode, entries[index].report.mode)
    tally.check(seen == (before, after),
                "ch %d: close in round %d went %s to %s, expected %s to %s" %
                (ch, entries[index].round,
                 tlp.MODE_NAMES[seen[0]], tlp.MODE_NAMES[seen[1]],
                 tlp.MODE_NAMES[before], tlp.MODE_NAMES[after]))


def check_close_period(tally, entries, ch, first, last, length, edge):
    span = [entry for entry in entries if first <= entry.round <= last]
    wrong = [entry.dump.epoch for entry in span if entry.report.closed and
             epoch_diff(entry.dump.epoch, edge) % length != length - 1]
    due = sum(1 for entry in span
              if epoch_diff(entry.dump.epoch, edge) % length == length - 1)
    closes = sum(1 for entry in span if entry.report.closed)
    tally.check(span and not wrong and closes >= due - 1,
                "ch %d: rounds %d to %d, %d closes of %d due every %d epochs "
                "from %d, %d at the wrong epoch (%s)" % (
                    ch, first, last, closes, due, length, edge, len(wrong),
                    wrong[:4]))


def check_lowered(tally, writes, ch, profile):
    hits = [write for write in writes
            if write["index"] == profile and write["new"] < write["old"] and
            write["counting"].get(ch, 0) >= max(1, write["new"])]
    tally.check(bool(hits), "ch %d: no PROF_CMD to profile %d lowered LCNT "
                "to the count reached" % (ch, profile))
    for write in hits:
        print("lowered: profile %d LCNT %d to %d with ch %d at count %d" % (
            profile, write["old"], write["new"], ch, write["counting"][ch]))


def run_check(case_path, log_path):
    """Checks of one run: (tally, log)."""
    tally = Tally()
    log = read_log(log_path)
    writes = []

    def probe(model, kind, payload):
        if kind != "prof":
            return
        index, prof = payload
        counting = {ch: model.state[ch].cnt for ch in range(NUM_CHANNELS)
                    if model.cfg[ch].enable and
                    model.cfg[ch].profile == index and
                    model.state[ch].mode != tlp.MODE_PLL}
        writes.append(dict(index=index, old=model.prof[index].lock_cnt,
                           new=prof.lock_cnt, counting=counting))

    expected = tlp.replay(log.inputs, probe)

    # Channels that have had a dump before each mode array snapshot.
    dumped = []
    seen_channels = set()
    for _, kind, payload in log.inputs:
        if kind == "dump":
            seen_channels.add(payload.ch)
        elif kind == "lock":
            dumped.append(set(seen_channels))

    compare_stream(tally, "updates", expected["updates"], log.updates)
    compare_stream(tally, "reports", expected["reports"], log.reports)
    compare_stream(tally, "forwards", expected["forwards"], log.forwards)
    compare_locks(tally, expected["locks"], log.locks, dumped)
    entries = channel_entries(log)
    for args in read_expects(case_path):
        kind = args[0]
        values = [int(value) for value in args[1:]] \
            if kind not in ("pullin", "jitter") else None
        channel = entries.get(int(args[1]), [])
        if kind == "pullin":
            check_pullin(tally, log, args[1:])
        elif kind == "ontime":
            check_ontime(tally, channel, values[0])
        elif kind == "align":
            check_align(tally, channel, values[0])
        elif kind == "realign":
            check_realign(tally, channel, *values)
        elif kind == "mode":
            check_mode(tally, channel, *values)
        elif kind == "step":
            check_step(tally, channel, *values)
        elif kind == "lowered":
            check_lowered(tally, writes, *values)
        elif kind == "close_period":
            check_close_period(tally, channel, *values)
        elif kind != "jitter":
            tally.check(False, "unknown expect line: %s" % " ".join(args))
    full = [cycles for _, count, cycles in log.bursts
            if count == NUM_CHANNELS]
    if full:
        print("burst: %d rounds of %d dumps, %d to %d cycles each (%.1f per "
              "dump at worst, budget 256)" % (
                  len(full), NUM_CHANNELS, min(full), max(full),
                  max(full) / NUM_CHANNELS))
    if log.tb_result is None:
        tally.check(False, "the testbench log has no END line")
    else:
        tally.passed += log.tb_result[0]
        tally.failed += log.tb_result[1]
        if log.tb_result[1]:
            print("FAIL: %d testbench checks failed" % log.tb_result[1])
    return tally, log


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_tlp.py CASE_FILE LOG_FILE")
    tally, _ = run_check(sys.argv[1], sys.argv[2])
    print("%d passed, %d failed" % (tally.passed, tally.failed))
    sys.exit(1 if tally.failed else 0)


if __name__ == "__main__":
    main()
