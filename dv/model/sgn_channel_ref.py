"""Per-sample channel model, a plain loop over the samples that
cross-checks the vectorized model in sgn_channel.py.

It takes the same block stream and arguments as ``run_channel`` and returns
the same ``Dump`` records. It shares only the data classes with the
vectorized model: the codes, the noise sequence, the carrier table, the
phases and every flag are computed here again, one sample at a time.
"""

import math

from sgn_channel import Dump

BLOCK_LEN = 64
ACC_BITS = 28
FLAG_COUNT_MAX = (1 << 16) - 1
ONE_CHIP = 1 << 32
EPOCH_WRAP = 1 << 16
NOISE_STAGES = 15

LATE, BLANK, GAP, TIME_LOST, SLEWED, FIRST, DUMP_LOST = range(7)


def table_value(amplitude, angle):
    """Round half away from zero, as a table generator would."""
    value = amplitude * angle
    return int(math.floor(value + 0.5)) if value >= 0 else \
        -int(math.floor(-value + 0.5))


CARRIER_COS = [table_value(7, math.cos(2 * math.pi * (2 * p + 1) / 32))
               for p in range(16)]
CARRIER_SIN = [table_value(7, math.sin(2 * math.pi * (2 * p + 1) / 32))
               for p in range(16)]


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# CODES
def lfsr_chips(taps, init, stages_m1, reload_en, reload_idx, length):
    """One Fibonacci register: output stage ``stages - 1``, feedback the
    parity of ``state & taps`` shifted in at stage 0."""
    stages = stages_m1 + 1
    mask = (1 << stages) - 1
    state = init & mask
    chips = []
    for chip in range(length):
        if reload_en and chip == reload_idx:
            state = init & mask
        chips.append((state >> (stages - 1)) & 1)
        parity = 0
        masked = state & taps & mask
        while masked:
            parity ^= masked & 1
            masked >>= 1
        state = ((state << 1) | parity) & mask
    return chips


