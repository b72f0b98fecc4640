"""Reference spreading codes generated with galois, and the register
settings a host programs for them.

Sources, by title and section:

* GPS C/A: IS-GPS-200, Navstar GPS Space Segment/Navigation User Segment
  Interfaces, section 3.3.2.3 (G1 = 1 + X^3 + X^10, G2 = 1 + X^2 + X^3 + X^6
  + X^8 + X^9 + X^10, both all ones at the start of the period) and Table 3-Ia
  (G2 delay, phase selector taps, first 10 chips in octal).
* GPS L5: IS-GPS-705, Navstar GPS Space Segment/User Segment L5 Interfaces,
  section 3.3.2.2 (XA = 1 + x^9 + x^10 + x^12 + x^13 short-cycled to 8190
  chips, XB = 1 + x + x^3 + x^4 + x^6 + x^7 + x^8 + x^12 + x^13, code length
  10230) and Table 3-1 (initial XB state per PRN, given as stages 1 to 13).
* Galileo E5a: European GNSS (Galileo) Open Service Signal-in-Space Interface
  Control Document, section 3.4 and the E5a code tables of its annex
  (register polynomials 40503 and 50661 octal, register 1 all ones, register 2
  start values in octal, code length 10230).

Only the first 10 C/A chips come with a published value to check against.
For L5 and E5a we assume that stage 1 (or the most significant octal digit's
top bit for E5a) is the register end next to the feedback input, so the first
output chip is the last stage; a host that reads the tables the other way
programs the reversed state, and the engine check below is unaffected.
"""

import galois
import numpy as np

CA_LEN = 1023
L5_LEN = 10230
XA_SHORT = 8190
E5A_LEN = 10230

# IS-GPS-200 Table 3-Ia: PRN -> (phase selector taps, G2 delay, first 10
# chips in octal)
CA_TABLE = {
    1: ((2, 6), 5, 0o1440),
    2: ((3, 7), 6, 0o1620),
    3: ((4, 8), 7, 0o1710),
    4: ((5, 9), 8, 0o1744),
    5: ((1, 9), 17, 0o1133),
    7: ((1, 8), 139, 0o1131),
    10: ((2, 3), 251, 0o1504),
    19: ((3, 6), 471, None),
    24: ((4, 6), 512, None),
    32: ((4, 9), 862, None),
}

# IS-GPS-705 Table 3-1, initial XB state of Q5 (stages 1 to 13)
L5Q_XB_INIT = {
    1: "1001011001100",
    2: "0100011110110",
}

# Galileo OS SIS ICD, E5a-I register 2 start values (octal)
E5AI_REG2 = {
    1: 0o30305,
    2: 0o14234,
}

G1_POWERS = (3, 10)
G2_POWERS = (2, 3, 6, 8, 9, 10)
XA_POWERS = (9, 10, 12, 13)
XB_POWERS = (1, 3, 4, 6, 7, 8, 12, 13)
E5A_REG1_OCTAL = 0o40503
E5A_REG2_OCTAL = 0o50661


def sequence(powers, first_bits, length):
    """Output of a binary recurrence a[n] = XOR a[n - k] for k in powers,
    started from its first ``max(powers)`` output bits, through galois."""
    degree = max(powers)
    feedback = galois.Poly.Degrees(sorted(set(powers) | {0}, reverse=True))
    # galois steps out its state from the last element, so the state holding
    # the first outputs is their reverse.
    lfsr = galois.FLFSR(feedback, state=list(reversed(list(first_bits))))
    out = np.asarray(lfsr.step(length), dtype=np.uint8)
    if list(out[:degree]) != [int(bit) for bit in first_bits]:
        raise AssertionError("galois state order assumption broken")
    return out


def ca_code(prn):
    """C/A code of a PRN as G1 xor G2 delayed by the table delay."""
    g1 = sequence(G1_POWERS, [1] * 10, CA_LEN)
    g2 = sequence(G2_POWERS, [1] * 10, CA_LEN)
    delay = CA_TABLE[prn][1]
    return g1 ^ np.roll(g2, delay)


def ca_code_phase_selector(prn):
    """C/A code of a PRN from the G2 phase selector taps (stage k of the G2
    register holds G2 output k - 1 steps ahead)."""
    g1 = sequence(G1_POWERS, [1] * 10, CA_LEN)
    g2 = sequence(G2_POWERS, [1] * 10, CA_LEN + 10)
    first, second = CA_TABLE[prn][0]
    g2i = g2[10 - first:10 - first + CA_LEN] ^ g2[10 - second:
                                                   10 - second + CA_LEN]
    return g1 ^ g2i


def l5q_code(prn):
    """L5 Q5 code: XA short-cycled at 8190 chips xor XB from its state."""
    xa_period = sequence(XA_POWERS, [1] * 13, XA_SHORT)
    xa = np.concatenate([xa_period, xa_period])[:L5_LEN]
    state = L5Q_XB_INIT[prn]
    xb = sequence(XB_POWERS, [int(bit) for bit in reversed(state)], L5_LEN)
    return xa ^ xb


def octal_powers(octal):
    """Powers k >= 1 of a Galileo register polynomial given in octal."""
    return tuple(bit for bit in range(1, 15) if (octal >> bit) & 1)


def e5ai_code(prn):
    """E5a-I primary code: two 14-stage registers truncated to 10230."""
    start2 = [(E5AI_REG2[prn] >> (13 - bit)) & 1 for bit in range(14)]
    reg1 = sequence(octal_powers(E5A_REG1_OCTAL), [1] * 14, E5A_LEN)
    reg2 = sequence(octal_powers(E5A_REG2_OCTAL), list(reversed(start2)),
                    E5A_LEN)
    return reg1 ^ reg2
