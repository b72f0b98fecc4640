"""Channel model: dumps of one channel run over a processed sample stream.

The stream is a list of 64-sample blocks with their descriptors, as the
engines see them on the slot bus. A run begins at the read-ahead that first
sees an ARM (a tag change with ``run`` set) and ends at the read-ahead that
sees the next tag change. Phases are exact integers. Within one epoch the
rates are constant, so every epoch is computed as one numpy cumulative sum.
"""

from dataclasses import dataclass, field
import math

import numpy as np

from sgn_code import LfsrCfg, channel_code, noise_sequence, sec_bits

BLOCK_LEN = 64
ACC_W = 28
EPOCH_MOD = 1 << 16
HALF_EPOCH_MOD = 1 << 15
PHASE_ONE = 1 << 32
FLAG_CNT_MAX = 0xFFFF

TAPS = ("VE", "E", "P", "L", "VL", "N")

# Flag bits as in dump_flags_t and the correlator record.
FLAG_LATE = 0
FLAG_BLANK = 1
FLAG_GAP = 2
FLAG_TIME_LOST = 3
FLAG_SLEWED = 4
FLAG_FIRST = 5
FLAG_DUMP_LOST = 6
FLAG_NAMES = ("late", "blank", "gap", "time_lost", "slewed", "first",
              "dump_lost")

COS_TABLE = np.array([round(7 * math.cos(2 * math.pi * (2 * p + 1) / 32))
                      for p in range(16)], dtype=np.int64)
SIN_TABLE = np.array([round(7 * math.sin(2 * math.pi * (2 * p + 1) / 32))
                      for p in range(16)], dtype=np.int64)

NOISE = noise_sequence().astype(np.int64)


@dataclass
class ChanCfg:
    """Code configuration written by ASSIGN (``chan_cfg_t``)."""

    src: int = 0
    boc: int = 0
    band: int = 0
    len_m1: int = 1022
    mem_base: int = 0
    lfsr1: LfsrCfg = field(default_factory=LfsrCfg)
    lfsr2: LfsrCfg = field(default_factory=LfsrCfg)
    sec_len_m1: int = 0
    sec_code: int = 0
    half_narrow: int = 0
    half_wide: int = 0


@dataclass
class ChanArm:
    """Arm parameters (``chan_arm_t``); target 48.16, period 24.16."""

    target: int = 0
    period: int = 0
    epoch: int = 0
    sec_idx: int = 0
    carr_rate: int = 0
    code_rate: int = 0
    code_ofs: int = 0


@dataclass
class RateUpd:
    """A rate update and the block whose read-ahead first saw it."""

    epoch: int
    carr_rate: int
    code_rate: int
    seen: int


@dataclass
class CodeOfs:
    """A code offset and the block whose read-ahead first saw it.

    With ``sec_set`` the epoch in which the offset is active takes
    ``sec_idx`` as its secondary index, and later epochs count on from it.
    """

    epoch: int
    ofs_rate: int
    seen: int
    sec_set: int = 0
    sec_idx: int = 0


@dataclass
class Block:
    """Block descriptor (``blk_desc_t``).

    ``marker_cnt`` is the channel advance over the gap (0 under time-lost)
    and ``idx_cnt`` the index advance.
    """

    start_idx: int
    marker_valid: int = 0
    marker_off: int = 0
    marker_cnt: int = 0
    idx_cnt: int = 0
    time_lost: int = 0
    meas_valid: int = 0
    meas_off: int = 0

    def index(self, offset):
        """Sample index of a block offset."""
        extra = self.idx_cnt if (self.marker_valid and
                                 offset >= self.marker_off) else 0
        return self.start_idx + offset + extra


@dataclass
class Dump:
    """One dump (``dump_t``); acc holds (I, Q) per tap in ``TAPS`` order."""

    ch: int
    tag: int
    epoch: int
    idx: int
    flag_cnt: int
    flags: int
    acc: list

    def key(self):
        return (self.ch, self.tag, self.idx)

    def flag_text(self):
        names = [name for bit, name in enumerate(FLAG_NAMES)
                 if (self.flags >> bit) & 1]
        return ",".join(names) if names else "-"


