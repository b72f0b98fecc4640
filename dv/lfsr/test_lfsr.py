"""Check the model's LFSR code generator against galois reference codes."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

import gnss_codes as ref  # noqa: E402
import sgn_model as model  # noqa: E402


def settings(powers, chips, reload_idx=None):
    taps, init, stages_m1 = model.lfsr_settings_from_sequence(powers, chips)
    cfg = model.LfsrCfg(taps=taps, init=init, stages_m1=stages_m1)
    if reload_idx is not None:
        cfg.reload_en = 1
        cfg.reload_idx = reload_idx
    return cfg


def ca_settings(prn):
    g2 = ref.sequence(ref.G2_POWERS, [1] * 10, ref.CA_LEN)
    delayed = np.roll(g2, ref.CA_TABLE[prn][1])
    return (settings(ref.G1_POWERS, [1] * 10),
            settings(ref.G2_POWERS, delayed[:10]))


def main():
    passed = 0
    failed = 0

    def check(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print("FAIL " + text)

    # GPS C/A
    for prn, (_, _, octal) in ref.CA_TABLE.items():
        code = ref.ca_code(prn)
        check(np.array_equal(code, ref.ca_code_phase_selector(prn)),
              "C/A PRN %d: delay and phase selector disagree" % prn)
        if octal is not None:
            first = int("".join(str(bit) for bit in code[:10]), 2)
            check(first == octal, "C/A PRN %d first chips %o, table %o" %
                  (prn, first, octal))
        lfsr1, lfsr2 = ca_settings(prn)
        got = model.lfsr_code(lfsr1, lfsr2, ref.CA_LEN)
        check(np.array_equal(got, code), "C/A PRN %d: model differs" % prn)

    # GPS L5 Q5
    for prn in ref.L5Q_XB_INIT:
        code = ref.l5q_code(prn)
        lfsr1 = settings(ref.XA_POWERS, [1] * 13, reload_idx=ref.XA_SHORT)
        first = [int(bit) for bit in reversed(ref.L5Q_XB_INIT[prn])]
        lfsr2 = settings(ref.XB_POWERS, first)
        got = model.lfsr_code(lfsr1, lfsr2, ref.L5_LEN)
        check(np.array_equal(got, code), "L5 Q5 PRN %d: model differs" % prn)

    # GALILEO E5a-I
    for prn in ref.E5AI_REG2:
        code = ref.e5ai_code(prn)
        start2 = [(ref.E5AI_REG2[prn] >> (13 - bit)) & 1 for bit in range(14)]
        lfsr1 = settings(ref.octal_powers(ref.E5A_REG1_OCTAL), [1] * 14)
        lfsr2 = settings(ref.octal_powers(ref.E5A_REG2_OCTAL),
                         list(reversed(start2)))
        got = model.lfsr_code(lfsr1, lfsr2, ref.E5A_LEN)
        check(np.array_equal(got, code), "E5a-I PRN %d: model differs" % prn)

    # A wrong tap must be seen, so the comparison can fail.
    lfsr1, lfsr2 = ca_settings(1)
    lfsr2.taps ^= 1 << 4
    got = model.lfsr_code(lfsr1, lfsr2, ref.CA_LEN)
    check(not np.array_equal(got, ref.ca_code(1)), "a wrong tap went unseen")

    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
