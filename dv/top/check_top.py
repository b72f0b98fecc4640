#!/usr/bin/env python3
import copy
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                "..", "model"))

import sgn_acq  # noqa: E402
import sgn_channel  # noqa: E402
import sgn_loop  # noqa: E402
import sgn_meas  # noqa: E402
import sgn_tlp  # noqa: E402

EV_GAP = 0x01
EV_TIME_LOST = 0x02
EV_DUMP_LOST = 0x03
EV_STALL = 0x04
BLOCK_LEN = 64
PHASE_ONE = 1 << 32

# Samples held in the conditioner delay line, and the FIFO depth
COND_DELAY = 16
CDC_DEPTH = 16

# Sample edges searched around a reset release or a resume for the first
# processed sample.
START_WINDOW = (-2, 40)
RESUME_WINDOW = (-8, 72)

# Tests whose records are compared bit for bit with the model.
COMPARED = {"corr", "overflow", "gaps", "slow_clock", "reset_sample",
            "reset_proc", "reset_pulse", "stall", "stall_index", "reassign",
            "stop", "cmd_b2b", "arm_gap", "overrange", "cmd_wait",
            "dma_commit", "storm", "code_write"}

# Tests of the record path alone, where records may be dropped.
DMA_TESTS = {"dma", "dma_commit"}

# Tests with dropped records whose records are matched to the model's dumps
# by index, and whose missing dumps must equal the dropped records.
KEYED = {"dma_commit"}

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
        self.rewrites = []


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
                if words and (words[0] & 0xFF) == sgn_acq.REC_ACQ:
                    phase.records.append(AcqRecord(words))
                elif words and sgn_meas.is_meas_type(words[0] & 0xFF):
                    phase.records.append(sgn_meas.parse_meas_record(words))
                else:
                    phase.records.append(model.parse_record(words))
            except ValueError as error:
                score.check(False, "phase %d: record at ring offset %s does "
                            "not decode (%s)" % (phase.number, fields["off"],
                                                 error))
        elif kind == "code_rewrite":
            addr = int(fields["addr"])
            score.check(code_ram.get(addr) == int(fields["old"], 16),
                        "phase %s: the word rewritten at %d held the uploaded "
                        "code" % (fields["p"], addr))
            phase.rewrites.append({
                "addr": addr, "data": int(fields["data"], 16),
                "index_before": int(fields["index_before"]),
                "index_after": int(fields["index_after"])})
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


