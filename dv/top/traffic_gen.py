"""Stimulus of one random full-traffic test: spectra, candidates, the host
program, bank tables and the settings of the device models."""

import bisect
import copy
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import hvf_model as m  # noqa: E402
import traffic_arrival as ta  # noqa: E402
from hvf_stim import (Burst, Packet, Sky, Tables, power_law, scattering_times,  # noqa: E402
                      snr_level)

SIGMA = 4.0
HEADER_BEATS = 2
# rows are taken as committed this many cycles after their packet ends
COMMIT_DELAY = 600
# a layout switch is expected this long after its planned start, which covers loading the bank
BUMP_DELAY = 8000
# host cycles per table word written. A switch follows its planned start by the load of
# one table set when the inactive bank is free.
LOAD_CYCLES_PER_WORD = 5
WINDOWS = [(4, 8, 8, 2), (2, 4, 4, 1), (1, 1, 1, 0), (8, 8, 8, 2), (2, 2, 2, 0)]
INVALID_WINDOW = 5
TAG_LIMIT = 0xFFFF
# table sets the testbench can hold
TABLE_FILES = 32
# a clipped table set declares C_MAX as this share of its largest delay constant
CLIP_SHARE = [0.5, 0.85]
NEVER = float("inf")

DEFAULTS = {
    "channels": 512,
    "layouts": [[16, 32], [8, 64], [4, 128]],
    "depth": 64,
    "margin": 16,
    "rows": 600,
    "dm_unit": 0.25,
    "full_rate_share": 0.5,
    "idle_max": 40,
    "gap_rate": 0.003,
    "short_rate": 0.002,
    "long_rate": 0.002,
    "corrupt_rate": 0.002,
    "discard_rate": 0.002,
    "restarts": 2,
    "quiet_beams": 1,
    "quiet_rows": 40,
    "noisy_beams": 4,
    "cand_gap": 600,
    "edge_weight": 6,
    # false: candidates may lag the newest row past the start of their generation
    "bounded_lag": True,
    "floods": 3,
    "flood_size": 90,
    "timeout": 50000,
    "age_tick": 0,
    "vector": True,
    "irq_count": 16,
    "irq_time": 3000,
    "switch_gap": [20000, 60000],
    "layout_share": 0.3,
    "counter_reads": 40,
    "refused_writes": 12,
    "lat": [120, 200],
    "tail": [5, 420],
    "reorder": 1,
    "interleave": 1,
    "stall": [20, 20, 20],
    "gaps": [15, 15],
    "errors": [2, 1],
    "sink_stall": 20,
    "sink_long": [20, 2000, 9000],
    "resets": [],
    "quiet": 600,
    # share of the mode changes within one layout that keep the fit mode too
    "mode_only_share": 0.4,
    # candidates on readable rows sent around each planned layout bump (count, cycles before
    # and after the expected switch), so that jobs are being read when the bump comes
    "bump_jobs": [0, 0, 0],
    # fewest result records, and GENERATION drops of jobs that had issued reads, that the
    # scoreboard accepts. A case sets them to about half of what its seed gives, to make a
    # change that starves the reads around a bump fail the case instead of checking nothing.
    "min_results": 0,
    "min_generation_drops": 0,
    # share of the bank loads that declare a C_MAX below the largest delay constant, and the
    # fewest subbands with a clipped delay, nearest and linear, that must be compared exactly
    "clip_share": 0.5,
    "min_clipped": [0, 0],
    # share of the table files whose REF_DELAY entries are moved off the subband's mean, and
    # the fewest linear-mode DM fits that must be checked
    "ref_off_share": 0.3,
    "min_dm_fits": 0,
    # table files by the SCALE table they hold: a scattering law, random scales, every scale
    # 0, and random scales with every TAIL 0
    "scale_profiles": [0.35, 0.35, 0.15, 0.15],
    # a drawn TAIL takes up to this share of the rows the ring leaves beside the window, plus one
    "window_tail_share": 0.33,
    # share of the table files with an entry whose on + TAIL is the maximum window, with a
    # SCALE write above 1.0, and with SCALE 1.0 written beyond the bank's subbands
    "window_max_share": 0.3,
    "scale_refused_share": 0.3,
    "scale_beyond_share": 0.3,
    # share of the bursts scattered, and the range of their scattering time at the lowest
    # frequency in rows
    "scatter_share": 0.4,
    "scatter_rows": [0.5, 4.0],
}
TAIL_PROFILES = ("law", "random", "zero_scale", "zero_tail")


