import atexit
import contextlib
import io
import os
import shutil
import subprocess
import sys
import tempfile
import unittest
from operator import itemgetter

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gctp_model as gm  # noqa: E402
import regmap as rm  # noqa: E402
from regmap import ORBIT  # noqa: E402

SCRATCH = tempfile.mkdtemp(prefix="gctp_model_")
atexit.register(shutil.rmtree, SCRATCH, True)

RESET_END = 20
T0 = 25
TAG_ONES = [bin(tag).count("1") for tag in range(1 << 12)]
ZERO_WORDS = {}  # (orbit, tag shifts, crossing number) -> ends of the lines of all ports


class Bench:
    """Writes a stimulus log the way the testbench does, crossing by crossing."""

    sizes = rm.CENTRAL

    def __init__(self, orbits=3, first_number=None):
        self.orbit = self.sizes.orbit
        if first_number is None:
            first_number = self.orbit - 40
        self.first_number = first_number
        self.crossings = (self.orbit - first_number) + orbits * self.orbit
        self.lines = ["RST 0 0", "RST %d 1" % RESET_END, "REFRST 0 0", "REFRST %d 1" % RESET_END,
                      "B 0 0", "C 0 0"]
        self.missing_pulse = set()
        self.extra_pulse = set()
        self.words = {}  # (crossing, port) -> (data, phase, tag_delta, parity_flip)
        self.default_words = True
        self.host_time = T0 + 15
        self.delay = [0] * self.sizes.in_ports
        self.tag_offset = [0] * self.sizes.in_ports
        self.local_orbit = True

    def head_lines(self):
        return []

    def extra_lines(self, last_number):
        return []

    # TIME
    def cycle(self, k, phase=0):
        return T0 + 10 * k + phase

    def lock_crossing(self):
        return self.orbit - self.first_number

    def event_crossing(self, orbit, number):
        return self.lock_crossing() + orbit * self.orbit + number

    # HOST
    def in_hold_window(self, cycle):
        k = (cycle - T0) // 10
        if k < self.lock_crossing():
            return False
        x = (k - self.lock_crossing()) % self.orbit
        return x >= self.orbit - 4 or x <= 5

    def write(self, addr, data, at=None, strb=0xF, resp=0, issue=None):
        time = at if at is not None else self.host_time
        if at is None:
            # software keeps its own writes out of the hold window
            while any(self.in_hold_window(c) for c in range(time - 6, time + 2)):
                time += 1
        issue = time - 3 if issue is None else issue
        self.lines.append("WR %d %d %05x %08x %x %d" % (issue, time, addr, data, strb, resp))
        self.host_time = time + 7
        return time

    def read(self, addr, data, at, resp=0):
        self.lines.append("RD %d %d %05x %08x %d" % (at - 3, at, addr, data, resp))

    def reg(self, name, value, index=None, at=None):
        return self.write(self.sizes.reg_addr(name, index), value, at)

    def table(self, name, entry, value, at=None):
        return self.write(self.sizes.table_by_name[name].base + 4 * entry, value, at)

    def busy(self, cycle, value):
        self.lines.append("B %d %x" % (cycle, value))

    def cal(self, cycle, value):
        self.lines.append("C %d %x" % (cycle, value))

    def simple_item(self, item, term, input_bit, partition, ttype=1, prescale=256, bgmask=1,
                    det=0):
        """Item = one term = one input bit."""
        for k in range(8):
            self.table("TERM_SELECT", 8 * term + k, input_bit if k == 0 else 511)
        for w in range(32):
            self.table("TERM_TABLE", 32 * term + w, 0xAA)
        self.table("ITEM_TERMS", item, term)
        self.table("ITEM_ENABLE", item, 1)
        self.table("ITEM_BGMASK", item, bgmask)
        self.table("ITEM_OUTPUT", item, partition | 4 | ttype << 8)
        self.table("ITEM_PRESCALE", item, prescale)
        self.table("ITEM_PSMODE", item, det)

    def all_bunch_groups(self, word_of):
        for n in range(self.orbit):
            self.table("BUNCH_GROUP", n, word_of(n))

    def swap(self, groups=0x7F):
        self.reg("LB_ARM", groups)
        self.reg("LB_CMD", 1)

    # LINKS
    def word(self, k, port, data, phase=3, tag_delta=0, parity_flip=0):
        self.words[(k, port)] = (data, phase, tag_delta, parity_flip)

    def build(self, directory):
        # Lines carry their cycle, so the final sort needs no parsing and keeps equal cycles in
        # the order they were made.
        lines = [(int(s.split()[1]), s) for s in self.lines]
        xb = self.first_number
        ports = range(self.sizes.in_ports)
        shift = [1 + self.delay[p] + self.tag_offset[p] for p in ports]
        shifts = tuple(shift)
        set_by_hand = {k for k, _ in self.words}
        for k in range(self.crossings):
            tp = self.cycle(k)
            lines.append((tp, "S %d" % tp))
            if (xb == 0 and k not in self.missing_pulse and self.local_orbit) \
                    or k in self.extra_pulse:
                lines.append((tp, "O %d" % tp))
            if self.default_words and k not in set_by_hand:
                # zero words at phase 3, one entry for all ports
                key = (self.orbit, shifts, xb)
                if key not in ZERO_WORDS:
                    tags = [(xb + shift[p]) % self.orbit for p in ports]
                    ZERO_WORDS[key] = [" %d 00000000 %03x %d" % (p, tags[p], TAG_ONES[tags[p]] & 1)
                                       for p in ports]
                head = "I %d" % (tp + 3)
                lines.append((tp + 3, head + ("\n" + head).join(ZERO_WORDS[key])))
            else:
                for p in ports:
                    if (k, p) in self.words:
                        data, phase, tag_delta, parity_flip = self.words[(k, p)]
                    elif self.default_words:
                        data, phase, tag_delta, parity_flip = 0, 3, 0, 0
                    else:
                        continue
                    if data is None:
                        continue
                    tag = (xb + shift[p] + tag_delta) % self.orbit
                    par = (bin(data).count("1") + TAG_ONES[tag] + parity_flip) & 1
                    lines.append((tp + phase,
                                  "I %d %d %08x %03x %d" % (tp + phase, p, data, tag, par)))
            xb = (xb + 1) % self.orbit
        lines.extend((int(s.split()[1]), s) for s in self.extra_lines(xb))
        lines.append((self.cycle(self.crossings), "END %d" % self.cycle(self.crossings)))
        lines.sort(key=itemgetter(0))
        stim = os.path.join(directory, "stim.log")
        with open(stim, "w") as f:
            f.write("\n".join(self.head_lines() + [s for _, s in lines]) + "\n")
        return stim


def run_model(bench, out_words=None, irq=((0, 0),), extra=()):
    """Run the model on the bench; with out_words write an output log from them first."""
    directory = tempfile.mkdtemp(dir=SCRATCH)
    stim = bench.build(directory)
    out = os.path.join(directory, "out.log")
    with open(out, "w") as f:
        for cycle, level in irq:
            f.write("Q %d %d\n" % (cycle, level))
        for line in extra:
            f.write(line + "\n")
        if out_words is not None:
            digits = 4 * bench.sizes.tw_ports
            for cycle, value in out_words:
                f.write("TW %d %0*x\n" % (cycle, digits, value))
    st = gm.parse_logs(stim, out)
    model = gm.Model(st)
    model.run()
    return model, stim, out


def errors(model):
    return [e for e in model.errors if not e.startswith("no m_tw_valid")]


def expected_log(model):
    words = model.expected_words()
    out = []
    for c in range(1, model.K):
        value = 0
        for r in range(model.b.tw_ports):
            value |= int(words[c, r]) << (16 * r)
        out.append((model.t0 + 10 * c, value))
    return out


def l1a_crossings(model, port=0):
    words = model.expected_words()
    return [int(c) for c in np.nonzero(words[:, port] & 1)[0]]


def configure_and_swap(b, setup, groups=0x7F, bunch_groups=True):
    if bunch_groups:
        b.all_bunch_groups(lambda n: 1)
    setup(b)
    b.swap(groups)
    b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(1, 20)))


class Monitor:
    """Monitoring-port bursts in the form the testbench logs them."""

    def __init__(self):
        self.lines = []

    def read(self, at, addr, results, size=3, burst=1, ident=5):
        """One burst taken at cycle `at`; results are (resp, data), one beat a cycle later each."""
        self.lines.append("MAR %d %x %06x %d %d %d" % (at, ident, addr, len(results) - 1, size,
                                                       burst))
        for n, (resp, data) in enumerate(results):
            self.lines.append("MRB %d %d %06x %d %016x" % (at + 2 + n, at + 2 + n, addr + 8 * n,
                                                          resp, data))

    def factor(self, at, block, item, items, bunches):
        self.lines.append("F %d %d %d %.17e %.17e" % (at, block, item, items, bunches))


def counting_bench():
    """Item 5 on input 0, which is set on every crossing; blocks 1 and 2 start at orbits 1 and 2,
    channel 1 counts the TBP of item 5, and block 0 is released in orbit 1."""
    b = Bench(orbits=3)
    for k in range(b.crossings):
        b.word(k, 0, 1)

    def setup(b):
        b.simple_item(5, 3, 0, 0)
        b.reg("HIST_SEL", 1 | 5 << 4, index=1)
    configure_and_swap(b, setup)
    b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(1, 1000)))
    return b