@dataclass
class Snapshot:
    """One measurement snapshot (``snap_t``).

    Phases and rates are those in force at the measurement sample, before
    its own period is added. ``code_rate`` is the commanded rate without a
    one-epoch offset. A channel that is not running has only ``ch``, ``tag``,
    ``running`` and ``idx`` defined, and the other fields are None.
    """

    ch: int
    tag: int
    running: int
    idx: int
    epoch: int = None
    chip: int = None
    code_frac: int = None
    carr_cyc: int = None
    carr_phase: int = None
    carr_rate: int = None
    code_rate: int = None
    flag_cnt: int = None

    def key(self):
        return (self.ch, self.idx)

    def matches(self, other):
        """True when every field defined here equals the other's."""
        return all(getattr(self, name) is None or
                   getattr(self, name) == getattr(other, name)
                   for name in self.__dataclass_fields__)


class BandStream:
    """Processed samples of one band, block by block.

    ``i``, ``q`` and ``blank`` hold 64 entries per block in block order.
    """

    def __init__(self, blocks, i, q, blank):
        self.blocks = list(blocks)
        count = len(self.blocks) * BLOCK_LEN
        self.i = np.asarray(i, dtype=np.int64)[:count]
        self.q = np.asarray(q, dtype=np.int64)[:count]
        self.blank = np.asarray(blank, dtype=bool)[:count]
        self.i = np.where(self.blank, 0, self.i)
        self.q = np.where(self.blank, 0, self.q)
        self.idx = np.zeros(count, dtype=np.int64)
        self.advance = np.ones(count, dtype=np.int64)
        self.gap_cnt = np.zeros(count, dtype=np.int64)
        self.gap = np.zeros(count, dtype=bool)
        self.time_lost = np.zeros(count, dtype=bool)
        for number, block in enumerate(self.blocks):
            base = number * BLOCK_LEN
            for offset in range(BLOCK_LEN):
                self.idx[base + offset] = block.index(offset)
            if block.marker_valid:
                position = base + block.marker_off
                if block.time_lost:
                    self.time_lost[position] = True
                else:
                    self.gap[position] = True
                    self.gap_cnt[position] = block.marker_cnt
                    self.advance[position] += block.marker_cnt

    def __len__(self):
        return len(self.idx)


def wrap_acc(value):
    """Wrap an integer sum to a signed ACC_W-bit accumulator."""
    value = int(value) & ((1 << ACC_W) - 1)
    return value - (1 << ACC_W) if value >> (ACC_W - 1) else value


def epoch_begun(channel_epoch, tag):
    """True when epoch ``tag`` has begun at channel epoch ``channel_epoch``."""
    return (channel_epoch - tag) % EPOCH_MOD < HALF_EPOCH_MOD


def find_start(stream, arm, cfg, arm_block, end_block):
    """Apply the arm rule block by block.

    Returns (start position or None, target, epoch, secondary index).
    """
    target = arm.target
    epoch = arm.epoch
    sec_idx = arm.sec_idx
    sec_len = cfg.sec_len_m1 + 1
    for number in range(arm_block, end_block):
        block = stream.blocks[number]
        base = number * BLOCK_LEN
        ceil_target = (target + 0xFFFF) >> 16
        indices = stream.idx[base:base + BLOCK_LEN]
        hits = np.nonzero(indices == ceil_target)[0]
        in_gap = (block.marker_valid and
                  block.start_idx + block.marker_off <= ceil_target <
                  block.start_idx + block.marker_off + block.idx_cnt)
        if ceil_target < indices[0] or (len(hits) == 0 and in_gap):
            target = (target + arm.period) % (1 << 64)
            epoch = (epoch + 1) % EPOCH_MOD
            sec_idx = (sec_idx + 1) % sec_len
        elif len(hits):
            return base + int(hits[0]), target, epoch, sec_idx
    return None, target, epoch, sec_idx


class _Pending:
    """Latest-visible selection of rate updates or code offsets."""

    def __init__(self, items):
        self.items = sorted(enumerate(items),
                            key=lambda pair: (pair[1].seen, pair[0]))
        self.used = -1
        self.late = {}

    def latest(self, position):
        """Newest item visible at a stream position and not yet used."""
        best = None
        for rank, (_, item) in enumerate(self.items):
            if item.seen * BLOCK_LEN <= position:
                best = rank
        if best is None or best <= self.used:
            return None, None
        return best, self.items[best][1]