class Plan:
    def __init__(self, case):
        self.case = case
        self.p = dict(DEFAULTS)
        self.p.update(case.get("params", {}))
        self.build = m.Build(case.get("build", "hvf"))
        self.seed = case["seed"]
        self.rng = np.random.default_rng(self.seed)
        # delay modes draw from a stream of their own, which keeps the spectra, candidates and
        # layout changes of a seed
        self.mode_rng = np.random.default_rng([self.seed, 1])
        self.clip_rng = np.random.default_rng([self.seed, 2])
        self.arrival_rng = np.random.default_rng([self.seed, 3])
        self.tail_rng = np.random.default_rng([self.seed, 4])
        self.pick_cycle = 0
        self.channels = self.p["channels"]
        if self.channels > self.build.channels:
            raise SystemExit("channels %d exceed the build" % self.channels)
        self.layouts = [tuple(x) for x in self.p["layouts"]
                        if x[0] * x[1] == self.channels and 4 <= x[0] <= self.build.subbands]
        if not self.layouts:
            raise SystemExit("no layout of %d channels fits the build" % self.channels)
        self.depth = self.p["depth"]
        self.margin = self.p["margin"]
        self.tables = self.make_tables()
        if 4 * len(self.tables) > TABLE_FILES:
            raise SystemExit("%d table sets in both delay modes, clipped or not, exceed the "
                             "testbench's %d" % (4 * len(self.tables), TABLE_FILES))
        self.first_mode = int(self.mode_rng.integers(0, 2))
        self.clip_shares = [float(self.clip_rng.uniform(*CLIP_SHARE))
                            for _ in range(2 * len(self.tables))]
        self.sky = Sky(self.channels, self.seed, sigma=SIGMA)
        self.packets = []
        self.cands = []
        self.host = []
        self.kinds = []

    # bank tables: every layout in both fit modes
    def make_tables(self):
        out = []
        max_window = self.build.max_window
        for index, (subbands, sb_channels) in enumerate(self.layouts):
            for mode in (0, 1):
                t = Tables(self.build, subbands, sb_channels, seed=self.seed + 2 * index + mode,
                           dm_unit=self.p["dm_unit"], fit_mode=mode, det_thresh=1 if mode else 16,
                           gain_spread=int(self.rng.integers(0, 40)),
                           mask_mult=int(self.rng.choice([3, 4, 6])) * 256)
                for code, (on, pre, post, guard) in enumerate(WINDOWS):
                    t.set_window(code, min(on, max_window), min(pre, max_window),
                                 min(post, max_window), guard)
                t.set_window(INVALID_WINDOW, 0, 4, 4, 0)
                out.append(t)
        return out

    def window(self, code):
        return self.tables[0].windows[code]

    # bring-up loads file 0, so the files start with the unclipped sets in the first mode drawn
    def table_file(self, index, mode, clip=False):
        return index + len(self.tables) * ((mode ^ self.first_mode) + 2 * clip)

    def table_files(self):
        if hasattr(self, "files"):
            return self.files
        out = []
        count = len(self.tables)
        for position in range(4 * count):
            t = copy.copy(self.tables[position % count])
            t.delay_mode = (position // count) % 2 ^ self.first_mode
            if position >= 2 * count:
                t.c_max = int(int(t.delay.max()) * self.clip_shares[position - 2 * count])
            self.arrival_tables(t)
            self.tail_tables(t)
            out.append(t)
        self.files = out
        return out

    def arrival_tables(self, t):
        """EDGE of every window entry and REF_DELAY of every subband of one table file."""
        rng = self.arrival_rng
        extra = 1 if t.delay_mode == m.DELAY_LINEAR else 0
        edges = []
        for on, _, _, _ in t.windows:
            # the pulses fill their windows, so the host's margin of half the boxcar plus the
            # linear row would flag every measured subband; it is drawn now and then, and
            # otherwise a quarter of that or less, which leaves most centroids unflagged
            draw = rng.random()
            if draw < 0.1:
                edges.append(0)
            elif draw < 0.2:
                edges.append(int(256 * (on / 2.0 + extra)))
            else:
                edges.append(int(rng.uniform(0.0, 256 * (on / 4.0 + extra / 2.0))))
        t.arrival_edge = edges
        refs = ta.mean_constants(t.delay, t.subbands, t.sb_channels)
        if rng.random() < self.p["ref_off_share"]:
            width = t.sb_channels
            for j in range(t.subbands):
                part = t.delay[j * width:(j + 1) * width]
                spread = int(part.max()) - int(part.min())
                refs[j] = int(np.clip(refs[j] + int(rng.integers(-spread, spread + 1)) // 2, 0,
                                      (1 << 24) - 1))
        t.arrival_ref = refs

    def tail_tables(self, t):
        """TAIL of every window entry and SCALE of every subband of one table file."""
        rng = self.tail_rng
        p = self.p
        largest = self.build.max_window
        profile = TAIL_PROFILES[int(rng.choice(len(TAIL_PROFILES), p=p["scale_profiles"]))]
        if profile == "law":
            scales = t.scatter_scale(float(rng.uniform(2.0, 4.4)))
        elif profile == "zero_scale":
            scales = [0] * t.subbands
        else:
            scales = [int(v) for v in rng.integers(0, m.SCALE_ONE + 1, t.subbands)]
            for j in range(t.subbands):
                draw = rng.random()
                if draw < 0.2:
                    scales[j] = m.SCALE_ONE
                elif draw < 0.35:
                    scales[j] = 0
        t.windows = list(t.windows)
        tails = [int(v) for v in rng.integers(0, 4, m.WINDOW_CODES)]
        for code in range(len(WINDOWS)):
            room = max(0, self.depth - self.margin - self.window_rows(code))
            tails[code] = int(rng.integers(0, int(room * p["window_tail_share"]) + 2))
        if profile == "zero_tail":
            tails = [0] * m.WINDOW_CODES
        elif profile == "zero_scale" or rng.random() < p["window_max_share"]:
            # on + TAIL at the maximum window, and the scales cut down so that X_max stays
            # small, except now and then, when the entry's jobs are TOO_LONG
            code = int(rng.integers(0, len(WINDOWS)))
            tails[code] = largest - t.windows[code][0]
            if rng.random() < 0.75:
                x_max = int(rng.integers(0, 4))
                scales = [v * x_max // tails[code] for v in scales]
            # an entry valid but for its tail
            t.windows[INVALID_WINDOW] = (4, 4, 4, 0)
            tails[INVALID_WINDOW] = largest - 3
        refused = {}
        if rng.random() < p["scale_refused_share"]:
            j = int(rng.integers(0, t.subbands))
            refused[j] = m.SCALE_ONE + 1 if rng.random() < 0.3 else int(
                rng.integers(m.SCALE_ONE + 1, 1 << m.SCALE_BITS))
        if rng.random() < p["scale_beyond_share"]:
            scales = scales + [m.SCALE_ONE] * (self.build.subbands - t.subbands)
        t.tails = tails
        t.scale_writes = scales
        t.scale = scales[:t.subbands]
        t.scale_refused = refused
        t.tail_profile = profile
        t.tails_loaded = True

    def bank_writes(self, t):
        """The bank load of a table file, offsets within the bank."""
        base = m.BANK_BASE[0]
        ours = [w for w in t.apb_writes(0) if ta.decode(self.build, w[0] - base) is None]
        return ours + ta.table_writes(base, t.arrival_edge, t.arrival_ref, t.tails,
                                      t.scale_writes, t.scale_refused)

    # spectra
    def spectra(self):
        p = self.p
        rng = self.rng
        beams = m.BEAMS
        seq = [int(rng.integers(0, 1 << 32)) for _ in range(beams)]
        seq[int(rng.integers(0, beams))] = (1 << 32) - int(rng.integers(5, p["rows"] // 2 + 6))
        rows = p["rows"]
        restart_at = {}
        for _ in range(p["restarts"]):
            restart_at[(int(rng.integers(0, beams)), int(rng.integers(rows // 4, rows - 8)))] = True
        quiet = {}
        for _ in range(p["quiet_beams"]):
            beam = int(rng.integers(0, beams))
            first = int(rng.integers(rows // 4, max(rows // 4 + 1, rows - p["quiet_rows"] - 4)))
            quiet[beam] = (first, first + p["quiet_rows"])
        for _ in range(p["noisy_beams"]):
            beam = int(rng.integers(0, beams))
            chans = rng.choice(self.channels, size=int(rng.integers(1, 12)), replace=False)
            self.sky.noisy(beam, chans, factor=float(rng.uniform(6, 20)))
        self.quiet = quiet
        self.restarts = restart_at
        full_rate = True
        stretch = 0
        for row in range(rows):
            if stretch == 0:
                full_rate = rng.random() < p["full_rate_share"]
                stretch = int(rng.integers(4, 20))
            stretch -= 1
            for beam in range(beams):
                if beam in quiet and quiet[beam][0] <= row < quiet[beam][1]:
                    continue
                idle = 0 if full_rate else int(rng.integers(0, p["idle_max"] + 1))
                if rng.random() < p["discard_rate"]:
                    self.discard_packet(beam, seq[beam], idle)
                    idle = 0
                if (beam, row) in restart_at:
                    seq[beam] = int(rng.integers(0, 1 << 32))
                if rng.random() < p["gap_rate"]:
                    seq[beam] = (seq[beam] + int(rng.integers(1, 6))) & m.SEQ_MASK
                if rng.random() < p["corrupt_rate"]:
                    bad = (seq[beam] + int(rng.integers(self.depth, 1 << 31))) & m.SEQ_MASK
                    self.add_packet(Packet(beam, bad, None, idle=idle))
                else:
                    kind = "good"
                    draw = rng.random()
                    if draw < p["short_rate"]:
                        kind = "short"
                    elif draw < p["short_rate"] + p["long_rate"]:
                        kind = "long"
                    pk = Packet(beam, seq[beam], None, kind=kind, idle=idle,
                                cut=int(rng.integers(1, self.channels // 4)),
                                extra=int(rng.integers(1, 9)))
                    self.add_packet(pk)
                seq[beam] = (seq[beam] + 1) & m.SEQ_MASK

    def discard_packet(self, beam, seq, idle):
        choice = int(self.rng.integers(0, 3))
        if choice == 0:
            pk = Packet(beam, seq, None, ptype=0x5, idle=idle)
        elif choice == 1:
            pk = Packet(32 + int(self.rng.integers(0, 32)), seq, None, idle=idle)
        else:
            pk = Packet(beam, seq, None, kind="header_last", idle=idle,
                        header_last_at=int(self.rng.integers(0, 2)))
        self.add_packet(pk, taken=False)

    def add_packet(self, pk, taken=True):
        pk.taken = taken and pk.kind == "good"
        self.packets.append(pk)

    def beats_of(self, pk):
        if pk.kind == "header_last":
            return 1 + pk.header_last_at
        samples = self.channels // 4
        if pk.kind == "short":
            samples -= pk.cut
        elif pk.kind == "long":
            samples += pk.extra
        return HEADER_BEATS + samples

    def timeline(self):
        """Planned cycle of every packet after the start of traffic; the stream is never stalled."""
        t = 0
        self.rows_seen = [[] for _ in range(m.BEAMS)]
        self.first_packet = [None] * m.BEAMS
        for pk in self.packets:
            start = t + pk.idle
            t = start + self.beats_of(pk)
            pk.start = start
            if pk.beam < m.BEAMS and self.first_packet[pk.beam] is None:
                self.first_packet[pk.beam] = start
            if pk.taken:
                self.rows_seen[pk.beam].append((t + COMMIT_DELAY, pk.seq))
        self.span = t
        self.row_ends = [[c for c, _ in rows] for rows in self.rows_seen]

    def newest(self, beam, cycle):
        """Newest row of a beam taken as committed by this cycle, or None."""
        i = bisect.bisect_right(self.row_ends[beam], cycle)
        return self.rows_seen[beam][i - 1][1] if i else None

    def usable(self, beam, cycle, before=NEVER):
        """Rows of the beam committed by this cycle since the last planned generation bump
        (of those planned before the cycle given as before)."""
        i = bisect.bisect_right(self.row_ends[beam], cycle)
        bumps = [b for b in self.bumps if b <= cycle and b < before]
        if not bumps:
            return i
        return i - bisect.bisect_right(self.row_ends[beam], bumps[-1] + BUMP_DELAY)

    # candidates
    def window_rows(self, code):
        on, pre, post, guard = self.window(code)
        return on + pre + post + 2 * guard

    def fixed_rows(self, code):
        """Rows of a window entry with the tail it is planned to have at the pick."""
        return self.window_rows(code) + self.planned_tail(code, self.pick_cycle)

    def dm_for_delay(self, delay):
        c_max = self.tables[0].c_max
        return max(0, min(0xFFFF, (delay << m.CONST_FRAC) // c_max))

    def readable_dm(self, code):
        room = self.depth - self.margin - self.fixed_rows(code) - 4
        return self.dm_for_delay(int(self.rng.integers(0, max(1, room // 2))))

    def candidate(self, beam, seq, dm, code, snr):
        tag = len(self.kinds) + 1
        if tag > TAG_LIMIT:
            raise SystemExit("more candidates than host tags")
        value = m.Candidate(seq, dm, code, beam, snr, tag).tdata()
        if self.rng.random() < 0.2:
            value |= int(self.rng.integers(0, 64)) << 58
            value |= int(self.rng.integers(0, 1 << 32)) << 96
        return value

    def place(self, beam, code, dm, last_row):
        """Arrival sequence whose last row is last_row, with the longest tail of the table
        set planned to be active."""
        on, pre, post, guard = self.window(code)
        big_d = m.largest_delay(dm, self.tables[0].c_max)
        tail = self.planned_tail(code, self.pick_cycle)
        return m.seq_add(last_row, -(big_d + on + tail + guard + post - 1))

    def planned_tail(self, code, cycle):
        """X_max of a window entry in the table set whose switch is planned last before
        the cycle."""
        k = bisect.bisect_right(self.planned_switches, cycle) - 1
        t = self.table_files()[self.planned_files[k] if k >= 0 else 0]
        return m.subband_tail(t.tails[code], max(t.scale))

    def burst_candidate(self, beam, newest, code, dm, lag):
        seq = self.place(beam, code, dm, m.seq_add(newest, -lag))
        t = self.tables[0]
        on, pre, post, guard = t.windows[code]
        delays, _ = t.delays(dm)
        index = float(self.rng.uniform(-6.0, 6.0))
        curvature = float(self.rng.uniform(-12.0, 12.0)) if self.rng.random() < 0.5 else 0.0
        snr = float(self.rng.uniform(8.0, 40.0))
        level = snr_level(t, (on, pre, post, guard), SIGMA, index, curvature, snr, t.sb_channels)
        amplitude = power_law(t, level, index, curvature)
        if self.tail_rng.random() < self.p["scatter_share"]:
            # a box at the whole-row delays, as the plain burst, convolved with the exponential
            scale = scattering_times(t, float(self.tail_rng.uniform(*self.p["scatter_rows"])))
            burst = Burst(beam, seq, dm, code, amplitude, delays, on, placement="box",
                          arrivals=delays.astype(np.float64), scattering=scale)
        else:
            burst = Burst(beam, seq, dm, code, amplitude, delays, on)
        self.sky.add_burst(burst)
        return seq, dm, int(snr * 10)

    def pick(self, cycle, kind, before=NEVER):
        rng = self.rng
        self.pick_cycle = cycle
        beam = int(rng.integers(0, m.BEAMS))
        code = int(rng.integers(0, len(WINDOWS)))
        snr = int(rng.integers(0, 1 << 16)) if rng.random() < 0.3 else int(rng.integers(50, 2000))
        newest = self.newest(beam, cycle)
        if newest is None:
            kind = "generation"
            newest = int(rng.integers(0, 1 << 32))
        dm = self.readable_dm(code)
        room = 0
        if kind in ("burst", "noise", "edge"):
            usable = self.usable(beam, cycle, before)
            if kind == "edge" and usable < self.depth - self.margin + 2:
                kind = "noise"
            if usable < self.fixed_rows(code) + m.largest_delay(dm, self.tables[0].c_max) + 6:
                # short of rows since the last bump: the narrowest window at DM 0, or a wait
                code, dm = 2, 0
                if usable < self.fixed_rows(code) + 6:
                    kind = "waiting"
            # rows to spare behind the span, so that it starts inside the generation and
            # clear of oldest valid + MARGIN
            span = self.fixed_rows(code) + m.largest_delay(dm, self.tables[0].c_max)
            room = min(usable - span - 2, self.depth - self.margin - span - 6)
        if not self.p["bounded_lag"]:
            room = self.depth
        if kind == "burst":
            if not self.p["bounded_lag"]:
                dm = self.readable_dm(code)
                lag = int(rng.integers(0, 12))
            else:
                lag = int(rng.integers(0, min(12, max(0, room)) + 1))
            seq, dm, snr = self.burst_candidate(beam, newest, code, dm, lag)
        elif kind == "noise":
            if not self.p["bounded_lag"]:
                lag = int(rng.integers(0, self.depth // 2))
            else:
                lag = int(rng.integers(0, min(self.depth // 2, max(0, room)) + 1))
            seq = self.place(beam, code, dm, m.seq_add(newest, -lag))
        elif kind == "edge":
            # the oldest rows it may read, so that ingest can lap the read
            on, pre, post, guard = self.window(code)
            first = m.seq_add(newest, -(self.depth - self.margin - 1 - int(rng.integers(0, 3))))
            seq = m.seq_add(first, pre + guard)
        elif kind == "waiting":
            seq = self.place(beam, code, dm, m.seq_add(newest, int(rng.integers(1, 9))))
        elif kind == "future":
            seq = self.place(beam, code, dm, m.seq_add(newest, self.depth + int(rng.integers(0, 200))))
        elif kind == "expired":
            seq = m.seq_add(newest, -(self.depth + int(rng.integers(0, 3 * self.depth))))
        elif kind == "too_long":
            fixed = self.fixed_rows(code)
            delay = int(rng.integers(max(0, self.depth - self.margin - fixed + 1), self.depth))
            dm = self.dm_for_delay(delay)
            while m.largest_delay(dm, self.tables[0].c_max) < delay:
                dm += 1
            seq = m.seq_add(newest, -int(rng.integers(0, 8)))
        elif kind == "bad_dm":
            dm = 0xFFFF if rng.random() < 0.3 else int(rng.integers(self.dm_for_delay(self.depth) + 1, 1 << 16))
            seq = m.seq_add(newest, -int(rng.integers(0, 8)))
        elif kind == "bad_param":
            if rng.random() < 0.5:
                beam = 32 + int(rng.integers(0, 32))
            else:
                code = INVALID_WINDOW
            seq = m.seq_add(newest, -int(rng.integers(0, 8)))
        elif kind == "quiet":
            beam = int(rng.choice(list(self.quiet)))
            newest = self.newest(beam, cycle)
            if newest is None:
                newest = 0
            seq = self.place(beam, code, dm, m.seq_add(newest, int(rng.integers(1, 4))))
        else:
            seq = newest
        value = self.candidate(beam, seq, dm, code, snr)
        self.kinds.append(kind)
        return value

    def candidates(self):
        p = self.p
        rng = self.rng
        kinds = ["burst", "noise", "edge", "waiting", "future", "expired", "too_long", "bad_dm",
                 "bad_param", "quiet"]
        weights = np.array([30, 18, p["edge_weight"], 14, 5, 5, 5, 5, 3, 6 if self.quiet else 0],
                           dtype=float)
        weights /= weights.sum()
        floods = sorted(int(x) for x in rng.integers(self.span // 10, self.span * 9 // 10, p["floods"]))
        count, before, after = p["bump_jobs"]
        load = LOAD_CYCLES_PER_WORD * len(self.bank_writes(self.table_files()[0]))
        clusters = list(self.layout_bumps) if count else []
        lines = []
        t = int(rng.integers(0, 200))
        while t < self.span:
            if floods and t >= floods[0]:
                floods.pop(0)
                for _ in range(p["flood_size"]):
                    idle = int(rng.integers(0, 4))
                    t += idle + 1
                    lines.append((idle, self.pick(t, "waiting")))
            if clusters and t >= clusters[0] + load - before:
                # rows of the generation before the bump stay readable until the switch
                bump = clusters.pop(0)
                spacing = (before + after) // count
                for _ in range(count):
                    idle = int(rng.integers(0, 2 * spacing))
                    t += idle + 1
                    lines.append((idle, self.pick(t, "burst", before=bump)))
            idle = int(rng.exponential(p["cand_gap"]))
            t += idle + 1
            lines.append((idle, self.pick(t, str(rng.choice(kinds, p=weights)))))
        self.cands = lines

    # host program and settings
    def program(self):
        p = self.p
        rng = self.rng
        tables = len(self.tables)
        current = 0
        current_mode = self.first_mode
        t = 0
        out = []
        self.bumps = []
        self.layout_bumps = []
        self.planned_switches = []
        self.planned_files = []
        counters = list(rng.integers(0, 31, p["counter_reads"]))
        refused = p["refused_writes"]
        while True:
            t += int(rng.integers(*p["switch_gap"]))
            if t >= self.span:
                break
            out.append(("until", t))
            if counters:
                out.append(("counter", int(counters.pop())))
            out.append(("status", 0))
            same = [i for i in range(tables) if i != current and i // 2 == current // 2]
            other = [i for i in range(tables) if i // 2 != current // 2]
            if other and rng.random() < p["layout_share"]:
                target = int(rng.choice(other))
            else:
                target = int(rng.choice(same or other))
            mode = int(self.mode_rng.integers(0, 2))
            if (mode != current_mode and target // 2 == current // 2
                    and self.mode_rng.random() < p["mode_only_share"]):
                target = current
            if target // 2 != current // 2:
                self.bumps.append(t)
                self.layout_bumps.append(t)
            clip = bool(self.clip_rng.random() < p["clip_share"])
            out.append(("load", self.table_file(target, mode, clip)))
            load = LOAD_CYCLES_PER_WORD * len(self.bank_writes(self.table_files()[out[-1][1]]))
            self.planned_switches.append(t + load)
            self.planned_files.append(out[-1][1])
            out.append(("switch", 0))
            current = target
            current_mode = mode
            out.append(("wait", int(rng.integers(20, 400))))
            out.append(("both", 20))
            if refused:
                out.append(("refused", 0))
                refused -= 1
            for _ in range(int(rng.integers(0, 3))):
                if counters:
                    out.append(("wait", int(rng.integers(50, 2000))))
                    out.append(("counter", int(counters.pop())))
        out.append(("until", self.span))
        self.host = out
        # a reset forgets the ring as a bump does
        if p["bounded_lag"]:
            self.bumps = sorted(self.bumps + [int(share * self.span) for share, _ in p["resets"]])

    def setup_writes(self):
        base = int(self.rng.integers(1 << 8, 1 << (min(self.build.addr_width, 40) - 20))) << 16
        stride = ((self.depth * self.build.channels + 0xFFFF) // 0x10000) * 0x10000
        top = base + stride * m.BEAMS
        if top >= 1 << self.build.addr_width:
            base = 0x1000000
        return [
            (m.REG_RING_BASE_LO, base & 0xFFFFFFFF),
            (m.REG_RING_BASE_HI, base >> 32),
            (m.REG_BEAM_STRIDE_LO, stride & 0xFFFFFFFF),
            (m.REG_BEAM_STRIDE_HI, stride >> 32),
            (m.REG_RING_DEPTH, self.depth),
            (m.REG_MARGIN, self.margin),
            (m.REG_TIMEOUT, self.p["timeout"]),
            (m.REG_AGE_TICK, self.p["age_tick"]),
            (m.REG_IRQ_COUNT, self.p["irq_count"]),
            (m.REG_IRQ_TIME, self.p["irq_time"]),
            (m.REG_IRQ_ENABLE, m.IRQ_RECORDS | m.IRQ_ERROR | m.IRQ_SWITCH_DONE),
        ]

    def settings(self):
        p = self.p
        ctrl = m.CTRL_ENABLE | m.CTRL_INGEST_EN | (m.CTRL_VECTOR_EN if p["vector"] else 0)
        out = {
            "watchdog": self.case["watchdog"],
            "packets": len(self.packets),
            "candidates": len(self.cands),
            "tables": 4 * len(self.tables),
            "ctrl": ctrl,
            "quiet": p["quiet"],
            "lat_min": p["lat"][0],
            "lat_max": p["lat"][1],
            "tail_pct": p["tail"][0],
            "tail_max": p["tail"][1],
            "reorder": p["reorder"],
            "interleave": p["interleave"],
            "ar_stall": p["stall"][0],
            "aw_stall": p["stall"][1],
            "w_stall": p["stall"][2],
            "b_gap": p["gaps"][0],
            "r_gap": p["gaps"][1],
            "read_errors": p["errors"][0],
            "write_errors": p["errors"][1],
            "sink_stall": p["sink_stall"],
            "sink_long_ppm": p["sink_long"][0],
            "sink_long_min": p["sink_long"][1],
            "sink_long_max": p["sink_long"][2],
            "resets": len(p["resets"]),
        }
        for i, (share, cycles) in enumerate(p["resets"]):
            out["reset_at_%d" % i] = int(share * self.span)
            out["reset_cycles_%d" % i] = cycles
        return out

    # files
    def write(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        # the sky is given only the bursts near each row, since it scans all it holds
        reach = self.depth + 2 * max(w[0] for w in WINDOWS)
        by_beam = [[] for _ in range(m.BEAMS)]
        for b in self.sky.bursts:
            by_beam[b.beam].append(b)
        with open(os.path.join(outdir, "spec.txt"), "w") as f:
            for pk in self.packets:
                if pk.kind != "header_last":
                    beam = pk.beam % m.BEAMS
                    self.sky.bursts = [b for b in by_beam[beam]
                                       if abs(m.seq_diff(pk.seq, b.seq)) <= reach]
                    pk.samples = self.sky.row(beam, pk.seq)
                beats = pk.beats()
                f.write("p %d %d\n" % (pk.idle, len(beats)))
                f.write("".join("%08x %d\n" % (d, int(last)) for d, last in beats))
        with open(os.path.join(outdir, "cand.txt"), "w") as f:
            f.write("".join("%d %032x\n" % (idle, value) for idle, value in self.cands))
        with open(os.path.join(outdir, "host.txt"), "w") as f:
            f.write("".join("%s %d\n" % item for item in self.host))
        for i, t in enumerate(self.table_files()):
            with open(os.path.join(outdir, "table_%d.txt" % i), "w") as f:
                base = m.BANK_BASE[0]
                f.write("".join("%05x %08x\n" % (addr - base, data & 0xFFFFFFFF)
                                for addr, data in self.bank_writes(t)))
        with open(os.path.join(outdir, "setup.txt"), "w") as f:
            f.write("".join("%05x %08x\n" % item for item in self.setup))
        with open(os.path.join(outdir, "settings.txt"), "w") as f:
            f.write("".join("%s %d\n" % item for item in self.settings().items()))
        with open(os.path.join(outdir, "plusargs.txt"), "w") as f:
            f.write("+case_dir=%s\n" % outdir)
        stim = {
            "build": self.build.name,
            "seed": self.seed,
            "params": self.p,
            "span_cycles": self.span,
            "packets": len(self.packets),
            "candidates": len(self.cands),
            "tables": [{"subbands": t.subbands, "sb_channels": t.sb_channels,
                        "fit_mode": t.fit_mode, "delay_mode": t.delay_mode, "c_max": t.c_max,
                        "edge": t.arrival_edge, "ref_delay": t.arrival_ref,
                        "tail_profile": t.tail_profile, "tail": t.tails, "scale": t.scale,
                        "scale_refused": {str(k): v for k, v in t.scale_refused.items()}}
                       for t in self.table_files()],
            "quiet_beams": {str(b): list(r) for b, r in self.quiet.items()},
            "restarts": [list(k) for k in self.restarts],
            "intent": self.kinds,
        }
        with open(os.path.join(outdir, "stim.json"), "w") as f:
            json.dump(stim, f, indent=1)


def main():
    case_path, outdir = sys.argv[1], sys.argv[2]
    with open(case_path) as f:
        case = json.load(f)
    plan = Plan(case)
    plan.spectra()
    plan.timeline()
    plan.program()
    plan.candidates()
    plan.setup = plan.setup_writes()
    plan.write(outdir)
    print("generated traffic: %d packets over %d cycles, %d candidates, %d host commands"
          % (len(plan.packets), plan.span, len(plan.cands), len(plan.host)))


if __name__ == "__main__":
    main()
