"""Check one acquisition testbench run against the model: acq_check.py DIR.

Expected values come from the model in dv/model/sgn_acq.py, run on the words
the testbench drove. The design's record only says which window it froze
(n_last, rho_last); the checker then requires that window to exist in the
model's resampled stream as one unbroken capture within the freeze
tolerance, and checks everything else against the model. Detection cases
are also checked against the generated signal itself.
"""

import os
import pickle
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import sgn_acq as acq  # noqa: E402

# A word presented in cycle c can reach the ring from cycle c + 1, and
# within LATENCY cycles after that.
ARRIVAL_MIN = 1
LATENCY = 24
JOB_TIME_SLACK = 1
TARGET_CYCLES = 2_000_000
SEQ_MASK = ((1 << 16) - 1) << 32
JOB_TIME_MASK = ((1 << 32) - 1) << 32


class Checker:
    """Pass and fail counts with the first lines of every failure."""

    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL %s%s" % (what, (": " + detail) if detail else ""))
        return ok


def parse_log(path):
    log = {"ws": None, "wg": [], "we": None, "stream": [], "cfg": [],
           "tag": [], "push": [],
           "req": [],
           "clr": [], "snap": [], "rec": [], "arm": [], "scan": [],
           "done": [], "full": [], "status": [], "err": [], "end": None}
    record = None
    with open(path) as handle:
        for line in handle:
            part = line.split()
            if not part:
                continue
            kind = part[0]
            if kind == "WS":
                log["ws"] = (int(part[1]), int(part[2]))
            elif kind == "WG":
                log["wg"].append(tuple(int(value) for value in part[1:5]))
            elif kind in ("WON", "WOFF"):
                log["stream"].append((kind, int(part[1]), int(part[2])))
            elif kind == "WE":
                log["we"] = (int(part[1]), int(part[2]))
            elif kind == "CFG":
                log["cfg"].append((int(part[1]), int(part[2], 16)))
            elif kind == "TAG":
                log["tag"].append(tuple(int(value) for value in part[1:5]))
            elif kind == "PUSH":
                log["push"].append((int(part[1]), int(part[2])))
            elif kind == "REQ":
                log["req"].append(tuple(int(value) for value in part[1:5]))
            elif kind == "CLR":
                log["clr"].append((int(part[1]), int(part[2])))
            elif kind == "SNAP":
                log["snap"].append((int(part[1]), part[2], int(part[3], 16)))
            elif kind == "REC":
                record = {"present": int(part[1]), "pop": int(part[2])}
                log["rec"].append(record)
            elif kind in ("RW", "LW"):
                record[kind] = [int(value, 16) for value in part[1:9]]
            elif kind == "ARM":
                log["arm"].append((int(part[1]), int(part[2], 16)))
            elif kind == "S":
                log["scan"].append(tuple(int(value) for value in part[1:7]))
            elif kind == "DONE":
                log["done"].append(int(part[1]))
            elif kind == "FULL":
                log["full"].append(int(part[1]))
            elif kind == "ST":
                log["status"].append((int(part[1]), int(part[2], 16)))
            elif kind == "ERR":
                log["err"].append(line.strip())
            elif kind == "END":
                log["end"] = (int(part[1]), int(part[2]))
            else:
                raise ValueError("unparsed log line: %s" % line.strip())
    return log


