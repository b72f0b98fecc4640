"""Code generation from register-level settings.

Chips are bits (0 maps to replica +1, 1 to -1). Every function returns a
numpy uint8 array of chips.
"""

from dataclasses import dataclass

import numpy as np

NOISE_STAGES = 15
NOISE_PERIOD = (1 << NOISE_STAGES) - 1
CODE_WORD_BITS = 64
CODE_DEPTH = 2048


@dataclass
class LfsrCfg:
    """One Fibonacci LFSR of ``lfsr_cfg_t``."""

    taps: int = 0
    init: int = 0
    stages_m1: int = 0
    reload_en: int = 0
    reload_idx: int = 0


def lfsr_outputs(cfg, length):
    """Output bits of one register for chips 0 to length - 1.

    The register holds ``stages_m1 + 1`` stages and is loaded with ``init``
    at chip 0. The output is stage ``stages - 1``. A step shifts in the XOR of
    ``state & taps`` at stage 0. With ``reload_en`` the register is loaded
    again at chip ``reload_idx`` before that chip's output is taken.
    """
    stages = cfg.stages_m1 + 1
    mask = (1 << stages) - 1
    taps = cfg.taps & mask
    init = cfg.init & mask
    out = np.zeros(length, dtype=np.uint8)
    state = init
    top = stages - 1
    for chip in range(length):
        if cfg.reload_en and chip == cfg.reload_idx:
            state = init
        out[chip] = (state >> top) & 1
        feedback = bin(state & taps).count("1") & 1
        state = ((state << 1) | feedback) & mask
    return out


def lfsr_code(lfsr1, lfsr2, length):
    """Chips 0 to length - 1 of an LFSR code: the XOR of both registers."""
    return lfsr_outputs(lfsr1, length) ^ lfsr_outputs(lfsr2, length)


def mem_code_words(chips):
    """Code RAM words (list of int) that hold a memory code.

    The first 64 chips are stored again after the last chip, so the image
    covers ``len + 64`` chips rounded up to whole words. Chip i sits in bit
    ``i mod 64`` of word ``i / 64``.
    """
    chips = np.asarray(chips, dtype=np.uint8)
    length = len(chips)
    padded = np.concatenate([chips, chips[:CODE_WORD_BITS]])
    words = []
    for base in range(0, len(padded), CODE_WORD_BITS):
        word = 0
        for bit, chip in enumerate(padded[base:base + CODE_WORD_BITS]):
            word |= int(chip) << bit
        words.append(word)
    assert len(words) * CODE_WORD_BITS >= length + CODE_WORD_BITS
    return words


def mem_code(ram, mem_base, length):
    """Chips 0 to length - 1 of a memory code read from a code RAM image.

    ``ram`` maps a word address to a 64-bit word (dict or list).
    """
    out = np.zeros(length, dtype=np.uint8)
    for chip in range(length):
        addr = (mem_base + chip // CODE_WORD_BITS) % CODE_DEPTH
        out[chip] = (int(ram[addr]) >> (chip % CODE_WORD_BITS)) & 1
    return out


def noise_sequence():
    """One period of the noise sequence, indexed by prompt chips since start.

    Fifteen stages, all ones at the start chip, output stage 14 and feedback
    ``stage14 ^ stage13`` shifted in at stage 0.
    """
    cfg = LfsrCfg(taps=(1 << 14) | (1 << 13), init=(1 << 15) - 1,
                  stages_m1=NOISE_STAGES - 1)
    return lfsr_outputs(cfg, NOISE_PERIOD)


def channel_code(cfg, ram=None):
    """Primary code chips of a channel configuration (``ChanCfg``)."""
    length = cfg.len_m1 + 1
    if cfg.src == 1:
        if ram is None:
            raise ValueError("memory code needs the code RAM image")
        return mem_code(ram, cfg.mem_base, length)
    return lfsr_code(cfg.lfsr1, cfg.lfsr2, length)


def sec_bits(cfg):
    """Secondary code bits 0 to ``sec_len_m1`` as a uint8 array."""
    count = cfg.sec_len_m1 + 1
    return np.array([(cfg.sec_code >> bit) & 1 for bit in range(count)],
                    dtype=np.uint8)


def lfsr_settings_from_sequence(feedback_exponents, first_chips):
    """Register settings that reproduce a binary recurrence.

    ``feedback_exponents`` are the powers k of the terms ``x^k`` (k >= 1) of a
    feedback polynomial ``1 + ... + x^n``, so chip ``a[m] = XOR a[m - k]``.
    ``first_chips`` are the first n chips. The returned taps and init are for
    ``LfsrCfg`` (stage 0 takes the feedback, the output is stage n - 1).
    """
    stages = max(feedback_exponents)
    taps = 0
    for power in feedback_exponents:
        taps |= 1 << (power - 1)
    init = 0
    for position in range(stages):
        init |= int(first_chips[position]) << (stages - 1 - position)
    return taps, init, stages - 1
