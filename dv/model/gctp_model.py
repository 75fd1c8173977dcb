#!/usr/bin/env python3
import argparse
import bisect
import json
import sys
from operator import itemgetter

import numpy as np

import gctp_hot
import gctp_periphery
import gctp_tav
import regmap as rm

PHASES = 10
LATENCY = 8
HOLD_BEFORE = 4
HOLD_LAST = 5
DECIDE_BEFORE = 3
SEED_ZERO_FIX = 0x6B8B4567
M32 = 0xFFFFFFFF
TABLE_SLACK = 6  # cycles allowed on top of two crossings for a table access
ACCESS_LIMIT = 2 * PHASES + TABLE_SLACK
REG_WRITE_START = 3  # a register write takes effect three cycles after it starts
STATUS_LAG = 3  # crossings from an event to the latest cycle its STATUS bit may be set
LOCK_PHASE = 2  # phase of crossing n + 2 from which the upstream lock follows the word of n
MODE_PHASE = 2  # phase of crossing c from which the mode of c is in force
ALIGN_LEAD = 2  # crossings before the event its aligner error may already be flagged
IRQ_LAG = 3  # cycles from a STATUS or IRQ_MASK change to irq
RESET_SETTLE = 5

# STATUS bits
STATUS_BITS = 11
ST_PHASE_ERROR = 0
ST_EARLY_ORBIT = 1
ST_MISSING_ORBIT = 2
ST_RELOCK = 3
ST_ALIGN_ERROR = 4
ST_BLOCK_CLOSED = 5
ST_BOUNDARY_WAITING = 6
ST_READOUT_OVERFLOW = 7
ST_FREQ_DONE = 8  # the frequency meter is not modelled, so this bit is never checked
ST_CLOSED_READY = 9
ST_HOT_ITEM = gctp_hot.ST_HOT_ITEM
UNKNOWN = 2
CHUNK = 2048

# COUNTERS AND MONITORING PORT
COUNTERS = 3568
CHANNELS = rm.HIST_CHANNELS
DRAIN_START = 3  # crossings from the first event of a block to the changeover of the sets
DRAIN_LIMIT = 240  # crossings from the changeover to the end of the drain, at most
OPEN_READ_LATENCY = 4  # cycles of the port itself on top of the one crossing an open read may wait
RECORD_QUEUE = 16
MON_CLOSED = 0x000000
MON_OPEN = 0x010000
MON_RECORD = 0x020000
MON_MASK = 0x030000
MON_HIST = 0x100000
MON_PACKED = 0x200000
MON_TAV = gctp_tav.MON_TAV
MON_ADDR_MASK = gctp_tav.ADDR_MASK
SLVERR = 2
RECORD_EMPTY = 1 << 63
FACTOR_EXACT = 1e-9  # both sides compute in double precision, in a different order


class ModelError(Exception):
    pass


def xorshift(y):
    y ^= (y << 13) & M32
    y ^= y >> 17
    y ^= (y << 5) & M32
    return y


def xorshift_np(y):
    y ^= y << np.uint32(13)
    y ^= y >> np.uint32(17)
    y ^= y << np.uint32(5)
    return y


JUMPS = {}


def xorshift_jump(steps):
    """Columns of the xorshift map applied `steps` times, one per state bit."""
    if steps not in JUMPS:
        cols = (np.uint32(1) << np.arange(32, dtype=np.uint32)).astype(np.uint32)
        for _ in range(steps):
            cols = xorshift_np(cols.copy())
        cols.flags.writeable = False
        JUMPS[steps] = cols
    return JUMPS[steps]


def apply_columns(cols, states):
    shape = (32,) + (1,) * states.ndim
    bits = (states[None] >> np.arange(32, dtype=np.uint32).reshape(shape)) & np.uint32(1)
    terms = np.where(bits != 0, cols.reshape(shape), np.uint32(0))
    return np.bitwise_xor.reduce(terms, axis=0).astype(states.dtype)


def xorshift_sequence(seeds, count, stride=128):
    """States after steps 1 to count from each seed: array [count, len(seeds)]."""
    streams = (count + stride - 1) // stride
    jump = xorshift_jump(stride)
    starts = np.zeros((streams, len(seeds)), dtype=np.uint32)
    state = seeds.astype(np.uint32).copy()
    for n in range(streams):
        starts[n] = state
        state = apply_columns(jump, state)
    out = np.zeros((stride, streams, len(seeds)), dtype=np.uint32)
    state = starts
    for step in range(stride):
        state = xorshift_np(state.copy())
        out[step] = state
    return out.transpose(1, 0, 2).reshape(streams * stride, len(seeds))[:count]


def parity64(v):
    if hasattr(np, "bitwise_count"):
        return np.bitwise_count(v) & 1
    v = v ^ (v >> np.uint64(32))
    v = v ^ (v >> np.uint64(16))
    v = v ^ (v >> np.uint64(8))
    v = v ^ (v >> np.uint64(4))
    v = v ^ (v >> np.uint64(2))
    v = v ^ (v >> np.uint64(1))
    return v & np.uint64(1)


def mon_decode(addr, orbit, items=rm.ITEMS):
    """Region of a monitoring-port beat address, or None where it is unmapped."""
    a = addr & MON_ADDR_MASK & ~7
    if a >= MON_TAV:
        pair, crossing = divmod((a - MON_TAV) >> 3, gctp_tav.PAIR_CROSSINGS)
        return ("tav", pair, crossing) if pair < items // 2 and crossing < orbit else None
    if a < MON_OPEN:
        return ("closed", a >> 3) if a >> 3 < COUNTERS else None
    if a < MON_RECORD:
        return ("open", (a - MON_OPEN) >> 3) if (a - MON_OPEN) >> 3 < COUNTERS else None
    if a in (MON_RECORD, MON_RECORD + 8):
        return ("record", (a - MON_RECORD) >> 3)
    if MON_MASK <= a < MON_MASK + 8 * rm.hot_words(items, 64):
        return ("mask", (a - MON_MASK) >> 3)
    if MON_HIST <= a < MON_HIST + 8 * 24 * orbit:
        return ("hist",) + divmod((a - MON_HIST) >> 3, 24)
    if MON_PACKED <= a < MON_PACKED + 8 * 12 * orbit:
        return ("packed",) + divmod((a - MON_PACKED) >> 3, 12)
    return None


def describe_region(region):
    if region[0] == "closed":
        return "counter %d" % region[1]
    if region[0] == "hist":
        return "crossing %d channels %d and %d" % (region[1], 2 * region[2], 2 * region[2] + 1)
    if region[0] == "mask":
        return "raised mask of items %d to %d" % (64 * region[1], 64 * region[1] + 63)
    if region[0] == "tav":
        return "items %d and %d crossing %d" % (2 * region[1], 2 * region[1] + 1, region[2])
    return "crossing %d channels %d to %d (packed)" % (region[1], 4 * region[2], 4 * region[2] + 3)


def factor_tolerance(f, taps):
    """Largest expected distance between the two correction factors of a luminosity item.

    Each TAP is live with the probability of its bunch, so TAV / TAP has a binomial standard
    deviation of at most sqrt(f (1 - f) / A) over A TAPs. The per-bunch estimate of the same
    fraction comes from the same bunches and has at most the same deviation. The distance is
    accepted within three times the sum of both, plus one count for rounding. Below 100 TAPs
    the check is not made."""
    if taps < 100:
        return None
    f = min(max(f, 0.0), 1.0)
    return 6.0 * np.sqrt(f * (1.0 - f) / taps) + 1.0 / taps


BEAT_COUNTS = {kind: "mon_%s_beats" % kind for kind in ("closed", "hist", "packed", "mask")}


class BeatPlace:
    """Name of a monitoring beat in messages, made only when one is written."""

    __slots__ = ("burst", "n", "addr", "valid")

    def __init__(self, burst, n, addr, valid):
        self.burst = burst
        self.n = n
        self.addr = addr
        self.valid = valid

    def __str__(self):
        return "%s beat %d (0x%06x, cycle %d)" % (self.burst, self.n, self.addr, self.valid)

    def __add__(self, text):
        return str(self) + text


# LOG PARSING
class Stimulus:
    def __init__(self):
        self.resets = []
        self.ref_resets = []
        self.strobes = []
        self.orbits = []
        self.words = []
        self.busy = []
        self.cal = []
        self.writes = []
        self.reads = []
        self.aborts = []
        self.marks = []
        self.end = None
        self.tw = []
        self.twx = []
        self.stream = []  # AXI4-Stream handshakes: cycle, tlast, tdata
        self.irq = []
        self.mon_bursts = []  # monitoring read bursts with their beats
        self.mon_writes = []
        self.mon_aborts = []
        self.factors = []  # correction factors software computed from what it read
        self.tav_lines = []  # per-bunch TAV dump lines: cycle, item, crossing, value, line number
        self.tav_dumps = []  # dump ends: cycle, line count and the span of its lines
        self.mon_addr_digits = 0  # widest monitoring address written in a MAR line
        self.upstream = []  # upstream timing word changes: cycle, valid, data
        self.busy_out = []  # busy_out changes: cycle, level (None for x)
        self.loads = []  # RAM table words loaded in reset: cycle, table address, data
        self.bad_lines = []
        self.build = rm.CENTRAL
        self.build_error = None


def read_build(stim_path):
    """The build named by line 1 of the stimulus log; central when there is no BUILD line."""
    with open(stim_path) as f:
        fields = f.readline().split()
    if fields[:1] != ["BUILD"]:
        return rm.CENTRAL, None
    if len(fields) == 2 and fields[1] in rm.BUILDS:
        return rm.BUILDS[fields[1]], None
    return None, "unknown build line: %s" % " ".join(fields)


def hex_field(text, bits, digits=None):
    """A hex field that must fit the build's width (and have exactly `digits` digits if given)."""
    if digits is not None and len(text) != digits:
        raise ValueError("width")
    value = int(text, 16)
    if value >> bits:
        raise ValueError("width")
    return value


STIM_FIELDS = {"I": 6, "S": 2, "O": 2, "B": 3, "C": 3, "U": 4, "WR": 7, "RD": 6, "RST": 3,
               "REFRST": 3, "ABORT": 4, "END": 2, "LOAD": 4}


WORD_DTYPE = [("cycle", np.int64), ("port", np.int64), ("data", np.uint32), ("tag", np.uint32),
              ("par", np.uint32)]
NOT_A_DIGIT = 255
DIGITS = np.full(256, NOT_A_DIGIT, dtype=np.uint8)
DIGITS[np.frombuffer(b"0123456789abcdef", dtype=np.uint8)] = np.arange(16, dtype=np.uint8)


def _digits(buf, positions, base):
    """Digit values at the positions, and whether each is a digit of the base."""
    values = DIGITS[buf[positions]]
    return values, values < base


def quick_words(raw, in_ports):
    """Input words of a stimulus log read as arrays, and the other lines with their numbers.

    Only lines "I CYCLE PORT DATA TAG PARITY" in the testbench's own format (8 and 3 lower-case
    hex digits) are read this way. None when any line starting with "I " is not, or the text
    is not plain ASCII with "\\n" line ends, so that the caller reads every line by itself."""
    buf = np.frombuffer(raw, dtype=np.uint8)
    if len(buf) == 0 or buf[-1] != ord("\n") or buf.max() >= 128 or (buf == ord("\r")).any():
        return None
    ends = np.flatnonzero(buf == ord("\n"))
    starts = np.concatenate([[0], ends[:-1] + 1])
    last = len(buf) - 1
    word = (ends - starts >= 2) & (buf[starts] == ord("I")) \
        & (buf[np.minimum(starts + 1, last)] == ord(" "))
    first, end = starts[word], ends[word]
    if len(first) and (end - first < 20).any():
        return None

    # fixed fields from the end of the line
    ok = np.ones(len(first), dtype=bool)
    for gap in (2, 6, 15):
        ok &= buf[end - gap] == ord(" ")
    parity, good = _digits(buf, end - 1, 2)
    ok &= good
    data = np.zeros(len(first), dtype=np.uint32)
    for n in range(8):
        value, good = _digits(buf, end - 14 + n, 16)
        data = data << np.uint32(4) | value
        ok &= good
    tag = np.zeros(len(first), dtype=np.uint32)
    for n in range(3):
        value, good = _digits(buf, end - 5 + n, 16)
        tag = tag << np.uint32(4) | value
        ok &= good

    # port of one to three digits, then the crossing cycle
    space = np.full(len(first), -1, dtype=np.int64)
    for width in (3, 2, 1):
        space = np.where(buf[end - 16 - width] == ord(" "), end - 16 - width, space)
    ok &= (space >= first + 3)
    space = np.where(ok, space, end - 17)
    port = np.zeros(len(first), dtype=np.int64)
    cycle = np.zeros(len(first), dtype=np.int64)
    for field, lo, hi in ((port, space + 1, end - 15), (cycle, first + 2, space)):
        size = hi - lo
        ok &= size <= 15
        for n in range(int(size.max()) if len(size) else 0):
            inside = n < size
            value, good = _digits(buf, np.where(inside, lo + n, lo), 10)
            field[inside] = field[inside] * 10 + value[inside]
            ok &= good | ~inside
    if not ok.all() or (port >= in_ports).any():
        return None
    words = np.zeros(len(first), dtype=WORD_DTYPE)
    words["cycle"] = cycle
    words["port"] = port
    words["data"] = data
    words["tag"] = tag
    words["par"] = parity
    text = raw.decode("ascii")
    others = [(int(n) + 1, text[starts[n]:ends[n]]) for n in np.flatnonzero(~word)]
    return words, others


def parse_logs(stim_path, out_path):
    build, build_error = read_build(stim_path)
    with open(stim_path, "rb") as f:
        quick = quick_words(f.read(), (build or rm.CENTRAL).in_ports)
    st = None
    for bulk in (True, False):
        if bulk and quick is None:
            continue
        st = Stimulus()
        st.build = build or rm.CENTRAL
        st.build_error = build_error
        if bulk:
            if _parse_stimulus(st, stim_path, quick[1], build, words_done=True):
                st.words = quick[0]
                break
        else:
            with open(stim_path) as f:
                _parse_stimulus(st, stim_path, enumerate(f, 1), build, words_done=False)
    _parse_output(st, out_path)
    return st


def _parse_stimulus(st, stim_path, lines, build, words_done):
    """Reads numbered stimulus lines into st. With words_done the input words are read already,
    and an input word line that turns up makes it return False."""
    ports = st.build.tw_ports
    in_ports = st.build.in_ports
    words = st.words
    strobes = st.strobes
    for number, line in lines:
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        try:
            # the two commonest lines first
            if tag == "I":
                if words_done:
                    return False
                port = int(fields[2])
                if not 0 <= port < in_ports:
                    raise ValueError("port")
                data = int(fields[3], 16)
                crossing_tag = int(fields[4], 16)
                if data >> 32 or crossing_tag >> 12:
                    raise ValueError("width")
                words.append((int(fields[1]), port, data, crossing_tag, int(fields[5])))
                if len(fields) > 6:
                    raise ValueError("extra fields")
                continue
            if tag == "S":
                strobes.append(int(fields[1]))
                if len(fields) > 2:
                    raise ValueError("extra fields")
                continue
            if tag.startswith("#"):
                continue
            if tag == "BUILD":
                if number != 1 or build is None:
                    raise ValueError(tag)
                continue
            if tag == "O":
                st.orbits.append(int(fields[1]))
            elif tag == "B":
                st.busy.append((int(fields[1]), hex_field(fields[2], ports)))
            elif tag == "C":
                st.cal.append((int(fields[1]), hex_field(fields[2], 3 * ports)))
            elif tag == "U":
                if not st.build.standalone or fields[2] not in ("0", "1"):
                    raise ValueError(tag)
                st.upstream.append((int(fields[1]), int(fields[2]), hex_field(fields[3], 16)))
            elif tag == "WR":
                st.writes.append(dict(issue=int(fields[1]), time=int(fields[2]),
                                      addr=int(fields[3], 16), data=int(fields[4], 16),
                                      strb=int(fields[5], 16), resp=int(fields[6])))
            elif tag == "RD":
                unknown = fields[4].lower() == "x"
                st.reads.append(dict(issue=int(fields[1]), time=int(fields[2]),
                                     addr=int(fields[3], 16),
                                     data=None if unknown else int(fields[4], 16),
                                     resp=int(fields[5])))
            elif tag == "RST":
                st.resets.append((int(fields[1]), int(fields[2])))
            elif tag == "REFRST":
                st.ref_resets.append((int(fields[1]), int(fields[2])))
            elif tag == "ABORT":
                st.aborts.append((int(fields[1]), fields[2], int(fields[3], 16)))
            elif tag == "MARK":
                st.marks.append((int(fields[1]), " ".join(fields[2:])))
                continue
            elif tag == "LOAD":
                st.loads.append((int(fields[1]), int(fields[2], 16), hex_field(fields[3], 32)))
            elif tag == "END":
                st.end = int(fields[1])
            else:
                raise ValueError(tag)
            if len(fields) > STIM_FIELDS[tag]:
                raise ValueError("extra fields")
        except (ValueError, IndexError):
            st.bad_lines.append("%s:%d: %s" % (stim_path, number, line.rstrip()))
    return True


def _parse_output(st, out_path):
    ports = st.build.tw_ports
    tw_bits = 16 * ports
    tw_digits = 4 * ports
    bursts = st.mon_bursts
    tav_first = 0
    with open(out_path) as f:
        for number, line in enumerate(f, 1):
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            size = len(fields)
            try:
                # the two commonest lines first
                if tag == "MRB" and size == 6 and bursts:
                    unknown = fields[5].lower() == "x"
                    bursts[-1]["beats"].append(
                        (int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4]),
                         None if unknown else int(fields[5], 16)))
                elif tag == "TVD" and size == 5:
                    st.tav_lines.append((int(fields[1]), int(fields[2]), int(fields[3]),
                                         hex_field(fields[4], 32), number))
                elif tag == "TW" and size == 3:
                    if len(fields[2]) != tw_digits:
                        raise ValueError("width")
                    value = int(fields[2], 16)
                    if value >> tw_bits:
                        raise ValueError("width")
                    st.tw.append((int(fields[1]), value))
                elif tag.startswith("#"):
                    continue
                elif tag == "TWX" and size == 2:
                    st.twx.append(int(fields[1]))
                elif tag == "R" and size == 4:
                    st.stream.append((int(fields[1]), int(fields[2]), int(fields[3], 16)))
                elif tag == "MAR" and size == 7:
                    st.mon_addr_digits = max(st.mon_addr_digits, len(fields[3]))
                    bursts.append(dict(time=int(fields[1]), id=int(fields[2], 16),
                                       addr=int(fields[3], 16), len=int(fields[4]),
                                       size=int(fields[5]), burst=int(fields[6]), beats=[]))
                elif tag == "TVE" and size == 3:
                    st.tav_dumps.append(dict(time=int(fields[1]), count=int(fields[2]),
                                             first=tav_first, end=len(st.tav_lines)))
                    tav_first = len(st.tav_lines)
                elif tag == "MRX" and size == 2:
                    st.mon_aborts.append(int(fields[1]))
                elif tag == "MW" and size == 7:
                    st.mon_writes.append(dict(time=int(fields[1]), answered=int(fields[2]),
                                              id=int(fields[3], 16), addr=int(fields[4], 16),
                                              len=int(fields[5]), resp=int(fields[6])))
                elif tag == "MWX" and size == 2:
                    st.mon_aborts.append(int(fields[1]))
                elif tag == "F" and size == 6:
                    st.factors.append(dict(time=int(fields[1]), block=int(fields[2]),
                                           item=int(fields[3]), items=float(fields[4]),
                                           bunches=float(fields[5])))
                elif tag == "BO" and size == 3 and st.build.standalone \
                        and fields[2].lower() in ("0", "1", "x"):
                    st.busy_out.append((int(fields[1]),
                                        None if fields[2].lower() == "x" else int(fields[2])))
                elif tag == "Q" and size == 3:
                    st.irq.append((int(fields[1]),
                                   None if fields[2].lower() == "x" else int(fields[2])))
                else:
                    raise ValueError(tag)
            except (ValueError, IndexError):
                st.bad_lines.append("%s:%d: %s" % (out_path, number, line.rstrip()))
    for cycle, _, _, _, number in st.tav_lines[tav_first:]:
        st.bad_lines.append("%s:%d: TVD line at cycle %d with no TVE after it"
                            % (out_path, number, cycle))