def driven_words(case, log, chk):
    """The words the testbench drove, with their cycles."""
    count = len(case["i"])
    if log["we"] is not None:
        driven = log["we"][0]
    else:
        driven = count
    skip = np.zeros(count, dtype=np.int64)
    gap = np.zeros(count, dtype=bool)
    lost = np.zeros(count, dtype=bool)
    for pos, _, advance, time_lost in log["wg"]:
        gap[pos] = True
        lost[pos] = bool(time_lost)
        skip[pos] = advance
    # A word follows the previous one after its idle cycles, and the first
    # word after the stream is switched on follows that cycle the same way.
    idle = case["idle"].astype(np.int64)
    starts = [(pos, cycle) for kind, cycle, pos in log["stream"]
              if kind == "WON" and pos < count]
    cycles = np.empty(count, dtype=np.int64)
    bounds = [pos for pos, _ in starts] + [count]
    for (pos, cycle), stop in zip(starts, bounds[1:]):
        # A stream switched off again before its first word drives none
        if stop == pos:
            continue
        segment = 1 + idle[pos:stop]
        segment[0] = cycle + 1 + idle[pos]
        cycles[pos:stop] = np.cumsum(segment)
    chk.check(cycles[0] == log["ws"][0], "word timing",
              "first word at cycle %d, expected %d"
              % (log["ws"][0], cycles[0]))
    end_cycle = log["end"][0] if log["end"] else cycles[-1] + 1
    driven = min(driven, int(np.searchsorted(cycles, end_cycle)))
    if log["stream"] and log["stream"][-1][0] == "WOFF":
        driven = min(driven, log["stream"][-1][2])
    for pos, cycle, _, _ in log["wg"]:
        chk.check(cycles[pos] == cycle, "word timing",
                  "gap word %d logged at cycle %d, expected %d"
                  % (pos, cycle, cycles[pos]))
    if log["we"] is not None:
        chk.check(cycles[log["we"][0] - 1] == log["we"][1], "word timing",
                  "last word at cycle %d, expected %d"
                  % (log["we"][1], cycles[log["we"][0] - 1]))
    advance = 1 + skip
    advance[0] = 0
    idx = log["ws"][1] + np.cumsum(advance)

    # Words seen while ENABLE is clear are not resampled, and the first one
    # after it is set restarts the resampler, even when no word came while
    # it was clear.
    enabled = np.zeros(driven, dtype=bool)
    setting = np.zeros(driven, dtype=np.int64)
    rises = []
    was_enabled = False
    for entry, (cycle, value) in enumerate(log["cfg"]):
        first = np.searchsorted(cycles[:driven], cycle)
        enable = bool(acq.unpack_cfg(value)["enable"])
        enabled[first:] = enable
        setting[first:] = entry
        if enable and not was_enabled:
            rises.append(first)
        was_enabled = enable
    rises = np.unique(np.array(rises, dtype=np.int64))
    rises = rises[rises < driven]
    gap = gap[:driven].copy()
    gap[rises] = True
    keep = np.flatnonzero(enabled)
    words = {"idx": idx[keep], "i": case["i"][keep], "q": case["q"][keep],
             "gap": gap[keep], "lost": lost[:driven][keep],
             "setting": setting[keep],
             "segment": np.cumsum(np.isin(keep, rises)) if len(keep) else keep}
    return words, cycles[keep]


def resample_segments(chk, words, log):
    """Resample every stretch between two rises of ENABLE with its own
    settings; returns the samples and the settings of every resampler run.

    Settings apply only from a rise, so a stretch whose words saw two
    different settings fails the check and keeps its first ones.
    """
    settings = []
    for _, value in log["cfg"]:
        fields = acq.unpack_cfg(value)
        fields["enable"] = 1
        settings.append(acq.AcqCfg(**fields))
    starts = np.flatnonzero(np.diff(words["segment"], prepend=-1))
    bounds = list(starts) + [len(words["idx"])]
    parts = []
    run_cfg = []
    sample_base = 0
    for start, stop in zip(bounds[:-1], bounds[1:]):
        used = np.unique(words["setting"][start:stop])
        cfg = settings[int(used[0])]
        chk.check(all(settings[int(entry)] == cfg for entry in used),
                  "settings change only while ENABLE is clear",
                  "words %d..%d saw settings %s" % (start, stop - 1, used))
        part = acq.resample({name: words[name][start:stop]
                             for name in ("idx", "i", "q", "gap", "lost")},
                            cfg)
        parts.append((part, {"word": start, "sample": sample_base,
                             "run": len(run_cfg)}))
        run_cfg += [cfg] * len(part.restart_word)
        sample_base += len(part)

    # Positions of words, samples and runs continue across the stretches
    offsets = {"word": "word", "restart_word": "word",
               "restart_sample": "sample", "run": "run"}

    def joined(name):
        values = [getattr(part, name) + (base[offsets[name]]
                                         if name in offsets else 0)
                  for part, base in parts]
        return np.concatenate(values)

    if not parts:
        return acq.resample(words, acq.AcqCfg(enable=0)), run_cfg
    samples = acq.Samples(**{name: joined(name) for name in (
        "i", "q", "idx", "rho", "word", "run", "restart_word",
        "restart_sample")}, restart_lost=np.concatenate(
            [part.restart_lost for part, _ in parts]))
    return samples, run_cfg


