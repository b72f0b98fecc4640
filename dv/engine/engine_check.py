"""Compare the engine testbench log with the reference model.

Usage: engine_check.py CASE_FOLDER

Every dump the model predicts must appear exactly once, bit for bit, either
popped from the dump FIFO or reported as lost at a full FIFO. Popped dumps
must leave in processing order, and a lost dump is allowed only while two
earlier dumps still sit in the FIFO. Every measurement sample must give one
snapshot per channel, equal to the model's. The stimulus that the testbench
parsed must equal the generated one.
"""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

import sgn_model as model  # noqa: E402
from engine_stim import SLOTS, cfg_from_dict  # noqa: E402

ENG_DUMP_DEPTH = 2
SNAP_FIELDS = ("ch", "tag", "running", "idx", "epoch", "chip", "code_frac",
               "carr_cyc", "carr_phase", "carr_rate", "code_rate",
               "flag_cnt")


def read_stim(path):
    """Blocks (cycle, descriptor, samples) and writes of a stimulus file."""
    with open(path) as source:
        tokens = source.read().split()
    position = 0

    def take(count=1):
        nonlocal position
        values = tokens[position:position + count]
        if len(values) != count:
            raise ValueError("stimulus file ends early")
        position += count
        return values

    head = [int(value) for value in take(6)]
    _, num_blocks, num_writes, num_mem, _, _ = head
    take(7)
    take(2 * num_mem)
    blocks = []
    for _ in range(num_blocks):
        cycle, desc = take(2)
        samples = [int(value, 16) for value in take(64)]
        blocks.append((int(cycle), int(desc, 16), samples))
    writes = []
    for _ in range(num_writes):
        cycle, group, slot, data = take(4)
        writes.append((int(cycle), int(group), int(slot), int(data, 16)))
    return blocks, writes


def read_log(path):
    log = dict(visible={}, popped=[], lost=[], snaps=[], blocks=[],
               writes=[])
    with open(path) as source:
        for line in source:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "V":
                log["visible"][int(parts[1])] = int(parts[2])
            elif kind == "B":
                log["blocks"].append((int(parts[2]), int(parts[3], 16),
                                      [int(v, 16) for v in parts[4:]]))
            elif kind == "W":
                log["writes"].append((int(parts[2]), int(parts[3]),
                                      int(parts[4]), int(parts[5], 16)))
            elif kind in ("D", "L"):
                values = [int(value) for value in parts[1:]]
                if len(values) != 19:
                    raise ValueError("unparsed log line: %s" % line.strip())
                fields = dict(ch=values[1], tag=values[2], epoch=values[3],
                              idx=values[4], flag_cnt=values[5],
                              flags=values[6],
                              acc=[(values[7 + 2 * t], values[8 + 2 * t])
                                   for t in range(6)])
                entry = (values[0], model.unpack_dump(fields))
                log["popped" if kind == "D" else "lost"].append(entry)
            elif kind == "S":
                values = [int(value) for value in parts[1:]]
                if len(values) != 1 + len(SNAP_FIELDS):
                    raise ValueError("unparsed log line: %s" % line.strip())
                log["snaps"].append((values[0], model.Snapshot(
                    **dict(zip(SNAP_FIELDS, values[1:])))))
            else:
                raise ValueError("unparsed log line: %s" % line.strip())
    return log


def gen_write_id(command):
    """Write id of the generation group write of a command."""
    return command["write_ids"][-1 if command["op"] == "ARM" else 0]