class ModelTests(unittest.TestCase):
    def test_latency_of_one_word(self):
        b = Bench(orbits=3)
        configure_and_swap(b, lambda b: b.simple_item(5, 3, 40, 0))
        b.delay = [0] * 12
        k_in = b.event_crossing(1, 100)
        b.word(k_in, 1, 1 << 8)  # input bit 40
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(l1a_crossings(m), [k_in + 1 + 8])
        self.assertEqual(m.expected_words()[k_in + 9, 0], 1 | 1 << 3)

    def test_delay_and_tag_offset_take_effect_at_the_boundary(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("ALIGN_CFG", 5 | 7 << 8, index=0)
        configure_and_swap(b, setup)
        b.delay[0] = 5
        b.tag_offset[0] = 7
        k_in = b.event_crossing(1, 200)
        b.word(k_in, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(l1a_crossings(m), [k_in + 1 + 5 + 8])
        self.assertFalse(m.align_err[1, 0, b.event_crossing(1, 0):].any())
        self.assertTrue(m.align_err[1, 0, b.lock_crossing() + 1:b.event_crossing(1, 0)].all())

    def test_error_mask_and_missing(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.simple_item(1, 1, 32, 1)
            b.reg("ALIGN_CFG", 1 << 24, index=0)
            b.reg("PORT_PARTITION", 0x55550000, index=0)
        configure_and_swap(b, setup)
        k = b.event_crossing(1, 300)
        b.word(k, 0, 1, parity_flip=1)
        b.word(k, 1, 1, parity_flip=1)
        b.word(k + 5, 0, 1, tag_delta=1)
        b.word(k + 5, 1, 1, tag_delta=1)
        b.word(k + 9, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        words = m.expected_words()
        self.assertEqual(words[k + 9, 0] & 1, 0)
        self.assertEqual(words[k + 9, 8] & 1, 1)
        self.assertEqual(words[k + 14, 8] & 1, 1)
        self.assertEqual(words[k + 18, 0] & 1, 1)

    def test_overrun_keeps_first_word(self):
        b = Bench(orbits=3)
        configure_and_swap(b, lambda b: b.simple_item(0, 0, 0, 0))
        k = b.event_crossing(1, 300)
        b.word(k, 0, 1, phase=2)
        b.lines.append("I %d 0 00000000 %03x 0" % (b.cycle(k, 6), 0))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(l1a_crossings(m), [k + 9])
        self.assertEqual(m.overrun_at[0], [k])

    def test_deadtime_one(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("PART_DEADTIME", 1, index=0)
        configure_and_swap(b, setup)
        for k in range(b.event_crossing(1, 0), b.event_crossing(1, 10)):
            b.word(k, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        first = b.event_crossing(1, 1) + 8
        self.assertEqual(l1a_crossings(m), list(range(first, first + 10, 2)))

    def test_buckets(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("PART_CTRL", 1 << 5, index=0)
            b.reg("PART_BUCKET", 2 | 10 << 16, index=(0, 1))
            b.reg("PART_BUCKET", 1 | 3 << 16, index=(0, 0))  # not selected
        configure_and_swap(b, setup)
        for k in range(b.event_crossing(1, 0), b.event_crossing(1, 40)):
            b.word(k, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        got = [c - 8 - b.event_crossing(1, 0) for c in l1a_crossings(m)]
        self.assertEqual(got, [1, 2, 11, 12, 21, 22, 31, 32])

    def test_busy_sampling_phase(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("PART_BUSY_MASK", 1 << 4, index=0)
        configure_and_swap(b, setup)
        base = b.event_crossing(1, 500)
        for k in range(base, base + 40):
            b.word(k, 0, 1)
        # Event n is decided in crossing n+2 from the level at phase 8 of crossing n+1.
        n = base + 10
        b.busy(b.cycle(n + 1, 8), 1 << 4)
        b.busy(b.cycle(n + 1, 9), 0)
        n2 = base + 20
        b.busy(b.cycle(n2 + 1, 9), 1 << 4)
        b.busy(b.cycle(n2 + 2, 9), 0)
        b.busy(b.cycle(base + 30, 0), 1 << 3)  # masked out
        b.busy(b.cycle(base + 31, 0), 0)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        events = [c - 8 for c in l1a_crossings(m)]
        self.assertNotIn(n, events)
        self.assertIn(n + 1, events)
        self.assertIn(n2, events)
        self.assertNotIn(n2 + 1, events)
        self.assertTrue(all(e in events for e in range(base + 25, base + 35)))

    def test_deterministic_prescale(self):
        b = Bench(orbits=3)
        configure_and_swap(b, lambda b: b.simple_item(0, 0, 0, 0, prescale=384, det=1))
        start = b.event_crossing(1, 0)
        for k in range(start, start + 30):
            b.word(k, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        got = [c - 8 - start - 1 for c in l1a_crossings(m)]
        # P = 1.5: TBPs 2, 3, 5, 6, ... accepted (A after each TBP: 256, 128, 0+accept...).
        self.assertEqual(len(got), 20)
        self.assertEqual(got[:4], [1, 2, 4, 5])

    def test_random_prescale_and_seed(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(3, 0, 0, 0, prescale=4 * 256)
            for lane in range(rm.LANES):
                b.reg("PS_SEED", 0 if lane == 3 else lane + 100, index=lane)
        configure_and_swap(b, setup)
        start = b.event_crossing(1, 0)
        for k in range(start, start + 200):
            b.word(k, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        # independent lane 3 sequence from the zero-seed replacement
        y = gm.SEED_ZERO_FIX
        expect = []
        for e in range(start, start + 201):
            for s in range(8):
                y = gm.xorshift(y)
                if s == 0:
                    r = y >> 8
            if e > start and r < (1 << 32) // 1024:
                expect.append(e)
        got = [c - 8 for c in l1a_crossings(m)]
        self.assertEqual(got, expect)
        self.assertGreater(len(got), 20)

    def test_bunch_group_mask_uses_new_bank(self):
        b = Bench(orbits=4)

        def setup(b):
            b.simple_item(0, 0, 0, 0, bgmask=1 << 2)
            b.all_bunch_groups(lambda n: 4 if n % 2 == 0 else 1)
        configure_and_swap(b, setup, bunch_groups=False)
        start = b.event_crossing(1, 0)
        for k in range(start, start + 20):
            b.word(k, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        got = [c - 8 - start for c in l1a_crossings(m)]
        self.assertEqual(got, [2, 4, 6, 8, 10, 12, 14, 16, 18, 20])

    def test_boundary_waits_for_release(self):
        b = Bench(orbits=4)
        b.simple_item(0, 0, 0, 0, bgmask=0)
        b.swap()
        # no release: the next close waits
        b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(1, 100)))
        b.reg("SCRATCH", 5, at=b.cycle(b.event_crossing(1, 110)))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(len(m.blocks), 2)
        b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(2, 100)))
        m, _, _ = run_model(b)
        self.assertEqual([blk.start for blk in m.blocks],
                         [b.lock_crossing(), b.event_crossing(1, 0), b.event_crossing(3, 0)])

    def test_late_release_waits_an_orbit(self):
        b = Bench(orbits=4)
        b.simple_item(0, 0, 0, 0, bgmask=0)
        b.swap()
        b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(1, 50)))
        b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(1, ORBIT - 2)))  # completes in the window
        m, _, _ = run_model(b)
        self.assertTrue(any("hold window" in e for e in errors(m)))
        b.lines = [line for line in b.lines if "00188 00000002" not in line]
        b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(2, 8), 3))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual([blk.start for blk in m.blocks],
                         [b.lock_crossing(), b.event_crossing(1, 0), b.event_crossing(3, 0)])

    def test_orbit_errors_and_relock(self):
        b = Bench(orbits=6)
        b.reg("TIM_CTRL", 2)
        b.reg("BCR_CTRL", 0 | 1 << 16)
        b.missing_pulse.add(b.event_crossing(1, 0))
        shift = 100
        for orbit in range(2, 6):  # the pulse moves by 100 crossings from orbit 2 on
            b.missing_pulse.add(b.event_crossing(orbit, 0))
            b.extra_pulse.add(b.event_crossing(orbit, shift))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        k_relock = b.event_crossing(3, shift)
        self.assertEqual(m.x[k_relock], 0)
        self.assertEqual(m.x[k_relock - 1], shift - 1)
        self.assertEqual(m.hist["RELOCKS"][-1], 1)
        self.assertEqual(m.hist["EARLY_ORBITS"][-1], 2)
        self.assertEqual(m.hist["MISSING_ORBITS"][-1], 3)
        self.assertFalse(m.ob[b.event_crossing(1, 0) - 1])
        self.assertTrue(m.ob[b.event_crossing(1, 0):k_relock + ORBIT].all())
        self.assertFalse(m.ob[k_relock + ORBIT])
        self.assertTrue(m.bcr[k_relock])
        self.assertEqual(m.pred1[k_relock], shift)
        self.assertEqual(m.pred2[k_relock + 1], shift + 1)

    def test_ecr_guard_and_l1id(self):
        b = Bench(orbits=4)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("PART_CTRL", 1 << 2, index=0)
        configure_and_swap(b, setup)
        b.reg("ECR_GUARD", 3 | 2 << 8, index=0, at=b.cycle(b.event_crossing(1, 100)))
        b.reg("ECR_CTRL", 50 | 1 << 17, index=0, at=b.cycle(b.event_crossing(1, 110)))
        for n in range(40, 60):
            b.word(b.event_crossing(2, n) - 1, 0, 1)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        got = [int(m.x[c - 8]) for c in l1a_crossings(m)]
        self.assertEqual(got, [40, 41, 42, 43, 44, 45, 46, 53, 54, 55, 56, 57, 58, 59])
        k = b.event_crossing(2, 50)
        self.assertTrue(m.expected_words()[k + 8, 0] >> 12 & 1)
        self.assertEqual(m.l1id_hist[b.event_crossing(2, 46), 0], 7)
        self.assertEqual(m.l1id_hist[b.event_crossing(2, 53), 0], 1 << 24 | 1)

    def test_periodic_generator_and_bcr_request(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 388, 2)
            b.reg("PGEN_PERIOD", 1000, index=0)
            b.reg("PGEN_START", 7, index=0)
        configure_and_swap(b, setup)
        b.reg("BCR_CTRL", 5 | 1 << 17, at=b.cycle(b.event_crossing(1, 100)))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        got = [int(m.x[c - 8]) for c in l1a_crossings(m, port=0)]
        self.assertEqual(got, [])
        b.reg("PORT_PARTITION", 2, index=0, at=b.cycle(b.event_crossing(1, 200)))
        b.swap(1)
        b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(2, 20)))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        got = [int(m.x[c - 8]) for c in l1a_crossings(m, port=0)]
        self.assertEqual(got, [7, 1007, 2007, 3007])
        bcr = [int(c) for c in np.nonzero(m.bcr)[0]]
        self.assertEqual(bcr, [b.event_crossing(2, 5)])

    def test_calibration_grant(self):
        b = Bench(orbits=4)

        def setup(b):
            b.simple_item(0, 0, 391, 1)
            b.all_bunch_groups(lambda n: 1 | (1 << 15 if n in (1000, 1001, 2000) else 0))
            b.reg("CAL_CTRL", 15 | 1 << 8)
            b.reg("CAL_TURN", 2 | 1 << 16)
            b.reg("CAL_ENABLE", (1 << 3) | (1 << 17))
            b.reg("PORT_PARTITION", 1 << 6, index=0)
            b.reg("PORT_PARTITION", 1 << 2, index=1)
        configure_and_swap(b, setup, bunch_groups=False)
        base = b.event_crossing(1, 990)
        b.cal(b.cycle(base, 4), 5 << 9 | 3 << 51)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        # orbit 1 is a calibration turn (1 mod 2 == 1): requester 3 first, then 17
        self.assertEqual(m.cal_type[b.event_crossing(1, 1000), 3], 5)
        self.assertEqual(m.cal_type[b.event_crossing(1, 1001), 17], 3)
        self.assertFalse(m.cal_type[b.event_crossing(1, 2000)].any())
        words = m.expected_words()
        self.assertEqual(words[b.event_crossing(1, 1000) + 8, 3] >> 13, 5)
        self.assertEqual(words[b.event_crossing(1, 1000) + 8, 3] & 7, 3)
        self.assertEqual(words[b.event_crossing(1, 1001) + 8, 17] >> 13, 3)
        self.assertEqual(words[b.event_crossing(1, 1001) + 8, 3] >> 13, 0)

    def test_read_checks(self):
        b = Bench(orbits=2)
        b.reg("SCRATCH", 0x12345678)
        b.read(0x10, 0x12345678, at=b.host_time + 5)
        b.read(0x0, rm.ID_VALUE, at=b.host_time + 12)
        b.read(0x14, 0, at=b.host_time + 20, resp=2)
        b.write(0x14, 1, at=b.host_time + 30, resp=2)
        b.write(0x104, 1, at=b.host_time + 40, resp=2)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        b.read(0x10, 0x12345679, at=b.host_time + 50)
        m, _, _ = run_model(b)
        self.assertEqual(len(errors(m)), 1)

    def test_crossing_read_in_phase_0_of_a_relock(self):
        # A re-lock crossing is renumbered 0 from phase 1, so a CROSSING read answered in its
        # phase 1 samples the flywheel number, and one answered a cycle earlier or later does not.
        def relock_bench():
            bench = Bench(orbits=4)
            bench.reg("TIM_CTRL", 1)
            bench.extra_pulse.add(bench.event_crossing(2, 6))
            bench.missing_pulse.add(bench.event_crossing(3, 0))
            return bench

        b = relock_bench()
        k_relock = b.event_crossing(2, 6)
        reg = 0x11C
        b.read(reg, 5, at=b.cycle(k_relock, 0))
        b.read(reg, 6, at=b.cycle(k_relock, 1))
        b.read(reg, 0, at=b.cycle(k_relock, 2))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.x[k_relock], 0)
        self.assertEqual(m.x[k_relock - 1], 5)
        for phase in (0, 2):
            with self.subTest(phase=phase):
                wrong = relock_bench()
                wrong.read(reg, 6, at=wrong.cycle(k_relock, phase))
                m, _, _ = run_model(wrong)
                self.assertEqual(len(errors(m)), 1)
                self.assertIn("read CROSSING", errors(m)[0])

    def test_relock_candidate_dropped_when_its_phase_passes(self):
        b = Bench(orbits=6)
        b.reg("TIM_CTRL", 2)
        for orbit in range(1, 6):
            b.missing_pulse.add(b.event_crossing(orbit, 0))
        for orbit in (1, 3, 4):
            b.extra_pulse.add(b.event_crossing(orbit, 100))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.hist["RELOCKS"][-1], 1)
        self.assertEqual(m.x[b.event_crossing(4, 100)], 0)
        self.assertEqual(m.x[b.event_crossing(3, 100)], 100)

    def test_armed_relock_defers_the_boundary(self):
        # one-orbit automatic blocks, each released at once; the pulse moves to ORBIT - back
        for count, back in ((1, 2), (3, 2), (1, 1), (1, 3)):
            with self.subTest(count=count, back=back):
                relock_orbit = max(count, 2)
                b = Bench(orbits=relock_orbit + 2)
                b.reg("TIM_CTRL", count)
                b.reg("LB_CTRL", 1)
                for orbit in range(1, relock_orbit + 2):
                    b.missing_pulse.add(b.event_crossing(orbit + 1, 0))
                    b.extra_pulse.add(b.event_crossing(orbit, ORBIT - back))
                    b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(orbit, 100)))
                m, _, _ = run_model(b)
                self.assertEqual(errors(m), [])
                k_relock = b.event_crossing(relock_orbit, ORBIT - back)
                self.assertEqual(m.x[k_relock], 0)
                self.assertEqual(m.hist["RELOCKS"][-1], 1)
                self.assertEqual(m.hist["EARLY_ORBITS"][-1], relock_orbit)
                self.assertEqual(m.hist["MISSING_ORBITS"][-1], relock_orbit - 1)
                self.assertEqual(m.cover["decision_deferred_relock"], 1)
                self.assertEqual(m.cover.get("relock_blocked", 0), int(count == 1))
                self.assertFalse((m.hist["LB_STATUS"] & 1).any())
                starts = [b.lock_crossing()] + [b.event_crossing(n, 0)
                                                for n in range(1, relock_orbit + 1)]
                self.assertEqual([blk.start for blk in m.blocks],
                                 starts + [k_relock + ORBIT])

    def test_pulse_with_first_strobe_is_ignored(self):
        b = Bench(orbits=2)
        b.extra_pulse.add(0)
        m, _, _ = run_model(b)
        self.assertEqual(m.lock, b.lock_crossing())

    def test_ecr_request_carried_over_a_relock(self):
        b = Bench(orbits=4)
        b.reg("TIM_CTRL", 1)
        b.reg("ECR_CTRL", 2000 | 1 << 17, index=0, at=b.cycle(b.event_crossing(1, 500), 5))
        b.reg("ECR_CTRL", 4000 | 1 << 17, index=1, at=b.cycle(b.event_crossing(1, 510), 5))
        k_relock = b.event_crossing(2, 1000)
        b.extra_pulse.add(k_relock)
        for orbit in range(3, 4):
            b.missing_pulse.add(b.event_crossing(orbit, 0))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.x[k_relock], 0)
        self.assertEqual([int(k) for k in np.nonzero(m.ecr[:, 0])[0]], [k_relock + 2000])
        self.assertFalse(m.ecr[:, 1].any())
        self.assertFalse(m.guard[:, 1].any())

    def test_cut_read_back(self):
        b = Bench(orbits=2)
        for i, q in enumerate((0, 100, 256, 1000, 384)):
            b.table("ITEM_PRESCALE", i, q)
        at = b.host_time + 10
        for i, cut in enumerate((0, 1 << 24, 1 << 24, (1 << 32) // 1000, (1 << 32) // 384)):
            b.read(rm.TABLE_BY_NAME["ITEM_CUT"].base + 4 * i, cut, at=at + 10 * i)
        b.read(0x600 + 4 * 5, 0, at=at + 100)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertGreaterEqual(m.cover["reads_checked"], 6)

    def test_hold_window_covers_the_lock_orbit_start_and_its_edges(self):
        table = rm.TABLE_BY_NAME["BUNCH_GROUP"].base
        b = Bench(orbits=2)
        lock = b.cycle(b.lock_crossing())
        b.write(table, 1, issue=lock + 15, at=lock + 18)  # held, answered in crossing 1
        m, _, _ = run_model(b)
        self.assertEqual(len([e for e in errors(m) if "inside the host hold window" in e]), 1)

        b = Bench(orbits=2)
        lock = b.cycle(b.lock_crossing())
        b.write(table, 1, issue=lock + 15, at=lock + 64)  # held until crossing 6
        start = b.cycle(b.event_crossing(0, ORBIT - 4))
        b.write(table + 4, 2, issue=start - 5, at=start + 8)  # started before, ends inside
        b.write(table + 8, 3, issue=start, at=start + 4)  # the edge cycle, not held
        b.write(table + 12, 4, issue=start + 1, at=start + 105)  # the edge cycle, held
        end = b.cycle(b.event_crossing(1, 6))
        b.write(table + 16, 5, issue=end, at=end + 3)  # the last cycle seen inside, held
        b.write(0x200, 7, issue=start - 3, at=start + 3)  # a register write starting at phase 0
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.cover["held_accesses"], 2)

        b.write(table + 20, 6, issue=start - 30, at=start + 25)  # held, though taken in early
        b.write(0x204, 8, issue=start - 2, at=start + 4)  # a register write starting inside
        m, _, _ = run_model(b)
        self.assertEqual(len(errors(m)), 3)

    def test_seed_and_histogram_select_read_back_after_a_swap(self):
        b = Bench(orbits=3)
        b.reg("PS_SEED", 0x1234, index=5)
        b.reg("HIST_SEL", 0xFFFFFFFF, index=3)
        b.swap()
        b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(1, 20)))
        at = b.cycle(b.event_crossing(1, 100))
        b.read(0x600 + 4 * 5, 0x1234, at=at)
        b.read(0xA00 + 4 * 3, 0x7F3FF7, at=at + 10)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.blocks[1].reg("PS_SEED", 5), 0x1234)
        b.read(0x600 + 4 * 5, 0, at=at + 20)
        m, _, _ = run_model(b)
        self.assertEqual(len(errors(m)), 1)

    def test_lock_crossing_tag_is_checked_against_zero(self):
        b = Bench(orbits=1)
        lock = b.lock_crossing()
        b.word(lock - 1, 0, 1, tag_delta=1)
        m, _, _ = run_model(b)
        self.assertTrue(m.align_err[1, 0, lock])
        self.assertFalse(m.align_err[1, 1, lock])
        self.assertFalse(m.align_err[1, 0, lock + 1])
        self.assertFalse(m.align_undefined.any())

    def test_busy_rising_late_in_the_decision_crossing(self):
        b = Bench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("PART_BUSY_MASK", 1 << 4, index=0)
        configure_and_swap(b, setup)
        base = b.event_crossing(1, 500)
        for k in range(base, base + 40):
            b.word(k, 0, 1)
        # rises in phase 8 of the decision crossing of event n (n + 2): first vetoes n + 2
        n = base + 10
        b.busy(b.cycle(n + 2, 9), 1 << 4)
        b.busy(b.cycle(n + 4, 5), 0)
        # rises in phase 7: vetoes n2 + 1
        n2 = base + 20
        b.busy(b.cycle(n2 + 2, 8), 1 << 4)
        b.busy(b.cycle(n2 + 3, 5), 0)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        events = [c - 8 for c in l1a_crossings(m)]
        self.assertIn(n + 1, events)
        self.assertNotIn(n + 2, events)
        self.assertIn(n + 3, events)
        self.assertIn(n2, events)
        self.assertNotIn(n2 + 1, events)
        self.assertIn(n2 + 2, events)
        vector = m.counters[1]["vector"]
        self.assertEqual(vector[3472 + 4], 2)
        self.assertEqual(vector[3504 + 2], 2)  # events of partition 0 with a veto
        self.assertEqual(vector[3504 + 3], 2)  # busy
        self.assertEqual(vector[3504 + 10:3504 + 16], [0] * 6)
        part = m.counters[1]["partitions"][0]
        self.assertAlmostEqual(part["deadtime_items"]["0"],
                               1.0 - 2.0 / m.counters[1]["tap"][0])

    def test_status_flags_and_irq(self):
        b = Bench(orbits=3)
        b.reg("IRQ_MASK", 1 << 2 | 1 << 4)
        k_missing = b.event_crossing(1, 0)
        b.missing_pulse.add(k_missing)
        k_parity = b.event_crossing(1, 500)
        b.word(k_parity - 1, 3, 5, parity_flip=1)
        at = b.cycle(b.event_crossing(1, 100))
        b.read(0x008, 1 << 2, at=at)
        clear = b.write(0x008, 1 << 2, at=at + 100)
        b.read(0x008, 0, at=at + 110)
        at = b.cycle(b.event_crossing(1, 600))
        b.read(0x008, 1 << 4, at=at)
        b.read(0x2C0, 1 << 3, at=at + 10)
        b.write(0x2C0, 1 << 3, at=at + 20)
        b.read(0x2C0, 0, at=at + 30)
        b.read(0x008, 1 << 4, at=at + 40)
        irq = [(0, 0), (b.cycle(k_missing, 4), 1), (clear + 2, 0), (b.cycle(k_parity, 3), 1)]
        m, _, _ = run_model(b, irq=irq)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.cover["status_exact"], 4)
        self.assertEqual(m.cover["align_errflags_exact"], 2)
        self.assertGreater(m.cover["irq_high_cycles"], 1000)
        late = [(0, 0), (b.cycle(k_missing, 4), 1), (clear + 50, 0), (b.cycle(k_parity, 3), 1)]
        m, _, _ = run_model(b, irq=late)
        self.assertEqual(len(errors(m)), 1)
        b.read(0x008, 0, at=at + 50)
        m, _, _ = run_model(b, irq=irq)
        self.assertEqual(len(errors(m)), 1)

    def test_closed_set_histogram_and_records(self):
        b = counting_bench()
        k1 = b.event_crossing(1, 0)
        k2 = b.event_crossing(2, 0)
        m = Monitor()
        m.read(b.cycle(k1 - 200), 0x000000 + 8 * 3072, [(2, 0)])  # no drain has ended yet
        m.read(b.cycle(k1 + 300), 0x000000 + 8 * 3071, [(0, 0), (0, ORBIT), (0, 0)])
        m.read(b.cycle(k1 + 310), 0x01FFF8, [(2, 0), (0, 0), (0, 1), (2, 0), (2, 0)])
        m.read(b.cycle(k1 + 320), 0x020000, [(0, 0), (0, 1 << 63)])
        m.read(b.cycle(k1 + 330), 0x00DEF8, [(2, 0)])  # counter 3567 + 1 is unmapped
        m.read(b.cycle(k2 + 300), 0x200000 + 8 * 12 * 100, [(0, 1 << 16)])
        m.read(b.cycle(k2 + 310), 0x100000 + 8 * 24 * 100, [(0, 1 << 32)])
        m.read(b.cycle(k2 + 312), 0x100000 + 8 * 24 * ORBIT - 8, [(0, 0), (2, 0)])
        m.read(b.cycle(k2 + 320), 0x000000 + 8 * 5, [(2, 0)], size=2)
        m.read(b.cycle(k2 + 330), 0x000000 + 8 * 5, [(0, ORBIT), (0, 0), (0, 0)])
        m.factor(b.cycle(k2 + 400), 1, 5, 1.0, 1.0)
        b.read(0x008, 1 << 9 | 1 << 5, at=b.cycle(k2 + 260))
        b.read(0xB00, 0x03, at=b.cycle(k2 + 270))
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        self.assertEqual(model.cover["mon_record_beats"], 4)
        self.assertEqual(model.cover["records_read"], 1)
        self.assertEqual(model.cover["factor_checks"], 1)
        self.assertEqual(model.cover["status_exact"], 1)
        self.assertEqual(model.cover["mon_status_exact_ready"], 1)
        self.assertEqual(model.cover["mon_slverr_beats"], 6)

        # every kind of wrong answer is caught
        m = Monitor()
        m.read(b.cycle(k1 - 200), 0x000000 + 8 * 3072, [(0, 0)])
        m.read(b.cycle(k1 + 300), 0x000000 + 8 * 3072, [(0, ORBIT - 1)])
        m.read(b.cycle(k1 + 310), 0x020000, [(0, 0), (0, 2)])
        m.read(b.cycle(k1 + 330), 0x00DEF8, [(0, 0)])
        m.read(b.cycle(k2 + 300), 0x200000 + 8 * 12 * 100, [(0, 2 << 16)])
        m.read(b.cycle(k2 + 320), 0x000000 + 8 * 5, [(0, ORBIT)], size=2)
        m.read(b.cycle(k2 + 330), 0x020000, [(0, 1), (0, 1)])
        m.factor(b.cycle(k2 + 400), 1, 5, 0.99, 1.0)
        b.read(0xB00, 0x01, at=b.cycle(k2 + 280))
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(len(model.mismatches), 5, model.mismatches)
        self.assertEqual(len(errors(model)), 5, errors(model))  # MON_STATUS twice

    def test_lone_record_beats(self):
        b = counting_bench()
        k1 = b.event_crossing(1, 0)
        k2 = b.event_crossing(2, 0)
        m = Monitor()
        m.read(b.cycle(k1 + 320), 0x020000, [(0, 0), (0, 1)])
        m.read(b.cycle(k1 + 330), 0x020000, [(0, 0)])  # the queue is empty
        m.read(b.cycle(k2 + 320), 0x020008, [(0, 1)])  # takes block 1, queued since
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        self.assertEqual(model.cover["records_lone_after_empty"], 1)
        self.assertEqual(model.cover["records_read"], 2)
        m.lines[-1] = "MRB %d %d 020008 0 %016x" % (b.cycle(k2 + 320) + 2, b.cycle(k2 + 320) + 2,
                                                    1 << 63)
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(len(model.mismatches), 1, model.mismatches)

    def test_record_on_a_full_queue_as_one_leaves(self):
        def queue(outcome):
            m = gm.Model.__new__(gm.Model)
            m.cover = {}
            m.mon_pushes = [(100 * n, 100 * n + 30, (n, n, 1)) for n in range(18)]
            m.mon_pushed = 0
            m.mon_kept = []
            m.mon_head = 0
            m.mon_drops = []
            m.mon_pops = []
            m.mon_maybe = set()
            m._admit_pushes(1600)
            self.assertEqual(len(m.mon_kept), 16)
            # the oldest record is removed by a beat whose fetch may follow the next push
            m.mon_head = 1
            m.mon_pops.append((1690, 1705))
            m._admit_pushes(1650)
            self.assertEqual(m.cover["records_exchanged"], 1)
            m.mon_head = 16
            m._settle_head(1650, lambda record: record == outcome)
            return m

        m = queue((16, 16, 1))
        self.assertEqual(m.cover["records_exchange_kept"], 1)
        self.assertEqual(len(m.mon_kept), 17)
        self.assertEqual(m.mon_drops, [])
        m = queue((17, 17, 1))
        self.assertEqual(m.cover["records_exchange_dropped"], 1)
        self.assertEqual(len(m.mon_kept), 16)
        self.assertEqual(m.mon_drops, [1600])

    def test_open_set_reads(self):
        b = counting_bench()
        k1 = b.event_crossing(1, 0)
        m = Monitor()
        m.read(b.cycle(k1 + 1), 0x010000 + 8 * 3072, [(0, 4)])  # block 0 may still be open
        m.read(b.cycle(k1 + 20), 0x010000 + 8 * 3072, [(0, 0)])
        m.read(b.cycle(k1 + 20) + 3, 0x010000 + 8 * 5, [(0, 15)])
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        m = Monitor()
        m.read(b.cycle(k1 + 20), 0x010000 + 8 * 3072, [(0, ORBIT)])  # a count of block 0
        m.read(b.cycle(k1 + 30), 0x010000 + 8 * 5, [(0, 40)])
        m.read(b.cycle(k1 + 40), 0x010000 + 8 * 5, [(2, 0)])
        m.lines.append("MAR %d 1 010000 0 3 1" % b.cycle(k1 + 50))
        m.lines.append("MRB %d %d 010000 0 0" % (b.cycle(k1 + 50) + 2, b.cycle(k1 + 50) + 2))
        m.lines.append("MRB %d %d 010000 0 0" % (b.cycle(k1 + 50) + 3, b.cycle(k1 + 50) + 3))
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(len(model.mismatches), 2, model.mismatches)
        self.assertEqual(len(errors(model)), 3, errors(model))

    def test_counter_vector_and_histogram_of_a_block(self):
        b = counting_bench()
        model, _, _ = run_model(b)
        self.assertEqual(errors(model), [])
        vector = model._block_vector(1)
        self.assertEqual(vector[5], ORBIT)
        self.assertEqual(vector[3072], ORBIT)
        # TBP, TAP, TAV, input 0, and the L1As and TAPs of partition 0
        self.assertEqual(sum(vector), 6 * ORBIT)
        bins, known = model._block_hist(1)
        self.assertTrue(known.all())
        self.assertEqual(bins[1].tolist(), [1] * ORBIT)
        self.assertEqual(int(bins.sum()), ORBIT)
        self.assertEqual(model.records[0][1], (0, 0, 1, False))
        self.assertEqual(model.records[1][1], (1, 1, 1, False))

    def test_factor_tolerance(self):
        self.assertIsNone(gm.factor_tolerance(0.5, 99))
        self.assertAlmostEqual(gm.factor_tolerance(0.5, 10000), 6 * 0.005 + 1e-4)
        self.assertAlmostEqual(gm.factor_tolerance(1.0, 400), 1 / 400)

    def test_compare_and_exit_status(self):
        b = Bench(orbits=2)
        configure_and_swap(b, lambda b: b.simple_item(0, 0, 0, 1))
        b.word(b.event_crossing(1, 100), 0, 1)
        m, stim, out = run_model(b)
        words = expected_log(m)
        with open(out, "w") as f:
            f.write("Q 0 0\n")
            for cycle, value in words:
                f.write("TW %d %0128x\n" % (cycle, value))
        model_py = os.path.join(os.path.dirname(os.path.abspath(__file__)), "gctp_model.py")
        good = subprocess.run([sys.executable, model_py, stim, out], capture_output=True, text=True)
        self.assertEqual(good.returncode, 0, good.stdout)
        cycle, value = words[b.event_crossing(1, 101) + 8 - 1]
        words[b.event_crossing(1, 101) + 8 - 1] = (cycle, value ^ (1 << (16 * 9)))
        with open(out, "w") as f:
            f.write("Q 0 0\n")
            for cycle, value in words:
                f.write("TW %d %0128x\n" % (cycle, value))
            f.write("garbage\n")
        bad = subprocess.run([sys.executable, model_py, stim, out], capture_output=True, text=True)
        self.assertEqual(bad.returncode, 1)
        self.assertIn("port 9", bad.stdout)
        self.assertIn("l1a 0->1", bad.stdout)
        self.assertIn("unparsed line", bad.stdout)


