"""Engine test cases.

Usage: engine_cases.py CASE SEED FOLDER
"""

import os
import sys

import numpy as np

from engine_stim import BLOCK_LEN, SLOTS, Case, model

PHASE_ONE = 1 << 32
CODE_RATE_MAX = 0x2B851EB8
# GPS C/A registers in the engine's form (checked against galois in dv/lfsr)
CA_G1 = model.LfsrCfg(taps=0x204, init=0x3FF, stages_m1=9)
CA_G2_TAPS = 0x3A6


def code_rate(rng, low=0.10, high=0.17):
    return int(rng.uniform(low, high) * PHASE_ONE)


def period_of(length, rate):
    """Code period in 24.16 samples for a length and code rate."""
    return (length << 48) // rate


def mem_cfg(case, base, length, band=0, boc=0, narrow=64, wide=128):
    chips = case.rng.integers(0, 2, length).astype(np.uint8)
    case.mem_code(base, chips)
    return model.ChanCfg(src=1, boc=boc, band=band, len_m1=length - 1,
                         mem_base=base, half_narrow=narrow, half_wide=wide)


def ca_cfg(case, band=0, boc=0, narrow=64, wide=128, g2_init=None):
    init = int(case.rng.integers(1, 1 << 10)) if g2_init is None else g2_init
    return model.ChanCfg(src=0, boc=boc, band=band, len_m1=1022, lfsr1=CA_G1,
                         lfsr2=model.LfsrCfg(taps=CA_G2_TAPS, init=init,
                                             stages_m1=9),
                         half_narrow=narrow, half_wide=wide)


