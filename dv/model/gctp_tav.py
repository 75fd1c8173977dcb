import bisect

import numpy as np

PHASES = 10
M32 = 0xFFFFFFFF
SLVERR = 2
MON_TAV = 0x1000000
ADDR_MASK = (1 << 25) - 1
PAIR_CROSSINGS = 4096  # beats of one item pair in the map, mapped or not
TAV_COUNTER = 2048  # counter index of item 0's TAV
CHANGE_CROSSINGS = 3  # from the first event of a block to the crossing in which the unit switches
CHANGE_SETTLE = 2  # phases of that crossing before the last write of the closing block is done
DUMP_DETAIL = 100000  # differing bins listed one by one per dump, the rest counted
SETS_KEPT = 4  # predicted sets held at a time; beats come in time order, so few blocks at once


def tav_fields(addr):
    """Item pair and crossing of a beat address in the per-bunch TAV region, or None."""
    a = addr & ADDR_MASK & ~7
    if a < MON_TAV:
        return None
    return divmod((a - MON_TAV) >> 3, PAIR_CROSSINGS)


class ExpectedSet:
    """Bins of one block as the model predicts them, kept only for the items that had a TAV."""

    def __init__(self, model, block):
        b = model.b
        ks = np.flatnonzero(model.block_of == block)
        if len(ks) and ks[-1] + 1 - ks[0] == len(ks):
            ks = slice(int(ks[0]), int(ks[-1]) + 1)
        numbers = model.x[ks]
        tav = model.tav[ks]
        self.items = np.flatnonzero(tav.any(axis=0))
        self.rows = np.full(b.items, -1, dtype=np.int64)
        self.rows[self.items] = np.arange(len(self.items))
        self.bins = np.zeros((len(self.items), b.orbit), dtype=np.uint32)
        for row, item in enumerate(self.items):
            self.bins[row] = np.bincount(numbers[tav[:, item]], minlength=b.orbit) & M32
        self.visited = np.bincount(numbers, minlength=b.orbit) > 0
        self.quiet = np.bincount(numbers[tav.any(axis=1)], minlength=b.orbit) == 0
        self.row_list = self.rows.tolist()
        self.quiet_list = self.quiet.tolist()
        self.visited_list = self.visited.tolist()

    def bin(self, item, crossing):
        row = self.row_list[item]
        return int(self.bins[row, crossing]) if row >= 0 else 0

    def beat(self, pair, crossing):
        return self.bin(2 * pair, crossing) | self.bin(2 * pair + 1, crossing) << 32

    def dense(self, items, orbit):
        out = np.zeros((items, orbit), dtype=np.uint32)
        out[self.items] = self.bins
        return out


class PortReads:
    """Bins of one block seen through the port, first reading of each beat."""

    def __init__(self, pairs, orbit):
        self.orbit = orbit
        self.seen = bytearray(pairs * orbit)
        self.sums = [0] * (2 * pairs)
        self.filled = [0] * pairs

    def add(self, pair, crossing, data):
        place = pair * self.orbit + crossing
        if self.seen[place]:
            return
        self.seen[place] = 1
        self.sums[2 * pair] += data & M32
        self.sums[2 * pair + 1] += data >> 32
        self.filled[pair] += 1


