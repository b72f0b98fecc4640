"""Measurement latch model: marked epochs, measurement sets and their records.

The latch is modelled on the processed sample stream. Host commands take
effect at a stream position, the sequencer marks the first sample whose index
reaches the armed target, and every mark takes one set number. The channel
snapshots of a mark come from ``run_channel`` at its position, and the lock
entry copied with them is given per channel by the caller, because it
depends on the loop processor.
"""

from dataclasses import dataclass, field

import numpy as np

REC_MEAS_HDR = 0x02
REC_MEAS_CH = 0x03
MEAS_HDR_UNITS = 1
MEAS_CH_UNITS = 2
NO_CHANNEL = 0xFF
NUM_CHANNELS = 60
MEAS_PERIOD_MIN = 384
SET_MOD = 1 << 16
INDEX_MASK = (1 << 48) - 1
OVERRUN_MAX = 0xFFFF


@dataclass
class MeasHeader:
    """One measurement header record."""

    seq: int
    set_num: int
    latched: int
    moved: int
    oneshot: int
    requested: int
    overrun: int
    running: int  # channel mask


@dataclass
class MeasChannel:
    """One measurement channel record."""

    seq: int
    set_num: int
    ch: int
    tag: int
    epoch: int
    chip: int
    code_frac: int
    carr_cyc: int
    carr_phase: int
    carr_rate: int  # signed
    code_rate: int
    flag_cnt: int
    lock_flags: int
    cn0: int
    cn0_valid: int


CHANNEL_FIELDS = ("ch", "tag", "epoch", "chip", "code_frac", "carr_cyc",
                  "carr_phase", "carr_rate", "code_rate", "flag_cnt",
                  "lock_flags", "cn0", "cn0_valid")


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def is_meas_type(rtype):
    return rtype in (REC_MEAS_HDR, REC_MEAS_CH)


def parse_meas_record(words):
    """Decode a measurement record from its 64-bit words.

    Raises ValueError on a wrong length, channel or tag in the header, or a
    reserved bit set.
    """
    head = words[0]
    rtype = head & 0xFF
    units = (head >> 8) & 0xFF
    ch = (head >> 16) & 0xFF
    tag = (head >> 24) & 0xFF
    seq = (head >> 32) & 0xFFFF
    set_num = (head >> 48) & 0xFFFF
    if rtype == REC_MEAS_HDR:
        if units != MEAS_HDR_UNITS or len(words) != 4 * units:
            raise ValueError("measurement header with %d units" % units)
        if ch != NO_CHANNEL or tag != 0:
            raise ValueError("measurement header with channel %d tag %d"
                             % (ch, tag))
        if words[1] >> 50:
            raise ValueError("measurement header word 1 reserved bits set")
        if words[3] >> NUM_CHANNELS:
            raise ValueError("measurement header word 3 reserved bits set")
        return MeasHeader(seq=seq, set_num=set_num,
                          latched=words[1] & INDEX_MASK,
                          moved=(words[1] >> 48) & 1,
                          oneshot=(words[1] >> 49) & 1,
                          requested=words[2] & INDEX_MASK,
                          overrun=(words[2] >> 48) & 0xFFFF,
                          running=words[3])
    if rtype == REC_MEAS_CH:
        if units != MEAS_CH_UNITS or len(words) != 4 * units:
            raise ValueError("measurement channel record with %d units"
                             % units)
        if ch >= NUM_CHANNELS:
            raise ValueError("measurement channel record of channel %d" % ch)
        if (words[1] >> 30) & 3:
            raise ValueError("measurement channel word 1 bits 31:30 set")
        if words[4] >> 33:
            raise ValueError("measurement channel word 4 reserved bits set")
        if any(words[5:8]):
            raise ValueError("measurement channel words 5 to 7 not zero")
        return MeasChannel(seq=seq, set_num=set_num, ch=ch, tag=tag,
                           epoch=words[1] & 0xFFFF,
                           chip=(words[1] >> 16) & 0x3FFF,
                           code_frac=words[1] >> 32,
                           carr_cyc=words[2] & 0xFFFFFFFF,
                           carr_phase=words[2] >> 32,
                           carr_rate=signed32(words[3]),
                           code_rate=words[3] >> 32,
                           flag_cnt=words[4] & 0xFFFF,
                           lock_flags=(words[4] >> 16) & 0xFF,
                           cn0=(words[4] >> 24) & 0xFF,
                           cn0_valid=(words[4] >> 32) & 1)
    raise ValueError("not a measurement record (type 0x%02x)" % rtype)


