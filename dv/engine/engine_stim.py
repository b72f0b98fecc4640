"""Stimulus builder for the engine testbench.

A case is a list of blocks (descriptor, both bands, idle cycles after it),
host-level channel commands placed at cycles of a block, a code RAM image and
a dump-pop schedule. Commands are expanded into command RAM writes in the
order the arbiter uses, one write per cycle and never in a read-ahead cycle.
"""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

import sgn_model as model  # noqa: E402

BLOCK_LEN = 64
SLOTS = 6
SLOT_CYCLES = 64
BLOCK_CYCLES = SLOTS * SLOT_CYCLES
CRAM_CFG, CRAM_ARM, CRAM_UPD, CRAM_OFS, CRAM_GEN = 1, 2, 3, 4, 5
INIT_CYCLES = 48
DRAIN_CYCLES = 3000
GAP_CNT_MAX = 255
IDX_CNT_MAX = 0xFFFF
# Packed widths of blk_desc_t, cond_smp_t, chan_cfg_t, chan_arm_t,
# rate_upd_t, code_ofs_t and chan_gen_t as the model packs them. The
# testbench stops if the package disagrees.
STRUCT_BITS = (87, 22, 283, 223, 81, 57, 9)


def cfg_to_dict(cfg):
    data = dict(cfg.__dict__)
    data["lfsr1"] = dict(cfg.lfsr1.__dict__)
    data["lfsr2"] = dict(cfg.lfsr2.__dict__)
    return data


def cfg_from_dict(data):
    data = dict(data)
    data["lfsr1"] = model.LfsrCfg(**data["lfsr1"])
    data["lfsr2"] = model.LfsrCfg(**data["lfsr2"])
    return model.ChanCfg(**data)


def check_struct_bits():
    """The model's packing must fill exactly ``STRUCT_BITS``."""
    ones = (1 << 200) - 1
    lfsr = model.LfsrCfg(ones, ones, ones, ones, ones)
    full = (
        model.pack_desc(model.Block(ones, ones, ones, ones, ones, ones, ones,
                                    ones)),
        model.pack_smp((ones, ones, ones), (ones, ones, ones)),
        model.pack_cfg(model.ChanCfg(ones, ones, ones, ones, ones, lfsr, lfsr,
                                     ones, ones, ones, ones)),
        model.pack_arm(model.ChanArm(ones, ones, ones, ones, ones, ones,
                                     ones)),
        model.pack_upd(ones, ones, ones, ones),
        model.pack_ofs(ones, ones, ones, ones, ones),
        model.pack_gen(ones, ones))
    for value, bits in zip(full, STRUCT_BITS):
        if value != (1 << bits) - 1:
            raise ValueError("model packs %d bits, expected %d" %
                             (value.bit_length(), bits))