# SEGMENTS
class Segment:
    """One stretch of core reset released, from the first strobe on."""

    def __init__(self, start, end):
        self.start = start
        self.end = end
        self.t0 = None
        self.K = 0


def split_segments(st):
    level = 0
    since = 0
    segments = []
    for cycle, value in sorted(st.resets):
        if value == level:
            continue
        if value == 1:
            since = cycle
        else:
            segments.append(Segment(since, cycle))
        level = value
    if level == 1:
        segments.append(Segment(since, st.end))
    return segments


def level_at(changes_cycles, changes_values, edges):
    idx = np.searchsorted(changes_cycles, edges, side="right") - 1
    out = [0] * len(edges)
    for n, i in enumerate(idx):
        out[n] = changes_values[i] if i >= 0 else 0
    return out


# CONFIGURATION OF ONE BLOCK
class BlockConfig:
    def __init__(self, build, number, start, first_orbit, regs_active, tables, swapped):
        self.build = build
        self.number = number
        self.start = start
        self.first_orbit = first_orbit
        self.regs = regs_active
        self.tables = tables
        self.swapped = swapped
        self.menu = any(swapped[g] for g in range(7) if rm.MENU_GROUPS >> g & 1)
        self.decided_at = None  # cycle of the decision that opened the block

    def reg(self, name, index=None):
        return self.regs[self.build.reg_addr(name, index)]


TRIGGER_TABLES = ("TERM_SELECT", "TERM_TABLE", "ITEM_TERMS", "ITEM_ENABLE", "ITEM_BGMASK",
                  "ITEM_OUTPUT", "ITEM_PRESCALE", "ITEM_PSMODE", "BUNCH_GROUP", "PATTERN")