def primary_chips(cfg, ram):
    length = cfg.len_m1 + 1
    if cfg.src == 1:
        return [(int(ram[(cfg.mem_base + chip // 64) % 2048]) >> (chip % 64))
                & 1 for chip in range(length)]
    first = lfsr_chips(cfg.lfsr1.taps, cfg.lfsr1.init, cfg.lfsr1.stages_m1,
                       cfg.lfsr1.reload_en, cfg.lfsr1.reload_idx, length)
    second = lfsr_chips(cfg.lfsr2.taps, cfg.lfsr2.init, cfg.lfsr2.stages_m1,
                        cfg.lfsr2.reload_en, cfg.lfsr2.reload_idx, length)
    return [a ^ b for a, b in zip(first, second)]


class NoiseRegister:
    """Fifteen stages, all ones at the start chip, output stage 14."""

    def __init__(self):
        self.state = (1 << NOISE_STAGES) - 1
        self.steps = 0

    def bit_after(self, steps):
        while self.steps < steps:
            feedback = ((self.state >> 14) ^ (self.state >> 13)) & 1
            self.state = ((self.state << 1) | feedback) & \
                ((1 << NOISE_STAGES) - 1)
            self.steps += 1
        return (self.state >> 14) & 1


# STREAM
def block_samples(stream, number):
    """(offset, index, channel advance over the gap before it, time-lost
    marker, i, q, blank) of every sample of one block."""
    block = stream.blocks[number]
    for offset in range(BLOCK_LEN):
        position = number * BLOCK_LEN + offset
        marker = bool(block.marker_valid and offset == block.marker_off)
        index = block.start_idx + offset
        if block.marker_valid and offset >= block.marker_off:
            index += block.idx_cnt
        skipped = block.marker_cnt if marker and not block.time_lost else 0
        yield (offset, index, skipped, marker and bool(block.time_lost),
               int(stream.i[position]), int(stream.q[position]),
               bool(stream.blank[position]))


def epoch_begun(channel_epoch, tag):
    """The channel's epoch is ahead of the tag by less than 2^15."""
    return (channel_epoch - tag) % EPOCH_WRAP < EPOCH_WRAP // 2


class ChannelRef:
    """One run of a channel from the read-ahead that sees its ARM."""

    def __init__(self, cfg, arm, ch, tag, ram, lost):
        self.cfg = cfg
        self.arm = arm
        self.ch = ch
        self.tag = tag
        self.length = cfg.len_m1 + 1
        self.code = primary_chips(cfg, ram)
        self.sec_len = cfg.sec_len_m1 + 1
        self.sec = [(cfg.sec_code >> bit) & 1 for bit in range(self.sec_len)]
        self.tap_offsets = [cfg.half_wide << 24, cfg.half_narrow << 24, 0,
                            -(cfg.half_narrow << 24), -(cfg.half_wide << 24)]
        self.lost = set(lost)
        self.dumps = []

        # ARMED STATE
        self.target = arm.target
        self.epoch = arm.epoch
        self.sec_idx = arm.sec_idx % self.sec_len
        self.running = False
        self.start_offset = None

        # RUNNING STATE
        self.phase = 0  # since chip 0 of the start epoch, in 2^-32 chip
        self.carrier = 0
        self.carr_rate = 0
        self.code_rate = 0
        self.offset_rate = 0
        self.slewed = False
        self.first = True
        self.previous_lost = False
        self.pending_rate = None  # (update, late)
        self.pending_offset = None
        self.accum = [[0, 0] for _ in range(6)]
        self.flagged = 0
        self.flags = 0
        self.noise = NoiseRegister()

    # READ-AHEAD
    def read_ahead(self, block, rates, offsets):
        if not self.running:
            self.apply_arm_rule(block)
        # Before the start the armed epoch count stands for the channel's
        # epoch, which the specification defines only for a running channel.
        for item in rates:
            self.pending_rate = (item, epoch_begun(self.epoch, item.epoch))
        for item in offsets:
            self.pending_offset = (item, epoch_begun(self.epoch, item.epoch))

    def apply_arm_rule(self, block):
        start_index = (self.target + 0xFFFF) >> 16
        hits = [offset for offset in range(BLOCK_LEN)
                if block.index(offset) == start_index]
        in_gap = (block.marker_valid and
                  block.start_idx + block.marker_off <= start_index <
                  block.start_idx + block.marker_off + block.idx_cnt)
        self.start_offset = None
        if start_index < block.index(0) or (not hits and in_gap):
            self.target = (self.target + self.arm.period) % (1 << 64)
            self.epoch = (self.epoch + 1) % EPOCH_WRAP
            self.sec_idx = (self.sec_idx + 1) % self.sec_len
        elif hits:
            self.start_offset = hits[0]

    # SAMPLES
    def start(self, index):
        arm = self.arm
        for pending in (self.pending_rate, self.pending_offset):
            if pending is not None and pending[0].epoch == self.epoch:
                raise ValueError("an update tagged for the start epoch is "
                                 "left open by the specification")
        self.running = True
        self.sec_base = self.sec_idx
        self.phase = (((index << 16) - self.target) * arm.code_rate) >> 16
        self.carr_rate = signed32(arm.carr_rate)
        self.code_rate = arm.code_rate
        self.offset_rate = signed32(arm.code_ofs)
        self.slewed = arm.code_ofs != 0

    def advance(self, index, skipped, time_lost):
        """Move from the previous sample to this one, dumping on a crossing."""
        periods = 1 + skipped
        step = (self.code_rate + self.offset_rate) % ONE_CHIP
        if step >= ONE_CHIP // 2:
            raise ValueError("effective code rate is negative")
        period_phase = self.length * ONE_CHIP
        old_period = self.phase // period_phase
        self.phase += periods * step
        self.carrier = (self.carrier + periods * self.carr_rate) % (1 << 64)
        self.flagged += skipped
        if skipped:
            self.flags |= 1 << GAP
        crossed = self.phase // period_phase - old_period
        if crossed > 1:
            raise ValueError("a gap spans more than one epoch")
        if crossed:
            self.dump(index)
        if time_lost:
            self.flags |= 1 << TIME_LOST

    def dump(self, index):
        flags = self.flags
        if self.slewed:
            flags |= 1 << SLEWED
        if self.first:
            flags |= 1 << FIRST
        if self.previous_lost:
            flags |= 1 << DUMP_LOST
        next_epoch = (self.epoch + 1) % EPOCH_WRAP

        # UPDATES DUE AT THIS DUMP SAMPLE
        if self.pending_rate is not None:
            update, late = self.pending_rate
            if late or update.epoch == next_epoch:
                self.carr_rate = signed32(update.carr_rate)
                self.code_rate = update.code_rate
                self.pending_rate = None
                if late:
                    flags |= 1 << LATE
        self.offset_rate = 0
        self.slewed = False
        if self.pending_offset is not None:
            update, late = self.pending_offset
            if late or update.epoch == next_epoch:
                self.offset_rate = signed32(update.ofs_rate)
                self.slewed = True
                self.pending_offset = None
                if update.sec_set:
                    # Taps of any period count from the prompt's new index
                    period = self.phase // (self.length * ONE_CHIP)
                    self.sec_base = update.sec_idx - period
                if late:
                    flags |= 1 << LATE

        self.dumps.append(Dump(
            ch=self.ch, tag=self.tag, epoch=self.epoch, idx=index,
            flag_cnt=min(self.flagged, FLAG_COUNT_MAX), flags=flags,
            acc=[(wrap(i, ACC_BITS), wrap(q, ACC_BITS))
                 for i, q in self.accum]))
        self.previous_lost = index in self.lost
        self.accum = [[0, 0] for _ in range(6)]
        self.flagged = 0
        self.flags = 0
        self.first = False
        self.epoch = next_epoch

    def accumulate(self, si, sq, blanked):
        replicas = []
        for tap_offset in self.tap_offsets:
            tap_phase = self.phase + tap_offset
            chip_count = tap_phase >> 32
            if chip_count < 0:
                replicas.append(0)
                continue
            period = chip_count // self.length
            bit = self.code[chip_count % self.length] ^ \
                self.sec[(self.sec_base + period) % self.sec_len]
            if self.cfg.boc:
                bit ^= (tap_phase >> 31) & 1
            replicas.append(1 - 2 * bit)
        noise_bit = self.noise.bit_after(self.phase >> 32)
        replicas.append(replicas[2] * (1 - 2 * noise_bit))

        sector = (self.carrier & 0xFFFFFFFF) >> 28
        wipe_i = si * CARRIER_COS[sector] + sq * CARRIER_SIN[sector]
        wipe_q = sq * CARRIER_COS[sector] - si * CARRIER_SIN[sector]
        if blanked:
            wipe_i = wipe_q = 0
            self.flagged += 1
            self.flags |= 1 << BLANK
        for tap, replica in enumerate(replicas):
            self.accum[tap][0] += replica * wipe_i
            self.accum[tap][1] += replica * wipe_q


def run_channel_ref(stream, cfg, arm, arm_block, ch=0, tag=0, ram=None,
                    stop_block=None, rates=(), offsets=(), lost=()):
    """Dumps of one run of a channel, sample by sample.

    The arguments mean what they mean for ``run_channel``: ``arm_block`` is
    the block whose read-ahead first sees the ARM, ``stop_block`` the block
    whose read-ahead sees the next tag change, and each rate update or code
    offset is seen at the read-ahead of its ``seen`` block.
    """
    channel = ChannelRef(cfg, arm, ch, tag, ram, lost)
    last = len(stream.blocks) if stop_block is None else \
        min(stop_block, len(stream.blocks))
    for number in range(arm_block, last):
        channel.read_ahead(stream.blocks[number],
                           [item for item in rates if item.seen == number],
                           [item for item in offsets if item.seen == number])
        for (offset, index, skipped, time_lost, si, sq,
             blanked) in block_samples(stream, number):
            if channel.running:
                channel.advance(index, skipped, time_lost)
            elif offset == channel.start_offset:
                channel.start(index)
            else:
                continue
            channel.accumulate(si, sq, blanked)
    return channel.dumps