def run_channel(stream, cfg, arm, arm_block, ch=0, tag=0, ram=None,
                code=None, stop_block=None, rates=(), offsets=(),
                lost=(), snap_positions=(), snapshots=None):
    """Every dump of one run of a channel, in order.

    ``arm_block`` is the block whose read-ahead first sees the ARM and
    ``stop_block`` the block whose read-ahead sees the next tag change (None
    for the end of the stream). ``rates`` and ``offsets`` are the rate
    updates and code offsets written after the ARM, with ``seen`` set to the
    block whose read-ahead first saw each. ``lost`` holds the dump sample
    indices of dumps dropped at a full dump FIFO; the dump after one carries
    ``dump_lost``. A rate update or offset seen before the start compares its
    tag with the start epoch.

    ``snap_positions`` are stream positions of measurement samples. For each
    one inside the run, a ``Snapshot`` is appended to ``snapshots``.
    """
    if code is None:
        code = channel_code(cfg, ram)
    code = np.asarray(code, dtype=np.int64)
    length = cfg.len_m1 + 1
    period_phase = length * PHASE_ONE
    sec = sec_bits(cfg).astype(np.int64)
    sec_len = len(sec)
    band_i, band_q, band_blank = stream.i, stream.q, stream.blank
    end_block = len(stream.blocks) if stop_block is None else stop_block
    end = min(len(stream), end_block * BLOCK_LEN)
    lost = set(lost)

    start, target, epoch, sec_idx = find_start(stream, arm, cfg, arm_block,
                                               end_block)
    if start is None:
        return []
    snap_positions = np.array(sorted(int(value) for value in snap_positions
                                     if start <= value < end), dtype=np.int64)
    start_idx = int(stream.idx[start])
    frac = (((start_idx << 16) - target) * arm.code_rate) >> 16

    phase = frac  # chip * 2^32 + fraction inside the current epoch
    carrier = 0  # 64-bit carrier accumulator
    carr_rate = arm.carr_rate
    code_rate = arm.code_rate
    offset = arm.code_ofs
    slewed = arm.code_ofs != 0
    first = True
    epoch_rel = 0
    boundaries = [(start, epoch)]
    # Writes issued after the ARM survive the reinitialization, even when the
    # read-ahead that sees the new tag already sees them.
    rate_pending = _Pending([item for item in rates if item.seen >= arm_block])
    ofs_pending = _Pending([item for item in offsets
                            if item.seen >= arm_block])
    previous_lost = False
    half_narrow = cfg.half_narrow << 24
    half_wide = cfg.half_wide << 24
    tap_offsets = (half_wide, half_narrow, 0, -half_narrow, -half_wide)
    dumps = []

    def epoch_at(position):
        current = None
        for bound_position, bound_epoch in boundaries:
            if bound_position <= position:
                current = bound_epoch
        return current

    def is_late(item):
        seen_position = item.seen * BLOCK_LEN
        if seen_position <= start:
            return (item.epoch != boundaries[0][1] and
                    epoch_begun(boundaries[0][1], item.epoch))
        return epoch_begun(epoch_at(seen_position - 1), item.epoch)

    position = start
    while position < end:
        rate = (code_rate + offset) % PHASE_ONE
        if rate >= PHASE_ONE // 2:
            raise ValueError("effective code rate is negative")

        # PHASE OVER THE EPOCH
        span = end - position
        if rate:
            guess = (period_phase - phase) // rate + BLOCK_LEN
            span = min(span, guess + guess // 4 + BLOCK_LEN)
        while True:
            steps = stream.advance[position + 1:position + span + 1]
            elapsed = np.concatenate(([0], np.cumsum(steps)))
            code_phase = phase + elapsed * rate
            crossed = np.nonzero(code_phase >= period_phase)[0]
            if len(crossed) or position + span >= end:
                break
            span = min(end - position, span * 2)
        if len(crossed):
            stop = position + int(crossed[0])
        else:
            stop = position + span
        count = stop - position
        code_phase = code_phase[:count + 1]
        elapsed = elapsed[:count + 1]

        # TAP REPLICAS
        prompt = code_phase[:count]
        replicas = []
        for tap_offset in tap_offsets:
            tap_phase = prompt + tap_offset
            chip_global = tap_phase >> 32
            period = chip_global // length
            chip = chip_global - period * length
            sec_bit = sec[(sec_idx + period) % sec_len]
            boc_bit = (tap_phase >> 31) & 1 if cfg.boc else 0
            bit = code[chip] ^ sec_bit ^ boc_bit
            replica = np.where(epoch_rel + period >= 0, 1 - 2 * bit, 0)
            replicas.append(replica)
        prompt_chip = (prompt >> 32) + epoch_rel * length
        noise = NOISE[prompt_chip % len(NOISE)]
        replicas.append(replicas[2] * (1 - 2 * noise))

        # CARRIER WIPE-OFF
        carr_phase = ((carrier & 0xFFFFFFFF) +
                      elapsed[:count] * carr_rate) & 0xFFFFFFFF
        table = carr_phase >> 28
        samples_i = band_i[position:stop]
        samples_q = band_q[position:stop]
        wipe_i = samples_i * COS_TABLE[table] + samples_q * SIN_TABLE[table]
        wipe_q = samples_q * COS_TABLE[table] - samples_i * SIN_TABLE[table]
        acc = [(wrap_acc(np.sum(r * wipe_i)), wrap_acc(np.sum(r * wipe_q)))
               for r in replicas]

        # SNAPSHOTS INSIDE THE EPOCH
        inside = snap_positions[(snap_positions >= position) &
                                (snap_positions < stop)]
        if snapshots is not None:
            for snap_position in inside:
                step = int(snap_position - position)
                value = int(code_phase[step])
                carrier_now = (carrier + int(elapsed[step]) * carr_rate) % \
                    (1 << 64)
                flagged = int(np.count_nonzero(
                    band_blank[position:snap_position])) + int(np.sum(
                        stream.gap_cnt[position + 1:snap_position + 1]))
                snapshots.append(Snapshot(
                    ch=ch, tag=tag, running=1,
                    idx=int(stream.idx[snap_position]), epoch=epoch,
                    chip=value >> 32, code_frac=value & (PHASE_ONE - 1),
                    carr_cyc=carrier_now >> 32,
                    carr_phase=carrier_now & (PHASE_ONE - 1),
                    carr_rate=carr_rate, code_rate=code_rate,
                    flag_cnt=min(FLAG_CNT_MAX, flagged)))

        if not len(crossed):
            break

        # DUMP OF THE ENDED EPOCH
        blanked = int(np.count_nonzero(band_blank[position:stop]))
        gap_markers = stream.gap[position + 1:stop + 1]
        gap_samples = int(np.sum(stream.gap_cnt[position + 1:stop + 1]))
        flags = 0
        if blanked:
            flags |= 1 << FLAG_BLANK
        if np.any(gap_markers):
            flags |= 1 << FLAG_GAP
        # A channel that starts at a time-lost marker has not crossed the
        # gap, so only markers after its start sample count. A time-lost
        # marker sets no gap flag, but an ordinary gap in the same epoch does.
        first_marker = position + 1 if position == start else position
        if np.any(stream.time_lost[first_marker:stop]):
            flags |= 1 << FLAG_TIME_LOST
        if slewed:
            flags |= 1 << FLAG_SLEWED
        if first:
            flags |= 1 << FLAG_FIRST
        if previous_lost:
            flags |= 1 << FLAG_DUMP_LOST
        next_epoch = (epoch + 1) % EPOCH_MOD
        phase = int(code_phase[count]) - period_phase
        carrier = (carrier + int(elapsed[count]) * carr_rate) % (1 << 64)

        # UPDATES AT THE DUMP SAMPLE
        rank, update = rate_pending.latest(stop)
        if update is not None:
            late = is_late(update)
            if late or update.epoch == next_epoch:
                carr_rate = update.carr_rate
                code_rate = update.code_rate
                rate_pending.used = rank
                if late:
                    flags |= 1 << FLAG_LATE
        offset = 0
        slewed = False
        next_sec = (sec_idx + 1) % sec_len
        rank, ofs = ofs_pending.latest(stop)
        if ofs is not None:
            late = is_late(ofs)
            if late or ofs.epoch == next_epoch:
                offset = ofs.ofs_rate
                slewed = True
                ofs_pending.used = rank
                if ofs.sec_set:
                    next_sec = ofs.sec_idx % sec_len
                if late:
                    flags |= 1 << FLAG_LATE

        dump_idx = int(stream.idx[stop])
        dumps.append(Dump(ch=ch, tag=tag, epoch=epoch, idx=dump_idx,
                          flag_cnt=min(FLAG_CNT_MAX, blanked + gap_samples),
                          flags=flags, acc=acc))
        previous_lost = dump_idx in lost

        # NEXT EPOCH
        epoch = next_epoch
        sec_idx = next_sec
        epoch_rel += 1
        first = False
        boundaries.append((stop, epoch))
        position = stop
    return dumps