class StandaloneBench(Bench):
    """The stand-alone build, with upstream timing words by local crossing."""

    sizes = rm.STANDALONE

    def __init__(self, orbits=3, first_number=None):
        super().__init__(orbits, first_number)
        self.upstream = {}  # crossing -> [(phase, data)]

    def head_lines(self):
        return ["BUILD standalone"]

    def up(self, k, data, phase=4):
        self.upstream.setdefault(k, []).append((phase, data))

    def upstream_processor(self, first, last, number_of, bcr_at, l1a=None):
        """Words of local events first to last-1 from an upstream processor that numbers event
        k as number_of(k) and sends BCR on bcr_at; l1a maps events to their upstream word."""
        l1a = l1a or {}
        for k in range(first, last):
            data = l1a.get(k, 0)
            if number_of(k) == bcr_at:
                data |= 1 << 11
            self.up(k + 1, data)

    def extra_lines(self, last_number):
        lines = ["U 0 0 0000"]
        cycles = sorted((self.cycle(k, phase), data) for k, words in self.upstream.items()
                        for phase, data in words)
        for n, (c, data) in enumerate(cycles):
            lines.append("U %d 1 %04x" % (c, data))
            if n + 1 == len(cycles) or cycles[n + 1][0] != c + 1:
                lines.append("U %d 0 0000" % (c + 1))
        return lines


