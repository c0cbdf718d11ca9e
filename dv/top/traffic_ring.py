"""Ingest, ring pointers and DRAM traffic of one reset era, replayed from the logs."""

import bisect

import numpy as np

import hvf_model as m

# Pointer moves whose exact cycle the logs do not show are allowed this many
# cycles after their cause. It is the specification's bound on a queue drop
# decision and on the admission hold, and no other pointer latency is stated.
SETTLE = 80
# a candidate accepted this many cycles after the tlast of its beam's first packet finds the
# beam started (specification, Pointers)
STARTED_LATE = 66
# an invalid range is seen this many cycles after the beat that ends its row (the C/4-th sample
# beat of a long packet), after the cycle that follows a refused row's sequence beat, or after a
# failed row's last write response; a gap's range goes with the row that reveals it
# (specification, Invalid ranges)
RANGE_LATE = 70
# bursts presented on AR up to this many cycles after a bump's switch write may still be issued
BUMP_ISSUE = 4
# packets this close to a bump may fall on either side of it; their writes decide
BUMP_NEAR = 16
# later packets of a beam searched for the first written row after an unwritten one
FOLLOWERS = 4
NEVER = float("inf")
ROW_BUFFER = 4
# a row's place is surely free for a sequence beat at edge n once its last W beat is accepted by
# edge n + FREE_BY, and surely held while the W beat HELD_BEHIND places before that last one is
# accepted at edge n + 1 or later (specification, Sequence rules)
FREE_BY = 3
HELD_BEHIND = 4


class Row:
    def __init__(self, generation, seq, packet, status, t_seq, t_last, t_end=None):
        self.generation = generation
        self.seq = seq
        self.packet = packet
        self.status = status
        self.t_seq = t_seq
        self.t_last = t_last
        # the beat that ends the row: its tlast, or the C/4-th sample beat of a long packet
        self.t_end = t_last if t_end is None else t_end
        self.samples = None
        self.expected_bursts = []
        self.bursts = []
        self.issue = (t_seq, t_seq + SETTLE)
        self.done = (NEVER, NEVER)
        self.last_w = None
        self.held_w = None
        self.gap = None
        self.order_index = None
        self.revealed_by = None

    def range_times(self):
        """Edges from which the range the row records is possibly and surely seen."""
        if self.status == "werr":
            return self.done[0], self.done[0] + RANGE_LATE
        return self.gap_times()

    def gap_times(self):
        """The same for a gap that the row reveals, which enters with the row."""
        if self.status == "nobuf":
            return self.t_seq, self.t_seq + 1 + RANGE_LATE
        return self.t_end, self.t_end + RANGE_LATE


class Generation:
    def __init__(self, beam, number, gen_start, cycle, layout, cause):
        self.beam = beam
        self.number = number
        self.gen_start = gen_start
        self.start_cycle = cycle
        self.visible = cycle + {"restart": SETTLE, "start": STARTED_LATE}.get(cause, 0)
        self.end_cycle = NEVER
        self.layout = layout
        self.cause = cause
        self.rows = {}
        # per row from gen_start: (issue early, issue late, done early, done late)
        self.order = []
        self.raises = []
        self.ranges = []
        self.range_rows = {}
        self.range_count = 0

    def offset(self, seq):
        return m.seq_diff(seq, self.gen_start)

    def finish(self):
        self.issue_early = prefix_max([o[0] for o in self.order])
        self.issue_late = prefix_max([o[1] for o in self.order])
        self.done_early = prefix_max([o[2] for o in self.order])
        self.done_late = prefix_max([o[3] for o in self.order])

    def count_by(self, times, cycle):
        return bisect.bisect_right(times, cycle)

    def issued(self, cycle, early=True):
        times = self.issue_early if early else self.issue_late
        return m.seq_add(self.gen_start, self.count_by(times, cycle))

    def committed(self, cycle, early=True):
        times = self.done_early if early else self.done_late
        return m.seq_add(self.gen_start, self.count_by(times, cycle))

    def commit_time(self, seq, early=True):
        """Earliest cycle at which committed is past seq."""
        k = self.offset(seq)
        if k < 0:
            return -1
        times = self.done_early if early else self.done_late
        return times[k] if k < len(times) else NEVER

    def oldest(self, cycle, early=True):
        value = self.gen_start
        issued = self.issued(cycle, early)
        lap = m.seq_add(issued, -self.layout.depth)
        if m.older(value, lap):
            value = lap
        for seq, lo, hi in self.raises:
            if (lo if early else hi) <= cycle and m.older(value, seq):
                value = seq
        return value

    def in_range(self, seq, cycle):
        if self.range_count != len(self.ranges):
            rows = {}
            for first, last, added, _ in self.ranges:
                for k in range(m.seq_diff(last, first) + 1):
                    key = m.seq_add(first, k)
                    rows[key] = min(rows.get(key, added), added)
            self.range_rows = rows
            self.range_count = len(self.ranges)
        return self.range_rows.get(seq, cycle + 1) <= cycle


