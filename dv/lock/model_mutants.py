"""Single-rule changes of the lock monitor model, replayed on the logs.

Usage: model_mutants.py LOCK_BUILD_DIR [NAME ...]

Each change is applied to a copy of ``dv/model/sgn_lock.py`` in
``LOCK_BUILD_DIR/mutants/NAME``, and ``check_lock.py`` replays the logs of
every case of the last ``make test-lock_mon`` through that copy. A change
that no case notices shows a rule the suite does not pin down. The product
model is never changed.
"""

import multiprocessing
import os
import shutil
import subprocess
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
MODEL = os.path.join(ROOT, "dv", "model")
CHECKER = os.path.join(ROOT, "dv", "lock", "check_lock.py")

# (name, old text, new text[, second old text, second new text]). Where no
# case can notice a change, UNREACHABLE gives the reason.
CHANGES = [
    ("nf_after_window",
     ('        # NOISE FLOOR\n'
      '        shift = min(bitlen(state.nc), prof.nf_k)\n'
      '        state.nf = clamp(state.nf + (((rep.pwr[TAP_N] << 8) '
      '- state.nf) >>\n'
      '                                     shift), 0, NF_MAX)\n'
      '        state.nc = min(state.nc + 1, NF_COUNT_MAX)\n'),
     '',
     '        # BIT SYNC\n',
     ('        shift = min(bitlen(state.nc), prof.nf_k)\n'
      '        state.nf = clamp(state.nf + (((rep.pwr[TAP_N] << 8) '
      '- state.nf) >>\n'
      '                                     shift), 0, NF_MAX)\n'
      '        state.nc = min(state.nc + 1, NF_COUNT_MAX)\n'
      '        # BIT SYNC\n')),
    ("first_clears_count",
     ('            state.low_count = 0\n'
      '            state.lost = False\n'),
     ('            state.low_count = 0\n'
      '            state.lost = False\n'
      '            state.win_count = 0\n')),
    ("lost_keeps_phase",
     ('        state.phase_lock = (state.and_ << 8) > prof.pli_th *'
      ' state.anb\n'),
     ('        if not state.lost:\n'
      '            state.phase_lock = (state.and_ << 8) > prof.pli_'
      'th * state.anb\n')),
    ("hold_gt",
     'state.hold_windows >= max(1, prof.hold_max)',
     'state.hold_windows > max(1, prof.hold_max)'),
    ("low_le",
     'low = (state.wp << 12) < prof.out_th * state.nf',
     'low = (state.wp << 12) <= prof.out_th * state.nf'),
    ("out_n_plus",
     'if state.low_count >= (prof.out_n or 1):',
     'if state.low_count > (prof.out_n or 1):'),
    ("hold_power_ge",
     '(state.wp > state.wve and state.wp > state.wvl)',
     '(state.wp >= state.wve and state.wp > state.wvl)'),
    ("hist_clear_62",
     'elif state.max_count >= HIST_MAX:',
     'elif state.max_count >= HIST_MAX - 1:'),
    ("bs_gap_gt",
     'state.max_count - state.runner_up >= prof.bs_gap',
     'state.max_count - state.runner_up > prof.bs_gap'),
    ("prev_sign_skip",
     'state.prev_sign_valid = rep.mode == MODE_PLL and not skip',
     'state.prev_sign_valid = rep.mode == MODE_PLL'),
    ("bit_sign_q",
     'sign=int(state.sum_i < 0), idx=rep.idx)',
     'sign=int(state.sum_q < 0), idx=rep.idx)'),
    ("bit_valid_mode",
     'valid=int(state.nw_ok and rep.mode == MODE_PLL),',
     'valid=int(state.nw_ok),'),
    ("cn0_no_bias",
     ('        state.cn0 = cn0_estimate(state.anb, state.awb, length,\n'
      '                                     prof.cn0_bias)'),
     ('        state.cn0 = cn0_estimate(state.anb, state.awb, length,\n'
      '                                     prof.cn0_bias + 1)')),
    ("log_index",
     'index = (ratio >> (size - 7)) & 63',
     'index = (ratio >> (size - 8)) & 63'),
    ("ratio_shift19",
     'RATIO_BITS = 18',
     'RATIO_BITS = 19'),
    ("nw_shift7",
     'NW_SHIFT = 8',
     'NW_SHIFT = 7'),
    ("b1_real_cn0",
     ('        if not cfg.pilot and cfg.bits() == 1:\n'
      '            state.cn0 = 0'),
     ('        if False:\n'
      '            state.cn0 = 0')),
    ("pli_ge",
     '(state.and_ << 8) > prof.pli_th * state.anb',
     '(state.and_ << 8) >= prof.pli_th * state.anb'),
    ("sec_index_plus1",
     'index = (state.sec_u + 2 + offset) % sec_len',
     'index = (state.sec_u + 1 + offset) % sec_len'),
    ("sec_jump_gt",
     'if jump >= sec_len:',
     'if jump > sec_len:'),
    ("sec_reset_skip",
     ('if rep.mode != MODE_PLL or not cont or skip:\n'
      '            state.sec_y'),
     ('if rep.mode != MODE_PLL or not cont:\n'
      '            state.sec_y')),
    ("pilot_ref_reports",
     '                place = epoch_diff(rep.epoch, state.nw_ref) % length',
     '                place = state.sp_count % length'),
    ("side_tie_adv",
     'side = DIR_ADVANCE if state.sp_ve > state.sp_vl \\',
     'side = DIR_ADVANCE if state.sp_ve >= state.sp_vl \\'),
    ("side_skip",
     'if cfg.boc and not skip and state.spacing is None:',
     'if cfg.boc and state.spacing is None:'),
    ("slip_ge",
     'abs(rep.phase_err) > prof.slip_th',
     'abs(rep.phase_err) >= prof.slip_th'),
    ("slip_any_mode",
     'if (rep.closed and rep.mode == MODE_PLL and',
     'if (rep.closed and'),
    ("xc_half_le",
     'if 2 * abs(distance - k * bit_samples) < bit_samples:',
     'if 2 * abs(distance - k * bit_samples) <= bit_samples + 2:'),
    ("xc_k2_only1",
     'for k in range(3):',
     'for k in range(2):'),
    ("xc_gap_gt",
     'self._register_cn0(strong) >= weak_cn0 + xc.gap)',
     'self._register_cn0(strong) > weak_cn0 + xc.gap)'),
    ("xc_doppler_nowrap",
     'diff = wrap(rate_weak - rate_strong, 32)',
     'diff = rate_weak - rate_strong'),
    ("xc_tol_lt",
     'return distance <= xc.tol',
     'return distance < xc.tol'),
    ("xc_lo_lt",
     'qualifying = pair.a >= xc.hi or pair.a <= xc.lo',
     'qualifying = pair.a >= xc.hi or pair.a < xc.lo'),
    ("xc_no_tag_clear",
     ('                if history.tag != bit.tag:\n'
      '                    history.bits = []'),
     ('                if False:\n'
      '                    history.bits = []')),
    ("xc_reinit_keeps_pairs",
     ('            self.pairs[ch] = [Pair() for _ in range(XC_ENTRIES)]\n'
      '            sec_len'),
     '            sec_len'),
    ("xc_clear_ignored",
     '                    self.history[band][index].bits = []',
     '                    pass'),
    ("xc_new_cn0",
     '        weak_cn0 = self._register_cn0(bit.ch)',
     ('        weak_cn0 = self.state[bit.ch].cn0 if self.state[bit.'
      'ch].cn0_valid else 0')),
    ("xc_not_late",
     '        previous = state.weak_prev\n',
     '        previous = (bit.sign, bit.valid, bit.idx)\n'),
    ("spacing_off",
     'SPACING = 2',
     'SPACING = -100'),
    ("spacing_3",
     'SPACING = 2',
     'SPACING = 3'),
    ("spacing_no_restart",
     ('            state.spacing = None\n'
      '            state.sp_count = state.sp_hits = 0\n'),
     '            state.spacing = None\n'),
    ("sec_edge_at_once",
     ('                    state.edge_pending = ((rep.epoch + 2) % '
      'EPOCH_MOD, edge)'),
     '                    out.edge = Edge(ch=ch, tag=state.tag, epoch=edge)'),
    ("sec_edge_next",
     ('                    state.edge_pending = ((rep.epoch + 2) % '
      'EPOCH_MOD, edge)'),
     ('                    state.edge_pending = ((rep.epoch + 1) % '
      'EPOCH_MOD, edge)')),
    ("order_loss_side",
     ('        if loss:\n'
      '            action(ACT_LOSS, LOSS_OUTAGE)\n'
      '        if side is not None:\n'
      '            action(ACT_SIDE_PEAK, side)\n'),
     ('        if side is not None:\n'
      '            action(ACT_SIDE_PEAK, side)\n'
      '        if loss:\n'
      '            action(ACT_LOSS, LOSS_OUTAGE)\n')),
    ("order_xcorr_sec",
     ('        if xc_hit is not None:\n'
      '            action(ACT_XCORR, xc_hit)\n'
      '            out.xc_hit = xc_hit\n'
      '        if sec_action is not None:\n'
      '            action(ACT_SEC_SET, sec_action)\n'),
     ('        if sec_action is not None:\n'
      '            action(ACT_SEC_SET, sec_action)\n'
      '        if xc_hit is not None:\n'
      '            action(ACT_XCORR, xc_hit)\n'
      '            out.xc_hit = xc_hit\n')),
    ("order_loss_sec",
     ('        if loss:\n'
      '            action(ACT_LOSS, LOSS_OUTAGE)\n'),
     '',
     ('        if sec_action is not None:\n'
      '            action(ACT_SEC_SET, sec_action)\n'),
     ('        if sec_action is not None:\n'
      '            action(ACT_SEC_SET, sec_action)\n'
      '        if loss:\n'
      '            action(ACT_LOSS, LOSS_OUTAGE)\n')),
    ("sec_edge_late",
     ('                    state.edge_pending = ((rep.epoch + 2) % '
      'EPOCH_MOD, edge)'),
     ('                    state.edge_pending = ((rep.epoch + 3) % '
      'EPOCH_MOD, edge)')),
    ("resend_off",
     '            state.resend = True',
     '            pass'),
    ("peek_skip_any",
     ('        if not skip:\n'
      '            if cfg.pilot:'),
     ('        if True:\n'
      '            if cfg.pilot:')),
    ("peek_phase_pos",
     ('                phase = (pos - state.edge_bin) % bits if sta'
      'te.sync else 0'),
     '                phase = pos if state.sync else 0'),
    ("pos_abs",
     '            state.pos = (state.pos + jump) % bits',
     '            state.pos = epoch_diff(rep.epoch, state.e0) % bits'),
    ("anb_sat_52",
     'NW_ACC_MAX = (1 << 51) - 1',
     'NW_ACC_MAX = (1 << 52) - 1'),
    ("stall_no_lost",
     ('                lost |= 1 << ch\n'
      '                state.lost = True'),
     '                lost |= 1 << ch'),
    ("stall_keeps_cn0v",
     ('            state.cn0_valid = False\n'
      '            entry = self.entries[ch]'),
     '            entry = self.entries[ch]'),
    ("mode_ignore_tag",
     'flags = (mode.flags & LF_LOOP_MODE) if mode.tag == state.tag else 0',
     'flags = (mode.flags & LF_LOOP_MODE)'),
    ("action_order",
     ('        if side is not None:\n'
      '            action(ACT_SIDE_PEAK, side)\n'
      '        if xc_hit is not None:\n'
      '            action(ACT_XCORR, xc_hit)\n'
      '            out.xc_hit = xc_hit\n'),
     ('        if xc_hit is not None:\n'
      '            action(ACT_XCORR, xc_hit)\n'
      '            out.xc_hit = xc_hit\n'
      '        if side is not None:\n'
      '            action(ACT_SIDE_PEAK, side)\n')),
    ("act_queue_9",
     'ACT_QUEUE = 8',
     'ACT_QUEUE = 9'),
    ("edge_bin_plus",
     ('                                epoch=(rep.epoch - place) % '
      'EPOCH_MOD)\n'),
     ('                                epoch=(rep.epoch - place + 2'
      '0) % EPOCH_MOD)\n')),
    ("resend_pilot_zero",
     ('                place = (state.sec_u + state.sec_offset) % s'
      'ec_len \\\n'
      '                    if state.sec_offset is not None else 0\n'
      '            else:\n'
      '                place = (pos - state.edge_bin) % bits\n'
      '            out.edge'),
     ('                place = 0\n'
      '            else:\n'
      '                place = (pos - state.edge_bin) % bits\n'
      '            out.edge')),
    ("resend_over_pending",
     '        if state.resend and out.edge is None:',
     '        if state.resend:'),
    ("cont_ignored_nw",
     'state.nw_ok = state.nw_ok and not skip and (place == 0 or cont)',
     'state.nw_ok = state.nw_ok and not skip'),
    ("first_keeps_lost",
     ('            state.low_count = 0\n'
      '            state.lost = False\n'),
     '            state.low_count = 0\n'),
    ("peek_rate_arm_only",
     ('    def snoop_upd(self, ch, carr_rate):\n'
      '        self.carr_rate[ch] = wrap(carr_rate, 32)'),
     ('    def snoop_upd(self, ch, carr_rate):\n'
      '        pass')),
]