def describe_diff(expected, seen):
    exp = acq.record_fields(expected)
    got = acq.record_fields(seen)
    parts = []
    for name in exp:
        if name in ("seq", "job_time"):
            continue
        if exp[name] != got[name]:
            if name == "flags":
                parts.append("flags %s, seen %s" % (
                    acq.flag_text(exp[name]), acq.flag_text(got[name])))
            else:
                parts.append("%s %d, seen %d" % (name, exp[name], got[name]))
    return "; ".join(parts)


def check_scan(chk, scans, run, result):
    """The accumulator's scan stream of one job against the surfaces."""
    ws, wl = result["ws"], result["wl"]
    nbins = run.job.nbins
    expected = []
    for b in range(nbins):
        for lag in range(ws, ws + wl):
            expected.append((b, lag, int(result["surfaces"][b][lag]),
                             int(lag == ws), int(lag == ws + wl - 1)))
    seen = [scan[1:] for scan in scans]
    if not chk.check(len(seen) == len(expected), "job %d scan length"
                     % run.job.id, "%d lags expected (%d bins x %d), %d seen"
                     % (len(expected), nbins, wl, len(seen))):
        return
    bad = [pos for pos in range(len(seen))
           if tuple(seen[pos]) != expected[pos]]
    detail = ""
    if bad:
        pos = bad[0]
        detail = ("%d of %d lags differ, first (bin, lag, value, first, "
                  "last) expected %s, seen %s"
                  % (len(bad), len(seen), expected[pos], tuple(seen[pos])))
    chk.check(not bad, "job %d surfaces bit-exact" % run.job.id, detail)


def check_truth(chk, case, run, fields, result):
    """Detection, code phase and Doppler from the generated signal."""
    truth = case["truth"].get(run.job.id)
    if truth is None:
        return
    detected = bool(fields["flags"] & acq.FLAG_DETECTED)
    if truth[0] == "absent":
        chk.check(not detected, "job %d absent code not detected" % run.job.id,
                  "detected at bin %d lag %d" % (fields["bin"], fields["lag"]))
        return
    _, source, step = truth
    chk.check(detected, "job %d present code detected" % run.job.id)
    doppler = acq.signed32(fields["f"]) * 61.38e6 / 2 ** 32
    step_hz = step * 61.38e6 / 2 ** 32
    chk.check(abs(doppler - source.doppler) <= step_hz,
              "job %d Doppler within one bin" % run.job.id,
              "%.1f Hz found, %.1f Hz true, bin step %.1f Hz"
              % (doppler, source.doppler, step_hz))
    # Target in front-end samples since word 0
    idx0 = case["idx0"]
    target = fields["target"] / 65536.0 - idx0
    epoch = source.epoch_index(target)
    sample = 61.38e6 / 4.096e6
    print("job %d truth: Doppler %.1f Hz found, %.1f Hz true; code epoch "
          "%.2f front-end samples from the truth" % (
              run.job.id, doppler, source.doppler, target - epoch))
    chk.check(abs(target - epoch) <= sample,
              "job %d code phase within one sample" % run.job.id,
              "target %.2f, true epoch %.2f, %.2f front-end samples apart"
              % (target, epoch, target - epoch))