# LATCH
@dataclass
class MeasAction:
    """A host setting that reaches the latch before stream position ``at``.

    ``kind`` is one of ``periodic`` (MEAS_CTRL.PERIODIC, value 0 or 1),
    ``period`` (MEAS_PERIOD), ``load`` (MEAS_CMD.LOAD with the staged index)
    and ``oneshot`` (MEAS_CMD.ONESHOT with the staged index).
    """

    at: int
    kind: str
    value: int


@dataclass
class Mark:
    """One marked measurement epoch."""

    set_num: int
    requested: int
    latched: int
    position: int
    oneshot: int

    @property
    def moved(self):
        return int(self.latched != self.requested)


@dataclass
class LatchState:
    periodic: int = 0  # MEAS_CTRL.PERIODIC
    armed: bool = False  # a periodic epoch is armed
    period: int = 6138000
    next_index: int = 0
    oneshot: bool = False
    oneshot_index: int = 0
    set_num: int = 0


def effective_period(value):
    return max(int(value), MEAS_PERIOD_MIN)


def mark_epochs(indices, actions, first_set=1, rearm_delays=None):
    """Marks of the latch over a processed stream.

    ``indices`` are the sample indices of the processed samples in order.
    ``actions`` are ``MeasAction`` with their stream positions. While a
    one-shot is pending, the earlier of its index and the periodic index is
    armed (the one-shot when they are equal), and a mark consumes every
    target its sample reaches, so one set can serve both. The header shows
    the armed index as requested and the one-shot flag when the mark
    consumed the one-shot. A target that has passed is marked at the next
    processed sample, so a target that falls in a gap is marked at the first
    sample after it. A periodic epoch armed when ``PERIODIC`` is cleared is
    still marked, and no other is armed after it. ``first_set`` is the set
    number of the first marked epoch.

    The specification does not say how soon the latch arms the next target
    after a mark. ``rearm_delays`` maps the set number of a mark to the
    number of processed samples, after the one that follows it, before the
    next epoch can be marked (0 when absent).
    """
    indices = np.asarray(indices, dtype=np.int64)
    count = len(indices)
    actions = sorted(actions, key=lambda action: action.at)
    state = LatchState(set_num=(first_set - 1) % SET_MOD)
    marks = []
    position = 0
    pending = 0

    def apply(action):
        if action.kind == "periodic":
            state.periodic = int(action.value) & 1
            state.armed = state.armed or bool(state.periodic)
        elif action.kind == "period":
            state.period = int(action.value)
        elif action.kind == "load":
            state.next_index = int(action.value) & INDEX_MASK
            state.armed = state.armed or bool(state.periodic)
        elif action.kind == "oneshot":
            state.oneshot = True
            state.oneshot_index = int(action.value) & INDEX_MASK
        else:
            raise ValueError("unknown latch action %s" % action.kind)

    while True:
        if state.oneshot and state.armed:
            target = min(state.oneshot_index, state.next_index)
        elif state.oneshot:
            target = state.oneshot_index
        elif state.armed:
            target = state.next_index
        else:
            target = None
        next_at = actions[pending].at if pending < len(actions) else None
        if target is None:
            if next_at is None:
                break
            apply(actions[pending])
            position = max(position, next_at)
            pending += 1
            continue
        hit = max(position, int(np.searchsorted(indices, target, "left")))
        if next_at is not None and hit >= next_at:
            apply(actions[pending])
            position = max(position, next_at)
            pending += 1
            continue
        if hit >= count:
            break

        # One mark serves every target its sample reaches
        latched = int(indices[hit])
        consumed = state.oneshot and latched >= state.oneshot_index
        state.set_num = (state.set_num + 1) % SET_MOD
        marks.append(Mark(set_num=state.set_num, requested=target,
                          latched=latched, position=hit,
                          oneshot=int(consumed)))
        if consumed:
            state.oneshot = False
        if state.armed and latched >= state.next_index:
            state.next_index = (state.next_index +
                                effective_period(state.period)) & INDEX_MASK
            state.armed = bool(state.periodic)
        delay = (rearm_delays or {}).get(state.set_num, 0)
        position = hit + 1 + delay
    return marks