def busy_out_lines(changes):
    return ["BO %d %s" % (c, v) for c, v in changes]


RESET_ONLY = busy_out_lines([(0, "x"), (1, 1), (T0 + 2, 0)])


def decision_cycle(n):
    """Cycle of the decision of event n (phase 9 of local crossing n + 2)."""
    return T0 + 10 * (n + 2) + 9


def lock_edge(n):
    """Cycle in which busy_out follows the upstream lock after the word of event n."""
    return T0 + 10 * (n + 2) + 3


class StandaloneTests(unittest.TestCase):
    # Upstream numbering: local event k is upstream crossing k - 40, BCR on upstream crossing 10.
    B = 10
    N1 = 50  # first BCR word: the crossing counter is not locked yet
    LOCK = 50 + ORBIT - 10  # its pulse locks the crossing counter
    N2 = 50 + ORBIT  # second BCR word: the upstream lock

    def slave_bench(self, l1a, gaps=(), extra_words=()):
        b = StandaloneBench(orbits=3)
        b.local_orbit = False
        b.reg("SA_CTRL", 1)
        b.reg("SA_UPSTREAM", self.B)
        words = dict(l1a)
        b.upstream_processor(0, b.crossings - 1, lambda k: (k - 40) % ORBIT, self.B, words)
        for k in gaps:
            del b.upstream[k + 1]
        for k, data in extra_words:
            b.up(k + 1, data, phase=7)
        return b

    def test_build_register_and_unmapped_addresses(self):
        self.assertEqual(rm.STANDALONE.build_value, 256 | 1 << 12 | 8 << 16 | 8 << 24 | 1 << 28)
        self.assertIsNone(rm.CENTRAL.decode(0xC00))
        self.assertIsNone(rm.STANDALONE.decode(0xC18))
        self.assertIsNone(rm.STANDALONE.decode(0x52000))
        self.assertEqual(rm.STANDALONE.decode(0x51FFC)[2], 255 * 8 + 7)
        self.assertIsNone(rm.STANDALONE.decode(0x30000 + 4 * 256))
        b = StandaloneBench(orbits=1)
        b.read(0x004, rm.STANDALONE.build_value, at=b.cycle(3))
        b.read(0xC08, 0x5010, at=b.cycle(5))
        b.read(0xC18, 0, at=b.cycle(7), resp=2)
        b.write(0xC04, 0x00000ABC, strb=0x1)
        b.read(0xC04, 0xABC, at=b.cycle(12))
        m, _, _ = run_model(b, extra=busy_out_lines([(0, "x"), (1, 1), (T0 + 2, 0)]))
        self.assertEqual(errors(m), [])
        self.assertEqual(m.mismatches, [])

        b = Bench(orbits=1)
        b.read(0xC00, 0, at=b.cycle(3))
        m, _, _ = run_model(b)
        self.assertTrue(any("0x00c00" in e for e in errors(m)))

    def test_log_lines_that_do_not_fit_the_build(self):
        b = StandaloneBench(orbits=1)
        b.lines += ["I %d 8 00000000 000 0" % b.cycle(5), "B %d 100" % b.cycle(5),
                    "C %d 1000000" % b.cycle(5)]
        m, _, _ = run_model(b, out_words=[(b.cycle(2), 0)],
                            extra=["TW %d %0128x" % (b.cycle(3), 0)])
        bad = [e for e in m.errors if e.startswith("unparsed line")]
        self.assertEqual(len(bad), 4)
        b = Bench(orbits=1)
        b.lines.append("U %d 1 0800" % b.cycle(4))
        m, _, _ = run_model(b)
        self.assertEqual(len([e for e in m.errors if e.startswith("unparsed line")]), 1)
        directory = tempfile.mkdtemp(dir=SCRATCH)
        with open(os.path.join(directory, "stim.log"), "w") as f:
            f.write("BUILD formal\nRST 0 0\nEND 10\n")
        with open(os.path.join(directory, "out.log"), "w") as f:
            f.write("")
        st = gm.parse_logs(os.path.join(directory, "stim.log"), os.path.join(directory, "out.log"))
        m = gm.Model(st)
        m.run()
        self.assertIn("unknown build line: BUILD formal", m.errors)

    def test_pattern_generator_replaces_chosen_ports(self):
        b = StandaloneBench(orbits=3)
        for k in range(b.crossings):
            b.word(k, 1, 1)
            b.word(k, 2, 1)

        def setup(b):
            b.simple_item(0, 0, 32, 0)  # port 1 bit 0
            b.simple_item(1, 1, 64, 0, ttype=2)  # port 2 bit 0
            for k, value in enumerate((1, 0, 1)):
                b.table("PATTERN", 8 * k + 1, value)
            b.reg("SA_PATTERN_CTRL", 1 | 1 << 9)
            b.reg("SA_PATTERN_RANGE", 100 | 3 << 16)
        configure_and_swap(b, setup)
        m, _, _ = run_model(b, extra=RESET_ONLY)
        self.assertEqual(errors(m), [])
        words = m.expected_words()
        for orbit in (1, 2):
            base = b.event_crossing(orbit, 0)
            span = range(base + 8, min(base + 8 + ORBIT, m.K))
            port1 = [c - 8 - base for c in span if words[c, 0] & 1 << 3]
            self.assertEqual(port1, [100, 102])
            self.assertTrue(all(words[c, 0] & 1 << 4 for c in span))
        # before the swap the aligner words of port 1 fire the item on every event
        early = b.event_crossing(0, 2000)
        self.assertTrue(m.inputs[early, 32])
        self.assertFalse(m.inputs[b.event_crossing(1, 101), 32])
        self.assertTrue(m.inputs[b.event_crossing(1, 102), 32])

    def test_pattern_loop_restarts_at_the_start_crossing(self):
        b = StandaloneBench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 32 * 3 + 5, 0)  # port 3 bit 5
            b.table("PATTERN", 8 * 0 + 3, 1 << 5)
            b.table("PATTERN", 8 * 1 + 3, 0)
            b.table("PATTERN", 8 * 2 + 3, 1 << 5)
            b.reg("SA_PATTERN_CTRL", 1 | 2 | 1 << 11)
            b.reg("SA_PATTERN_RANGE", 3560 | 3 << 16)
        configure_and_swap(b, setup)
        m, _, _ = run_model(b, extra=RESET_ONLY)
        self.assertEqual(errors(m), [])
        bit = 32 * 3 + 5
        first = b.event_crossing(1, 0)
        # the block starts idle and the generator first runs at crossing 3560
        fired = np.nonzero(m.inputs[first:first + ORBIT, bit])[0].tolist()
        self.assertEqual(fired, [3560, 3562, 3563])
        # entries 0, 1, 2 repeat across the orbit wrap and are cut short at 3560
        second = b.event_crossing(2, 0)
        fired = np.nonzero(m.inputs[second:second + ORBIT, bit])[0].tolist()
        expect = [x for x in range(3560) if (x + 4) % 3 != 1] + [3560, 3562, 3563]
        self.assertEqual(fired, expect)

    def test_slave_decision_lock_and_busy_out(self):
        B, N1, LOCK, N2 = self.B, self.N1, self.LOCK, self.N2
        l1a = {40: 1, LOCK + 6: 1 | 0x12 << 3, N2: 1 | 0x21 << 3, N2 + 100: 1 | 0x5A << 3,
               N2 + 200: 1 | 1 << 12}
        b = self.slave_bench(l1a)
        write_time = b.cycle(1, 5)  # the first host write: SA_CTRL, in force from its response
        changes = [(0, "x"), (1, 1), (T0 + 2, 0), (write_time + 1, 1), (lock_edge(N2), 0)]
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertEqual(m.lock, LOCK)
        self.assertEqual(int(m.x[N2]), B)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.mismatches, [])
        words = m.expected_words()
        self.assertEqual(l1a_crossings(m), [N2 + 8, N2 + 108, N2 + 208])
        self.assertEqual(words[N2 + 8, 5], 1 | 0x21 << 3 | 1 << 11)
        self.assertEqual(words[N2 + 108, 7], 1 | 0x5A << 3)
        self.assertEqual(words[N2 + 208, 0], 1 | 1 << 12)
        self.assertEqual(int(m.l1id_hist[N2 + 200, 0]), 1 << 24 | 1)
        self.assertEqual(int(m.sa_counts["dropped"].sum()), 2)
        self.assertEqual(int(m.l1a[:, 0].sum()), 3)

        # busy_out falls exactly one cycle after phase 2 of crossing N2 + 2
        late = changes[:-1] + [(lock_edge(N2) + 1, 0)]
        m, _, _ = run_model(b, extra=busy_out_lines(late))
        self.assertEqual(len(m.mismatches), 1)
        self.assertIn("busy_out cycles %d to %d: expected 0 seen 1"
                      % (lock_edge(N2), lock_edge(N2)), m.mismatches[0])
        early = changes[:-1] + [(lock_edge(N2) - 1, 0)]
        m, _, _ = run_model(b, extra=busy_out_lines(early))
        self.assertEqual(len(m.mismatches), 1)

        # the mode write before the crossing lock shows a cycle after its response
        for rise in (write_time, write_time + 2):
            shifted = changes[:3] + [(rise, 1)] + changes[4:]
            m, _, _ = run_model(b, extra=busy_out_lines(shifted))
            self.assertEqual(len(m.mismatches), 1)

    def test_slave_local_veto_counted_but_not_stopping(self):
        N2, LOCK = self.N2, self.LOCK
        m0 = LOCK + ORBIT + 300
        b = self.slave_bench({m0: 1, m0 + 2: 1 | 3 << 3})

        def setup(b):
            b.reg("PART_DEADTIME", 5, index=0)
            b.swap(1)
        setup(b)
        b.reg("LB_CMD", 2, at=b.cycle(LOCK + ORBIT + 20))
        changes = [(0, "x"), (1, 1), (T0 + 2, 0), (b.cycle(1, 5) + 1, 1),
                   (lock_edge(N2), 0), (decision_cycle(m0 + 1) + 2, 1),
                   (decision_cycle(m0 + 8) + 2, 0)]
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertEqual(errors(m), [])
        self.assertEqual(m.mismatches, [])
        self.assertEqual(l1a_crossings(m), [m0 + 8, m0 + 10])
        vetoed = np.nonzero(m.veto_src[:, 0, 2])[0].tolist()
        self.assertEqual(vetoed, list(range(m0 + 1, m0 + 8)))
        self.assertTrue(m.tav[m0 + 2].sum() == 0)  # no item fires
        self.assertEqual(m.blocks[1].start, LOCK + ORBIT)

    def test_missing_and_malformed_words(self):
        N2, B = self.N2, self.B
        bad_bcr = N2 + 400
        missing = N2 + ORBIT + 500
        l1a = {N2 + 300: 1 | 0x11 << 3, N2 + 320: 3 << 3 | 1 << 11, bad_bcr: 1 << 11,
               N2 + 450: 1, N2 + ORBIT + 550: 1, N2 + ORBIT + 10: 1}
        b = self.slave_bench(l1a, gaps=[missing], extra_words=[(N2 + 300, 0x0801)])
        late = b.event_crossing(0, 0) + 2 * ORBIT + 2000
        b.read(0xC0C, 0x50F, at=b.cycle(late, 3))
        b.read(0xC10, 2 << 16 | 1, at=b.cycle(late + 2, 3))
        b.read(0xC14, 2, at=b.cycle(late + 4, 3))
        changes = [(0, "x"), (1, 1), (T0 + 2, 0), (b.cycle(1, 5) + 1, 1),
                   (lock_edge(N2), 0), (lock_edge(bad_bcr), 1),
                   (lock_edge(N2 + ORBIT), 0), (lock_edge(missing), 1)]
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertEqual(errors(m), [])
        self.assertEqual(m.mismatches, [])
        self.assertEqual(l1a_crossings(m), [N2 + 308, N2 + ORBIT + 18])
        self.assertEqual(m.expected_words()[N2 + 308, 0], 1 | 0x11 << 3)
        self.assertEqual(int(m.sa_counts["missing"].sum()), 1)
        self.assertEqual(int(m.sa_counts["malformed"].sum()), 2)
        self.assertEqual(int(m.sa_counts["dropped"].sum()), 2)  # one after each loss
        self.assertEqual(m.cover.get("upstream_lock_lost"), 2)
        # the wrong BCR's pulse is an early orbit at crossing 400; the ignored word makes none
        self.assertEqual(m.cover.get("early_orbits"), 1)

        b.read(0xC14, 3, at=b.cycle(late + 6, 3))
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertTrue(any("SA_UP_DROPPED" in e for e in errors(m)))

    def test_threshold_busy_and_lost_records(self):
        b = StandaloneBench(orbits=2)
        first = b.crossings - 36
        for k in range(first - 1, first + 16):
            b.word(k, 0, 1)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("RO_CTRL", 1 << 4)
            b.reg("SA_BUSY_THRESH", 2)
        configure_and_swap(b, setup)
        rise = T0 + 10 * (first + 14 + 3) + 4  # counted from phase 3, busy_out a cycle later
        changes = [(0, "x"), (1, 1), (T0 + 2, 0), (rise, 1)]
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertEqual(errors(m), [])
        self.assertEqual(m.mismatches, [])
        s = m.periphery.state
        self.assertEqual(len(s.kept), 16)
        self.assertEqual([r.k for r in s.drops], [first + 16])
        self.assertEqual(len(m.status_sets[gm.ST_READOUT_OVERFLOW]), 1)
        # with the reset thresholds the first queued record raises busy_out
        b.reg("SA_BUSY_THRESH", 0x5010)
        rise = T0 + 10 * (first + 3) + 4
        m, _, _ = run_model(b, extra=busy_out_lines([(0, "x"), (1, 1), (T0 + 2, 0), (rise, 1)]))
        self.assertEqual(m.mismatches, [])

    def test_used_slots_count_shared_crossings_once(self):
        b = StandaloneBench(orbits=2)
        first = b.crossings - 36
        for k in (first, first + 1, first + 20):
            b.word(k - 1, 0, 1)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("RO_CTRL", 2 | 1 << 4)
            b.reg("SA_BUSY_THRESH", 75 << 8)
        configure_and_swap(b, setup)
        read_at = b.cycle(first + 25, 5)
        b.read(0x884, 3 | 11 << 8, at=read_at)
        rise = T0 + 10 * (first + 1 + 3) + 4  # six slots held once the second record counts
        changes = [(0, "x"), (1, 1), (T0 + 2, 0), (rise, 1)]
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertEqual(errors(m), [])
        self.assertEqual(m.mismatches, [])
        self.assertEqual(len(m.periphery.state.kept), 3)

        # the span from the oldest window to the newest is not what is counted
        b.lines[-1] = "RD %d %d %05x %08x %d" % (read_at - 3, read_at, 0x884, 3 | 25 << 8, 0)
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertTrue(any("RO_STATUS" in e for e in errors(m)))

    def test_calibration_on_an_absent_partition(self):
        b = StandaloneBench(orbits=3)

        def setup(b):
            b.simple_item(0, 0, 390, 0)
            b.simple_item(1, 1, 391, 0)
            b.all_bunch_groups(lambda n: 1 | (1 << 15 if n in (1000, 1001) else 0))
            b.reg("CAL_CTRL", 15 | 1 << 8)
            b.reg("CAL_TURN", 1)
            b.reg("CAL_ENABLE", 1 << 2 | 1 << 5)
            b.reg("PORT_PARTITION", 1 << 4, index=0)
        configure_and_swap(b, setup, bunch_groups=False)
        base = b.event_crossing(1, 990)
        b.cal(b.cycle(base, 4), 5 << 6 | 3 << 15)
        m, _, _ = run_model(b, extra=RESET_ONLY)
        self.assertEqual(errors(m), [])
        # requester 2 sits on partition 1, which the build does not have
        first, second = b.event_crossing(1, 1000), b.event_crossing(1, 1001)
        self.assertEqual(m.cal_type[first, 2], 5)
        self.assertEqual(m.cal_type[second, 5], 3)
        self.assertEqual(m.expected_words()[first + 8, 2] >> 13, 5)
        self.assertEqual(np.nonzero(m.inputs[:, 390])[0].tolist(), [second])
        self.assertFalse(m.inputs[:, 391:394].any())
        self.assertEqual(np.nonzero(m.tbp[:, 0])[0].tolist(), [second])
        self.assertFalse(m.tbp[:, 1].any())

    def test_busy_out_follows_a_mode_change_from_phase_2(self):
        b = StandaloneBench(orbits=3)
        b.host_time = b.cycle(b.event_crossing(0, 100))
        b.reg("SA_CTRL", 1)
        b.swap()
        b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(1, 20)))
        m, _, _ = run_model(b, extra=RESET_ONLY)
        first = m.blocks[1].start
        self.assertFalse(m.slave_at[first - 1])
        self.assertTrue(m.slave_at[first])
        # no upstream words, so slave mode is never locked
        rise = T0 + 10 * first + 3
        for shift, count in ((0, 0), (-1, 1), (1, 1)):
            lines = RESET_ONLY + busy_out_lines([(rise + shift, 1)])
            m, _, _ = run_model(b, extra=lines)
            self.assertEqual(len(m.mismatches), count)

    def test_threshold_write_shows_a_cycle_after_its_response(self):
        b = StandaloneBench(orbits=2)
        first = b.crossings - 300
        b.word(first - 1, 0, 1)

        def setup(b):
            b.simple_item(0, 0, 0, 0)
            b.reg("RO_CTRL", 1 << 4)
        configure_and_swap(b, setup)
        written = b.reg("SA_BUSY_THRESH", 0, at=b.cycle(first + 20, 5))
        m, _, _ = run_model(b, extra=RESET_ONLY)
        self.assertEqual(len(m.periphery.state.kept), 1)
        start, level, _ = m.bo_expected[0]
        rise = T0 + 10 * (first + 3) + 4
        self.assertEqual(level[rise - 1 - start], 0)
        self.assertTrue(level[rise - start:written + 1 - start].all())
        # no slot threshold, so the record that waits past 80 crossings raises nothing
        self.assertFalse(level[written + 1 - start:].any())

    def test_busy_out_through_a_core_reset(self):
        b = StandaloneBench(orbits=1)
        low = T0 + 10 * 2000 + 3
        b.lines += ["RST %d 0" % low, "RST %d 1" % (low + 20)]
        relock = T0 + 10 * 2003
        changes = [(0, "x"), (1, 1), (T0 + 2, 0), (low + 1, 1), (relock + 2, 0)]
        m, _, _ = run_model(b, extra=busy_out_lines(changes))
        self.assertEqual(m.mismatches, [])
        m, _, _ = run_model(b, extra=busy_out_lines(changes[:-1] + [(relock + 1, 0)]))
        self.assertEqual(len(m.mismatches), 1)