class Case:
    """One engine test case under construction."""

    def __init__(self, name, seed, eng_id=3, first_idx=1000):
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.eng_id = eng_id
        self.blocks = []
        self.idle = []
        self.bands = [[], []]  # per band: list of (64, 3) arrays i, q, blank
        self.commands = []
        self.ram = {}
        self.pops = [(0, 60)]
        self.next_idx = first_idx
        self.tag = [0] * SLOTS
        self.upd_seq = [0] * SLOTS
        self.ofs_seq = [0] * SLOTS
        self.blank_rate = 0.0
        self.signal = None  # optional callable(band, indices) -> (i, q)

    # STREAM
    def add_blocks(self, count, gaps=None, idle=None, meas=None):
        """Append blocks.

        ``gaps`` maps a new block's number to (offset, count, time_lost) and
        ``meas`` maps it to the offset of its measurement sample. A gap over
        255 sample periods must be time-lost.
        """
        gaps = gaps or {}
        meas = meas or {}
        for _ in range(count):
            number = len(self.blocks)
            start = self.next_idx
            block = model.Block(start_idx=start)
            true_idx = np.arange(start, start + BLOCK_LEN)
            if number in gaps:
                offset, gap, lost = gaps[number]
                if gap > IDX_CNT_MAX or (gap > GAP_CNT_MAX and not lost):
                    raise ValueError("gap of %d in block %d" % (gap, number))
                block.marker_valid = 1
                block.marker_off = offset
                block.time_lost = int(lost)
                block.marker_cnt = 0 if lost else gap
                block.idx_cnt = gap
                true_idx[offset:] += gap
            if number in meas:
                block.meas_valid = 1
                block.meas_off = meas[number]
            self.next_idx = int(true_idx[-1]) + 1
            self.blocks.append(block)
            if idle is None:
                pause = int(self.rng.choice([0, 0, 0, 1, 2, 5, 17, 40]))
            else:
                pause = idle
            self.idle.append(pause)
            desc_idx = np.array([block.index(j) for j in range(BLOCK_LEN)])
            for band in range(2):
                data = np.zeros((BLOCK_LEN, 3), dtype=np.int64)
                if self.signal is not None:
                    data[:, 0], data[:, 1] = self.signal(band, desc_idx)
                else:
                    data[:, 0] = self.rng.integers(-15, 16, BLOCK_LEN)
                    data[:, 1] = self.rng.integers(-15, 16, BLOCK_LEN)
                blank = self.rng.random(BLOCK_LEN) < self.blank_rate
                data[blank, 0] = 0
                data[blank, 1] = 0
                data[:, 2] = blank
                self.bands[band].append(data)

    def measure(self, position):
        """Place the measurement sample of a block at a stream position."""
        block = self.blocks[position // BLOCK_LEN]
        block.meas_valid = 1
        block.meas_off = position % BLOCK_LEN

    def block_cycles(self):
        cycles = []
        cycle = INIT_CYCLES
        for pause in self.idle:
            cycles.append(cycle)
            cycle += BLOCK_CYCLES + pause
        return cycles

    # COMMANDS
    def _command(self, op, slot, block, at, writes, **payload):
        self.commands.append(dict(op=op, slot=slot, block=block, at=at,
                                  writes=writes, **payload))

    def assign(self, slot, block, at, cfg):
        self.tag[slot] = (self.tag[slot] + 1) % 256
        self._command("ASSIGN", slot, block, at,
                      [(CRAM_GEN, model.pack_gen(self.tag[slot], 0)),
                       (CRAM_CFG, model.pack_cfg(cfg))],
                      cfg=cfg_to_dict(cfg), tag=self.tag[slot])

    def arm(self, slot, block, at, arm):
        self.tag[slot] = (self.tag[slot] + 1) % 256
        self._command("ARM", slot, block, at,
                      [(CRAM_ARM, model.pack_arm(arm)),
                       (CRAM_GEN, model.pack_gen(self.tag[slot], 1))],
                      arm=dict(arm.__dict__), tag=self.tag[slot])

    def stop(self, slot, block, at):
        self.tag[slot] = (self.tag[slot] + 1) % 256
        self._command("STOP", slot, block, at,
                      [(CRAM_GEN, model.pack_gen(self.tag[slot], 0))],
                      tag=self.tag[slot])

    def rate(self, slot, block, at, epoch, carr_rate, code_rate):
        self.upd_seq[slot] ^= 1
        self._command("RATE", slot, block, at,
                      [(CRAM_UPD, model.pack_upd(self.upd_seq[slot], epoch,
                                                 carr_rate, code_rate))],
                      epoch=epoch, carr_rate=carr_rate, code_rate=code_rate)

    def offset(self, slot, block, at, epoch, ofs_rate, sec_set=0, sec_idx=0):
        self.ofs_seq[slot] ^= 1
        self._command("OFFSET", slot, block, at,
                      [(CRAM_OFS, model.pack_ofs(self.ofs_seq[slot], epoch,
                                                 ofs_rate, sec_set,
                                                 sec_idx))],
                      epoch=epoch, ofs_rate=ofs_rate, sec_set=sec_set,
                      sec_idx=sec_idx)

    def mem_code(self, base, chips):
        for number, word in enumerate(model.mem_code_words(chips)):
            self.ram[base + number] = word

    def hold_pops(self, block, percent):
        """Pop probability from the first cycle of a block on."""
        self.pops.append((self.block_cycles()[block], percent))

    # OUTPUT
    def write(self, folder):
        check_struct_bits()
        os.makedirs(folder, exist_ok=True)
        cycles = self.block_cycles()
        read_cycles = {c + SLOT_CYCLES * k for c in cycles
                       for k in range(SLOTS)}
        writes = []
        busy = set()

        def place(cycle, group, slot, data):
            while cycle in busy or cycle in read_cycles:
                cycle += 1
            busy.add(cycle)
            writes.append((cycle, group, slot, data))
            return cycle

        # Every command RAM entry starts from a known value.
        cycle = 0
        for slot in range(SLOTS):
            for group, data in ((CRAM_GEN, model.pack_gen(0, 0)),
                                (CRAM_CFG, 0), (CRAM_ARM, 0),
                                (CRAM_UPD, 0), (CRAM_OFS, 0)):
                place(cycle, group, slot, data)
                cycle += 1
        assert cycle < INIT_CYCLES
        for command in self.commands:
            cycle = cycles[command["block"]] + command["at"]
            ids = []
            for group, data in command["writes"]:
                cycle = place(cycle, group, command["slot"], data)
                ids.append(len(writes) - 1)
                cycle += 1
            command["write_ids"] = ids
        order = sorted(range(len(writes)), key=lambda n: writes[n][0])
        rank = {old: new for new, old in enumerate(order)}
        for command in self.commands:
            command["write_ids"] = [rank[n] for n in command["write_ids"]]
            del command["writes"]
        writes = [writes[n] for n in order]
        end = cycles[-1] + BLOCK_CYCLES + SLOT_CYCLES + DRAIN_CYCLES
        pops = sorted(self.pops) + [(end - DRAIN_CYCLES, 100)]

        with open(os.path.join(folder, "stim.txt"), "w") as out:
            out.write("%d %d %d %d %d %d\n" % (self.eng_id, len(self.blocks),
                                               len(writes), len(self.ram),
                                               len(pops), end))
            out.write(" ".join(str(bits) for bits in STRUCT_BITS) + "\n")
            for addr in sorted(self.ram):
                out.write("%d %016x\n" % (addr, self.ram[addr]))
            for number, block in enumerate(self.blocks):
                out.write("%d %x\n" % (cycles[number],
                                       model.pack_desc(block)))
                words = [model.pack_smp(tuple(self.bands[0][number][j]),
                                        tuple(self.bands[1][number][j]))
                         for j in range(BLOCK_LEN)]
                out.write(" ".join("%x" % word for word in words) + "\n")
            for cycle, group, slot, data in writes:
                out.write("%d %d %d %x\n" % (cycle, group, slot, data))
            for cycle, percent in pops:
                out.write("%d %d\n" % (cycle, percent))

        bands = np.array([np.concatenate(self.bands[band])
                          for band in range(2)])
        np.save(os.path.join(folder, "bands.npy"), bands)
        case = dict(name=self.name, eng_id=self.eng_id,
                    blocks=[dict(b.__dict__) for b in self.blocks],
                    commands=self.commands,
                    ram={str(k): v for k, v in self.ram.items()},
                    peak=getattr(self, "peak", None))
        with open(os.path.join(folder, "case.json"), "w") as out:
            json.dump(case, out)