class Model:
    def __init__(self, st, verbose=False):
        self.st = st
        self.b = st.build or rm.CENTRAL
        self.verbose = verbose
        self.errors = []
        self.notes = []
        self.banks = rm.Banks(self.b)
        self.cover = {}
        self.counters = []
        self.tw_offset = None
        self.compared_words = 0
        self.mismatches = []
        self.t0 = None
        self.held_accesses = []
        self.table_accesses = []
        self.status_reads = []
        self.scenario = None
        self.periphery = gctp_periphery.Periphery(self)
        self.hot = gctp_hot.HotRule(self, ModelError)
        self.bunch_tav = gctp_tav.BunchTav(self)
        for _, text in st.marks:
            if text.startswith("scenario "):
                self.scenario = text.split()[1]

    def error(self, text):
        self.errors.append(text)

    def note(self, text):
        self.notes.append(text)

    def bump(self, name, amount=1):
        self.cover[name] = self.cover.get(name, 0) + int(amount)

    # TOP LEVEL
    def run(self):
        st = self.st
        if st.build_error:
            self.error(st.build_error)
            return
        if st.bad_lines:
            for line in st.bad_lines:
                self.error("unparsed line " + line)
        if st.end is None:
            self.error("stimulus log has no END line (simulation did not finish)")
            return
        self.strobes = np.array(sorted(st.strobes), dtype=np.int64)
        self.orbit_set = set(st.orbits)
        busy = sorted(st.busy)
        self.busy_cycles = np.array([c for c, _ in busy], dtype=np.int64)
        self.busy_values = [v for _, v in busy]
        cal = sorted(st.cal)
        self.cal_cycles = np.array([c for c, _ in cal], dtype=np.int64)
        self.cal_values = [v for _, v in cal]
        self.tw = sorted(st.tw)
        self.tw_cycles = np.array([c for c, _ in self.tw], dtype=np.int64)
        self.host_ops = sorted([("W", w["time"], n, w) for n, w in enumerate(st.writes)]
                               + [("R", r["time"], n, r) for n, r in enumerate(st.reads)],
                               key=lambda op: (op[1], 0 if op[0] == "W" else 1, op[2]))
        self.host_pos = 0
        self.aborts = sorted(st.aborts)
        self.abort_pos = 0
        self.regs = rm.RegFile(self.b)
        self.bo_expected = []
        segments = split_segments(st)
        self.words_by_port = self._index_words()
        tw_used = np.zeros(len(self.tw), dtype=bool)
        self._preload(segments)
        for seg in segments:
            self._outside_until(seg.start - 1)
            self._apply_aborts(seg.start)
            self._preload_until(seg.start)
            self.banks.core_reset()
            self.regs.reset()
            self.t0 = None
            self.run_segment(seg, tw_used)
        self._outside_until(st.end + 1)
        if self.b.standalone:
            self._check_busy_out()
        for n in np.nonzero(~tw_used)[0]:
            self.error("timing word at cycle %d outside any locked crossing (reset or unlocked)"
                       % self.tw[n][0])
        for c in st.twx:
            self.error("m_tw_data changed inside a crossing at cycle %d" % c)
        for kind, items in (("monitoring read", st.mon_bursts), ("monitoring write", st.mon_writes),
                            ("correction factor", st.factors),
                            ("per-bunch TAV dump", st.tav_dumps)):
            for item in items:
                if not item.get("seen"):
                    self.error("%s at cycle %d outside a running core" % (kind, item["time"]))

    # The testbench may load the RAM tables straight into their RAMs while the core is in reset.
    # Bank 0 is active after every reset and the RAMs keep their contents through it.
    PRELOADED = ("TERM_TABLE", "BUNCH_GROUP", "PATTERN")

    def _preload(self, segments):
        self.loads = sorted(self.st.loads)
        self.load_pos = 0
        for cycle, addr, _ in self.loads:
            dec = self.b.decode(addr)
            if any(seg.start <= cycle < seg.end for seg in segments):
                self.error("table word 0x%05x loaded at cycle %d while the core runs"
                           % (addr, cycle))
            elif not dec or dec[0] != "table" or dec[1].name not in self.PRELOADED:
                self.error("LOAD at cycle %d of 0x%05x, which is not a RAM table" % (cycle, addr))
        if self.loads:
            self.bump("tables_preloaded")

    def _preload_until(self, time):
        while self.load_pos < len(self.loads) and self.loads[self.load_pos][0] < time:
            _, addr, data = self.loads[self.load_pos]
            self.load_pos += 1
            dec = self.b.decode(addr)
            if dec and dec[0] == "table" and dec[1].name in self.PRELOADED:
                spec, entry = dec[1], dec[2]
                self.banks.data[spec.name][0, entry] = data & spec.mask
                self.banks.known[spec.name][0, entry] = True

    def _outside_until(self, time):
        while self.host_pos < len(self.host_ops) and self.host_ops[self.host_pos][1] <= time:
            kind, t, _, op = self.host_ops[self.host_pos]
            self.host_pos += 1
            self.error("%s response at cycle %d for 0x%05x while the core is in reset"
                       % ("write" if kind == "W" else "read", t, op["addr"]))

    def _index_words(self):
        dtype = [("cycle", np.int64), ("port", np.int64), ("data", np.uint32),
                 ("tag", np.uint32), ("par", np.uint32)]
        words = np.array(self.st.words, dtype=dtype)
        words = words[np.argsort(words["cycle"], kind="stable")]
        by_port = []
        for p in range(self.b.in_ports):
            by_port.append(words[words["port"] == p])
        bad = (words["port"] < 0) | (words["port"] >= self.b.in_ports)
        if bad.any():
            self.error("input word on nonexistent port %d" % words["port"][bad][0])
        return by_port

    def _apply_aborts(self, until):
        while self.abort_pos < len(self.aborts) and self.aborts[self.abort_pos][0] <= until:
            cycle, kind, addr = self.aborts[self.abort_pos]
            self.abort_pos += 1
            if kind == "W":
                dec = self.b.decode(addr)
                if dec and dec[0] == "table":
                    self.banks.forget(dec[1], dec[2])

    # SEGMENT
    def run_segment(self, seg, tw_used):
        first = np.searchsorted(self.strobes, seg.start)
        if first >= len(self.strobes) or self.strobes[first] >= seg.end:
            self._segment_without_lock(seg, tw_used)
            return
        t0 = int(self.strobes[first])
        K = (seg.end - t0 + PHASES - 1) // PHASES
        seg.t0 = t0
        seg.K = K
        self.seg = seg
        self.t0 = t0
        self.K = K
        self._phase_errors(seg)
        self._capture(seg)
        self._samples(seg)
        if self.b.standalone:
            self._upstream_words(seg)
        self._timing_pass(seg)
        self.hot.prepare()
        self._upstream_pass()
        self._calibration_pass()
        self._trigger_path()
        self._veto_pass()
        self._counters()
        self._monitor_pass(seg)
        self.periphery.segment_done(seg)
        self._compare(seg, tw_used)
        if self.b.standalone:
            self._busy_out_segment(seg)
        self._status_timelines(seg)
        self._check_status_reads()
        self._check_irq(seg)
        self._check_hold(seg)

    def _segment_without_lock(self, seg, tw_used):
        lo = np.searchsorted(self.tw_cycles, seg.start)
        hi = np.searchsorted(self.tw_cycles, seg.end)
        if hi > lo:
            tw_used[lo:hi] = True
            self.error("m_tw_valid high at cycle %d before the phase lock" % self.tw[lo][0])

    def _phase_errors(self, seg):
        lo = np.searchsorted(self.strobes, seg.t0)
        hi = np.searchsorted(self.strobes, seg.end)
        s = self.strobes[lo:hi]
        off = (s - seg.t0) % PHASES != 0
        present = np.zeros(self.K, dtype=bool)
        present[((s[~off] - seg.t0) // PHASES)] = True
        late = np.nonzero(~present)[0]
        self.phase_error_crossings = np.concatenate([(s[off] - seg.t0) // PHASES, late])
        self.phase_error_cycles = np.concatenate([s[off], seg.t0 + PHASES * late])
        if len(self.phase_error_crossings):
            self.bump("phase_errors", len(self.phase_error_crossings))

    # INPUT CAPTURE
    def _capture(self, seg):
        K = self.K
        self.cap_valid = np.zeros((self.b.in_ports, K), dtype=bool)
        self.cap_data = np.zeros((self.b.in_ports, K), dtype=np.uint32)
        self.cap_tag = np.zeros((self.b.in_ports, K), dtype=np.uint32)
        self.cap_par = np.zeros((self.b.in_ports, K), dtype=np.uint32)
        self.overrun_at = [[] for _ in range(self.b.in_ports)]
        self.overrun_cycles = [np.zeros(0, dtype=np.int64) for _ in range(self.b.in_ports)]
        for p in range(self.b.in_ports):
            words = self.words_by_port[p]
            if len(words) == 0:
                continue
            cycles = words["cycle"]
            inside = (cycles >= seg.t0) & (cycles < seg.end)
            w = words[inside]
            c = (w["cycle"] - seg.t0) // PHASES
            first = np.ones(len(c), dtype=bool)
            first[1:] = c[1:] != c[:-1]
            self.overrun_at[p] = c[~first].tolist()
            self.overrun_cycles[p] = w["cycle"][~first].astype(np.int64)
            cf = c[first]
            self.cap_valid[p, cf] = True
            self.cap_data[p, cf] = w["data"][first]
            self.cap_tag[p, cf] = w["tag"][first] & 0xFFF
            self.cap_par[p, cf] = w["par"][first] & 1
            self.bump("overruns", len(self.overrun_at[p]))

    def _samples(self, seg):
        edges = [seg.t0 + PHASES * k - 2 for k in range(self.K)]
        busy = level_at(self.busy_cycles, self.busy_values, edges)
        self.busy_sample = np.array(busy, dtype=np.uint64)
        cal = level_at(self.cal_cycles, self.cal_values, edges)
        self.cal_sample = np.zeros((self.K, self.b.tw_ports), dtype=np.uint8)
        for k, v in enumerate(cal):
            if v:
                for r in range(self.b.tw_ports):
                    self.cal_sample[k, r] = (v >> (3 * r)) & 7

    # HOST ACCESSES
    def _host_until(self, time, k):
        while self.host_pos < len(self.host_ops) and self.host_ops[self.host_pos][1] <= time:
            kind, _, _, op = self.host_ops[self.host_pos]
            self.host_pos += 1
            if kind == "W":
                self._host_write(op, k)
            else:
                self._host_read(op, k)

    def _host_write(self, w, k):
        addr = w["addr"]
        dec = self.b.decode(addr)
        writable = dec is not None and not (dec[0] == "reg" and dec[1].kind == rm.RO) \
            and not (dec[0] == "table" and dec[1].readonly)
        expect = 0 if writable else 2
        if w["resp"] != expect:
            self.error("write 0x%05x data 0x%08x at cycle %d: BRESP %d, expected %d"
                       % (addr, w["data"], w["time"], w["resp"], expect))
        if not writable:
            self.bump("write_slverr")
            return
        held = False
        if dec[0] == "table":
            spec, entry = dec[1], dec[2]
            self.banks.write(spec, entry, w["data"])
            if spec.name == "HOT_THRESH":
                self.hot.thresh_writes.append((w["time"], entry, w["data"] & spec.mask))
            held = True
            self.bump("table_writes")
            self._table_latency(w, "write")
        else:
            reg = dec[1]
            old, new, data = self.regs.write(reg, w["data"], w["strb"])
            held = reg.kind == rm.SHADOW or reg.name in ("LB_ARM", "LB_CMD") or reg.table_path
            self._register_side_effects(reg, old, new, data, w)
            if reg.table_path:
                self._table_latency(w, "write")
        if held:
            register = dec[0] == "reg" and not dec[1].table_path
            self.held_accesses.append((w["time"], w["issue"], "write 0x%05x" % addr, register))

    def _register_side_effects(self, reg, old, new, data, w):
        if reg.name == "BCR_CTRL" and data >> 17 & 1:
            self.bcr_request = True
        elif reg.name == "ECR_CTRL":
            q = reg.index
            if data >> 17 & 1:
                self.ecr_request[q] = True
            if (new >> 16 & 1) and not (old >> 16 & 1):
                self.ecr_count[q] = 0
        elif reg.name == "LB_CMD":
            if data & 1:
                self.close_pending = True
            if data & 2 and self.unreleased:
                self.unreleased = False
            self.regs.value[reg.addr] = 0
        elif reg.name in ("STATUS", "ALIGN_ERRFLAGS"):
            self.clears[reg.name].append((w["time"], data & reg.mask))
        elif reg.name == "HOT_FLAG":
            self.hot.clears.append((w["time"], reg.index, data & reg.mask))
        elif reg.name == "IRQ_MASK":
            self.irq_mask_changes.append((w["time"], new))
        elif reg.name == "SA_CTRL":
            if self.lock is None:
                self.regs.active[reg.addr] = new
                self.mode_writes.append((w["time"], new & 1))
        elif reg.name == "SA_STATUS":
            self.sa_clears.append((w["time"], data & 0xF))
        elif reg.name == "SA_BUSY_THRESH":
            self.threshold_writes.append((w["time"], new))
        if reg.name in ("BCR_CTRL", "ECR_CTRL", "PART_ONDEMAND", "TIM_CTRL", "ECR_PERIOD"):
            self._near_phase_zero(w, reg.name)

    def _near_phase_zero(self, w, name):
        if self.t0 is None or w["time"] < self.t0:
            return
        phase = (w["time"] - self.t0) % PHASES
        if phase in (9, 0, 1):
            self.bump("timed_writes_near_phase0")
            self.note("write to %s completed at phase %d (cycle %d); the model takes effect "
                      "at phase 0 when BVALID was sampled at or before it" % (name, phase, w["time"]))

    def _table_latency(self, op, what):
        self.table_accesses.append((op["issue"], op["time"], "%s 0x%05x" % (what, op["addr"])))

    def _host_read(self, r, k):
        addr = r["addr"]
        dec = self.b.decode(addr)
        self.bump("reads")
        if r["data"] is None:
            expect = self.banks.read(dec[1], dec[2]) if dec and dec[0] == "table" else 0
            if expect is not None:
                self.error("read of 0x%05x at cycle %d returned unknown bits" % (addr, r["time"]))
            else:
                self.bump("unknown_reads_of_unwritten_entries")
            return
        if dec is None:
            if r["resp"] != 2 or r["data"] != 0:
                self.error("read of unmapped 0x%05x at cycle %d: RRESP %d data 0x%08x, "
                           "expected SLVERR and 0" % (addr, r["time"], r["resp"], r["data"]))
            self.bump("read_slverr")
            return
        if r["resp"] != 0:
            self.error("read of 0x%05x at cycle %d: RRESP %d, expected OKAY"
                       % (addr, r["time"], r["resp"]))
            return
        if dec[0] == "table":
            spec, entry = dec[1], dec[2]
            self.held_accesses.append((r["time"], r["issue"], "read 0x%05x" % addr, False))
            self._table_latency(r, "read")
            expect = self.banks.read(spec, entry)
            if expect is not None:
                self._check_read(r, expect, spec.name)
            return
        reg = dec[1]
        if reg.table_path:
            self.held_accesses.append((r["time"], r["issue"], "read 0x%05x" % addr, False))
            self._table_latency(r, "read")
            if reg.kind in (rm.RO, rm.W1C):
                self.status_reads.append(r)
                return
        if self.periphery.check_read(r, reg):
            return
        if reg.kind in (rm.RW, rm.SHADOW) and reg.name not in ("LB_ARM",):
            expect = self.regs.value[reg.addr] & reg.mask
            mask = M32
            if reg.name in ("BCR_CTRL", "ECR_CTRL"):
                mask = ~(1 << 17) & M32
            self._check_read(r, expect, reg.name, mask)
        elif reg.name in ("ID", "BUILD"):
            self._check_read(r, reg.reset, reg.name)
        elif reg.name == "FREQ_STATUS":
            if self._ref_reset_recent(r["time"]) and r["data"] & 1:
                self.error("FREQ_STATUS.valid read 1 at cycle %d, right after a reference reset"
                           % r["time"])
        else:
            if reg.name == "LB_ARM":
                r["live"] = self.regs.value[reg.addr]
            elif reg.name == "LB_STATUS":
                r["live"] = int(self.waiting) | int(self.unreleased) << 1 | int(self.decided) << 2
            elif reg.name == "LB_CMD":
                r["live"] = int(self.close_pending)
            self.status_reads.append(r)

    def _ref_reset_recent(self, cycle):
        gate = self.regs.get("FREQ_GATE") * PHASES
        last_release = None
        for c, v in self.st.ref_resets:
            if c <= cycle and v == 1:
                last_release = c
        return last_release is not None and cycle - last_release < gate

    def _check_read(self, r, expect, name, mask=M32):
        self.bump("reads_checked")
        if (r["data"] ^ expect) & mask:
            self.error("read %s 0x%05x at cycle %d: 0x%08x, expected 0x%08x"
                       % (name, r["addr"], r["time"], r["data"], expect & mask))

    # TIMING, FLYWHEEL, SEQUENCER, BCR AND ECR
    def _timing_pass(self, seg):
        K = self.K
        t0 = seg.t0
        self.rows = []
        self.arm_addr = self.b.reg_addr("LB_ARM")
        self.ob = np.zeros(K, dtype=bool)
        self.bcr = np.zeros(K, dtype=bool)
        self.ecr = np.zeros((K, self.b.parts), dtype=bool)
        self.guard = np.zeros((K, self.b.parts), dtype=bool)
        self.ondemand = np.zeros((K, self.b.parts), dtype=bool)
        self.blocks = []
        self.records = []  # (first crossing of the next block, (number, first orbit, orbits))
        self.orbit_err = np.zeros(K, dtype=np.int64)  # orbit errors of each event
        self.relock_flywheel = {}  # re-lock crossing -> its flywheel number
        self.decided_at = None
        self.hot.begin()
        self.held_accesses = []
        self.table_accesses = []
        self.status_reads = []
        self.clears = {"STATUS": [], "ALIGN_ERRFLAGS": []}
        self.irq_mask_changes = [(seg.start, 0)]
        self.status_sets = {bit: [] for bit in range(STATUS_BITS)}
        for cycle in self.phase_error_cycles:
            self._status_set(ST_PHASE_ERROR, int(cycle))
        self.bcr_request = False
        self.ecr_request = [False] * self.b.parts
        self.ecr_count = [0] * self.b.parts
        self.close_pending = False
        self.unreleased = False
        self.lock = None
        self.decided = False
        self.waiting = False
        latched = 0
        orbits_in_block = 0
        orbit_number = 0
        block_number = 0
        closed = (0, 0, 0)
        early = missing = relocks = 0
        cand = None
        deferred = False
        ecr_pending = [None] * self.b.parts
        guard_window = [None] * self.b.parts  # (first, last) crossing of a pending ECR's window
        ecr_requested = [False] * self.b.parts
        ob = False
        phase_err_at = np.zeros(K, dtype=np.int64)
        for c in self.phase_error_crossings:
            phase_err_at[int(c)] += 1
        phase_err_cum = np.cumsum(phase_err_at)
        self._slave_timing_start(K)
        ondemand = []
        ondemand_of = itemgetter(*[self.b.reg_addr("PART_ONDEMAND", q)
                                   for q in range(self.b.parts)])
        bcr_addr = self.b.reg_addr("BCR_CTRL")
        x = -1
        for k in range(K):
            tp = t0 + PHASES * k
            self._host_until(tp, k)
            ondemand.append(ondemand_of(self.regs.value))
            if self.b.standalone:
                pulse = self._orbit_pulse(k, tp) and k > 0
            else:
                pulse = tp in self.orbit_set and k > 0
            if self.lock is None:
                if pulse:
                    self.lock = k
                    x = 0
                    orbit_number = 0
                    orbits_in_block = 1
                    block_number = 0
                    self._open_block(k, 0, 0, 0)
                    new_orbit = True
                    error = False
                else:
                    self._record(k, x, orbit_number, block_number, early, missing, relocks,
                                 self.waiting, self.decided, closed, ob, phase_err_cum[k])
                    continue
            else:
                x = (x + 1) % self.b.orbit
                new_orbit = False
                error = False

                # LB DECISION
                # A re-lock candidate at ORBIT-3 to ORBIT-1 whose next pulse re-locks defers the
                # boundary by one orbit, never at two decision points in a row. The candidate is
                # taken as it stands before this cycle's pulse.
                if x == self.b.orbit - DECIDE_BEFORE and not self.decided:
                    deferred_before = deferred
                    deferred = False
                    lb_orbits = max(1, self.regs.get("LB_ORBITS"))
                    due = self.close_pending or (self.regs.get("LB_CTRL") & 1
                                                 and orbits_in_block >= lb_orbits)
                    threshold = self.regs.get("TIM_CTRL") & 0xF
                    armed = (threshold != 0 and cand is not None
                             and cand[0] >= self.b.orbit - DECIDE_BEFORE
                             and cand[1] >= threshold - 1)
                    self.waiting = False
                    if due:
                        drained = self._drain_ended(k)
                        if self.unreleased or not drained:
                            self.waiting = True
                            self.bump("boundary_waits")
                            self._status_set(ST_BOUNDARY_WAITING, tp)
                        elif armed and not deferred_before:
                            deferred = True
                            self.bump("decision_deferred_relock")
                        else:
                            if armed:
                                self.bump("decision_after_deferral_armed")
                            self.decided = True
                            self.decided_at = tp
                            arm_addr = self.b.reg_addr("LB_ARM")
                            latched = self.regs.value[arm_addr]
                            self.regs.value[arm_addr] = 0
                            self.close_pending = False

                # ORBIT PULSE
                if cand is not None and x == cand[0] and not pulse:
                    cand = None
                if x == 0:
                    if pulse:
                        cand = None
                    else:
                        missing += 1
                        error = True
                        self.orbit_err[k] |= gctp_hot.MISSING
                        self.bump("missing_orbits")
                        self._status_set(ST_MISSING_ORBIT, tp)
                elif pulse:
                    early += 1
                    error = True
                    self.orbit_err[k] |= gctp_hot.EARLY
                    self.bump("early_orbits")
                    self._status_set(ST_EARLY_ORBIT, tp)
                    if cand is not None and cand[0] == x and k - cand[2] == self.b.orbit:
                        cand = (x, cand[1] + 1, k)
                    else:
                        cand = (x, 1, k)
                    threshold = self.regs.get("TIM_CTRL") & 0xF
                    if threshold and cand[1] >= threshold:
                        if self.decided:
                            self.bump("relock_blocked")
                        else:
                            relocks += 1
                            self.orbit_err[k] |= gctp_hot.RELOCK
                            self.bump("relocks")
                            self._status_set(ST_RELOCK, tp)
                            self.relock_flywheel[k] = x
                            x = 0
                            cand = None
                if x == 0:
                    new_orbit = True
                    orbit_number += 1
                    if self.decided:
                        self.decided = False
                        closed = (block_number, self.blocks[-1].first_orbit, orbits_in_block)
                        self.records.append((k, closed))
                        self._status_set(ST_CLOSED_READY, t0 + PHASES * (k + DRAIN_START),
                                         t0 + PHASES * (k + DRAIN_START + DRAIN_LIMIT + 1))
                        block_number += 1
                        orbits_in_block = 1
                        self.unreleased = True
                        self._boundary(k, block_number, orbit_number, latched)
                        self._status_set(ST_BLOCK_CLOSED, tp - PHASES)
                        latched = 0
                    else:
                        orbits_in_block += 1

            # ORBIT-ERROR BUSY
            if error:
                ob = True
            elif x == 0:
                ob = False
            self.ob[k] = ob

            # ECR DECISION
            if new_orbit:
                for q in range(self.b.parts):
                    if ecr_pending[q] is not None:
                        # A re-lock cancelled the ECR: its guard window ends before this crossing.
                        lo, _ = guard_window[q]
                        self.guard[lo:k, q] = True
                        guard_window[q] = None
                        if lo < k:
                            self.bump("ecr_guard_cut_relock")
                        if ecr_requested[q]:
                            self.ecr_request[q] = True
                            self.bump("ecr_carried_over_relock")
                    ctrl = self.regs.get("ECR_CTRL", q)
                    e = ctrl & 0xFFF
                    due = False
                    ecr_requested[q] = False
                    if self.ecr_request[q] and e < self.b.orbit:
                        due = True
                        ecr_requested[q] = True
                        self.ecr_request[q] = False
                    if ctrl >> 16 & 1:
                        if self.ecr_count[q] == 0:
                            due = True
                            period = self.regs.get("ECR_PERIOD", q) & 0xFFFF
                            self.ecr_count[q] = max(period, 1) - 1
                        else:
                            self.ecr_count[q] -= 1
                    ecr_pending[q] = None
                    if due and e < self.b.orbit:
                        guard = self.regs.get("ECR_GUARD", q)
                        lo = k + max(0, e - (guard & 0xFF))
                        hi = k + e + (guard >> 8 & 0xFF)
                        guard_window[q] = (lo, hi)
                        ecr_pending[q] = e
                        self.bump("ecr_decisions")
            for q in range(self.b.parts):
                if ecr_pending[q] is not None and x == ecr_pending[q]:
                    self.ecr[k, q] = True
                    lo, hi = guard_window[q]
                    self.guard[lo:min(hi + 1, K), q] = True
                    guard_window[q] = None
                    ecr_pending[q] = None

            # BCR
            bcr_ctrl = self.regs.value[bcr_addr]
            if x == (bcr_ctrl & 0xFFF) and (bcr_ctrl >> 16 & 1 or self.bcr_request):
                self.bcr[k] = True
                self.bcr_request = False

            self._record(k, x, orbit_number, block_number, early, missing, relocks,
                         self.waiting, self.decided, closed, ob, phase_err_cum[k])

        for q, window in enumerate(guard_window):
            if window is not None:
                self.guard[window[0]:min(window[1] + 1, K), q] = True
        self._host_until(seg.end - 1, K)
        self._history()
        if K:
            self.ondemand[:] = np.array(ondemand, dtype=np.int64).reshape(K, -1) & 1 != 0
        locked = self.x >= 0
        self.locked = locked
        prev1 = np.concatenate([[-1], self.x[:-1]])
        prev2 = np.concatenate([[-1, -1], self.x[:-2]])[:K]
        self.pred1 = np.where(prev1 >= 0, (prev1 + 1) % self.b.orbit, -1)
        self.pred2 = np.where(prev2 >= 0, (prev2 + 2) % self.b.orbit, -1)
        self.pred1[~locked] = -1
        self.pred2[~locked] = -1

    def _drain_ended(self, k):
        """Whether the drain of the last closed set has ended by phase 0 of crossing k."""
        if len(self.blocks) < 2:
            return True
        start = self.blocks[-1].start + DRAIN_START
        if k > start + DRAIN_LIMIT:
            return True
        if k < start:
            return False
        raise ModelError("decision at crossing %d while the drain may still run" % k)

    HISTORY = ("ORBIT_NUMBER", "EARLY_ORBITS", "MISSING_ORBITS", "RELOCKS", "LB_NUMBER",
               "LB_STATUS", "LB_CLOSED_NUMBER", "LB_CLOSED_FIRST_ORBIT", "LB_CLOSED_ORBITS",
               "TIM_STATUS", "LB_ARM", "LB_CMD", "CROSSING", "PHASE_ERRORS")

    def _record(self, k, x, orbit_number, block_number, early, missing, relocks, waiting,
                decided, closed, ob, phase_errors):
        locked = self.lock is not None
        self.rows.append((x if locked else -1, len(self.blocks) - 1 if locked else -1,
                          orbit_number, early, missing, relocks, block_number,
                          int(waiting) | int(self.unreleased) << 1 | int(decided) << 2,
                          closed[0], closed[1], closed[2],
                          1 | int(locked) << 1 | int(ob) << 2,
                          self.regs.value[self.arm_addr], int(self.close_pending),
                          max(x, 0) if locked else 0, phase_errors))
        if self.b.standalone:
            self.slave_at[k] = self.regs.active[self.sa_ctrl] & 1
            self.pulse_slave = bool(self.slave_at[k])

    def _history(self):
        """Per-event arrays of the rows that _record kept, one per event."""
        rows = np.array(self.rows, dtype=np.int64).reshape(-1, 2 + len(self.HISTORY))
        self.rows = []
        self.x = rows[:, 0].copy()
        self.block_of = rows[:, 1].copy()
        self.orbit_no = rows[:, 2].copy()
        self.hist = {name: rows[:, 2 + n].copy() for n, name in enumerate(self.HISTORY)}

    def _snapshot_tables(self):
        tables = {}
        for name in TRIGGER_TABLES:
            if name in self.b.table_by_name:
                tables[name] = self.banks.active_copy(name)
        return tables

    def _open_block(self, k, number, first_orbit, latched):
        swapped = {g: bool(latched >> g & 1) for g in range(7)}
        changed = any(self.regs.value[self.b.reg_addr("HIST_SEL", c)]
                      != self.regs.active[self.b.reg_addr("HIST_SEL", c)] for c in range(CHANNELS))
        if changed and number > 0:
            self.bump("hist_sel_held")
        cfg = BlockConfig(self.b, number, k, first_orbit, dict(self.regs.active),
                          self._snapshot_tables(), swapped)
        if number > 0:
            cfg.decided_at = self.decided_at
        self.blocks.append(cfg)

    def _boundary(self, k, number, orbit_number, latched):
        for g in self.b.table_groups:
            if latched >> g & 1:
                self.banks.flip(g)
        if latched >> rm.GRP_HISTOGRAM & 1 and any(
                self.regs.value[self.b.reg_addr("HIST_SEL", c)]
                != self.regs.active[self.b.reg_addr("HIST_SEL", c)] for c in range(CHANNELS)):
            self.bump("hist_sel_swapped")
        for g in rm.REGISTER_GROUPS:
            if latched >> g & 1:
                self.regs.copy_to_active(g)
        self.bump("boundaries")
        self.bump("swaps_with_groups_%02x" % latched)
        self._open_block(k, number, orbit_number, latched)

    # STAND-ALONE: UPSTREAM WORDS, SLAVE MODE AND PATTERN GENERATOR
    def _upstream_words(self, seg):
        """Upstream words per local crossing: how many arrived, and the first one's data."""
        K = self.K
        self.up_count = np.zeros(K, dtype=np.int64)
        self.up_data = np.zeros(K, dtype=np.int64)
        changes = sorted(self.st.upstream)
        cycles = []
        for n, (cycle, valid, data) in enumerate(changes):
            if not valid:
                continue
            stop = changes[n + 1][0] if n + 1 < len(changes) else self.st.end + 1
            # Words of crossing 0 belong to no event and are not used.
            lo = max(cycle, seg.t0 + PHASES)
            hi = min(stop, seg.end)
            if hi > lo:
                cycles.append((np.arange(lo, hi, dtype=np.int64), data))
        for run, data in cycles:
            c = (run - seg.t0) // PHASES
            first = np.unique(c)
            fresh = first[self.up_count[first] == 0]
            self.up_data[fresh] = data
            np.add.at(self.up_count, c, 1)

        # Word of event n: arrives in crossing n + 1
        ev_count = np.zeros(K, dtype=np.int64)
        ev_data = np.zeros(K, dtype=np.int64)
        ev_count[:K - 1] = self.up_count[1:]
        ev_data[:K - 1] = self.up_data[1:]
        self.up_known = np.arange(K) < K - 1
        self.up_missing = (ev_count == 0) & self.up_known
        ignored = (ev_count > 0) & (ev_data & 1 == 0) & ((ev_data >> 3 & 0xFF) != 0)
        self.up_ignored = ignored
        self.up_malformed = (ev_count > 1) | ignored
        self.up_word = np.where((ev_count > 0) & ~ignored, ev_data, 0)
        self.up_bcr = (self.up_word >> 11 & 1).astype(bool)
        self.bump("upstream_words", int(self.up_count.sum()))

    def _slave_timing_start(self, K):
        self.slave_at = np.zeros(K, dtype=bool)
        self.up_b = np.zeros(K, dtype=np.int64)
        self.mode_writes = []
        self.sa_clears = []
        self.threshold_writes = []
        if not self.b.standalone:
            return
        self.sa_ctrl = self.b.reg_addr("SA_CTRL")
        self.up_pulses = set()
        self.pulse_slave = False

    def _orbit_pulse(self, k, tp):
        """Orbit pulse of crossing k from the source in use, local or upstream."""
        b = self.regs.get("SA_UPSTREAM") & 0xFFF
        if b >= self.b.orbit:
            b = 0
        self.up_b[k] = b
        if k >= 2 and self.up_bcr[k - 2]:
            d = (self.b.orbit - 2 - b) % self.b.orbit or self.b.orbit
            self.up_pulses.add(k + d)
            self.bump("upstream_bcr_pulses")
        if self.lock is None:
            self.pulse_slave = bool(self.regs.active[self.sa_ctrl] & 1)
        if self.pulse_slave:
            return k in self.up_pulses
        return tp in self.orbit_set

    def _upstream_pass(self):
        """Upstream lock, slave decisions and the stand-alone status of every event."""
        K = self.K
        parts = self.b.parts
        self.word_bcr = self.bcr.copy()
        self.word_ecr = self.ecr.copy()
        self.slave_ev = np.zeros(K, dtype=bool)
        self.up_l1a = np.zeros(K, dtype=bool)
        self.up_tt = np.zeros(K, dtype=np.uint16)
        self.up_lock = np.zeros(K, dtype=bool)  # lock after the update of event n
        self.sa_sets = {bit: [] for bit in range(4)}
        self.sa_counts = {name: np.zeros(K, dtype=np.int64)
                          for name in ("missing", "malformed", "dropped")}
        if not self.b.standalone:
            return
        t0 = self.t0
        x = self.x.tolist()
        slave_at = self.slave_at.tolist()
        missing = self.up_missing.tolist()
        ignored = self.up_ignored.tolist()
        malformed = self.up_malformed.tolist()
        bcr = self.up_bcr.tolist()
        word = self.up_word.tolist()
        up_b = self.up_b.tolist()
        locked = False
        lost = False
        for n in range(K - 1):
            decision = t0 + PHASES * (n + 2) + PHASES - 1
            event = x[n] >= 0
            slave = bool(slave_at[n])
            was = locked
            if missing[n]:
                locked = False
            elif bcr[n] and not ignored[n]:
                b = up_b[min(n + 2, K - 1)]
                locked = event and x[n] == b
            self.up_lock[n] = locked
            if was and not locked:
                self.sa_sets[2].append(decision)
                self.bump("upstream_lock_lost")
                lost = True
            if locked and not was:
                self.bump("upstream_locks")
                if lost:
                    self.bump("upstream_lock_regained")
                    lost = False
            if slave and event:
                self.slave_ev[n] = True
                if missing[n]:
                    self.sa_counts["missing"][n] = 1
                    self.sa_sets[0].append(decision)
                    self.bump("upstream_missing")
                if malformed[n]:
                    self.sa_counts["malformed"][n] = 1
                    self.sa_sets[1].append(decision)
                    self.bump("upstream_malformed")
            w = word[n]
            if slave and w & 1 and not (locked and event):
                self.sa_counts["dropped"][n] = 1
                self.sa_sets[3].append(decision)
                self.bump("upstream_dropped")
            if slave and event:
                use = locked
                self.up_l1a[n] = use and bool(w & 1)
                self.up_tt[n] = (w >> 3 & 0xFF) if self.up_l1a[n] else 0
                self.word_bcr[n] = use and bool(w >> 11 & 1)
                self.word_ecr[n, :] = use and bool(w >> 12 & 1)
        self.guard[self.slave_ev, :] = False
        self.bump("slave_events", int(self.slave_ev.sum()))
        events = self.slave_at[:K - 1][self.x[:K - 1] >= 0].astype(np.int8)
        self.bump("mode_changes_to_slave", int((np.diff(events) == 1).sum()))
        self.bump("mode_changes_to_local", int((np.diff(events) == -1).sum()))
        self.bump("slave_l1a", int(self.up_l1a.sum()))
        if parts != 1:
            raise ModelError("slave mode is modelled for one partition")

    def _pattern_pass(self):
        """Pattern entry presented for each event, or -1 while the generator is idle."""
        K = self.K
        self.pattern_entry = np.full(K, -1, dtype=np.int64)
        if not self.b.standalone:
            return
        running = False
        following = 0
        current = -1
        pred1 = self.pred1.tolist()
        for k in np.nonzero(self.locked)[0].tolist():
            b = self.block_of[k]
            cfg = self.blocks[b]
            if b != current:
                current = b
                if cfg.swapped[rm.GRP_REGS]:
                    running = False
                ctrl = cfg.reg("SA_PATTERN_CTRL")
                span = cfg.reg("SA_PATTERN_RANGE")
                enable = ctrl & 1
                loop = ctrl >> 1 & 1
                start = span & 0xFFF
                length = min(max(span >> 16 & 0x1FF, 1), rm.PATTERN_ENTRIES)
            number = pred1[k]
            if enable and number >= 0 and number == start:
                if running and following:
                    self.bump("pattern_cut_short")
                entry = 0
                running = True
            elif running:
                entry = following
            else:
                continue
            self.pattern_entry[k] = entry
            if entry == length - 1:
                following = 0
                running = bool(loop)
                self.bump("pattern_loop_wraps" if loop else "pattern_one_shot_ends")
            else:
                following = entry + 1
        self.bump("pattern_events", int((self.pattern_entry >= 0).sum()))

    def _pattern_ports(self, cfg, ks, p, data):
        """Aligner bits of port p after the pattern generator replaced them."""
        if not self.b.standalone:
            return data
        ctrl = cfg.reg("SA_PATTERN_CTRL")
        if not (ctrl & 1 and ctrl >> (8 + p) & 1):
            return data
        entry = self.pattern_entry[ks]
        table, known = cfg.tables["PATTERN"]
        row = np.maximum(entry, 0) * rm.PATTERN_PORTS + p
        playing = entry >= 0
        if np.any(playing & ~known[row]):
            raise ModelError("block %d: pattern entry %d of port %d played but never written"
                             % (cfg.number, int(entry[playing & ~known[row]][0]), p))
        self.bump("pattern_replaced_events", int(playing.sum()))
        return np.where(playing, table[row], 0).astype(np.uint32)

    # STAND-ALONE: BUSY_OUT AND STATUS
    def _mode_timeline(self):
        """Slave mode in force, as change cycles and values."""
        # A write before the crossing lock takes effect in its response cycle.
        changes = [(self.seg.start, 0)] + [(t, v) for t, v in self.mode_writes]
        t0 = self.t0
        if self.lock is not None:
            changes = [c for c in changes if c[0] < t0 + PHASES * self.lock]
            slave = self.slave_at.astype(np.int64)
            ks = np.nonzero(np.diff(np.concatenate([[-1], slave])))[0]
            ks = ks[ks >= self.lock]
            changes += [(t0 + PHASES * int(k) + MODE_PHASE, int(slave[k])) for k in ks]
        times = np.array([t for t, _ in changes], dtype=np.int64)
        values = np.array([v for _, v in changes], dtype=np.int64)
        order = np.argsort(times, kind="stable")
        return times[order], values[order]

    def _busy_out_causes(self, cycles):
        """The three causes of busy_out as they stand in each of `cycles` (after the phase lock)."""
        t0 = self.t0
        K = self.K

        # veto of partition 0 for the last decided event, held from the cycle after the decision
        n = (cycles - t0 - PHASES) // PHASES - 2
        inside = (n >= 0) & (n < K)
        veto0 = self.veto_src[:, 0].any(axis=1) & self.locked
        veto = np.zeros(len(cycles), dtype=bool)
        veto[inside] = veto0[n[inside]]

        # threshold busy, from the queue as RO_STATUS counts it
        s = self.periphery._segment()
        queued_at = np.array([r.queued for r in s.kept], dtype=np.int64)
        ends = np.array(s.kept_ends, dtype=np.int64)
        end = np.searchsorted(queued_at, cycles, side="left")
        start = np.searchsorted(ends, cycles - 1, side="right")
        queued = np.maximum(end - start, 0)
        spans, where = np.unique(np.stack([start, np.maximum(end, start)]), axis=1,
                                 return_inverse=True)
        span_slots = np.array([gctp_periphery.used_slots(s.kept[a:b]) for a, b in spans.T],
                              dtype=np.int64)
        used = span_slots[where.reshape(-1)]
        writes = [(self.seg.start, 0x5010)] + sorted(self.threshold_writes)
        w_times = np.array([t for t, _ in writes], dtype=np.int64)
        w_values = np.array([v for _, v in writes], dtype=np.int64)
        thresh = w_values[np.searchsorted(w_times, cycles, side="right") - 1]
        threshold = ((16 - queued < (thresh & 0x1F))
                     | (gctp_periphery.QUEUE_SLOTS - used < (thresh >> 8 & 0x7F)))

        # slave mode without the upstream lock
        m_times, m_values = self._mode_timeline()
        mode = m_values[np.searchsorted(m_times, cycles, side="right") - 1].astype(bool)
        updates = t0 + PHASES * (np.arange(K) + 2) + LOCK_PHASE
        d = np.searchsorted(updates, cycles, side="right") - 1
        lock = np.where(d >= 0, self.up_lock[np.maximum(d, 0)], False)
        return veto, threshold, mode, lock

    def _busy_out_segment(self, seg):
        """Expected busy_out from the cycle after the phase lock to the end of the segment.

        Each cause is taken as the state it holds in a cycle, and busy_out follows one cycle
        later, so it is high up to the second cycle after the first strobe."""
        t0 = seg.t0
        cycles = np.arange(t0, seg.end, dtype=np.int64)
        veto, threshold, mode, lock = self._busy_out_causes(cycles)
        level = veto | threshold | (mode & ~lock)
        level[0] = True
        level = level.astype(np.int8)
        self.bump("busy_out_edges", int(np.count_nonzero(np.diff(level))))
        self.bo_expected.append((t0 + 1, level,
                                 np.stack([veto, threshold, mode & ~lock])))
        self.bump("busy_out_veto_cycles", int(veto.sum()))
        self.bump("busy_out_threshold_cycles", int(threshold.sum()))
        alone = threshold & ~veto & ~(mode & ~lock)
        self.bump("busy_out_threshold_only_cycles", int(alone.sum()))
        self.bump("busy_out_unlocked_cycles", int((mode & ~lock).sum()))
        self.sa_live = (cycles, mode, lock, level, threshold)

        # edges of busy_out that one cause alone moves
        unlocked = mode & ~lock
        quiet = ~np.concatenate([[True], veto[:-1]]) & ~veto
        after_lock = cycles >= t0 + PHASES * self.lock if self.lock is not None \
            else np.zeros(len(cycles), dtype=bool)
        moved = np.concatenate([[False], np.diff(unlocked.astype(np.int8)) != 0])
        still = np.concatenate([[False], threshold[:-1]]) | threshold
        modes = np.concatenate([[False], np.diff(mode.astype(np.int8)) != 0])
        self.bump("busy_out_mode_change_edges", int((moved & modes & quiet & ~still
                                                      & after_lock).sum()))
        steps = np.concatenate([[False], np.diff(threshold.astype(np.int8)) != 0])
        other = np.concatenate([[True], unlocked[:-1]]) | unlocked
        written = np.isin(cycles, [t for t, _ in self.threshold_writes])
        self.bump("busy_out_threshold_write_edges", int((steps & written & quiet & ~other).sum()))
        if getattr(self, "up_l1a", None) is not None and self.K:
            self.bump("slave_l1a_in_deadtime",
                      int((self.up_l1a[:self.K] & self.veto_src[:self.K, 0, 2]).sum()))

    def _check_busy_out(self):
        st = self.st
        resets = sorted(c for c, v in st.resets if v == 0)
        if not resets or st.end is None:
            return
        first = resets[0] + 1
        last = st.end
        if not st.busy_out:
            self.error("no busy_out (BO) line in the output log of a stand-alone run")
            return
        expected = np.ones(last - first, dtype=np.int8)
        cause = np.zeros((3, last - first), dtype=bool)
        for start, level, causes in self.bo_expected:
            lo = max(start, first) - first
            hi = min(start + len(level), last) - first
            if hi > lo:
                expected[lo:hi] = level[lo + first - start:hi + first - start]
                cause[:, lo:hi] = causes[:, lo + first - start:hi + first - start]
        seen_changes = sorted(st.busy_out)
        times = np.array([c for c, _ in seen_changes], dtype=np.int64)
        values = np.array([2 if v is None else v for _, v in seen_changes], dtype=np.int8)
        cycles = np.arange(first, last, dtype=np.int64)
        idx = np.searchsorted(times, cycles, side="right") - 1
        seen = np.where(idx >= 0, values[np.maximum(idx, 0)], 2)
        bad = seen != expected
        self.bump("busy_out_cycles_compared", len(cycles))
        self.bump("busy_out_high_cycles", int((expected == 1).sum()))
        edges = np.diff(np.concatenate([[0], bad.astype(np.int8), [0]]))
        starts = np.nonzero(edges == 1)[0]
        stops = np.nonzero(edges == -1)[0]
        for n, (a, b) in enumerate(zip(starts.tolist(), stops.tolist())):
            if n == 50:
                self.mismatches.append("busy_out: %d more mismatching stretches" % (len(starts) - 50))
                break
            names = [name for j, name in enumerate(("veto", "threshold", "slave unlocked"))
                     if cause[j, a]]
            self.mismatches.append(
                "busy_out cycles %d to %d: expected %d seen %s (causes at cycle %d: %s)"
                % (first + a, first + b - 1, expected[a],
                   "x" if seen[a] == 2 else seen[a],
                   first + a, ", ".join(names) or "none"))

    def _check_sa_read(self, r, reg):
        """Reads of SA_STATUS and the upstream counters, within the table path's latency."""
        time = r["time"] - 1
        early = time - 2 * PHASES - TABLE_SLACK
        data = r["data"]
        self.bump("sa_reads")
        if reg.name == "SA_STATUS":
            sticky = 0
            known = 0
            for bit in range(4):
                sets = self.sa_sets[bit]
                timeline = self._timeline([d - PHASES for d in sets],
                                          [d + STATUS_LAG * PHASES for d in sets],
                                          [t for t, v in self.sa_clears if v >> bit & 1],
                                          self.seg.start)
                state = self._state_at(timeline, time)
                if state != UNKNOWN:
                    known |= 1 << bit
                    sticky |= state << bit
            if (data ^ sticky) & known or data & ~0xF0F:
                self.error("read SA_STATUS at cycle %d: 0x%03x, expected 0x%x in the known bits "
                           "0x%x of [3:0]" % (r["time"], data, sticky, known))
            cycles, mode, lock, level, threshold = self.sa_live
            span = (cycles >= early) & (cycles <= time)
            live = {"slave": (8, mode), "locked": (9, lock), "busy_out": (10, level),
                    "threshold_busy": (11, threshold)}
            for name, (bit, series) in live.items():
                allowed = set(series[span].astype(int).tolist()) if span.any() else {0, 1}
                if cycles[0] > early:
                    allowed |= {1} if name == "busy_out" else {0}
                    if name == "slave":
                        allowed |= {0, 1}
                if data >> bit & 1 not in allowed:
                    self.error("read SA_STATUS at cycle %d: %s %d, expected %s"
                               % (r["time"], name, data >> bit & 1, sorted(allowed)))
            self.bump("sa_status_reads_checked")
            return
        decisions = self.t0 + PHASES * (np.arange(self.K) + 3) - 1
        sure = decisions <= early - PHASES
        maybe = decisions - PHASES <= time
        if reg.name == "SA_UP_ERRORS":
            fields = (("missing words", self.sa_counts["missing"], 0xFFFF, 0),
                      ("malformed crossings", self.sa_counts["malformed"], 0xFFFF, 16))
        else:
            fields = (("dropped L1As", self.sa_counts["dropped"], None, 0),)
        for name, series, limit, shift in fields:
            lo = int(series[sure].sum())
            hi = int(series[maybe].sum())
            value = data >> shift & (0xFFFF if limit else M32)
            if limit:
                lo, hi = min(lo, limit), min(hi, limit)
                ok = lo <= value <= hi
            else:
                ok = any(lo <= v <= hi for v in (value, value + (1 << 32)))
            if not ok:
                self.error("read %s at cycle %d: %s %d, expected %d to %d"
                           % (reg.name, r["time"], name, value, lo, hi))
            elif lo == hi and lo:
                self.bump("sa_counts_exact_nonzero")
        self.bump("sa_count_reads_checked")

    # CALIBRATION ARBITER
    def _calibration_pass(self):
        K = self.K
        self.cal_type = np.zeros((K, self.b.tw_ports), dtype=np.uint8)
        self.cal_input = np.zeros((K, self.b.parts), dtype=bool)
        armed = [True] * self.b.tw_ports
        zero_run = [0] * self.b.tw_ports
        pointer = 0
        s = self.cal_sample
        active = s.any(axis=1)
        for c in range(K):
            if not active[c] and (c == 0 or not active[c - 1]) and all(armed):
                continue
            for r in range(self.b.tw_ports):
                if not armed[r]:
                    if s[c, r] == 0:
                        zero_run[r] += 1
                        if zero_run[r] >= 2:
                            armed[r] = True
                    else:
                        zero_run[r] = 0
            n = c + 1
            if c == 0 or n >= K or not self.locked[n]:
                continue
            cfg = self.blocks[self.block_of[n]]
            ctrl = cfg.reg("CAL_CTRL")
            if not ctrl >> 8 & 1:
                continue
            turn = cfg.reg("CAL_TURN")
            modulus = max(turn & 0xFFFF, 1)
            # The arbiter prepares event n one crossing early, so the event of a re-lock crossing
            # is granted on the orbit count the flywheel predicted.
            if self.pred1[n] < 0:
                continue
            orbit = (int(self.orbit_no[n - 1]) + (1 if self.pred1[n] == 0 else 0)) & M32
            if orbit % modulus != turn >> 16:
                continue
            bg_data, bg_known = cfg.tables["BUNCH_GROUP"]
            number = self.pred2[n]
            if number < 0:
                continue
            if not bg_known[number]:
                raise ModelError("calibration uses an unwritten bunch-group word %d" % number)
            if not bg_data[number] >> (ctrl & 0xF) & 1:
                continue
            enables = cfg.reg("CAL_ENABLE")
            for step in range(self.b.tw_ports):
                r = (pointer + step) % self.b.tw_ports
                if armed[r] and enables >> r & 1 and s[c, r] != 0 and s[c, r] == s[c - 1, r]:
                    self.cal_type[n, r] = s[c, r]
                    part = cfg.reg("PORT_PARTITION", r // 16) >> (2 * (r % 16)) & 3
                    if part < self.b.parts:
                        self.cal_input[n, part] = True
                    armed[r] = False
                    zero_run[r] = 0
                    pointer = (r + 1) % self.b.tw_ports
                    self.bump("cal_grants")
                    break

    # TRIGGER PATH
    def _trigger_path(self):
        K = self.K
        self.tbp = np.zeros((K, self.b.items), dtype=bool)
        self.tap = np.zeros((K, self.b.items), dtype=bool)
        self.inputs = np.zeros((K, 400), dtype=bool)
        self.align_err = np.zeros((3, self.b.in_ports, K), dtype=bool)  # missing, tag, parity
        self.align_undefined = np.zeros((self.b.in_ports, K), dtype=bool)
        self._generators()
        self._pattern_pass()
        for b, cfg in enumerate(self.blocks):
            ks = np.nonzero(self.block_of == b)[0]
            if len(ks) == 0:
                continue
            self._check_known(cfg)
            for lo in range(0, len(ks), CHUNK):
                self._block_chunk(cfg, ks[lo:lo + CHUNK])
        self.hot.resolve()
        self._prescaler()

    def _generators(self):
        K = self.K
        self.rgen = np.zeros((K, rm.RGENS), dtype=bool)
        self.pgen = np.zeros((K, rm.PGENS), dtype=bool)
        state = [None] * rm.RGENS
        started = [False] * rm.PGENS
        count = [0] * rm.PGENS
        ks = np.nonzero(self.locked)[0]
        blocks = self.block_of[ks]
        cuts = np.flatnonzero(np.diff(blocks)) + 1
        for run in np.split(ks, cuts) if len(ks) else []:
            cfg = self.blocks[self.block_of[run[0]]]
            if cfg.swapped[rm.GRP_REGS]:
                for g in range(rm.RGENS):
                    seed = cfg.reg("RGEN_SEED", g)
                    state[g] = seed if seed else SEED_ZERO_FIX
                started = [False] * rm.PGENS
            thresh = [cfg.reg("RGEN_THRESH", g) for g in range(rm.RGENS)]
            period = [cfg.reg("PGEN_PERIOD", j) for j in range(rm.PGENS)]
            start = [cfg.reg("PGEN_START", j) for j in range(rm.PGENS)]

            # random generators, one step per event
            for g in range(rm.RGENS):
                if state[g] is not None:
                    states = xorshift_sequence(np.array([state[g]], dtype=np.uint32), len(run))
                    self.rgen[run, g] = (states[:, 0] >> np.uint32(8)) < thresh[g]
                    state[g] = int(states[-1, 0])
                elif thresh[g]:
                    raise ModelError("random generator threshold set without a seed load")

            # periodic generators
            if not any(period):
                started = [False] * rm.PGENS
                continue
            fires = []
            for number in self.pred1[run].tolist():
                row = [False] * rm.PGENS
                for j in range(rm.PGENS):
                    if period[j] == 0:
                        started[j] = False
                    elif number == start[j]:
                        row[j] = True
                        started[j] = True
                        count[j] = 1
                    elif started[j]:
                        if count[j] == period[j]:
                            row[j] = True
                            count[j] = 1
                        else:
                            count[j] = (count[j] + 1) & 0xFFFF
                if number < 0:
                    row = [False] * rm.PGENS
                fires.append(row)
            self.pgen[run] = np.array(fires, dtype=bool).reshape(len(run), rm.PGENS)
        self.bump("rgen_fires", self.rgen.sum())
        self.bump("pgen_fires", self.pgen.sum())

    def _check_known(self, cfg):
        en, en_known = cfg.tables["ITEM_ENABLE"]
        used = (en & 0xF) != 0
        if not np.all(en_known):
            raise ModelError("block %d: item enables unknown" % cfg.number)
        if not used.any() and not (cfg.reg("CAL_CTRL") >> 8 & 1):
            return
        for name in ("ITEM_TERMS", "ITEM_BGMASK", "ITEM_OUTPUT", "ITEM_PRESCALE",
                     "ITEM_PSMODE"):
            data, known = cfg.tables[name]
            if np.any(used & ~known):
                i = int(np.nonzero(used & ~known)[0][0])
                raise ModelError("block %d: %s of enabled item %d was never written"
                                 % (cfg.number, name, i))
        terms, _ = cfg.tables["ITEM_TERMS"]
        term_used = np.zeros(self.b.terms, dtype=bool)
        for kk in range(4):
            sel = used & ((en >> kk) & 1).astype(bool)
            term_used[(terms[sel] >> (8 * kk)) & 0xFF] = True
        sel_data, sel_known = cfg.tables["TERM_SELECT"]
        tab_data, tab_known = cfg.tables["TERM_TABLE"]
        for t in np.nonzero(term_used)[0]:
            if not sel_known[8 * t:8 * t + 8].all() or not tab_known[32 * t:32 * t + 32].all():
                raise ModelError("block %d: term %d used but not fully written" % (cfg.number, t))
        bgmask, _ = cfg.tables["ITEM_BGMASK"]
        bg_data, bg_known = cfg.tables["BUNCH_GROUP"]
        if np.any(bgmask[used]) and not bg_known.all():
            raise ModelError("block %d: bunch-group map used but not fully written" % cfg.number)

    def _block_chunk(self, cfg, ks):
        E = len(ks)
        inputs = np.zeros((E, 512), dtype=bool)

        # ALIGNER
        number = np.where(ks == self.lock, 0, self.pred1[ks])
        for p in range(self.b.in_ports):
            acfg = cfg.reg("ALIGN_CFG", p)
            delay = acfg & 0x3F
            offset = acfg >> 8 & 0xFFF
            emask = acfg >> 24 & 1
            bitmask = cfg.reg("ALIGN_MASK", p)
            j = ks - 1 - delay
            before = j < 0
            jj = np.where(before, 0, j)
            valid = self.cap_valid[p, jj] & ~before
            data = np.where(valid, self.cap_data[p, jj], 0).astype(np.uint32)
            tag = self.cap_tag[p, jj].astype(np.int64)
            tag_err = valid & (number >= 0) & (tag != (number + offset) % self.b.orbit)
            v64 = (self.cap_data[p, jj].astype(np.uint64)
                   | (self.cap_tag[p, jj].astype(np.uint64) << np.uint64(32))
                   | (self.cap_par[p, jj].astype(np.uint64) << np.uint64(44)))
            par_err = valid & (parity64(v64) != 0)
            miss = ~valid
            err = miss | tag_err | par_err
            if emask:
                data = np.where(err, 0, data).astype(np.uint32)
            data &= np.uint32(bitmask)
            data = self._pattern_ports(cfg, ks, p, data)
            self.align_err[0, p, ks] = miss
            self.align_err[1, p, ks] = tag_err
            self.align_err[2, p, ks] = par_err
            self.align_undefined[p, ks] = number < 0
            bits = ((data[:, None] >> np.arange(32, dtype=np.uint32)[None, :]) & 1).astype(bool)
            inputs[:, 32 * p:32 * p + 32] = bits

        # INTERNAL INPUTS
        inputs[:, 384:388] = self.rgen[ks]
        inputs[:, 388:390] = self.pgen[ks]
        inputs[:, 390:390 + self.b.parts] = self.cal_input[ks]
        self.inputs[ks] = inputs[:, :400]

        en, _ = cfg.tables["ITEM_ENABLE"]
        en = en & 0xF
        if not en.any():
            return

        # TERMS: only those of enabled items
        used = np.nonzero(en)[0]
        en_used = en[used]
        item_terms, _ = cfg.tables["ITEM_TERMS"]
        slots = [((item_terms[used] >> (8 * kk)) & 0xFF).astype(np.int64) for kk in range(4)]
        uses = [((en_used >> kk) & 1).astype(bool) for kk in range(4)]
        needed = np.unique(np.concatenate([slots[kk][uses[kk]] for kk in range(4)]))
        column = np.zeros(self.b.terms, dtype=np.int64)
        column[needed] = np.arange(len(needed))
        sel_data, _ = cfg.tables["TERM_SELECT"]
        sel = sel_data.reshape(self.b.terms, 8).astype(np.int64)[needed] & 0x1FF
        tab_data, _ = cfg.tables["TERM_TABLE"]
        table = ((tab_data.reshape(self.b.terms, 32)[needed][:, :, None]
                  >> np.arange(8, dtype=np.uint32)) & 1).reshape(len(needed), 256).astype(bool)
        address = np.zeros((E, len(needed)), dtype=np.int64)
        for bit in range(8):
            address |= inputs[:, sel[:, bit]].astype(np.int64) << bit
        term = table[np.arange(len(needed))[None, :], address]

        # ITEMS
        fired = np.ones((E, len(used)), dtype=bool)
        for kk in range(4):
            fired &= term[:, column[slots[kk]]] | ~uses[kk][None, :]
        item = np.zeros((E, self.b.items), dtype=bool)
        item[:, used] = fired

        # BUNCH GROUPS
        bg_data, _ = cfg.tables["BUNCH_GROUP"]
        bgmask, _ = cfg.tables["ITEM_BGMASK"]
        number = self.pred2[ks]
        word = np.where(number >= 0, bg_data[np.maximum(number, 0)], 0).astype(np.uint32)
        tbp = np.zeros((E, self.b.items), dtype=bool)
        tbp[:, used] = fired & ((word[:, None] & (bgmask[used][None, :] & 0xFFFF)) != 0)
        self.tbp[ks] = tbp
        self.hot.add(cfg, ks, item, word)

    def _prescaler(self):
        K = self.K
        locked_ks = np.nonzero(self.locked)[0]
        if len(locked_ks) == 0:
            return
        epochs = []
        for b, cfg in enumerate(self.blocks):
            if b == 0 or cfg.swapped[rm.GRP_PRESCALE]:
                epochs.append([b])
            else:
                epochs[-1].append(b)
        ends = [cfg.start for cfg in self.blocks[1:]] + [K]
        for epoch in epochs:
            cfg = self.blocks[epoch[0]]
            q_data, _ = cfg.tables["ITEM_PRESCALE"]
            mode, _ = cfg.tables["ITEM_PSMODE"]
            q = q_data.astype(np.int64)
            det = (mode & 1).astype(bool)
            rows = []
            for b in epoch:
                ks = np.arange(self.blocks[b].start, ends[b])
                ks = ks[self.locked[ks]]
                q_eff, cut, mask = self.hot.effective(b, q)
                rows.append((b, ks, q_eff, cut, mask))

            # The lanes step on every crossing, so the random numbers of the whole epoch are drawn
            # when any block of it has a random-mode TBP.
            random_used = False
            for _, ks, q_eff, _, _ in rows:
                rsel = ~det & (q_eff > 256)
                random_used |= bool(rsel.any() and self.tbp[ks][:, rsel].any())
            state = None
            if random_used:
                if not cfg.swapped[rm.GRP_PRESCALE]:
                    raise ModelError("random-mode prescale active without a seed load")
                seeds = np.array([cfg.reg("PS_SEED", lane) for lane in range(self.b.lanes)],
                                 dtype=np.uint32)
                state = np.where(seeds == 0, SEED_ZERO_FIX, seeds).astype(np.uint32)

            # A deterministic accumulator restarts with the epoch and where the raise changes.
            carry = np.zeros(self.b.items, dtype=np.int64)
            previous = np.zeros(self.b.items, dtype=bool)
            for b, ks, q_eff, cut, mask in rows:
                carry[mask != previous] = 0
                if (mask != previous).any() and b != epoch[0]:
                    self.bump("hot_accumulator_restarts", (mask != previous).sum())
                previous = mask
                tbp = self.tbp[ks]
                tap = np.zeros_like(tbp)
                small = (q_eff > 0) & (q_eff < 256) | (~det & (q_eff == 256))
                tap[:, small] = tbp[:, small]
                if mask.any():
                    self.bump("hot_raised_tbp", tbp[:, mask].sum())

                # DETERMINISTIC
                dsel = det & (q_eff >= 256)
                if dsel.any() and len(ks):
                    counts = carry[dsel][None, :] + np.cumsum(tbp[:, dsel], axis=0, dtype=np.int64)
                    qd = q_eff[dsel][None, :]
                    accepted = (counts * 256) // qd > ((counts - 1) * 256) // qd
                    tap[:, dsel] = tbp[:, dsel] & accepted
                    carry[dsel] = counts[-1]
                    self.bump("det_tbp", tbp[:, dsel].sum())

                # RANDOM
                rsel = ~det & (q_eff > 256)
                if state is not None and len(ks):
                    items_r = np.nonzero(rsel)[0]
                    lane_of = items_r % self.b.lanes
                    slot_of = items_r // self.b.lanes
                    for c0 in range(0, len(ks), CHUNK):
                        sub = ks[c0:c0 + CHUNK]
                        r = xorshift_sequence(state, 8 * len(sub)).reshape(len(sub), 8,
                                                                           self.b.lanes)
                        state = r[-1, 7].copy()
                        if len(items_r) == 0:
                            continue
                        rnd = (r[:, slot_of, lane_of] >> np.uint32(8)).astype(np.int64)
                        acc = rnd < cut[items_r][None, :]
                        tap[c0:c0 + len(sub), items_r] = tbp[c0:c0 + len(sub)][:, items_r] & acc
                    self.bump("random_tbp", tbp[:, rsel].sum())
                self.tap[ks] = tap

    # VETO, L1A AND L1ID
    def _veto_pass(self):
        K = self.K
        self.l1a = np.zeros((K, self.b.parts), dtype=bool)
        self.ttype = np.zeros((K, self.b.parts), dtype=np.uint16)
        self.veto_src = np.zeros((K, self.b.parts, 7), dtype=bool)
        self.tap_q = np.zeros((K, self.b.parts), dtype=bool)
        self.port_part = np.zeros((K, self.b.tw_ports), dtype=np.uint8)
        self.l1id_hist = np.zeros((K, self.b.parts), dtype=np.int64)
        self.tav = np.zeros((K, self.b.items), dtype=bool)
        tap_tt = np.zeros((K, self.b.parts), dtype=np.uint16)
        for b, cfg in enumerate(self.blocks):
            ks = np.nonzero(self.block_of == b)[0]
            if len(ks) == 0:
                continue
            out, _ = cfg.tables["ITEM_OUTPUT"]
            part = out & 3
            enabled = (out >> 2 & 1).astype(bool)
            tt = (out >> 8 & 0xFF).astype(np.uint16)
            tap = self.tap[ks]
            for q in range(self.b.parts):
                members = enabled & (part == q)
                tq = tap[:, members]
                self.tap_q[ks, q] = tq.any(axis=1)
                if members.any():
                    tt_q = np.where(tq, tt[members][None, :], 0)
                    tap_tt[ks, q] = np.bitwise_or.reduce(tt_q, axis=1)
            for r in range(self.b.tw_ports):
                self.port_part[ks, r] = cfg.reg("PORT_PARTITION", r // 16) >> (2 * (r % 16)) & 3
        self._decisions(tap_tt)
        vetoed = self.veto_src.any(axis=2)
        for b, cfg in enumerate(self.blocks):
            ks = np.nonzero(self.block_of == b)[0]
            if len(ks) == 0:
                continue
            out, _ = cfg.tables["ITEM_OUTPUT"]
            part = (out & 3).astype(np.int64)
            enabled = (out >> 2 & 1).astype(bool)
            # Items of a partition the build does not have never contribute.
            present = part < self.b.parts
            column = np.minimum(part, self.b.parts - 1)
            live = np.where(self.slave_ev[ks][:, None], self.l1a[ks][:, column],
                            ~vetoed[ks][:, column])
            self.tav[ks] = self.tap[ks] & (enabled & present)[None, :] & live
        self.bump("l1a", self.l1a.sum())
        for q in range(self.b.parts):
            times = np.nonzero(self.l1a[:, q])[0]
            self.bump("window_ends", (np.diff(times) >= 65535).sum())
        self.bump("items_with_tbp", 0)
        self.bump("items_with_tav", 0)
        self.cover["items_with_tbp"] = max(self.cover["items_with_tbp"],
                                           int(self.tbp.any(axis=0).sum()))
        self.cover["items_with_tav"] = max(self.cover["items_with_tav"],
                                           int(self.tav.any(axis=0).sum()))
        firsts = np.array([cfg.start for cfg in self.blocks[1:]], dtype=np.int64)
        firsts = firsts[firsts < K]
        self.bump("l1a_ecr_boundary", (self.l1a[firsts] & self.ecr[firsts]).any(axis=1).sum())
        for b, cfg in enumerate(self.blocks):
            ks = np.nonzero(self.block_of == b)[0]
            ks = ks[ks + 2 < K]
            for q in range(self.b.parts):
                mask = np.uint64(cfg.reg("PART_BUSY_MASK", q))
                outside = (self.busy_sample[ks + 2] & ~mask) != 0
                self.bump("busy_masked_out", (outside & self.tap_q[ks, q]
                                              & ~self.veto_src[ks, q, 0]).sum())
        for s in range(7):
            self.bump("veto_source_%d" % s, (self.veto_src[:, :, s] & self.tap_q).sum())
        self.bump("bcr", self.bcr.sum())
        self.bump("ecr", self.ecr.sum())

    def _decisions(self, tap_tt):
        """L1A of every event and partition, then every veto source of every event.

        Only the L1As are decided event by event, and only where a partition has a TAP or the
        upstream decides. The sources that no L1A feeds back into are taken as arrays first,
        and dead-time and the buckets follow from the L1As once all are known."""
        K = self.K
        parts = self.b.parts
        locked_ks = np.nonzero(self.locked)[0]
        if len(locked_ks) == 0:
            return

        # SOURCES WITHOUT FEEDBACK
        busy_later = np.zeros(K, dtype=np.uint64)
        busy_later[:K - 2] = self.busy_sample[2:]
        later = np.zeros((K, parts), dtype=bool)
        later[:K - 2] = self.ondemand[2:]
        veto = self.veto_src
        spans = []
        for b, cfg in enumerate(self.blocks):
            ks = np.nonzero(self.block_of == b)[0]
            if len(ks) == 0:
                continue
            spans.append((b, cfg, ks))
            for q in range(parts):
                ctrl = cfg.reg("PART_CTRL", q)
                mask = np.uint64(cfg.reg("PART_BUSY_MASK", q))
                veto[ks, q, 0] = (busy_later[ks] & mask) != 0
                veto[ks, q, 4] = self.guard[ks, q] & bool(ctrl >> 2 & 1)
                veto[ks, q, 5] = later[ks, q]
                veto[ks, q, 6] = self.ob[ks] & bool(ctrl >> 1 & 1)
        fixed = veto[:, :, [0, 4, 5, 6]].any(axis=2)

        # EVENT BY EVENT
        tap_q = self.tap_q
        slave_ev = self.slave_ev
        deciding = (tap_q.any(axis=1) | slave_ev).tolist()
        ecr_any = self.word_ecr.any(axis=1).tolist()
        fixed_rows = fixed.tolist()
        tap_rows = tap_q.tolist()
        up_l1a = self.up_l1a.tolist()
        block_of = self.block_of.tolist()
        readout = np.zeros(K, dtype=bool)
        times = [[] for _ in range(parts)]
        none = [False] * parts
        current = -1

        # Between events that decide or count an ECR, readout busy is taken for many at once.
        active = np.flatnonzero((np.array(deciding) | np.array(ecr_any))[locked_ks]).tolist()
        done = 0
        for pos in active + [len(locked_ks)]:
            quiet = locked_ks[done:pos]
            if len(quiet):
                cuts = np.flatnonzero(np.diff(self.block_of[quiet])) + 1
                for run in np.split(quiet, cuts):
                    run_ctrl = self.blocks[block_of[run[0]]].reg("RO_CTRL")
                    readout[run] = self.periphery.readout_busy_many(run, run_ctrl)
            done = pos + 1
            if pos == len(locked_ks):
                break
            k = int(locked_ks[pos])
            b = block_of[k]
            if b != current:
                current = b
                cfg = self.blocks[b]
                pctrl = [cfg.reg("PART_CTRL", q) for q in range(parts)]
                dtime = [cfg.reg("PART_DEADTIME", q) for q in range(parts)]
                buckets = [[(cfg.reg("PART_BUCKET", (q, bb)) & 0x3F,
                             cfg.reg("PART_BUCKET", (q, bb)) >> 16) for bb in range(4)]
                           for q in range(parts)]
                ro_ctrl = cfg.reg("RO_CTRL")
            readout_busy = self.periphery.readout_busy(k, ro_ctrl)
            readout[k] = readout_busy
            if not deciding[k]:
                self.periphery.decided(k, none, ro_ctrl)
                continue
            if slave_ev[k]:
                # Local vetoes are counted but the upstream decision stands.
                lrow = [up_l1a[k]] * parts
            else:
                lrow = []
                for q in range(parts):
                    if not tap_rows[k][q] or fixed_rows[k][q]:
                        lrow.append(False)
                        continue
                    ctrl = pctrl[q]
                    d = dtime[q]
                    mine = times[q]
                    vetoed = bool(ctrl & 1) and readout_busy \
                        or d > 0 and len(mine) > 0 and k - mine[-1] <= d
                    if ctrl & 0xF0 and not vetoed:
                        for bb in range(4):
                            if ctrl >> (4 + bb) & 1:
                                limit, window = buckets[q][bb]
                                limit = min(limit, 32)
                                if limit and window and len(mine) >= limit \
                                        and k - mine[-limit] < window:
                                    vetoed = True
                    lrow.append(not vetoed)
            for q in range(parts):
                if lrow[q]:
                    times[q].append(k)
            if any(lrow) or ecr_any[k]:
                self.periphery.decided(k, lrow, ro_ctrl)
        for q in range(parts):
            self.l1a[times[q], q] = True

        # SOURCES THAT FOLLOW THE L1AS
        for b, cfg, ks in spans:
            for q in range(parts):
                ctrl = cfg.reg("PART_CTRL", q)
                d = cfg.reg("PART_DEADTIME", q)
                mine = np.array(times[q], dtype=np.int64)
                before = np.searchsorted(mine, ks, side="left")
                veto[ks, q, 1] = readout[ks] & bool(ctrl & 1)
                if d > 0:
                    last = mine[np.maximum(before - 1, 0)] if len(mine) else np.zeros_like(ks)
                    veto[ks, q, 2] = (before > 0) & (ks - last <= d)
                full = np.zeros(len(ks), dtype=bool)
                if ctrl & 0xF0:
                    for bb in range(4):
                        if not ctrl >> (4 + bb) & 1:
                            continue
                        value = cfg.reg("PART_BUCKET", (q, bb))
                        limit = min(value & 0x3F, 32)
                        window = value >> 16
                        if not (limit and window):
                            continue
                        enough = before >= limit
                        oldest = mine[np.where(enough, before - limit, 0)] if len(mine) \
                            else np.zeros_like(ks)
                        full |= enough & (ks - oldest < window)
                veto[ks, q, 3] = full

        # L1ID: ECR count above the event count, both from the start of the segment
        ecr = self.word_ecr[locked_ks].astype(np.int64)
        l1a = self.l1a[locked_ks].astype(np.int64)
        count = np.cumsum(l1a, axis=0)
        steps = np.arange(len(locked_ks))[:, None]
        reset = np.maximum.accumulate(np.where(ecr != 0, steps, -1), axis=0)
        before = np.take_along_axis(count - l1a, np.maximum(reset, 0), axis=0)
        events = count - np.where(reset >= 0, before, 0)
        ecrs = np.cumsum(ecr, axis=0)
        self.l1id_hist[locked_ks] = (ecrs & 0xFF) << 24 | (events & 0xFFFFFF)
        self.ttype = np.where(self.l1a, tap_tt, 0).astype(np.uint16)
        self.ttype[self.slave_ev] = self.up_tt[self.slave_ev][:, None]

    # PER-BLOCK COUNTERS
    def _counters(self):
        for b, cfg in enumerate(self.blocks):
            ks = np.nonzero(self.block_of == b)[0]
            if len(ks) == 0:
                continue
            entry = dict(block=cfg.number, first_orbit=cfg.first_orbit, events=int(len(ks)),
                         tbp=self.tbp[ks].sum(axis=0).tolist(),
                         tap=self.tap[ks].sum(axis=0).tolist(),
                         tav=self.tav[ks].sum(axis=0).tolist())
            parts = []
            for q in range(self.b.parts):
                vetoed = self.veto_src[ks, q].any(axis=1)
                items, bunches = self._deadtime_factors(ks, q, cfg)
                parts.append(dict(l1a=int(self.l1a[ks, q].sum()),
                                  tap=int(self.tap_q[ks, q].sum()),
                                  vetoed=int(vetoed.sum()),
                                  sources=[int(self.veto_src[ks, q, s].sum()) for s in range(7)],
                                  deadtime_items=items,
                                  deadtime_bunches=bunches))
            entry["partitions"] = parts
            entry["vector"] = self._counter_vector(ks)
            self.counters.append(entry)

    def _counter_vector(self, ks):
        """Counters of one block in the order of the counter map (3,568 values)."""
        vector = np.zeros(COUNTERS, dtype=np.int64)
        vector[0:self.b.items] = self.tbp[ks].sum(axis=0)
        vector[1024:1024 + self.b.items] = self.tap[ks].sum(axis=0)
        vector[2048:2048 + self.b.items] = self.tav[ks].sum(axis=0)
        vector[3072:3472] = self.inputs[ks].sum(axis=0)
        decided = ks[ks + 2 < self.K]
        busy = self.busy_sample[decided + 2]
        for r in range(self.b.tw_ports):
            vector[3472 + r] = int(((busy >> np.uint64(r)) & np.uint64(1)).sum())
        for q in range(self.b.parts):
            base = 3504 + 16 * q
            vetoed = self.veto_src[ks, q].any(axis=1)
            vector[base] = self.l1a[ks, q].sum()
            vector[base + 1] = self.tap_q[ks, q].sum()
            vector[base + 2] = vetoed.sum()
            vector[base + 3:base + 10] = self.veto_src[ks, q].sum(axis=0)
        return (vector & ((1 << 48) - 1)).tolist()

    def _deadtime_factors(self, ks, q, cfg):
        """Both dead-time correction factors of every item of partition q with a TAP in the block.

        From item counts f = TAV / TAP. From per-bunch dead-time, with a_b the item's TAPs and v_b
        the vetoed events of q at crossing number b over N orbits, f = sum a_b (1 - v_b / N) /
        sum a_b."""
        out, _ = cfg.tables["ITEM_OUTPUT"]
        members = ((out & 3) == q) & (out >> 2 & 1).astype(bool)
        tap = self.tap[ks][:, members]
        tav = self.tav[ks][:, members]
        numbers = self.x[ks]
        orbits = int((numbers == 0).sum())
        vetoed = np.bincount(numbers, weights=self.veto_src[ks, q].any(axis=1),
                             minlength=self.b.orbit)
        live = 1.0 - vetoed / max(orbits, 1)
        from_items = {}
        from_bunches = {}
        for n, i in enumerate(np.nonzero(members)[0]):
            taps = int(tap[:, n].sum())
            if taps == 0:
                continue
            from_items[str(i)] = float(tav[:, n].sum()) / taps
            a = np.bincount(numbers, weights=tap[:, n], minlength=self.b.orbit)
            from_bunches[str(i)] = float((a * live).sum() / a.sum())
        return from_items, from_bunches

    # MONITORING PORT
    def _counter_series(self, index, ks):
        """Per event of ks, whether counter `index` counts it."""
        zeros = np.zeros(len(ks), dtype=bool)
        if index < 3 * 1024:
            kind, item = divmod(index, 1024)
            if item >= self.b.items:
                return zeros
            return (self.tbp, self.tap, self.tav)[kind][ks, item]
        if index < 3472:
            return self.inputs[ks, index - 3072]
        if index < 3504:
            r = index - 3472
            later = ks + 2
            busy = np.where(later < self.K, self.busy_sample[np.minimum(later, self.K - 1)], 0)
            return ((busy.astype(np.uint64) >> np.uint64(r)) & np.uint64(1)).astype(bool)
        q, k = divmod(index - 3504, 16)
        if q >= self.b.parts:
            return zeros
        if k == 0:
            return self.l1a[ks, q]
        if k == 1:
            return self.tap_q[ks, q]
        if k == 2:
            return self.veto_src[ks, q].any(axis=1)
        if k < 10:
            return self.veto_src[ks, q, k - 3]
        return zeros

    def _channel_series(self, sel, ks):
        """Per event of ks, whether a channel with selection `sel` counts it, and whether the
        selection has one reading only."""
        zeros = np.zeros(len(ks), dtype=bool)
        kind = sel & 7
        index = sel >> 4 & 0x3FF
        if kind in (1, 2, 3):
            if index >= self.b.items:
                return zeros, True
            return (self.tbp, self.tap, self.tav)[kind - 1][ks, index], True
        if kind == 4:
            # Only bits 5:4 carry the partition; other index bits are left unchecked.
            q = index & 3
            mask = sel >> 16 & 0x7F
            if q >= self.b.parts or mask == 0:
                return zeros, index >> 2 == 0
            use = np.array([bool(mask >> s & 1) for s in range(7)])
            return self.veto_src[ks, q][:, use].any(axis=1), index >> 2 == 0
        if kind == 5:
            r = index & 0x1F
            if r >= self.b.tw_ports:
                return zeros, index >> 5 == 0
            return self._counter_series(3472 + r, ks), index >> 5 == 0
        return zeros, True

    def _block_vector(self, b):
        if b not in self.mon_vectors:
            ks = np.nonzero(self.block_of == b)[0]
            self.mon_vectors[b] = np.array(self._counter_vector(ks), dtype=np.int64)
        return self.mon_vectors[b]

    def _block_hist(self, b):
        """Bins of every channel of block b, and which channels have one reading only."""
        if b not in self.mon_hists:
            ks = np.nonzero(self.block_of == b)[0]
            numbers = self.x[ks]
            cfg = self.blocks[b]
            bins = np.zeros((CHANNELS, self.b.orbit), dtype=np.int64)
            known = np.ones(CHANNELS, dtype=bool)
            for c in range(CHANNELS):
                series, known[c] = self._channel_series(cfg.reg("HIST_SEL", c), ks)
                if series.any():
                    bins[c] = np.bincount(numbers[series], minlength=self.b.orbit)
                if not known[c]:
                    self.bump("hist_channels_unchecked")
            self.mon_hists[b] = (bins, known)
        return self.mon_hists[b]

    def _open_bound(self, b, index, crossing):
        """Events of block b up to local crossing `crossing` that counter `index` counts."""
        if b not in self.mon_series:
            self.mon_series[b] = np.nonzero(self.block_of == b)[0]
        ks = self.mon_series[b]
        n = np.searchsorted(ks, crossing, side="right")
        return int(np.count_nonzero(self._counter_series(index, ks[:n]))) if n > 0 else 0

    def _monitor_windows(self, seg):
        """Cycle windows of the set changeovers, drain ends and record pushes of a segment."""
        t0 = seg.t0
        never = seg.end + 1
        self.mon_closes = []
        # The closed set of a block stops being ready when the next boundary queues its record,
        # three crossings before the counter engine changes over to the next set.
        for j in range(1, len(self.blocks)):
            start = t0 + PHASES * (self.blocks[j].start + DRAIN_START)
            boundary = t0 + PHASES * self.blocks[j].start
            self.mon_closes.append(dict(block=j - 1, start=(start, start + PHASES),
                                        boundary=(boundary - PHASES, boundary + PHASES),
                                        end=(start, start + PHASES * (DRAIN_LIMIT + 1))))
        for n, c in enumerate(self.mon_closes):
            following = self.mon_closes[n + 1]["boundary"] if n + 1 < len(self.mon_closes) \
                else (never, never)
            c["possible"] = (c["end"][0], following[1])
            c["sure"] = (c["end"][1], following[0])
        self.mon_close_spans = [(c["block"],) + c["possible"] + c["sure"] for c in self.mon_closes]
        self.mon_close_marks = sorted(set(span[1] for span in self.mon_close_spans)
                                      | set(span[4] for span in self.mon_close_spans))
        self.mon_states = {}
        self.mon_opens = []
        for j, cfg in enumerate(self.blocks):
            if j == 0:
                self.mon_opens.append((seg.start, seg.start))
            else:
                start = t0 + PHASES * (cfg.start + DRAIN_START)
                self.mon_opens.append((start, start + PHASES))
        self.mon_pushes = []
        for k, record in self.records:
            tp = t0 + PHASES * k
            self.mon_pushes.append((tp - PHASES, tp + STATUS_LAG * PHASES, record))

        # every change of what a beat reads, for beats held across one
        changes = sorted([c["boundary"] for c in self.mon_closes]
                         + [c["start"] for c in self.mon_closes] + self.mon_opens[1:]
                         + [(lo, hi) for lo, hi, _ in self.mon_pushes])
        self.mon_change_lo = [lo for lo, _ in changes]
        self.mon_change_hi_min = [hi for _, hi in changes]
        for n in range(len(changes) - 2, -1, -1):
            following = self.mon_change_hi_min[n + 1]
            self.mon_change_hi_min[n] = min(self.mon_change_hi_min[n], following)

    def _held_across_change(self, valid, taken):
        """Whether a beat presented in `valid` and taken in `taken` spans a change."""
        n = bisect.bisect_right(self.mon_change_lo, valid)
        return n < len(self.mon_change_lo) and self.mon_change_hi_min[n] < taken

    def _closed_state(self, a, v):
        """Blocks whose closed set may be readable in [a, v], and whether it may be not ready."""
        # v matters only by the edges of the spans that it has passed
        key = (a, bisect.bisect_right(self.mon_close_marks, v))
        if key not in self.mon_states:
            blocks = []
            sure = False
            for block, lo, hi, sure_lo, sure_hi in self.mon_close_spans:
                if lo <= v and a < hi:
                    blocks.append(block)
                if sure_lo <= a and v < sure_hi:
                    sure = True
            self.mon_states[key] = (tuple(blocks), not sure)
        return self.mon_states[key]

    def _open_blocks(self, a, v):
        out = []
        for j, (lo, _) in enumerate(self.mon_opens):
            hi = self.mon_opens[j + 1][1] if j + 1 < len(self.mon_opens) else self.seg.end + 1
            if lo <= v and a < hi:
                out.append(j)
        return out

    def _monitor_pass(self, seg):
        self.mon_vectors = {}
        self.mon_hists = {}
        self.mon_beats = {}
        self.mon_series = {}
        self.mon_pops = []  # (earliest, latest) of each record removed
        self.mon_drops = []  # earliest cycle of each record dropped on a full queue
        self.mon_kept = []
        self.mon_head = 0
        self.mon_pushed = 0
        self.mon_maybe = set()  # kept records that a full queue may have dropped instead
        self.mon_found_empty = False  # the last lone beat at 0x020000 found the queue empty
        self.mon_read_sets = {}
        self.bunch_tav.begin()
        self._monitor_windows(seg)
        for burst in self.st.mon_bursts:
            if seg.start <= burst["time"] < seg.end:
                burst["seen"] = True
                self._check_burst(burst, seg)
        self.bunch_tav.segment_done(seg)
        self._admit_pushes(seg.end + 1)
        for w in self.st.mon_writes:
            if seg.start <= w["time"] < seg.end:
                w["seen"] = True
                self.bump("mon_writes")
                if w["resp"] != SLVERR:
                    self.error("monitoring write to 0x%06x at cycle %d: BRESP %d, expected SLVERR"
                               % (w["addr"], w["time"], w["resp"]))
        for f in self.st.factors:
            if seg.start <= f["time"] < seg.end:
                f["seen"] = True
                self._check_factor(f)
        for b, seen in self.mon_read_sets.items():
            if len(seen["closed"]) == COUNTERS and len(seen["packed"]) == 12 * self.b.orbit:
                self.bump("blocks_read_whole")
            if len(seen["hist"]) == 24 * self.b.orbit:
                self.bump("blocks_read_32bit")

    def _admit_pushes(self, until):
        """Takes in the record pushes that are sure to have happened before cycle `until`."""
        pushes = self.mon_pushes
        while self.mon_pushed < len(pushes) and pushes[self.mon_pushed][1] < until:
            lo, hi, record = self.mon_pushes[self.mon_pushed]
            self.mon_pushed += 1
            outstanding = len(self.mon_kept) - self.mon_head
            if outstanding >= RECORD_QUEUE:
                self.mon_drops.append(lo)
                self.bump("records_lost")
            else:
                # The removal that made room may have come after the push, which the full queue
                # then dropped. The push cycle and the fetch of the removing beat are known only
                # to a few cycles, so the reads that follow decide which it was.
                if outstanding == RECORD_QUEUE - 1 and self.mon_pops and self.mon_pops[-1][1] > lo:
                    self.mon_maybe.add(len(self.mon_kept))
                    self.bump("records_exchanged")
                self.mon_kept.append((lo, hi, record))

    def _settle_head(self, a, fits):
        """Decides a record that a full queue may have dropped, once a beat reads the head."""
        self._admit_pushes(a)
        head = self.mon_head
        if head >= len(self.mon_kept) or head not in self.mon_maybe:
            return
        self.mon_maybe.discard(head)
        if fits(self.mon_kept[head][2]):
            self.bump("records_exchange_kept")
            return
        self.bump("records_exchange_dropped")
        self.bump("records_lost")
        self.mon_drops.append(self.mon_kept[head][0])
        del self.mon_kept[head]
        self.mon_maybe = set(n - 1 if n > head else n for n in self.mon_maybe)

    def _record_head(self, a, v):
        """The oldest record as a beat in [a, v] may find it: (record or None, may be empty)."""
        self._admit_pushes(a)
        if self.mon_head < len(self.mon_kept):
            return self.mon_kept[self.mon_head][2], False
        if self.mon_pushed < len(self.mon_pushes) and self.mon_pushes[self.mon_pushed][0] <= v:
            if len(self.mon_kept) - self.mon_head >= RECORD_QUEUE - 1:
                raise ModelError("record push near a full queue races a read")
            return self.mon_pushes[self.mon_pushed][2], True
        return None, True

    def _take_record(self, record, a, v):
        if self.mon_head >= len(self.mon_kept):
            # the racing push was seen by the read, so it is in the queue from now on
            self.mon_kept.append(self.mon_pushes[self.mon_pushed])
            self.mon_pushed += 1
        self.mon_head += 1
        self.mon_pops.append((a, v))
        self.bump("records_read")

    def _check_burst(self, burst, seg):
        beats = burst["beats"]
        count = burst["len"] + 1
        what = "monitoring burst 0x%06x+%d id %x at cycle %d" % (burst["addr"], count, burst["id"],
                                                                 burst["time"])
        if len(beats) != count:
            cut = any(a >= burst["time"] and a >= seg.end for a in self.st.mon_aborts)
            if len(beats) > count or not cut:
                self.error("%s: %d beats, expected %d" % (what, len(beats), count))
        self.bump("mon_bursts")
        well_formed = burst["size"] == 3 and burst["burst"] == 1
        last = burst["time"]
        pending = None  # a beat at 0x020000 waiting for the beat that follows it
        for n, (valid, taken, addr, resp, data) in enumerate(beats):
            a = burst["time"]
            expect_addr = (burst["addr"] + 8 * n) & MON_ADDR_MASK
            if well_formed and addr != expect_addr:
                self.error("%s beat %d logged at 0x%06x, expected 0x%06x" % (what, n, addr,
                                                                             expect_addr))
            where = BeatPlace(what, n, addr, valid)
            if data is None:
                self.error(where + ": RDATA unknown")
                last = taken
                continue
            region = mon_decode(addr, self.b.orbit, self.b.items) if well_formed else None
            if region is not None and self._held_across_change(valid, taken):
                self.bump("mon_%s_beats_held_across_change" % region[0])
            if pending is not None and region != ("record", 1):
                self._record_first_alone(*pending)
                pending = None
            if region is None:
                self.bump("mon_slverr_beats")
                if well_formed and addr >= MON_TAV:
                    self.bunch_tav.unmapped(addr)
                if resp != SLVERR or data != 0:
                    self.error(where + ": RRESP %d data 0x%016x, expected SLVERR and 0 (%s)"
                               % (resp, data, "unmapped" if well_formed else "size or burst type"))
            elif region[0] == "tav":
                self.bunch_tav.beat(region, a, valid, resp, data, where)
                if n:
                    self.bunch_tav.next_pair(beats[n - 1][2], region)
            elif region[0] in ("closed", "hist", "packed", "mask"):
                self._check_closed_beat(region, a, valid, resp, data, where)
            elif region[0] == "open":
                self._check_open_beat(region[1], a, valid, resp, data, where)
                wait = valid - max(last, burst["time"])
                self.cover["open_read_wait_max"] = max(self.cover.get("open_read_wait_max", 0),
                                                       wait)
                if wait > PHASES + OPEN_READ_LATENCY:
                    self.error(where + ": open-set beat waited %d cycles, at most %d allowed"
                               % (wait, PHASES + OPEN_READ_LATENCY))
            elif region == ("record", 0):
                pending = (a, valid, resp, data, where)
            else:
                if pending is not None:
                    self._record_pair(pending, (a, valid, resp, data, where))
                    pending = None
                else:
                    self._record_second_alone(a, valid, resp, data, where)
            last = taken
        if pending is not None:
            self._record_first_alone(*pending)

    def _check_closed_beat(self, region, a, v, resp, data, where):
        blocks, may_be_empty = self._closed_state(a, v)
        kind = region[0]
        if kind == "closed":
            self.bunch_tav.counter_seen(blocks, region[1], resp, data)
        if resp == SLVERR:
            self.bump("mon_closed_slverr")
            if data != 0:
                self.error(where + ": SLVERR with data 0x%016x, expected 0" % data)
            if not may_be_empty:
                self.mismatches.append("data corruption: %s: SLVERR while the closed set of block "
                                       "%d is ready" % (where, self.blocks[blocks[0]].number))
            return
        if resp != 0:
            self.error(where + ": RRESP %d" % resp)
            return
        if not blocks:
            self.error(where + ": OKAY while MON_STATUS.closed_ready is 0 (no drain has ended)")
            return
        expected = []
        for b in blocks:
            value, mask = self._closed_value(b, region)
            expected.append((b, value, mask))
            if (data ^ value) & mask == 0:
                self.bump(BEAT_COUNTS[kind])
                seen = self.mon_read_sets.get(b)
                if seen is None:
                    seen = self.mon_read_sets[b] = {"closed": set(), "hist": set(),
                                                    "packed": set(), "mask": set()}
                seen[kind].add(region[1:])
                return
        b, value, mask = expected[-1]
        self.mismatches.append("data corruption: %s: block %d %s, expected 0x%016x seen 0x%016x%s"
                               % (where, self.blocks[b].number, describe_region(region), value,
                                  data, "" if mask == (1 << 64) - 1 else
                                  " (mask 0x%016x)" % mask))

    def _closed_value(self, b, region):
        full = (1 << 64) - 1
        if region[0] == "closed":
            return int(self._block_vector(b)[region[1]]), full
        if region[0] == "mask":
            value = self.hot.closed_mask(b, region[1])
            if value:
                self.bump("mon_mask_beats_nonzero")
            return value, full
        values, masks = self._block_beats(b)[region[0]]
        return values[region[1]][region[2]], masks[region[2]]

    def _block_beats(self, b):
        """Histogram beats of block b as read, 32-bit and packed: values by crossing and column,
        and the mask of the bits known in each column."""
        if b not in self.mon_beats:
            bins, known = self._block_hist(b)
            wide = (bins & M32).astype(np.uint64)
            hist = wide[0::2] | wide[1::2] << np.uint64(32)
            narrow = np.minimum(bins, 0xFFFF).astype(np.uint64)
            packed = (narrow[0::4] | narrow[1::4] << np.uint64(16) | narrow[2::4] << np.uint64(32)
                      | narrow[3::4] << np.uint64(48))
            hist_masks = [(M32 if known[2 * column] else 0)
                          | (M32 << 32 if known[2 * column + 1] else 0)
                          for column in range(CHANNELS // 2)]
            packed_masks = [sum(0xFFFF << (16 * j) for j in range(4) if known[4 * column + j])
                            for column in range(CHANNELS // 4)]
            self.mon_beats[b] = {"hist": (hist.T.tolist(), hist_masks),
                                 "packed": (packed.T.tolist(), packed_masks)}
        return self.mon_beats[b]

    def _check_open_beat(self, index, a, v, resp, data, where):
        self.bump("mon_open_beats")
        if resp != 0:
            self.error(where + ": RRESP %d for the open set, expected OKAY" % resp)
            return
        crossing = (v - self.t0) // PHASES
        bound = 0
        blocks = self._open_blocks(a, v)
        for b in blocks:
            bound = max(bound, self._open_bound(b, index, crossing))
        if len(blocks) > 1 and blocks[-1] >= 2:
            self.bump("mon_open_across_boundary")  # a change-over after the first drain
        if data > bound:
            self.mismatches.append("data corruption: %s: open counter %d read %d, more than the "
                                   "%d events of its block so far" % (where, index, data, bound))
        elif data:
            self.bump("mon_open_nonzero")

    def _record_values(self, record):
        number, first, orbits = record[:3]
        raised = int(record[3]) if len(record) > 3 else 0
        return (number & M32) | (first & M32) << 32, orbits & M32 | raised << 32

    def _record_first_alone(self, a, v, resp, data, where):
        self._settle_head(a, lambda record: self._record_values(record)[0] == data)
        record, may_be_empty = self._record_head(a, v)
        allowed = set()
        if record is not None:
            allowed.add(self._record_values(record)[0])
        if may_be_empty:
            allowed.add(0)
        self._record_check(where, resp, data, allowed)
        self.mon_found_empty = resp == 0 and data == 0 and may_be_empty

    def _record_second_alone(self, a, v, resp, data, where):
        self._settle_head(a, lambda record: self._record_values(record)[1] == data)
        record, may_be_empty = self._record_head(a, v)
        found_empty = self.mon_found_empty
        self.mon_found_empty = False
        if record is not None and data == self._record_values(record)[1] and resp == 0:
            if found_empty:
                self.bump("records_lone_after_empty")
            self._take_record(record, a, v)
            return
        allowed = {RECORD_EMPTY} if may_be_empty else set()
        if record is not None:
            allowed.add(self._record_values(record)[1])
        self._record_check(where, resp, data, allowed)

    def _record_pair(self, first, second):
        a, v, resp, data, where = first
        _, v2, resp2, data2, where2 = second
        self.mon_found_empty = False
        self._settle_head(a, lambda record: self._record_values(record)[0] == data)
        record, may_be_empty = self._record_head(a, v)
        if record is not None and not (data2 == RECORD_EMPTY and may_be_empty):
            head, tail = self._record_values(record)
            self._record_check(where, resp, data, {head})
            if self._record_check(where2, resp2, data2, {tail}):
                self._take_record(record, a, v2)
            return
        self._record_check(where, resp, data, {0})
        self._record_check(where2, resp2, data2, {RECORD_EMPTY})

    def _record_check(self, where, resp, data, allowed):
        self.bump("mon_record_beats")
        if resp != 0 or data not in allowed:
            self.mismatches.append("data corruption: %s: block record RRESP %d data 0x%016x, "
                                   "expected OKAY and one of %s"
                                   % (where, resp, data, ", ".join("0x%016x" % x
                                                                   for x in sorted(allowed))))
            return False
        return True

    def _check_mon_status(self, r):
        t = r["time"] - 1
        blocks, may_be_empty = self._closed_state(t, t)
        ready = set()
        if blocks:
            ready.add(1)
        if may_be_empty:
            ready.add(0)
        unsettled = [self.mon_kept[n][0] for n in self.mon_maybe]
        pushed_sure = sum(1 for lo, hi, _ in self.mon_kept if hi <= t) \
            - sum(1 for lo in unsettled if lo <= t)
        pushed_maybe = sum(1 for lo, hi, _ in self.mon_pushes if lo <= t) \
            - sum(1 for lo in self.mon_drops if lo <= t)
        popped_sure = sum(1 for a, v in self.mon_pops if v < t)
        popped_maybe = sum(1 for a, v in self.mon_pops if a <= t)
        low = max(pushed_sure - popped_maybe, 0)
        high = min(max(pushed_maybe - popped_sure, 0), RECORD_QUEUE)
        lost = {1} if any(lo + 4 * PHASES < t for lo in self.mon_drops) else {0}
        if any(lo <= t for lo in self.mon_drops + unsettled):
            lost.add(1)
        data = r["data"]
        self.bump("mon_status_reads")
        fields = (data & 1, data >> 1 & 0x1F, data >> 6 & 1)
        if fields[0] not in ready or not low <= fields[1] <= high or fields[2] not in lost \
                or data >> 7:
            self.error("read MON_STATUS at cycle %d: 0x%02x (closed_ready %d, %d records, "
                       "lost %d), expected closed_ready in %s, %d to %d records, lost in %s"
                       % (r["time"], data, fields[0], fields[1], fields[2], sorted(ready), low,
                          high, sorted(lost)))
        elif len(ready) == 1 and low == high:
            self.bump("mon_status_exact")
            if fields[0]:
                self.bump("mon_status_exact_ready")

    def _check_factor(self, f):
        matches = [b for b, cfg in enumerate(self.blocks) if cfg.number == f["block"]]
        if not matches:
            self.error("correction factors logged for block %d, which the model does not have"
                       % f["block"])
            return
        b = matches[-1]
        cfg = self.blocks[b]
        ks = np.nonzero(self.block_of == b)[0]
        out, _ = cfg.tables["ITEM_OUTPUT"]
        item = f["item"]
        q = int(out[item] & 3)
        items, bunches = self._deadtime_factors(ks, q, cfg)
        key = str(item)
        where = "block %d item %d" % (f["block"], item)
        if key not in items:
            if f["items"] >= 0 or f["bunches"] >= 0:
                self.mismatches.append("data corruption: %s: software found correction factors "
                                       "%.9f and %.9f for an item with no TAP in the model"
                                       % (where, f["items"], f["bunches"]))
            return
        self.bump("factor_checks")
        for name, mine, seen in (("item counts", items[key], f["items"]),
                                 ("per-bunch dead-time", bunches[key], f["bunches"])):
            if abs(mine - seen) > FACTOR_EXACT:
                self.mismatches.append("data corruption: %s: correction factor from %s is %.12f "
                                       "from what software read, %.12f in the model"
                                       % (where, name, seen, mine))
        taps = int(self.tap[ks, item].sum())
        limit = factor_tolerance(bunches[key], taps)
        if limit is None:
            return
        # After a re-lock some bunches occur once less than the N orbits of the block, so the
        # per-bunch factor is biased and the two need not agree.
        visits = np.bincount(self.x[ks], minlength=self.b.orbit)
        if (visits != int((self.x[ks] == 0).sum())).any():
            self.bump("factor_agreements_skipped")
            return
        self.bump("factor_agreements")
        if abs(items[key] - bunches[key]) > limit:
            self.error("%s: the two correction factors %.6f and %.6f differ by more than %.6f "
                       "(%d TAPs)" % (where, items[key], bunches[key], limit, taps))

    # TIMING WORDS
    def expected_words(self):
        K = self.K
        words = np.zeros((K, self.b.tw_ports), dtype=np.uint32)
        ev = np.arange(K) - LATENCY
        ok = ev >= 0
        ok[ok] = self.locked[ev[ok]]
        e = ev[ok]
        part = self.port_part[e].astype(np.uint32)
        rows = np.arange(len(e))[:, None]
        pad = np.zeros((len(e), 4 - self.b.parts), dtype=np.uint32)
        l1a = np.hstack([self.l1a[e].astype(np.uint32), pad])[rows, part]
        tt = np.hstack([self.ttype[e].astype(np.uint32), pad])[rows, part]
        ecr = np.hstack([self.word_ecr[e].astype(np.uint32), pad])[rows, part]
        bcr = self.word_bcr[e].astype(np.uint32)[:, None]
        cal = self.cal_type[e].astype(np.uint32)
        words[ok] = l1a | part << 1 | tt << 3 | bcr << 11 | ecr << 12 | cal << 13
        return words

    def _compare(self, seg, tw_used):
        K = self.K
        t0 = seg.t0
        expected = self.expected_words()
        lo = np.searchsorted(self.tw_cycles, seg.start)
        hi = np.searchsorted(self.tw_cycles, seg.end)
        tw_used[lo:hi] = True
        before = self.tw_cycles[lo:hi] < t0
        if before.any():
            self.error("m_tw_valid high at cycle %d before the phase lock"
                       % self.tw_cycles[lo:hi][before][0])
        seen_at = {}
        for n in range(lo, hi):
            t, value = self.tw[n]
            if t < t0:
                continue
            off = (t - t0) % PHASES
            if self.tw_offset is None:
                self.tw_offset = off
                if off != 0:
                    self.error("m_tw_valid at phase %d (cycle %d), expected with the strobe"
                               % (off, t))
            if off != self.tw_offset:
                self.error("m_tw_valid at cycle %d is at phase %d, earlier crossings at %d"
                           % (t, off, self.tw_offset))
                continue
            c = (t - t0) // PHASES
            if c in seen_at:
                self.error("two timing words in crossing %d" % c)
            seen_at[c] = value
        off = self.tw_offset or 0
        last_c = min((seg.end - 1 - t0 - off) // PHASES, K - 1)
        seen = np.zeros((K, self.b.tw_ports), dtype=np.uint32)
        present = np.zeros(K, dtype=bool)
        for c, value in seen_at.items():
            present[c] = True
            seen[c] = np.frombuffer(value.to_bytes(2 * self.b.tw_ports, "little"), dtype="<u2")
        absent = np.nonzero(~present[:last_c + 1])[0]
        if present[0]:
            self.error("m_tw_valid with the first strobe (cycle %d); the first comes with the "
                       "second strobe" % t0)
        for c in absent:
            if c == 0:
                continue
            self.error("no m_tw_valid in crossing %d (cycle %d)" % (c, t0 + PHASES * c + off))
        self.compared_words += int(present.sum())
        bad = (seen != expected) & present[:, None]
        for c, r in zip(*np.nonzero(bad)):
            self._mismatch(int(c), int(r), int(expected[c, r]), int(seen[c, r]))
        self.bump("crossings_compared", int(present.sum()))

    def _mismatch(self, c, r, exp, seen):
        ev = c - LATENCY
        number = int(self.x[ev]) if ev >= 0 else -1
        fields = []
        for name, lo_bit, width in (("l1a", 0, 1), ("partition", 1, 2), ("ttype", 3, 8),
                                    ("bcr", 11, 1), ("ecr", 12, 1), ("cal", 13, 3)):
            mask = (1 << width) - 1
            a = exp >> lo_bit & mask
            b = seen >> lo_bit & mask
            if a != b:
                fields.append("%s %x->%x" % (name, a, b))
        text = ("crossing %d (cycle %d, event %d, bcid %d, block %d) port %d: expected 0x%04x "
                "seen 0x%04x [%s]" % (c, self.t0 + PHASES * c + (self.tw_offset or 0), ev, number,
                                      self.blocks[self.block_of[ev]].number if ev >= 0
                                      and self.block_of[ev] >= 0 else -1,
                                      r, exp, seen, ", ".join(fields)))
        self.mismatches.append(text)

    # STATUS, ALIGN_ERRFLAGS AND IRQ
    def _status_set(self, bit, earliest, latest=None):
        if latest is None:
            latest = earliest + STATUS_LAG * PHASES
        self.status_sets[bit].append((earliest, latest))

    def _align_sets(self):
        """Intervals in which each port's error flag is set, one per error event or overrun."""
        t0 = self.t0
        per_port = []
        for p in range(self.b.in_ports):
            ks = np.nonzero(self.align_err[:, p].any(axis=0) & self.locked)[0]
            earliest = [t0 + PHASES * (ks - ALIGN_LEAD)]
            latest = [t0 + PHASES * (ks + STATUS_LAG)]
            cycles = self.overrun_cycles[p]
            crossing = np.minimum((cycles - t0) // PHASES, self.K - 1)
            cycles = cycles[(cycles >= t0) & self.locked[crossing]]
            earliest.append(cycles)
            latest.append(cycles + STATUS_LAG * PHASES)
            per_port.append((np.concatenate(earliest), np.concatenate(latest)))
        return per_port

    @staticmethod
    def _timeline(earliest, latest, clears, start):
        """State of a sticky flag over time: 0, 1 or UNKNOWN, as change times and values.

        A set lands somewhere in [earliest, latest], and a clear takes effect at its cycle."""
        order = np.argsort(earliest, kind="stable")
        earliest = np.asarray(earliest, dtype=np.int64)[order]
        latest = np.asarray(latest, dtype=np.int64)[order]
        merged = []
        for e, l in zip(earliest.tolist(), latest.tolist()):
            if merged and e <= merged[-1][1]:
                merged[-1][1] = max(merged[-1][1], l)
            else:
                merged.append([e, l])
        events = [(c, 0) for c in clears]
        events += [(e, 1) for e, _ in merged] + [(l, 2) for _, l in merged]
        events.sort()
        times = [start]
        values = [0]
        state = 0
        is_open = False
        straddled = False
        for t, kind in events:
            if kind == 0:
                if is_open:
                    state = UNKNOWN
                    straddled = True
                else:
                    state = 0
            elif kind == 1:
                is_open = True
                straddled = False
                if state == 0:
                    state = UNKNOWN
            else:
                is_open = False
                if not straddled:
                    state = 1
            if times[-1] == t:
                values[-1] = state
            elif values[-1] != state:
                times.append(t)
                values.append(state)
        return np.array(times, dtype=np.int64), np.array(values, dtype=np.int64)

    @staticmethod
    def _state_at(timeline, time):
        times, values = timeline
        return int(values[np.searchsorted(times, time, side="right") - 1])

    def _status_timelines(self, seg):
        start = seg.start
        status_clears = self.clears["STATUS"]
        flag_clears = self.clears["ALIGN_ERRFLAGS"]
        per_port = self._align_sets()
        self.flag_timelines = []
        for p, (earliest, latest) in enumerate(per_port):
            clears = [t for t, data in flag_clears if data >> p & 1]
            self.flag_timelines.append(self._timeline(earliest, latest, clears, start))
        self.status_timelines = []
        for bit in range(STATUS_BITS):
            if bit == ST_ALIGN_ERROR:
                earliest = np.concatenate([e for e, _ in per_port])
                latest = np.concatenate([l for _, l in per_port])
            else:
                sets = self.status_sets[bit]
                earliest = np.array([e for e, _ in sets], dtype=np.int64)
                latest = np.array([l for _, l in sets], dtype=np.int64)
            clears = [t for t, data in status_clears if data >> bit & 1]
            timeline = self._timeline(earliest, latest, clears, start)
            if bit == ST_FREQ_DONE:
                timeline = (np.array([start], dtype=np.int64), np.array([UNKNOWN]))
            self.status_timelines.append(timeline)

    def _check_flag_read(self, r, name, timelines):
        time = r["time"] - 1
        known = 0
        expect = 0
        for bit, timeline in enumerate(timelines):
            state = self._state_at(timeline, time)
            if state != UNKNOWN:
                known |= 1 << bit
                expect |= state << bit
        self.bump("flag_reads")
        if (r["data"] ^ expect) & known:
            self.error("read %s at cycle %d: 0x%03x, expected 0x%03x in the known bits 0x%03x"
                       % (name, r["time"], r["data"], expect, known))
            return
        exact = (1 << len(timelines)) - 1
        if name == "STATUS":
            exact &= ~(1 << ST_FREQ_DONE)
        if known & exact == exact:
            self.bump("%s_exact" % name.lower())
            for bit in range(len(timelines)):
                if expect >> bit & 1:
                    self.bump("%s_exact_bit_%d" % (name.lower(), bit))

    def _check_irq(self, seg):
        """irq against the OR of STATUS AND IRQ_MASK, wherever the model knows that value."""
        start = seg.start + RESET_SETTLE
        end = seg.end
        masks = sorted(self.irq_mask_changes)
        points = sorted(set([start] + [t for t, _ in masks]
                            + [int(t) for tl in self.status_timelines for t in tl[0]]))
        points = [t for t in points if t < end]
        mask_times = np.array([t for t, _ in masks], dtype=np.int64)
        mask_values = [v for _, v in masks]
        expected_t = []
        expected_v = []
        for t in points:
            mask = mask_values[np.searchsorted(mask_times, t, side="right") - 1]
            sure = False
            possible = False
            for bit, timeline in enumerate(self.status_timelines):
                if mask >> bit & 1:
                    state = self._state_at(timeline, t)
                    sure |= state == 1
                    possible |= state != 0
            value = 1 if sure else (0 if not possible else UNKNOWN)
            if not expected_v or expected_v[-1] != value:
                expected_t.append(max(t, start))
                expected_v.append(value)
        if not expected_t:
            return
        seen = [(c, v) for c, v in self.st.irq if c < end]
        seen_t = np.array([c for c, _ in seen], dtype=np.int64)
        seen_v = [v for _, v in seen]
        expected_t = np.array(expected_t, dtype=np.int64)
        grid = np.unique(np.concatenate([expected_t, expected_t + IRQ_LAG, seen_t, [start]]))
        grid = grid[(grid >= start) & (grid < end)]
        reported = 0
        for n, t in enumerate(grid.tolist()):
            stop = int(grid[n + 1]) if n + 1 < len(grid) else end
            e = np.searchsorted(expected_t, t, side="right") - 1
            if e < 0 or t - expected_t[e] < IRQ_LAG and e > 0:
                continue
            value = expected_v[e]
            if value == UNKNOWN:
                continue
            i = np.searchsorted(seen_t, t, side="right") - 1
            level = seen_v[i] if i >= 0 else None
            if level == value:
                self.bump("irq_%s_cycles" % ("high" if value else "low"), stop - t)
            elif reported < 20:
                reported += 1
                self.error("irq is %s from cycle %d to %d, expected %d (STATUS AND IRQ_MASK)"
                           % ("x" if level is None else str(level), t, stop - 1, value))

    # STATUS READS
    def _check_status_reads(self):
        for r in self.status_reads:
            dec = self.b.decode(r["addr"])
            reg = dec[1]
            if reg.name in ("SA_STATUS", "SA_UP_ERRORS", "SA_UP_DROPPED"):
                if r["time"] >= self.t0:
                    self._check_sa_read(r, reg)
                continue
            if reg.name == "STATUS":
                self._check_flag_read(r, "STATUS", self.status_timelines)
                continue
            if reg.name == "ALIGN_ERRFLAGS":
                self._check_flag_read(r, "ALIGN_ERRFLAGS", self.flag_timelines)
                continue
            if reg.name == "MON_STATUS":
                self._check_mon_status(r)
                continue
            if reg.name in ("HOT_FLAG", "HOT_MASK"):
                self.hot.check_read(r, reg)
                continue
            c = (r["time"] - self.t0) // PHASES if r["time"] >= self.t0 else -1
            if c < 0:
                continue
            c = min(c, self.K - 1)
            lo = max(c - 2, 0)
            if reg.name in self.hist:
                allowed = set(int(v) for v in self.hist[reg.name][lo:c + 1])
                if "live" in r:
                    allowed.add(r["live"])
                if reg.name == "CROSSING":
                    # a re-lock crossing shows its flywheel number in phase 0
                    sampled = r["time"] - 1 - self.t0
                    if sampled % PHASES == 0 and sampled // PHASES in self.relock_flywheel:
                        allowed.add(self.relock_flywheel[sampled // PHASES])
                self.bump("status_reads_checked")
                if r["data"] not in allowed:
                    self.error("read %s at cycle %d (crossing %d): 0x%x, expected one of %s"
                               % (reg.name, r["time"], c, r["data"],
                                  ", ".join("0x%x" % v for v in sorted(allowed))))
            elif reg.name == "L1ID":
                q = reg.index
                lo = max(c - 6, 0)
                hi = max(c - 1, 0)
                allowed = set(int(v) for v in self.l1id_hist[lo:hi + 1, q])
                if self.l1id_hist[lo:hi + 1, q].size == 0 or not self.locked[lo]:
                    allowed.add(0)
                self.bump("status_reads_checked")
                if r["data"] not in allowed:
                    self.error("read L1ID[%d] at cycle %d (crossing %d): 0x%08x, expected one of "
                               "%s" % (q, r["time"], c, r["data"],
                                       ", ".join("0x%08x" % v for v in sorted(allowed))))
            elif reg.name in ("ALIGN_ERRORS0", "ALIGN_ERRORS1"):
                self._check_align_counts(r, reg, c)

    def _check_align_counts(self, r, reg, c):
        p = reg.index
        locked = self.locked
        undefined = self.align_undefined[p] & locked
        if reg.name == "ALIGN_ERRORS0":
            fields = (("tag", self.align_err[1, p] & locked, undefined),
                      ("parity", self.align_err[2, p] & locked, np.zeros(self.K, dtype=bool)))
        else:
            overrun = np.bincount(np.array(self.overrun_at[p], dtype=np.int64),
                                  minlength=self.K) * self.locked
            fields = (("missing", self.align_err[0, p] & locked, undefined),
                      ("overrun", overrun, np.zeros(self.K, dtype=bool)))
        for n, (name, series, maybe) in enumerate(fields):
            series = np.asarray(series, dtype=np.int64)
            sure = np.cumsum(np.where(maybe, 0, series))
            most = np.cumsum(np.maximum(series, maybe.astype(np.int64)))
            lo = int(sure[c - 3]) if c >= 3 else 0
            hi = int(most[min(c + 1, self.K - 1)])
            lo, hi = min(lo, 65535), min(hi, 65535)
            value = r["data"] >> (16 * n) & 0xFFFF
            self.bump("status_reads_checked")
            if lo == hi:
                self.bump("align_counts_exact")
                if hi:
                    self.bump("align_counts_exact_nonzero")
            if not lo <= value <= hi:
                self.error("read %s[%d] at cycle %d: %s count %d, expected %d to %d"
                           % (reg.name, p, r["time"], name, value, lo, hi))

    # HOLD WINDOW AND TABLE LATENCY
    def _hold_windows(self, seg):
        """Host hold windows as (first cycle, first cycle after) of their crossings."""
        x = self.x
        inside = self.locked & ((x >= self.b.orbit - HOLD_BEFORE) | (x <= HOLD_LAST))
        edges = np.diff(np.concatenate([[0], inside.astype(np.int8), [0]]))
        starts = np.nonzero(edges == 1)[0]
        ends = np.nonzero(edges == -1)[0]
        return [(seg.t0 + PHASES * int(s), seg.t0 + PHASES * int(e)) for s, e in zip(starts, ends)]

    def _check_hold(self, seg):
        # The control port sees the window one cycle late: an access that starts in cycles
        # ws + 1 to we is held. A register write takes effect three cycles after it starts, so
        # one that takes effect inside the window after ws + 3 started inside it. When a table
        # access starts after it is taken in is not specified, so one taken in during the
        # crossing before the window may be held or not.
        windows = self._hold_windows(seg)
        window_ends = np.array([we for _, we in windows], dtype=np.int64)

        for time, issue, what, register in self.held_accesses:
            if issue < seg.t0:
                continue
            n = np.searchsorted(window_ends, issue)
            if n >= len(windows):
                continue
            ws, we = windows[n]
            if register and ws + 1 + REG_WRITE_START <= time <= we:
                self.error("%s took effect at cycle %d inside the host hold window (cycles %d to "
                           "%d), so it started inside it" % (what, time, ws + 1, we))
            elif issue >= ws + 2:
                self.bump("held_accesses")
                if time <= we:
                    self.error("%s taken in at cycle %d inside the host hold window (cycles %d "
                               "to %d) was answered inside it at cycle %d"
                               % (what, issue, ws + 1, we, time))
            elif issue >= ws - PHASES - 1:
                self.bump("window_edge_accesses")
            elif time > ws + 1 and time - issue > ACCESS_LIMIT:
                self.error("%s taken in at cycle %d, more than a crossing before the host hold "
                           "window (cycle %d), was held to cycle %d" % (what, issue, ws + 1, time))

        # An access that waits behind another is counted from that one's answer.
        ahead = None
        for issue, time, what in sorted(self.table_accesses):
            start = issue if ahead is None else max(issue, ahead)
            ahead = time if ahead is None else max(ahead, time)
            if issue < seg.t0:
                continue
            if start > issue:
                self.bump("table_accesses_queued")
            busy = time - start
            for ws, we in windows:
                busy -= max(0, min(time, we + 1) - max(start, ws + 1))
            if busy > ACCESS_LIMIT:
                self.error("%s took %d cycles outside the hold window (issued %d, answered %d)"
                           % (what, busy, issue, time))
            self.bump("table_latency_max", 0)
            self.cover["table_latency_max"] = max(self.cover["table_latency_max"], busy)


# Cover points each scenario must reach, besides an exact match of every word.
COVER_GOALS = {
    "latency": {"items_with_tav": rm.CENTRAL.items, "boundaries": 3, "l1a": 1000},
    "bunch_groups": {"items_with_tbp": 48, "boundaries": 2},
    "prescale": {"det_tbp": 1000, "random_tbp": 1000},
    "prescale_switch": {"det_tbp": 1000, "random_tbp": 1000, "boundaries": 4},
    "deadtime": {"veto_source_2": 1000},
    "buckets": {"veto_source_3": 1000},
    "long_windows": {"veto_source_2": 60000, "veto_source_3": 60000, "window_ends": 3},
    "busy_mask": {"veto_source_0": 100, "busy_masked_out": 100},
    "busy_edge": {"veto_source_0": 50},
    "ecr_guard": {"ecr": 6, "veto_source_4": 20, "status_reads_checked": 20,
                  "ecr_guard_cut_relock": 1, "ecr_carried_over_relock": 1},
    "l1a_ecr_boundary": {"l1a_ecr_boundary": 2},
    "orbit_errors": {"missing_orbits": 1, "early_orbits": 3, "relocks": 1, "relock_blocked": 1,
                     "veto_source_6": 100, "phase_errors": 2, "status_exact": 10,
                     "status_exact_bit_0": 1, "status_exact_bit_1": 2, "status_exact_bit_2": 1,
                     "status_exact_bit_3": 1, "status_exact_bit_4": 1, "status_exact_bit_5": 1,
                     "align_errflags_exact": 6, "align_errflags_exact_bit_0": 1,
                     "align_counts_exact_nonzero": 12, "irq_high_cycles": 1000,
                     "irq_low_cycles": 1000},
    "swap_all": {"swaps_with_groups_7f": 2},
    "shadow_rewrite": {"swaps_with_groups_7f": 2, "table_writes": 5000, "held_accesses": 4,
                       "window_edge_accesses": 4},
    "late_release": {"boundary_waits": 1},
    "aligner": {"status_reads_checked": 100, "overruns": 5, "status_exact": 6,
                "status_exact_bit_4": 3, "align_errflags_exact": 6,
                "align_errflags_exact_bit_11": 2, "align_counts_exact": 150,
                "align_counts_exact_nonzero": 60, "irq_high_cycles": 1000,
                "irq_low_cycles": 1000},
    "random": {"boundaries": 4, "l1a": 100, "reads_checked": 30},
    "random_cal": {"boundaries": 4, "l1a": 100, "cal_grants": 10},
    "count_random": {"blocks_read_whole": 6, "records_read": 6,
                     "factor_checks": 16, "factor_agreements": 12, "ecr": 6, "l1a": 300,
                     "mon_open_beats": 100, "mon_slverr_beats": 50, "mon_writes": 3},
    "count_flush": {"blocks_read_whole": 6, "blocks_read_32bit": 1, "records_read": 6,
                    "l1a_ecr_boundary": 4, "boundary_waits": 1, "mon_open_beats": 5000,
                    "mon_open_nonzero": 100, "mon_closed_slverr": 1, "mon_status_exact_ready": 3,
                    "hist_sel_held": 1, "hist_sel_swapped": 1},
    "count_orbit_errors": {"blocks_read_whole": 5, "blocks_read_32bit": 1, "early_orbits": 2,
                           "missing_orbits": 1, "relocks": 1, "factor_checks": 12,
                           "irq_high_cycles": 100, "mon_status_exact_ready": 4},
    "count_switch": {"blocks_read_whole": 4, "blocks_read_32bit": 1, "det_tbp": 1000,
                     "random_tbp": 1000, "swaps_with_groups_10": 3, "veto_source_0": 20},

    # STAND-ALONE
    "sa_pattern": {"pattern_loop_wraps": 10, "pattern_one_shot_ends": 1, "pattern_cut_short": 1,
                   "pattern_replaced_events": 1000, "boundaries": 6},
    "sa_random": {"boundaries": 3, "l1a": 100, "pattern_replaced_events": 1},
    "sa_count_random": {"blocks_read_whole": 3, "boundaries": 3, "l1a": 100,
                        "pattern_replaced_events": 1},
    "sa_slave": {"slave_l1a": 200, "upstream_locks": 1, "busy_out_unlocked_cycles": 1000,
                 "busy_out_edges": 100},
    "sa_slave_readout": {"slave_l1a": 1000, "upstream_locks": 1,
                         "busy_out_threshold_only_cycles": 10000, "records": 200},
    "sa_slave_readout_small": {"slave_l1a": 1000, "busy_out_threshold_only_cycles": 10000,
                               "readout_drops": 1},
    "sa_slave_changes": {"mode_changes_to_slave": 1, "mode_changes_to_local": 1, "relocks": 2,
                         "upstream_lock_lost": 3, "upstream_lock_regained": 2,
                         "upstream_missing": 300, "upstream_malformed": 8, "upstream_dropped": 1,
                         "slave_l1a": 100, "busy_out_unlocked_cycles": 1000},
    "sa_resets": {"upstream_locks": 2, "slave_l1a": 100, "busy_out_unlocked_cycles": 1000},
    "release_resets": {"records_cut_by_reset": 1, "partial_records": 1,
                       "freq_gates_after_ref_reset": 1, "freq_valid_reads": 1,
                       "freq_invalid_reads": 2, "cal_grants": 20, "veto_source_0": 20,
                       "readout_busy_decisions": 20, "records": 20},
    "sa_mon_record_queue": {"records_exchanged": 2, "records_read": 20},
    "mon_boundary": {"mon_open_across_boundary": 1, "mon_open_beats": 100, "mon_open_nonzero": 50,
                     "mon_closed_beats_held_across_change": 1, "records_lone_after_empty": 1},
    "sa_slave_deadtime": {"slave_l1a_in_deadtime": 20, "slave_l1a": 100, "upstream_locks": 1},
    "sa_busy_out_edges": {"busy_out_mode_change_edges": 2, "busy_out_threshold_write_edges": 8,
                          "mode_changes_to_slave": 1, "mode_changes_to_local": 1},
    "sa_slave_busy_drops": {"slave_l1a": 100, "readout_drops": 3, "overflow_flag_reads": 3,
                            "readout_queue_full": 3},
    "sa_slave_lock_l1a": {"upstream_locks": 1, "upstream_dropped": 1, "records": 2,
                          "records_window_2": 2},
    "sa_stray_bcr": {"early_orbits": 8, "upstream_bcr_pulses": 20, "upstream_lock_lost": 8,
                     "upstream_lock_regained": 8, "veto_source_6": 500, "slave_l1a": 100,
                     "records": 50},
    # HOT-ITEM RULE
    "hot_trip": {"hot_trips": 5, "hot_raised_blocks": 2, "hot_raised_tbp": 100,
                 "hot_records_raised": 2, "mon_mask_beats_nonzero": 2, "hot_reads_checked": 40,
                 "hot_flag_reads_nonzero": 10, "hot_mask_reads_nonzero": 2,
                 "status_exact_bit_10": 1, "irq_high_cycles": 100},
    "hot_threshold_max": {"hot_trips_threshold_max": 1, "hot_counts_saturated": 1,
                          "hot_raised_blocks": 1},
    "hot_orbit_errors": {"hot_dropped_early": 2, "hot_dropped_missing": 2,
                         "hot_dropped_relock": 2, "hot_commits": 4, "hot_flag_reads_nonzero": 3,
                         "hot_commits_one_event_orbit": 1},
    "hot_commit_clear": {"hot_commit_meets_clear": 2, "hot_trips": 8, "hot_raised_blocks": 1},
    "hot_menu": {"hot_menu_clears_with_flags": 1, "hot_dropped_menu": 2,
                 "hot_raised_blocks": 2, "hot_mask_reads_nonzero": 2},
    "hot_windows": {"hot_flags_with_rule_disabled": 1, "hot_windows_judged": 3,
                    "hot_raised_blocks": 1},
    "gate_level": {"boundaries": 3, "crossings_compared": 3000, "table_writes": 1000, "l1a": 40,
                   "records": 30, "veto_source_0": 10, "veto_source_2": 10, "veto_source_3": 10,
                   "mon_closed_beats": 1500, "mon_packed_beats": 6144, "factor_checks": 1},
    "relock_decision": {"decision_deferred_relock": 5, "relocks": 6, "relock_blocked": 3,
                        "boundaries": 15, "boundary_waits": 2, "decision_after_deferral_armed": 3},
}

# Goals of the per-bunch TAV counts. They hold for logs with 25-bit monitoring addresses (seven
# digits), because the testbench that writes those is the one that reads the new region.
TAV_COUNT_GOALS = {"tav_port_bins": 1, "tav_sets_dumped": 1}
TAV_COVER_GOALS = {
    "count_random": dict(TAV_COUNT_GOALS, tav_quiet_row_zero_bins=1),
    "count_flush": TAV_COUNT_GOALS,
    "count_orbit_errors": TAV_COUNT_GOALS,
    "count_switch": TAV_COUNT_GOALS,
    "sa_count_random": TAV_COUNT_GOALS,
    "tav_port": dict(TAV_COUNT_GOALS, tav_slverr_not_ready=1, tav_unmapped_beats=1,
                     tav_bursts_into_next_pair=1),
    "tav_every_item": TAV_COUNT_GOALS,
    "tav_whole_sets": dict(TAV_COUNT_GOALS, tav_sets_read_whole=1),
}
for _scenario, _points in TAV_COVER_GOALS.items():
    COVER_GOALS.setdefault(_scenario, {}).update(_points)
TAV_LOG_DIGITS = 7

# Goals that only the stand-alone build can reach, on top of those of the scenario
STANDALONE_COVER_GOALS = {
    "gate_level": {"pattern_events": 500, "slave_l1a": 5, "upstream_locks": 1,
                   "busy_out_edges": 10},
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare testbench logs with the reference model")
    parser.add_argument("stim")
    parser.add_argument("out")
    parser.add_argument("--mismatches", help="file for every mismatch")
    parser.add_argument("--counters", help="JSON file for per-block counters")
    parser.add_argument("--print-limit", type=int, default=200)
    parser.add_argument("--cover", action="append", default=[],
                        help="NAME[=MIN]: fail unless cover point NAME reached MIN (default 1)")
    parser.add_argument("--cover-out", help="JSON file for the cover points this run reached")
    args = parser.parse_args(argv)

    st = parse_logs(args.stim, args.out)
    model = Model(st)
    try:
        model.run()
    except ModelError as exc:
        model.error("stimulus cannot be modelled: %s" % exc)

    for text in model.mismatches[:args.print_limit]:
        print("MISMATCH " + text)
    if len(model.mismatches) > args.print_limit:
        print("... %d more mismatches in %s" % (len(model.mismatches) - args.print_limit,
                                                 args.mismatches or "(not written)"))
    if args.mismatches:
        with open(args.mismatches, "w") as f:
            for text in model.mismatches:
                f.write(text + "\n")
    if args.counters:
        with open(args.counters, "w") as f:
            json.dump(model.counters, f)
    for text in model.errors[:args.print_limit]:
        print("ERROR " + text)
    if len(model.errors) > args.print_limit:
        print("... %d more errors" % (len(model.errors) - args.print_limit))
    shown = set()
    for text in model.notes:
        key = text.split("(")[0]
        if key not in shown:
            shown.add(key)
            print("NOTE " + text)
    goals = dict(COVER_GOALS.get(model.scenario, {}))
    if st.mon_addr_digits < TAV_LOG_DIGITS and not st.tav_dumps:
        for name in TAV_COVER_GOALS.get(model.scenario, {}):
            goals.pop(name, None)
    if model.b.standalone:
        goals.update(STANDALONE_COVER_GOALS.get(model.scenario, {}))
    for spec in args.cover:
        name, _, minimum = spec.partition("=")
        goals[name] = int(minimum or 1)
    for name, minimum in sorted(goals.items()):
        if model.cover.get(name, 0) < minimum:
            model.error("cover point %s reached %d, needs %d"
                        % (name, model.cover.get(name, 0), minimum))
            print("ERROR cover point %s reached %d, needs %d"
                  % (name, model.cover.get(name, 0), minimum))
    print("cover: " + ", ".join("%s=%d" % kv for kv in sorted(model.cover.items())))
    print("timing words compared: %d crossings, output phase offset %s"
          % (model.compared_words, model.tw_offset))
    print(model.bunch_tav.report())
    failed = bool(model.mismatches or model.errors)
    if model.compared_words == 0:
        print("ERROR no timing word was compared")
        failed = True
    print("MODEL %s: %d mismatches, %d errors" % ("FAILED" if failed else "PASSED",
                                                  len(model.mismatches), len(model.errors)))
    if args.cover_out:
        with open(args.cover_out, "w") as f:
            json.dump({"scenario": model.scenario, "passed": not failed,
                       "cover": {name: int(value) for name, value in model.cover.items()}}, f)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
