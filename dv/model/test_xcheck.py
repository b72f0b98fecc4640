"""Cross-check of the vectorized channel model against the per-sample one.

Usage: test_xcheck.py [SEED ...]

One stream per band with an exact gap, a gap with an epoch boundary inside
it, a time-lost gap and blanked samples, and channels on both bands with a
rate update and a code offset for one epoch, late ones, an arm offset, a
lost dump, a stop, arm targets before the stream and inside a gap, and
offsets that set the secondary index. Every field of every dump must be
equal.
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sgn_model as model  # noqa: E402
from sgn_channel import FLAG_NAMES  # noqa: E402
from sgn_channel_ref import run_channel_ref  # noqa: E402

BLOCKS = 260
FIRST_INDEX = 70_000
EXACT_GAP = (23, 41, 37)  # block, offset, count
TIME_LOST_GAP = (131, 9, 600)
BOUNDARY_GAP = (70, 50, 180)  # an epoch of channel 4 ends inside it


def stream_indices():
    indices = []
    lost = []
    index = FIRST_INDEX
    for block in range(BLOCKS):
        for offset in range(model.BLOCK_LEN):
            jump = 0
            marker_lost = False
            for gap_block, gap_offset, count in (EXACT_GAP, BOUNDARY_GAP,
                                                 TIME_LOST_GAP):
                if (block, offset) == (gap_block, gap_offset):
                    jump = count
                    marker_lost = (gap_block, gap_offset, count) == \
                        TIME_LOST_GAP
            index += jump
            indices.append(index)
            lost.append(marker_lost)
            index += 1
    return indices, lost


def band_streams(rng, blocks):
    count = BLOCKS * model.BLOCK_LEN
    streams = []
    for _ in range(2):
        raw_i = rng.integers(-15, 16, count)
        raw_q = rng.integers(-15, 16, count)
        blank = np.zeros(count, dtype=bool)
        for start in rng.integers(0, count - 20, 12):
            blank[start:start + int(rng.integers(1, 20))] = True
        streams.append(model.BandStream(blocks, raw_i, raw_q, blank))
    return streams


def lfsr_cfg(rng, band, length, boc=0, sec_len=1, sec_code=0):
    lfsr1 = model.LfsrCfg(taps=0x1B00, init=0x1FFF, stages_m1=12,
                          reload_en=1, reload_idx=length // 2 + 11)
    lfsr2 = model.LfsrCfg(taps=0x18ED, init=int(rng.integers(1, 8192)),
                          stages_m1=12)
    return model.ChanCfg(src=0, boc=boc, band=band, len_m1=length - 1,
                         lfsr1=lfsr1, lfsr2=lfsr2, sec_len_m1=sec_len - 1,
                         sec_code=sec_code, half_narrow=48, half_wide=200)


def index_of_block(blocks, number, offset=0):
    return blocks[number].index(offset)


def build_runs(rng, blocks):
    """(name, cfg, arm, arm_block, ram, stop_block, rates, offsets)."""
    runs = []
    ram = {}

    # 0: L1, rate update and code offset tagged for one epoch
    cfg = lfsr_cfg(rng, 0, 311)
    rate = int(0.162 * (1 << 32))
    target = (index_of_block(blocks, 3, 17) << 16) + 0x3A7F
    arm = model.ChanArm(target=target, period=(311 << 48) // rate,
                        epoch=65533, sec_idx=0, carr_rate=-123_456_789,
                        code_rate=rate)
    rates = [model.RateUpd(epoch=(65533 + 3) % 65536, carr_rate=98_765_432,
                           code_rate=rate + 700_000, seen=9)]
    offsets = [model.CodeOfs(epoch=(65533 + 3) % 65536, ofs_rate=-9_000_000,
                             seen=12)]
    runs.append(("L1 rate and offset", cfg, arm, 1, ram, None, rates,
                 offsets))

    # 1: L5 with a secondary code and BOC, a late rate update, a late offset
    cfg = lfsr_cfg(rng, 1, 257, boc=1, sec_len=10, sec_code=0b1011001110)
    rate = int(0.151 * (1 << 32))
    target = (index_of_block(blocks, 5, 40) << 16) + 0xFFFF
    arm = model.ChanArm(target=target, period=(257 << 48) // rate, epoch=900,
                        sec_idx=7, carr_rate=33_000_000, code_rate=rate)
    rates = [model.RateUpd(epoch=901, carr_rate=-2_000_000,
                           code_rate=rate - 400_000, seen=40)]
    offsets = [model.CodeOfs(epoch=903, ofs_rate=5_500_000, seen=98)]
    runs.append(("L5 late update and offset", cfg, arm, 4, ram, None, rates,
                 offsets))

    # 2: L1 memory code with BOC and an arm offset; a dump is lost later
    chips = rng.integers(0, 2, 300).astype(np.uint8)
    for number, word in enumerate(model.mem_code_words(chips)):
        ram[100 + number] = word
    cfg = model.ChanCfg(src=1, boc=1, band=0, len_m1=299, mem_base=100,
                        half_narrow=32, half_wide=64)
    rate = int(0.168 * (1 << 32))
    target = (index_of_block(blocks, 8, 0) << 16) + 1
    arm = model.ChanArm(target=target, period=(300 << 48) // rate, epoch=17,
                        code_rate=rate, carr_rate=-700_000_000,
                        code_ofs=3_000_000)
    runs.append(("L1 memory code", cfg, arm, 2, dict(ram), None, [], []))

    # 3: L5, target long before the stream, stopped in mid-run
    cfg = lfsr_cfg(rng, 1, 200)
    rate = int(0.143 * (1 << 32))
    target = ((FIRST_INDEX - 5 * 1398) << 16) + 0x8000
    arm = model.ChanArm(target=target, period=(200 << 48) // rate, epoch=4,
                        code_rate=rate, carr_rate=123)
    runs.append(("L5 early target and stop", cfg, arm, 0, ram, 150, [], []))

    # 4: L1, an epoch ends inside the boundary gap
    cfg = lfsr_cfg(rng, 0, 350)
    rate = int(0.17 * (1 << 32))
    period = (350 << 48) // rate
    boundary = index_of_block(blocks, BOUNDARY_GAP[0], BOUNDARY_GAP[1]) - \
        BOUNDARY_GAP[2] // 2
    target = (boundary << 16) - 3 * period
    arm = model.ChanArm(target=target, period=period, epoch=2000,
                        code_rate=rate, carr_rate=-55_555_555)
    runs.append(("L1 boundary in a gap", cfg, arm, 20, ram, None, [], []))

    # 5: L5 across the time-lost gap, update tagged after it
    cfg = lfsr_cfg(rng, 1, 280, sec_len=20, sec_code=0x842E9)
    rate = int(0.155 * (1 << 32))
    target = (index_of_block(blocks, 100, 33) << 16) + 0x77
    arm = model.ChanArm(target=target, period=(280 << 48) // rate, epoch=40,
                        sec_idx=19, code_rate=rate, carr_rate=400_000_000)
    rates = [model.RateUpd(epoch=44, carr_rate=401_000_000,
                           code_rate=rate + 1_000_000, seen=110)]
    offsets = [model.CodeOfs(epoch=44, ofs_rate=-2_000_000, seen=120),
               model.CodeOfs(epoch=45, ofs_rate=2_500_000, seen=121)]
    runs.append(("L5 time-lost", cfg, arm, 95, ram, None, rates, offsets))

    # 6: L5, target inside the exact gap, so the start is one period later
    cfg = lfsr_cfg(rng, 1, 330, boc=1)
    rate = int(0.165 * (1 << 32))
    gap_middle = index_of_block(blocks, EXACT_GAP[0], EXACT_GAP[1]) - \
        EXACT_GAP[2] // 2
    arm = model.ChanArm(target=(gap_middle << 16) - 0x5000,
                        period=(330 << 48) // rate, epoch=65535, sec_idx=0,
                        code_rate=rate, carr_rate=-1)
    runs.append(("L5 target in a gap", cfg, arm, 10, ram, None, [], []))

    # 7: L1, target on the first sample of a block
    cfg = lfsr_cfg(rng, 0, 290)
    rate = int(0.133 * (1 << 32))
    arm = model.ChanArm(target=(index_of_block(blocks, 30) << 16) - 0xFFFF,
                        period=(290 << 48) // rate, epoch=7, code_rate=rate,
                        carr_rate=2_000_000_000, code_ofs=-1_500_000)
    runs.append(("L1 target at a block start", cfg, arm, 27, ram, None, [],
                 []))

    # 8: L5 with BOC and wide taps, offsets that set the secondary index,
    # one on time and one late
    cfg = lfsr_cfg(rng, 1, 280, boc=1, sec_len=20, sec_code=0x5B2C9)
    rate = int(0.15 * (1 << 32))
    target = (index_of_block(blocks, 13, 5) << 16) + 0x1234
    arm = model.ChanArm(target=target, period=(280 << 48) // rate,
                        epoch=500, sec_idx=11, code_rate=rate,
                        carr_rate=77_000_000)
    offsets = [model.CodeOfs(epoch=502, ofs_rate=0, seen=40, sec_set=1,
                             sec_idx=6),
               model.CodeOfs(epoch=504, ofs_rate=1_000_000, seen=140,
                             sec_set=1, sec_idx=3)]
    runs.append(("L5 secondary index set", cfg, arm, 10, ram, None, [],
                 offsets))
    return runs


def dump_fields(dump):
    return (dump.ch, dump.tag, dump.epoch, dump.idx, dump.flag_cnt,
            dump.flags, [tuple(pair) for pair in dump.acc])


def run_seed(seed, score):
    rng = np.random.default_rng(seed)
    indices, lost_flags = stream_indices()
    blocks = model.blocks_from_indices(indices, lost_flags)
    streams = band_streams(rng, blocks)
    flags_seen = 0
    total = 0
    for ch, (name, cfg, arm, arm_block, ram, stop_block, rates,
             offsets) in enumerate(build_runs(rng, blocks)):
        stream = streams[cfg.band]
        common = dict(ch=ch, tag=ch + 1, ram=ram, stop_block=stop_block,
                      rates=rates, offsets=offsets)
        lost = ()
        if ch == 2:
            first = model.run_channel(stream, cfg, arm, arm_block, **common)
            lost = (first[1].idx,) if len(first) > 2 else ()
        fast = model.run_channel(stream, cfg, arm, arm_block, lost=lost,
                                 **common)
        slow = run_channel_ref(stream, cfg, arm, arm_block, lost=lost,
                               **common)
        what = "seed %d ch %d (%s)" % (seed, ch, name)
        score(len(fast) >= 3, "%s: the vectorized model dumps %d times, at "
              "least 3 expected" % (what, len(fast)))
        score(len(fast) == len(slow), "%s: %d vectorized dumps, %d per-sample"
              % (what, len(fast), len(slow)))
        for number, (one, two) in enumerate(zip(fast, slow)):
            same = dump_fields(one) == dump_fields(two)
            score(same, "%s dump %d: vectorized %s, per-sample %s" %
                  (what, number, dump_fields(one), dump_fields(two)))
            if not same:
                break
            flags_seen |= one.flags
        total += len(fast)
        print("%s: %d dumps, flags %s" % (
            what, len(fast),
            ",".join(sorted({FLAG_NAMES[bit] for dump in fast
                             for bit in range(7) if dump.flags >> bit & 1}))
            or "-"))
    # A changed spacing must show, so the comparison can fail.
    name, cfg, arm, arm_block, ram, stop_block, rates, offsets = \
        build_runs(np.random.default_rng(seed), blocks)[0]
    wider = model.ChanCfg(**dict(cfg.__dict__,
                                 half_narrow=cfg.half_narrow + 1))
    fast = model.run_channel(streams[0], cfg, arm, arm_block, ram=ram)
    slow = run_channel_ref(streams[0], wider, arm, arm_block, ram=ram)
    score([dump_fields(one) for one in fast] !=
          [dump_fields(two) for two in slow],
          "seed %d: a spacing one step wider changes the dumps" % seed)

    # The case must reach every flag, or a rule went untested.
    for bit, name in enumerate(FLAG_NAMES):
        score(bool(flags_seen >> bit & 1), "seed %d: some dump carries %s" %
              (seed, name))
    return total


def main():
    seeds = [int(arg) for arg in sys.argv[1:]] or [1]
    counts = {"passed": 0, "failed": 0}

    def score(ok, text):
        if ok:
            counts["passed"] += 1
        else:
            counts["failed"] += 1
            print("FAIL " + text)

    for seed in seeds:
        total = run_seed(seed, score)
        print("seed %d: %d dumps compared" % (seed, total))
    print("%d passed, %d failed" % (counts["passed"], counts["failed"]))
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