UNREACHABLE = {
    "order_xcorr_sec": "no report raises both, a pilot has no bit events",
    "resend_over_pending": "no case sends LOOP while a secondary edge is "
    "held",
    "pos_abs": "the positions differ only 65,536 epochs after a "
    "reinitialization",
}


def apply(text, change):
    name, pairs = change[0], change[1:]
    for old, new in zip(pairs[0::2], pairs[1::2]):
        if old not in text:
            raise ValueError("change %s does not apply" % name)
        text = text.replace(old, new, 1)
    return text


def run_change(args):
    change, build, cases = args
    name = change[0]
    work = os.path.join(build, "mutants", name)
    os.makedirs(os.path.join(work, "model"), exist_ok=True)
    os.makedirs(os.path.join(work, "lock"), exist_ok=True)
    with open(os.path.join(MODEL, "sgn_lock.py")) as source:
        text = apply(source.read(), change)
    with open(os.path.join(work, "model", "sgn_lock.py"), "w") as out:
        out.write(text)
    shutil.copy(os.path.join(MODEL, "sgn_tlp.py"), os.path.join(work, "model"))
    shutil.copy(CHECKER, os.path.join(work, "lock"))
    noticed = []
    for case in cases:
        folder = os.path.join(build, case)
        result = subprocess.run(
            [sys.executable, os.path.join(work, "lock", "check_lock.py"),
             os.path.join(folder, "case.txt"), os.path.join(folder, "tb.log")],
            capture_output=True, text=True)
        if result.returncode != 0:
            noticed.append(case)
    return name, noticed


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: model_mutants.py LOCK_BUILD_DIR [NAME ...]")
    build = sys.argv[1]
    names = sys.argv[2:]
    cases = sorted(entry for entry in os.listdir(build)
                   if os.path.exists(os.path.join(build, entry, "tb.log")))
    if not cases:
        sys.exit("model_mutants: no case logs in %s, run make test-lock_mon "
                 "first" % build)
    chosen = [change for change in CHANGES
              if not names or change[0] in names]
    with multiprocessing.Pool(2) as pool:
        results = pool.map(run_change, [(change, build, cases)
                                        for change in chosen])
    missed = []
    for name, noticed in results:
        if noticed:
            print("%-22s %d cases: %s" % (name, len(noticed),
                                          " ".join(noticed)))
        else:
            missed.append(name)
            print("%-22s not noticed%s" % (
                name, " (%s)" % UNREACHABLE[name] if name in UNREACHABLE
                else ""))
    print("%d of %d changes noticed over %d cases" % (
        len(results) - len(missed), len(results), len(cases)))


if __name__ == "__main__":
    main()
