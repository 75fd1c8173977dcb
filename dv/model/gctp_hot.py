import bisect

import numpy as np

import regmap as rm

PHASES = 10
COUNT_MAX = 0xFFFF
RAISED_MAX = (1 << 32) - 1
COMMIT_CROSSINGS = 2  # from the first event after the orbit that follows a window
MASK_CROSSINGS = 2  # from the first event of a block to the HOT_MASK change and the menu clear
JUDGE_BEFORE = 3  # crossings around a window end in which a threshold write races the judgment
JUDGE_AFTER = 6
ST_HOT_ITEM = 10

# Orbit errors of an event
EARLY = 1
MISSING = 2
RELOCK = 4
ERROR_NAMES = ((EARLY, "early"), (MISSING, "missing"), (RELOCK, "relock"))


def settings(ctrl):
    """Enable, empty group, shift and window exponent of a HOT_CTRL value."""
    return ctrl & 1, ctrl >> 4 & 0xF, max(ctrl >> 8 & 0xF, 1), ctrl >> 12 & 0xF


def raised(q, shift):
    """Prescale Q' and cut C' that a raised item uses in place of the stored prescales q."""
    q = np.asarray(q, dtype=np.int64)
    base = np.maximum(q, 256)
    product = base << shift
    over = product > RAISED_MAX
    q_raised = np.where(over, RAISED_MAX, product)
    cut = np.where(over, 1, ((1 << 32) // base) >> shift)
    off = q == 0
    return np.where(off, 0, q_raised), np.where(off, 0, cut)


def to_int(bits):
    packed = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little")
    return int.from_bytes(packed.tobytes(), "little")


def to_bits(value, count):
    raw = value.to_bytes((count + 7) // 8, "little")
    return np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")[:count].astype(
        bool)


class HotRule:
    """Counts, windows, candidates, flags and masks of the hot-item rule for one segment."""

    def __init__(self, model, model_error):
        self.m = model
        self.model_error = model_error
        self.items = model.b.items
        self.begin()

    def begin(self):
        self.clears = []  # (cycle, word, bits) of HOT_FLAG writes
        self.thresh_writes = []  # (cycle, item, value) of HOT_THRESH writes
        self.windows = []
        self.counts = np.zeros((0, self.items), dtype=np.int64)
        self.block_masks = []
        self.mask_ints = []
        self.flag_times = [0]
        self.flag_values = [0]
        self.mask_times = [0]
        self.mask_values = [0]
        self.commits = []

    def _bump(self, name, amount=1):
        self.m.bump(name, amount)

    # WINDOWS
    def prepare(self):
        """Splits the events of the segment into windows, once the timing pass has numbered them."""
        m = self.m
        K = m.K
        self.window_of = np.full(K, -1, dtype=np.int64)
        self.windows = []
        ks = np.nonzero(m.locked)[0]
        if len(ks) == 0:
            self.counts = np.zeros((0, self.items), dtype=np.int64)
            return
        exponent = np.array([settings(cfg.reg("HOT_CTRL"))[3] for cfg in m.blocks],
                            dtype=np.int64)[m.block_of[ks]]
        orbit = m.orbit_no[ks].astype(np.int64)
        starts = (m.x[ks] == 0) & ((orbit & ((1 << exponent) - 1)) == 0)
        starts[0] = True
        self.window_of[ks] = np.cumsum(starts) - 1
        firsts = ks[starts]
        for n, first in enumerate(firsts.tolist()):
            closed = n + 1 < len(firsts)
            last = int(firsts[n + 1]) - 1 if closed else K - 1
            self.windows.append(dict(first=first, last=last, closed=closed))
        self.counts = np.zeros((len(firsts), self.items), dtype=np.int64)

    def add(self, cfg, ks, item, word):
        """Adds the sources of events ks of one block: the item bits in the empty group."""
        group = settings(cfg.reg("HOT_CTRL"))[1]
        empty = ((word >> np.uint32(group)) & np.uint32(1)).astype(bool)
        source = item & empty[:, None]
        if not source.any():
            return
        ids = self.window_of[ks]
        present, first = np.unique(ids, return_index=True)
        self.counts[present] += np.add.reduceat(source.astype(np.int64), first, axis=0)

    def _thresholds(self, crossing):
        """HOT_THRESH as it stands when the event of `crossing` ends its window."""
        m = self.m
        judged = m.t0 + PHASES * crossing
        values = np.zeros(self.items, dtype=np.int64)
        for time, entry, value in sorted(self.thresh_writes):
            if time >= judged + PHASES * JUDGE_AFTER:
                break
            if time > judged - PHASES * JUDGE_BEFORE:
                raise self.model_error("HOT_THRESH[%d] written at cycle %d, while the window "
                                       "ending at crossing %d is judged"
                                       % (entry, time, crossing))
            values[entry] = value
        return values

    # JUDGMENT AND COMMIT
    def resolve(self):
        """Judges the windows, commits the candidates and latches the mask of every block."""
        m = self.m
        t0 = m.t0
        end = m.seg.end
        menus = [cfg.start for cfg in m.blocks[1:] if cfg.menu]
        commits = []
        for n, window in enumerate(self.windows):
            if not window["closed"]:
                continue
            first, last = window["first"], window["last"]
            if any(first < c0 <= last for c0 in menus):
                self._bump("hot_windows_across_menu")
                continue
            following = np.nonzero(m.x[last + 2:] == 0)[0]
            if len(following) == 0:
                continue
            c = last + 2 + int(following[0])
            commit = t0 + PHASES * (c + COMMIT_CROSSINGS)
            if commit >= end:
                continue
            count = np.minimum(self.counts[n], COUNT_MAX)
            thresholds = self._thresholds(last)
            candidates = (thresholds != 0) & (count >= thresholds)
            self._bump("hot_windows_judged")
            if (count >= COUNT_MAX).any():
                self._bump("hot_counts_saturated")
            errors = int(np.bitwise_or.reduce(m.orbit_err[first:c]))
            dropped_by_menu = any(last < c0 <= c for c0 in menus)
            if candidates.any():
                for bit, name in ERROR_NAMES:
                    if errors & bit:
                        self._bump("hot_dropped_%s" % name)
                if dropped_by_menu:
                    self._bump("hot_dropped_menu")
                if (thresholds[candidates] == COUNT_MAX).any():
                    self._bump("hot_trips_threshold_max")
            if errors or dropped_by_menu:
                continue
            window["commit"] = commit
            window["candidates"] = candidates
            if c == last + 2 and candidates.any():
                # the orbit that follows the window holds a single event
                self._bump("hot_commits_one_event_orbit")
            commits.append((commit, to_int(candidates)))
        self.commits = commits
        self._flags(commits)
        self._records()

    def _flags(self, commits):
        m = self.m
        t0 = m.t0
        start = m.seg.start
        changes = {}

        def at(time):
            return changes.setdefault(time, dict(commit=0, committed=False, clear=0, menu=False))

        for time, candidates in commits:
            entry = at(time)
            entry["commit"] |= candidates
            entry["committed"] = True
        for time, word, bits in self.clears:
            at(time)["clear"] |= bits << (32 * word)
        for cfg in m.blocks[1:]:
            if cfg.menu:
                at(t0 + PHASES * (cfg.start + MASK_CROSSINGS))["menu"] = True
        decisions = {}
        for j, cfg in enumerate(m.blocks[1:], 1):
            decisions.setdefault(cfg.decided_at, []).append(j)

        flags = 0
        self.flag_times = [start]
        self.flag_values = [0]
        self.block_masks = [0] * len(m.blocks)
        for time in sorted(set(changes) | set(decisions)):
            # A decision sees the flags as they stood before the cycle it is made in.
            for j in decisions.get(time, []):
                cfg = m.blocks[j]
                enable = settings(m.blocks[j - 1].reg("HOT_CTRL"))[0]
                if cfg.menu:
                    self.block_masks[j] = 0
                    if flags:
                        self._bump("hot_menu_decisions_with_flags")
                else:
                    self.block_masks[j] = flags if enable else 0
                    if flags and not enable:
                        self._bump("hot_flags_with_rule_disabled")
            entry = changes.get(time)
            if entry is None:
                continue
            before = flags
            if entry["menu"]:
                if before:
                    self._bump("hot_menu_clears_with_flags")
                flags = 0
            else:
                flags = (flags & ~entry["clear"]) | entry["commit"]
                if entry["committed"]:
                    self._bump("hot_commits")
                    self._bump("hot_trips", bin(entry["commit"] & ~before).count("1"))
                    if entry["commit"] & entry["clear"]:
                        self._bump("hot_commit_meets_clear")
                    if entry["commit"] & ~before:
                        m._status_set(ST_HOT_ITEM, time + 1, time + 1)
            self.flag_times.append(time)
            self.flag_values.append(flags)

        self.mask_times = [start]
        self.mask_values = [0]
        for j, cfg in enumerate(m.blocks[1:], 1):
            self.mask_times.append(t0 + PHASES * (cfg.start + MASK_CROSSINGS))
            self.mask_values.append(self.block_masks[j])
            if self.block_masks[j]:
                self._bump("hot_raised_blocks")
        self.mask_bits = [to_bits(value, self.items) for value in self.block_masks]

    def _records(self):
        """Adds the raised bit to the records of the closed blocks."""
        m = self.m
        index_of = {cfg.start: j for j, cfg in enumerate(m.blocks)}
        records = []
        for k, record in m.records:
            closing = index_of[k] - 1
            raised_any = bool(self.block_masks[closing])
            if raised_any:
                self._bump("hot_records_raised")
            records.append((k, tuple(record[:3]) + (raised_any,)))
        m.records = records

    # PRESCALER
    def effective(self, b, q):
        """Prescale and cut of every item in block b, and the raised mask of the block."""
        mask = self.mask_bits[b] if b < len(self.mask_bits) else np.zeros(self.items, dtype=bool)
        q = np.asarray(q, dtype=np.int64)
        cut = np.array([rm.cut_of(int(v)) for v in q], dtype=np.int64)
        if not mask.any():
            return q, cut, mask
        shift = settings(self.m.blocks[b].reg("HOT_CTRL"))[2]
        q_raised, cut_raised = raised(q, shift)
        return np.where(mask, q_raised, q), np.where(mask, cut_raised, cut), mask

    # READBACK
    def closed_mask(self, b, word):
        return (self.block_masks[b] >> (64 * word)) & ((1 << 64) - 1)

    def check_read(self, r, reg):
        """HOT_FLAG or HOT_MASK as held in the cycle before RVALID.

        The specification puts a commit, a mask switch and a menu clear in phase 0 of a crossing,
        so a read of that very cycle may show the value before or after it."""
        m = self.m
        if reg.name == "HOT_FLAG":
            times, values = self.flag_times, self.flag_values
        else:
            times, values = self.mask_times, self.mask_values
        time = r["time"] - 1
        n = bisect.bisect_right(times, time) - 1
        if n < 0:
            return
        shift = 32 * reg.index
        allowed = {(values[n] >> shift) & reg.mask}
        if times[n] == time and n > 0:
            allowed.add((values[n - 1] >> shift) & reg.mask)
            self._bump("hot_reads_at_change")
        self._bump("hot_reads_checked")
        if r["data"] & reg.mask not in allowed:
            m.error("read %s[%d] at cycle %d: 0x%08x, expected %s"
                    % (reg.name, reg.index, r["time"], r["data"],
                       " or ".join("0x%08x" % v for v in sorted(allowed))))
        elif r["data"] & reg.mask:
            self._bump("hot_%s_reads_nonzero" % reg.name[4:].lower())
