"""Readout builder, calibration reads and monitors for the reference model."""
from bisect import bisect_left, bisect_right

import numpy as np


PHASES = 10
NEVER = 1 << 62

# READOUT BUILDER
QUEUE_RECORDS = 16
QUEUE_SLOTS = 80
BEATS_PER_CROSSING = 27
BUSY_VIEW_PHASE = 7  # handshakes up to the edge that ends this phase of crossing n + 2
QUEUE_PHASE = 2  # the record of partition p is queued in phase QUEUE_PHASE + p of crossing n + 3
ST_READOUT_OVERFLOW = 7
ST_FREQ_DONE = 8
OVERFLOW_LAG = 3  # cycles after the queueing cycle in which STATUS.readout_overflow may be set
TAIL_CROSSINGS = 40  # records this close to the end of the run may still be in the queue
DETAIL_RECORDS = 3  # record mismatches reported beat by beat; later ones get one line each

# MONITORS
REF_FIRST_EDGE_PS = 8300
REF_PERIOD_PS = 10000
CORE_HALF_PS = 1250
FREQ_GATE_RESET = 4096
BUSY_K_RESET = 12
READ_EARLY = 25  # cycles before a read in which a register update may still be missed
READ_LATE = 2
BUSY_READ_EARLY = 35
BUSY_READ_LATE = 12
REF_SYNC_MARGIN = 8  # a reference reset this close to a gate edge may or may not overlap the gate
WRITE_GUARD = 12

COVER_GOALS = {
    "readout_backpressure": {"records": 100, "readout_busy_decisions": 200, "veto_source_1": 50,
                             "readout_busy_by_entries": 100, "readout_busy_edge_phase_7": 1,
                             "readout_busy_edge_phase_8": 1, "readout_drops": 5,
                             "ro_status_reads": 10, "overflow_flag_reads": 1,
                             "records_windows_changed": 1, "long_stalls": 3},
    "readout_overlap": {"records": 200, "overlapping_records": 100, "four_partition_crossings": 20,
                        "readout_busy_decisions": 20, "readout_busy_by_entries": 20,
                        "readout_busy_edge_phase_8": 1, "ro_status_reads": 5},
    "readout_window_change": {"records": 100, "records_windows_changed": 3, "records_window_0": 10,
                              "records_window_1": 10, "records_window_2": 10},
    "readout_core_reset": {"records": 20, "records_cut_by_reset": 1, "partial_records": 1,
                           "ro_status_reads": 3},
    "readout_target": {"records": 4000, "l1a_with_readout": 4000},
    "ro_occupancy": {"records": 30, "readout_long_wait_decisions": 300,
                     "readout_busy_decisions": 100, "readout_queue_full": 5,
                     "ro_status_reads_nonempty": 5},
    "ro_full_exchange": {"readout_fit_edge": 1, "readout_fit_just_freed": 1,
                         "readout_queue_full": 5, "readout_drops": 1, "records": 20},
    "ro_window_boundary": {"records": 5, "records_windows_changed": 2, "records_window_0": 2,
                           "records_window_2": 2, "overlapping_records": 2,
                           "ro_status_reads_nonempty": 6},
    "cal_relock_grant": {"cal_relock_grants": 2, "cal_relock_events": 4},
    "cal_partitions": {"cal_grants": 20, "cal_grants_partition_0": 5, "cal_grants_partition_1": 5},
    "cal_held": {"cal_grants": 3, "cal_held_not_regranted": 20},
    "cal_round_robin": {"cal_grants": 64, "cal_full_rounds": 2, "cal_turn_skips": 10,
                        "cal_disabled_skips": 10},
    "cal_relock": {"cal_grants": 2, "cal_relock_events_on_turn": 1,
                   "cal_relock_events_off_turn": 1},
    "mon_freq": {"freq_count_reads": 12, "freq_valid_reads": 8, "freq_invalid_reads": 3,
                 "freq_clock_settings": 3, "freq_gates_after_ref_reset": 1},
    "mon_busy": {"busy_fraction_reads": 60, "busy_fraction_nonzero": 20, "busy_intervals": 20,
                 "busy_fraction_zero_after_reset": 2},
}


def window_of(ro_ctrl):
    return min(ro_ctrl & 3, 2)


def used_slots(records):
    """Distinct crossings held by the records' windows; a crossing before the phase lock holds
    none."""
    spans = sorted((max(r.first, 0), r.last) for r in records)
    used = 0
    reach = None
    for first, last in spans:
        if reach is None or first > reach:
            used += last - first + 1
            reach = last
        elif last > reach:
            used += last - reach
            reach = last
    return used


