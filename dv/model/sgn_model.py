"""Transaction-level reference model of the Seine-GNSS baseband.

Import this module (with ``dv/model`` on ``sys.path``) for the whole API:

* codes: ``LfsrCfg``, ``lfsr_code``, ``mem_code_words``, ``mem_code``,
  ``channel_code``, ``noise_sequence``, ``lfsr_settings_from_sequence``;
* conditioner: ``BandCfg``, ``condition``, ``blank_flags``, ``dc_remove``,
  ``agc_windows``;
* channels: ``ChanCfg``, ``ChanArm``, ``RateUpd``, ``CodeOfs``, ``Block``,
  ``BandStream``, ``run_channel``, ``Dump``, ``Snapshot``,
  ``blocks_from_indices``;
* records: ``parse_ring``, ``parse_record``, ``words_from_bytes``;
* packing of the shared packed structs to integers, for testbench stimulus:
  ``pack_cfg``, ``pack_arm``, ``pack_upd``, ``pack_ofs``, ``pack_gen``,
  ``pack_desc``, ``pack_smp``, and ``unpack_dump`` for ``dump_t``.
"""

from sgn_code import (LfsrCfg, channel_code, lfsr_code, lfsr_outputs,
                      lfsr_settings_from_sequence, mem_code, mem_code_words,
                      noise_sequence, sec_bits)
from sgn_cond import (AgcWindow, BandCfg, agc_windows, blank_flags, condition,
                      dc_remove, saturated)
from sgn_channel import (BLOCK_LEN, FLAG_NAMES, TAPS, Block, BandStream,
                         ChanArm, ChanCfg, CodeOfs, Dump, RateUpd, Snapshot,
                         run_channel, wrap_acc)
from sgn_records import CorrRecord, Event, parse_record, parse_ring, \
    words_from_bytes

__all__ = [
    "LfsrCfg", "channel_code", "lfsr_code", "lfsr_outputs",
    "lfsr_settings_from_sequence", "mem_code", "mem_code_words",
    "noise_sequence", "sec_bits", "AgcWindow", "BandCfg", "agc_windows",
    "blank_flags", "condition", "dc_remove", "saturated", "BLOCK_LEN",
    "FLAG_NAMES", "TAPS", "Block", "BandStream", "ChanArm", "ChanCfg",
    "CodeOfs", "Dump", "RateUpd", "Snapshot", "run_channel", "wrap_acc",
    "CorrRecord", "Event", "parse_record", "parse_ring", "words_from_bytes",
    "pack", "pack_cfg", "pack_arm", "pack_upd", "pack_ofs", "pack_gen",
    "pack_desc", "pack_smp", "unpack_dump", "blocks_from_indices",
]


def pack(fields):
    """Pack (value, width) pairs, first pair in the most significant bits."""
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def pack_lfsr(cfg):
    return pack([(cfg.taps, 16), (cfg.init, 16), (cfg.stages_m1, 4),
                 (cfg.reload_en, 1), (cfg.reload_idx, 14)])


def pack_cfg(cfg):
    """``chan_cfg_t`` as an integer (283 bits)."""
    return pack([(cfg.src, 1), (cfg.boc, 1), (cfg.band, 1), (cfg.len_m1, 14),
                 (cfg.mem_base, 11), (pack_lfsr(cfg.lfsr1), 51),
                 (pack_lfsr(cfg.lfsr2), 51), (cfg.sec_len_m1, 7),
                 (cfg.sec_code, 128), (cfg.half_narrow, 9),
                 (cfg.half_wide, 9)])


def pack_arm(arm):
    """``chan_arm_t`` as an integer (223 bits)."""
    return pack([(arm.target, 64), (arm.period, 40), (arm.epoch, 16),
                 (arm.sec_idx, 7), (arm.carr_rate, 32), (arm.code_rate, 32),
                 (arm.code_ofs, 32)])


def pack_upd(seq, epoch, carr_rate, code_rate):
    """``rate_upd_t`` as an integer (81 bits)."""
    return pack([(seq, 1), (epoch, 16), (carr_rate, 32), (code_rate, 32)])


def pack_ofs(seq, epoch, ofs_rate, sec_set=0, sec_idx=0):
    """``code_ofs_t`` as an integer (57 bits)."""
    return pack([(seq, 1), (epoch, 16), (ofs_rate, 32), (sec_set, 1),
                 (sec_idx, 7)])


def pack_gen(tag, run):
    """``chan_gen_t`` as an integer (9 bits)."""
    return pack([(tag, 8), (run, 1)])


def pack_desc(block):
    """``blk_desc_t`` as an integer (87 bits)."""
    return pack([(block.start_idx, 48), (block.marker_valid, 1),
                 (block.marker_off, 6), (block.marker_cnt, 8),
                 (block.idx_cnt, 16), (block.time_lost, 1),
                 (block.meas_valid, 1), (block.meas_off, 6)])


def pack_smp(l1, l5):
    """``cond_smp_t`` from two (i, q, blank) triples (22 bits)."""
    return pack([(l1[0], 5), (l1[1], 5), (l1[2], 1),
                 (l5[0], 5), (l5[1], 5), (l5[2], 1)])


def unpack_dump(fields):
    """``Dump`` from a dict of decoded ``dump_t`` fields.

    ``acc`` must be a list of six (I, Q) pairs, already signed.
    """
    return Dump(ch=fields["ch"], tag=fields["tag"], epoch=fields["epoch"],
                idx=fields["idx"], flag_cnt=fields["flag_cnt"],
                flags=fields["flags"], acc=[tuple(pair) for pair in
                                            fields["acc"]])


def blocks_from_indices(indices, time_lost=None):
    """Block descriptors for a processed stream with no discards.

    ``indices`` are the sample indices of the processed samples (a multiple
    of 64 of them). A gap before a sample becomes the marker of its block,
    and one block holds at most one gap. ``time_lost`` flags the samples that
    follow a gap of unknown length. Their marker keeps the index advance and
    gives the channels none.
    """
    indices = [int(value) for value in indices]
    if len(indices) % BLOCK_LEN:
        raise ValueError("a stream holds whole blocks")
    blocks = []
    previous = indices[0] - 1
    for base in range(0, len(indices), BLOCK_LEN):
        start = previous + 1
        block = Block(start_idx=start)
        for offset in range(BLOCK_LEN):
            value = indices[base + offset]
            lost = bool(time_lost is not None and time_lost[base + offset])
            if value != previous + 1 or lost:
                if block.marker_valid:
                    raise ValueError("two gaps in block %d" % len(blocks))
                block.marker_valid = 1
                block.marker_off = offset
                block.idx_cnt = value - previous - 1
                if lost:
                    block.time_lost = 1
                else:
                    block.marker_cnt = block.idx_cnt
                    if block.marker_cnt > 255:
                        raise ValueError("gap above 255 needs time_lost")
            previous = value
        blocks.append(block)
    return blocks