def expected_results(case, bands, visible, lost_idx):
    """Model dumps with their order keys, and model snapshots."""
    blocks = [model.Block(**block) for block in case["blocks"]]
    ram = {int(k): v for k, v in case["ram"].items()}
    never = len(blocks)
    streams = [model.BandStream(blocks, bands[band][:, 0], bands[band][:, 1],
                                bands[band][:, 2]) for band in range(2)]
    meas = [number * model.BLOCK_LEN + block.meas_off
            for number, block in enumerate(blocks) if block.meas_valid]
    dumps = []
    snaps = []
    for slot in range(SLOTS):
        ch = case["eng_id"] * SLOTS + slot
        cfg = None
        run = None
        runs = []
        tags = []  # (block where the engine sees it, tag)
        for command in case["commands"]:
            if command["slot"] != slot:
                continue
            seen = visible.get(command["write_ids"][-1], never)
            if command["op"] in ("ASSIGN", "ARM", "STOP"):
                gen_seen = visible.get(gen_write_id(command), never)
                tags.append((gen_seen, command["tag"]))
                if run:
                    run["stop_block"] = gen_seen
                    run = None
            if command["op"] == "ASSIGN":
                cfg = cfg_from_dict(command["cfg"])
            elif command["op"] == "ARM":
                run = dict(cfg=cfg, arm=model.ChanArm(**command["arm"]),
                           arm_block=seen, tag=command["tag"],
                           stop_block=None, rates=[], offsets=[])
                runs.append(run)
            elif command["op"] == "RATE" and run:
                run["rates"].append(model.RateUpd(
                    epoch=command["epoch"], carr_rate=command["carr_rate"],
                    code_rate=command["code_rate"], seen=seen))
            elif command["op"] == "OFFSET" and run:
                run["offsets"].append(model.CodeOfs(
                    epoch=command["epoch"], ofs_rate=command["ofs_rate"],
                    seen=seen, sec_set=command.get("sec_set", 0),
                    sec_idx=command.get("sec_idx", 0)))
        running = {}
        for run in runs:
            stream = streams[run["cfg"].band]
            run_snaps = []
            result = model.run_channel(
                stream, run["cfg"], run["arm"], run["arm_block"], ch=ch,
                tag=run["tag"], ram=ram, stop_block=run["stop_block"],
                rates=run["rates"], offsets=run["offsets"],
                lost=lost_idx.get(ch, ()), snap_positions=meas,
                snapshots=run_snaps)
            for dump in result:
                position = int(np.searchsorted(stream.idx, dump.idx))
                key = (position // model.BLOCK_LEN, slot,
                       position % model.BLOCK_LEN)
                dumps.append((key, dump))
            for snap in run_snaps:
                running[snap.idx] = snap
        for position in meas:
            number = position // model.BLOCK_LEN
            idx = blocks[number].index(position % model.BLOCK_LEN)
            if idx in running:
                snaps.append(running[idx])
                continue
            tag = 0
            for seen, value in tags:
                if seen <= number:
                    tag = value
            snaps.append(model.Snapshot(ch=ch, tag=tag, running=0, idx=idx))
    dumps.sort(key=lambda pair: pair[0])
    return dumps, snaps


def check_peaks(case, expected, popped, verdict):
    """Prompt peak of channels armed on a noise-free signal, in the model's
    dumps and in the engine's."""
    for source, dumps in (("model", [d for _, d in expected]),
                          ("engine", [d for _, d in popped])):
        for dump in dumps:
            slot = str(dump.ch % SLOTS)
            if slot not in case["peak"]:
                continue
            prompt = dump.acc[2][0]
            others = [abs(dump.acc[t][0]) for t in (0, 1, 3, 4)]
            ideal = 70 * 6138
            if case["peak"][slot]:
                ok = prompt >= 0.99 * ideal and prompt > max(others)
            else:
                ok = abs(prompt) < 0.1 * ideal
            verdict(ok, "%s prompt peak wrong on %s" % (source,
                                                       describe(dump)))


def describe(dump):
    accs = " ".join("%s=%d,%d" % (name, i, q)
                    for name, (i, q) in zip(model.TAPS, dump.acc))
    return ("ch %d tag %d epoch %d idx %d flagged %d flags %s %s" %
            (dump.ch, dump.tag, dump.epoch, dump.idx, dump.flag_cnt,
             dump.flag_text(), accs))


def describe_snap(snap):
    return " ".join("%s=%s" % (name, "-" if getattr(snap, name) is None
                               else getattr(snap, name))
                    for name in SNAP_FIELDS)


