#!/usr/bin/env python3
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))

EV_GAP = 0x01
EV_TIME_LOST = 0x02
EV_DUMP_LOST = 0x03
EV_STALL = 0x04
BLOCK_LEN = 64
PHASE_ONE = 1 << 32

# Samples held in the conditioner delay line
COND_DELAY = 16

# Sample edges searched around a reset release or a resume for the first
# processed sample.
START_WINDOW = (-2, 40)
RESUME_WINDOW = (-8, 72)

# Tests whose records are compared bit for bit with the model.
COMPARED = {"corr", "overflow", "gaps", "slow_clock", "reset_sample",
            "reset_proc", "reset_pulse", "stall", "stall_index", "reassign",
            "stop", "cmd_b2b", "arm_gap", "overrange"}

# Tests of the record path alone, where records may be dropped.
DMA_TESTS = {"dma", "dma_commit"}

# A run ends at the read-ahead that sees its tag change. Dumps more than
# three blocks and the conditioner delay before the index read at the command
# are certain to be made, and no dump can come from a block that starts after
# the index read once the command is answered.
END_SETTLED = 4 * BLOCK_LEN
END_LATEST = BLOCK_LEN
TL_OVERRANGE = 4


class Score:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.lines = []

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            self.lines.append(what)
            print("FAIL %s" % what)
        return ok