def prefix_max(values):
    out = []
    top = -1
    for v in values:
        top = max(top, v)
        out.append(top)
    return out


class Beam:
    def __init__(self):
        self.started = False
        self.expected = 0
        self.restart_point = None
        self.number = 0
        self.generations = []

    def current(self):
        return self.generations[-1] if self.generations else None

    def at(self, cycle):
        """Generation current at a cycle, or None before the beam started."""
        for generation in reversed(self.generations):
            if generation.start_cycle <= cycle:
                return generation
        return None


def row_bursts(layout, beam, slot):
    """(address, beats, subband) of every write burst of one row."""
    out = []
    for j in range(layout.subbands):
        out.extend((a, n, j) for a, n in split_blocks(layout.address(beam, j, slot),
                                                      layout.sb_channels))
    return out


def split_blocks(address, length):
    out = []
    end = address + length
    while address < end:
        stop = min(end, (address // m.BURST_BYTES + 1) * m.BURST_BYTES)
        out.append((address, (stop - address) // m.BEAT_BYTES))
        address = stop
    return out


def beat_bytes(value):
    return value.to_bytes(32, "little")


class WriteBurst:
    def __init__(self, valid, hs, wid, addr, length):
        self.valid = valid
        self.hs = hs
        self.id = wid
        self.addr = addr
        self.beats = length + 1
        self.data = []
        self.first_beat = 0
        self.b = None
        self.row = None


class ReadBurst:
    def __init__(self, valid, hs, rid, addr, length):
        self.valid = valid
        self.hs = hs
        self.id = rid
        self.addr = addr
        self.length = length + 1
        self.beats = []

    @property
    def last_cycle(self):
        return self.beats[-1][0] if len(self.beats) == self.length else NEVER

    def addresses(self):
        return [self.addr + m.BEAT_BYTES * i for i in range(self.length)]


class Ring:
    def __init__(self, config, logs, era, report):
        self.config = config
        self.era = era
        self.report = report
        self.limit = logs.eras.limit(era)
        self.config_end = logs.end
        self.beams = [Beam() for _ in range(m.BEAMS)]
        self.rows = []
        self.events = {}
        self.possible = {}
        self.refusals = []
        self.misshapen = []
        self.lost = []
        self.decide(logs)
        self.rows_t_seq = [row.t_seq for row in self.rows]
        self.match_writes(logs)
        self.time_rows()
        self.count_misshapen()
        self.table_replay()
        for beam in self.beams:
            for generation in beam.generations:
                generation.finish()
        self.check_pacing()
        self.reads = self.read_bursts(logs)

    def count(self, counter, early, late=None):
        self.events.setdefault(counter, []).append((early, early + SETTLE if late is None
                                                    else late))

    def in_era(self, logs, cycle):
        return logs.eras.of(cycle) == self.era

    # packet decisions

    def decide(self, logs):
        packets = []
        for entry in logs.spec:
            tag, index, first, last = entry
            if not self.in_era(logs, first) or tag == "A":
                continue
            packet = logs.packets[index]
            nbeats = len(packet.data)
            t_seq = first + 1
            packets.append((t_seq, index, first, last, packet, nbeats))
        packets.sort(key=lambda p: p[0])
        by_beam = {}
        for _, _, _, last, packet, _ in packets:
            by_beam.setdefault(packet.data[0] & 0x3F, []).append((packet, last))
        self.followers = {}
        for arrivals in by_beam.values():
            for k, (packet, _) in enumerate(arrivals):
                self.followers[packet.index] = arrivals[k + 1:k + 1 + FOLLOWERS]
        bumps = list(self.config.bumps)
        self.aw_index = {}
        self.w_index = {}
        for entry in logs.dram:
            if entry[0] == "AW" and self.in_era(logs, entry[2]):
                self.aw_index.setdefault(entry[4], []).append(entry[1])
            elif entry[0] == "W" and self.in_era(logs, entry[1]):
                self.w_index.setdefault(entry[2], []).append((entry[1], entry[3]))
        for t_seq, index, first, last, packet, nbeats in packets:
            while bumps and bumps[0].cycle < t_seq and not (
                    t_seq - bumps[0].cycle <= BUMP_NEAR
                    and self.written_as(packet, last, bumps[0]) == "old"):
                self.bump(bumps.pop(0))
            if bumps and 0 <= bumps[0].cycle - t_seq <= BUMP_NEAR and self.written_as(
                    packet, last, bumps[0]) == "new":
                self.bump(bumps.pop(0))
            self.packet(t_seq, index, last, packet)
        while bumps:
            self.bump(bumps.pop(0))
        for beam in self.beams:
            for generation in beam.generations:
                generation.end_cycle = min(generation.end_cycle,
                                           self.limit if self.limit is not None else NEVER)

    def first_write(self, layout, beam, slot, t_last):
        address = layout.address(beam, 0, slot)
        times = [valid for valid in self.aw_index.get(address, [])
                 if t_last <= valid <= t_last + 100 * SETTLE]
        return min(times, default=NEVER)

    def written_as(self, packet, t_last, bump):
        """Generation, old or new, under which a packet near a bump was written, or None."""
        beam_index = packet.data[0] & 0x3F
        if beam_index >= m.BEAMS or len(packet.data) < 2:
            return None
        beam = self.beams[beam_index]
        old = NEVER
        if beam.started:
            generation = beam.current()
            slot = generation.offset(packet.data[1]) % generation.layout.depth
            old = self.first_write(generation.layout, beam_index, slot, t_last)
        start = beam.expected if beam.started else packet.data[1]
        slot = m.seq_diff(packet.data[1], start) % bump.layout.depth
        new = self.first_write(bump.layout, beam_index, slot, t_last)

        # a row refused or recorded invalid just before the bump is never written, so the next
        # written row of the beam shows where the new generation starts
        other = new != NEVER and not self.carries(
            packet, bump.layout.address(beam_index, 0, slot), new)
        if old == NEVER and (other or new == NEVER) and beam.started:
            side = self.follower_as(packet, beam_index, start, bump)
            if side is not None or not other:
                return side
        if other:
            return "old"

        # a later row of the beam can be written at the other address, so the earlier write
        # decides
        if old == new:
            return None
        return "old" if old < new else "new"

    def follower_as(self, packet, beam_index, start, bump):
        """Generation of an unwritten row near a bump, from the slot of a later row of its beam:
        the new generation starts at the row itself, or after it when the row is old."""
        seq = packet.data[1]
        depth = bump.layout.depth
        if not 0 <= m.seq_diff(seq, start) < depth:
            return None
        for later, t_last in self.followers.get(packet.index, []):
            if len(later.data) < 2:
                continue
            starts = {"new": start, "old": m.seq_add(seq, 1)}
            for side, gen_start in starts.items():
                slot = m.seq_diff(later.data[1], gen_start) % depth
                address = bump.layout.address(beam_index, 0, slot)
                valid = self.first_write(bump.layout, beam_index, slot, t_last)
                if valid != NEVER and self.carries(later, address, valid):
                    return side
        return None

    def carries(self, packet, address, valid):
        """Whether the burst presented at cycle valid to address holds the packet's first beat."""
        beats = self.w_index.get(address, [])
        if not beats or len(packet.data) < 2 + m.BEAT_BYTES // 4:
            return False
        _, data = min(beats, key=lambda beat: abs(beat[0] - valid))
        want = b"".join(d.to_bytes(4, "little") for d in packet.data[2:2 + m.BEAT_BYTES // 4])
        return beat_bytes(data) == want

    def bump(self, bump):
        self.count(m.CNT_GEN_BUMP, bump.cycle)
        for index, beam in enumerate(self.beams):
            beam.number = (beam.number + 1) & 0xFF
            if not beam.started:
                continue
            old = beam.current()
            old.end_cycle = bump.cycle
            beam.generations.append(Generation(index, beam.number, beam.expected, bump.cycle,
                                               bump.layout, "bump"))

    def packet(self, t_seq, index, t_last, packet):
        config = self.config
        header = packet.data[0]
        ptype = header >> 28
        beam_index = header & 0x3F
        tlast_at = packet.last.index(True) if True in packet.last else len(packet.data)
        layout = config.layout_at(t_seq)
        ctrl = config.ctrl.at(t_seq)
        if (not ctrl & m.CTRL_INGEST_EN or layout is None or ptype != 0xA
                or beam_index >= m.BEAMS or tlast_at < 2):
            self.count(m.CNT_DISCARD, t_seq - 1, t_last + SETTLE)
            return
        seq = packet.data[1]
        beam = self.beams[beam_index]
        if not beam.started:
            beam.started = True
            beam.expected = seq
            beam.generations.append(Generation(beam_index, beam.number, seq, t_seq, layout,
                                               "start"))

            # admission may see the beam started from the sequence beat of its first packet on,
            # and must from STARTED_LATE cycles after its tlast
            beam.current().visible = t_last + STARTED_LATE
        generation = beam.current()
        depth = generation.layout.depth
        d = m.seq_diff(seq, beam.expected)
        gap = None
        if 0 <= d < depth:
            if d > 0:
                gap = (beam.expected, m.seq_add(seq, -1))
            beam.restart_point = None
        elif beam.restart_point is not None and seq == beam.restart_point:
            beam.number = (beam.number + 1) & 0xFF
            generation.end_cycle = t_seq
            generation = Generation(beam_index, beam.number, seq, t_seq, generation.layout,
                                    "restart")
            beam.generations.append(generation)
            beam.expected = seq
            beam.restart_point = None
            self.count(m.CNT_RESTART, t_seq)
        else:
            self.count(m.CNT_PKT_SEQ, t_seq)
            beam.restart_point = m.seq_add(seq, 1) if beam.restart_point is None else None
            return

        samples_expected = generation.layout.channels // 4
        samples = tlast_at - 1
        status = "good" if samples == samples_expected else "short" if samples < samples_expected \
            else "long"
        t_end = t_seq + samples_expected if status == "long" else t_last
        row = Row(generation, seq, packet.index, status, t_seq, t_last, t_end)
        row.gap = gap
        if gap:
            # timed once the row's outcome is known
            for offset in range(m.seq_diff(gap[1], gap[0]) + 1):
                gap_seq = m.seq_add(gap[0], offset)
                gap_row = Row(generation, gap_seq, None, "gap", t_seq, t_seq)
                gap_row.revealed_by = row
                generation.order.append(None)
                gap_row.order_index = len(generation.order) - 1
                generation.rows[gap_seq] = gap_row
        generation.rows[seq] = row
        generation.order.append(None)
        row.order_index = len(generation.order) - 1
        beam.expected = m.seq_add(seq, 1)
        if status == "good":
            raw = b"".join(d.to_bytes(4, "little") for d in packet.data[2:2 + samples_expected])
            row.samples = np.frombuffer(raw, dtype=np.uint8)
            slot = generation.offset(seq) % depth
            row.expected_bursts = row_bursts(generation.layout, beam_index, slot)
            self.rows.append(row)
        else:
            self.misshapen.append(row)
            row.issue = (t_seq, t_end + SETTLE)
            row.done = (t_end, t_end + SETTLE)

    # writes

    def match_writes(self, logs):
        bursts = []
        for entry in logs.dram:
            tag, cycle = entry[0], entry[2] if entry[0] == "AW" else entry[1]
            if not self.in_era(logs, cycle):
                continue
            if tag == "AW":
                bursts.append(WriteBurst(*entry[1:]))
        beats = [e for e in logs.dram if e[0] == "W" and self.in_era(logs, e[1])]
        responses = [e for e in logs.dram if e[0] == "B" and self.in_era(logs, e[1])]
        self.w_beats = beats
        position = 0
        for burst in bursts:
            burst.data = beats[position:position + burst.beats]
            burst.first_beat = position
            position += burst.beats
        for burst, response in zip(bursts, responses):
            burst.b = response
        self.write_bursts = bursts
        for burst, response in zip(bursts, responses):
            if response[4] != burst.addr:
                self.report.error("write response at cycle %d names address %x, burst in order "
                                  "is at %x" % (response[1], response[4], burst.addr))
                break

        pending = list(self.rows)
        front = 0
        for burst in bursts:
            row = pending[front] if front < len(pending) else None
            if row is not None and row.expected_bursts[len(row.bursts)][0] == burst.addr:
                self.attach(row, burst)
            else:
                ahead = None
                if row is None or not row.bursts:
                    for j in range(front + 1, min(front + 16, len(pending))):
                        if pending[j].expected_bursts[0][0] == burst.addr:
                            ahead = j
                            break
                if ahead is None:
                    self.report.error("write burst at cycle %d to %x belongs to no accepted row"
                                      "%s" % (burst.hs, burst.addr, "" if row is None else
                                              " (beam %d row %d expected its burst at %x next)"
                                              % (row.generation.beam, row.seq,
                                                 row.expected_bursts[len(row.bursts)][0])))
                    continue
                for skipped in pending[front:ahead]:
                    self.refuse(skipped, burst)
                front = ahead
                row = pending[front]
                self.attach(row, burst)
            if len(row.bursts) == len(row.expected_bursts):
                front += 1
        for row in pending[front:]:
            if not row.bursts:
                self.refuse(row, None)

    def attach(self, row, burst):
        expect = row.expected_bursts[len(row.bursts)]
        if burst.beats != expect[1]:
            self.report.error("write burst at %x for beam %d row %d has %d beats, expected %d"
                              % (burst.addr, row.generation.beam, row.seq, burst.beats,
                                 expect[1]))
        row.bursts.append(burst)
        burst.row = row

    def buffer_busy(self, row):
        """Row buffer places surely and possibly held at the sequence beat of a row."""
        surely = 0
        possibly = 0
        end = bisect.bisect_left(self.rows_t_seq, row.t_seq)
        for index in range(end - 1, -1, -1):
            other = self.rows[index]
            if other.status in ("nobuf", "lost"):
                continue
            if other.last_w is None:
                self.time_last_w(other)

            # rows are written in arrival order, so every older row is free as well
            if other.last_w <= row.t_seq + FREE_BY:
                break
            possibly += 1
            if other.held_w >= row.t_seq + 1:
                surely += 1
        return surely, possibly

    def time_last_w(self, row):
        """Cycles of a row's last W beat and of the beat HELD_BEHIND places before it."""
        row.last_w = NEVER
        row.held_w = NEVER
        if not row.bursts or len(row.bursts) != len(row.expected_bursts):
            return
        last = row.bursts[-1]
        if len(last.data) != last.beats:
            return
        index = last.first_beat + last.beats - 1
        row.last_w = self.w_beats[index][1]
        row.held_w = self.w_beats[index - HELD_BEHIND][1] if index >= HELD_BEHIND else -1

    def refuse(self, row, next_burst):
        """A row that was never written: legal only as a refusal for lack of row buffer space."""
        _, busy = self.buffer_busy(row)
        if self.limit is not None and row.t_seq + SETTLE >= self.limit:
            row.status = "cut"
            return
        if next_burst is None and row.t_last + 4 * SETTLE >= self.config_end:
            row.status = "cut"
            return
        if busy >= ROW_BUFFER:
            row.status = "nobuf"
            row.issue = (row.t_seq, row.t_seq + SETTLE)
            row.done = (row.t_seq, row.t_seq + SETTLE)
            self.refusals.append(row)
            self.count(m.CNT_NOBUF, row.t_seq)
            return
        row.status = "lost"
        # the replay goes on as if the row had been recorded invalid at once
        row.issue = (row.t_seq, NEVER)
        row.done = (row.t_seq, NEVER)
        self.lost.append(row)
        self.report.error("spectrum lost: packet %d (beam %d, sequence %d, sequence beat at cycle "
                          "%d) expected write bursts from %x, seen none, with %d rows in the row "
                          "buffer" % (row.packet, row.generation.beam, row.seq, row.t_seq,
                                      row.expected_bursts[0][0], busy))

    def time_rows(self):
        for row in self.rows:
            if row.status != "good":
                continue
            bursts = row.bursts
            if len(bursts) < len(row.expected_bursts) or any(b.b is None for b in bursts):
                row.status = "cut"
                continue
            held, _ = self.buffer_busy(row)
            if held >= ROW_BUFFER:
                self.report.error("beam %d row %d (packet %d) written, but every row buffer place "
                                  "was held at its sequence beat at cycle %d"
                                  % (row.generation.beam, row.seq, row.packet, row.t_seq))
            first_valid = min(b.valid for b in bursts)
            row.issue = (row.t_seq, first_valid - 1)
            done = max(b.b[1] for b in bursts)
            row.done = (done, done + SETTLE)
            self.time_last_w(row)
            errors = sum(1 for b in bursts if b.b[3] != 0)
            for b in bursts:
                if b.b[3] != 0:
                    self.count(m.CNT_WR_ERROR, b.b[1])
            if errors:
                row.status = "werr"
            else:
                row.status = "written"
                self.count(m.CNT_ROW_OK, done)
            self.check_write_data(row)
        for beam in self.beams:
            for generation in beam.generations:
                for seq, row in generation.rows.items():
                    if row.status == "gap":
                        # a gap's rows count as recorded invalid with the row that reveals it
                        early, _ = row.revealed_by.gap_times()
                        row.done = (early, early + SETTLE)
                    if row.order_index is not None:
                        generation.order[row.order_index] = row.issue + row.done

    def count_misshapen(self):
        for row in self.misshapen:
            counter = m.CNT_SHORT if row.status == "short" else m.CNT_LONG
            surely, possibly = self.buffer_busy(row)
            if possibly < ROW_BUFFER:
                self.count(counter, row.t_end)
            elif surely >= ROW_BUFFER:
                self.count(m.CNT_NOBUF, row.t_seq)
            else:
                # the ports leave open whether the last place was free, so exactly one of the
                # two counters moves
                self.possible.setdefault(counter, []).append((row.t_end, row.t_end + SETTLE))
                self.possible.setdefault(m.CNT_NOBUF, []).append((row.t_seq, row.t_seq + SETTLE))

    def check_write_data(self, row):
        layout = row.generation.layout
        width = layout.sb_channels
        for burst, (_, _, subband) in zip(row.bursts, row.expected_bursts):
            region = layout.address(row.generation.beam, subband, 0)
            for beat in burst.data:
                offset = (beat[2] - region) % width
                lo = subband * width + offset
                want = row.samples[lo:lo + m.BEAT_BYTES].tobytes()
                if beat_bytes(beat[3]) != want:
                    self.report.error("write beat at cycle %d to %x: data of beam %d row %d "
                                      "(packet %d) differs from the packet"
                                      % (beat[1], beat[2], row.generation.beam, row.seq,
                                         row.packet))
                    return

    # invalid ranges

    def table_replay(self):
        adds = []
        for beam in self.beams:
            for generation in beam.generations:
                for seq, row in sorted(generation.rows.items(),
                                       key=lambda item: generation.offset(item[0])):
                    if row.status == "gap":
                        continue
                    # a gap enters with the row of its packet, and a row with a write error is
                    # recorded later on its own
                    if row.gap:
                        merged = row.status in ("short", "long", "nobuf")
                        last = row.seq if merged else row.gap[1]
                        early, late = row.gap_times()
                        adds.append((early, generation, row.gap[0], last, late))
                        if merged:
                            continue
                    if row.status in ("short", "long", "nobuf", "werr"):
                        early, late = row.range_times()
                        adds.append((early, generation, row.seq, row.seq, late))
        adds.sort(key=lambda a: a[0])
        for beam in self.beams:
            for generation in beam.generations:
                generation.finish()
        table = []
        lingering = []
        for cycle, generation, first, last, late in adds:
            if late < generation.end_cycle:
                self.count(m.CNT_INVALID_RANGE, cycle)
            else:
                # a range that reaches the table after its generation ended (a write error
                # answered late, or a gap decided just before a bump) may or may not be counted
                self.possible.setdefault(m.CNT_INVALID_RANGE, []).append((cycle, cycle + SETTLE))
            generation.ranges.append((first, last, cycle, late))

            def dead(entry, early):
                g, _, entry_last = entry[:3]
                if g.end_cycle <= cycle:
                    return True
                return m.older(entry_last, g.oldest(cycle, early))

            table = [e for e in table if not dead(e, False)]
            lingering = [e for e in lingering if not dead(e, False)]
            if len(table) >= m.INVALID_RANGES:
                maybe = [e for e in table if dead(e, True)]
                victim = table[0]

                # where the block may have kept an entry that this replay dropped as dead, it
                # retired the oldest entry instead and runs ahead by one for as long as that
                # entry lingers
                ahead = table[1:1 + len(lingering)]

                # ranges added before the oldest one was surely in the table may have reached
                # it in either order
                ahead += [e for e in table[1 + len(lingering):] if e[3] <= victim[4]]
                for entry in ahead:
                    entry[0].raises.append((m.seq_add(entry[2], 1), cycle, NEVER))
                    entry[0].finish()
                if maybe:
                    table.remove(maybe[0])
                    lingering.append(maybe[0])
                    victim[0].raises.append((m.seq_add(victim[2], 1), cycle, NEVER))
                elif ahead:
                    table.pop(0)
                    victim[0].raises.append((m.seq_add(victim[2], 1), cycle, NEVER))
                else:
                    table.pop(0)
                    victim[0].raises.append((m.seq_add(victim[2], 1), cycle, late))
                victim[0].finish()
            table.append((generation, first, last, cycle, late))

    def check_pacing(self):
        for row in self.rows:
            if not row.bursts:
                continue
            generation = row.generation
            depth = generation.layout.depth
            earlier = m.seq_add(row.seq, -depth)
            if generation.offset(earlier) < 0:
                continue
            first_valid = min(b.valid for b in row.bursts)
            if generation.commit_time(earlier, early=True) > first_valid:
                self.report.error("beam %d row %d: first write burst presented at cycle %d before "
                                  "row %d of its slot was committed (earliest cycle %s)"
                                  % (generation.beam, row.seq, first_valid, earlier,
                                     generation.commit_time(earlier, early=True)))

    # reads

    def read_bursts(self, logs):
        bursts = [ReadBurst(*e[1:]) for e in logs.dram if e[0] == "AR" and self.in_era(logs, e[2])]
        queues = {}
        for burst in bursts:
            queues.setdefault(burst.id, []).append(burst)
        for entry in logs.dram:
            if entry[0] != "R" or not self.in_era(logs, entry[1]):
                continue
            _, cycle, rid, addr, resp, last, data = entry
            queue = queues.get(rid)
            if not queue:
                self.report.error("read beat at cycle %d on ID %d with no burst outstanding"
                                  % (cycle, rid))
                continue
            burst = queue[0]
            burst.beats.append((cycle, addr, resp, last, data))
            if len(burst.beats) == burst.length:
                if not last:
                    self.report.error("read burst at %x: beat %d lacks rlast" % (burst.addr,
                                                                                 burst.length))
                queue.pop(0)
            elif last:
                self.report.error("read burst at %x: rlast on beat %d of %d"
                                  % (burst.addr, len(burst.beats), burst.length))
                queue.pop(0)
        return bursts

    def row_at(self, beam, seq, cycle):
        generation = self.beams[beam].at(cycle)
        if generation is None:
            return None
        return generation.rows.get(seq)