def check_storm(phase, score):
    """Every run ended by the storm delivers a dump made while the record
    writer was stalled, under its own tag."""
    low = int(phase.expect["storm_stall_index"])
    high = int(phase.expect["storm_index"])
    ended = [run for run in phase.runs if run["end"] is not None and
             run["end"][0] >= high]
    score.check(len(ended) > 10, "phase %d: the storm ends %d runs" %
                (phase.number, len(ended)))
    for run in ended:
        held = [r.dump for r in phase.records if hasattr(r, "dump") and
                r.dump.ch == run["ch"] and r.dump.tag == run["tag"] and
                low <= r.dump.idx < high - END_SETTLED]
        score.check(bool(held), "phase %d ch %d: a dump made while the "
                    "writer was stalled (index %d to %d) arrives with the "
                    "old tag %d" % (phase.number, run["ch"], low, high,
                                    run["tag"]))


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

    def run(self, streams, indices, runs, stream=None, code=None):
        """Model dumps of each run, by its position in the phase.

        ``stream`` and ``code`` replace the band stream and the code of the
        configuration when given.
        """
        out = {}
        for run in runs:
            band_stream = streams[run["cfg"].band] if stream is None \
                else stream

            def block_of(issue):
                return int(np.searchsorted(indices, issue + 1024) // BLOCK_LEN)

            rates = [self.model.RateUpd(epoch=epoch, carr_rate=carr,
                                        code_rate=rate, seen=block_of(issue))
                     for epoch, carr, rate, issue in run["rates"]]
            offsets = [self.model.CodeOfs(epoch=epoch, ofs_rate=ofs,
                                          seen=block_of(issue))
                       for epoch, ofs, issue in run["offsets"]]
            out[self.phase.runs.index(run)] = self.model.run_channel(
                band_stream, run["cfg"], run["arm"], block_of(run["issue"]),
                ch=run["ch"], tag=run["tag"], ram=run["ram"], code=code,
                rates=rates, offsets=offsets)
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

    def apply_rewrite(self, rewrite, streams, indices, produced, limit):
        """Model dumps of the runs whose memory code holds a rewritten word.

        A channel reads its code words at the read-ahead of each block, and
        the one that reads the word as it is written may see either, so the
        records must equal the model with the old word before some block B
        and the new word from B on. B is searched between the blocks that
        finished four blocks before the index read ahead of the write and
        the block that starts a block after the index read behind it.
        """
        addr = rewrite["addr"]
        first_end = indices[BLOCK_LEN - 1::BLOCK_LEN]
        low = int(np.searchsorted(first_end, rewrite["index_before"] -
                                  END_SETTLED))
        high = int(np.searchsorted(indices[::BLOCK_LEN],
                                   rewrite["index_after"] + END_LATEST))
        for number in list(produced):
            run = self.phase.runs[number]
            cfg = run["cfg"]
            words = (cfg.len_m1 + 1 + 64 + 63) // 64
            if cfg.src != 1 or not 0 <= (addr - cfg.mem_base) % 2048 < words:
                continue
            ch = run["ch"]
            records = [d for d in self.dumps if d.ch == ch and
                       d.tag == run["tag"] and d.idx < limit]
            old_code = self.model.channel_code(cfg, run["ram"])
            new_ram = dict(run["ram"])
            new_ram[addr] = rewrite["data"]
            new_code = self.model.channel_code(cfg, new_ram)

            def model_with(switch):
                return self.switched(streams[cfg.band], indices, run,
                                     old_code, new_code, switch)

            def matches(dumps):
                expected = [d for d in dumps if d.idx < limit]
                return len(records) <= len(expected) and all(
                    same_dump(e, r) for e, r in zip(expected, records))

            what = "phase %d ch %d" % (self.phase.number, ch)
            self.score.check(not matches(produced[number]),
                             "%s: the records show the rewritten word" % what)
            self.score.check(not matches(model_with(0)),
                             "%s: the records before the write show the old "
                             "word" % what)
            good = [switch for switch in range(low, high + 1)
                    if matches(model_with(switch))]
            print("%s: the new word is first seen in a block from %s of the "
                  "blocks %d to %d allowed" % (what, good or "none", low,
                                               high))
            if self.score.check(bool(good), "%s: the records equal the model "
                                "with the new word from one block on, within "
                                "blocks %d to %d" % (what, low, high)):
                produced[number] = model_with(good[0])
            else:
                produced[number] = model_with(high)

    def switched(self, stream, indices, run, old_code, new_code, switch):
        """Dumps of a run that uses the old code before block ``switch``
        and the new code from it on. The accumulators are sums over samples,
        so the run is modelled twice with the other part of the samples set
        to zero and the sums are added."""
        cut = switch * BLOCK_LEN
        parts = []
        for code, keep in ((old_code, lambda p: p < cut),
                           (new_code, lambda p: p >= cut)):
            part = copy.copy(stream)
            mask = keep(np.arange(len(stream.i)))
            part.i = np.where(mask, stream.i, 0)
            part.q = np.where(mask, stream.q, 0)
            single = self.run(None, indices, [run], stream=part, code=code)
            parts.append(single[self.phase.runs.index(run)])
        dumps = []
        for first, second in zip(*parts):
            if (first.idx, first.flags, first.flag_cnt) != \
                    (second.idx, second.flags, second.flag_cnt):
                raise ValueError("split runs disagree outside the sums")
            acc = [(self.model.wrap_acc(a[0] + b[0]),
                    self.model.wrap_acc(a[1] + b[1]))
                   for a, b in zip(first.acc, second.acc)]
            dumps.append(self.model.Dump(
                ch=first.ch, tag=first.tag, epoch=first.epoch, idx=first.idx,
                flag_cnt=first.flag_cnt, flags=first.flags, acc=acc))
        return dumps

    def compare_keyed(self, produced, limit):
        """Every record below limit equals the model dump at its index.

        Records may be dropped here, so each record is matched to the dump
        of its run with the same index. Every dump settled below limit and
        missing from the ring must be one of the dropped records, which the
        sequence numbers count.
        """
        good = True
        compared = 0
        missing = 0
        for number, model_dumps in produced.items():
            run = self.phase.runs[number]
            ch = run["ch"]
            records = [d for d in self.dumps if d.ch == ch and
                       d.tag == run["tag"] and d.idx < limit]
            by_index = {d.idx: d for d in model_dumps if d.idx < limit}
            previous = None
            for record in records:
                expected = by_index.get(record.idx)
                if expected is None or not same_dump(expected, record):
                    self.score.check(False, "phase %d ch %d: record %s, model "
                                     "%s" % (self.phase.number, ch,
                                             dump_text(record),
                                             dump_text(expected)
                                             if expected else "none"))
                    good = False
                    continue
                if previous is not None and record.idx <= previous:
                    self.score.check(False, "phase %d ch %d: record at %d "
                                     "follows the record at %d" %
                                     (self.phase.number, ch, record.idx,
                                      previous))
                    good = False
                previous = record.idx
                compared += 1
            settle = limit - 4 * BLOCK_LEN
            if run["end"] is not None:
                settle = min(settle, run["end"][0] - END_SETTLED)
            seen = {record.idx for record in records}
            missing += len([d for d in model_dumps
                            if d.idx < settle and d.idx not in seen])
        dropped = 0
        expected_seq = None
        for record in self.phase.records:
            if expected_seq is not None:
                dropped += (record.seq - expected_seq) % (1 << 16)
            expected_seq = (record.seq + 1) % (1 << 16)
        print("phase %d: %d settled dumps missing from the ring, %d records "
              "dropped by their sequence numbers" % (self.phase.number,
                                                     missing, dropped))
        good &= self.score.check(missing == dropped,
                                 "phase %d: the %d dumps missing from the "
                                 "ring are the %d dropped records" %
                                 (self.phase.number, missing, dropped))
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
        for rewrite in self.phase.rewrites:
            self.apply_rewrite(rewrite, streams, indices, produced, limit)
        for dump in self.dumps:
            if dump.idx < limit and run_of(self.phase, dump) is None:
                self.score.check(False, "phase %d: record %s belongs to no "
                                 "ARM" % (self.phase.number, dump_text(dump)))
        if self.test in KEYED:
            good, compared = self.compare_keyed(produced, limit)
        else:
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


def agc_window_fields(windows, number):
    window = windows[number]
    return list(window.bins) + [window.sat, window.blank, window.power]


def check_agc_gaps(entries, phases, samples, model, score):
    """AGC snapshots around an i_clk pause and an i_fe_clk stop.

    Windows count arrived samples. The stop makes no sample edge, so the
    arrived stream runs on across it. The pause drops a run of D edges from
    edge e0 at the full FIFO, and neither is known exactly: the restart is
    found from the snapshots before the pause, D from the bins, SAT and
    POWER of the windows after the hole, and e0 from the windows that hold
    it. Every snapshot is then compared in full with the model run over the
    arrived stream, blanking included.
    """
    segments, orphans = agc_segments(entries)
    if not score.check(len(segments) == 1 and orphans == 0, "agc_gaps: one "
                       "AGC_CTRL write before every snapshot"):
        return
    segment = segments[0]
    size = 1 << segment["log2"]
    snapshots = segment["snapshots"]
    phase = phases[0]
    hints = dict((kind, edge) for kind, edge in phase.hints
                 if kind in ("clk_pause", "clk_resume", "fe_stop"))
    if not score.check(len(hints) == 3, "agc_gaps: the pause and the stop "
                       "are logged"):
        return
    pause, resume, stop = hints["clk_pause"], hints["clk_resume"], \
        hints["fe_stop"]
    rst_n = samples["rst_n"]
    high = np.nonzero(rst_n == 1)[0]
    first = int(high[0])
    score.check(bool(np.all(rst_n[first:] == 1)), "agc_gaps: the sample "
                "reset stays released")
    dc_ctrl, blank_ctrl = phase.cond
    cfgs = [band_cfg(model, dc_ctrl, blank_ctrl, band) for band in (0, 1)]
    raw = {band: (samples[prefix + "_i"], samples[prefix + "_q"])
           for band, prefix in ((0, "l1"), (1, "l5"))}
    for snapshot in snapshots:
        snapshot["window"] = (snapshot["seq"] - segment["seq"] - 1) % SEQ_WRAP
    score.check(not [s for s in snapshots if s["seq"] == segment["seq"]],
                "agc_gaps: every snapshot follows the first window close "
                "after the write")

    # RESTART FROM THE SNAPSHOTS BEFORE THE PAUSE
    tables = {}
    for band in (0, 1):
        flags = np.zeros(len(rst_n), dtype=bool)
        flags[first:] = model.blank_flags(
            raw[band][0][first:], raw[band][1][first:], cfgs[band].blank_en,
            cfgs[band].blank_r, cfgs[band].blank_h)
        tables[band] = agc_cumulative(raw[band][0], raw[band][1], flags)
    before = [s for s in snapshots if s["edge_last"] < pause]
    candidates = None
    for snapshot in before:
        starts = agc_match_positions(tables, snapshot, size, first) - \
            snapshot["window"] * size
        candidates = starts if candidates is None else \
            np.intersect1d(candidates, starts)
    if not score.check(candidates is not None and len(candidates) == 1,
                       "agc_gaps: exactly one restart edge matches the %d "
                       "snapshots before the pause" % len(before)):
        return
    restart = int(candidates[0])

    # DROPPED EDGES: COUNT FROM THE WINDOWS AFTER THE HOLE
    hole_low = pause
    hole_high = resume + AGC_LATENCY
    after = [s for s in snapshots
             if restart + s["window"] * size >= hole_high]
    blank_row = AGC_FIELDS.index("blank")
    counts = []
    for count in range(1, hole_high - hole_low + 1):
        good = True
        for snapshot in after:
            start = restart + snapshot["window"] * size + count
            if start + size >= tables[0].shape[1]:
                good = False
                break
            for band in (0, 1):
                sums = tables[band][:, start + size] - tables[band][:, start]
                seen = np.array(snapshot["values"][band])
                keep = np.arange(len(AGC_FIELDS)) != blank_row
                if not np.array_equal(sums[keep], seen[keep]):
                    good = False
        if good:
            counts.append(count)
    if not score.check(len(after) > 0 and len(counts) == 1,
                       "agc_gaps: exactly one count of dropped edges fits "
                       "the %d snapshots after the pause (%s)" %
                       (len(after), counts[:8])):
        return
    dropped = counts[0]

    # FIRST DROPPED EDGE FROM THE WINDOWS THAT HOLD THE HOLE
    def arrived(hole):
        keep = np.ones(len(rst_n), dtype=bool)
        keep[:first] = False
        keep[hole:hole + dropped] = False
        edges = np.nonzero(keep)[0]
        streams = {}
        for band in (0, 1):
            raw_i = raw[band][0][edges]
            raw_q = raw[band][1][edges]
            blank = model.blank_flags(raw_i, raw_q, cfgs[band].blank_en,
                                      cfgs[band].blank_r, cfgs[band].blank_h)
            streams[band] = (raw_i, raw_q, blank)
        return edges, streams

    last_window = max(s["window"] for s in snapshots)
    stop_at = restart - first + (last_window + 1) * size

    def windows_of(streams):
        return {band: model.agc_windows(
            streams[band][0][restart - first:stop_at],
            streams[band][1][restart - first:stop_at],
            streams[band][2][restart - first:stop_at], segment["log2"])
            for band in (0, 1)}

    spanning = [s for s in snapshots
                if restart + s["window"] * size < hole_high and
                restart + (s["window"] + 1) * size > hole_low]
    holes = []
    for hole in range(hole_low, hole_high + 1):
        edges, streams = arrived(hole)
        windows = windows_of(streams)
        if all(agc_window_fields(windows[band], s["window"]) ==
               s["values"][band] for s in spanning for band in (0, 1)):
            holes.append(hole)
    print("agc_gaps: restart at edge %d, %d edges dropped from one of the "
          "edges %d to %d (%d fit), the pause at edge %d" %
          (restart, dropped, min(holes or [0]), max(holes or [0]),
           len(holes), pause))
    if not score.check(len(spanning) > 0 and len(holes) > 0,
                       "agc_gaps: some first dropped edge fits the %d "
                       "snapshots whose windows hold the hole" %
                       len(spanning)):
        return

    # EVERY SNAPSHOT AGAINST THE MODEL
    # Holes inside a run of equal samples leave the same arrived stream, so
    # the one nearest a FIFO depth after the pause stands for them.
    likely = min(holes, key=lambda hole: abs(hole - pause - CDC_DEPTH))
    edges, streams = arrived(likely)
    windows = windows_of(streams)
    spans = {"pause": 0, "stop": 0}
    blanked = [0, 0]
    for snapshot in snapshots:
        number = snapshot["window"]
        low = edges[restart - first + number * size]
        high_edge = edges[restart - first + (number + 1) * size - 1]
        what = "agc_gaps: seq %d (window %d, edges %d to %d)" % (
            snapshot["seq"], number, low, high_edge)
        score.check(high_edge + COND_DELAY < snapshot["edge_first"],
                    "%s closes before its first AGC_SEQ read (edge %d)" %
                    (what, snapshot["edge_first"]))
        for band in (0, 1):
            expected = agc_window_fields(windows[band], number)
            seen = snapshot["values"][band]
            score.check(seen == expected, "%s band %d equals the model%s" %
                        (what, band, "" if seen == expected else ": " +
                         agc_field_text(seen, expected)))
            blanked[band] += expected[blank_row]
        if low < likely <= high_edge:
            spans["pause"] += 1
        if low < stop <= high_edge:
            spans["stop"] += 1
    print("agc_gaps: %d snapshots compared, %d over the pause and %d over "
          "the stop" % (len(snapshots), spans["pause"], spans["stop"]))
    score.check(spans["pause"] > 0 and spans["stop"] > 0, "agc_gaps: "
                "compared windows span the pause (%d) and the stop (%d)" %
                (spans["pause"], spans["stop"]))
    # The arrived sample just before each gap and the one after it are both
    # blanked on L1, so one saturated run spans the gap.
    across = {}
    for name, edge in (("pause", likely), ("stop", stop)):
        position = int(np.searchsorted(edges, edge))
        across[name] = bool(streams[0][2][position - 1] and
                            streams[0][2][position])
    score.check(all(across.values()), "agc_gaps: a blanked run on L1 spans "
                "the pause and the stop (%s)" % across)
    score.check(blanked[0] > 0 and blanked[1] > 0, "agc_gaps: the compared "
                "windows hold blanked samples on both bands")


# LOOP PROCESSOR AND MEASUREMENT LATCH
# Tests with the loop processor closed around the channels. Their
# correlator records come from the closed-loop model, and their measurement
# records from the latch model at the snapshots of that run.
LOOP_TESTS = {"loop_ca", "loop_l5", "loop_e1", "loop_pilot", "loop_edge",
              "loop_weak", "loop_meas", "loop_reassign"}

# Tests where sets may be dropped because both banks are held.
OVERRUN_TESTS = {"loop_meas"}

# Tests whose tracking is compared with the generator's truth. The others
# are too short for the settling time below, or span data-bit edges on
# purpose, and compare their records only.
TRUTH_TESTS = {"loop_ca", "loop_l5", "loop_weak", "loop_e1", "loop_pilot",
               "acq_arm"}

# A LOOP command lands between the index read before it and the one after,
# and a dump reaches the loop processor within a few blocks of its sample,
# so a dump this far outside those reads is certain to be on one side.
LOOP_MARGIN = 6 * BLOCK_LEN

# The measurement latch arms a target within a few blocks of the response
# to the command that gives it, and arms the next target within as many
# samples of a mark, a delay the specification leaves open.
LATCH_MARGIN = 4 * BLOCK_LEN

# The mode array copied at a mark holds every dump made this long before the
# mark sample, and no dump made after it.
LOCK_SETTLE = 4 * BLOCK_LEN

# Truth checks start once the channel is in PLL mode and settled: three
# intervals after it enters PLL mode through the phase threshold of a 1 ms
# loop, and otherwise the longer of 20 ms and eight intervals, which is what
# the phase lock of a loop without a phase threshold or with 4 ms intervals
# took in runs of the model.
# Code: five times the thermal jitter of the DLL at its C/N0 plus the sample
# grid (60 samples per C/A or E1 chip; 6 per L5 chip, where the
# early-minus-late ratio moves in steps of 1/6 chip). Carrier phase: the
# phase of the NCO less the true phase stays constant modulo half a cycle
# (Costas). The 16-step carrier table can make the prompt phase wander by up
# to about 1/32 cycle either way as the Doppler moves it across the steps,
# so two sets may differ by 1/16 cycle, plus five times the PLL jitter.
# Doppler:
# the commanded rate carries the proportional PLL term, 0.15 of a phase
# error of up to 0.1 cycle per 1 ms update, plus the integrator's noise. At
# 35 dB-Hz the 1 ms Costas discriminator alone reads 0.063 cycle rms, which
# the proportional term turns into 9.4 Hz rms, and the tolerance is five
# times that.
SETTLE_INTERVALS = 3
SETTLE_SAMPLES = 20 * 61380
SETTLE_SLOW_INTERVALS = 8
P_TH_NONE = 0xFFFF
CODE_TOL = {"C/A": 0.05, "L5": 0.12, "E1": 0.05, "E5a": 0.12}
CODE_TOL_WEAK = 0.2
CARRIER_TOL = 0.08
CARRIER_TOL_WEAK = 0.15
WEAK_CN0 = 40.0
DOPPLER_TOL_HZ = 20.0
DOPPLER_TOL_WEAK_HZ = 50.0
MODE_PLL = 2
FS_HZ = 61.38e6


def signed64(value):
    value &= (1 << 64) - 1
    return value - (1 << 64) if value >> 63 else value


class SatTruth:
    """A satellite of the signal generator, as the testbench logged it."""

    def __init__(self, fields):
        self.name = fields["name"]
        self.band = int(fields["band"])
        self.code_len = int(fields["code_len"])
        self.chip_hz = float(fields["chip_hz"])
        self.carrier_hz = float(fields["carrier_hz"])
        self.delay = float(fields["delay"])
        self.doppler = float(fields["doppler"])
        self.doppler_rate = float(fields["doppler_rate"])
        self.phase0 = float(fields["carr_phase0"])
        self.cn0 = float(fields["cn0"])
        self.bit_epochs = int(fields["bit_epochs"])
        self.data = [int(bit) for bit in fields["data"]]
        self.if_hz = float(fields.get("if_hz", 0.0))

    def code_phase(self, edge):
        t = edge / FS_HZ
        cycles = self.doppler * t + 0.5 * self.doppler_rate * t * t
        return (self.delay + self.chip_hz * t +
                cycles * self.chip_hz / self.carrier_hz)

    def carr_phase(self, edge):
        t = edge / FS_HZ
        return (self.phase0 + (self.if_hz + self.doppler) * t +
                0.5 * self.doppler_rate * t * t)

    def doppler_at(self, edge):
        """Carrier frequency at the channel's NCO, IF included."""
        return self.if_hz + self.doppler + self.doppler_rate * edge / FS_HZ

    def data_bit(self, epoch):
        if epoch < 0:
            return self.data[0]
        return self.data[(epoch // self.bit_epochs) % len(self.data)]

    def kind(self):
        if self.band:
            return "E5a" if self.code_len == 10230 and "e5a" in self.name \
                else "L5"
        return "E1" if self.code_len == 4092 else "C/A"


class LoopInputs:
    """The loop and latch inputs of one phase from the host log."""

    def __init__(self):
        self.profiles = {}
        self.aid = None
        self.loops = []  # (ch, LoopCfg, index_at_issue, index_done)
        self.meas = []  # (kind, value, index_at_issue, index_done)
        self.sats = {}  # (ch, tag) of the ARM -> SatTruth
        self.status = {}
        self.regvals = {}


def loop_inputs(entries):
    """LoopInputs by phase number."""
    phases = {}
    current_sat = {}

    def get(fields):
        number = int(fields.get("p", 0))
        return phases.setdefault(number, LoopInputs())

    for kind, fields, _ in entries:
        if kind == "prof":
            values = [int(fields["r%d" % r]) for r in range(9)]
            coefs = [sgn_tlp.Coef.unpack(value) for value in values[:7]]
            get(fields).profiles[int(fields["idx"])] = sgn_tlp.Profile(
                *coefs, f_th=values[7] & 0xFFFF,
                f_drop=(values[7] >> 16) & 0xFFFF, p_th=values[8] & 0xFFFF,
                lock_cnt=(values[8] >> 16) & 0xFF,
                smooth=(values[8] >> 24) & 0xF)
        elif kind == "aid":
            get(fields).aid = (int(fields["l1"]), int(fields["l5"]))
        elif kind == "loop":
            control = int(fields["ctrl"])
            coh_len = min(max((control >> 8) & 0x1F, 1), 20)
            cfg = sgn_tlp.LoopCfg(enable=control & 1,
                                  pilot=(control >> 1) & 1,
                                  edge_valid=(control >> 2) & 1,
                                  profile=(control >> 4) & 7,
                                  coh_len=coh_len,
                                  edge_epoch=int(fields["edge"]) & 0xFFFF)
            get(fields).loops.append((int(fields["ch"]), cfg,
                                      int(fields["index_at_issue"]),
                                      int(fields["index_done"])))
        elif kind == "meas":
            get(fields).meas.append((fields["kind"], int(fields["value"]),
                                     int(fields["index_at_issue"]),
                                     int(fields["index_done"])))
        elif kind == "sat":
            current_sat[(int(fields.get("p", 0)), int(fields["ch"]))] = \
                SatTruth(fields)
        elif kind == "arm":
            key = (int(fields.get("p", 0)), int(fields["ch"]))
            if key in current_sat:
                get(fields).sats[(int(fields["ch"]), int(fields["tag"]))] = \
                    current_sat[key]
        elif kind == "measstat":
            get(fields).status[fields["when"]] = (int(fields["status"]),
                                                  int(fields["overrun"]))
        elif kind == "regval":
            get(fields).regvals.setdefault(fields["name"], []).append(
                int(fields["value"]))
    return phases


class LoopChecker(Aligner):
    """Aligner whose runs are closed through the loop processor model, and
    which then checks the measurement records and the tracking against the
    generator's truth."""

    def __init__(self, model, phase, samples, score, test, inputs):
        super().__init__(model, phase, samples, score, test)
        self.inputs = inputs
        self.headers = [r for r in phase.records
                        if isinstance(r, sgn_meas.MeasHeader)]
        self.channel_records = [r for r in phase.records
                                if isinstance(r, sgn_meas.MeasChannel)]
        self.full = False
        self.results = {}
        self.marks = []
        self.segments = None
        self.indices = None

    # CLOSED LOOP
    def run(self, streams, indices, runs):
        if self.full:
            self.marks = self.latch_marks(indices)
            positions = sorted({mark.position for mark in self.marks})
            self.indices = indices
        else:
            positions = []
        tlp = sgn_loop.new_tlp(sorted(self.inputs.profiles.items()),
                               self.inputs.aid)
        actions = {}
        for ch, cfg, issue, done in self.inputs.loops:
            actions.setdefault(ch, []).append(sgn_loop.LoopAction(
                after_idx=issue - LOOP_MARGIN, before_idx=done + LOOP_MARGIN,
                cfg=cfg))
        for ch in actions:
            actions[ch].sort(key=lambda action: action.before_idx)
        out = {}
        ordered = sorted(runs, key=lambda run: run["issue"])
        for run in ordered:
            number = self.phase.runs.index(run)
            stream = streams[run["cfg"].band]

            def block_of(issue):
                return int(np.searchsorted(indices, issue + 1024) //
                           BLOCK_LEN)

            rates = [self.model.RateUpd(epoch=epoch, carr_rate=carr,
                                        code_rate=code, seen=block_of(issue))
                     for epoch, carr, code, issue in run["rates"]]
            offsets = [self.model.CodeOfs(epoch=epoch, ofs_rate=ofs,
                                          seen=block_of(issue))
                       for epoch, ofs, issue in run["offsets"]]
            # A run ended by a command makes no dump after the latest index
            # the command can have landed at, and its dumps reach the loop
            # processor before those of the next run.
            stop_block = None
            if run["end"] is not None:
                first, last = run["end"]
                latest = first + 8 * BLOCK_LEN if last is None else \
                    last + END_LATEST
                stop_block = int(np.searchsorted(indices, latest)) // \
                    BLOCK_LEN + 1
            loop_run = sgn_loop.LoopRun(
                ch=run["ch"], tag=run["tag"], cfg=run["cfg"], arm=run["arm"],
                arm_block=block_of(run["issue"]), ram=run["ram"],
                stop_block=stop_block, rates=rates, offsets=offsets,
                loop_actions=actions.setdefault(run["ch"], []))
            result = sgn_loop.closed_loop(stream, loop_run, tlp, positions)
            out[number] = result.dumps
            self.results[number] = result
        return out

    def compare_all(self, fixed, end_index):
        self.full = True
        self.segments = fixed
        # The stream also covers the last measurement epoch recorded
        if self.headers:
            end_index = max(end_index, max(header.latched for header in
                                           self.headers) + BLOCK_LEN)
        super().compare_all(fixed, end_index)
        if self.indices is None:
            return
        for result in self.results.values():
            for text in result.ambiguous:
                self.score.check(False, "phase %d: %s" % (self.phase.number,
                                                          text))
        self.check_slots()
        self.check_meas(end_index)
        if self.test in TRUTH_TESTS:
            self.check_truth()

    def edge_of(self, index):
        """Sample edge of a sample index, from the aligned segments."""
        offset = None
        for first, _, segment_offset in self.segments:
            if index >= first:
                offset = segment_offset
        return index + offset

    # DUMPS INSIDE SLOTS
    def check_slots(self):
        offsets = []
        for result in self.results.values():
            for dump in result.dumps:
                position = int(np.searchsorted(self.indices, dump.idx))
                if position < len(self.indices) and \
                        self.indices[position] == dump.idx:
                    offsets.append(position % BLOCK_LEN)
        inside = [value for value in offsets if 0 < value < BLOCK_LEN - 1]
        print("phase %d: %d of %d dump samples at block offsets 1 to 62" %
              (self.phase.number, len(inside), len(offsets)))
        self.score.check(len(inside) > 0, "phase %d: dumps fall inside "
                         "slots, not only on block edges (%d of %d)" %
                         (self.phase.number, len(inside), len(offsets)))

    # MEASUREMENT LATCH
    def rearm_delays(self, indices, marks):
        """Delay before the target after each mark is armed, taken from the
        header of the next set when that set was marked late, within
        LATCH_MARGIN."""
        delays = {}
        headers = {header.set_num: header for header in self.headers}
        for mark, following in zip(marks, marks[1:]):
            header = headers.get(following.set_num)
            if header is None or not header.moved:
                continue
            delay = int(np.searchsorted(indices, header.latched)) - \
                (mark.position + 1)
            if 0 <= delay <= LATCH_MARGIN:
                delays[mark.set_num] = delay
        return delays

    def latch_actions(self, indices, chosen=None):
        actions = []
        for number, (kind, value, issue, done) in \
                enumerate(self.inputs.meas):
            early = int(np.searchsorted(indices, issue))
            at = early if chosen is None else chosen.get(number, early)
            actions.append(sgn_meas.MeasAction(at=at, kind=kind, value=value))
        return actions

    def matched(self, marks):
        by_set = {mark.set_num: mark for mark in marks}
        count = 0
        for header in self.headers:
            mark = by_set.get(header.set_num)
            if mark is not None and mark.latched == header.latched and \
                    mark.requested == header.requested:
                count += 1
        return count

    def latch_marks(self, indices):
        """Marks of the latch, with each host setting placed where it
        explains the most header records within its window."""
        chosen = {}
        marks = sgn_meas.mark_epochs(indices, self.latch_actions(indices))
        for number, (kind, value, issue, done) in \
                enumerate(self.inputs.meas):
            early = int(np.searchsorted(indices, issue))
            late = int(np.searchsorted(indices, done + LATCH_MARGIN))
            candidates = {early, late}
            for mark in marks:
                if early <= mark.position < late:
                    candidates.add(mark.position + 1)
            for header in self.headers:
                if header.requested == value and kind in ("load", "oneshot"):
                    position = int(np.searchsorted(indices, header.latched))
                    if early <= position <= late:
                        candidates.add(position)
            best = None
            for at in sorted(candidates):
                trial = dict(chosen)
                trial[number] = at
                trial_marks = sgn_meas.mark_epochs(
                    indices, self.latch_actions(indices, trial))
                score = self.matched(trial_marks)
                if best is None or score > best[0]:
                    best = (score, at, trial_marks)
            chosen[number] = best[1]
            marks = best[2]
        actions = self.latch_actions(indices, chosen)
        for _ in range(4):
            delays = self.rearm_delays(indices, marks)
            marks = sgn_meas.mark_epochs(indices, actions,
                                         rearm_delays=delays)
        return marks

    def lock_candidates(self, ch, latched):
        """Mode array entries of a channel that the latch may copy."""
        history = []
        recorded = {(d.ch, d.tag, d.idx) for d in self.dumps}
        for number, result in self.results.items():
            end = self.phase.runs[number]["end"]
            for dump, entry in zip(result.dumps, result.locks):
                if dump.ch != ch:
                    continue
                # Near the end of a run, a dump counts only if it was made
                if end is not None and dump.idx >= end[0] - END_SETTLED \
                        and dump.key() not in recorded:
                    continue
                history.append((dump.idx, entry))
        history.sort(key=lambda item: item[0])
        settled = [entry for idx, entry in history
                   if idx <= latched - LOCK_SETTLE]
        candidates = [settled[-1] if settled else sgn_tlp.LockEntry()]
        candidates += [entry for idx, entry in history
                       if latched - LOCK_SETTLE < idx <= latched]
        return candidates

    def snapshots_at(self, mark):
        """Running snapshots at a mark by channel, and channels whose run
        may or may not have ended at it."""
        chosen = {}
        unsure = set()
        for number, result in self.results.items():
            run = self.phase.runs[number]
            for snap in result.snapshots:
                if snap.idx != mark.latched:
                    continue
                if run["end"] is not None:
                    first, last = run["end"]
                    if mark.latched >= first - END_SETTLED:
                        if last is None or \
                                mark.latched < last + END_LATEST:
                            unsure.add(snap.ch)
                        continue
                previous = chosen.get(snap.ch)
                if previous is None or previous[0] < run["issue"]:
                    chosen[snap.ch] = (run["issue"], snap)
        return {ch: item[1] for ch, item in chosen.items()}, unsure

    def check_meas(self, end_index):
        number = self.phase.number
        records = [r for r in self.phase.records
                   if isinstance(r, (sgn_meas.MeasHeader,
                                     sgn_meas.MeasChannel))]
        if not self.score.check(bool(self.headers), "phase %d: measurement "
                                "header records written" % number):
            return

        # ORDER: header, then channels in ascending order
        order_ok = True
        current = None
        last_ch = -1
        for record in records:
            if isinstance(record, sgn_meas.MeasHeader):
                current = record.set_num
                last_ch = -1
            elif record.set_num != current or record.ch <= last_ch:
                order_ok = False
            else:
                last_ch = record.ch
        self.score.check(order_ok, "phase %d: each set is a header record "
                         "followed by its channel records in ascending "
                         "channel order" % number)

        by_set = {mark.set_num: mark for mark in self.marks}
        recorded = {header.set_num for header in self.headers}
        last_compared = max(recorded)
        limit = end_index - 8 * BLOCK_LEN
        dropped = sorted(mark.set_num for mark in self.marks
                         if mark.set_num not in recorded and
                         mark.set_num < last_compared)
        if self.test in OVERRUN_TESTS:
            self.score.check(bool(dropped), "phase %d: sets %s dropped "
                             "while both banks were held" %
                             (number, dropped[:8]))
        else:
            missing = [mark.set_num for mark in self.marks
                       if mark.set_num not in recorded and
                       mark.latched < limit]
            self.score.check(not missing, "phase %d: every epoch marked "
                             "before the end has its records (missing sets "
                             "%s)" % (number, missing[:8]))

        channels_by_set = {}
        for record in self.channel_records:
            channels_by_set.setdefault(record.set_num, []).append(record)
        compared = 0
        channel_compared = 0
        for header in self.headers:
            mark = by_set.get(header.set_num)
            if mark is None:
                self.score.check(False, "phase %d: header %s has no model "
                                 "epoch" % (number,
                                            sgn_meas.header_text(header)))
                continue
            snaps, unsure = self.snapshots_at(mark)
            if unsure:
                self.score.check(False, "phase %d: set %d lies where the "
                                 "runs of channels %s may have ended" %
                                 (number, header.set_num, sorted(unsure)))
                continue
            expected = sgn_meas.expected_set(
                mark, snaps, {ch: self.lock_candidates(ch, mark.latched)
                              for ch in snaps})
            overrun = min(sgn_meas.OVERRUN_MAX,
                          sum(1 for value in dropped
                              if value < header.set_num))
            problems = sgn_meas.compare_header(expected.header(), header,
                                               (overrun, overrun))
            self.score.check(not problems, "phase %d: header %s: %s" %
                             (number, sgn_meas.header_text(header),
                              "; ".join(problems) or "equal"))
            seen = {record.ch: record
                    for record in channels_by_set.get(header.set_num, [])}
            self.score.check(sorted(seen) == sorted(expected.channels),
                             "phase %d set %d: channel records %s, model %s" %
                             (number, header.set_num, sorted(seen),
                              sorted(expected.channels)))
            for ch, candidates in expected.channels.items():
                if ch not in seen:
                    continue
                problems = sgn_meas.compare_channel(candidates, seen[ch])
                self.score.check(not problems, "phase %d set %d ch %d: %s" %
                                 (number, header.set_num, ch,
                                  "; ".join(problems) or "equal"))
                channel_compared += 1
            compared += 1
        print("phase %d: %d measurement sets and %d channel records compared "
              "with the model (%d sets dropped)" % (number, compared,
                                                    channel_compared,
                                                    len(dropped)))
        final = self.inputs.status.get("end")
        if final is not None:
            self.score.check(final[1] == len(dropped),
                             "phase %d: MEAS_OVERRUN %d at the end equals the "
                             "%d sets dropped" % (number, final[1],
                                                  len(dropped)))
        for header in self.headers:
            self.meas_expect(header)

    def meas_expect(self, header):
        expect = self.phase.expect
        number = self.phase.number
        if "meas_gap_target" in expect and \
                header.requested == int(expect["meas_gap_target"]):
            gaps = [e for e in self.gap_events
                    if e.idx - e.arg <= header.requested < e.idx]
            self.score.check(header.moved == 1 and len(gaps) == 1 and
                             header.latched == gaps[0].idx,
                             "phase %d: the epoch %d inside a gap is marked "
                             "at the first sample after it, moved (latched "
                             "%d, moved %d)" % (number, header.requested,
                                                header.latched, header.moved))
        if "reassign_oneshot" in expect and \
                header.requested == int(expect["reassign_oneshot"]):
            records = [r for r in self.channel_records
                       if r.set_num == header.set_num and r.ch == 0]
            self.score.check(header.oneshot == 1 and len(records) == 1 and
                             records[0].lock_flags == 0 and
                             records[0].tag == max(run["tag"] for run in
                                                   self.phase.runs
                                                   if run["ch"] == 0),
                             "phase %d: the one-shot between the new start "
                             "and the first new dump records channel 0 "
                             "under its new tag with no lock flags" % number)

    # TRACKING AGAINST THE GENERATOR
    def check_truth(self):
        number = self.phase.number
        for run_number, result in self.results.items():
            run = self.phase.runs[run_number]
            sat = self.inputs.sats.get((run["ch"], run["tag"]))
            cfgs = [cfg for ch, cfg, _, _ in self.inputs.loops
                    if ch == run["ch"]]
            if not cfgs or not cfgs[-1].enable:
                continue
            if not self.score.check(sat is not None, "phase %d ch %d: the "
                                    "log gives the satellite of the loop" %
                                    (number, run["ch"])):
                continue
            what = "phase %d ch %d (%s)" % (number, run["ch"], sat.name)
            modes = "".join(str(report.mode) for report in result.reports)
            print("%s: modes after each dump %s" % (what, modes))
            # The loop processor tags an update with the first epoch that has
            # not begun at the dump sample, so its updates are never late.
            late = [dump.idx for dump in self.dumps
                    if dump.ch == run["ch"] and dump.tag == run["tag"] and
                    dump.flags & 1]
            self.score.check(not late, "%s: no correlator record of the "
                             "loop carries late (%d of %d do, the first at "
                             "%s)" % (what, len(late), len(result.dumps),
                                      late[0] if late else "-"))
            pll = [dump.idx for dump, report in zip(result.dumps,
                                                    result.reports)
                   if report.mode == MODE_PLL]
            records = [r for r in self.channel_records
                       if r.ch == run["ch"] and r.tag == run["tag"]]
            if not self.score.check(bool(pll), "%s: the loop reaches PLL "
                                    "mode" % what):
                continue
            self.score.check(any(report.mode == 1
                                 for report in result.reports) or
                             result.reports[0].mode != 0,
                             "%s: the loop passes FLL-assisted PLL on the "
                             "way to PLL" % what)
            period = (run["arm"].period >> 16) + 1
            profile = self.inputs.profiles.get(cfgs[-1].profile,
                                               sgn_tlp.Profile())
            interval = period * cfgs[-1].length()
            if profile.p_th < P_TH_NONE and interval < 2 * 61380:
                settle = pll[0] + SETTLE_INTERVALS * interval
            else:
                settle = pll[0] + max(SETTLE_SAMPLES,
                                      SETTLE_SLOW_INTERVALS * interval)
            headers = {h.set_num: h for h in self.headers}
            weak = sat.cn0 < WEAK_CN0
            code_tol = CODE_TOL_WEAK if weak else CODE_TOL[sat.kind()]
            carrier_tol = CARRIER_TOL_WEAK if weak else CARRIER_TOL
            doppler_tol = DOPPLER_TOL_WEAK_HZ if weak else DOPPLER_TOL_HZ
            diffs = []
            worst = [0.0, 0.0, 0.0]
            checked = 0
            for record in records:
                header = headers.get(record.set_num)
                if header is None or header.latched < settle:
                    continue
                edge = self.edge_of(header.latched)
                truth = sat.code_phase(edge)
                truth_epoch = int(np.floor(truth / sat.code_len))
                # An acquisition arm numbers the epochs from the job's label
                labelled = record.epoch + run.get("epoch_offset", 0)
                epoch = truth_epoch + ((labelled - truth_epoch + 0x8000)
                                       % 0x10000) - 0x8000
                phase_value = (epoch * sat.code_len + record.chip +
                               record.code_frac / 2.0 ** 32)
                code_err = truth - phase_value
                nco = signed64((record.carr_cyc << 32) |
                               record.carr_phase) / 2.0 ** 32
                diffs.append(nco - sat.carr_phase(edge))
                doppler = record.carr_rate * FS_HZ / 2.0 ** 32
                doppler_err = doppler - sat.doppler_at(edge)
                worst[0] = max(worst[0], abs(code_err))
                worst[2] = max(worst[2], abs(doppler_err))
                self.score.check(abs(code_err) <= code_tol,
                                 "%s set %d: code phase %.4f chip off the "
                                 "truth (tolerance %.3f)" %
                                 (what, record.set_num, code_err, code_tol))
                self.score.check(abs(doppler_err) <= doppler_tol,
                                 "%s set %d: carrier rate %.2f Hz off the "
                                 "Doppler (tolerance %.1f)" %
                                 (what, record.set_num, doppler_err,
                                  doppler_tol))
                checked += 1
            if diffs:
                # Costas: the offset is constant modulo half a cycle
                base = diffs[0]
                for value in diffs:
                    step = (value - base + 0.25) % 0.5 - 0.25
                    worst[1] = max(worst[1], abs(step))
                self.score.check(worst[1] <= carrier_tol,
                                 "%s: carrier phase continuous, NCO less "
                                 "truth within %.3f cycle modulo 0.5 over %d "
                                 "sets (worst %.4f)" % (what, carrier_tol,
                                                        len(diffs),
                                                        worst[1]))
            self.score.check(checked >= 2, "%s: at least two measurement "
                             "sets after PLL mode to compare with the truth "
                             "(%d)" % (what, checked))
            print("%s: PLL from index %d, %d sets against the truth, worst "
                  "code %.4f chip, carrier %.4f cycle, Doppler %.2f Hz" %
                  (what, pll[0], checked, worst[0], worst[1], worst[2]))


def check_edges(phase, checker, score):
    """Intervals over data transitions with the edge one epoch off (edge
    epoch 1), and none over a bit edge with the edge on the bits (edge
    epoch 0)."""
    spans = {}
    for run_number, result in checker.results.items():
        run = phase.runs[run_number]
        sat = checker.inputs.sats.get((run["ch"], run["tag"]))
        if not score.check(sat is not None, "phase %d ch %d: the log gives "
                           "the satellite" % (phase.number, run["ch"])):
            continue
        for dump, report, cfg in zip(result.dumps, result.reports,
                                     result.cfgs):
            if not report.closed or not cfg.edge_valid:
                continue
            length = cfg.length()
            truth_epoch = int(np.floor(sat.code_phase(checker.edge_of(
                dump.idx)) / sat.code_len)) - 1
            last = truth_epoch + ((dump.epoch - truth_epoch + 0x8000) %
                                  0x10000) - 0x8000
            epochs = range(last - length + 1, last + 1)
            over_edge = len({epoch // sat.bit_epochs for epoch in epochs}) > 1
            transition = len({sat.data_bit(epoch) for epoch in epochs}) > 1
            counts = spans.setdefault(cfg.edge_epoch, [0, 0, 0])
            counts[0] += 1
            counts[1] += int(over_edge)
            counts[2] += int(transition)
    print("phase %d: closed intervals, over a bit edge and over a data "
          "transition, by edge epoch: %s" % (phase.number, spans))
    off = spans.get(1, [0, 0, 0])
    on = spans.get(0, [0, 0, 0])
    score.check(off[2] > 0, "phase %d: with the edge one epoch off, a closed "
                "interval spans a data transition (%d of %d closed)" %
                (phase.number, off[2], off[0]))
    score.check(on[0] > 0 and on[1] == 0, "phase %d: with the edge on the "
                "bits, intervals close (%d) and none spans a bit edge (%d)" %
                (phase.number, on[0], on[1]))


def check_reassign(phase, checker, score):
    """The last dump of the run ended by the reassignment was held in the
    record path while the ASSIGN and ARM landed. Its interval closes, so
    the loop processor sends an update under the old tag, which the arbiter
    must discard. The new run is compared with the model without it."""
    runs = [(number, run) for number, run in enumerate(phase.runs)
            if run["ch"] == 0]
    if len(runs) < 2 or runs[-2][0] not in checker.results:
        score.check(False, "phase %d: channel 0 has two runs" % phase.number)
        return
    number, run = runs[-2]
    result = checker.results[number]
    held = [d.idx for d in checker.dumps if d.ch == 0 and
            d.tag == run["tag"]]
    last = max(held) if held else None
    stale = [position for position, _, _ in result.updates
             if result.dumps[position].idx == last]
    score.check(bool(stale), "phase %d: the last dump of the old run of "
                "channel 0 (at %s) closes an interval, so an update under "
                "the old tag follows the reassignment" % (phase.number, last))


def loop_invariant_phase(phase, checker):
    """The phase with the loop processor's updates added to the rates of its
    runs, for the model-free invariants."""
    copy_phase = copy.copy(phase)
    copy_phase.runs = []
    for number, run in enumerate(phase.runs):
        run = dict(run)
        result = checker.results.get(number)
        if result is not None:
            run["rates"] = list(run["rates"]) + [
                (item.epoch, item.carr_rate, item.code_rate, None)
                for _, _, item in result.updates]
        copy_phase.runs.append(run)
    return copy_phase


# ACQUISITION
ACQ_TESTS = {"acq_cold", "acq_arm", "acq_queue"}
MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
SEQ_FIELD = 0xFFFF << 32

# Processing cycles per sample period at the nominal clocks.
CLK_PER_SAMPLE = 6

# A word reaches the resampler within a few blocks of the sample index read
# around the host access that placed it, so a push, the ENABLE write or a
# poll of ACQ_JOBS_DONE is placed within this many sample periods of the
# indices read around it.
ACQ_INDEX_MARGIN = 4 * BLOCK_LEN + 64

# The interface's requirement on the C/A search of 21 bins, K = 10 and N =
# 4,096 pushed when the ring already holds 10 ms.
ACQ_TIME_LIMIT = 2_000_000

# Truth: code phase within a quarter chip, Doppler within one bin.
ACQ_CODE_TOL = 0.25


class AcqRecord:
    """One acquisition record as read from the ring."""

    def __init__(self, words):
        if ((words[0] >> 8) & 0xFF) != sgn_acq.REC_UNITS or len(words) != 8:
            raise ValueError("acquisition record with %d units" %
                             ((words[0] >> 8) & 0xFF))
        self.words = list(words)
        head = words[0]
        self.seq = (head >> 32) & 0xFFFF
        self.ch = (head >> 16) & 0xFF
        self.tag = (head >> 24) & 0xFF
        self.job_id = (head >> 48) & 0xFF
        self.flags = (head >> 56) & 0xFF
        self.cap_num = (words[1] >> 48) & 0xFFFF
        self.lag = words[3] & 0x3FFF
        self.job_time = words[3] >> 32
        self.n_last = words[4] & MASK48
        self.rho_last = words[5] & MASK32
        self.f = sgn_acq.signed32(words[5] >> 32)
        self.target = words[6]
        self.period = words[7] & ((1 << 40) - 1)

    def text(self):
        return ("job %d flags %s cap %d n_last %d rho 0x%08x" %
                (self.job_id, sgn_acq.flag_text(self.flags), self.cap_num,
                 self.n_last, self.rho_last))


def acq_job_from_regs(regs, tag):
    """The job a push queues, from the staging registers the host wrote."""
    def lfsr(first, second):
        return sgn_acq.LfsrCfg(
            taps=first & 0xFFFF, init=(first >> 16) & 0xFFFF,
            stages_m1=second & 0xF, reload_en=(second >> 4) & 1,
            reload_idx=(second >> 8) & 0x3FFF)
    code = sgn_acq.AcqCode(
        src=regs[0] & 1, boc=(regs[0] >> 1) & 1,
        len_m1=(regs[0] >> 2) & 0x3FFF, mem_base=(regs[0] >> 16) & 0x7FF,
        lfsr1=lfsr(regs[1], regs[2]), lfsr2=lfsr(regs[3], regs[4]),
        rate=regs[5])
    job = sgn_acq.AcqJob(
        id=regs[6] & 0xFF, reuse=(regs[6] >> 8) & 1,
        size_16k=(regs[6] >> 9) & 1, k=(regs[6] >> 10) & 0x1F,
        nbins=(regs[6] >> 16) & 0x7F, excl=(regs[6] >> 24) & 0x1F,
        prod_shift=regs[7] & 0xF, pwr_shift=(regs[7] >> 8) & 0x1F,
        center=sgn_acq.signed32(regs[8]), step=sgn_acq.signed32(regs[9]),
        win_start=regs[10] & 0x3FFF, win_len=(regs[10] >> 16) & 0x7FFF,
        th_noise=regs[11] & 0xFFFF, th_second=(regs[11] >> 16) & 0xFFFF,
        arm_en=regs[12] & 1, sec_idx=(regs[12] >> 1) & 0x7F,
        ch=(regs[12] >> 8) & 0x3F, epoch=(regs[12] >> 16) & 0xFFFF,
        tag=tag if regs[12] & 1 else 0, code_rate0=regs[13],
        period0=regs[14] | ((regs[15] & 0xFF) << 32), per_aid=regs[16],
        code=code)
    return sgn_acq.clamp_job(job)


class AcqInputs:
    """Host actions of the acquisition tests, by phase."""

    def __init__(self):
        self.settings = []  # (AcqCfg, index_at_issue, index_done)
        self.pushes = []  # dicts: job, refused, issue, done, ram
        self.done = {}  # record count -> (index_before, index_after)
        self.sats = {}  # job id -> (present, SatTruth)
        self.results = []  # (records presented, 16 register values)
        self.aid = sgn_acq.AID_L1_RESET


def acq_inputs(entries):
    phases = {}
    code_ram = {}

    def get(fields):
        return phases.setdefault(int(fields.get("p", 0)), AcqInputs())

    for kind, fields, words in entries:
        if kind == "code":
            code_ram[int(fields["addr"])] = int(fields["data"], 16)
        elif kind == "acqcfg":
            control = int(fields["ctrl"])
            cfg = sgn_acq.AcqCfg(enable=control & 1,
                                 rs_shift=(control >> 8) & 0xF,
                                 if_rate=int(fields["if"]) & MASK32,
                                 rs_rate=int(fields["rs_rate"]),
                                 rs_period=int(fields["rs_period"]))
            get(fields).settings.append((cfg, int(fields["index_at_issue"]),
                                         int(fields["index_done"])))
        elif kind == "acqjob":
            regs = [int(fields["r%d" % r]) for r in range(17)]
            get(fields).pushes.append({
                "job": acq_job_from_regs(regs, int(fields["tag"])),
                "refused": int(fields["refused"]),
                "issue": int(fields["index_at_issue"]),
                "done": int(fields["index_done"]), "ram": dict(code_ram)})
        elif kind == "acqdone":
            get(fields).done[int(fields["count"])] = (
                int(fields["index_before"]), int(fields["index_after"]))
        elif kind == "acqsat":
            get(fields).sats[int(fields["id"])] = (int(fields["present"]),
                                                   SatTruth(fields))
        elif kind == "acqres":
            get(fields).results.append((int(fields["done"]), words))
        elif kind == "aid":
            get(fields).aid = int(fields["l1"])
    return phases


def edge_of_segments(segments, index):
    offset = None
    for first, _, segment_offset in segments:
        if index >= first:
            offset = segment_offset
    return index + offset


class AcqStreamMixin:
    """Keeps the aligned segments and the L1 stream of the acquisition
    records, which reach past the last correlator record."""

    acq_end = 0

    def compare_all(self, fixed, end_index):
        self.segments = fixed
        end_index = max(end_index, self.acq_end + BLOCK_LEN)
        super().compare_all(fixed, end_index)
        self.acq_streams, self.acq_indices = self.streams(
            fixed, end_index + 2 * BLOCK_LEN)
        _, _, self.acq_lost = self.processed(fixed,
                                             end_index + 2 * BLOCK_LEN)


class AcqAligner(AcqStreamMixin, Aligner):
    pass


class AcqLoopChecker(AcqStreamMixin, LoopChecker):
    """Loop checker whose acquisition runs learn their arm block once the
    stream is known."""

    def run(self, streams, indices, runs):
        for run in runs:
            if run.get("acq_bracket") is not None and streams is not None:
                place_acq_arm(run, streams[run["cfg"].band], indices,
                              self.dumps, self.score, self.phase.number)
                self.label_epochs(run)
        return super().run(streams, indices, runs)

    def label_epochs(self, run):
        """The job's epoch count labels the epoch that starts at the
        target, so the truth's epoch number there gives the offset of the
        labels. The acquisition check holds the target to a quarter chip of
        an epoch start."""
        sat = self.inputs.sats.get((run["ch"], run["tag"]))
        if sat is None or self.segments is None:
            return
        target = run["arm"].target
        edge = edge_of_segments(self.segments, target >> 16) + \
            (target & 0xFFFF) / 65536.0
        truth_epoch = int(round(sat.code_phase(edge) / sat.code_len))
        run["epoch_offset"] = truth_epoch - run["arm"].epoch


def place_acq_arm(run, stream, indices, dumps, score, number):
    """The ARM of a result reaches the channel at a read-ahead between the
    polls of ACQ_JOBS_DONE around the record. Each block there is tried, and
    when they start the channel at different samples, the one whose first
    dump is the first record of the run is kept."""
    low, high = run.pop("acq_bracket")
    first_block = int(np.searchsorted(indices, low - ACQ_INDEX_MARGIN)) \
        // BLOCK_LEN
    last_block = int(np.searchsorted(indices, high + ACQ_INDEX_MARGIN)) \
        // BLOCK_LEN
    end_block = len(stream.blocks)
    outcomes = {}
    for block in range(first_block, min(last_block, end_block - 1) + 1):
        start = sgn_channel.find_start(stream, run["arm"], run["cfg"], block,
                                    end_block)[0]
        outcomes.setdefault(start, block)
    records = sorted(d.idx for d in dumps
                     if d.ch == run["ch"] and d.tag == run["tag"])
    period = run["arm"].period / 65536.0
    choice = None
    if len(outcomes) == 1:
        choice = next(iter(outcomes.values()))
    elif records:
        best = min((start for start in outcomes if start is not None),
                   key=lambda start: abs(int(stream.idx[start]) + period -
                                         records[0]), default=None)
        choice = outcomes.get(best)
    score.check(choice is not None, "phase %d ch %d: the acquisition arm "
                "starts the channel from a block between the polls around "
                "its record (%d outcomes)" % (number, run["ch"],
                                               len(outcomes)))
    if choice is None:
        choice = first_block
    print("phase %d ch %d: acquisition arm seen at block %d (%d starts "
          "possible in blocks %d to %d)" % (number, run["ch"], choice,
                                            len(outcomes), first_block,
                                            last_block))
    run["issue"] = int(indices[choice * BLOCK_LEN]) - 1024


def acq_arm_runs(phase, inputs, score):
    """Runs of channels armed by a result, from the records that say they
    were armed. The record's values are compared with the model later."""
    jobs = {push["job"].id: push["job"] for push in inputs.pushes
            if not push["refused"]}
    settings = [cfg for cfg, _, _ in inputs.settings if cfg.enable]
    records = [r for r in phase.records if isinstance(r, AcqRecord)]
    for count, record in enumerate(records, start=1):
        job = jobs.get(record.job_id)
        if job is None or not job.arm_en or \
                not record.flags & sgn_acq.FLAG_ARMED or not settings:
            continue
        if job.ch not in phase.assigned or count not in inputs.done:
            score.check(False, "phase %d: the channel %d armed by job %d "
                        "was assigned and its record polled" %
                        (phase.number, job.ch, job.id))
            continue
        cfg = settings[-1]
        carr = (cfg.if_rate + record.f) & MASK32
        arm = sgn_channel.ChanArm(
            target=record.target, period=record.period, epoch=job.epoch,
            sec_idx=job.sec_idx,
            carr_rate=sgn_acq.signed32(carr),
            code_rate=(job.code_rate0 + ((record.f * inputs.aid) >> 32))
            & MASK32, code_ofs=0)
        phase.runs.append({
            "ch": job.ch, "cfg": phase.assigned[job.ch]["cfg"],
            "ram": dict(phase.assigned[job.ch]["ram"]), "arm": arm,
            "tag": (job.tag + 1) & 0xFF, "issue": inputs.done[count][0],
            "rates": [], "offsets": [], "end": None,
            "acq_bracket": inputs.done[count]})
        yield job.ch, (job.tag + 1) & 0xFF


class AcqCheck:
    """Every acquisition record of a phase against the model run on the
    resampled L1 stream, the job rules and the generator's truth."""

    def __init__(self, phase, inputs, checker, score, test):
        self.phase = phase
        self.inputs = inputs
        self.checker = checker
        self.score = score
        self.test = test
        self.records = [r for r in phase.records if isinstance(r, AcqRecord)]
        self.what = "phase %d" % phase.number

    def fail(self, text):
        self.score.check(False, "%s: %s" % (self.what, text))

    # RESAMPLED STREAM
    def words(self):
        """L1 words from the one ENABLE write, with their gap flags."""
        enables = [entry for entry in self.inputs.settings
                   if entry[0].enable]
        if len(enables) != 1:
            self.fail("one ACQ_CTRL write sets ENABLE (%d)" % len(enables))
            return None
        self.cfg, issue, done = enables[0]
        self.enable_bracket = (issue, done)
        stream = self.checker.acq_streams[0]
        indices = self.checker.acq_indices
        count = len(stream.i)
        gap = np.zeros(count, dtype=bool)
        gap[1:] = indices[1:count] != indices[:count - 1] + 1
        gap |= np.asarray(self.checker.acq_lost[:count], dtype=bool)
        self.all_words = {"idx": indices[:count], "i": stream.i,
                          "q": stream.q, "gap": gap}
        return issue, done

    def place_enable(self, issue, done):
        """Word position of the ENABLE restart. Every candidate between the
        index reads around the write, with no gap between it and a record,
        gives that record's rho at its n_last; exactly one must match."""
        idx = self.all_words["idx"]
        gap = self.all_words["gap"]
        low = int(np.searchsorted(idx, issue - ACQ_INDEX_MARGIN))
        high = int(np.searchsorted(idx, done + ACQ_INDEX_MARGIN))
        candidates = np.arange(low, high, dtype=np.int64)
        for record in self.records:
            last = int(np.searchsorted(idx, record.n_last))
            if last >= len(idx) or idx[last] != record.n_last:
                continue
            if gap[high:last + 1].any():
                continue
            rho = ((last - candidates + 1) * self.cfg.rs_rate) & MASK32
            hits = candidates[rho == record.rho_last]
            if self.score.check(len(hits) == 1, "%s: exactly one word "
                                "between the index reads around the ENABLE "
                                "write restarts the resampler so that job "
                                "%d ends at rho 0x%08x (%d found)" %
                                (self.what, record.job_id, record.rho_last,
                                 len(hits))):
                print("%s: the resampler restarts at index %d (ENABLE "
                      "written between %d and %d)" %
                      (self.what, idx[hits[0]], issue, done))
                return int(hits[0])
            return None
        self.fail("no acquisition record lies in the capture that starts at "
                  "the ENABLE write")
        return None

    # JOB RULES
    def restart_events(self, after):
        """Indices of the gap and time-lost markers after an index, one
        restart of the resampler each."""
        return sorted(r.idx for r in self.phase.records
                      if hasattr(r, "code") and r.code in (EV_GAP,
                                                           EV_TIME_LOST)
                      and r.idx > after)

    def check(self):
        if not self.records:
            self.fail("no acquisition record")
            return
        placed = self.words()
        if placed is None:
            return
        start = self.place_enable(*placed)
        if start is None:
            return
        self.n0 = int(self.all_words["idx"][start])
        words = {key: value[start:] for key, value in self.all_words.items()}
        self.stream_words = words
        self.samples = sgn_acq.resample(words, self.cfg)
        accepted = [push for push in self.inputs.pushes if not push["refused"]]
        self.score.check([r.job_id for r in self.records] ==
                         [p["job"].id for p in accepted],
                         "%s: the records follow the accepted pushes in "
                         "order (%s, pushed %s)" %
                         (self.what, [r.job_id for r in self.records],
                          [p["job"].id for p in accepted]))
        self.replay(accepted)
        self.check_registers()

    def record_time(self, count):
        """Sample indices of the polls around the count-th record."""
        return self.inputs.done.get(count)

    def position_after(self, index):
        """First resampled sample ending after a word index."""
        return int(np.searchsorted(self.samples.idx, index, side="right"))

    def replay(self, accepted):
        samples = self.samples
        restarts = self.restart_events(self.n0)
        cap = 1  # the ENABLE restart
        counted = self.n0  # restarts up to this index are accounted
        recording = True
        resume_bracket = None  # polls around the end that resumed the ring
        previous = None
        for count, (record, push) in enumerate(zip(self.records, accepted),
                                               start=1):
            job = push["job"]
            what = "%s job %d" % (self.what, job.id)
            ended = self.record_time(count)
            if ended is None:
                self.fail("%s: the record was polled" % what)
                return
            if previous is None:
                # Jobs pushed while ENABLE is clear are taken when it is set
                take = (max(push["issue"], self.enable_bracket[0]),
                        max(push["done"], self.enable_bracket[1]))
            else:
                before = self.record_time(count - 1)
                take = before if push["done"] < before[0] else \
                    (push["issue"], push["done"])
                if before[0] - ACQ_INDEX_MARGIN <= push["done"] and \
                        push["issue"] <= before[1] + ACQ_INDEX_MARGIN:
                    self.fail("%s: pushed too close to the end of the job "
                              "before to tell whether it waited" % what)
                    return
            length = job.length
            last = samples.find(record.n_last, record.rho_last)
            if not self.score.check(last is not None, "%s: a resampled sample "
                                    "of the model has the tag of the newest "
                                    "sample (n_last %d, rho 0x%08x)" %
                                    (what, record.n_last, record.rho_last)):
                samples = self.diagnose(record, what)
                if samples is None:
                    return
                last = samples.find(record.n_last, record.rho_last)
            first = last - length + 1
            run_start = int(samples.restart_sample[samples.run[last]])
            expect_flags = sgn_acq.FLAG_REUSE_REQ if job.reuse else 0
            if not recording and previous is not None and job.reuse and \
                    frozen_u >= length:
                # A reuse job on frozen data that have not changed since the
                # job before
                expect_flags |= sgn_acq.FLAG_REUSED
                self.score.check(
                    (record.n_last, record.rho_last, record.cap_num) ==
                    (previous.n_last, previous.rho_last, previous.cap_num),
                    "%s: reused data end at the same sample with the same "
                    "capture number as the job before (%s, before %s)" %
                    (what, record.text(), previous.text()))
                expect_cap = cap
            else:
                if not recording:
                    # Any other job taken on a frozen ring resumes it, at the
                    # end of the job before
                    cap += 1
                    recording = True
                    counted = before[1] + ACQ_INDEX_MARGIN
                    resume_bracket = before
                capture = run_start
                exact = True
                if resume_bracket is not None:
                    resume_low = self.position_after(resume_bracket[0] -
                                                     ACQ_INDEX_MARGIN)
                    resume_high = self.position_after(resume_bracket[1] +
                                                      ACQ_INDEX_MARGIN)
                    if run_start < resume_high:
                        exact = False
                        capture = max(run_start, resume_low)
                take_pos = self.position_after(take[0] - ACQ_INDEX_MARGIN)
                take_end = self.position_after(take[1] + ACQ_INDEX_MARGIN)
                if take_end - capture < length:
                    waited = True
                elif take_pos - capture >= length:
                    waited = False
                else:
                    self.fail("%s: the ring held about its length when the "
                              "job was taken, so whether it waited is not "
                              "decided" % what)
                    return
                if waited:
                    expect_flags |= sgn_acq.FLAG_WAITED
                    if exact:
                        self.score.check(first == capture, "%s: a job that "
                                         "waits takes the first %d samples "
                                         "of the capture (data start %d "
                                         "samples after it)" %
                                         (what, length, first - capture))
                    else:
                        self.score.check(capture <= first < resume_high,
                                         "%s: a job that waits takes the "
                                         "first samples recorded after the "
                                         "ring resumed" % what)
                else:
                    low_index = int(samples.idx[take_pos])
                    high_index = int(samples.idx[take_end - 1])
                    self.score.check(take_pos <= last < take_end,
                                     "%s: the ring freezes when the job is "
                                     "taken (newest sample %d, %d to %d "
                                     "allowed)" % (what, record.n_last,
                                                   low_index, high_index))
                if not self.score.check(first >= capture, "%s: the data lie "
                                        "in one unbroken capture" % what):
                    return
                newest = int(samples.idx[last])
                inside = [index for index in restarts
                          if counted < index <= newest]
                cap += len(inside)
                counted = newest
                recording = False
                frozen_u = min(last - capture + 1, sgn_acq.RING_DEPTH)
                expect_cap = cap % (1 << 16)
            self.check_record(record, push, first, last, expect_flags,
                              expect_cap, what)
            self.check_job_time(record, push, ended, expect_flags, what)
            # The ring stays frozen if the next job was pushed before the end
            following = accepted[count] if count < len(accepted) else None
            if following is None or following["issue"] > ended[1]:
                cap += 1
                recording = True
                counted = ended[1] + ACQ_INDEX_MARGIN
                resume_bracket = ended
                skipped = [index for index in restarts
                           if ended[0] - ACQ_INDEX_MARGIN < index <=
                           ended[1] + ACQ_INDEX_MARGIN]
                if skipped:
                    self.fail("%s: a gap at %d falls where the ring resumes "
                              "after the record" % (what, skipped[0]))
            previous = record

    def check_record(self, record, push, first, last, flags, cap, what):
        job = push["job"]
        data = (self.samples.i[first:last + 1], self.samples.q[first:last + 1])
        try:
            result = sgn_acq.search(data, job, self.cfg, push["ram"])
        except ValueError as error:
            self.fail("%s: the model cannot run the job (%s)" % (what, error))
            return
        if result["detected"]:
            flags |= sgn_acq.FLAG_DETECTED
            if job.arm_en:
                flags |= sgn_acq.FLAG_ARMED
        arm = sgn_acq.arm(result, job, self.cfg, self.inputs.aid,
                          record.n_last, record.rho_last)
        expected = sgn_acq.record_words(job, result, arm, flags, cap,
                                        record.job_time, record.n_last,
                                        record.rho_last)
        seen = list(record.words)
        seen[0] &= ~SEQ_FIELD
        names = ("header", "peaks and capture", "noise and bin",
                 "lag, K and time", "n_last", "rho and Doppler", "target",
                 "period")
        wrong = ["%s %016x (model %016x)" % (names[w], seen[w], expected[w])
                 for w in range(8) if seen[w] != expected[w]]
        self.score.check(not wrong, "%s: the record equals the model bit for "
                         "bit%s" % (what, (": " + "; ".join(wrong))
                                    if wrong else ""))
        best = result["bins"][result["best"]]
        print("%s: %s, model %s bin %d lag %d peak %d second %d noise %d/%d" %
              (what, record.text(), sgn_acq.flag_text(flags), result["best"],
               best["lag"], best["peak"], best["second"], best["noise_sum"],
               best["noise_cnt"]))
        if job.arm_en:
            self.score.check(record.ch == job.ch and record.tag == job.tag,
                             "%s: the record carries the channel %d and the "
                             "tag %d of the job's arm (%d, %d)" %
                             (what, job.ch, job.tag, record.ch, record.tag))
        self.check_truth(record, job, what)

    def diagnose(self, record, what):
        """After a tag the model does not hold: try a resampler that also
        takes the arrivals the sequencer discarded just before the last gap
        marker, and restarts on the first of them. When that explains the
        tag, the failure stays and the later jobs are checked on that
        stream, so one divergence does not hide the others. The values of
        those arrivals are known only with conditioning off."""
        if self.phase.cond[0] & 1 or self.phase.cond[1] & 1:
            return None
        words = self.stream_words
        idx = words["idx"]
        marks = [g for g in np.flatnonzero(words["gap"]) if g > 0 and
                 idx[g] <= record.n_last]
        if not marks:
            return None
        g = int(marks[-1])
        marker = int(idx[g])
        for extra in range(1, 33):
            added = np.arange(marker - extra, marker, dtype=np.int64)
            if added[0] <= idx[g - 1]:
                break
            edges = np.array([edge_of_segments(self.checker.segments, int(n))
                              for n in added])
            trial = {
                "idx": np.concatenate([idx[:g], added, idx[g:]]),
                "i": np.concatenate([words["i"][:g],
                                     self.checker.samples["l1_i"][edges],
                                     words["i"][g:]]),
                "q": np.concatenate([words["q"][:g],
                                     self.checker.samples["l1_q"][edges],
                                     words["q"][g:]]),
                "gap": np.concatenate([words["gap"][:g],
                                       np.arange(extra) == 0,
                                       np.zeros(len(idx) - g, dtype=bool)])}
            samples = sgn_acq.resample(trial, self.cfg)
            if samples.find(record.n_last, record.rho_last) is not None:
                self.score.check(False, "%s: the tag is explained if the "
                                 "resampler also takes the %d arrivals the "
                                 "sequencer discarded before the marker at "
                                 "%d, which the gap event counts, and "
                                 "restarts on the first of them instead of "
                                 "the marker; the later jobs are checked on "
                                 "that stream" % (what, extra, marker))
                self.samples = samples
                return samples
        return None

    def check_job_time(self, record, push, ended, flags, what):
        """The job time counts cycles from the push to the record, which the
        polls bracket."""
        low = (ended[0] - push["done"] - ACQ_INDEX_MARGIN) * CLK_PER_SAMPLE
        high = (ended[1] - push["issue"] + ACQ_INDEX_MARGIN) * CLK_PER_SAMPLE
        self.score.check(low <= record.job_time <= high, "%s: job time %d "
                         "cycles lies between the push and the poll that saw "
                         "the record (%d to %d)" % (what, record.job_time,
                                                    low, high))
        job = push["job"]
        if job.n == 4096 and job.k == 10 and job.nbins == 21 and \
                not flags & (sgn_acq.FLAG_WAITED | sgn_acq.FLAG_REUSED):
            self.score.check(record.job_time < ACQ_TIME_LIMIT, "%s: the C/A "
                             "search of 21 bins and 10 ms on a full ring "
                             "takes %d cycles, under %d" %
                             (what, record.job_time, ACQ_TIME_LIMIT))
            print("%s: %d cycles from push to record" % (what,
                                                         record.job_time))

    def check_truth(self, record, job, what):
        present, sat = self.inputs.sats.get(job.id, (None, None))
        if present is None:
            self.fail("%s: the log gives the satellite of the job" % what)
            return
        detected = bool(record.flags & sgn_acq.FLAG_DETECTED)
        if present == 0:
            self.score.check(not detected, "%s: the code %s is not in the "
                             "sky and is not detected" % (what, sat.name))
            return
        if present != 1:
            return
        if not self.score.check(detected, "%s: %s is detected" %
                                (what, sat.name)):
            return
        edge = edge_of_segments(self.checker.segments, record.target >> 16) \
            + (record.target & 0xFFFF) / 65536.0
        phase = sat.code_phase(edge)
        error = (phase + sat.code_len / 2.0) % sat.code_len - \
            sat.code_len / 2.0
        doppler = record.f * FS_HZ / 2.0 ** 32
        truth = sat.doppler + sat.doppler_rate * edge / FS_HZ
        step = abs(job.step) * FS_HZ / 2.0 ** 32
        print("%s: %s code epoch %.4f chip off, Doppler %.1f Hz for %.1f Hz"
              % (what, sat.name, error, doppler, truth))
        self.score.check(abs(error) <= ACQ_CODE_TOL, "%s: the code epoch of "
                         "%s lies %.3f chip off the truth (tolerance %.2f)" %
                         (what, sat.name, error, ACQ_CODE_TOL))
        self.score.check(abs(doppler - truth) <= step, "%s: the Doppler "
                         "%.1f Hz of %s lies within one bin (%.1f Hz) of the "
                         "truth %.1f Hz" % (what, doppler, sat.name, step,
                                            truth))

    def check_registers(self):
        for done, values in self.inputs.results:
            if not 1 <= done <= len(self.records):
                self.fail("ACQ_RESULT read after record %d, which the ring "
                          "does not hold" % done)
                continue
            record = self.records[done - 1]
            words = [values[2 * w] | (values[2 * w + 1] << 32)
                     for w in range(8)]
            expected = list(record.words)
            expected[0] &= ~SEQ_FIELD
            self.score.check(words == expected, "%s: ACQ_RESULT0 to "
                             "ACQ_RESULT15 hold words 0 to 7 of record %d "
                             "with sequence number 0" % (self.what, done))


def sat_of_channel(entries, number, ch):
    """The last satellite logged for a channel in a phase."""
    found = None
    for kind, fields, _ in entries:
        if kind == "sat" and int(fields.get("p", 0)) == number and \
                int(fields["ch"]) == ch:
            found = SatTruth(fields)
    return found


def check_acq_phase(phase, entries, samples, model, score, test, inputs,
                    acq_in):
    records = [r for r in phase.records if isinstance(r, AcqRecord)]
    if test == "acq_arm":
        loop_in = inputs.get(phase.number, LoopInputs())
        for ch, tag in acq_arm_runs(phase, acq_in, score):
            loop_in.sats[(ch, tag)] = sat_of_channel(entries, phase.number,
                                                     ch)
        checker = AcqLoopChecker(model, phase, samples, score, test, loop_in)
    else:
        checker = AcqAligner(model, phase, samples, score, test)
    checker.acq_end = max([r.n_last for r in records], default=0)
    checker.check()
    if test == "acq_arm":
        check_invariants(loop_invariant_phase(phase, checker), score)
    else:
        check_invariants(phase, score)
    if not score.check(hasattr(checker, "acq_streams") and
                       checker.acq_streams is not None,
                       "phase %d: the aligned L1 stream of the acquisition "
                       "records is built" % phase.number):
        return
    AcqCheck(phase, acq_in, checker, score, test).check()


# LOCK MONITOR AND RECOVERY
LOCK_TESTS = {"lock_outage", "lock_boc", "lock_xcorr", "lock_partner",
              "lock_race"}
EV_LOSS = 0x05
EV_FALSE_LOCK = 0x06
EV_RECENTER = 0x07
EV_REQUEUE = 0x08
EV_REACQUIRED = 0x09
EV_DROP = 0x0A
EV_PARTNER_START = 0x0B
EV_SEC_SYNC = 0x0C
LOCK_EVENTS = range(EV_LOSS, EV_SEC_SYNC + 1)
TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL, TAP_N = range(6)
FLAG_SLEWED = 1 << 4
FLAG_FIRST = 1 << 5
NUM_CHANNELS = 60

# A dump of a stopped run is made no later than the index the sequencer's
# next event carries, and dumps of one run follow the code period within
# the loop's rate changes (a few samples) and a slewed epoch's offset.
SPAN_TOL = 8
# Tracking at 50 dB-Hz: the prompt power of the last records is this far
# above the noise tap's (100 times in 1 ms).
TRACK_RATIO = 10.0


def power(dump, tap):
    i, q = dump.acc[tap]
    return i * i + q * q


def raw_records(entries, number):
    """Raw words of every record line of a phase, in ring order."""
    return [words for kind, fields, words in entries
            if kind == "rec" and int(fields.get("p", 0)) == number]


class LockView:
    """Records of one phase sorted for the lock checks."""

    def __init__(self, phase, entries, score):
        self.phase = phase
        self.score = score
        self.what = "phase %d" % phase.number
        self.order = {id(record): position
                      for position, record in enumerate(phase.records)}
        self.events = [r for r in phase.records if hasattr(r, "code")]
        self.dumps = [r.dump for r in phase.records if hasattr(r, "dump")]
        self.acq = [r for r in phase.records if isinstance(r, AcqRecord)]
        self.raw = raw_records(entries, phase.number)
        self.expect = phase.expect

    def number(self, key):
        return int(float(self.expect[key]))

    def check(self, ok, text):
        return self.score.check(ok, "%s: %s" % (self.what, text))

    def events_of(self, code, ch=None):
        return [e for e in self.events
                if e.code == code and (ch is None or e.ch == ch)]

    def run(self, ch, tag):
        return [d for d in self.dumps if d.ch == ch and d.tag == tag]

    def position(self, record):
        return self.order[id(record)]

    def dump_at(self, ch, tag, index):
        found = [d for d in self.run(ch, tag) if d.idx == index]
        return found[0] if found else None


def check_lock_events(view):
    """Format and arguments of every event record by the event table."""
    view.check(len(view.raw) == len(view.phase.records),
               "every record line decodes (%d lines, %d records)" %
               (len(view.raw), len(view.phase.records)))
    for words in view.raw:
        if (words[0] & 0xFF) != 0x10:
            continue
        code = (words[0] >> 48) & 0xFF
        view.check(not words[1] >> 48 and not words[2] >> 32,
                   "event 0x%02x: word 1 bits 63:48 and word 2 bits 63:32 "
                   "are zero (%016x %016x)" % (code, words[1], words[2]))
    for event in view.events:
        text = "event 0x%02x ch %d tag %d at %d arg 0x%x" % (
            event.code, event.ch, event.tag, event.idx, event.arg)
        if not view.check(1 <= event.code <= EV_SEC_SYNC,
                          "%s: a known event code" % text):
            continue
        if event.code not in LOCK_EVENTS:
            continue
        view.check(event.ch < NUM_CHANNELS, "%s: names a channel" % text)
        arg = event.arg
        if event.code == EV_LOSS:
            ok = arg in (1, 2)
        elif event.code == EV_FALSE_LOCK:
            kind, detail = arg & 0xFF, (arg >> 8) & 0xFF
            ok = (not arg >> 16 and
                  ((kind == 1 and detail in (1, 2)) or
                   (kind == 2 and detail < NUM_CHANNELS)))
        elif event.code == EV_RECENTER:
            ok = arg in (1, 2)
        elif event.code == EV_REQUEUE:
            ok = not arg >> 9
        elif event.code == EV_REACQUIRED:
            ok = arg == 0
        elif event.code == EV_DROP:
            ok = arg in (1, 2, 3)
        elif event.code == EV_PARTNER_START:
            ok = arg < NUM_CHANNELS
        else:
            ok = arg < 128
        view.check(ok, "%s: argument as the event table gives it" % text)
    for code in (EV_GAP, EV_TIME_LOST, EV_DUMP_LOST, EV_STALL):
        view.check(not view.events_of(code), "no event 0x%02x in a run "
                   "without gaps or stalls" % code)


def known_runs(view):
    """(ch, tag) of every run an arm started: host arms, acquisition
    records that armed a channel and partner starts. Value: the nominal
    code period in samples (None when only the records give it) and the
    code length of the channel's last ASSIGN."""
    def length(ch):
        assigned = view.phase.assigned.get(ch)
        return assigned["cfg"].len_m1 + 1 if assigned else None

    runs = {}
    for run in view.phase.runs:
        runs[(run["ch"], run["tag"])] = (run["arm"].period / 65536.0,
                                         run["cfg"].len_m1 + 1)
    for record in view.acq:
        if record.flags & sgn_acq.FLAG_ARMED:
            runs[(record.ch, (record.tag + 1) & 0xFF)] = \
                (record.period / 65536.0, length(record.ch))
    for event in view.events_of(EV_PARTNER_START):
        runs.setdefault((event.ch, (event.tag + 1) & 0xFF),
                        (None, length(event.ch)))
    return runs


def check_lock_runs(view):
    """Model-free invariants of the correlator records of every run."""
    runs = known_runs(view)
    groups = {}
    for dump in view.dumps:
        groups.setdefault((dump.ch, dump.tag), []).append(dump)
    for (ch, tag), dumps in sorted(groups.items()):
        label = "ch %d tag %d" % (ch, tag)
        if not view.check((ch, tag) in runs, "%s: the records come from an "
                          "arm of the host, of an acquisition record or of "
                          "a partner start" % label):
            continue
        view.check(bool(dumps[0].flags & FLAG_FIRST) and
                   not any(d.flags & FLAG_FIRST for d in dumps[1:]),
                   "%s: only the first record carries first" % label)
        view.check(all(d.flag_cnt == 0 and not d.flags & 0x4E
                       for d in dumps),
                   "%s: no flagged samples, gap, time_lost or dump_lost"
                   % label)
        steps = [(b.epoch - a.epoch) & 0xFF for a, b in zip(dumps, dumps[1:])]
        view.check(all(step == 1 for step in steps),
                   "%s: the epoch count steps by one from record to record "
                   "(%s)" % (label, sorted(set(steps))))
        spans = [b.idx - a.idx for a, b in zip(dumps, dumps[1:])]
        if not spans:
            continue
        nominal, length = runs[(ch, tag)]
        if nominal is None:
            nominal = float(np.median(spans))
        if not view.check(length is not None, "%s: the channel was "
                          "assigned" % label):
            continue
        chip = nominal / length
        bad = [(b.idx, span) for (a, b), span in zip(zip(dumps, dumps[1:]),
                                                      spans)
               if abs(span - nominal) > SPAN_TOL +
               (chip if b.flags & FLAG_SLEWED else 0.0)]
        view.check(not bad, "%s: dumps follow one code period of %.1f "
                   "samples (off: %s)" % (label, nominal, bad[:4]))


def check_tracking(view, ch, tag, what, count=5, ratio=TRACK_RATIO):
    """The prompt power of the last records over the noise tap's."""
    dumps = view.run(ch, tag)
    last = dumps[-count:]
    if not view.check(len(dumps) >= count, "%s: ch %d tag %d writes at least "
                      "%d records (%d)" % (what, ch, tag, count, len(dumps))):
        return
    seen = sum(power(d, TAP_P) for d in last) / \
        max(sum(power(d, TAP_N) for d in last), 1)
    view.check(seen > ratio, "%s: the prompt of the last %d records of ch %d "
               "is over %g times the noise tap (%.1f)" %
               (what, count, ch, ratio, seen))


def check_steady_sign(view, ch, tag, count, what):
    """No sign flip of the prompt between consecutive records."""
    dumps = view.run(ch, tag)[-count:]
    dots = [a.acc[TAP_P][0] * b.acc[TAP_P][0] +
            a.acc[TAP_P][1] * b.acc[TAP_P][1] for a, b in zip(dumps,
                                                               dumps[1:])]
    view.check(len(dumps) == count and all(dot > 0 for dot in dots),
               "%s: the prompt of the last %d records of ch %d keeps its "
               "sign (%d flips)" % (what, count, ch,
                                    sum(dot <= 0 for dot in dots)))


def check_lock_outage(view):
    ch = view.number("lock_ch")
    tag = view.number("lock_tag")
    stop_tag = (tag + 1) & 0xFF
    new_tag = (tag + 2) & 0xFF
    block_start = view.number("block_start")
    block_stop = view.number("block_stop")
    max_narrow = view.number("max_narrow")
    loss = view.events_of(EV_LOSS, ch)
    requeues = view.events_of(EV_REQUEUE, ch)
    reacquired = view.events_of(EV_REACQUIRED, ch)
    if not view.check(len(loss) == 1 and loss[0].tag == tag and
                      loss[0].arg == 1, "one EV_LOSS (outage) of ch %d under "
                      "tag %d (%s)" % (ch, tag, loss)):
        return
    loss = loss[0]
    view.check(view.dump_at(ch, tag, loss.idx) is not None and
               loss.idx > block_start, "EV_LOSS carries the dump sample "
               "index %d of a record of the run, inside the blockage from "
               "%d" % (loss.idx, block_start))
    view.check(len(requeues) >= 2, "EV_REQUEUE for a failed narrow job and "
               "for the one that succeeds (%d)" % len(requeues))
    for count, event in enumerate(requeues):
        warm = int(count >= max_narrow)
        view.check(event.arg == count | (warm << 8) and
                   event.tag == (tag if count == 0 else stop_tag),
                   "EV_REQUEUE %d: failure count %d, warm %d, tag %d "
                   "(arg 0x%x, tag %d)" % (count, count, warm,
                                           tag if count == 0 else stop_tag,
                                           event.arg, event.tag))
    view.check(all(view.position(a) < view.position(b) for a, b in
                   zip([loss] + requeues, requeues + reacquired)),
               "EV_LOSS, the EV_REQUEUEs and EV_REACQUIRED in this order")
    view.check(len(reacquired) == 1 and reacquired[0].tag == stop_tag,
               "one EV_REACQUIRED under tag %d (%s)" % (stop_tag, reacquired))
    late = [d.idx for d in view.run(ch, tag)
            if requeues and d.idx > requeues[0].idx]
    view.check(not late, "no record of the stopped run after the first "
               "requeue (%s)" % late)

    jobs = [r for r in view.acq if r.ch == ch and
            r.flags & sgn_acq.FLAG_NARROW]
    view.check(len(jobs) == len(view.acq) and len(jobs) == len(requeues),
               "one narrow acquisition record of ch %d per requeue (%d "
               "records, %d requeues)" % (ch, len(jobs), len(requeues)))
    tmpl_k = view.number("tmpl_k")
    span = tmpl_k * 4096 * 15
    for count, record in enumerate(jobs):
        bins = view.number("tmpl_nbins") if count < max_narrow else \
            view.number("tmpl_warm")
        best_bin = (record.words[2] >> 54) & 0x3F
        k = (record.words[3] >> 16) & 0x1F
        view.check(record.tag == stop_tag and
                   record.job_id == view.number("tmpl_id") and
                   k == tmpl_k and best_bin < bins,
                   "narrow record %d: tag %d, template id, K %d and a best "
                   "bin below %d (%s, K %d, bin %d)" %
                   (count, stop_tag, tmpl_k, bins, record.text(), k,
                    best_bin))
        last = count == len(jobs) - 1
        if last:
            view.check(record.flags & sgn_acq.FLAG_DETECTED and
                       record.flags & sgn_acq.FLAG_ARMED and
                       not record.flags & sgn_acq.FLAG_STALE and
                       record.n_last > block_stop,
                       "the last narrow job, on data after the blockage "
                       "(ends %d, %d), detects and arms (%s)" %
                       (record.n_last, block_stop, record.text()))
            if reacquired:
                view.check(view.position(record) <
                           view.position(reacquired[0]),
                           "EV_REACQUIRED follows the arming record")
        else:
            view.check(not record.flags & (sgn_acq.FLAG_DETECTED |
                                           sgn_acq.FLAG_ARMED) and
                       record.n_last - span < block_stop,
                       "narrow job %d, on data from the blockage (%d to %d, "
                       "blockage to %d), fails (%s)" %
                       (count, record.n_last - span, record.n_last,
                        block_stop, record.text()))
    view.check(bool(jobs) and jobs[0].n_last < block_stop,
               "the first narrow job runs on blocked data only")

    armed = [r for r in jobs if r.flags & sgn_acq.FLAG_ARMED]
    dumps = view.run(ch, new_tag)
    if armed and view.check(bool(dumps), "the reacquired run writes "
                            "records under tag %d" % new_tag):
        first = dumps[0]
        period = armed[-1].period / 65536.0
        target = armed[-1].target / 65536.0
        steps = first.epoch  # epoch 0 at the target, one per catch-up
        view.check(abs(first.idx - (target + (steps + 1) * period)) <= 2,
                   "the first reacquired dump at %d ends epoch %d, %d "
                   "periods of %.2f after the target %.2f" %
                   (first.idx, first.epoch, steps + 1, period, target))
    check_tracking(view, ch, new_tag, "after the reacquisition")


def check_lock_boc(view):
    ch = view.number("lock_ch")
    tag = view.number("lock_tag")
    dumps = view.run(ch, tag)
    false_lock = view.events_of(EV_FALSE_LOCK, ch)
    recenter = view.events_of(EV_RECENTER, ch)
    view.check(not view.events_of(EV_LOSS, ch), "no EV_LOSS of the BOC "
               "channel")
    if not view.check(len(false_lock) == 1 and len(dumps) >= 4,
                      "one EV_FALSE_LOCK of ch %d (%s)" % (ch, false_lock)):
        return
    event = false_lock[0]
    view.check(event.tag == tag and event.arg == 1 | (1 << 8),
               "EV_FALSE_LOCK is kind 1 (side peak) with direction 1 "
               "(advance) under tag %d (arg 0x%x)" % (tag, event.arg))
    # The side-peak window of two reports counts from the first report
    view.check(event.idx == dumps[1].idx, "EV_FALSE_LOCK carries the dump "
               "sample index %d of the second report, which ends the first "
               "window (event %d)" % (dumps[1].idx, event.idx))
    window = dumps[:2]
    view.check(all(max(power(d, TAP_VE), power(d, TAP_VL)) >
                   power(d, TAP_P) for d in window) and
               sum(power(d, TAP_VE) for d in window) >
               sum(power(d, TAP_VL) for d in window),
               "the first two records show a side peak with the very-early "
               "tap the larger")
    view.check(len(recenter) == 1 and recenter[0].tag == tag and
               recenter[0].arg == 1 and
               view.position(recenter[0]) > view.position(event),
               "one EV_RECENTER (advance) after the false lock (%s)" %
               recenter)
    report = view.dump_at(ch, tag, event.idx)
    slewed = [d.epoch for d in dumps if d.flags & FLAG_SLEWED]
    if report is not None:
        view.check(slewed == [(report.epoch + 2) & 0xFF],
                   "the re-center slews exactly epoch %d, two after the "
                   "report (%s)" % ((report.epoch + 2) & 0xFF, slewed))
    last = dumps[-3:]
    view.check(all(power(d, TAP_P) > power(d, TAP_VE) and
                   power(d, TAP_P) > power(d, TAP_VL) for d in last),
               "the last three records are on the main peak (P %s, VE %s, "
               "VL %s)" % ([power(d, TAP_P) for d in last],
                           [power(d, TAP_VE) for d in last],
                           [power(d, TAP_VL) for d in last]))
    view.check(all(d.tag == tag for d in view.dumps if d.ch == ch),
               "the channel keeps its tag through the re-center")


def check_lock_xcorr(view):
    strong = view.number("xc_strong")
    weak = view.number("xc_weak")
    false = view.number("xc_false")
    false_tag = view.number("xc_false_tag")
    weak_tag = view.number("xc_weak_tag")
    for ch in (strong, weak):
        found = [e for e in view.events if e.ch == ch]
        view.check(not found, "no event of ch %d (%s)" % (ch, found))
    false_lock = view.events_of(EV_FALSE_LOCK, false)
    if not view.check(len(false_lock) == 1, "one EV_FALSE_LOCK of the false "
                      "channel (%s)" % false_lock):
        return
    event = false_lock[0]
    view.check(event.tag == false_tag and event.arg == 2 | (strong << 8),
               "EV_FALSE_LOCK is kind 2 (cross-correlation) with strong "
               "channel %d under tag %d (arg 0x%x, tag %d)" %
               (strong, false_tag, event.arg, event.tag))
    report = view.dump_at(false, false_tag, event.idx)
    view.check(report is not None, "EV_FALSE_LOCK carries the dump sample "
               "index of a record of the false channel (%d)" % event.idx)
    requeue = view.events_of(EV_REQUEUE, false)
    view.check(len(requeue) == 1 and requeue[0].arg == 0 and
               requeue[0].tag == false_tag and
               view.position(requeue[0]) > view.position(event),
               "one EV_REQUEUE (count 0, narrow) after the false lock (%s)"
               % requeue)
    if requeue:
        late = [d.idx for d in view.run(false, false_tag)
                if d.idx > requeue[0].idx]
        view.check(not late, "no record of the false channel after its "
                   "requeue (%s)" % late)
    view.check(not view.acq, "no narrow job runs with the acquisition "
               "engine off")

    # Signs of the false channel and of the strong bit that ends within
    # half a bit before it, over the 24 bits before the detection. A weak
    # bit is compared at the next bit event, so the report that raises the
    # action brings a bit that is not yet compared.
    strong_dumps = [d for d in view.dumps if d.ch == strong]
    false_dumps = [d for d in view.run(false, false_tag)
                   if report is not None and d.idx < report.idx][-24:]

    def pair_signs(dumps):
        pairs = []
        for dump in dumps:
            near = [s for s in strong_dumps
                    if 0 <= dump.idx - s.idx < 30690]
            if near:
                pairs.append((dump.acc[TAP_P][0] < 0,
                              near[-1].acc[TAP_P][0] < 0))
        return pairs

    pairs = pair_signs(false_dumps)
    agree = sum(a == b for a, b in pairs)
    view.check(len(pairs) == 24 and agree in (0, 24),
               "the 24 bits of the false channel before its detection all "
               "agree with the strong ones, or all differ (%d of %d)" %
               (agree, len(pairs)))
    weak_pairs = pair_signs(view.run(weak, weak_tag))
    print("%s: the weak channel agrees with the strong one on %d of %d "
          "bits" % (view.what, sum(a == b for a, b in weak_pairs),
                    len(weak_pairs)))
    # 36 dB-Hz gives about 5 times the noise in 1 ms
    check_tracking(view, weak, weak_tag, "weak channel", 10, 2.5)


def check_lock_partner(view):
    l1 = view.number("partner_l1")
    l5 = view.number("partner_l5")
    sec = view.number("partner_sec")
    sec_len = view.number("sec_len")
    tag = view.number("partner_tag")
    new_tag = (tag + 1) & 0xFF
    for ch in (l1, l5, sec):
        view.check(not view.events_of(EV_LOSS, ch) and
                   not view.events_of(EV_FALSE_LOCK, ch),
                   "no loss or false lock of ch %d" % ch)
    starts = view.events_of(EV_PARTNER_START)
    view.check(len(starts) == 1 and starts[0].ch == l5 and
               starts[0].arg == l1 and starts[0].tag == tag,
               "one EV_PARTNER_START of ch %d from partner %d under tag %d "
               "(%s)" % (l5, l1, tag, starts))
    view.check(not view.events_of(EV_SEC_SYNC, l5), "the partner arm gives "
               "the secondary index, so no EV_SEC_SYNC of ch %d" % l5)
    view.check(all(d.tag == new_tag for d in view.dumps if d.ch == l5),
               "every record of ch %d carries tag %d" % (l5, new_tag))
    dumps = view.run(l5, new_tag)
    if view.check(len(dumps) >= 12, "ch %d writes records after the "
                  "partner start (%d)" % (l5, len(dumps))):
        first = dumps[0]
        view.check(first.flags & FLAG_FIRST and first.flags & FLAG_SLEWED,
                   "the first record of the partner start is first and "
                   "slewed (%s)" % first.flag_text())
        partner = [d for d in view.dumps if d.ch == l1 and
                   d.epoch == first.epoch and abs(d.idx - first.idx) < 1000]
        # Both codes start at the partner's epoch start; the first L5
        # epoch is longer by the code offset (6 samples per L5 chip).
        shift = float(view.expect["ofs_chips"]) * 6.0
        view.check(len(partner) == 1 and
                   abs(first.idx - partner[0].idx - shift) <= 2.5,
                   "the first L5 dump at %d ends epoch %d with the partner's "
                   "(%s) plus %.1f samples of code offset" %
                   (first.idx, first.epoch, [d.idx for d in partner], shift))
        before = dumps[1:3]
        view.check(all(power(d, TAP_P) > power(d, TAP_L) and
                       power(d, TAP_P) > power(d, TAP_VL) for d in before),
                   "the two records after the slewed one, before any loop "
                   "update, have the prompt above the late taps, so the "
                   "code offset took back most of the %s-chip delay "
                   "(P %s, L %s, VL %s)" % (
                       view.expect["delay_chips"],
                       [power(d, TAP_P) for d in before],
                       [power(d, TAP_L) for d in before],
                       [power(d, TAP_VL) for d in before]))
        last = dumps[-3:]
        view.check(all(power(d, TAP_P) > power(d, TAP_VE) and
                       power(d, TAP_P) > power(d, TAP_VL) for d in last),
                   "the last records of ch %d are on the peak" % l5)
        check_steady_sign(view, l5, new_tag, 10, "partner start")
    l1_runs = [run for run in view.phase.runs if run["ch"] == l1]
    if view.check(bool(l1_runs), "ch %d was armed by the host" % l1):
        check_tracking(view, l1, l1_runs[-1]["tag"], "L1 partner")

    sec_tag = view.number("sec_tag")
    sec_epoch = view.number("sec_epoch")
    syncs = view.events_of(EV_SEC_SYNC, sec)
    if view.check(len(syncs) == 1 and syncs[0].tag == sec_tag,
                  "one EV_SEC_SYNC of ch %d under tag %d (%s)" %
                  (sec, sec_tag, syncs)):
        event = syncs[0]
        report = view.dump_at(sec, sec_tag, event.idx)
        if view.check(report is not None, "EV_SEC_SYNC carries the dump "
                      "sample index of a record of ch %d" % sec):
            epoch = sec_epoch + ((report.epoch - sec_epoch) & 0xFF)
            # The generator's secondary index of epoch n is n mod S
            expected = (epoch + 2) % sec_len
            view.check(event.arg == expected, "EV_SEC_SYNC gives index %d "
                       "of epoch %d, two after the report (arg %d)" %
                       (expected, epoch + 2, event.arg))
            slewed = [d.epoch for d in view.run(sec, sec_tag)
                      if d.flags & FLAG_SLEWED]
            view.check(slewed == [(report.epoch + 2) & 0xFF],
                       "the index correction slews epoch %d only (%s)" %
                       ((report.epoch + 2) & 0xFF, slewed))
    check_steady_sign(view, sec, sec_tag, 8, "index correction")


def check_lock_race(view):
    ch_a = view.number("race_a")
    ch_b = view.number("race_b")
    tags = {ch_a: view.number("race_a_tag"), ch_b: view.number("race_b_tag")}
    new_tags = {ch_a: view.number("race_a_new_tag"),
                ch_b: view.number("race_b_new_tag")}
    for ch in (ch_a, ch_b):
        loss = view.events_of(EV_LOSS, ch)
        requeue = view.events_of(EV_REQUEUE, ch)
        view.check(len(loss) == 1 and loss[0].tag == tags[ch] and
                   len(requeue) == 1 and requeue[0].arg == 0 and
                   requeue[0].tag == tags[ch],
                   "ch %d: one EV_LOSS and one EV_REQUEUE under tag %d "
                   "(%s %s)" % (ch, tags[ch], loss, requeue))
        check_tracking(view, ch, new_tags[ch], "reassigned")
    for code in (EV_REACQUIRED, EV_DROP, EV_PARTNER_START):
        view.check(not view.events_of(code), "no event 0x%02x" % code)
    view.check(len(view.acq) == 1, "one narrow job ran (%d)" % len(view.acq))
    for record in view.acq:
        view.check(record.ch == ch_b and
                   record.tag == (tags[ch_b] + 1) & 0xFF and
                   record.flags & sgn_acq.FLAG_NARROW and
                   record.flags & sgn_acq.FLAG_STALE and
                   not record.flags & sgn_acq.FLAG_ARMED,
                   "the job of ch %d under tag %d ends STALE without an arm "
                   "(ch %d tag %d, %s)" % (ch_b, (tags[ch_b] + 1) & 0xFF,
                                           record.ch, record.tag,
                                           record.text()))
        view.check(record.flags & sgn_acq.FLAG_DETECTED, "the stale job "
                   "found the old satellite of ch %d, so only the tag check "
                   "kept its arm off the new run (%s)" % (ch_b,
                                                          record.text()))


def check_lock_phase(phase, entries, score, test):
    view = LockView(phase, entries, score)
    check_lock_events(view)
    check_lock_runs(view)
    {"lock_outage": check_lock_outage, "lock_boc": check_lock_boc,
     "lock_xcorr": check_lock_xcorr, "lock_partner": check_lock_partner,
     "lock_race": check_lock_race}[test](view)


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
    inputs = loop_inputs(entries)
    acq_phases = acq_inputs(entries)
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
        if test == "storm":
            check_storm(phase, score)
        if test in ACQ_TESTS:
            check_acq_phase(phase, entries, samples, model, score, test,
                            inputs, acq_phases.get(phase.number,
                                                   AcqInputs()))
        elif test in LOCK_TESTS:
            check_lock_phase(phase, entries, score, test)
        elif test in LOOP_TESTS:
            checker = LoopChecker(model, phase, samples, score, test,
                                  inputs.get(phase.number, LoopInputs()))
            checker.check()
            check_invariants(loop_invariant_phase(phase, checker), score)
            if test == "loop_edge":
                check_edges(phase, checker, score)
            if test == "loop_reassign":
                check_reassign(phase, checker, score)
        elif test not in DMA_TESTS:
            check_invariants(phase, score)
        if test in COMPARED:
            Aligner(model, phase, samples, score, test).check()
    if test == "agc":
        check_agc(entries, phases, samples, model, score)
    if test == "agc_gaps":
        check_agc_gaps(entries, phases, samples, model, score)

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