# HOT-ITEM RULE
import gctp_hot as gh  # noqa: E402

SMALL = rm.CENTRAL_PNR
EMPTY = range(100, 200)  # crossings of the empty group (group 1), outside group 0


class SmallBench(Bench):
    """The central core at the layout size: a 256-crossing orbit and 64 items."""

    sizes = SMALL

    def head_lines(self):
        return ["BUILD central_pnr"]


def hot_ctrl(enable=1, group=1, shift=2, window=0):
    return enable | group << 4 | shift << 8 | window << 12


def hot_bench(orbits, items, ctrl, thresholds, extra=None, word_of=None):
    """Items (item, input bit, prescale, deterministic) in group 0, the empty group 1 on EMPTY.
    The set-up takes more than an orbit at this size, so the bench notes in `block1` the orbit
    at which the swap opens block 1, and releases block 0 in it."""
    b = SmallBench(orbits=orbits)
    b.all_bunch_groups(word_of or (lambda n: 2 if n in EMPTY else 1))
    for n, (item, bit, prescale, det) in enumerate(items):
        b.simple_item(item, n, bit, 0, prescale=prescale, det=det)
    for lane in range(SMALL.lanes):
        b.reg("PS_SEED", 1000 + lane, index=lane)
    b.reg("HOT_CTRL", ctrl)
    for item, value in thresholds.items():
        b.table("HOT_THRESH", item, value)
    if extra:
        extra(b)
    b.swap()
    k = (b.host_time - T0) // 10 - b.lock_crossing()
    b.block1 = k // b.orbit + (1 if k % b.orbit < b.orbit - 10 else 2)
    b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(b.block1, 20)))
    return b