def pack_beats(bits):
    raw = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()
    return [int.from_bytes(raw[16 * n:16 * n + 16], "little") for n in range(len(raw) // 16)]


class Record:
    def __init__(self, k, q, window, l1id, queued):
        self.k = k
        self.q = q
        self.window = window
        self.first = k - window
        self.last = k + window
        self.l1id = l1id
        self.queued = queued  # cycle in which the record enters the queue
        self.order = None  # orbit, crossing and partition, as in the header
        self.end = NEVER  # edge of the last handshake, as seen on the stream


class ObservedRecord:
    def __init__(self):
        self.beats = []  # (cycle, tlast, tdata)
        self.end = NEVER

    def header(self):
        return self.beats[0][2] if self.beats else None

    def key(self):
        header = self.header()
        return (header & 0xFFFFFFFF, header >> 48 & 3)

    def event(self):
        header = self.header()
        return (header >> 96, header >> 32 & 0xFFF, header >> 48 & 3)


class SegmentState:
    def __init__(self, model, seg, stream):
        self.seg = seg
        self.t0 = model.t0
        self.K = model.K
        self.kept = []
        self.kept_ends = []  # running maximum of the kept records' ends, in queue order
        self.drops = []
        self.busy = {}
        self.reads = []
        self.ecr_count = [0] * model.b.parts
        self.event_count = [0] * model.b.parts
        beats = [h for h in stream if seg.start <= h[0] < seg.end]
        self.beats = beats
        self.observed = []
        current = None
        for beat in beats:
            if current is None:
                current = ObservedRecord()
                self.observed.append(current)
            current.beats.append(beat)
            if beat[1]:
                current.end = beat[0]
                current = None
        self.by_key = {}
        self.by_event = {}
        self.newest_seen = (-1, -1, -1)
        for n, record in enumerate(self.observed):
            self.by_key.setdefault(record.key(), []).append(n)
            self.by_event.setdefault(record.event(), []).append(n)
            self.newest_seen = max(self.newest_seen, record.event())

    def find(self, record):
        """Stream records that carry the record's L1ID and partition, else its event."""
        return self.by_key.get((record.l1id, record.q)) or self.by_event.get(record.order, [])

    def completed(self, time):
        """Kept records whose last handshake was taken by the edge that ends cycle `time`."""
        return bisect_right(self.kept_ends, time)

    def keep(self, record):
        found = self.find(record)
        if found:
            record.end = self.observed[found[0]].end
        elif record.order < self.newest_seen:
            # Lost: a later record was sent, so it is taken to leave with the record before it.
            record.end = self.kept_ends[-1] if self.kept_ends else record.queued
        self.kept.append(record)
        self.kept_ends.append(max(record.end, self.kept_ends[-1]) if self.kept_ends
                              else record.end)

    def status(self, time):
        """Records counted in RO_STATUS in cycle `time`, as a list slice start and end."""
        start = self.completed(time - 1)
        end = bisect_left([r.queued for r in self.kept], time)
        return start, max(start, end)


class Periphery:
    def __init__(self, model):
        self.model = model
        self.stream = sorted(model.st.stream)
        self.state = None
        self.segments_seen = 0
        self.handled_beats = 0
        self.first_record_mismatch = None
        self._detailed = 0
        self.clock_anchors = self._clock_anchors()
        self.anchor_cycles = [a[0] for a in self.clock_anchors]

    # SEGMENT STATE
    def _segment(self):
        m = self.model
        if self.state is None or self.state.seg is not m.seg:
            self.state = SegmentState(m, m.seg, self.stream)
            self.segments_seen += 1
            self.handled_beats += len(self.state.beats)
        return self.state

    def _bump(self, name, amount=1):
        self.model.bump(name, amount)

    # READOUT BUSY AND RECORDS
    def _busy_rule(self, s, time):
        """Readout busy by occupancy, with the handshakes up to `time`."""
        return self._busy_of_queued(len(s.kept) - s.completed(time))

    def _busy_of_queued(self, queued):
        """Readout busy with `queued` records in the queue, for a count or an array of counts.

        Slots need no term: with PARTS entries free at most 16 - PARTS records hold at most
        5 (16 - PARTS) crossings."""
        return QUEUE_RECORDS - queued < self.model.b.parts

    @staticmethod
    def _long_wait(k, first, ro_ctrl):
        """Whether the oldest record, made at crossing first, has waited longer than a rule of
        slots would allow at the decision of event k, for numbers or arrays."""
        return k + 2 - first + 1 > QUEUE_SLOTS - (2 * window_of(ro_ctrl) + 4)

    def readout_busy(self, k, ro_ctrl):
        """Readout busy seen by the decision of event k."""
        s = self._segment()
        time = s.t0 + PHASES * (k + 2) + BUSY_VIEW_PHASE
        busy = self._busy_rule(s, time)
        s.busy[k] = busy
        start = s.completed(time)
        if not busy and start < len(s.kept) and self._long_wait(k, s.kept[start].first, ro_ctrl):
            self._bump("readout_long_wait_decisions")  # busy under a rule of slots from the oldest

        # decisions that a last handshake one edge earlier or later would have changed
        if busy != self._busy_rule(s, time - 1):
            self._bump("readout_busy_edge_phase_7")
        if busy != self._busy_rule(s, time + 1):
            self._bump("readout_busy_edge_phase_8")
        if busy:
            self._bump("readout_busy_decisions")
            self._bump("readout_busy_by_entries")
        return busy

    def readout_busy_many(self, ks, ro_ctrl):
        """readout_busy of the events ks in order, when none of them queues a record."""
        s = self._segment()
        times = s.t0 + PHASES * (ks + 2) + BUSY_VIEW_PHASE

        # Only the records ending near these events are looked at.
        lo = s.completed(int(times[0]) - 1)
        hi = s.completed(int(times[-1]) + 1)
        ends = np.array(s.kept_ends[lo:hi], dtype=np.int64)
        queued = len(s.kept)

        def busy_rule(time):
            return self._busy_of_queued(queued - lo - np.searchsorted(ends, time, side="right"))

        busy = busy_rule(times)
        start = lo + np.searchsorted(ends, times, side="right")
        firsts = np.array([record.first for record in s.kept[lo:hi + 1]] + [0], dtype=np.int64)
        first = firsts[np.minimum(start - lo, len(firsts) - 1)]
        waits = ~busy & (start < queued) & self._long_wait(ks, first, ro_ctrl)
        s.busy.update(zip(ks.tolist(), busy.tolist()))

        # counts in the order that one event at a time would first have made them
        counts = (("readout_long_wait_decisions", waits),
                  ("readout_busy_edge_phase_7", busy != busy_rule(times - 1)),
                  ("readout_busy_edge_phase_8", busy != busy_rule(times + 1)),
                  ("readout_busy_decisions", busy), ("readout_busy_by_entries", busy))
        found = []
        for rank, (name, hits) in enumerate(counts):
            at = np.flatnonzero(hits)
            if len(at):
                found.append((int(at[0]), rank, name, len(at)))
        for _, _, name, amount in sorted(found):
            self._bump(name, amount)
        return busy

    @staticmethod
    def _fits(s, record, time):
        """Whether the record's queue entry is free, with the handshakes up to `time`."""
        return len(s.kept) - s.completed(time) < QUEUE_RECORDS

    def decided(self, k, l1a, ro_ctrl):
        """L1As of event k per partition, once decided."""
        s = self._segment()
        m = self.model
        enables = ro_ctrl >> 4 & 0xF
        window = window_of(ro_ctrl)
        partitions = 0
        for q in range(len(l1a)):
            if m.word_ecr[k, q]:
                s.ecr_count[q] = (s.ecr_count[q] + 1) & 0xFF
                s.event_count[q] = 0
            if not l1a[q]:
                continue
            l1id = s.ecr_count[q] << 24 | s.event_count[q]
            s.event_count[q] = (s.event_count[q] + 1) & 0xFFFFFF
            if not enables >> q & 1:
                continue
            partitions += 1
            self._bump("l1a_with_readout")
            queued = s.t0 + PHASES * (k + 3) + QUEUE_PHASE + q
            record = Record(k, q, window, l1id, queued)
            record.order = (int(m.orbit_no[k]) & 0xFFFFFFFF, int(m.x[k]), q)
            fits = self._fits(s, record, queued - 1)
            if fits != self._fits(s, record, queued):
                self._bump("readout_fit_edge")
            if fits and not self._fits(s, record, queued - 2):
                self._bump("readout_fit_just_freed")
            if fits:
                s.keep(record)
                if len(s.kept) - s.completed(queued - 1) == QUEUE_RECORDS:
                    self._bump("readout_queue_full")
            else:
                s.drops.append(record)
                self._bump("readout_drops")
                m._status_set(ST_READOUT_OVERFLOW, queued, queued + OVERFLOW_LAG)
        if partitions == 4:
            self._bump("four_partition_crossings")

    def _crossing_beats(self, c, cache):
        m = self.model
        if c in cache:
            return cache[c]
        if c < 0 or not m.locked[c]:
            beats = [0] * BEATS_PER_CROSSING
        else:
            bits = np.zeros(384 + 3 * 1024, dtype=bool)
            bits[0:384] = m.inputs[c, :384]
            items = m.b.items
            bits[384:384 + items] = m.tbp[c]
            bits[1408:1408 + items] = m.tap[c]
            bits[2432:2432 + items] = m.tav[c]
            beats = pack_beats(bits)
        cache[c] = beats
        return beats

    def _expected_record(self, record, cache):
        m = self.model
        k, q = record.k, record.q
        after = int(m.l1id_hist[k, q])
        l1id = (after & 0xFF000000) | ((after - 1) & 0xFFFFFF)
        if l1id != record.l1id:
            m.error("periphery L1ID 0x%08x of event %d partition %d differs from the model's "
                    "0x%08x" % (record.l1id, k, q, l1id))
        header = (l1id | (int(m.x[k]) & 0xFFF) << 32 | q << 48 | record.window << 50
                  | (int(m.ttype[k, q]) & 0xFF) << 56
                  | (m.blocks[m.block_of[k]].number & 0xFFFFFFFF) << 64
                  | (int(m.orbit_no[k]) & 0xFFFFFFFF) << 96)
        beats = [header]
        for c in range(record.first, record.last + 1):
            if c >= self.model.K:
                beats.extend([None] * BEATS_PER_CROSSING)
            else:
                beats.extend(self._crossing_beats(c, cache))
        return beats

    def _describe(self, record):
        m = self.model
        return ("record of event %d (crossing %d, orbit %d, L1ID 0x%08x) partition %d, window %d"
                % (record.k, m.x[record.k], m.orbit_no[record.k], record.l1id, record.q,
                   record.window))

    @staticmethod
    def _describe_seen(seen):
        header = seen.header()
        return ("record on the stream at cycle %d (header %032x: crossing %d, partition %d, "
                "L1ID 0x%08x, orbit %d, %d beats)"
                % (seen.beats[0][0], header, header >> 32 & 0xFFF, header >> 48 & 3,
                   header & 0xFFFFFFFF, header >> 96, len(seen.beats)))

    def _record_mismatch(self, text, brief=None):
        m = self.model
        if self.first_record_mismatch is None:
            self.first_record_mismatch = text
            m.mismatches.append("first record mismatch: " + text)
        else:
            m.mismatches.append(brief or text)

    def _pair_records(self, s):
        """Pairs kept and observed records by L1ID and partition (else event), in stream order.

        Returns (kept index or None, observed index or None) pairs in stream order. Where the
        record at hand is not on the stream and the next record on the stream belongs to no kept
        record, the two are paired by position so that their beats are compared."""
        keys = set()
        for record in s.kept:
            keys.add((record.l1id, record.q))
            keys.add(record.order)
        used = set()
        pairs = []
        j = 0
        for n, record in enumerate(s.kept):
            found = [i for i in s.find(record) if i >= j and i not in used]
            if found:
                for i in range(j, found[0]):
                    pairs.append((None, i))
                pairs.append((n, found[0]))
                used.add(found[0])
                j = found[0] + 1
            elif j < len(s.observed) and s.observed[j].key() not in keys \
                    and s.observed[j].event() not in keys:
                pairs.append((n, j))
                j += 1
            else:
                pairs.append((n, None))
        for i in range(j, len(s.observed)):
            pairs.append((None, i))
        return pairs

    def _check_records(self, s, seg):
        m = self.model
        st = m.st
        ended_by_reset = seg.end != st.end
        cache = {}
        for c, _, _ in s.beats:
            if c < s.t0:
                m.error("record beat at cycle %d before the phase lock" % c)
                break
        cycles = [b[0] for b in s.beats]
        if len(set(cycles)) != len(cycles):
            m.error("two stream handshakes logged in one cycle")
        pairs = self._pair_records(s)
        last_seen = max([n for n, i in pairs if n is not None and i is not None], default=-1)
        previous = None
        for n, i in pairs:
            if n is None:
                seen = s.observed[i]
                self._record_mismatch("unexpected %s" % self._describe_seen(seen))
                self._bump("record_resyncs")
                continue
            record = s.kept[n]
            if i is None:
                if n > last_seen:
                    if ended_by_reset:
                        self._bump("records_cut_by_reset")
                        continue
                    if record.last >= s.K - TAIL_CROSSINGS:
                        self._bump("records_at_end")
                        continue
                following = [p for p in pairs if p[1] is not None and p[0] is not None
                             and p[0] > n]
                after = (", next on the stream: %s" % self._describe_seen(s.observed[following[0][1]])
                         if following else "")
                self._record_mismatch("%s (queued at cycle %d) never sent%s"
                                      % (self._describe(record), record.queued, after),
                                      "%s never sent" % self._describe(record))
                self._bump("record_resyncs")
                continue
            seen = s.observed[i]
            expected = self._expected_record(record, cache)
            complete = seen.end != NEVER
            bad = []
            if not complete and not (i == len(s.observed) - 1
                                     and (ended_by_reset or record.last >= s.K - TAIL_CROSSINGS)):
                bad.append("stream ends after %d beats without TLAST" % len(seen.beats))
            if not complete and i == len(s.observed) - 1 and ended_by_reset:
                self._bump("partial_records")
                self._bump("records_cut_by_reset")
            for b, (cycle, tlast, data) in enumerate(seen.beats):
                if b >= len(expected):
                    bad.append("beat %d at cycle %d is past the end of the record (%d beats)"
                               % (b, cycle, len(expected)))
                    break
                want_last = b == len(expected) - 1
                if expected[b] is not None and data != expected[b]:
                    diff = data ^ expected[b]
                    bad.append("beat %d at cycle %d: expected %032x seen %032x (differs in %s)"
                               % (b, cycle, expected[b], data, self._beat_fields(b, diff)))
                if tlast != want_last:
                    bad.append("beat %d at cycle %d: TLAST %d, expected %d"
                               % (b, cycle, tlast, want_last))
            if complete and len(seen.beats) < len(expected):
                bad.append("TLAST after %d beats, expected %d" % (len(seen.beats), len(expected)))
            if bad:
                details = self.first_record_mismatch is None or self._detailed < DETAIL_RECORDS
                if details:
                    self._detailed += 1
                text = "%s, on the stream from cycle %d: %s%s" % (
                    self._describe(record), seen.beats[0][0], "; ".join(bad[:4]),
                    " (and %d more)" % (len(bad) - 4) if len(bad) > 4 else "")
                brief = "%s: %d beats differ, first %s" % (self._describe(record), len(bad),
                                                          bad[0])
                self._record_mismatch(text, text if details else brief)
            elif complete:
                self._bump("records")
                self._bump("records_window_%d" % record.window)
                self._bump("record_beats", len(seen.beats))
                if previous is not None and previous.last >= record.first:
                    self._bump("overlapping_records")
                if previous is not None and previous.window != record.window:
                    self._bump("records_windows_changed")
            previous = record
        self._long_stalls(s)

    @staticmethod
    def _beat_fields(b, diff):
        if b == 0:
            names = []
            for name, lo, width in (("L1ID", 0, 32), ("crossing", 32, 12), ("partition", 48, 2),
                                    ("window", 50, 2), ("trigger type", 56, 8),
                                    ("block", 64, 32), ("orbit", 96, 32)):
                if diff >> lo & ((1 << width) - 1):
                    names.append(name)
            if diff & ~((1 << 44) - 1 | 0xF << 48 | 0xFF << 56 | ((1 << 64) - 1) << 64):
                names.append("reserved bits")
            return ", ".join(names)
        group = (b - 1) % BEATS_PER_CROSSING
        crossing = (b - 1) // BEATS_PER_CROSSING
        if group < 3:
            kind, base = "inputs", 128 * group
        else:
            kind = ("TBP", "TAP", "TAV")[(group - 3) // 8]
            base = 128 * ((group - 3) % 8)
        bit = (diff & -diff).bit_length() - 1
        return "window crossing %d %s, first at %d" % (crossing, kind, base + bit)

    def _long_stalls(self, s):
        """Gaps of more than 500 cycles between handshakes."""
        cycles = [b[0] for b in s.beats]
        for a, b in zip(cycles, cycles[1:]):
            if b - a > 500:
                self._bump("long_stalls")

    # REGISTER READS
    def check_read(self, r, reg):
        """Checks a register read of this part of the map; False leaves it to the model."""
        if reg.name in ("RO_STATUS", "FREQ_COUNT", "FREQ_STATUS", "BUSY_FRACTION"):
            self._segment().reads.append((r, reg))
            return True
        if reg.name == "STATUS":
            self._segment().reads.append((r, reg))
        return False

    def _check_ro_status(self, s, r):
        """Queue and slots exactly as they stood in the cycle before RVALID.

        The busy bit may be the rule applied in that cycle or the result of one of the last two
        decisions, because the specification gives no cycle for it outside the decisions."""
        m = self.model
        time = r["time"] - 1
        start, end = s.status(time)
        queued = end - start
        slots = used_slots(s.kept[start:end])
        c = (time - s.t0) // PHASES
        busy_allowed = set()
        for k in (c - 3, c - 2):
            if k in s.busy:
                busy_allowed.add(s.busy[k])
        n = c - 2
        if 0 <= n < s.K and m.locked[n]:
            busy_allowed.add(QUEUE_RECORDS - queued < m.b.parts)
        if not busy_allowed:
            busy_allowed = {False}
        data = r["data"]
        self._bump("ro_status_reads")
        if queued:
            self._bump("ro_status_reads_nonempty")
        if data & ~0x17F1F or (data & 0x1F, data >> 8 & 0x7F) != (queued, slots) \
                or bool(data >> 16 & 1) not in busy_allowed:
            m.error("read RO_STATUS at cycle %d: 0x%05x (queued %d, slots %d, busy %d), "
                    "expected queued %d, slots %d, busy in %s"
                    % (r["time"], data, data & 0x1F, data >> 8 & 0x7F, data >> 16 & 1, queued,
                       slots, sorted(int(v) for v in busy_allowed)))

    # CLOCKS
    def _clock_anchors(self):
        anchors = [(0, CORE_HALF_PS, CORE_HALF_PS)]
        for cycle, text in self.model.st.marks:
            words = text.split()
            if words and words[0] == "clock":
                anchors.append((cycle, int(words[1]), int(words[2])))
        anchors.sort()
        return anchors

    def edge_time(self, edge):
        n = bisect_right(self.anchor_cycles, edge) - 1
        cycle, time, half = self.clock_anchors[max(n, 0)]
        return time + (edge - cycle) * 2 * half

    @staticmethod
    def ref_edges(start_ps, end_ps):
        """Reference rising edges in (start, end]."""
        return ((end_ps - REF_FIRST_EDGE_PS) // REF_PERIOD_PS
                - (start_ps - REF_FIRST_EDGE_PS) // REF_PERIOD_PS)

    # RW REGISTER HISTORY
    def _history(self, seg, addr, reset, mask):
        changes = [(seg.start, reset)]
        value = reset
        for w in sorted(self.model.st.writes, key=lambda w: w["time"]):
            if w["addr"] & 0xFFFFC != addr or w["resp"] != 0:
                continue
            if not seg.start <= w["time"] < seg.end:
                continue
            bytemask = 0
            for b in range(4):
                if w["strb"] >> b & 1:
                    bytemask |= 0xFF << (8 * b)
            value = ((value & ~bytemask) | (w["data"] & bytemask)) & mask
            changes.append((w["time"], value))
        return changes

    def _value_at(self, changes, time, name):
        value = changes[0][1]
        for t, v in changes:
            if t <= time:
                value = v
        near = [v for t, v in changes[1:] if time - WRITE_GUARD <= t <= time + WRITE_GUARD + PHASES]
        if any(v != value for v in near):
            self.model.error("%s written at a cycle next to the start of a gate or interval "
                             "(cycle %d); the stimulus must keep clear of it" % (name, time))
        return value

    # FREQUENCY METER
    def _frequency(self, s, seg):
        m = self.model
        gate_changes = self._history(seg, 0x900, FREQ_GATE_RESET, 0xFFFFFF)
        resets = []
        low = None
        for cycle, value in sorted(m.st.ref_resets):
            if value == 0 and low is None:
                low = cycle
            elif value == 1 and low is not None:
                resets.append((low, cycle))
                low = None
        if low is not None:
            resets.append((low, NEVER))
        gates = []
        c = 0
        while True:
            start = s.t0 + PHASES * c
            length = max(self._value_at(gate_changes, start, "FREQ_GATE"), 1)
            end = start + PHASES * length
            if end > seg.end:
                break
            ranges = []
            for shift in (0, PHASES):
                span = self.edge_time(end + shift) - self.edge_time(start + shift)
                ranges.append((span // REF_PERIOD_PS - 1, -(-span // REF_PERIOD_PS) + 1))
            lo = min(a for a, _ in ranges)
            hi = max(b for _, b in ranges)
            overlap = "no"
            for a, b in resets:
                if a <= end - REF_SYNC_MARGIN and b >= start + REF_SYNC_MARGIN:
                    overlap = "yes"
                    break
                if not (a > end + REF_SYNC_MARGIN or b < start - REF_SYNC_MARGIN):
                    overlap = "maybe"
            gates.append(dict(start=start, end=end, lo=lo, hi=hi, overlap=overlap))
            c += length
        events = [(g["end"], 1, n) for n, g in enumerate(gates)]
        events += [(a, 0, None) for a, _ in resets if seg.start <= a < seg.end]
        events.sort()
        states = {(None, 0)}
        timeline = [(seg.start, frozenset(states))]
        for time, kind, n in events:
            if kind == 0:
                states = {(count, 0) for count, _ in states}
            else:
                overlap = gates[n]["overlap"]
                if overlap == "no":
                    states = {(n, 1)}
                elif overlap == "maybe":
                    states = states | {(n, 1)}
            timeline.append((time, frozenset(states)))
        self._bump("freq_gates", len(gates))
        for a, b in resets:
            if a > seg.start + 100 and any(g["overlap"] == "no" and g["start"] > b for g in gates):
                self._bump("freq_gates_after_ref_reset")
        return gates, timeline

    @staticmethod
    def _states_near(timeline, time, early, late, times):
        n = bisect_right(times, time - early) - 1
        states = set(timeline[max(n, 0)][1])
        for t, st in timeline[max(n, 0) + 1:]:
            if t > time + late:
                break
            states |= st
        return states

    def _check_freq_read(self, r, reg, gates, timeline, times):
        m = self.model
        states = self._states_near(timeline, r["time"], READ_EARLY, READ_LATE, times)
        data = r["data"]
        if reg.name == "FREQ_STATUS":
            valid = {v for _, v in states}
            self._bump("freq_status_reads")
            if data & ~1 or (data & 1) not in valid:
                m.error("read FREQ_STATUS at cycle %d: 0x%x, expected valid in %s"
                        % (r["time"], data, sorted(valid)))
            elif valid == {1}:
                self._bump("freq_valid_reads")
            elif valid == {0}:
                self._bump("freq_invalid_reads")
            return
        ranges = []
        for count, _ in states:
            if count is None:
                ranges.append((0, 0))
            else:
                ranges.append((gates[count]["lo"], gates[count]["hi"]))
        self._bump("freq_count_reads")
        if not any(lo <= data <= hi for lo, hi in ranges):
            m.error("read FREQ_COUNT at cycle %d: %d, expected %s"
                    % (r["time"], data, " or ".join("%d to %d" % rg if rg[0] != rg[1]
                                                    else "%d" % rg[0] for rg in sorted(ranges))))

    def _check_freq_done(self, s, reads, gates, seg):
        m = self.model
        clears = [w["time"] for w in m.st.writes
                  if w["addr"] & 0xFFFFC == 0x008 and w["resp"] == 0 and w["strb"] >> 1 & 1
                  and w["data"] >> ST_FREQ_DONE & 1 and seg.start <= w["time"] < seg.end]
        sure = [g for g in gates if g["overlap"] == "no"]
        maybe = [g for g in gates if g["overlap"] != "yes"]
        lower = m._timeline([g["end"] - 2 for g in sure], [g["end"] + READ_EARLY for g in sure],
                            clears, seg.start)
        upper = m._timeline([g["end"] - 2 for g in maybe], [g["end"] + READ_EARLY for g in maybe],
                            clears, seg.start)
        for r in reads:
            a = m._state_at(lower, r["time"] - 1)
            b = m._state_at(upper, r["time"] - 1)
            if a != b or a not in (0, 1):
                continue
            self._bump("freq_done_checked")
            if (r["data"] >> ST_FREQ_DONE & 1) != a:
                m.error("read STATUS at cycle %d: freq_done %d, expected %d"
                        % (r["time"], r["data"] >> ST_FREQ_DONE & 1, a))

    # BUSY MONITOR
    def _busy_intervals(self, s, seg, first):
        m = self.model
        changes = self._history(seg, 0x90C, BUSY_K_RESET, 0x1F)
        ports = m.b.tw_ports
        bits = ((m.busy_sample[:, None] >> np.arange(ports, dtype=np.uint64)[None, :])
                & np.uint64(1)).astype(np.int64)
        sums = np.concatenate([np.zeros((1, ports), dtype=np.int64),
                               np.cumsum(bits, axis=0)])
        timeline = [(seg.start, None)]
        c = first
        intervals = 0
        while True:
            k = self._value_at(changes, s.t0 + PHASES * c, "BUSY_MON_CTRL") & 0x1F
            end = c + (1 << k)
            if end > s.K:
                break
            counts = tuple(int(v) for v in sums[end] - sums[c])
            timeline.append((s.t0 + PHASES * (end - 1), counts))
            intervals += 1
            c = end
        return timeline, intervals

    def _check_busy_reads(self, s, seg, reads):
        m = self.model
        if not reads:
            return
        if m.lock is None:
            for r, reg in reads:
                if r["data"]:
                    m.error("read BUSY_FRACTION[%d] at cycle %d: %d before the crossing lock, "
                            "expected 0" % (reg.index, r["time"], r["data"]))
            return
        timeline, intervals = self._busy_intervals(s, seg, m.lock)
        times = [t for t, _ in timeline]
        for r, reg in reads:
            n = bisect_right(times, r["time"] - BUSY_READ_EARLY) - 1
            allowed = {timeline[max(n, 0)][1]}
            for t, counts in timeline[max(n, 0) + 1:]:
                if t > r["time"] + BUSY_READ_LATE:
                    break
                allowed.add(counts)
            values = {0 if counts is None else counts[reg.index] for counts in allowed}
            if r["data"] not in values:
                m.error("read BUSY_FRACTION[%d] at cycle %d: %d, expected %s"
                        % (reg.index, r["time"], r["data"],
                           " or ".join(str(v) for v in sorted(values))))
        self._bump("busy_intervals", intervals)
        self._bump("busy_fraction_reads", len(reads))
        self._bump("busy_fraction_nonzero", sum(1 for r, _ in reads if r["data"]))
        if self.segments_seen > 1 and len(timeline) > 1:
            self._bump("busy_fraction_zero_after_reset",
                        sum(1 for r, _ in reads
                            if r["time"] < timeline[1][0] - BUSY_READ_EARLY and r["data"] == 0))

    # CALIBRATION
    def _cal_orbits(self):
        """Orbit count the arbiter uses for each event: the flywheel's, also on a re-lock."""
        m = self.model
        orbits = m.orbit_no.copy()
        previous = np.concatenate([[False], m.locked[:-1]])
        ks = np.nonzero(m.locked & previous)[0]
        orbits[ks] = m.orbit_no[ks - 1] + (m.pred1[ks] == 0)
        return orbits

    def _relock_grants(self, orbits):
        """Events of re-lock crossings: a released requester valid for the first time is granted
        exactly when the flywheel's crossing number and orbit count open the gate."""
        m = self.model
        sample = m.cal_sample
        for n in np.nonzero(orbits != m.orbit_no)[0].tolist():
            self._bump("cal_relock_events")
            if m.cal_type[n].any():
                self._bump("cal_relock_grants")
            if n < 4 or m.pred2[n] < 0:
                continue
            cfg = m.blocks[m.block_of[n]]
            ctrl = cfg.reg("CAL_CTRL")
            turn = cfg.reg("CAL_TURN")
            word, _ = cfg.tables["BUNCH_GROUP"]
            gate = bool(ctrl >> 8 & 1 and word[int(m.pred2[n])] >> (ctrl & 0xF) & 1)
            enables = cfg.reg("CAL_ENABLE")
            fresh = [r for r in range(m.b.tw_ports)
                     if enables >> r & 1 and sample[n - 1, r] and sample[n - 2, r] == sample[n - 1, r]
                     and not sample[n - 3, r] and not sample[n - 4, r]]
            if not gate or not fresh:
                continue
            on_turn = orbits[n] % max(turn & 0xFFFF, 1) == turn >> 16
            granted = bool(m.cal_type[n].any())
            self._bump("cal_relock_events_%s" % ("on_turn" if on_turn else "off_turn"))
            if on_turn and not granted:
                m.error("model makes no calibration grant for event %d, a re-lock crossing whose "
                        "flywheel orbit count %d is a calibration turn (requesters %s valid)"
                        % (n, orbits[n], fresh))

    def _calibration_checks(self, s):
        """Rules of the specification checked on the model's grants, with cover points."""
        m = self.model
        orbits = self._cal_orbits()
        self._relock_grants(orbits)
        grants = np.argwhere(m.cal_type != 0)
        per_event = np.bincount(grants[:, 0], minlength=s.K) if len(grants) else np.zeros(s.K)
        if (per_event > 1).any():
            m.error("model grants two requesters for event %d" % int(np.argmax(per_event > 1)))
        order = []
        for n, r in grants.tolist():
            cfg = m.blocks[m.block_of[n]]
            ctrl = cfg.reg("CAL_CTRL")
            turn = cfg.reg("CAL_TURN")
            word, _ = cfg.tables["BUNCH_GROUP"]
            number = int(m.pred2[n])
            if number < 0 or not word[number] >> (ctrl & 0xF) & 1 or not ctrl >> 8 & 1 \
                    or orbits[n] % max(turn & 0xFFFF, 1) != turn >> 16:
                m.error("model grant of requester %d for event %d outside the calibration "
                        "crossings" % (r, n))
            part = cfg.reg("PORT_PARTITION", r // 16) >> (2 * (r % 16)) & 3
            self._bump("cal_grants_partition_%d" % part)
            order.append(r)
        rounds = 0
        ports = m.b.tw_ports
        for n in range(0, len(order) - ports + 1):
            if order[n:n + ports] == list(range(ports)):
                rounds += 1
        self._bump("cal_full_rounds", rounds)

        # crossings where a valid request met a closed gate
        sample = m.cal_sample
        granted = set(r for _, r in grants.tolist())
        valid = (sample[1:] != 0) & (sample[1:] == sample[:-1])
        for c in np.nonzero(valid.any(axis=1))[0].tolist():
            n = c + 2
            if n >= s.K or not m.locked[n] or m.pred2[n] < 0:
                continue
            cfg = m.blocks[m.block_of[n]]
            ctrl = cfg.reg("CAL_CTRL")
            turn = cfg.reg("CAL_TURN")
            word, known = cfg.tables["BUNCH_GROUP"]
            number = int(m.pred2[n])
            if not known[number] or not word[number] >> (ctrl & 0xF) & 1:
                continue
            if not ctrl >> 8 & 1:
                self._bump("cal_disabled_skips")
            elif orbits[n] % max(turn & 0xFFFF, 1) != turn >> 16:
                self._bump("cal_turn_skips")
            elif not m.cal_type[n].any():
                enables = cfg.reg("CAL_ENABLE")
                rs = np.nonzero(valid[c])[0].tolist()
                if any(enables >> r & 1 and r in granted for r in rs):
                    self._bump("cal_held_not_regranted")

    # SEGMENT END
    def segment_done(self, seg):
        """Called once the events of a reset segment are known."""
        m = self.model
        s = self._segment()
        self._check_records(s, seg)
        reads = s.reads
        gates, timeline = self._frequency(s, seg)
        freq_times = [t for t, _ in timeline]
        clocks = set(half for _, _, half in self.clock_anchors)
        self.model.cover["freq_clock_settings"] = len(clocks)
        busy_reads = []
        status_reads = []
        for r, reg in reads:
            if reg.name == "RO_STATUS":
                self._check_ro_status(s, r)
            elif reg.name in ("FREQ_COUNT", "FREQ_STATUS"):
                self._check_freq_read(r, reg, gates, timeline, freq_times)
            elif reg.name == "BUSY_FRACTION":
                busy_reads.append((r, reg))
            elif reg.name == "STATUS":
                status_reads.append(r)
        self._check_busy_reads(s, seg, busy_reads)
        self._check_freq_done(s, status_reads, gates, seg)
        self._overflow_reads(s, status_reads)
        if m.K:
            self._calibration_checks(s)
        if seg.end == m.st.end:
            self._final_checks()

    def _overflow_reads(self, s, status_reads):
        if not s.drops:
            return
        first = s.drops[0].queued + OVERFLOW_LAG
        for r in status_reads:
            if r["time"] > first and r["data"] >> ST_READOUT_OVERFLOW & 1:
                self._bump("overflow_flag_reads")

    def _final_checks(self):
        m = self.model
        if self.handled_beats != len(self.stream):
            m.error("%d record beats were taken outside any phase-locked stretch of reset release"
                    % (len(self.stream) - self.handled_beats))
        if m.scenario == "readout_target":
            busy = m.cover.get("readout_busy_decisions", 0)
            print("readout-target: %d L1As with readout, %d records, %d decisions with readout "
                  "busy, %d readout-busy vetoes, %d records dropped"
                  % (m.cover.get("l1a_with_readout", 0), m.cover.get("records", 0), busy,
                     m.cover.get("veto_source_1", 0), m.cover.get("readout_drops", 0)))
            if busy or m.cover.get("readout_drops", 0):
                m.error("readout target missed: readout busy in %d decisions" % busy)
        if m.scenario == "ro_occupancy" and m.cover.get("readout_drops", 0):
            m.error("%d records lost although every partition enables readout busy"
                    % m.cover["readout_drops"])
        for name, minimum in sorted(self.cover_goals().items()):
            if m.cover.get(name, 0) < minimum:
                m.error("periphery cover point %s reached %d, needs %d"
                        % (name, m.cover.get(name, 0), minimum))

    def cover_goals(self):
        return dict(COVER_GOALS.get(self.model.scenario, {}))