def short_lfsr_cfg(case, band=0, length=600):
    """A short-cycled two-register code, like L5 and E5a but shorter."""
    lfsr1 = model.LfsrCfg(taps=0x1A00 >> 1, init=0x1FFF, stages_m1=12,
                          reload_en=1, reload_idx=length // 2 + 7)
    lfsr2 = model.LfsrCfg(taps=0x10D3, init=int(case.rng.integers(1, 8192)),
                          stages_m1=12)
    return model.ChanCfg(src=0, band=band, len_m1=length - 1, lfsr1=lfsr1,
                         lfsr2=lfsr2, half_narrow=32, half_wide=160)


def future_arm(case, cfg, block, lead_blocks=6, rate=None, epoch=None,
               sec_idx=0, frac=None, code_ofs=0):
    """Arm whose target lies ``lead_blocks`` after a block's start."""
    rng = case.rng
    rate = code_rate(rng) if rate is None else rate
    frac = int(rng.integers(0, 1 << 16)) if frac is None else frac
    start = case.blocks[block].start_idx + lead_blocks * BLOCK_LEN
    offset = int(rng.integers(0, BLOCK_LEN))
    return model.ChanArm(
        target=((start + offset) << 16) + frac,
        period=period_of(cfg.len_m1 + 1, rate),
        epoch=int(rng.integers(0, 1 << 16)) if epoch is None else epoch,
        sec_idx=sec_idx, carr_rate=int(rng.integers(-(1 << 31), 1 << 31)),
        code_rate=rate, code_ofs=code_ofs)


def past_arm(case, cfg, block, periods=3, rate=None, sec_idx=0):
    """Arm whose target lies about ``periods - 0.5`` periods in the past.

    The caught-up target lands half a period after the block where the
    catch-up ends, so the result does not depend on whether the read-ahead
    that sees the tag change already takes a step.
    """
    arm = future_arm(case, cfg, block, lead_blocks=0, rate=rate,
                     sec_idx=sec_idx)
    period = arm.period
    distance = periods * (period - (BLOCK_LEN << 16)) - period // 2
    arm.target = max(0, (case.blocks[block].start_idx << 16) - distance)
    return arm


def dump_blocks(case, slot):
    """(block, ended epoch) of every dump of a slot's last run, by the model.

    Commands are assumed to be seen one block after they are issued, which
    is exact to a block; cases keep a margin of several blocks from it.
    """
    return [(position // BLOCK_LEN, epoch)
            for position, epoch in dump_positions(case, slot)]


def dump_positions(case, slot):
    """(stream position, ended epoch) of every dump of a slot's last run."""
    bands = [np.concatenate(case.bands[band]) for band in range(2)]
    cfg = None
    run = None
    for command in case.commands:
        if command["slot"] != slot:
            continue
        seen = command["block"] + 1
        if command["op"] == "ASSIGN":
            cfg = command["cfg_obj"]
        elif command["op"] == "ARM":
            run = dict(cfg=cfg, arm=model.ChanArm(**command["arm"]),
                       block=seen, rates=[], offsets=[])
        elif command["op"] == "RATE":
            run["rates"].append(model.RateUpd(
                command["epoch"], command["carr_rate"], command["code_rate"],
                seen))
        elif command["op"] == "OFFSET":
            run["offsets"].append(model.CodeOfs(
                command["epoch"], command["ofs_rate"], seen,
                command.get("sec_set", 0), command.get("sec_idx", 0)))
    cfg = run["cfg"]
    stream = model.BandStream(case.blocks, bands[cfg.band][:, 0],
                              bands[cfg.band][:, 1], bands[cfg.band][:, 2])
    dumps = model.run_channel(stream, cfg, run["arm"], run["block"],
                              ram=case.ram, rates=run["rates"],
                              offsets=run["offsets"])
    return [(int(np.searchsorted(stream.idx, d.idx)), d.epoch)
            for d in dumps]


def assign_arm(case, slot, cfg, arm, block=0, at=None):
    at = int(case.rng.integers(0, 300)) if at is None else at
    case.assign(slot, block, at, cfg)
    case.commands[-1]["cfg_obj"] = cfg
    case.arm(slot, block, at + 2, arm)


# CASES
def case_offsets(case):
    """Dumps at slot offsets 0, 1, 40 and 63 with exact 2048-sample epochs."""
    case.add_blocks(220)
    rate = 1 << 29
    for slot, offset in enumerate((0, 1, 40, 63)):
        cfg = mem_cfg(case, 40 * slot, 256)
        arm = future_arm(case, cfg, 0, rate=rate, frac=0)
        arm.target = (case.blocks[8 + slot].start_idx + offset) << 16
        assign_arm(case, slot, cfg, arm)
    for slot in (4, 5):
        cfg = ca_cfg(case, band=slot - 4)
        assign_arm(case, slot, cfg, future_arm(case, cfg, 0,
                                               rate=PHASE_ONE // 6))


def case_late_rate(case):
    """On-time, late and replaced rate updates and a late offset."""
    case.add_blocks(260)
    for slot in range(SLOTS):
        cfg = mem_cfg(case, 20 * slot, 400, band=slot % 2)
        assign_arm(case, slot, cfg, future_arm(case, cfg, 0))
    rng = case.rng
    for slot in range(SLOTS):
        dumps = dump_blocks(case, slot)
        block, epoch = dumps[2]  # epoch + 1 begins in this block
        new_rate = code_rate(rng)
        carr = int(rng.integers(-(1 << 31), 1 << 31))
        if slot == 0:    # late by several blocks
            case.rate(slot, block + 4, 100, epoch + 1, carr, new_rate)
        elif slot == 1:  # on time
            case.rate(slot, block + 4, 100, epoch + 2, carr, new_rate)
        elif slot == 2:  # replaced before its epoch
            case.rate(slot, block + 3, 100, epoch + 2, carr, new_rate)
            case.rate(slot, block + 6, 100, epoch + 2, -carr,
                      code_rate(rng))
        elif slot == 3:  # late, then on time for the epoch after
            case.rate(slot, block + 4, 100, epoch, carr, new_rate)
            late_block, _ = dump_blocks(case, slot)[3]
            case.rate(slot, late_block + 3, 100, epoch + 3, -carr,
                      code_rate(rng))
        elif slot == 4:  # late offset
            case.offset(slot, block + 4, 100, epoch + 1, 1 << 24)
        else:            # late rate and late offset together
            case.rate(slot, block + 4, 100, epoch + 1, carr, new_rate)
            case.offset(slot, block + 4, 101, epoch + 1, -(1 << 25))


def case_rate_offset(case):
    """A rate update and a code offset for one epoch, written together or
    apart."""
    case.add_blocks(260)
    for slot in range(SLOTS):
        cfg = mem_cfg(case, 20 * slot, 400, band=slot % 2)
        assign_arm(case, slot, cfg, future_arm(case, cfg, 0))
    rng = case.rng
    for slot in range(SLOTS):
        block, epoch = dump_blocks(case, slot)[1]
        carr = int(rng.integers(-(1 << 31), 1 << 31))
        rate = code_rate(rng)
        ofs = int(rng.integers(-(1 << 26), 1 << 26))
        if slot == 0:    # back to back, same read-ahead
            case.rate(slot, block + 3, 10, epoch + 2, carr, rate)
            case.offset(slot, block + 3, 10, epoch + 2, ofs)
        elif slot == 1:  # blocks apart
            case.rate(slot, block + 3, 10, epoch + 2, carr, rate)
            case.offset(slot, block + 9, 200, epoch + 2, ofs)
        elif slot == 2:  # around this slot's read-ahead
            case.offset(slot, block + 3, 2 * 64 - 1, epoch + 2, ofs)
            case.rate(slot, block + 3, 2 * 64 + 1, epoch + 2, carr, rate)
        elif slot == 3:  # both late
            case.rate(slot, block + 3, 10, epoch + 1, carr, rate)
            case.offset(slot, block + 3, 10, epoch + 1, ofs)
        elif slot == 4:  # rate on time, offset late
            case.rate(slot, block + 3, 10, epoch + 2, carr, rate)
            case.offset(slot, block + 4, 10, epoch + 1, ofs)
        else:            # first-epoch offset from the arm, then an offset
            case.offset(slot, block + 3, 10, epoch + 3, ofs)


def case_arm(case):
    """Arms in the future and in the past with period catch-up."""
    case.add_blocks(300)
    for slot in range(3):
        cfg = mem_cfg(case, 20 * slot, 300 + 50 * slot)
        arm = future_arm(case, cfg, 10 * slot, lead_blocks=5 + 7 * slot,
                         code_ofs=(1 << 23) if slot == 1 else 0)
        assign_arm(case, slot, cfg, arm, block=10 * slot)
    for slot in range(3, SLOTS):
        cfg = mem_cfg(case, 20 * slot, 256, band=1)
        cfg.sec_len_m1 = 4
        cfg.sec_code = int(case.rng.integers(0, 32))
        arm = past_arm(case, cfg, 20, periods=slot - 1, sec_idx=slot - 3)
        assign_arm(case, slot, cfg, arm, block=20)


def case_mem_wrap(case):
    """Memory codes across word and code wraps at the highest code rate."""
    case.add_blocks(240)
    top = CODE_RATE_MAX
    for slot, length in enumerate((128, 130, 191, 300, 1000, 257)):
        cfg = mem_cfg(case, 100 + 30 * slot, length, band=slot % 2,
                      boc=int(slot == 4), narrow=128, wide=256)
        arm = future_arm(case, cfg, 0, rate=top - slot * 1000)
        assign_arm(case, slot, cfg, arm)


def case_boc(case):
    """BOC(1,1) on LFSR and memory codes with several spacings."""
    case.add_blocks(240)
    spacings = ((0, 0), (16, 48), (64, 128), (128, 256), (255, 256),
                (100, 101))
    for slot, (narrow, wide) in enumerate(spacings):
        if slot % 2:
            cfg = mem_cfg(case, 30 * slot, 700, boc=1, narrow=narrow,
                          wide=wide)
        else:
            cfg = ca_cfg(case, boc=1, narrow=narrow, wide=wide)
        assign_arm(case, slot, cfg, future_arm(case, cfg, 0))


def case_secondary(case):
    """E5a-like 20-bit and L5-like 10-bit secondary codes."""
    case.add_blocks(420)
    for slot in range(SLOTS):
        cfg = short_lfsr_cfg(case, band=1, length=400 + 30 * slot)
        cfg.sec_len_m1 = 19 if slot < 3 else 9
        cfg.sec_code = int(case.rng.integers(0, 1 << (cfg.sec_len_m1 + 1)))
        sec_idx = int(case.rng.integers(0, cfg.sec_len_m1 + 1))
        if slot % 3 == 2:
            arm = past_arm(case, cfg, 12, periods=2, sec_idx=sec_idx)
            assign_arm(case, slot, cfg, arm, block=12)
        else:
            assign_arm(case, slot, cfg,
                       future_arm(case, cfg, 0, sec_idx=sec_idx))


def case_gaps(case):
    """Gaps of 1, 9, 12, 16 and 255 samples, an epoch inside a gap and a
    time-lost marker."""
    rate = 1 << 29  # 2048-sample epochs of a 256-chip code
    start = 1000 + 8 * BLOCK_LEN + 5
    # Epoch k starts at index start + 2048 k whatever the gaps, so a gap
    # placed around one of these indices holds an epoch crossing.
    gaps = {30: (17, 1, 0), 45: (40, 9, 0), 60: (0, 12, 0), 75: (63, 16, 0),
            90: (5, 255, 0), 150: (20, 30, 1), 170: (50, 7, 0)}
    case.add_blocks(200, gaps={})
    crossing = start + 2048 * 4
    for number in range(len(case.blocks)):
        if case.blocks[number].start_idx > crossing - 200:
            gaps[number] = (10, 200, 0)
            break
    case.blocks.clear()
    case.idle.clear()
    case.bands = [[], []]
    case.next_idx = 1000
    case.add_blocks(260, gaps=gaps)
    for slot in range(SLOTS):
        if slot < 3:
            cfg = mem_cfg(case, 20 * slot, 256, band=slot % 2)
            arm = future_arm(case, cfg, 0, rate=rate, frac=0)
            arm.target = (start + 17 * slot) << 16
        else:
            cfg = ca_cfg(case, band=slot % 2) if slot < 5 else \
                short_lfsr_cfg(case, band=1, length=700)
            arm = future_arm(case, cfg, 0)
        assign_arm(case, slot, cfg, arm)


def case_dump_full(case):
    """Dump FIFO full: lost dumps and the dump_lost flag."""
    case.add_blocks(200)
    for slot in range(SLOTS):
        cfg = mem_cfg(case, 20 * slot, 128 + 8 * slot, band=slot % 2)
        assign_arm(case, slot, cfg, future_arm(case, cfg, 0,
                                               lead_blocks=4 + slot))
    case.hold_pops(60, 0)
    case.hold_pops(100, 60)


def case_reassign(case):
    """ASSIGN and STOP while a dump of the channel is in the FIFO."""
    case.add_blocks(240)
    for slot in range(SLOTS):
        cfg = mem_cfg(case, 20 * slot, 300, band=slot % 2)
        assign_arm(case, slot, cfg, future_arm(case, cfg, 0))
    block, _ = dump_blocks(case, 0)[1]
    case.hold_pops(block - 1, 0)
    cfg = mem_cfg(case, 200, 500, band=1)
    case.assign(0, block + 1, 30, cfg)
    case.commands[-1]["cfg_obj"] = cfg
    case.stop(1, block + 1, 90)
    case.hold_pops(block + 4, 70)
    case.arm(0, block + 8, 30, future_arm(case, cfg, block + 8))


def case_random(case):
    """Mixed channels, commands, gaps and backpressure from a seed."""
    rng = case.rng
    case.blank_rate = 0.02
    gaps = {}
    for number in rng.choice(np.arange(20, 300), 8, replace=False):
        gaps[int(number)] = (int(rng.integers(0, BLOCK_LEN)),
                             int(rng.choice([1, 2, 9, 12, 16, 100, 255])),
                             int(rng.random() < 0.15))
    case.add_blocks(320, gaps=gaps)
    case.pops = [(0, int(rng.integers(5, 100)))]
    for slot in range(SLOTS):
        kind = int(rng.integers(0, 3))
        band = int(rng.integers(0, 2))
        if kind == 0:
            cfg = mem_cfg(case, 150 * slot, int(rng.integers(128, 900)),
                          band=band, boc=int(rng.integers(0, 2)))
        elif kind == 1:
            cfg = ca_cfg(case, band=band, boc=int(rng.integers(0, 2)))
        else:
            cfg = short_lfsr_cfg(case, band=band,
                                 length=int(rng.integers(200, 900)))
        cfg.half_wide = int(rng.integers(0, 257))
        cfg.half_narrow = int(rng.integers(0, cfg.half_wide + 1))
        if rng.random() < 0.5:
            cfg.sec_len_m1 = int(rng.integers(0, 128))
            cfg.sec_code = int(rng.integers(0, 1 << 62)) << 66 | int(
                rng.integers(0, 1 << 62))
        block = int(rng.integers(0, 10))
        if rng.random() < 0.3:
            arm = past_arm(case, cfg, block + 15, periods=2)
            assign_arm(case, slot, cfg, arm, block=block + 15)
        else:
            assign_arm(case, slot, cfg, future_arm(
                case, cfg, block, code_ofs=int(rng.integers(-(1 << 22),
                                                            1 << 22))))
        dumps = dump_blocks(case, slot)
        for number in range(1, len(dumps) - 3, 2):
            dump_block, epoch = dumps[number]
            case.rate(slot, dump_block + 3, int(rng.integers(0, 380)),
                      epoch + 2, int(rng.integers(-(1 << 31), 1 << 31)),
                      code_rate(rng))
            if rng.random() < 0.3:
                case.offset(slot, dump_block + 4, int(rng.integers(0, 380)),
                            epoch + 2, int(rng.integers(-(1 << 24),
                                                        1 << 24)))


def measure_every(case, step, skip=()):
    """A measurement sample at a random offset in every ``step``-th block
    that has none yet."""
    for number in range(0, len(case.blocks), step):
        if not case.blocks[number].meas_valid and number not in skip:
            case.measure(number * BLOCK_LEN +
                         int(case.rng.integers(0, BLOCK_LEN)))


def measure_at(case, positions):
    """Measurement samples at stream positions, one per block at most."""
    for position in positions:
        if not case.blocks[position // BLOCK_LEN].meas_valid:
            case.measure(position)


def marker_positions(case):
    return [number * BLOCK_LEN + block.marker_off
            for number, block in enumerate(case.blocks)
            if block.marker_valid]


def case_snapshot(case):
    """Snapshots at a start sample, at dump samples, at gap and time-lost
    markers, under a first-epoch offset and after a rate update, and of
    channels that wait for their target, were stopped or were never
    assigned."""
    rng = case.rng
    case.blank_rate = 0.05
    gaps = {70: (30, 12, 0), 100: (0, 255, 0), 130: (45, 80, 1),
            160: (10, 3000, 1)}
    case.add_blocks(200, gaps=gaps)
    cfg = mem_cfg(case, 0, 256)
    arm = future_arm(case, cfg, 0, rate=1 << 29, frac=0)
    arm.target = case.blocks[8].start_idx << 16
    assign_arm(case, 0, cfg, arm)
    cfg = mem_cfg(case, 20, 300, band=1)
    assign_arm(case, 1, cfg, future_arm(case, cfg, 0, code_ofs=-(1 << 24)))
    cfg = ca_cfg(case)
    assign_arm(case, 2, cfg, future_arm(case, cfg, 0))
    cfg = mem_cfg(case, 60, 200)
    assign_arm(case, 3, cfg, future_arm(case, cfg, 0, lead_blocks=400))
    cfg = short_lfsr_cfg(case, band=1, length=300)
    assign_arm(case, 4, cfg, future_arm(case, cfg, 0))
    case.stop(4, 120, 200)
    for slot in (1, 2):
        block, epoch = dump_blocks(case, slot)[1]
        case.rate(slot, block + 3, 50, epoch + 2,
                  int(rng.integers(-(1 << 31), 1 << 31)), code_rate(rng))
    case.offset(2, block + 3, 60, epoch + 3, 1 << 24)
    positions = [8 * BLOCK_LEN]
    for slot in range(3):
        positions += [position for position, _ in dump_positions(case, slot)]
    measure_at(case, marker_positions(case) + positions)
    measure_every(case, 5)


def case_lost_retag(case):
    """Dumps lost at a full FIFO, then a new tag before the channel's next
    dump. The first dump under the new tag carries no ``dump_lost``, and the
    channels that keep their tag carry it on their next dump."""
    rng = case.rng
    case.add_blocks(220)
    cfgs = []
    for slot in range(SLOTS):
        cfg = mem_cfg(case, 20 * slot, 128 + 4 * slot, band=slot % 2)
        cfgs.append(cfg)
        assign_arm(case, slot, cfg, future_arm(
            case, cfg, 0, lead_blocks=4 + slot,
            rate=code_rate(rng, 0.15, 0.17)))
    case.hold_pops(30, 0)

    # Slots 0 and 2 have an update and an offset from the old run that the
    # old run has seen but not reached. For the new run their epoch has
    # begun, so they would apply late at its first dump if they survived
    # the new tag.
    future = {}
    for slot in (0, 2):
        old_epoch = [epoch for block, epoch in dump_blocks(case, slot)
                     if block <= 58][-1]
        future[slot] = (old_epoch + 1000) % (1 << 16)
        case.rate(slot, 58, 40 + 100 * slot, future[slot], 1 << 21,
                  code_rate(rng))
        case.offset(slot, 58, 42 + 100 * slot, future[slot], 1 << 24)
    arm = future_arm(case, cfgs[0], 62, lead_blocks=5,
                     epoch=(future[0] + 5) % (1 << 16))
    case.arm(0, 62, 20, arm)
    case.stop(1, 62, 140)
    cfg = mem_cfg(case, 170, 200)
    case.assign(1, 66, 10, cfg)
    case.arm(1, 66, 12, future_arm(case, cfg, 66))
    cfg = mem_cfg(case, 190, 180, band=1)
    case.assign(2, 62, 250, cfg)
    arm = past_arm(case, cfg, 62, periods=2)
    arm.epoch = (future[2] + 5) % (1 << 16)
    case.arm(2, 62, 252, arm)
    case.stop(3, 62, 300)
    case.hold_pops(68, 100)
    measure_every(case, 9)


def case_retag_pending(case):
    """Rate updates and offsets written just after an ARM. Slots 0 and 2 see
    them at the same read-ahead as the new tag, where they are discarded.
    Slot 1 sees them at a later read-ahead and applies them, and slot 3 is a
    running channel with an update of its own."""
    rng = case.rng
    case.add_blocks(120)
    cfgs = []
    for slot in range(4):
        cfg = mem_cfg(case, 20 * slot, 128 + 8 * slot, band=slot % 2)
        cfgs.append(cfg)
        assign_arm(case, slot, cfg, future_arm(
            case, cfg, 0, lead_blocks=4, rate=code_rate(rng, 0.15, 0.17)))
    block, epoch = [item for item in dump_blocks(case, 3) if item[0] < 26][-1]
    case.rate(3, 30, 20, epoch + 2, -(1 << 21), code_rate(rng))
    arms = [future_arm(case, cfgs[slot], 30, lead_blocks=5, epoch=1000)
            for slot in range(3)]
    for slot in range(3):
        case.arm(slot, 30, 20 + 4 * slot, arms[slot])
    # Slot read-aheads fall at cycles 0, 64 and 128 of each block.
    case.rate(0, 30, 200, 1001, -(1 << 22), code_rate(rng))
    case.offset(0, 30, 202, 1001, -(1 << 25))
    case.rate(1, 30, 200, 1001, 1 << 22, code_rate(rng))
    case.offset(1, 30, 202, 1001, 1 << 25)
    case.offset(2, 30, 60, 1001, 1 << 25)
    measure_every(case, 4)


def sec_code_of(case, length):
    """A secondary code of a length that holds both chip values."""
    while True:
        code = int(case.rng.integers(0, 1 << length)) if length < 63 else \
            int.from_bytes(case.rng.bytes((length + 7) // 8), "little") & \
            ((1 << length) - 1)
        if 0 < code < (1 << length) - 1:
            return code


def natural_index(arm, cfg, epoch):
    """Secondary index an epoch has when no offset sets it."""
    return (arm.sec_idx + epoch - arm.epoch) % (cfg.sec_len_m1 + 1)


def other_index(case, cfg, index):
    """An index whose secondary chip differs from that of ``index``."""
    length = cfg.sec_len_m1 + 1
    bit = (cfg.sec_code >> index) & 1
    choices = [n for n in range(length) if (cfg.sec_code >> n) & 1 != bit]
    return int(case.rng.choice(choices))


def case_sec_set(case):
    """Offsets that set the secondary index: on time with and without a
    rate, late, at the last index, twice, and replaced by one without."""
    case.add_blocks(330)
    arms = []
    cfgs = []
    for slot, (band, length) in enumerate(((1, 20), (1, 10), (1, 20), (1, 4),
                                           (0, 25), (0, 100))):
        if slot == 4:
            cfg = mem_cfg(case, 40, 210, boc=1, narrow=32, wide=96)
        else:
            cfg = short_lfsr_cfg(case, band=band, length=190 + 10 * slot)
        cfg.sec_len_m1 = length - 1
        cfg.sec_code = sec_code_of(case, length)
        arm = future_arm(case, cfg, 0, sec_idx=int(case.rng.integers(
            0, length)), rate=code_rate(case.rng, 0.14, 0.17))
        assign_arm(case, slot, cfg, arm)
        arms.append(arm)
        cfgs.append(cfg)
    for slot in range(SLOTS):
        cfg = cfgs[slot]
        arm = arms[slot]
        block, epoch = dump_blocks(case, slot)[2]
        due = (epoch + 2) % (1 << 16)
        index = other_index(case, cfg, natural_index(arm, cfg, due))
        if slot == 0:    # index correction: rate 0, on time
            case.offset(slot, block + 3, 10, due, 0, 1, index)
        elif slot == 1:  # with a rate, then a plain offset two epochs on
            case.offset(slot, block + 3, 10, due, 1 << 24, 1, index)
            case.offset(slot, block + 9, 10, (due + 2) % (1 << 16),
                        -(1 << 24))
        elif slot == 2:  # late: the next epoch takes the index
            case.offset(slot, block + 4, 100, (epoch + 1) % (1 << 16), 0, 1,
                        index)
        elif slot == 3:  # the last index, so the epoch after wraps to 0
            case.offset(slot, block + 3, 10, due, 0, 1, cfg.sec_len_m1)
        elif slot == 4:  # on time, then late two epochs on
            case.offset(slot, block + 3, 10, due, 1 << 23, 1, index)
            later, later_epoch = dump_blocks(case, slot)[5]
            case.offset(slot, later + 4, 100, (later_epoch + 1) % (1 << 16),
                        0, 1, other_index(case, cfg, index))
        else:            # replaced before its epoch by one without sec_set
            case.offset(slot, block + 3, 10, due, 0, 1, index)
            case.offset(slot, block + 5, 10, due, 1 << 22)


def case_rate_max(case):
    """Code rate at ``CODE_RATE_MAX`` over gaps of up to 255 samples with
    LFSR, short-cycled, memory and BOC codes, an update to the ceiling and a
    negative offset."""
    rng = case.rng
    gaps = {}
    for number in range(20, 230, 13):
        gaps[number] = (int(rng.integers(0, BLOCK_LEN)),
                        int(rng.choice([200, 254, 255])), 0)
    gaps[98] = (33, 255, 1)
    case.add_blocks(240, gaps=gaps)
    top = CODE_RATE_MAX
    plans = (ca_cfg(case), short_lfsr_cfg(case, band=1, length=1000),
             mem_cfg(case, 0, 128), mem_cfg(case, 40, 900, boc=1, band=1),
             ca_cfg(case, boc=1), mem_cfg(case, 80, 400))
    for slot, cfg in enumerate(plans):
        if slot == 4:
            arm = future_arm(case, cfg, 0, rate=code_rate(rng, 0.1, 0.12))
        elif slot == 5:
            arm = future_arm(case, cfg, 0, rate=top, code_ofs=-(1 << 24))
        else:
            arm = future_arm(case, cfg, 0, rate=top)
        assign_arm(case, slot, cfg, arm)
    block, epoch = dump_blocks(case, 4)[0]
    case.rate(4, block + 3, 70, epoch + 2, 1 << 20, top)
    block, epoch = dump_blocks(case, 5)[1]
    case.offset(5, block + 3, 70, epoch + 2, -(1 << 26))
    measure_at(case, marker_positions(case))
    measure_every(case, 7)


def case_markers(case):
    """Starts on an ordinary and on a time-lost marker sample, targets inside
    both kinds of gap, a start just before a marker, and LFSR settings with
    init and tap bits above the stage count. Markers lie 30 blocks apart, so
    the first epoch of a short code holds only its own."""
    gaps = {12: (20, 40, 0), 42: (33, 200, 1), 72: (0, 9, 0),
            102: (50, 255, 1), 132: (40, 6, 0), 162: (7, 1000, 1),
            215: (25, 100, 1), 230: (60, 30, 0)}
    case.add_blocks(250, gaps=gaps)
    fast = int(0.17 * PHASE_ONE)

    def index_at(number, offset):
        return case.blocks[number].index(offset)

    plans = (
        (0, index_at(12, 20) << 16),            # on an ordinary marker
        (1, index_at(42, 33) << 16),            # on a time-lost marker
        (2, (index_at(72, 0) - 4) << 16),       # inside an ordinary gap
        (3, (index_at(102, 50) - 100) << 16),   # inside a time-lost gap
        (4, (index_at(132, 39) << 16) - 1),     # just before a marker
        (5, index_at(162, 7) << 16),            # on an over-range marker
    )
    for slot, target in plans:
        if slot == 4:
            cfg = ca_cfg(case, g2_init=0x2C5)
            cfg.lfsr1 = model.LfsrCfg(taps=0xFE04, init=0xB3FF, stages_m1=9)
            cfg.lfsr2 = model.LfsrCfg(taps=0x53A6, init=0xA6C5, stages_m1=9)
        elif slot == 5:
            cfg = short_lfsr_cfg(case, length=300)
            cfg.lfsr2.init |= 0xE000
            cfg.lfsr1.taps |= 0x8000
        else:
            cfg = mem_cfg(case, 30 * slot, 128 + 10 * slot, band=slot % 2)
        arm = future_arm(case, cfg, 0, rate=fast, frac=0)
        arm.target = target
        assign_arm(case, slot, cfg, arm)
    measure_at(case, marker_positions(case))
    measure_every(case, 11)


def random_cfg(case, base):
    rng = case.rng
    band = int(rng.integers(0, 2))
    draw = rng.random()
    if draw < 0.45:
        cfg = mem_cfg(case, base, int(rng.integers(128, 600)), band=band,
                      boc=int(rng.integers(0, 2)))
    elif draw < 0.9:
        cfg = short_lfsr_cfg(case, band=band,
                             length=int(rng.integers(200, 700)))
        cfg.boc = int(rng.integers(0, 2))
    else:
        cfg = ca_cfg(case, band=band, boc=int(rng.integers(0, 2)))
    cfg.half_wide = int(rng.integers(0, 257))
    cfg.half_narrow = int(rng.integers(0, cfg.half_wide + 1))
    if rng.random() < 0.5:
        cfg.sec_len_m1 = int(rng.integers(0, 128))
        cfg.sec_code = int(rng.integers(0, 1 << 62)) << 66 | int(
            rng.integers(0, 1 << 62))
    return cfg


def case_mixed(case):
    """Random channels with short epochs, reassignments and stops, gaps of
    every kind, dump FIFO stalls and measurement samples, from a seed."""
    rng = case.rng
    case.blank_rate = 0.03
    total = 400
    gaps = {}
    for number in rng.choice(np.arange(10, total - 10), 12, replace=False):
        count = int(rng.choice([1, 3, 9, 12, 16, 64, 200, 255, 256, 1000,
                                40000]))
        lost = count > 255 or rng.random() < 0.2
        gaps[int(number)] = (int(rng.integers(0, BLOCK_LEN)), count,
                             int(lost))
    case.add_blocks(total, gaps=gaps)
    case.pops = [(0, int(rng.integers(20, 100)))]
    for stall in sorted(rng.choice(np.arange(30, total - 40), 2,
                                   replace=False)):
        case.hold_pops(int(stall), 0)
        case.hold_pops(int(stall) + int(rng.integers(5, 30)),
                       int(rng.integers(20, 100)))
    for slot in range(SLOTS):
        block = int(rng.integers(0, 10))
        run_number = 0
        retag = False
        cfg = None
        while block < total - 40:
            # A new tag keeps the code half of the time.
            same_code = retag and rng.random() < 0.5
            if not same_code:
                cfg = random_cfg(case, 100 * slot + 12 * run_number)
            at = int(rng.integers(0, 300))
            if rng.random() < 0.3:
                arm = past_arm(case, cfg, block, periods=2)
            else:
                arm = future_arm(case, cfg, block,
                                 lead_blocks=int(rng.integers(3, 12)),
                                 rate=code_rate(rng),
                                 code_ofs=int(rng.integers(-(1 << 22),
                                                           1 << 22)))
            if same_code:
                case.arm(slot, block, at, arm)
            else:
                assign_arm(case, slot, cfg, arm, block=block, at=at)
            end = block + int(rng.integers(60, 220))
            for dump_block, epoch in dump_blocks(case, slot)[1::2]:
                if dump_block + 6 >= min(end, total):
                    break
                case.rate(slot, dump_block + 3, int(rng.integers(0, 380)),
                          epoch + 2, int(rng.integers(-(1 << 31), 1 << 31)),
                          code_rate(rng))
                if rng.random() < 0.3:
                    case.offset(slot, dump_block + 4,
                                int(rng.integers(0, 380)), epoch + 2,
                                int(rng.integers(-(1 << 24), 1 << 24)))
            if end >= total - 40:
                break
            retag = rng.random() < 0.6
            if not retag:
                case.stop(slot, end, int(rng.integers(0, 380)))
                end += int(rng.integers(2, 20))
            block = end
            run_number += 1
    measure_every(case, 6)


CASES = {
    "offsets": case_offsets,
    "late_rate": case_late_rate,
    "rate_offset": case_rate_offset,
    "arm": case_arm,
    "mem_wrap": case_mem_wrap,
    "boc": case_boc,
    "secondary": case_secondary,
    "gaps": case_gaps,
    "dump_full": case_dump_full,
    "reassign": case_reassign,
    "random": case_random,
    "snapshot": case_snapshot,
    "lost_retag": case_lost_retag,
    "rate_max": case_rate_max,
    "mixed": case_mixed,
    "markers": case_markers,
    "retag_pending": case_retag_pending,
    "sec_set": case_sec_set,
}


def main():
    name, seed, folder = sys.argv[1], int(sys.argv[2]), sys.argv[3]
    if name == "ca_peak":
        sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..",
                                        "lfsr"))
        import ca_peak_case
        case = ca_peak_case.build(seed)
    else:
        case = Case(name, seed)
        CASES[name](case)
    for command in case.commands:
        command.pop("cfg_obj", None)
    case.write(folder)


if __name__ == "__main__":
    main()