# EXPECTED RECORDS
def latched_lock(entry, snap_tag):
    """Lock fields written with a snapshot: zero unless the tags agree.

    ``entry`` is a mode array entry (``sgn_tlp.LockEntry``) or None.
    """
    if entry is None or entry.tag != snap_tag:
        return 0, 0, 0
    return entry.flags, entry.cn0, entry.cn0_valid


def channel_record(mark, snap, entry):
    """Expected ``MeasChannel`` (seq 0) of a running snapshot."""
    flags, cn0, cn0_valid = latched_lock(entry, snap.tag)
    return MeasChannel(seq=0, set_num=mark.set_num, ch=snap.ch, tag=snap.tag,
                       epoch=snap.epoch & 0xFFFF, chip=snap.chip,
                       code_frac=snap.code_frac,
                       carr_cyc=snap.carr_cyc & 0xFFFFFFFF,
                       carr_phase=snap.carr_phase,
                       carr_rate=signed32(snap.carr_rate),
                       code_rate=snap.code_rate & 0xFFFFFFFF,
                       flag_cnt=snap.flag_cnt, lock_flags=flags, cn0=cn0,
                       cn0_valid=cn0_valid)


@dataclass
class MeasSet:
    """Expected records of one marked epoch."""

    mark: Mark
    running: int = 0
    channels: dict = field(default_factory=dict)  # ch -> list of candidates

    def header(self, overrun=0):
        return MeasHeader(seq=0, set_num=self.mark.set_num,
                          latched=self.mark.latched, moved=self.mark.moved,
                          oneshot=self.mark.oneshot,
                          requested=self.mark.requested, overrun=overrun,
                          running=self.running)


def expected_set(mark, snapshots, lock_candidates):
    """Expected records of a mark.

    ``snapshots`` maps a channel to its running ``Snapshot`` at the mark
    (channels that are not running are left out). ``lock_candidates`` maps a
    channel to the list of mode array entries that the latch may have
    copied, because the loop processor may or may not have finished the
    dumps made just before the mark. Every candidate gives one acceptable
    channel record.
    """
    result = MeasSet(mark=mark)
    for ch in sorted(snapshots):
        snap = snapshots[ch]
        if not snap.running:
            continue
        result.running |= 1 << ch
        candidates = lock_candidates.get(ch) or [None]
        records = []
        for entry in candidates:
            record = channel_record(mark, snap, entry)
            if record not in records:
                records.append(record)
        result.channels[ch] = records
    return result


def header_text(header):
    return ("set %d latched %d moved %d oneshot %d requested %d overrun %d "
            "running %x" % (header.set_num, header.latched, header.moved,
                            header.oneshot, header.requested, header.overrun,
                            header.running))


def compare_header(expected, seen, overrun_range):
    """Differences of a header record, overrun checked against a range."""
    problems = []
    for name in ("set_num", "latched", "moved", "oneshot", "requested",
                 "running"):
        if getattr(expected, name) != getattr(seen, name):
            problems.append("%s %d, model %d" % (name, getattr(seen, name),
                                                  getattr(expected, name)))
    low, high = overrun_range
    if not low <= seen.overrun <= high:
        problems.append("overrun %d outside %d..%d" % (seen.overrun, low,
                                                       high))
    return problems


# The loop enable and mode bits of the lock flags come from the loop
# processor's mode array, which the candidates follow. C/N0, its valid bit
# and the lock monitor's own flags depend on which reports the lock monitor
# has finished at the epoch sample, which this model does not predict, so
# they are left out here and compared in the lock monitor's testbench.
LOOP_FLAG_MASK = 0x07
LOCK_MONITOR_FIELDS = ("cn0", "cn0_valid")


def field_value(record, name):
    value = getattr(record, name)
    return value & LOOP_FLAG_MASK if name == "lock_flags" else value


def compare_channel(candidates, seen):
    """Differences of a channel record from the nearest candidate."""
    best = None
    for expected in candidates:
        problems = ["%s %d, model %d" % (name, field_value(seen, name),
                                         field_value(expected, name))
                    for name in CHANNEL_FIELDS
                    if name not in LOCK_MONITOR_FIELDS and
                    field_value(seen, name) != field_value(expected, name)]
        if best is None or len(problems) < len(best):
            best = problems
    return best or []