def parse_host(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            fields = {}
            words = []
            for token in parts[1:]:
                if "=" in token:
                    key, value = token.split("=", 1)
                    fields[key] = value
                else:
                    words.append(int(token, 16))
            entries.append((kind, fields, words))
    return entries


def load_samples(path):
    values = np.loadtxt(path, dtype=str, ndmin=1)
    word = np.array([int(text, 16) for text in values], dtype=np.int64)

    def nibble(shift):
        raw = (word >> shift) & 0xF
        return np.where(raw >= 8, raw - 16, raw)

    return {"rst_n": (word >> 16) & 1, "l1_i": nibble(12), "l1_q": nibble(8),
            "l5_i": nibble(4), "l5_q": nibble(0)}


def band_cfg(model, dc_ctrl, blank_ctrl, band):
    dc_k = (dc_ctrl >> (4 + 4 * band)) & 0xF
    blank_r = (blank_ctrl >> 4) & 0x1F
    return model.BandCfg(dc_en=(dc_ctrl >> band) & 1, dc_k=max(dc_k, 1),
                         blank_en=(blank_ctrl >> band) & 1,
                         blank_r=min(max(blank_r, 1), 16),
                         blank_h=(blank_ctrl >> 16) & 0xFF)


class Phase:
    def __init__(self, number):
        self.number = number
        self.release_edge = None
        self.cond = (0, 0)
        self.assigned = {}
        self.runs = []
        self.records = []
        self.hints = []
        self.overflows = []
        self.regvals = {}
        self.expect = {}


def build_phases(entries, model, score):
    phases = {}
    code_ram = {}

    def phase_of(fields):
        number = int(fields.get("p", 0))
        if number not in phases:
            phases[number] = Phase(number)
        return phases[number]

    for kind, fields, words in entries:
        if kind in ("test", "end"):
            continue
        if kind == "expect":
            for key, value in fields.items():
                phases[max(phases)].expect[key] = value
            continue
        phase = phase_of(fields)
        if kind == "hint":
            edge = int(fields["edge"])
            if fields["kind"] == "proc_release":
                phase.release_edge = edge
            phase.hints.append((fields["kind"], edge))
        elif kind == "cond":
            phase.cond = (int(fields["dc_ctrl"]), int(fields["blank_ctrl"]))
        elif kind == "code":
            code_ram[int(fields["addr"])] = int(fields["data"], 16)
        elif kind == "assign":
            ch = int(fields["ch"])
            lfsr = []
            for prefix in ("l1", "l2"):
                lfsr.append(model.LfsrCfg(
                    taps=int(fields[prefix + "_taps"]) & 0xFFFF,
                    init=int(fields[prefix + "_init"]) & 0xFFFF,
                    stages_m1=int(fields[prefix + "_stages_m1"]),
                    reload_en=int(fields[prefix + "_reload_en"]),
                    reload_idx=int(fields[prefix + "_reload_idx"])))
            cfg = model.ChanCfg(
                src=int(fields["src"]), boc=int(fields["boc"]),
                band=int(fields["band"]), len_m1=int(fields["len_m1"]),
                mem_base=int(fields["mem_base"]), lfsr1=lfsr[0],
                lfsr2=lfsr[1], sec_len_m1=int(fields["sec_len_m1"]),
                sec_code=int(fields["sec_code"], 16),
                half_narrow=int(fields["half_narrow"]),
                half_wide=int(fields["half_wide"]))
            phase.assigned[ch] = {"cfg": cfg, "ram": dict(code_ram)}
        elif kind == "retag":
            ch = int(fields["ch"])
            for run in reversed(phase.runs):
                if run["ch"] == ch and run["end"] is None:
                    run["end"] = (int(fields["index_at_issue"]),
                                  int(fields["index_done"]))
                    break
        elif kind == "arm":
            ch = int(fields["ch"])
            carr = int(fields["carr_rate"]) & 0xFFFFFFFF
            ofs = int(fields["code_ofs"]) & 0xFFFFFFFF
            arm = model.ChanArm(
                target=int(fields["target"]), period=int(fields["period"]),
                epoch=int(fields["epoch"]), sec_idx=int(fields["sec_idx"]),
                carr_rate=carr - (1 << 32) if carr >> 31 else carr,
                code_rate=int(fields["code_rate"]),
                code_ofs=ofs - (1 << 32) if ofs >> 31 else ofs)
            issue = int(fields["index_at_issue"])
            for run in phase.runs:
                if run["ch"] == ch and run["end"] is None:
                    run["end"] = (issue, None)
            phase.runs.append({
                "ch": ch, "cfg": phase.assigned[ch]["cfg"],
                "ram": dict(code_ram), "arm": arm,
                "tag": int(fields["tag"]), "issue": issue, "rates": [],
                "offsets": [], "end": None})
        elif kind == "rate":
            carr = int(fields["carr_rate"]) & 0xFFFFFFFF
            current_run(phase, int(fields["ch"]))["rates"].append(
                (int(fields["epoch"]), carr - (1 << 32) if carr >> 31 else carr,
                 int(fields["code_rate"]), int(fields["index_at_issue"])))
        elif kind == "offset":
            ofs = int(fields["ofs_rate"]) & 0xFFFFFFFF
            current_run(phase, int(fields["ch"]))["offsets"].append(
                (int(fields["epoch"]), ofs - (1 << 32) if ofs >> 31 else ofs,
                 int(fields["index_at_issue"])))
        elif kind == "rec":
            try:
                phase.records.append(model.parse_record(words))
            except ValueError as error:
                score.check(False, "phase %d: record at ring offset %s does "
                            "not decode (%s)" % (phase.number, fields["off"],
                                                 error))
        elif kind == "overflow":
            phase.overflows.append(fields)
        elif kind == "regval":
            phase.regvals.setdefault(fields["name"], []).append(
                int(fields["value"]))
        elif kind == "loss":
            print("loss: %s ppm slow, %s of %s sample periods in %s gaps, "
                  "%s ppm" % (fields["slow_ppm"], fields["gap_samples"],
                              fields["index"], fields["markers"],
                              fields["loss_ppm"]))
    return [phases[number] for number in sorted(phases)]


def current_run(phase, ch):
    return [run for run in phase.runs if run["ch"] == ch][-1]


def run_of(phase, dump):
    """The run whose ARM gave the tag of a record, or None."""
    matches = [run for run in phase.runs
               if run["ch"] == dump.ch and run["tag"] == dump.tag]
    return matches[-1] if matches else None


def dump_text(dump):
    return ("ch %d tag %d epoch %d idx %d flag_cnt %d flags %s acc %s" %
            (dump.ch, dump.tag, dump.epoch & 0xFF, dump.idx, dump.flag_cnt,
             dump.flag_text(), dump.acc))


def same_dump(model_dump, record_dump):
    return (model_dump.ch == record_dump.ch and
            model_dump.tag == record_dump.tag and
            (model_dump.epoch & 0xFF) == record_dump.epoch and
            model_dump.idx == record_dump.idx and
            model_dump.flag_cnt == record_dump.flag_cnt and
            model_dump.flags == record_dump.flags and
            [tuple(pair) for pair in model_dump.acc] ==
            [tuple(pair) for pair in record_dump.acc])


# RECORD STREAM CHECKS
def check_sequence(phase, test, score):
    expected = None
    jumps = 0
    for record in phase.records:
        if expected is not None and record.seq != expected:
            jumps += (record.seq - expected) % (1 << 16)
        expected = (record.seq + 1) % (1 << 16)
    if test in DMA_TESTS:
        drops = phase.regvals.get("REC_DROP", [])
        if drops:
            score.check(jumps >= max(drops),
                        "phase %d: the sequence gaps (%d records) show the "
                        "%d dropped records" % (phase.number, jumps,
                                                max(drops)))
        score.check(jumps > 0, "phase %d: the first record after a drop "
                    "shows a sequence gap" % phase.number)
    else:
        score.check(jumps == 0, "phase %d: record sequence numbers have no "
                    "gap (%d missing)" % (phase.number, jumps))


def check_arm_gap(phase, events, score):
    """The arm target lies in a gap, so the channel starts one period on."""
    ch = int(phase.expect["arm_gap_ch"])
    target = int(phase.expect["arm_gap_target"])
    holding = [e for e in events if e.code == EV_GAP and
               e.idx - e.arg <= target < e.idx]
    score.check(len(holding) == 1, "phase %d: the arm target %d of channel %d "
                "lies inside a gap" % (phase.number, target, ch))
    runs = [run for run in phase.runs if run["ch"] == ch]
    dumps = [r.dump for r in phase.records if hasattr(r, "dump") and
             r.dump.ch == ch]
    if not runs or not dumps:
        score.check(False, "phase %d: channel %d armed into a gap reports"
                    % (phase.number, ch))
        return
    arm = runs[-1]["arm"]
    first = dumps[0]
    score.check(first.flags & (1 << 5) and
                first.epoch == (arm.epoch + 1) & 0xFF,
                "phase %d: the first dump of channel %d ends epoch %d, one "
                "after the armed epoch %d (flags %s)" %
                (phase.number, ch, first.epoch, arm.epoch & 0xFF,
                 first.flag_text()))
    period = arm.period / 65536.0
    start = (arm.target + arm.period) / 65536.0
    score.check(abs(first.idx - (start + period)) <= 2,
                "phase %d: the first dump of channel %d at %d is one period "
                "after the start at target plus one period (%.1f)" %
                (phase.number, ch, first.idx, start))


def check_invariants(phase, score):
    """Model-free checks of flagged counts, time-lost flags and NCO advance."""
    # A merge raises EV_GAP again with the same gap start and the full
    # count, so only the last event of each gap start counts.
    by_start = {}
    for record in phase.records:
        if hasattr(record, "code") and record.code == EV_GAP:
            by_start[record.idx - record.arg] = record
    gaps = list(by_start.values())
    lost = [record for record in phase.records
            if hasattr(record, "code") and record.code == EV_TIME_LOST]
    blanking = phase.cond[1] & 3
    by_run = {}
    for record in phase.records:
        if not hasattr(record, "dump"):
            continue
        run = run_of(phase, record.dump)
        if run is None:
            score.check(False, "phase %d: record of channel %d with tag %d, "
                        "which no ARM gave" % (phase.number, record.dump.ch,
                                               record.dump.tag))
            continue
        by_run.setdefault(id(run), (run, []))[1].append(record.dump)
    for run, dumps in by_run.values():
        ch = run["ch"]
        length = run["cfg"].len_m1 + 1
        for before, after in zip(dumps, dumps[1:]):
            inside = [event for event in gaps
                      if before.idx <= event.idx - event.arg - 1 < after.idx]
            tl_inside = [event for event in lost
                         if before.idx <= event.idx < after.idx]
            if tl_inside:
                # No dump spans a time-lost marker unflagged.
                score.check(bool(after.flags & (1 << 3)),
                            "phase %d ch %d: the dump at %d spans the "
                            "time-lost marker at %d and carries time_lost" %
                            (phase.number, ch, after.idx, tl_inside[0].idx))
            if tl_inside or any(e.idx == after.idx for e in lost):
                continue
            if not blanking:
                score.check(after.flag_cnt == sum(e.arg for e in inside),
                            "phase %d ch %d: flagged count %d of the epoch "
                            "ending at %d equals the %d gap samples whose "
                            "last sample before lies in it" %
                            (phase.number, ch, after.flag_cnt, after.idx,
                             sum(e.arg for e in inside)))
            score.check(bool(after.flags & 4) == bool(inside),
                        "phase %d ch %d: gap flag of the dump at %d matches "
                        "the gap events" % (phase.number, ch, after.idx))
            rate = epoch_rate(run, after)
            if rate is None:
                continue
            span = after.idx - before.idx
            excess = span * rate - length * PHASE_ONE
            marker_before = [e.arg for e in gaps if e.idx == before.idx]
            marker_after = [e.arg for e in gaps if e.idx == after.idx]
            low = -rate * (1 + sum(marker_before))
            high = rate * (1 + sum(marker_after))
            score.check(low < excess <= high,
                        "phase %d ch %d: %d sample periods between dumps at "
                        "%d and %d advance the code by one period at rate %d "
                        "(excess %d chip/2^32)" % (phase.number, ch, span,
                                                   before.idx, after.idx,
                                                   rate, excess))


def epoch_rate(run, dump):
    """Effective code rate of the epoch that a dump ends, or None if unsure."""
    if dump.flags & ((1 << 0) | (1 << 5)):  # late or first
        return None
    epoch = dump.epoch & 0xFF
    rate = run["arm"].code_rate
    for tag_epoch, _, code_rate, _ in run["rates"]:
        if (epoch - tag_epoch) & 0xFF < 0x80:
            rate = code_rate
    if dump.flags & (1 << 4):
        offsets = [ofs for tag_epoch, ofs, _ in run["offsets"]
                   if tag_epoch & 0xFF == epoch]
        if len(offsets) != 1:
            return None
        rate = (rate + offsets[0]) % PHASE_ONE
    return rate


# BIT-EXACT COMPARISON
class Aligner:
    def __init__(self, model, phase, samples, score, test):
        self.model = model
        self.phase = phase
        self.samples = samples
        self.score = score
        self.test = test
        self.dumps = [r.dump for r in phase.records if hasattr(r, "dump")]
        self.gap_events = [r for r in phase.records
                           if hasattr(r, "code") and r.code == EV_GAP]
        self.tl_events = sorted([r for r in phase.records
                                 if hasattr(r, "code") and
                                 r.code == EV_TIME_LOST],
                                key=lambda e: e.idx)

    def processed(self, segments, end_index):
        """Indices, edges and time-lost flags of the processed samples."""
        indices = []
        edges = []
        lost = []
        for number, (first, last, offset) in enumerate(segments):
            stop = min(last, end_index)
            if stop < first:
                break
            span = np.arange(first, stop + 1, dtype=np.int64)
            keep = np.ones(len(span), dtype=bool)
            for event in self.gap_events:
                low = event.idx - event.arg
                keep &= ~((span >= low) & (span < event.idx))
            span = span[keep]
            flags = np.zeros(len(span), dtype=bool)
            if number > 0 and len(span):
                flags[0] = True
            indices.append(span)
            edges.append(span + offset)
            lost.append(flags)
        indices = np.concatenate(indices) if indices else np.zeros(0, int)
        edges = np.concatenate(edges) if edges else np.zeros(0, int)
        lost = np.concatenate(lost) if lost else np.zeros(0, bool)
        usable = np.nonzero(edges >= len(self.samples["rst_n"]))[0]
        count = usable[0] if len(usable) else len(indices)
        count -= count % BLOCK_LEN
        return indices[:count], edges[:count], lost[:count]

    def streams(self, segments, end_index):
        indices, edges, lost = self.processed(segments, end_index)
        if len(indices) == 0:
            return None, indices
        if np.any(self.samples["rst_n"][edges] == 0):
            return None, indices
        try:
            blocks = self.model.blocks_from_indices(indices, lost)
        except ValueError:
            return None, indices
        dc_ctrl, blank_ctrl = self.phase.cond
        result = []
        for band, prefix in ((0, "l1"), (1, "l5")):
            raw_i = self.samples[prefix + "_i"][edges]
            raw_q = self.samples[prefix + "_q"][edges]
            cfg = band_cfg(self.model, dc_ctrl, blank_ctrl, band)
            if cfg.dc_en or cfg.blank_en:
                cond_i, cond_q, blank = self.model.condition(raw_i, raw_q, cfg)
            else:
                cond_i, cond_q = raw_i, raw_q
                blank = np.zeros(len(raw_i), dtype=bool)
            result.append(self.model.BandStream(blocks, cond_i, cond_q, blank))
        return result, indices

    def run(self, streams, indices, runs):
        """Model dumps of each run, by its position in the phase."""
        out = {}
        for run in runs:
            stream = streams[run["cfg"].band]

            def block_of(issue):
                return int(np.searchsorted(indices, issue + 1024) // BLOCK_LEN)

            rates = [self.model.RateUpd(epoch=epoch, carr_rate=carr,
                                        code_rate=code, seen=block_of(issue))
                     for epoch, carr, code, issue in run["rates"]]
            offsets = [self.model.CodeOfs(epoch=epoch, ofs_rate=ofs,
                                          seen=block_of(issue))
                       for epoch, ofs, issue in run["offsets"]]
            out[self.phase.runs.index(run)] = self.model.run_channel(
                stream, run["cfg"], run["arm"], block_of(run["issue"]),
                ch=run["ch"], tag=run["tag"], ram=run["ram"], rates=rates,
                offsets=offsets)
        return out

    def compare(self, produced, limit, report):
        """True when every record below limit matches the model.

        A run that ended at a tag change is compared as a prefix of the
        model's dumps, bounded by the index reads around its command.
        """
        good = True
        compared = 0
        for number, model_dumps in produced.items():
            run = self.phase.runs[number]
            ch = run["ch"]
            records = [d for d in self.dumps if d.ch == ch and
                       d.tag == run["tag"] and d.idx < limit]
            expected = [d for d in model_dumps if d.idx < limit]
            for position, record in enumerate(records):
                if position >= len(expected):
                    if report:
                        self.score.check(False, "phase %d ch %d: record %s has "
                                         "no model dump" % (self.phase.number,
                                                            ch, dump_text(record)))
                    good = False
                    break
                if not same_dump(expected[position], record):
                    if report:
                        self.score.check(False, "phase %d ch %d: record %s, model "
                                         "%s" % (self.phase.number, ch,
                                                 dump_text(record),
                                                 dump_text(expected[position])))
                    good = False
                    break
                compared += 1
            settle = limit - 4 * BLOCK_LEN
            if run["end"] is not None:
                settle = min(settle, run["end"][0] - END_SETTLED)
                latest = run["end"][1]
                if latest is not None:
                    late = [d for d in records if d.idx >= latest + END_LATEST]
                    if late:
                        if report:
                            self.score.check(False, "phase %d ch %d: record %s "
                                             "of tag %d after the command that "
                                             "ended it (index %d)" %
                                             (self.phase.number, ch,
                                              dump_text(late[0]), run["tag"],
                                              latest))
                        good = False
            settled = [d for d in expected if d.idx < settle]
            if len(records) < len(settled):
                if report:
                    self.score.check(False, "phase %d ch %d tag %d: %d records "
                                     "but the model dumps %d times" %
                                     (self.phase.number, ch, run["tag"],
                                      len(records), len(settled)))
                good = False
        return good, compared

    def search(self, fixed, index_first, candidates, what):
        """Try (count, offset) pairs for one segment and keep exactly one.

        One channel, the first to dump after index_first, filters the
        candidates; the full comparison follows once all segments are set.
        """
        after = [d for d in self.dumps if d.idx >= index_first]
        if not after:
            self.score.check(False, "phase %d: no record to align %s" %
                             (self.phase.number, what))
            return None
        probe = min(after, key=lambda d: d.idx)
        probe_run = run_of(self.phase, probe)
        if probe_run is None:
            self.score.check(False, "phase %d: the record %s that aligns %s "
                             "belongs to no ARM" % (self.phase.number,
                                                    dump_text(probe), what))
            return None
        limit = probe.idx + 1
        matches = []
        tried = set()
        for count, offset in candidates:
            segments = list(fixed) + [(index_first, 1 << 47, offset)]
            if fixed:
                last_first, _, last_offset = fixed[-1]
                segments[-2] = (last_first, index_first - 1 - count,
                                last_offset)
            # Candidates that give the same processed samples are one
            # alignment (a count can overlap a gap already announced).
            indices, edges, lost = self.processed(segments,
                                                  limit + 2 * BLOCK_LEN)
            key = (indices.tobytes(), edges.tobytes(), lost.tobytes())
            if key in tried:
                continue
            tried.add(key)
            streams, indices = self.streams(segments, limit + 2 * BLOCK_LEN)
            if streams is None:
                continue
            produced = self.run(streams, indices, [probe_run])
            good, compared = self.compare(produced, limit, report=False)
            if good and compared:
                matches.append((count, offset, segments))
        self.score.check(len(matches) == 1,
                         "phase %d: exactly one sample alignment matches the "
                         "records %s (%d of %d candidates)" %
                         (self.phase.number, what, len(matches),
                          len(candidates)))
        if len(matches) != 1:
            return None
        return matches[0]

    def check(self):
        if not self.dumps:
            self.score.check(False, "phase %d: no correlator record to compare"
                             % self.phase.number)
            return
        release = self.phase.release_edge or 0
        end_index = max(d.idx for d in self.dumps) + BLOCK_LEN
        candidates = [(0, release + delta) for delta in range(*START_WINDOW)]
        found = self.search([], 0, candidates, "from the start")
        if found is None:
            self.report_nearest(release)
            return
        _, offset, segments = found
        print("phase %d: index 0 is sample edge %d" % (self.phase.number,
                                                       offset))
        fixed = segments
        for event in self.tl_events:
            hints = [edge for kind, edge in self.phase.hints
                     if kind in ("fe_release", "clk_resume", "fe_resume")]
            previous_offset = fixed[-1][2]
            guess = event.idx + previous_offset
            anchor = min(hints, key=lambda edge: abs(edge - guess)) \
                if hints else guess
            counts = {0, 255}
            for fields in self.phase.overflows:
                if int(fields.get("time_lost", 0)) or \
                        fields.get("name") == "gap_saturated":
                    total = int(fields["gap_samples"])
                    counts.add(total)
                    # Gaps already announced by EV_GAP before a merge
                    announced = sum(e.arg for e in self.gap_events
                                    if event.idx - total - BLOCK_LEN <= e.idx
                                    < event.idx)
                    counts.add(total - announced)
            if event.arg == TL_OVERRANGE:
                # The index advances by the full count, so the sample edge
                # minus index stays as it was.
                offsets = {previous_offset}
            else:
                offsets = {anchor + delta - event.idx
                           for delta in range(*RESUME_WINDOW)}
            candidates = [(count, offset) for count in sorted(counts)
                          for offset in sorted(offsets)]
            found = self.search(fixed, event.idx, candidates,
                                "after the time-lost marker at %d" %
                                event.idx)
            if found is None:
                self.compare_all(fixed, event.idx)
                return
            count, offset, segments = found
            print("phase %d: time-lost marker %d is sample edge %d after "
                  "%d uncounted periods" % (self.phase.number, event.idx,
                                            event.idx + offset, count))
            if event.arg == TL_OVERRANGE:
                self.score.check(offset == previous_offset,
                                 "phase %d: the index advances by the full "
                                 "count over the over-range gap at %d (edge "
                                 "minus index %d then %d)" %
                                 (self.phase.number, event.idx,
                                  previous_offset, offset))
            stall_edge = self.phase.expect.get("stall_edge")
            if event.arg == 3 and stall_edge is not None:
                # The input register may still hold the last sample taken
                # before the stop, so the marker is one of the last two
                # samples before it or the first after it.
                edge = event.idx + offset
                self.score.check(int(stall_edge) - 2 <= edge <=
                                 int(stall_edge),
                                 "phase %d: the first sample after the stall "
                                 "(edge %d) carries the time-lost marker "
                                 "(edge %d)" % (self.phase.number,
                                                int(stall_edge), edge))
            release_edges = [edge for kind, edge in self.phase.hints
                             if kind == "fe_release"]
            if release_edges:
                self.score.check(event.idx + offset >= release_edges[0],
                                 "phase %d: no sample from before the sample "
                                 "reset is replayed" % self.phase.number)
            fixed = segments
        self.compare_all(fixed, end_index)

    def compare_all(self, fixed, end_index):
        """Full comparison of every record below end_index."""
        streams, indices = self.streams(fixed, end_index + 2 * BLOCK_LEN)
        if streams is None:
            self.score.check(False, "phase %d: the aligned stream cannot be "
                             "built" % self.phase.number)
            return
        produced = self.run(streams, indices, self.phase.runs)
        limit = min(int(indices[-1]), end_index)
        for dump in self.dumps:
            if dump.idx < limit and run_of(self.phase, dump) is None:
                self.score.check(False, "phase %d: record %s belongs to no "
                                 "ARM" % (self.phase.number, dump_text(dump)))
        good, compared = self.compare(produced, limit, report=True)
        self.score.check(good and compared > 0,
                         "phase %d: %d correlator records equal the model bit "
                         "for bit" % (self.phase.number, compared))
        print("phase %d: %d correlator records compared with the model" %
              (self.phase.number, compared))

    def report_nearest(self, release):
        segments = [(0, 1 << 47, release + 4)]
        streams, indices = self.streams(segments, self.dumps[0].idx +
                                        2 * BLOCK_LEN)
        if streams is None:
            return
        produced = self.run(streams, indices, self.phase.runs)
        self.compare(produced, self.dumps[0].idx + 1, report=True)


# AGC STATISTICS
AGC_FIELDS = ("bin0", "bin1", "bin2", "bin3", "sat", "blank", "power")
SEQ_WRAP = 1 << 32

# Sample edges allowed between a sample at the pins and its arrival at the
# conditioner (input register and FIFO crossing), with margin.
AGC_LATENCY = 64

# The first arrived sample lies somewhere in this many edges after the reset
# release, and blanking is computed from both ends of that range.
AGC_START_UNSURE = 40


def agc_segments(entries):
    """AGC_CTRL writes in log order, each with the snapshots that follow it."""
    segments = []
    orphans = 0
    for kind, fields, _ in entries:
        if kind == "agc_ctrl":
            segments.append({
                "log2": int(fields["log2"]), "seq": int(fields["seq"]),
                "edge_issue": int(fields["edge_issue"]),
                "edge_done": int(fields["edge_done"]), "snapshots": [],
                "discarded": 0})
        elif kind == "agc" and not segments:
            orphans += 1
        elif kind == "agc":
            seq = int(fields["seq"])
            if seq != int(fields["seq_after"]):
                segments[-1]["discarded"] += 1
                continue
            values = {}
            for band, prefix in ((0, "l1"), (1, "l5")):
                values[band] = [int(fields["%s_%d" % (prefix, number)])
                                for number in range(len(AGC_FIELDS))]
            segments[-1]["snapshots"].append({
                "seq": seq, "values": values,
                "edge_first": int(fields["edge_first"]),
                "edge_last": int(fields["edge_last"])})
    return segments, orphans


def agc_cumulative(raw_i, raw_q, blank):
    """Running sums of every AGC field over the edges, one row per field."""
    rows = []
    magnitude_i = np.abs(raw_i)
    magnitude_q = np.abs(raw_q)
    for low, high in ((0, 1), (2, 3), (4, 5), (6, 8)):
        rows.append(((magnitude_i >= low) & (magnitude_i <= high)).astype(
            np.int64) + ((magnitude_q >= low) & (magnitude_q <= high)))
    rows.append(((raw_i == -8) | (raw_i == 7) | (raw_q == -8) |
                 (raw_q == 7)).astype(np.int64))
    rows.append(blank.astype(np.int64))
    rows.append(raw_i.astype(np.int64) ** 2 + raw_q.astype(np.int64) ** 2)
    table = np.zeros((len(rows), len(raw_i) + 1), dtype=np.int64)
    table[:, 1:] = np.cumsum(np.array(rows), axis=1)
    return table


def agc_match_positions(tables, snapshot, size, first):
    """Window starts at which both bands equal the snapshot in every field."""
    count = tables[0].shape[1] - 1
    starts = np.arange(first, count - size + 1)
    good = np.ones(len(starts), dtype=bool)
    for band in (0, 1):
        sums = tables[band][:, starts + size] - tables[band][:, starts]
        good &= np.all(sums == np.array(snapshot["values"][band])[:, None],
                       axis=0)
    return starts[good]


def agc_nearest(tables, snapshot, size, low, high):
    """Window start in [low, high) with the fewest differing fields."""
    best = None
    for start in range(max(low, 0), high):
        if start + size >= tables[0].shape[1]:
            break
        wrong = 0
        sums = {}
        for band in (0, 1):
            sums[band] = list(tables[band][:, start + size] -
                              tables[band][:, start])
            wrong += sum(int(a != b) for a, b in
                         zip(sums[band], snapshot["values"][band]))
        if best is None or wrong < best[0]:
            best = (wrong, start, sums)
    return best


def agc_field_text(seen, expected):
    return ", ".join("%s %d (model %d)" % (name, a, b) for name, a, b in
                     zip(AGC_FIELDS, seen, expected) if a != b)


def check_agc(entries, phases, samples, model, score):
    """Every consistent AGC snapshot against the model's windows.

    A window is 2^W arrived samples counted from the restart at an AGC_CTRL
    write. No sample is lost in this test (GAP_COUNT is 0 at the end), so
    the arrived samples are the sample edges from the first one after the
    reset release on. The restart edge s0 of a segment is searched over the
    whole stream: snapshot j with sequence q_j must equal the window that
    starts at s0 + (q_j - q_0 - 1) * 2^W, where q_0 is AGC_SEQ read just
    after the write, and exactly one s0 may satisfy every snapshot. That s0
    must then lie between the write less the input latency and its response.
    """
    segments, orphans = agc_segments(entries)
    score.check(orphans == 0, "agc: no snapshot before the first AGC_CTRL "
                "write (%d found)" % orphans)
    if not score.check(len(segments) > 0, "agc: the log holds an AGC_CTRL "
                       "write"):
        return
    dc_ctrl, blank_ctrl = phases[0].cond
    rst_n = samples["rst_n"]
    high = np.nonzero(rst_n == 1)[0]
    if not score.check(len(high) > 0, "agc: the sample reset is released"):
        return
    first = int(high[0])
    score.check(bool(np.all(rst_n[first:] == 1)), "agc: the sample reset "
                "stays released, so the arrived stream has no break")
    count = len(rst_n)

    # Blank flags from both ends of the unsure start, over every edge
    blanks = {}
    tables = {}
    for band, prefix in ((0, "l1"), (1, "l5")):
        cfg = band_cfg(model, dc_ctrl, blank_ctrl, band)
        score.check(cfg.blank_en == 1 and cfg.blank_h > 0,
                    "agc: band %d blanks with a hold (R %d, H %d)" %
                    (band, cfg.blank_r, cfg.blank_h))
        raw_i = samples[prefix + "_i"]
        raw_q = samples[prefix + "_q"]
        pair = []
        for start in (first, first + AGC_START_UNSURE):
            flags = np.zeros(count, dtype=bool)
            flags[start:] = model.blank_flags(raw_i[start:], raw_q[start:],
                                              cfg.blank_en, cfg.blank_r,
                                              cfg.blank_h)
            pair.append(flags)
        blanks[band] = pair
        tables[band] = agc_cumulative(raw_i, raw_q, pair[0])

    windows_compared = 0
    distinct = set()
    blanked = [0, 0]
    for number, segment in enumerate(segments):
        size = 1 << segment["log2"]
        snapshots = segment["snapshots"]
        what = "agc segment %d (W %d)" % (number, segment["log2"])
        print("%s: %d consistent snapshots, %d discarded" %
              (what, len(snapshots), segment["discarded"]))
        if not score.check(len(snapshots) > 0, "%s: at least one consistent "
                           "snapshot" % what):
            continue

        early = [snapshot["seq"] for snapshot in snapshots
                 if snapshot["seq"] == segment["seq"]]
        if not score.check(not early, "%s: every snapshot follows the first "
                           "window close after the write (AGC_SEQ %d)" %
                           (what, segment["seq"])):
            continue

        # Restart candidates of each snapshot, then those all agree on
        starts_by_snapshot = []
        for snapshot in snapshots:
            ahead = (snapshot["seq"] - segment["seq"] - 1) % SEQ_WRAP
            snapshot["window"] = ahead
            starts = np.zeros(0, dtype=np.int64)
            if ahead * size < count:
                starts = agc_match_positions(tables, snapshot, size, first)
                starts = starts - ahead * size
                starts = starts[starts >= first]
            starts_by_snapshot.append(starts)
        candidates = starts_by_snapshot[0]
        for starts in starts_by_snapshot[1:]:
            candidates = np.intersect1d(candidates, starts)
        if not score.check(len(candidates) == 1, "%s: exactly one restart "
                           "edge matches every snapshot (%d found)" %
                           (what, len(candidates))):
            # Report the fields against the alignment of the first snapshot
            # when that one is unique, or else the nearest window to it.
            candidates = starts_by_snapshot[0]
            if len(candidates) != 1:
                snapshot = snapshots[0]
                low = segment["edge_issue"] - AGC_LATENCY - COND_DELAY + \
                    snapshot["window"] * size
                best = agc_nearest(tables, snapshot, size, low,
                                   segment["edge_done"] + 1 +
                                   snapshot["window"] * size)
                if best is not None:
                    for band in (0, 1):
                        print("%s: snapshot seq %d band %d, nearest window "
                              "at edge %d: %s" %
                              (what, snapshot["seq"], band, best[1],
                               agc_field_text(snapshot["values"][band],
                                              best[2][band]) or "equal"))
                continue
            print("%s: fields below are against the alignment of the first "
                  "snapshot alone" % what)
        restart = int(candidates[0])
        print("%s: the window restart is sample edge %d, %d edges before the "
              "AGC_CTRL write response" % (what, restart,
                                           segment["edge_done"] - restart))
        score.check(segment["edge_issue"] - AGC_LATENCY - COND_DELAY <=
                    restart <= segment["edge_done"],
                    "%s: the restart edge %d lies at the AGC_CTRL write "
                    "(edges %d to %d)" % (what, restart, segment["edge_issue"],
                                          segment["edge_done"]))

        # Field by field against the model's own window computation
        last_window = max(s["window"] for s in snapshots)
        stop = restart + (last_window + 1) * size
        score.check(bool(np.array_equal(blanks[0][0][restart:stop],
                                        blanks[0][1][restart:stop]) and
                         np.array_equal(blanks[1][0][restart:stop],
                                        blanks[1][1][restart:stop])),
                    "%s: blanking in the compared windows does not depend "
                    "on the first arrived sample" % what)
        model_windows = {}
        for band, prefix in ((0, "l1"), (1, "l5")):
            model_windows[band] = model.agc_windows(
                samples[prefix + "_i"][restart:stop],
                samples[prefix + "_q"][restart:stop],
                blanks[band][0][restart:stop], segment["log2"],
                blank_at_decision=False)
        for snapshot in snapshots:
            window = snapshot["window"]
            last = restart + (window + 1) * size - 1
            score.check(last + COND_DELAY < snapshot["edge_first"] and
                        last + size + COND_DELAY + AGC_LATENCY >
                        snapshot["edge_last"],
                        "%s: window %d (seq %d, last sample edge %d) closes "
                        "before the first AGC_SEQ read (edge %d) and the "
                        "next one not before the second (edge %d)" %
                        (what, window, snapshot["seq"], last,
                         snapshot["edge_first"], snapshot["edge_last"]))
            for band in (0, 1):
                expected = model_windows[band][window]
                expected = list(expected.bins) + [expected.sat,
                                                  expected.blank,
                                                  expected.power]
                seen = snapshot["values"][band]
                score.check(seen == expected, "%s: seq %d band %d equals the "
                            "model window %d%s" %
                            (what, snapshot["seq"], band, window,
                             "" if seen == expected else ": " +
                             agc_field_text(seen, expected)))
                if (number, window) not in distinct:
                    blanked[band] += expected[AGC_FIELDS.index("blank")]
            windows_compared += 1
            distinct.add((number, window))
    print("agc: %d snapshots of %d windows compared with the model, %d and "
          "%d blanked samples in them on L1 and L5" %
          (windows_compared, len(distinct), blanked[0], blanked[1]))
    score.check(windows_compared > 0, "agc: windows compared with the model")
    score.check(blanked[0] > 0 and blanked[1] > 0, "agc: the compared "
                "windows hold blanked samples on both bands (%d and %d)" %
                (blanked[0], blanked[1]))


def main():
    if len(sys.argv) != 2:
        print("usage: check_top.py RUN_DIR")
        return 2
    run_dir = sys.argv[1]
    score = Score()
    try:
        import sgn_model as model
    except ImportError as error:
        score.check(False, "the reference model does not import (%s)" % error)
        print("%d passed, %d failed" % (score.passed, score.failed))
        return 1

    sim_passed = None
    with open(os.path.join(run_dir, "sim.log")) as handle:
        for line in handle:
            match = re.match(r"^(\d+) passed, (\d+) failed", line)
            if match:
                sim_passed = (int(match.group(1)), int(match.group(2)))
    score.check(sim_passed is not None and sim_passed[1] == 0,
                "the simulation finished with no failed check")

    entries = parse_host(os.path.join(run_dir, "host.txt"))
    test = next(fields["name"] for kind, fields, _ in entries
                if kind == "test")
    phases = build_phases(entries, model, score)
    samples = load_samples(os.path.join(run_dir, "samples.txt"))

    for phase in phases:
        if not phase.records:
            continue
        check_sequence(phase, test, score)
        events = [r for r in phase.records if hasattr(r, "code")]
        for event in events:
            if event.code == EV_TIME_LOST:
                score.check(event.arg in (1, 2, 3, 4),
                            "phase %d: EV_TIME_LOST at %d has a known cause "
                            "(%d)" % (phase.number, event.idx, event.arg))
        if test == "reset_sample":
            score.check(any(e.code == EV_TIME_LOST and e.arg == 2
                            for e in events),
                        "phase %d: the sample reset gives TL_RESTART"
                        % phase.number)
        if test in ("stall", "stall_index"):
            stalls = [e for e in events if e.code == EV_STALL]
            lost = [e for e in events if e.code == EV_TIME_LOST and
                    e.arg == 3]
            score.check(len(stalls) == 1 and len(lost) == 1,
                        "phase %d: one EV_STALL and one TL_STALL" %
                        phase.number)
            if stalls and lost and "stall_index_exact" in phase.expect:
                # The event gives the index of the next sample the sequencer
                # writes, and the 16 samples still in the conditioner are
                # written after it, so it lies exactly 16 below the marker.
                score.check(stalls[0].idx + COND_DELAY == lost[0].idx,
                            "phase %d: EV_STALL index %d is %d below the "
                            "index of the marker %d" %
                            (phase.number, stalls[0].idx, COND_DELAY,
                             lost[0].idx))
            elif stalls and lost:
                # Up to the conditioner delay of samples that arrived
                # before the stop may still follow the EV_STALL index.
                score.check(0 <= lost[0].idx - stalls[0].idx <= COND_DELAY,
                            "phase %d: EV_STALL index %d is at most the "
                            "conditioner delay before the marker %d" %
                            (phase.number, stalls[0].idx, lost[0].idx))
        if test == "gaps":
            score.check(any(e.code == EV_TIME_LOST and e.arg in (1, 4)
                            for e in events),
                        "phase %d: the saturated drop count is time-lost"
                        % phase.number)
        if test == "overrange":
            score.check(any(e.code == EV_TIME_LOST and e.arg == TL_OVERRANGE
                            for e in events),
                        "phase %d: two gaps merged above 255 give "
                        "EV_TIME_LOST with cause 4" % phase.number)
        if test == "arm_gap":
            check_arm_gap(phase, events, score)
        if test not in DMA_TESTS:
            check_invariants(phase, score)
        if test in COMPARED:
            Aligner(model, phase, samples, score, test).check()
    if test == "agc":
        check_agc(entries, phases, samples, model, score)

    with open(os.path.join(run_dir, "check_failures.txt"), "w") as handle:
        for line in score.lines:
            handle.write(line + "\n")
    total_passed = score.passed + (sim_passed[0] if sim_passed else 0)
    total_failed = score.failed + (sim_passed[1] if sim_passed else 0)
    print("checker: %d passed, %d failed" % (score.passed, score.failed))
    print("%d passed, %d failed" % (total_passed, total_failed))
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