def main():
    folder = sys.argv[1]
    with open(os.path.join(folder, "case.json")) as source:
        case = json.load(source)
    bands = np.load(os.path.join(folder, "bands.npy"))
    stim_blocks, stim_writes = read_stim(os.path.join(folder, "stim.txt"))
    log = read_log(os.path.join(folder, "tb.log"))
    popped, lost = log["popped"], log["lost"]
    lost_idx = {}
    for _, dump in lost:
        lost_idx.setdefault(dump.ch, set()).add(dump.idx)
    expected, expected_snaps = expected_results(case, bands, log["visible"],
                                                lost_idx)

    passed = 0
    failed = 0
    messages = []

    def verdict(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            messages.append(text)

    # STIMULUS AS PARSED
    verdict(log["blocks"] == stim_blocks,
            "the testbench parsed other blocks than were generated")
    verdict(log["writes"] == stim_writes,
            "the testbench parsed other writes than were generated")
    verdict(any(block[1] >> 39 for block in stim_blocks),
            "no block descriptor has a nonzero start index")

    # DUMPS
    order = {dump.key(): rank for rank, (_, dump) in enumerate(expected)}
    by_key = {dump.key(): dump for _, dump in expected}
    seen = set()
    for cycle, dump in popped:
        want = by_key.get(dump.key())
        if want is None:
            verdict(False, "extra dump at cycle %d: %s" % (cycle,
                                                           describe(dump)))
            continue
        verdict(dump.key() not in seen, "dump twice: %s" % describe(dump))
        seen.add(dump.key())
        verdict(dump == want, "dump differs at cycle %d\n  expected %s\n"
                "  seen     %s" % (cycle, describe(want), describe(dump)))
    ranks = [order[dump.key()] for _, dump in popped if dump.key() in order]
    verdict(ranks == sorted(ranks), "dumps left the FIFO out of order")
    for cycle, dump in lost:
        want = by_key.get(dump.key())
        if want is None:
            verdict(False, "extra lost dump at cycle %d: %s" %
                    (cycle, describe(dump)))
            continue
        verdict(dump.key() not in seen, "dump lost and delivered: %s" %
                describe(dump))
        seen.add(dump.key())
        header = model.Dump(**dict(want.__dict__, acc=[(0, 0)] * 6))
        verdict(dump == header, "lost dump header differs at cycle %d\n"
                "  expected %s\n  seen     %s" % (cycle, describe(header),
                                                  describe(dump)))
        rank = order[dump.key()]
        waiting = sum(1 for pop_cycle, other in popped
                      if order.get(other.key(), -1) < rank and
                      pop_cycle >= cycle)
        verdict(waiting >= ENG_DUMP_DEPTH, "dump lost at cycle %d with %d "
                "entries in the FIFO: %s" % (cycle, waiting, describe(dump)))
    for _, dump in expected:
        verdict(dump.key() in seen, "missing dump: %s" % describe(dump))
    if case.get("peak"):
        check_peaks(case, expected, popped, verdict)
    verdict(len(expected) > 0, "the case expects no dump at all")

    # SNAPSHOTS
    want_snaps = {snap.key(): snap for snap in expected_snaps}
    got_snaps = set()
    for cycle, snap in log["snaps"]:
        want = want_snaps.get(snap.key())
        if want is None:
            verdict(False, "extra snapshot at cycle %d: %s" %
                    (cycle, describe_snap(snap)))
            continue
        verdict(snap.key() not in got_snaps, "snapshot twice: %s" %
                describe_snap(snap))
        got_snaps.add(snap.key())
        verdict(want.matches(snap), "snapshot differs at cycle %d\n"
                "  expected %s\n  seen     %s" % (cycle, describe_snap(want),
                                                  describe_snap(snap)))
    for snap in expected_snaps:
        verdict(snap.key() in got_snaps, "missing snapshot: %s" %
                describe_snap(snap))

    summary = "%s: %d dumps expected, %d popped, %d lost, %d snapshots " \
        "expected (%d running), %d seen" % (
            case["name"], len(expected), len(popped), len(lost),
            len(expected_snaps),
            sum(1 for snap in expected_snaps if snap.running),
            len(log["snaps"]))
    print(summary)
    for text in messages[:20]:
        print("FAIL " + text)
    if len(messages) > 20:
        print("... %d more failures" % (len(messages) - 20))
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
