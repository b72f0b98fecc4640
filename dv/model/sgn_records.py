"""Record decoding of a ring image (little-endian 64-bit words)."""

from dataclasses import dataclass

from sgn_channel import ACC_W, Dump

REC_CORR = 0x01
REC_EVENT = 0x10
UNIT_WORDS = 4
EV_GAP = 0x01
EV_TIME_LOST = 0x02
EV_DUMP_LOST = 0x03
EV_STALL = 0x04
TL_CAUSES = {1: "saturated", 2: "restart", 3: "stall", 4: "over range"}


@dataclass
class Event:
    """One event record."""

    seq: int
    code: int
    ch: int
    tag: int
    idx: int
    arg: int


@dataclass
class CorrRecord:
    """One correlator record; ``dump`` holds the decoded fields.

    The record keeps only the low byte of the epoch count, so
    ``dump.epoch`` is that byte.
    """

    seq: int
    dump: Dump


def words_from_bytes(data):
    """Split a byte string into little-endian 64-bit words."""
    if len(data) % 8:
        raise ValueError("ring image is not a whole number of words")
    return [int.from_bytes(data[pos:pos + 8], "little")
            for pos in range(0, len(data), 8)]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def parse_header(word):
    return {
        "type": word & 0xFF,
        "units": (word >> 8) & 0xFF,
        "ch": (word >> 16) & 0xFF,
        "tag": (word >> 24) & 0xFF,
        "seq": (word >> 32) & 0xFFFF,
        "info": (word >> 48) & 0xFFFF,
    }


def parse_record(words):
    """Decode one record from its words (4 per unit)."""
    head = parse_header(words[0])
    if head["type"] == REC_CORR:
        if head["units"] != 2:
            raise ValueError("correlator record with %d units" % head["units"])
        acc = []
        for word in words[2:8]:
            acc.append((signed(word & 0xFFFFFFFF, 32),
                        signed(word >> 32, 32)))
        for pair in acc:
            for value in pair:
                if not -(1 << (ACC_W - 1)) <= value < (1 << (ACC_W - 1)):
                    raise ValueError("accumulator not sign extended")
        dump = Dump(ch=head["ch"], tag=head["tag"], epoch=head["info"] & 0xFF,
                    idx=words[1] & ((1 << 48) - 1),
                    flag_cnt=(words[1] >> 48) & 0xFFFF,
                    flags=(head["info"] >> 8) & 0xFF, acc=acc)
        return CorrRecord(seq=head["seq"], dump=dump)
    if head["type"] == REC_EVENT:
        if head["units"] != 1:
            raise ValueError("event record with %d units" % head["units"])
        if (head["info"] >> 8) or words[3]:
            raise ValueError("event record reserved bits set")
        return Event(seq=head["seq"], code=head["info"] & 0xFF, ch=head["ch"],
                     tag=head["tag"], idx=words[1] & ((1 << 48) - 1),
                     arg=words[2] & 0xFFFFFFFF)
    raise ValueError("unknown record type 0x%02x" % head["type"])


def parse_ring(words, rd_ptr, wr_ptr):
    """Records between two byte offsets of a ring given as 64-bit words.

    Records may wrap across the end of the ring. Returns the list of
    ``CorrRecord`` and ``Event`` in ring order.
    """
    size = len(words) * 8
    if rd_ptr % 32 or wr_ptr % 32 or size & (size - 1):
        raise ValueError("bad ring pointers or size")
    records = []
    pos = rd_ptr
    remaining = (wr_ptr - rd_ptr) % size
    while remaining:
        head = parse_header(words[pos // 8])
        units = head["units"]
        if units == 0 or units * 32 > remaining:
            raise ValueError("bad record length at offset %d" % pos)
        remaining -= units * 32
        record_words = [words[((pos // 8) + n) % len(words)]
                        for n in range(units * UNIT_WORDS)]
        records.append(parse_record(record_words))
        pos = (pos + units * 32) % size
    return records