def main():
    directory = sys.argv[1]
    with open(os.path.join(directory, "case.pkl"), "rb") as handle:
        case = pickle.load(handle)
    chk = Checker()
    log = parse_log(os.path.join(directory, "tb.log"))
    jobs = case["jobs"]

    chk.check(log["end"] is not None, "testbench reached the end of its "
              "program")
    for line in log["err"]:
        chk.check(False, "testbench", line)
    if log["ws"] is None:
        chk.check(False, "word stream", "no word was driven")
        print("%d passed, %d failed" % (chk.passed, chk.failed))
        return 1

    # MODEL STREAM
    words, word_cycle = driven_words(case, log, chk)
    samples, run_cfg = resample_segments(chk, words, log)
    sample_cycle = word_cycle[samples.word] + ARRIVAL_MIN
    restart_cycle = word_cycle[samples.restart_word] + ARRIVAL_MIN
    frozen_rise = []
    frozen_fall = []
    previous = None
    for cycle, value in log["status"]:
        frozen = acq.unpack_status(value)["frozen"]
        if previous is not None and frozen != previous:
            (frozen_rise if frozen else frozen_fall).append(cycle)
        previous = frozen
    model = acq.AcqControl(samples, sample_cycle, restart_cycle, LATENCY,
                           resume_cycles=frozen_fall)
    print("acq check %s: %d words, %d resampled samples, %d restarts, "
          "%d records" % (case["name"], len(words["idx"]), len(samples),
                          len(samples.restart_word), len(log["rec"])))

    # EVENTS IN CYCLE ORDER
    events = []
    for cycle, value in log["cfg"]:
        events.append((cycle, 0, "cfg", acq.unpack_cfg(value)["enable"]))
    for cycle, ch, tag, _ in log["tag"]:
        events.append((cycle, 0, "tag", (ch, tag)))
    for record in log["rec"]:
        events.append((record["present"], 1, "rec", record))
    for cycle, ch, tag, ident in log["req"]:
        events.append((cycle, 2, "req", (ch, tag, ident)))
    for cycle, ch in log["clr"]:
        events.append((cycle, 3, "clr", ch))
    for cycle, ident in log["push"]:
        events.append((cycle, 4, "push", ident))
    # The status seen in a cycle shows the events of earlier cycles only.
    for cycle, label, value in log["snap"]:
        events.append((cycle, -1, "snap", (label, value)))
    events.sort(key=lambda event: (event[0], event[1]))

    refused = []
    arms = list(log["arm"])
    scans = log["scan"]
    scan_pos = 0
    armed_expected = 0
    outcome = {}
    figure = None
    for cycle, _, kind, data in events:
        if kind == "cfg":
            model.set_enable(cycle, data)
        elif kind == "tag":
            model.set_tag(cycle, *data)
        elif kind == "req":
            ch, tag, ident = data
            model.request(cycle, acq.AcqReq(ch=ch, tag=tag, job=jobs[ident]))
        elif kind == "clr":
            model.clear(cycle, data)
        elif kind == "push":
            if not model.push(cycle, jobs[data]):
                refused.append((cycle, data))
        elif kind == "snap":
            model.advance(cycle)
            check_snap(chk, model, cycle, *data)
        elif kind == "rec":
            model.advance(cycle)
            scan_end = scan_pos
            while scan_end < len(scans) and scans[scan_end][0] <= cycle:
                scan_end += 1
            armed_expected += check_record(chk, case, model, samples,
                                           run_cfg, data,
                                           scans[scan_pos:scan_end], arms,
                                           outcome)
            scan_pos = scan_end
            run = model.runs[-1] if model.runs else None
            if case["target_job"] is not None and run is not None and \
                    run.job.id == case["target_job"]:
                figure = data["present"] - run.accept
        model.advance(cycle)

    # WHAT IS LEFT
    left = [run.job.id for run in model.runs if run.end < 0]
    left += [run.job.id for run in model.queue]
    left += [pair[1].job.id for pair in model.requests.values()]
    chk.check(not left, "every job that the rules run presents a record",
              "no record for job %s" % left)
    chk.check(scan_pos == len(scans), "no scan output outside a job",
              "%d scan lines after the last record" % (len(scans) - scan_pos))
    chk.check(len(log["arm"]) == armed_expected and not arms,
              "one arm command per armed record", "%d arms, %d armed records"
              % (len(log["arm"]), armed_expected))
    for text in model.errors:
        chk.check(False, "ring resume", text)
    chk.check(not model.unused_resumes(), "every resume of the ring follows "
              "a rule", "unexpected resumes at cycles %s"
              % model.unused_resumes())
    started = [run for run in model.runs if run.start >= 0
               and not run.flags & acq.FLAG_REUSED]
    chk.check(len(frozen_rise) == len(started), "one freeze per job on fresh "
              "data", "%d freezes, %d jobs on fresh data"
              % (len(frozen_rise), len(started)))
    chk.check(len(log["full"]) == len(refused), "one full pulse per refused "
              "push", "%d pulses, refused pushes %s" % (len(log["full"]),
                                                        refused))
    for (pulse, (cycle, ident)) in zip(log["full"], refused):
        chk.check(cycle <= pulse <= cycle + 4, "full pulse of push %d" % ident,
                  "push at %d, pulse at %d" % (cycle, pulse))
    chk.check(len(log["done"]) == len(log["rec"]), "one done pulse per "
              "record", "%d pulses, %d records" % (len(log["done"]),
                                                   len(log["rec"])))
    for pulse, record in zip(log["done"], log["rec"]):
        chk.check(abs(pulse - record["present"]) <= 1, "done pulse with its "
                  "record", "record at %d, pulse at %d"
                  % (record["present"], pulse))
    dropped = {run.job.id for run in model.dropped}
    seen_ids = {acq.record_fields(record["RW"])["id"] for record in log["rec"]
                if "RW" in record}
    chk.check(not dropped & seen_ids, "no record for a dropped request",
              "records of dropped jobs %s" % sorted(dropped & seen_ids))
    if case["target_job"] is not None:
        if figure is None:
            chk.check(False, "target job presented its record")
        else:
            print("C/A 21 bins x 10 ms: %d cycles, target < 2,000,000"
                  % figure)
            chk.check(figure < TARGET_CYCLES, "C/A search under 2,000,000 "
                      "cycles", "%d cycles" % figure)
    check_scenario(chk, case.get("scenario"), model, outcome)
    print("%d passed, %d failed" % (chk.passed, chk.failed))
    return 0 if chk.failed == 0 else 1