class BunchTav:
    """Per-bunch TAV counts: port beats of the closed set, backdoor dumps and the sum check."""

    def __init__(self, model):
        self.m = model
        self.items = model.b.items
        self.pairs = model.b.items // 2
        self.orbit = model.b.orbit
        self.port_bins = 0
        self.dump_bins = 0
        self.dumps = 0
        self.sums_checked = 0
        self.mismatch_count = 0
        self.begin()

    def begin(self):
        self.sets = {}
        self.port = {}
        self.counters_seen = {}
        self.beats_matched = 0
        self.quiet_bins = 0
        self.unvisited_bins = 0

    def expected(self, block):
        if block not in self.sets:
            if len(self.sets) >= SETS_KEPT:
                del self.sets[next(iter(self.sets))]
            self.sets[block] = ExpectedSet(self.m, block)
        return self.sets[block]

    def mismatch(self, text):
        self.m.mismatches.append("data corruption: " + text)
        self.mismatch_count += 1

    # PORT
    def beat(self, region, a, v, resp, data, where):
        m = self.m
        pair, crossing = region[1], region[2]
        blocks, may_be_empty = m._closed_state(a, v)
        if resp == SLVERR:
            m.bump("mon_closed_slverr")
            if data != 0:
                m.error(where + ": SLVERR with data 0x%016x, expected 0" % data)
            if not may_be_empty:
                self.mismatch("%s: SLVERR while the closed set of block %d is ready"
                              % (where, m.blocks[blocks[0]].number))
            else:
                m.bump("tav_slverr_not_ready")
            return
        if resp != 0:
            m.error(where + ": RRESP %d" % resp)
            return
        if not blocks:
            m.error(where + ": OKAY while MON_STATUS.closed_ready is 0 (no drain has ended)")
            return
        self.port_bins += 2
        for b in blocks:
            expected = self.expected(b)
            value = expected.beat(pair, crossing)
            if data == value:
                self.beats_matched += 1
                if value == 0 and expected.quiet_list[crossing]:
                    self.quiet_bins += 2
                if not expected.visited_list[crossing]:
                    self.unvisited_bins += 2
                self._seen(b, pair, crossing, data)
                return
        b = blocks[-1]
        self.mismatch("%s: block %d items %d and %d crossing %d, expected 0x%016x seen 0x%016x"
                      % (where, m.blocks[b].number, 2 * pair, 2 * pair + 1, crossing, value,
                         data))
        if len(blocks) == 1:
            self._seen(b, pair, crossing, data)

    def _seen(self, block, pair, crossing, data):
        reads = self.port.get(block)
        if reads is None:
            reads = self.port[block] = PortReads(self.pairs, self.orbit)
        reads.add(pair, crossing, data)

    def next_pair(self, previous, region):
        """A beat at crossing 0 of a pair, right after the last beat of the pair before it."""
        if region[2] == 0 and previous is not None \
                and tav_fields(previous) == (region[1] - 1, PAIR_CROSSINGS - 1):
            self.m.bump("tav_bursts_into_next_pair")

    def unmapped(self, addr):
        fields = tav_fields(addr)
        if fields is None:
            return
        self.m.bump("tav_unmapped_beats")
        if fields[0] >= self.pairs:
            self.m.bump("tav_unmapped_pair_beats")
        if fields[1] >= self.orbit:
            self.m.bump("tav_unmapped_crossing_beats")

    def counter_seen(self, blocks, index, resp, data):
        """A closed TAV counter read OKAY where its block is known, for the sum check."""
        item = index - TAV_COUNTER
        if resp == 0 and len(blocks) == 1 and 0 <= item < self.items:
            self.counters_seen.setdefault(blocks[0], {})[item] = data

    # DUMPS
    def dump_block(self, time):
        """Block whose closed set the unit holds at `time`, or an error text.

        The unit switches sets in phase 0 of local crossing n0 + 3, n0 the first event of the new
        block, and writes the last slot of the old block's last event in phase 1. The closed set
        then holds that block until the set opens again two blocks later."""
        m = self.m
        changes = [m.t0 + PHASES * (cfg.start + CHANGE_CROSSINGS) for cfg in m.blocks[1:]]
        n = bisect.bisect_right(changes, time)
        if n == 0:
            return None, "no block is closed yet"
        if time < changes[n - 1] + CHANGE_SETTLE:
            return None, "the sets change over in this cycle"
        return n - 1, None

    def check_dump(self, dump, lines):
        m = self.m
        time = dump["time"]
        what = "per-bunch TAV dump at cycle %d" % time
        if dump["count"] != len(lines):
            m.error("%s: TVE counts %d lines, %d TVD lines given"
                    % (what, dump["count"], len(lines)))
        table = np.array(lines, dtype=np.int64).reshape(-1, 5)
        cycles, items, crossings, values, numbers = table.T
        if (cycles != time).any():
            m.error("%s: TVD line %d carries cycle %d" % (what, numbers[cycles != time][0],
                                                         cycles[cycles != time][0]))
        outside = (items < 0) | (items >= self.items) | (crossings < 0) | (crossings >= self.orbit)
        if outside.any():
            n = np.flatnonzero(outside)[0]
            m.error("%s: TVD line %d names item %d crossing %d, which the build does not have"
                    % (what, numbers[n], items[n], crossings[n]))
        if (values == 0).any():
            m.error("%s: TVD line %d has value 0 (only nonzero bins are dumped)"
                    % (what, numbers[values == 0][0]))
        items, crossings, values = items[~outside], crossings[~outside], values[~outside]
        flat = items * self.orbit + crossings
        unique, counts = np.unique(flat, return_counts=True)
        if (counts > 1).any():
            item, crossing = divmod(int(unique[counts > 1][0]), self.orbit)
            m.error("%s: item %d crossing %d dumped more than once" % (what, item, crossing))
        block, problem = self.dump_block(time)
        if problem:
            m.error("%s: %s, so the closed set is not defined" % (what, problem))
            return
        seen = np.zeros((self.items, self.orbit), dtype=np.uint32)
        seen[items, crossings] = values
        expected = self.expected(block).dense(self.items, self.orbit)
        number = m.blocks[block].number
        differ = np.argwhere(seen != expected)
        for item, crossing in differ[:DUMP_DETAIL].tolist():
            self.mismatch("%s: block %d item %d crossing %d, expected 0x%08x seen 0x%08x"
                          % (what, number, item, crossing, expected[item, crossing],
                             seen[item, crossing]))
        if len(differ) > DUMP_DETAIL:
            self.mismatch("%s: block %d, %d more bins differ"
                          % (what, number, len(differ) - DUMP_DETAIL))
            self.mismatch_count += len(differ) - DUMP_DETAIL - 1
        m.bump("tav_sets_dumped")
        self.dumps += 1
        self.dump_bins += self.items * self.orbit
        sums = seen.sum(axis=1, dtype=np.int64).tolist()
        self._check_sums(block, range(self.items), sums, what)

    # SUMS
    def _check_sums(self, block, items, sums, source):
        m = self.m
        seen = self.counters_seen.get(block, {})
        predicted = m._block_vector(block)
        number = m.blocks[block].number
        for item in items:
            if item in seen:
                counter, how = seen[item], "read"
            else:
                counter, how = int(predicted[TAV_COUNTER + item]), "predicted"
            self.sums_checked += 1
            m.bump("tav_item_sums")
            if sums[item] != counter:
                self.mismatch("%s: block %d item %d: the bins sum to %d, the TAV counter %s is %d"
                              % (source, number, item, sums[item], how, counter))

    def segment_done(self, seg):
        m = self.m
        for name, amount in (("mon_tav_beats", self.beats_matched),
                             ("tav_quiet_row_zero_bins", self.quiet_bins),
                             ("tav_unvisited_row_bins", self.unvisited_bins)):
            if amount:
                m.bump(name, amount)
        for dump in m.st.tav_dumps:
            if seg.start <= dump["time"] < seg.end:
                dump["seen"] = True
                self.check_dump(dump, m.st.tav_lines[dump["first"]:dump["end"]])
        for block, reads in sorted(self.port.items()):
            whole = [pair for pair in range(self.pairs) if reads.filled[pair] == self.orbit]
            if len(whole) == self.pairs:
                m.bump("tav_sets_read_whole")
            items = [2 * pair + j for pair in whole for j in (0, 1)]
            self._check_sums(block, items, reads.sums,
                             "per-bunch TAV bins read through the port")
        if self.port_bins:
            m.cover["tav_port_bins"] = self.port_bins
        self.begin()

    def report(self):
        return ("per-bunch TAV bins compared: %d by port, %d by dump (%d dumps), %d item sums "
                "checked, %d mismatches" % (self.port_bins, self.dump_bins, self.dumps,
                                           self.sums_checked, self.mismatch_count))