def fire(b, orbit, numbers, bits):
    for n in numbers:
        k = b.event_crossing(orbit, n)
        old = b.words.get((k, 0), (0, 3, 0, 0))[0]
        b.word(k, 0, old | bits)


def commit_cycle(b, window_orbit):
    """Phase 0 of crossing c + 2, c the first event after the orbit following a 1-orbit window."""
    return b.cycle(b.event_crossing(window_orbit + 2, 2))


def close_in(b, orbit):
    b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(orbit, 40)))


class HotRuleTests(unittest.TestCase):
    def test_raise_of_the_prescale_and_cut(self):
        q, c = gh.raised([0, 100, 256, 384, 3 << 24, (1 << 17) - 1, 1 << 17], 15)
        self.assertEqual(q.tolist(), [0, 1 << 23, 1 << 23, 384 << 15, (1 << 32) - 1,
                                      (1 << 32) - (1 << 15), (1 << 32) - 1])
        self.assertEqual(c.tolist(), [0, 512, 512, ((1 << 32) // 384) >> 15, 1, 1, 1])
        for value, shift in ((100, 1), (384, 3), (1000, 7), (65535, 15)):
            q, c = gh.raised([value], shift)
            self.assertEqual(int(c[0]), (1 << 32) // int(q[0]))
        self.assertEqual(gh.settings(0x0000)[2], 1)  # a shift of 0 acts as 1
        self.assertEqual(gh.settings(hot_ctrl(1, 3, 15, 9)), (1, 3, 15, 9))

    def trip_bench(self, clear_after=None):
        """Item 5 fires 50 times in the empty group of the window W (the first orbit of block 1)
        and trips at 50; item 6 fires 49 times and does not. Items 7 (Q = 0), 8 (Q = 100) and 9
        (random, P = 2) trip too. Block 2 starts three orbits after W."""
        items = [(5, 0, 256, 1), (6, 1, 256, 1), (7, 2, 0, 1), (8, 3, 100, 1), (9, 4, 512, 0)]
        thresholds = {5: 50, 6: 50, 7: 1, 8: 1, 9: 1}
        b = hot_bench(10, items, hot_ctrl(shift=2), thresholds)
        w = b.block1
        fire(b, w, range(100, 150), 1 | 4 | 8 | 16)
        fire(b, w, range(100, 149), 2)
        fire(b, w + 3, range(20, 40), 1 | 2 | 4 | 8 | 16)
        close_in(b, w + 2)
        if clear_after is not None:
            b.write(SMALL.reg_addr("HOT_FLAG", 0), 1 << 5, at=commit_cycle(b, w) + clear_after)
        return b

    def test_trip_commit_and_raise(self):
        b = self.trip_bench()
        w = b.block1
        tc = commit_cycle(b, w)
        tripped = 1 << 5 | 1 << 7 | 1 << 8 | 1 << 9
        flag = SMALL.reg_addr("HOT_FLAG", 0)
        mask = SMALL.reg_addr("HOT_MASK", 0)
        b.read(flag, 0, at=tc - 4)
        b.read(flag, tripped, at=tc + 4)
        b.read(mask, 0, at=b.cycle(b.event_crossing(w + 3, 1)))
        b.read(mask, tripped, at=b.cycle(b.event_crossing(w + 3, 10)))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.cover["hot_trips"], 4)
        self.assertEqual(m.hot.block_masks, [0, 0, tripped])
        self.assertEqual(m.hot.flag_values[m.hot.flag_times.index(tc)], tripped)
        self.assertEqual(gm.Model._state_at(m.status_timelines[gm.ST_HOT_ITEM], tc), 0)
        self.assertEqual(gm.Model._state_at(m.status_timelines[gm.ST_HOT_ITEM], tc + 1), 1)
        block2 = np.arange(b.event_crossing(w + 3, 0), b.event_crossing(w + 4, 0))
        self.assertEqual(m.blocks[2].start, block2[0])
        taps = m.tap[block2].sum(axis=0)
        # Q' = 1,024 for items 5 and 8 (Q < 256 acts as 256): 5 of 20; item 7 stays off
        self.assertEqual(taps[5], 5)
        self.assertEqual(taps[8], 5)
        self.assertEqual(taps[7], 0)
        self.assertEqual(taps[6], 20)
        # item 9, random at P = 2, raised: cut 2^21 instead of 2^23, drawn from lane 1, slot 1
        y = 1001
        accept = {}
        for e in range(m.blocks[1].start, block2[-1] + 1):
            for slot in range(8):
                y = gm.xorshift(y)
                if slot == 1:
                    accept[e] = (y >> 8) < (1 << 21 if e >= block2[0] else 1 << 23)
        expect = [e - block2[0] for e in block2 if m.tbp[e, 9] and accept[e]]
        self.assertEqual(np.nonzero(m.tap[block2, 9])[0].tolist(), expect)
        # a read that disagrees is reported
        b.read(flag, 0, at=tc + 40)
        m, _, _ = run_model(b)
        self.assertEqual(len(errors(m)), 1, errors(m))

    def test_commit_meets_clear(self):
        for shift, raised_expected in ((0, True), (-1, True), (1, False)):
            b = self.trip_bench(clear_after=shift)
            m, _, _ = run_model(b)
            self.assertEqual(errors(m), [])
            self.assertEqual(bool(m.hot.block_masks[2] >> 5 & 1), raised_expected, shift)
            self.assertEqual(m.cover.get("hot_commit_meets_clear", 0), int(shift == 0))
            taps = m.tap[m.blocks[2].start:m.blocks[2].start + b.orbit, 5].sum()
            self.assertEqual(taps, 5 if raised_expected else 20)

    def drop_bench(self, window=0, relock=False):
        b = hot_bench(9, [(5, 0, 256, 1)], hot_ctrl(window=window), {5: 10},
                      extra=(lambda b: b.reg("TIM_CTRL", 1)) if relock else None)
        for orbit in range(b.block1, 9):
            fire(b, orbit, range(100, 120), 1)
        return b

    def test_orbit_errors_drop_the_window(self):
        b = self.drop_bench()
        w = b.block1
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual([t for t, _ in m.hot.commits], [commit_cycle(b, n) for n in range(w, 7)])
        # an early pulse in orbit w + 1 drops the windows of orbits w (in F) and w + 1
        b = self.drop_bench()
        b.extra_pulse.add(b.event_crossing(w + 1, 130))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual([t for t, _ in m.hot.commits],
                         [commit_cycle(b, n) for n in range(w + 2, 7)])
        self.assertEqual(m.cover["hot_dropped_early"], 2)
        # a missing pulse at crossing 0 of orbit w + 2 drops the windows of orbits w + 1 and w + 2
        b = self.drop_bench()
        b.missing_pulse.add(b.event_crossing(w + 2, 0))
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual([t for t, _ in m.hot.commits],
                         [commit_cycle(b, n) for n in [w] + list(range(w + 3, 7))])
        self.assertEqual(m.cover["hot_dropped_missing"], 2)

    def test_relock_inside_a_window_drops_it(self):
        # 2-orbit windows start at even orbits; a re-lock 100 crossings early starts the second
        # orbit of a window, and the window and the one it then runs into are dropped.
        b = self.drop_bench(window=1, relock=True)
        w = b.block1 + b.block1 % 2
        relock = b.event_crossing(w + 1, 0) - 100
        for k in range(relock, b.crossings, b.orbit):
            b.extra_pulse.add(k)
            b.missing_pulse.add(k + 100)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        self.assertEqual(m.cover["relocks"], 1)
        self.assertEqual(m.cover["hot_dropped_relock"], 1)
        self.assertEqual([t for t, _ in m.hot.commits],
                         [b.cycle(b.event_crossing(n, 2) - 100) for n in (w + 5, w + 7)])

    def test_new_menu_clears_flags_and_drops_windows(self):
        b = hot_bench(10, [(5, 0, 256, 1)], hot_ctrl(), {5: 10})
        w = b.block1
        for orbit in range(w, 9):
            fire(b, orbit, range(100, 120), 1)
        # the same item again in the other bank, so it stays noisy after the swap
        b.host_time = b.cycle(b.event_crossing(w + 1, 10))
        b.simple_item(5, 0, 0, 0, prescale=256, det=1)
        b.reg("LB_ARM", 1 << rm.GRP_ITEM, at=b.cycle(b.event_crossing(w + 2, 60)))
        close_in(b, w + 2)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        c0 = b.event_crossing(w + 3, 0)
        self.assertEqual(m.blocks[2].start, c0)
        self.assertTrue(m.blocks[2].menu)
        self.assertEqual(m.hot.block_masks[2], 0)
        # W commits; W + 1 is due at c0 + 2 and dropped, W + 2 ended before c0
        self.assertEqual([t for t, _ in m.hot.commits],
                         [commit_cycle(b, n) for n in [w] + list(range(w + 3, 8))])
        changes = [(t, v) for t, v in zip(m.hot.flag_times, m.hot.flag_values)]
        changes = [c for n, c in enumerate(changes) if n == 0 or c[1] != changes[n - 1][1]]
        self.assertEqual(changes[:4], [(m.seg.start, 0), (commit_cycle(b, w), 1 << 5),
                                       (b.cycle(c0 + 2), 0), (commit_cycle(b, w + 3), 1 << 5)])
        self.assertEqual(m.cover["hot_menu_clears_with_flags"], 1)
        self.assertEqual(m.cover["hot_dropped_menu"], 2)

    def test_threshold_65535_trips_and_the_count_saturates(self):
        # 2^8 orbits of 256 events: windows start at orbits 0 and 256, and the first one holds
        # the menu swap, so the window of orbits 256 to 511 is the first judged.
        b = hot_bench(514, [(5, 0, 256, 1), (6, 1, 256, 1)], hot_ctrl(window=8),
                      {5: 65535, 6: 65535}, word_of=lambda n: 3)
        first = b.event_crossing(256, 0)
        for k in range(first, b.event_crossing(512, 0)):
            b.word(k, 0, 1 if k in (first + 7, first + 300) else 3)
        m, _, _ = run_model(b)
        self.assertEqual(errors(m), [])
        # item 5 counts 65,536 events and stops at 65,535; item 6 misses two and reaches 65,534
        self.assertEqual([t for t, _ in m.hot.commits], [b.cycle(b.event_crossing(513, 2))])
        self.assertEqual(m.hot.commits[0][1], 1 << 5)
        self.assertEqual(m.cover["hot_counts_saturated"], 1)
        self.assertEqual(m.cover["hot_trips_threshold_max"], 1)


# PER-BUNCH TAV COUNTS
import gctp_tav  # noqa: E402

ITEMS = rm.CENTRAL.items
TAV_BINS = ITEMS * ORBIT


def tav_addr(pair, crossing):
    return 0x1000000 + 8 * (4096 * pair + crossing)


def tav_dump(at, bins, count=None):
    """A backdoor dump of the closed set as the testbench writes it: the nonzero bins, then the
    number of lines."""
    lines = ["TVD %d %d %d %x" % (at, item, crossing, value)
             for (item, crossing), value in sorted(bins.items())]
    return lines + ["TVE %d %d" % (at, len(lines) if count is None else count)]


def fire_at(b, orbit, numbers, bit=1):
    """Input bits on the events numbered `numbers` in `orbit`: a word is presented one crossing
    after it arrives."""
    for n in numbers:
        k = b.event_crossing(orbit, n) - 1
        old = b.words.get((k, 0), (0, 3, 0, 0))[0]
        b.word(k, 0, old | bit)


def two_items(setup_extra=None):
    """Items 5 (input 0) and 6 (input 1) of partition 0, blocks 1 and 2 starting at orbits 1 and 2,
    block 0 released in orbit 1."""
    b = Bench(orbits=3)

    def setup(b):
        b.simple_item(5, 3, 0, 0)
        b.simple_item(6, 4, 1, 0)
        if setup_extra:
            setup_extra(b)
    configure_and_swap(b, setup)
    b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(1, 1000)))
    return b


class BunchTavTests(unittest.TestCase):
    def test_map_of_the_region(self):
        self.assertEqual(gm.mon_decode(tav_addr(0, 0), ORBIT), ("tav", 0, 0))
        self.assertEqual(gm.mon_decode(tav_addr(511, ORBIT - 1) + 7, ORBIT),
                         ("tav", 511, ORBIT - 1))
        self.assertIsNone(gm.mon_decode(tav_addr(3, ORBIT), ORBIT))
        self.assertIsNone(gm.mon_decode(tav_addr(3, 4095), ORBIT))
        self.assertEqual(gm.mon_decode(tav_addr(127, 5), ORBIT, 256), ("tav", 127, 5))
        self.assertIsNone(gm.mon_decode(tav_addr(128, 5), ORBIT, 256))
        self.assertIsNone(gm.mon_decode(0x0FFFFF8, ORBIT))
        # bit 24 is part of the address, bit 25 is not
        self.assertEqual(gm.mon_decode(0x2000000 + 8 * 5, ORBIT), ("closed", 5))
        self.assertEqual(gctp_tav.tav_fields(0x1FFFFF8), (511, 4095))
        self.assertIsNone(gctp_tav.tav_fields(0x0FFFFF8))

    def test_small_block_with_known_tavs(self):
        # block 1 is orbit 1: item 5 fires on events 100, 101 and 3000, item 6 on 100 and 2000;
        # event 100 of orbits 0 and 2 fires both, outside block 1
        b = two_items()
        for orbit in (0, 1, 2):
            fire_at(b, orbit, [100], 3)
        fire_at(b, 1, [101, 3000], 1)
        fire_at(b, 1, [2000], 2)
        k2 = b.event_crossing(2, 0)
        mine = {(5, 100): 1, (5, 101): 1, (5, 3000): 1, (6, 100): 1, (6, 2000): 1}
        at = b.cycle(k2 + 300)
        m = Monitor()
        m.read(at, tav_addr(2, 100), [(0, 1 << 32), (0, 1 << 32), (0, 0)])
        m.read(at + 10, tav_addr(3, 2000), [(0, 1)])
        m.read(at + 20, tav_addr(2, 3000), [(0, 1 << 32)])
        m.read(at + 30, tav_addr(2, 200), [(0, 0)])  # no TAV of any item at crossing 200
        m.read(at + 40, tav_addr(3, 100), [(0, 1)])
        model, _, _ = run_model(b, extra=m.lines + tav_dump(at + 100, mine))
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        expected = gctp_tav.ExpectedSet(model, 1)
        self.assertEqual(expected.items.tolist(), [5, 6])
        self.assertEqual({(int(expected.items[r]), int(x)): int(expected.bins[r, x])
                          for r, x in zip(*np.nonzero(expected.bins))}, mine)
        self.assertEqual(model.cover["mon_tav_beats"], 7)
        self.assertEqual(model.cover["tav_port_bins"], 14)
        self.assertEqual(model.cover["tav_quiet_row_zero_bins"], 4)  # crossings 102 and 200
        self.assertEqual(model.cover["tav_sets_dumped"], 1)
        self.assertEqual(model.cover["tav_item_sums"], ITEMS)
        self.assertEqual(model.bunch_tav.dump_bins, TAV_BINS)
        self.assertEqual(model.bunch_tav.port_bins, 14)

        # a wrong beat, a count moved to the next crossing, and a stray count
        m = Monitor()
        m.read(at, tav_addr(2, 100), [(0, 2 << 32)])
        moved = dict(mine)
        del moved[(5, 3000)]
        moved[(5, 3001)] = 1
        stray = dict(mine)
        stray[(7, 5)] = 1
        model, _, _ = run_model(b, extra=m.lines + tav_dump(at + 100, moved)
                                + tav_dump(at + 200, stray))
        self.assertEqual(errors(model), [])
        self.assertEqual(len(model.mismatches), 5, model.mismatches)
        self.assertEqual(len([t for t in model.mismatches if "sum" in t]), 1)
        self.assertEqual(model.bunch_tav.mismatch_count, 5)

    def test_sum_check_takes_the_counter_read(self):
        # item 5 fires on every event of block 1 (orbit 1); whole-pair reads of items 4 and 5
        b = counting_bench()
        k2 = b.event_crossing(2, 0)
        at = b.cycle(k2 + 300)
        m = Monitor()
        for first in range(0, ORBIT, 256):
            beats = min(256, ORBIT - first)
            m.read(at + 300 * (first // 256), tav_addr(2, first), [(0, 1 << 32)] * beats)
        m.read(at - 50, 8 * (2048 + 5), [(0, ORBIT)])
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        self.assertEqual(model.cover["tav_item_sums"], 2)
        self.assertEqual(model.bunch_tav.port_bins, 2 * ORBIT)
        m.lines[-2:] = []
        m.read(at - 50, 8 * (2048 + 5), [(0, ORBIT + 1)])
        model, _, _ = run_model(b, extra=m.lines)
        # the counter itself, and the sum of the bins against the counter read
        self.assertEqual(len(model.mismatches), 2, model.mismatches)
        self.assertIn("TAV counter read is %d" % (ORBIT + 1), model.mismatches[-1])

    def test_relock_that_repeats_a_crossing_number(self):
        # Item 5 fires on every event from block 1 on. The pulse of orbit 2 comes again one
        # crossing later and re-locks at once, so crossing number 0 occurs twice in a row. Block 1
        # holds orbit 1, the crossing numbered 0 before the re-lock and the whole re-locked orbit.
        b = Bench(orbits=4)
        for k in range(b.crossings):
            b.word(k, 0, 1)

        def setup(b):
            b.simple_item(5, 3, 0, 0)
        configure_and_swap(b, setup)
        b.reg("TIM_CTRL", 1, at=b.cycle(b.event_crossing(1, 500)))
        relock = b.event_crossing(2, 1)
        b.extra_pulse.add(relock)
        b.missing_pulse.add(b.event_crossing(3, 0))
        b.extra_pulse.add(b.event_crossing(3, 1))
        b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(2, 1000)))
        at = b.cycle(b.event_crossing(3, 400))
        m = Monitor()
        m.read(at, tav_addr(2, 0), [(0, 3 << 32), (0, 2 << 32)])
        m.read(at + 10, tav_addr(2, ORBIT - 1), [(0, 2 << 32)])
        mine = {(5, n): 2 for n in range(ORBIT)}
        mine[(5, 0)] = 3
        model, _, _ = run_model(b, extra=m.lines + tav_dump(at + 100, mine))
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        self.assertEqual(model.x[relock - 1], 0)
        self.assertEqual(model.x[relock], 0)
        self.assertEqual([blk.start for blk in model.blocks][1:],
                         [b.event_crossing(1, 0), b.event_crossing(3, 1)])
        self.assertEqual(int(model._block_vector(1)[2048 + 5]), 2 * ORBIT + 1)
        self.assertEqual(model.cover["tav_sets_dumped"], 1)
        mine[(5, 0)] = 2  # the repeated crossing counted once
        model, _, _ = run_model(b, extra=tav_dump(at + 100, mine))
        self.assertEqual(len(model.mismatches), 2, model.mismatches)

    def test_block_change_with_tavs_on_first_and_last_events(self):
        # Item 5 fires on events 0 and ORBIT-1 of every orbit. Blocks 1 and 2 are orbits 1 and 2,
        # so each closed set holds exactly its own first and last events.
        b = Bench(orbits=4)
        for orbit in range(4):
            fire_at(b, orbit, [0, ORBIT - 1] if orbit else [ORBIT - 1])

        def setup(b):
            b.simple_item(5, 3, 0, 0)
        configure_and_swap(b, setup)
        b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(1, 1000)))
        b.reg("LB_CMD", 2, at=b.cycle(b.event_crossing(2, 300)))
        b.reg("LB_CMD", 1, at=b.cycle(b.event_crossing(2, 1000)))
        mine = {(5, 0): 1, (5, ORBIT - 1): 1}
        first = b.cycle(b.event_crossing(2, 260))
        second = b.cycle(b.event_crossing(3, 260))
        m = Monitor()
        for at in (first, second):
            m.read(at, tav_addr(2, ORBIT - 1), [(0, 1 << 32)])
            m.read(at + 10, tav_addr(2, 0), [(0, 1 << 32), (0, 0)])
        lines = m.lines + tav_dump(first + 100, mine) + tav_dump(second + 100, mine)
        model, _, _ = run_model(b, extra=lines)
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        self.assertEqual(model.cover["tav_sets_dumped"], 2)
        self.assertEqual([int(model._block_vector(n)[2048 + 5]) for n in (1, 2)], [2, 2])
        # the first event of block 2 counted in block 1, and the last of block 1 in block 2
        shifted = {(5, 0): 2}
        late = {(5, 0): 1}
        model, _, _ = run_model(b, extra=tav_dump(first + 100, shifted)
                                + tav_dump(second + 100, late))
        self.assertEqual(errors(model), [])
        # two bins of each block, and the sum of block 2
        self.assertEqual(len(model.mismatches), 4, model.mismatches)

    def test_reads_and_dumps_at_the_changeover(self):
        b = counting_bench()
        k1 = b.event_crossing(1, 0)
        k2 = b.event_crossing(2, 0)
        m = Monitor()
        m.read(b.cycle(k1 + 300), tav_addr(2, 7), [(0, 0)])  # block 0 had no TAV
        m.read(b.cycle(k2 - 50), tav_addr(2, 7), [(0, 0)])  # still block 0
        m.read(b.cycle(k2) - 12, tav_addr(2, 7), [(0, 0)])  # either side of the clear
        m.read(b.cycle(k2) - 8, tav_addr(2, 7), [(2, 0)])
        m.read(b.cycle(k2 + 2), tav_addr(2, 7), [(2, 0)])  # cleared, drain running
        m.read(b.cycle(k2 + 300), tav_addr(2, 7), [(0, 1 << 32)])  # block 1
        lines = m.lines + tav_dump(b.cycle(k2 + 1), {})  # closed_ready 0, the set of block 0
        lines += tav_dump(b.cycle(k2 + 3) + 2, {(5, n): 1 for n in range(ORBIT)})  # block 1
        model, _, _ = run_model(b, extra=lines)
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        self.assertEqual(model.cover["tav_slverr_not_ready"], 2)
        self.assertEqual(model.cover["tav_sets_dumped"], 2)

        m = Monitor()
        m.read(b.cycle(k1 + 300), tav_addr(2, 7), [(2, 0)])  # ready for sure
        m.read(b.cycle(k2 - 50), tav_addr(2, 7), [(0, 1 << 32)])  # block 1 before its close
        m.read(b.cycle(k2 + 2), tav_addr(2, 7), [(0, 1 << 32)])  # OKAY while not ready
        m.read(b.cycle(k2 + 300), tav_addr(2, 7), [(0, 0)])  # block 0 after the change-over
        lines = m.lines + tav_dump(b.cycle(k1 - 100), {})  # nothing closed yet
        lines += tav_dump(b.cycle(k2 + 3) + 1, {})  # the last writes of block 1 may be pending
        lines += tav_dump(b.cycle(k2 + 300), {(5, 1): 1}, count=2)
        model, _, _ = run_model(b, extra=lines)
        self.assertEqual(len(model.mismatches), 3 + ORBIT, model.mismatches[:5])
        self.assertEqual(len(errors(model)), 4, errors(model))

    def test_goals_hold_for_logs_of_the_wide_address(self):
        b = Bench(orbits=2)
        b.lines.append("MARK %d scenario tav_port" % T0)
        m, stim, out = run_model(b)
        words = ["TW %d %0128x" % (cycle, value) for cycle, value in expected_log(m)]
        at = b.cycle(b.event_crossing(1, 300))
        for digits, failed in ((6, False), (7, True)):
            with open(out, "w") as f:
                f.write("\n".join(["Q 0 0"] + words + [
                    "MAR %d 5 %0*x 0 3 1" % (at, digits, 8),
                    "MRB %d %d %0*x 2 %016x" % (at + 2, at + 2, digits, 8, 0)]) + "\n")
            report = io.StringIO()
            with contextlib.redirect_stdout(report):
                status = gm.main([stim, out])
            self.assertEqual(status, int(failed), report.getvalue())
            self.assertIn("per-bunch TAV bins compared: 0 by port, 0 by dump (0 dumps), 0 item "
                          "sums checked, 0 mismatches", report.getvalue())
        self.assertIn("cover point tav_unmapped_beats reached 0, needs 1", report.getvalue())

    def test_bursts_across_the_ends_of_the_region(self):
        b = counting_bench()
        at = b.cycle(b.event_crossing(2, 300))
        m = Monitor()
        # from the unmapped crossings of pair 2 into pair 3, then into unmapped pairs at the top
        m.read(at, tav_addr(2, 4094), [(2, 0), (2, 0), (0, 0), (0, 0)])
        m.read(at + 10, tav_addr(2, ORBIT - 1), [(0, 1 << 32), (2, 0)])
        m.read(at + 20, 0x0FFFFF8, [(2, 0), (0, 0)])  # below the region into it
        # past bit 24 to counter 0, beat addresses formed modulo 2^25
        m.lines += ["MAR %d 5 1fffff8 1 3 1" % (at + 30),
                    "MRB %d %d 1fffff8 2 %016x" % (at + 32, at + 32, 0),
                    "MRB %d %d 0000000 0 %016x" % (at + 33, at + 33, 0)]
        model, _, _ = run_model(b, extra=m.lines)
        self.assertEqual(errors(model), [])
        self.assertEqual(model.mismatches, [])
        self.assertEqual(model.cover["tav_bursts_into_next_pair"], 1)
        self.assertEqual(model.cover["tav_unmapped_beats"], 4)
        self.assertEqual(model.cover["tav_unmapped_crossing_beats"], 4)
        self.assertEqual(model.cover["mon_tav_beats"], 4)

if __name__ == "__main__":
    outcome = unittest.main(exit=False).result
    # unittest calls a run of no test a success, as under a profiler, which finds no test here.
    passed = outcome.wasSuccessful() and outcome.testsRun > 0
    if passed:
        print("TEST PASSED")
    elif outcome.testsRun == 0:
        print("no test ran", file=sys.stderr)
    sys.exit(0 if passed else 1)