def check_scenario(chk, scenario, model, outcome):
    """The run reached the situations the case was written for.

    These checks hold the stimulus to its purpose (a gap that must fall
    while a job runs, requests that must wait together). They read the
    model's replay only, never the design.
    """
    if not scenario:
        return
    order = [run.job.id for run in model.runs]
    if "order" in scenario:
        chk.check(order == scenario["order"], "case order of jobs by the "
                  "rules", "the rules take %s" % order)
    runs = {run.job.id: run for run in model.runs}
    for ident, (must_set, must_clear) in scenario.get("flags", {}).items():
        flags = outcome.get(ident)
        chk.check(flags is not None and flags & must_set == must_set
                  and not flags & must_clear, "case flags of job %d" % ident,
                  "the rules give %s" % (acq.flag_text(flags)
                                         if flags is not None else "none"))
    for ident, lost in scenario.get("time_lost", {}).items():
        chk.check(ident in runs and runs[ident].time_lost == lost,
                  "case %s time-lost gap while job %d runs"
                  % ("a" if lost else "no", ident))


def check_snap(chk, model, cycle, label, value):
    seen = acq.unpack_status(value)
    expected = {"queued": model.queued(), "busy": int(model.busy()),
                "frozen": int(not model.recording),
                "cap_num": model.cap_num, "push_drop": model.push_drop,
                "jobs_done": model.jobs_done, "req_map": model.req_map()}
    wrong = ["%s %d, seen %d" % (name, expected[name], seen[name])
             for name in expected if expected[name] != seen[name]]
    slack = 0 if not model.recording else 2
    if abs(seen["unbroken"] - model.u) > slack:
        wrong.append("unbroken %d, seen %d" % (model.u, seen["unbroken"]))
    chk.check(not wrong, "status at %s (cycle %d)" % (label, cycle),
              "; ".join(wrong))


def check_record(chk, case, model, samples, run_cfg, record, scans, arms,
                 outcome):
    """One presented record; returns 1 if it must have armed."""
    cycle = record["present"]
    words = record.get("RW")
    if words is None:
        chk.check(False, "record at cycle %d was never popped" % cycle)
        return 0
    fields = acq.record_fields(words)
    run = model.current
    if run is None:
        chk.check(False, "record of job %d at cycle %d"
                  % (fields["id"], cycle),
                  "the rules run no job now (queue %s, requests %s)"
                  % ([r.job.id for r in model.queue], sorted(model.requests)))
        return 0
    ident = run.job.id
    length = run.job.length
    pos = samples.find(fields["n_last"], fields["rho_last"])
    if run.start < 0:
        chk.check(False, "job %d starts only once u >= L" % ident,
                  "the design presented its record before the rules let it "
                  "start")
        model.force_start(run, cycle, model.arrived if pos is None else pos)
        run.window_end_lo = run.window_end_hi = run.window_end
    if not chk.check(fields["id"] == ident, "record order",
                     "job %d expected at cycle %d, record of job %d"
                     % (ident, cycle, fields["id"])):
        model.job_end(cycle)
        return 0

    # Window the design froze
    if not chk.check(pos is not None, "job %d window tag in the stream"
                     % ident, "no sample tagged n=%d rho=0x%08x"
                     % (fields["n_last"], fields["rho_last"])):
        model.job_end(cycle)
        return 0
    chk.check(run.window_end_lo <= pos <= run.window_end_hi,
              "job %d freeze point" % ident,
              "window ends at sample %d, the rules allow %d..%d (%s)"
              % (pos, run.window_end_lo, run.window_end_hi,
                 acq.flag_text(run.flags)))
    if not run.flags & acq.FLAG_REUSED:
        model.resync_window(run, pos)
    try:
        _, data = acq.ring_window(samples, fields["n_last"],
                                  fields["rho_last"], length,
                                  breaks=model.breaks)
    except acq.WindowError as error:
        chk.check(False, "job %d window is one unbroken capture" % ident,
                  str(error))
        model.job_end(cycle)
        return 0
    chk.check(True, "job %d window is one unbroken capture" % ident)
    model.job_end(cycle)

    # Search, arm and record
    cfg = run_cfg[int(samples.run[pos])]
    result = acq.search(data, run.job, cfg, case["cram"])
    arm_value = acq.arm(result, run.job, cfg, case["aid"],
                        fields["n_last"], fields["rho_last"])
    flags = model.result_flags(run, result["detected"])
    outcome[ident] = flags
    job_time = cycle - run.accept
    expected = acq.record_words(run.job, result, arm_value, flags,
                                run.cap_num, job_time, fields["n_last"],
                                fields["rho_last"])
    mask = [acq.MASK64] * 8
    mask[0] &= ~SEQ_MASK
    mask[3] &= ~JOB_TIME_MASK
    same = all((expected[w] ^ words[w]) & mask[w] == 0 for w in range(8))
    chk.check(same, "job %d record words" % ident,
              describe_diff(expected, words))
    chk.check(abs(fields["job_time"] - job_time) <= JOB_TIME_SLACK,
              "job %d job time" % ident, "%d cycles counted, %d from %s to "
              "record" % (fields["job_time"], job_time, run.source))
    last = record.get("LW")
    chk.check(last is not None and last == [words[0] & ~SEQ_MASK] + words[1:],
              "job %d result registers" % ident,
              "last record %s" % ([hex(v) for v in last] if last else None))
    check_scan(chk, scans, run, result)
    check_truth(chk, case, run, fields, result)
    print("job %d: %s, bin %d lag %d peak %d, capture %d, window ends at "
          "sample %d, %d cycles from the push, %d from the start"
          % (ident, acq.flag_text(flags), result["best"],
             result["bins"][result["best"]]["lag"],
             result["bins"][result["best"]]["peak"], run.cap_num, pos,
             job_time, cycle - run.start))

    # Arm command
    if not flags & acq.FLAG_ARMED:
        return 0
    if not chk.check(bool(arms), "job %d arm command sent" % ident):
        return 1
    arm_cycle, value = arms.pop(0)
    seen = acq.unpack_seq_cmd(value)
    expected_arm = acq.arm_command(run.job, arm_value)
    wrong = ["%s 0x%x, seen 0x%x" % (name, expected_arm[name], seen[name])
             for name in expected_arm if expected_arm[name] != seen[name]]
    chk.check(not wrong, "job %d arm command" % ident, "; ".join(wrong))
    chk.check(run.start <= arm_cycle <= record["pop"], "job %d arm timing"
              % ident, "arm at cycle %d, job %d..%d" % (arm_cycle, run.start,
                                                         record["pop"]))
    return 1


if __name__ == "__main__":
    sys.exit(main())
