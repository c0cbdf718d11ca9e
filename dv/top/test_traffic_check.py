"""Self-test of the traffic scoreboard.

A small run is made by an ideal block written here from the specification
and must pass. Each fault is then planted on its own in a copy of the logs,
and the scoreboard must report it."""

import copy
import os
import shutil
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import hvf_model as m  # noqa: E402
import traffic_arrival as ta  # noqa: E402

CHANNELS = 128
SUBBANDS = 4
SB_CHANNELS = 32
DEPTH = 64
MARGIN = 4
RING_BASE = 0x100000
BEAM_STRIDE = 0x10000
FIRST_SEQ = 5000
SECOND_SEQ = 7000
GAP_SEQ = FIRST_SEQ + 30
LONG_SEQ = FIRST_SEQ + 36
SHORT_SEQ = FIRST_SEQ + 40
LONG_EXTRA = 8
WINDOW = m.Window(on=4, pre=8, post=8, guard=1)
PHASE_A_ROWS = 60
PHASE_B_ROWS = 20
FILL = int("5a" * 32, 16)
C_MAX = 127 << 14
# declared C_MAX of the linear bank of the first era and of the nearest bank of the second,
# below their largest delay constant, so the last channels meet the TABLE condition
LINEAR_C_MAX = 100 << 14
NEAREST_C_MAX = 96 << 14
# the layout after the bump of the second era
WIDE_CHANNELS = 256
WIDE_SB_CHANNELS = 64
WORD_MASK = (1 << 64) - 1
DELAY_MODE_BIT = 1 << 22
DM_SINGULAR_BIT = 1 << 21
# edge margin of window entry 0 in rows with 8 fractional bits, nearest and linear
EDGE = {m.DELAY_NEAREST: 0x180, m.DELAY_LINEAR: 0x140}
# window entry 2 of the linear bank is entry 0 with a tail, scaled per subband to 3, 2, 0, 1
TAIL_CODE = 2
TAIL = 3
SCALES = [0x10000, 0x8000, 0, 0x5555]
SCALE_REFUSED = 0x10001


def spectral_view(sb):
    """A subband as the spectral fit sees it, for which ARRIVAL is no flag."""
    view = copy.copy(sb)
    view.flags &= ~ta.FLAG_ARRIVAL
    return view


def beat_hex(data):
    return "%064x" % data


class Emulator:
    def __init__(self, out, refused_new=False, late_intake=False):
        self.out = out
        # the row refused just before the bump falls in the new generation
        self.refused_new = refused_new
        self.late_intake = late_intake
        self.rng = np.random.default_rng(7)
        self.files = {name: [] for name in ("spec", "spec_log", "cand", "cand_log", "apb",
                                            "rec", "dram", "irq", "reset", "start")}
        self.t = 10
        self.memory = {}
        self.bank = m.Bank(m.Build("hvf"))
        self.layout = m.Layout(RING_BASE, BEAM_STRIDE, DEPTH, CHANNELS, SUBBANDS, SB_CHANNELS)
        self.rows = {}
        self.issue = {}
        self.invalid = {(0, GAP_SEQ), (0, LONG_SEQ), (1, SHORT_SEQ)}
        self.counters = {}
        self.read_id = 0
        self.reads = 0
        self.reads_of = {}
        self.bursts_of = {}
        self.packets = 0
        self.gen_start = FIRST_SEQ
        self.beam_start = {}
        self.held = None
        self.job_lines = {}
        self.unclipped = {}
        self.dm_fits = {}
        self.untailed = {}
        self.result_ends = {}

    def count(self, index, n=1):
        self.counters[index] = self.counters.get(index, 0) + n

    # APB

    def write(self, addr, data, err=0):
        self.files["apb"].append("W %d %05x %08x f %d" % (self.t, addr, data, err))
        self.t += 3

    def read(self, addr, data, cycle=None):
        self.files["apb"].append("R %d %05x %08x 0" % (self.t if cycle is None else cycle, addr,
                                                       data))
        if cycle is None:
            self.t += 3

    def load_bank(self, index, det_thresh, delay_mode=m.DELAY_NEAREST, c_max=C_MAX,
                  channels=CHANNELS, sb_channels=SB_CHANNELS, current=True, tails=False):
        base = m.BANK_BASE[index]
        bank = m.Bank(m.Build("hvf"))
        for k in range(channels):
            bank.delay[k] = k << 14
            self.write(base + m.TBL_DELAY + 4 * k, k << 14)
        for i in range(channels // 2):
            lo = (2 * i - 64) * 40
            hi = (2 * i + 1 - 64) * 40
            bank.logfreq[2 * i] = lo
            bank.logfreq[2 * i + 1] = hi
            self.write(base + m.TBL_LOGFREQ + 4 * i, (lo & 0xFFFF) | ((hi & 0xFFFF) << 16))
        for beam in (0, 1):
            for i in range(beam * 32, beam * 32 + (channels + 127) // 128):
                bank.gain[2 * i] = 256
                bank.gain[2 * i + 1] = 300
                self.write(base + m.TBL_GAIN + 4 * i, 256 | (300 << 16))
        subbands = channels // sb_channels
        params = {m.TBL_CHANNELS: channels, m.TBL_SUBBANDS: subbands,
                  m.TBL_SB_CHANNELS: sb_channels, m.TBL_C_MAX: c_max, m.TBL_FIT_MODE: 0,
                  m.TBL_MASK_MULT: 16 * 256, m.TBL_DET_THRESH: det_thresh,
                  m.TBL_DELAY_MODE: delay_mode}
        for offset, value in params.items():
            self.write(base + offset, value)
        codes = (0, TAIL_CODE) if tails else (0,)
        for code in codes:
            self.write(base + m.TBL_WINDOW + 8 * code, WINDOW.on | (WINDOW.pre << 16))
            self.write(base + m.TBL_WINDOW + 8 * code + 4, WINDOW.post | (WINDOW.guard << 16))
        refs = ta.mean_constants(bank.delay, subbands, sb_channels)
        edges = [EDGE[delay_mode], 0, EDGE[delay_mode]] if tails else [EDGE[delay_mode]]
        writes = ta.table_writes(base, edges, refs, [0, 0, TAIL] if tails else None,
                                 SCALES if tails else None, {1: SCALE_REFUSED} if tails else None)
        for addr, data in writes:
            found = ta.decode(bank.build, addr - base)
            if ta.refused_value(found[0], data):
                self.scale_refused = self.t
                self.write(addr, data, err=1)
                self.count(m.CNT_APB_REFUSED)
                continue
            self.write(addr, data)
            ta.write(bank, found[0], found[1], data)
        bank.channels, bank.subbands, bank.sb_channels = channels, subbands, sb_channels
        bank.c_max, bank.mask_mult, bank.det_thresh = c_max, 16 * 256, det_thresh
        bank.delay_mode = delay_mode
        bank.window[0] = m.Window(WINDOW.on, WINDOW.pre, WINDOW.post, WINDOW.guard)
        if tails:
            bank.window[TAIL_CODE] = m.Window(WINDOW.on, WINDOW.pre, WINDOW.post, WINDOW.guard,
                                              TAIL)
            bank.scale[:len(SCALES)] = SCALES
        if current:
            self.bank = bank
        return bank

    def status(self, active, epoch, draining, written, busy=0):
        value = (1 | (active << 1) | (draining << 2) | (busy << 3) | (epoch << 8)
                 | (written << 16))
        self.read(m.REG_STATUS, value)

    # spectra and writes

    def packet(self, beam, seq, pulses, hold=False, refused=False, short=False):
        layout = self.layout
        channels = layout.channels
        samples = self.rng.integers(0, 20, channels)
        for cand_seq, dm in pulses.get(beam, []):
            big_d = m.largest_delay(dm, C_MAX)
            for k in range(channels):
                d = min(big_d, ((dm * (k << 14)) + (1 << 19)) >> 20)
                if 0 <= m.seq_diff(seq, cand_seq) - d < WINDOW.on:
                    samples[k] += int(60 * (1.0 + k / channels) ** -2)
        samples = samples.astype(np.uint8)
        short = short or (beam == 1 and seq == SHORT_SEQ)
        long = beam == 0 and seq == LONG_SEQ
        beats = [0xA0000000 | beam, seq]
        count = 10 if short else channels // 4
        beats += [int.from_bytes(samples[4 * i:4 * i + 4].tobytes(), "little")
                  for i in range(count)]
        if long:
            beats += [0x5A5A5A5A] * LONG_EXTRA
        idle = 6
        self.files["spec"].append("p %d %d" % (idle, len(beats)))
        for i, beat in enumerate(beats):
            self.files["spec"].append("%08x %d" % (beat, i == len(beats) - 1))
        self.t += idle
        first = self.t
        last = first + len(beats) - 1
        self.files["spec_log"].append("P %d %d %d" % (self.packets, first, last))
        self.packets += 1
        self.t = last + 1
        sequence_beat = first + 1

        # a gap enters with the row of the packet that reveals it, at that row's tlast
        if beam == 0 and seq == GAP_SEQ + 1:
            self.read_ranges = sequence_beat + 10
            self.read(m.REG_COUNTER0 + 4 * m.CNT_INVALID_RANGE,
                      self.counters.get(m.CNT_INVALID_RANGE, 0), self.read_ranges)
            self.count(m.CNT_INVALID_RANGE)
        if short:
            self.count(m.CNT_SHORT)
            self.count(m.CNT_INVALID_RANGE)
            return first
        if long:
            # a long packet's range is counted from its C/4-th sample beat, so it is surely
            # counted 86 cycles later, while the same time from its tlast has not yet passed
            self.count(m.CNT_LONG)
            self.count(m.CNT_INVALID_RANGE)
            self.read_long = sequence_beat + channels // 4 + 86
            self.read(m.REG_COUNTER0 + 4 * m.CNT_INVALID_RANGE,
                      self.counters[m.CNT_INVALID_RANGE], self.read_long)
            return first
        if refused:
            self.count(m.CNT_NOBUF)
            return first
        self.rows[(beam, seq)] = samples
        slot = (seq - self.beam_start.get(beam, self.gen_start)) % DEPTH
        aw = last + 2
        self.issue[(beam, seq)] = aw - 1
        width = layout.sb_channels
        writes = []
        for j in range(layout.subbands):
            addr = layout.address(beam, j, slot)
            piece = samples[j * width:(j + 1) * width].tobytes()
            self.files["dram"].append("AW %d %d 0 %x %d" % (aw + j, aw + j, addr,
                                                           width // 32 - 1))
            writes += [(addr + 32 * k, int.from_bytes(piece[32 * k:32 * k + 32], "little"))
                       for k in range(width // 32)]
        self.count(m.CNT_ROW_OK)
        if hold:
            # W beats are held back until the writes are released
            self.held.append(writes)
        else:
            self.write_beats(writes, aw + 1)
        return first

    def write_beats(self, writes, start):
        """W beats from a cycle on, one per cycle, and a response to each burst 20 later."""
        width = self.layout.sb_channels
        for k, (addr, data) in enumerate(writes):
            self.files["dram"].append("W %d %x %s" % (start + k, addr, beat_hex(data)))
            self.memory.setdefault(addr, []).append((start + k, data))
            if (k + 1) % (width // 32) == 0:
                burst = addr - (width // 32 - 1) * 32
                self.files["dram"].append("B %d 0 0 %x" % (start + k + 20, burst))
        return start + len(writes)

    def spectra(self, rows, pulses):
        for i in rows:
            for beam in (0, 1):
                seq = self.gen_start + i
                if beam == 0 and seq == GAP_SEQ:
                    continue
                self.packet(beam, seq, pulses)

    def issued(self, beam, cycle):
        done = [seq for (b, seq), t in self.issue.items() if b == beam and t <= cycle]
        return max(done) + 1 if done else self.gen_start

    def content(self, addr, cycle):
        stored = [d for t, d in self.memory.get(addr, []) if t <= cycle]
        return stored[-1] if stored else FILL

    # candidates and jobs

    def candidate(self, beam, seq, dm, wcode, snr, tag, ready_after=4):
        cand = m.Candidate(seq, dm, wcode, beam, snr, tag)
        self.files["cand_log"].append("C %d %032x" % (self.t, cand.tdata()))
        self.files["cand_log"].append("T %d 0" % (self.t + 1))
        self.files["cand_log"].append("T %d 1" % (self.t + ready_after))
        self.files["cand"].append("3 %032x" % cand.tdata())
        self.t += 4
        self.count(m.CNT_CAND_IN)
        return cand

    def drop(self, cand, epoch, reason, cycle):
        words = [m.record_word0(m.REC_DROP, epoch, cand.wcode, cand.tag, cand.seq),
                 m.record_word1(cand.dm, cand.beam, reason, 0, 0, cand.snr)]
        self.emit(words, cycle)
        self.count(m.CNT_DROP)
        self.count(m.CNT_DROP_REASON0 + reason)

    def emit(self, words, cycle):
        for i, word in enumerate(words):
            self.files["rec"].append("D %d %016x %d" % (cycle + i, word, i == len(words) - 1))
        return cycle + len(words)

    def job(self, cand, epoch, start, latency=30, returns_after=0, record_after=0):
        bank = self.bank
        mode = m.delay_mode_of(bank)
        window = bank.window[cand.wcode]
        first, last, big_d = m.row_range(cand, window, bank.c_max, mode,
                                         m.longest_tail(bank, window))
        delays, clipped = m.channel_delays(bank, cand.dm, big_d)
        spans = m.subband_spans(bank, cand, window, delays)
        tails = m.Bank.tails(bank, window)
        t = start
        r_time = max(t, returns_after)
        subbands = []
        first_read = self.reads
        self.bursts_of[cand.tag] = []
        lines = self.job_lines.setdefault(cand.tag, [])
        for j, (lo, hi) in enumerate(spans):
            issued = []
            self.bursts_of[cand.tag].append(issued)
            rows = [m.seq_add(cand.seq, off) for off in range(lo, hi + 1)]
            table = m.FLAG_TABLE if clipped[j * SB_CHANNELS:(j + 1) * SB_CHANNELS].any() else 0
            if any((cand.beam, r) in self.invalid for r in rows):
                sb = m.SubbandResult()
                sb.flags = m.FLAG_GAP | table
                sb.t = 0
                sb.arrival = ta.Arrival()
                subbands.append(sb)
                continue
            addrs = [self.layout.address(cand.beam, j, (r - self.gen_start) % DEPTH) for r in rows]
            bursts = []
            for addr, r in zip(addrs, rows):
                if (bursts and addr == bursts[-1][-1][0] + 32 and addr % 256 and
                        len(bursts[-1]) < 8):
                    bursts[-1].append((addr, r))
                else:
                    bursts.append([(addr, r)])
            race = False
            for burst in bursts:
                rid = self.read_id
                self.read_id = (rid + 1) % 4
                self.reads += 1
                lines.append("AR %d %d %d %x %d" % (t, t, rid, burst[0][0], len(burst) - 1))
                issued.append((t, rid, [addr for addr, _ in burst]))
                r_time = max(r_time + 1, t + latency)
                for k, (addr, r) in enumerate(burst):
                    data = self.content(addr, r_time)
                    lines.append("R %d %d %x 0 %d %s" % (r_time, rid, addr, k == len(burst) - 1,
                                                         beat_hex(data)))
                    if k < len(burst) - 1:
                        r_time += 1
                oldest = burst[0][1]
                if self.issued(cand.beam, r_time) - oldest > DEPTH:
                    race = True
                t += 1
            sb = m.integrate_subband(bank, cand.beam, cand, window, delays, j,
                                     lambda r, beam=cand.beam: self.rows[(beam, r)])
            if tails[j]:
                # F as a block that ignores the tail would find it
                plain = m.integrate_subband(bank, cand.beam, cand, WINDOW, delays, j,
                                            lambda r, beam=cand.beam: self.rows[(beam, r)])
                self.untailed.setdefault(cand.tag, {})[j] = plain.f
            if table:
                sb.flags |= table
                if not race and mode == m.DELAY_NEAREST:
                    # F as a block that ignores C_MAX would find it
                    raw = (cand.dm * bank.delay[:CHANNELS] + (1 << 19)) >> 20
                    free = m.integrate_subband(bank, cand.beam, cand, WINDOW, raw, j,
                                               lambda r, beam=cand.beam: self.rows[(beam, r)])
                    self.unclipped.setdefault(cand.tag, {})[j] = free.f
            if race:
                sb.flags |= m.FLAG_RACE
            sb.settle_neg()
            self.arrival(sb, cand, delays, j, window, tails[j])
            subbands.append(sb)
        self.files["dram"] += lines
        self.reads_of[cand.tag] = (first_read, self.reads)
        self.last_issue = t - 1
        self.last_return = r_time
        fit = m.fit_subbands([spectral_view(sb) for sb in subbands], window, bank.fit_mode,
                             bank.det_thresh)
        dm_rows = [(sb.flags, sb.f, sb.q, sb.p, sb.t) for sb in subbands]
        dm_fit = ta.job_dm_fit(dm_rows, bank, window, tails)
        self.dm_fits[cand.tag] = dm_fit
        if any(tails):
            # the DM words of a block that fits tau without the half tails
            self.untailed.setdefault(cand.tag, {})["dm"] = ta.pack_dm(
                ta.job_dm_fit(dm_rows, bank, window), mode)
        dm_low, word5, word6, dm_singular = ta.pack_dm(dm_fit, mode)
        flags = 0
        for sb in subbands:
            flags |= sb.flags
            if sb.flags & m.FLAG_RACE:
                self.count(m.CNT_RACE)
            if sb.flags & m.FLAG_GAP:
                self.count(m.CNT_GAP)
        if fit.singular:
            flags |= m.FLAG_SINGULAR
            words = [0, 0, 0]
        else:
            index = m.fixed_signed(fit.index, 16) & 0xFFFFFFFF
            error = m.fixed_unsigned(fit.error, 16)
            amplitude = m.fixed_signed(fit.amplitude, 16) & 0xFFFFFFFF
            chi2 = m.fixed_unsigned(fit.chi2, 8)
            words = [(index << 32) | error, amplitude, chi2 << 32]
        words[2] |= dm_low
        words += [word5, word6]
        head = [m.record_word0(m.REC_RESULT, epoch, cand.wcode, cand.tag, cand.seq),
                m.record_word1(cand.dm, cand.beam, 0, flags, fit.count, cand.snr, mode)
                | (DM_SINGULAR_BIT if dm_singular else 0)]
        vector = [m.record_word0(m.REC_VECTOR, epoch, cand.wcode, cand.tag, cand.seq)]
        for sb in subbands:
            vector += ta.pack_subband(sb.f, sb.q, sb.p, sb.t, sb.n, sb.x, sb.flags,
                                      sb.arrival.tau, sb.arrival.error)
        end = self.emit(head + words, max(r_time + 40, record_after))
        self.result_ends[cand.tag] = end - 1
        self.count(m.CNT_RESULT)
        self.count(m.CNT_ADMIT)
        self.count(m.CNT_DISPATCH)
        return self.emit(vector, end)

    def arrival(self, sb, cand, delays, j, window, tail):
        """T, ARRIVAL, tau and err_tau of a read subband."""
        bank = self.bank
        fractions = m.channel_fractions(bank, cand.dm)
        sums = ta.subband_sums(bank, cand.beam, cand, window, delays, fractions, j,
                               lambda r, beam=cand.beam: self.rows[(beam, r)], tail)
        sb.t = sums.t
        mode = m.delay_mode_of(bank)
        edge = ta.edges_of(bank)[cand.wcode]
        if ta.arrival_flag(sb.f, sb.q, sb.t, sb.flags, window.on + tail, mode, edge):
            sb.flags |= ta.FLAG_ARRIVAL
        sb.arrival = ta.arrival(sb.f, sb.q, sb.p, sb.t, sb.flags, window, tail)

    def plan(self, cand):
        first, last, big_d = m.row_range(cand, WINDOW, self.bank.c_max,
                                         m.delay_mode_of(self.bank))
        delays, _ = m.channel_delays(self.bank, cand.dm, big_d)
        bursts = []
        for j, (lo, hi) in enumerate(m.subband_spans(self.bank, cand, WINDOW, delays)):
            slot = (cand.seq + lo - self.gen_start) % DEPTH
            bursts += m.read_bursts(self.layout, cand.beam, j, slot, hi - lo + 1)
        return bursts

    # the run

    def bring_up(self, c_max=C_MAX):
        self.write(m.REG_RING_BASE_LO, RING_BASE)
        self.write(m.REG_BEAM_STRIDE_LO, BEAM_STRIDE)
        self.write(m.REG_RING_DEPTH, DEPTH)
        self.write(m.REG_MARGIN, MARGIN)
        self.load_bank(0, 1, c_max=c_max)
        self.write(m.REG_SWITCH, 1)
        self.count(m.CNT_SWITCH_DONE)
        self.count(m.CNT_GEN_BUMP)
        self.status(0, 1, 0, 1)
        self.write(m.REG_CTRL, m.CTRL_ENABLE | m.CTRL_INGEST_EN | m.CTRL_VECTOR_EN)

    def read_counters(self):
        checked = (m.CNT_ROW_OK, m.CNT_INVALID_RANGE, m.CNT_SHORT, m.CNT_LONG, m.CNT_NOBUF,
                   m.CNT_PKT_SEQ, m.CNT_RESTART, m.CNT_WR_ERROR, m.CNT_DISCARD, m.CNT_CAND_IN,
                   m.CNT_ADMIT,
                   m.CNT_DISPATCH, m.CNT_RESULT, m.CNT_DROP, m.CNT_RD_ERROR, m.CNT_APB_REFUSED,
                   m.CNT_SWITCH_REFUSED, m.CNT_SWITCH_DONE, m.CNT_RACE, m.CNT_GAP,
                   m.CNT_GEN_BUMP) + tuple(
                       m.CNT_DROP_REASON0 + r for r in range(1, 11))
        for index in checked:
            self.read(m.REG_COUNTER0 + 4 * index, self.counters.get(index, 0))

    def run(self):
        self.files["irq"].append("I 0 0")
        self.files["cand_log"].append("T 5 1")
        self.bring_up()
        self.t += 50
        self.files["start"].append("S %d" % self.t)

        pulses = {0: [(FIRST_SEQ + 13, 3), (FIRST_SEQ + 50, 3)],
                  1: [(FIRST_SEQ + 15, 2), (FIRST_SEQ + 40, 2)]}
        self.spectra(range(PHASE_A_ROWS), pulses)
        self.t += 100

        # candidates on bank 0, epoch 1
        c1 = self.candidate(0, FIRST_SEQ + 13, 3, 0, 900, 1)
        c2 = self.candidate(1, FIRST_SEQ + 15, 2, 0, 800, 2)
        c3 = self.candidate(0, FIRST_SEQ + 33, 1, 0, 700, 3)
        c4 = self.candidate(1, FIRST_SEQ + 20, 2, 1, 600, 4)
        self.drop(c4, 1, m.DROP_BAD_PARAM, self.t + 5)
        apb_start = self.t + 30
        end = self.job(c1, 1, self.t + 20)
        end = self.job(c2, 1, end + 5)
        # the last record on bank 0 leaves once bank 1 is loaded
        end = self.job(c3, 1, end + 5, record_after=apb_start + 1100)
        last_old = end - 1

        # bank 1 is loaded and a switch requested while bank 0 may still be referenced
        self.t = apb_start
        self.write(m.BANK_BASE[0] + m.TBL_C_MAX, 5, err=1)
        self.count(m.CNT_APB_REFUSED)
        self.load_bank(1, 2, m.DELAY_LINEAR, c_max=LINEAR_C_MAX, tails=True)
        self.write(m.REG_SWITCH, 1)
        self.count(m.CNT_SWITCH_DONE)
        self.status(1, 2, 1, 3)
        cycle = self.t
        if cycle + 8 > self.result_ends[3]:
            raise AssertionError("bank 1 is loaded after the last record of bank 0")
        # a switch back to bank 0 that takes effect at the edge that accepts the last word of
        # its last record, one edge before the reference retires, so it is refused
        self.t = last_old + 1
        self.late_switch = self.t
        self.write(m.REG_SWITCH, 1)
        self.count(m.CNT_SWITCH_REFUSED)
        self.status(1, 2, 1, 3)
        cycle = max(cycle, self.t)
        while True:
            self.t = cycle
            draining = int(cycle <= last_old + 8)
            self.status(1, 2, draining, 3)
            if not draining:
                break
            cycle += 100

        # candidates on bank 1, epoch 2; the last one is read while ingest laps its rows
        self.t = max(self.t, end) + 20
        c5 = self.candidate(0, FIRST_SEQ + 3000, 1, 0, 500, 5)
        self.drop(c5, 2, m.DROP_FUTURE, self.t + 5)
        self.t += 10
        oldest = max(FIRST_SEQ, self.issued(1, self.t) - DEPTH)
        c6 = self.candidate(1, oldest + MARGIN + WINDOW.pre + WINDOW.guard, 1, 0, 400, 6)
        job_start = self.t + 10
        self.t += 40
        self.spectra(range(PHASE_A_ROWS, PHASE_A_ROWS + PHASE_B_ROWS), {})
        end = self.job(c6, 2, job_start, latency=self.t - job_start + 50)
        self.t = max(self.t, end) + 50

        # a clean job in linear mode, whose first subband ends in a burst on the extra row
        c11 = self.candidate(0, FIRST_SEQ + 50, 3, 0, 450, 11)
        self.t = self.job(c11, 2, self.t + 10) + 50

        # two jobs whose reads overlap: the second issues while the first's are outstanding
        c12 = self.candidate(0, FIRST_SEQ + 48, 1, 0, 350, 12)
        c13 = self.candidate(1, FIRST_SEQ + 52, 2, 0, 340, 13)
        end = self.job(c12, 2, self.t + 10)
        first_return = self.last_return
        second_issue = self.last_issue + 1
        end = self.job(c13, 2, second_issue, returns_after=first_return, record_after=end)
        self.overlap = second_issue < first_return
        self.t = end + 50

        # a job on the short packet's gap, so every subband is a token and the last is clipped
        c18 = self.candidate(1, SHORT_SEQ, 1, 0, 335, 18)
        self.t = self.job(c18, 2, self.t + 10) + 50

        # a job admitted before its last row is written waits until that row commits
        c14 = self.candidate(1, FIRST_SEQ + PHASE_A_ROWS + PHASE_B_ROWS - 2, 1, 0, 330, 14)
        self.waiting_intake = self.t - 4
        _, last, _ = m.row_range(c14, WINDOW, self.bank.c_max, m.delay_mode_of(self.bank))
        self.spectra(range(PHASE_A_ROWS + PHASE_B_ROWS, m.seq_diff(last, self.gen_start) + 1), {})
        self.t = self.job(c14, 2, self.t + 30) + 50
        if self.late_intake:
            self.late_admission()

        # a job of the entry with a tail, on the second pulse of beam 0
        c16 = self.candidate(0, FIRST_SEQ + 49, 3, TAIL_CODE, 320, 16)
        self.t = self.job(c16, 2, self.t + 10) + 50

        self.read_counters()

        # jobs still queued when the reset comes
        self.t += 20
        abandoned = [self.candidate(0, FIRST_SEQ + 50, 1, 0, 200, 8),
                     self.candidate(1, FIRST_SEQ + 50, 1, 0, 190, 9),
                     self.candidate(0, FIRST_SEQ + 52, 2, 0, 180, 10)]
        self.abandoned_reads = (self.t, [burst for cand in abandoned
                                         for burst in self.plan(cand)])
        self.t += 60
        self.files["reset"].append("X %d %d" % (self.t, self.t + 5))
        self.files["cand_log"].append("T %d 0" % self.t)
        self.files["cand_log"].append("T %d 1" % (self.t + 9))
        self.reset_cycle = self.t
        self.t += 10
        self.counters = {}
        self.gen_start = SECOND_SEQ
        self.bring_up(NEAREST_C_MAX)
        self.t += 50
        self.spectra(range(30), {0: [(SECOND_SEQ + 13, 2)]})
        self.t += 100
        self.load_bank(1, 1, channels=WIDE_CHANNELS, sb_channels=WIDE_SB_CHANNELS, current=False)
        self.t += 50
        self.second_era()
        self.read_counters()
        self.files["start"].append("E %d" % self.t)
        self.save()

    def late_admission(self):
        """A candidate on rows too far ahead of committed, whose checks wait until after a short
        packet has revealed a gap and brought them within the ring. It is admitted, waits in the
        queue and is dropped with TIMEOUT."""
        beam = 1
        expected = max(seq for (b, seq) in self.rows if b == beam) + 1
        self.write(m.REG_TIMEOUT, 100)
        mode = m.delay_mode_of(self.bank)
        probe = m.Candidate(expected, 1, 0, beam, 0, 0)
        _, last, _ = m.row_range(probe, WINDOW, self.bank.c_max, mode)
        seq = m.seq_add(expected, DEPTH + 3 - m.seq_diff(last, expected))
        accepted = self.t
        self.t += 4
        first = self.packet(beam, m.seq_add(expected, 8), {}, short=True)
        tlast = first + 11
        cand = self.candidate(beam, seq, 1, 0, 320, 17, ready_after=0)
        self.files["cand_log"][-3] = "C %d %032x" % (accepted, cand.tdata())
        self.files["cand_log"][-2] = "T %d 0" % (accepted + 1)
        self.files["cand_log"][-1] = "T %d 1" % (tlast + 10)
        self.count(m.CNT_ADMIT)
        record = accepted + 200
        self.drop(cand, 2, m.DROP_TIMEOUT, record)
        self.late = {"tag": 17, "accepted": accepted, "tlast": tlast, "ready": tlast + 10,
                     "record": record}
        self.t = max(self.t, record + 20)
        self.write(m.REG_TIMEOUT, 0xFFFFFFFF)

    def second_era(self):
        """Two jobs on the same rows, the second dropped in the queue at a bump that comes
        after the first has read them, and a row refused just before that bump."""
        c7 = self.candidate(0, SECOND_SEQ + 13, 2, 0, 300, 7)
        c15 = self.candidate(0, SECOND_SEQ + 13, 2, 0, 290, 15)
        self.count(m.CNT_ADMIT)
        job_start = self.t + 200

        # four rows whose W beats wait until after the sequence beat of the next packet
        self.t = job_start + 300
        self.held = []
        self.held_rows = []
        for i in (30, 31):
            for beam in (0, 1):
                self.held_rows.append(self.packet(beam, SECOND_SEQ + i, {}, hold=True))
        refused = self.packet(0, SECOND_SEQ + 32, {}, refused=True)
        after = self.t
        self.refused_beat = refused + 1
        start = self.refused_beat + 5
        self.held_beats = []
        for writes in self.held:
            self.held_beats.append((start, len(writes)))
            start = self.write_beats(writes, start)

        # the bump follows the refused row's sequence beat by 10 cycles
        bump = self.refused_beat + 10
        self.bump_cycle = bump
        end = self.job(c7, 1, job_start, record_after=bump + 40)
        self.t = bump + 1
        self.write(m.REG_SWITCH, 1)
        self.count(m.CNT_SWITCH_DONE)
        self.count(m.CNT_GEN_BUMP)
        self.status(1, 2, 1, 3, busy=1)
        self.drop(c15, 1, m.DROP_GENERATION, bump + 20)
        self.t = end + 20
        self.status(1, 2, 0, 3)

        # the new generation starts at each beam's expected row, after the refused one
        self.t = after
        self.layout = m.Layout(RING_BASE, BEAM_STRIDE, DEPTH, WIDE_CHANNELS,
                               WIDE_CHANNELS // WIDE_SB_CHANNELS, WIDE_SB_CHANNELS)
        self.beam_start = {0: SECOND_SEQ + 33, 1: SECOND_SEQ + 32}

        # or at the refused row, whose slot 0 is then never written and whose range is counted
        if self.refused_new:
            self.beam_start[0] = SECOND_SEQ + 32
            self.count(m.CNT_INVALID_RANGE)
        self.packet(1, SECOND_SEQ + 32, {})
        for i in (33, 34):
            for beam in (0, 1):
                self.packet(beam, SECOND_SEQ + i, {})
        self.t = max(self.t, end) + 100

    def save(self):
        os.makedirs(self.out, exist_ok=True)
        names = {"spec": "spec.txt", "spec_log": "spec_log.txt", "cand": "cand.txt",
                 "cand_log": "cand_log.txt", "apb": "apb_log.txt", "rec": "rec_log.txt",
                 "dram": "dram_log.txt", "irq": "irq_log.txt", "reset": "reset_log.txt",
                 "start": "start.txt"}
        for key, name in names.items():
            lines = self.files[key]
            if key in ("dram", "rec", "apb", "cand_log"):
                lines = sorted(lines, key=lambda line: int(line.split()[1 if key != "dram"
                                                                       else 2 if line.startswith("A")
                                                                       else 1]))
            with open(os.path.join(self.out, name), "w") as f:
                f.write("".join(line + "\n" for line in lines))
        with open(os.path.join(self.out, "stim.json"), "w") as f:
            f.write('{"build": "hvf", "seed": 1, "params": {}}\n')
        open(os.path.join(self.out, "figures.txt"), "w").close()


# faults planted one at a time

def edit(path, change):
    with open(path) as f:
        lines = f.read().splitlines()
    lines = change(lines)
    with open(path, "w") as f:
        f.write("".join(line + "\n" for line in lines))


def record_lines(lines, tag, kind=None):
    """Line indices of the record words of one tag."""
    out = []
    current = []
    for i, line in enumerate(lines):
        current.append(i)
        if line.split()[3] == "1":
            head = m.unpack_word0(int(lines[current[0]].split()[2], 16))
            if head["tag"] == tag and (kind is None or head["type"] == kind):
                out.append(current)
            current = []
    return out


def rewrite_word(lines, index, change):
    fields = lines[index].split()
    fields[2] = "%016x" % change(int(fields[2], 16))
    lines[index] = " ".join(fields)
    return lines


def clean_subband(lines, tag):
    vector = record_lines(lines, tag, m.REC_VECTOR)[0]
    for j in range(SUBBANDS):
        flags = (int(lines[vector[3 + ta.VEC_SB_WORDS * j]].split()[2], 16) >> 40) & 0xFF
        if flags == 0:
            return vector, j
    raise AssertionError("no clean subband for tag %d" % tag)


def fault_fluence(lines):
    vector, j = clean_subband(lines, 1)
    return rewrite_word(lines, vector[1 + ta.VEC_SB_WORDS * j], lambda w: w + 1)


def fault_race_cleared(lines):
    vector = record_lines(lines, 6, m.REC_VECTOR)[0]
    result = record_lines(lines, 6, m.REC_RESULT)[0]
    for j in range(SUBBANDS):
        index = vector[3 + ta.VEC_SB_WORDS * j]
        if (int(lines[index].split()[2], 16) >> 40) & m.FLAG_RACE:
            rewrite_word(lines, index, lambda w: w & ~(m.FLAG_RACE << 40))
            return rewrite_word(lines, result[1], lambda w: w & ~(m.FLAG_RACE << 30))
    raise AssertionError("the lapped job has no RACE subband")


def fault_p_word(lines):
    vector, j = clean_subband(lines, 11)
    return rewrite_word(lines, vector[4 + ta.VEC_SB_WORDS * j], lambda w: w ^ 1)


def subband_flags(lines, index):
    return (int(lines[index].split()[2], 16) >> 40) & 0xFF


def fault_table_cleared(lines):
    vector = record_lines(lines, 7, m.REC_VECTOR)[0]
    result = record_lines(lines, 7, m.REC_RESULT)[0]
    flagged = [vector[3 + ta.VEC_SB_WORDS * j] for j in range(SUBBANDS)
               if subband_flags(lines, vector[3 + ta.VEC_SB_WORDS * j]) & m.FLAG_TABLE]
    assert len(flagged) == 1, "tag 7 should have one subband flagged TABLE"
    rewrite_word(lines, flagged[0], lambda w: w & ~(m.FLAG_TABLE << 40))
    return rewrite_word(lines, result[1], lambda w: w & ~(m.FLAG_TABLE << 30))


def fault_table_on_race(lines):
    # a subband that carries RACE and a clipped channel must still show TABLE
    vector = record_lines(lines, 6, m.REC_VECTOR)[0]
    for j in range(SUBBANDS):
        index = vector[3 + ta.VEC_SB_WORDS * j]
        flags = subband_flags(lines, index)
        if flags & m.FLAG_RACE and flags & m.FLAG_TABLE:
            return rewrite_word(lines, index, lambda w: w & ~(m.FLAG_TABLE << 40))
    raise AssertionError("the lapped job has no clipped RACE subband")


def token_table(subband, on):
    """TABLE set or cleared on a token of the job on the short packet's gap, and in its result."""
    def change(lines):
        index = subband_word(lines, 18, subband, 2)
        result = record_lines(lines, 18, m.REC_RESULT)[0]
        flags = subband_flags(lines, index)
        assert flags & m.FLAG_GAP and bool(flags & m.FLAG_TABLE) != on, "tag 18 changed"
        bit = m.FLAG_TABLE
        rewrite_word(lines, index, lambda w: w | bit << 40 if on else w & ~(bit << 40))
        return rewrite_word(lines, result[1], lambda w: w | bit << 30 if on else w & ~(bit << 30))
    return change


def unclipped_fluence(run):
    """F of a clipped subband as it would be with its delays not clipped to D."""
    (j, f), = run.unclipped[7].items()

    def change(lines):
        vector = record_lines(lines, 7, m.REC_VECTOR)[0]
        index = vector[1 + ta.VEC_SB_WORDS * j]
        assert int(lines[index].split()[2], 16) != f & WORD_MASK, "clipping leaves F unchanged"
        return rewrite_word(lines, index, lambda w: f & WORD_MASK)
    return change


def counter_at(cycle, index, change):
    def edit_read(lines):
        addr = "%05x" % (m.REG_COUNTER0 + 4 * index)
        for k, line in enumerate(lines):
            fields = line.split()
            if fields[0] == "R" and int(fields[1]) == cycle and fields[2] == addr:
                fields[3] = "%08x" % (int(fields[3], 16) + change)
                lines[k] = " ".join(fields)
                return lines
        raise AssertionError("no read of COUNTER[%d] at cycle %d" % (index, cycle))
    return edit_read


def read_twice(run):
    """The reads of tag 7 are issued a second time just before its own, as if the job that the
    bump dropped from the queue had read the same rows."""
    lines = run.job_lines[7]
    issues = [int(line.split()[1]) for line in lines if line.startswith("AR ")]
    returns = [int(line.split()[1]) for line in lines if line.startswith("R ")]
    shift = max(returns) - min(issues) + 10

    def change(dram):
        copies = []
        for line in lines:
            fields = line.split()
            fields[1] = str(int(fields[1]) - shift)
            if fields[0] == "AR":
                fields[2] = str(int(fields[2]) - shift)
            copies.append(" ".join(fields))
        return sort_dram(dram + copies)
    return change


def reads_before_bump(run):
    """The reads of tag 7 are issued later, so they return 40 cycles before the bump that drops
    the queued job on the same rows."""
    lines = set(run.job_lines[7])
    returns = [int(line.split()[1]) for line in lines if line.startswith("R ")]
    shift = run.bump_cycle - 40 - max(returns)

    def change(dram):
        out = []
        for line in dram:
            if line in lines:
                fields = line.split()
                fields[1] = str(int(fields[1]) + shift)
                if fields[0] == "AR":
                    fields[2] = str(int(fields[2]) + shift)
                line = " ".join(fields)
            out.append(line)
        return sort_dram(out)
    return change


def held_row_freed(run):
    """The oldest of the four rows held at the refused row's sequence beat is written before
    it, so a place was free and the refusal is a lost row."""
    start, count = run.held_beats[0]
    moved = run.refused_beat - 10

    def change(lines):
        for k, line in enumerate(lines):
            fields = line.split()
            if fields[0] == "W" and start <= int(fields[1]) < start + count:
                fields[1] = str(int(fields[1]) - start + moved)
                lines[k] = " ".join(fields)
        return sort_dram(lines)
    return change


def fault_mode_cleared(lines):
    result = record_lines(lines, 11, m.REC_RESULT)[0]
    return rewrite_word(lines, result[1], lambda w: w & ~DELAY_MODE_BIT)


def fault_mode_in_drop(lines):
    drop = record_lines(lines, 5)[0]
    return rewrite_word(lines, drop[1], lambda w: w | DELAY_MODE_BIT)


def burst_beats(lines, cycle, rid, count):
    """Line indices of the read beats of the burst issued at a cycle on an ID."""
    found = [i for i, line in enumerate(lines) if line.startswith("R ")
             and int(line.split()[1]) > cycle and int(line.split()[2]) == rid]
    return found[:count]


def extra_row_unread(run):
    """The one-beat burst on the extra row of a linear job's subband is never issued."""
    ends = [bursts[-1] for bursts in run.bursts_of[11] if bursts and len(bursts[-1][2]) == 1]
    assert ends, "no subband of tag 11 ends in a one-beat burst"
    cycle, rid, _ = ends[0]

    def change(lines):
        gone = set(burst_beats(lines, cycle, rid, 1))
        gone |= {i for i, line in enumerate(lines) if line.startswith("AR %d " % cycle)}
        return [line for i, line in enumerate(lines) if i not in gone]
    return change


def extra_row_read(run):
    """A nearest-mode job also reads the row after the span of the last subband it read."""
    cycle, rid, addrs = [bursts for bursts in run.bursts_of[1] if bursts][-1][-1]
    addr = addrs[-1] + SB_CHANNELS
    if addr % (DEPTH * SB_CHANNELS) == 0:
        addr -= DEPTH * SB_CHANNELS
    next_id = (rid + 1) % 4

    def change(lines):
        last = int(lines[burst_beats(lines, cycle - 1, rid, len(addrs))[-1]].split()[1])
        extra = ["AR %d %d %d %x 0" % (cycle + 1, cycle + 1, next_id, addr),
                 "R %d %d %x 0 1 %s" % (last + 1, next_id, addr, beat_hex(FILL))]
        return sort_dram(lines + extra)
    return change


def fault_duplicate(lines):
    drop = record_lines(lines, 4)[0]
    start = int(lines[drop[-1]].split()[1]) + 1
    copies = []
    for k, i in enumerate(drop):
        fields = lines[i].split()
        fields[1] = str(start + k)
        copies.append(" ".join(fields))
    return lines[:drop[-1] + 1] + copies + lines[drop[-1] + 1:]


def fault_missing(lines):
    gone = set(record_lines(lines, 7, m.REC_RESULT)[0] + record_lines(lines, 7, m.REC_VECTOR)[0])
    return [line for i, line in enumerate(lines) if i not in gone]


def fault_vector_missing(lines):
    gone = set(record_lines(lines, 1, m.REC_VECTOR)[0])
    return [line for i, line in enumerate(lines) if i not in gone]


def vector_cut(lines):
    # the reset comes while the vector of the last result before it is being sent
    reset = record_lines(lines, 7)[0][0]
    last = None
    start = 0
    for i, line in enumerate(lines[:reset]):
        if line.split()[3] == "1":
            head = m.unpack_word0(int(lines[start].split()[2], 16))
            if head["type"] == m.REC_VECTOR:
                last = i
            start = i + 1
    return lines[:last] + lines[last + 1:]


def fault_epoch(lines):
    drop = record_lines(lines, 5)[0]
    return rewrite_word(lines, drop[0], lambda w: w ^ (3 << 52))


def fault_reason(lines):
    drop = record_lines(lines, 5)[0]
    mask = 0xF << 38
    return rewrite_word(lines, drop[1], lambda w: (w & ~mask) | (m.DROP_EXPIRED << 38))


def fault_lost_row(lines):
    # the write bursts of one row of beam 0 in the middle of the run
    addrs = {"%x" % (RING_BASE + j * DEPTH * SB_CHANNELS + 20 * SB_CHANNELS)
             for j in range(SUBBANDS)}
    out = []
    removed = 0
    for line in lines:
        fields = line.split()
        addr = fields[4] if fields[0] in ("AW", "B") else fields[2] if fields[0] == "W" else None
        if addr in addrs and removed < 3 * SUBBANDS:
            removed += 1
            continue
        out.append(line)
    return out


def extra_reads(count, plan):
    # bursts of the jobs abandoned by the reset, issued before it and never answered
    start, bursts = plan
    assert len(bursts) > count

    def change(lines):
        added = ["AR %d %d %d %x %d" % (start + k, start + k, k % 4, addr, beats - 1)
                 for k, (addr, beats) in enumerate(bursts[:count])]
        return sort_dram(lines + added)
    return change


def sort_dram(lines):
    return sorted(lines, key=lambda line: int(line.split()[2 if line.startswith("A") else 1]))


def read_lines(lines, tag_bursts):
    return [i for i, line in enumerate(lines) if line.startswith("AR ")][tag_bursts]


def counter_off(index):
    def change(lines):
        addr = "%05x" % (m.REG_COUNTER0 + 4 * index)
        for k, line in enumerate(lines):
            fields = line.split()
            if fields[0] == "R" and fields[2] == addr:
                fields[3] = "%08x" % (int(fields[3], 16) + 1)
                lines[k] = " ".join(fields)
                return lines
        raise AssertionError("no read of COUNTER[%d]" % index)
    return change


def irq_pulse(lines):
    cycle = int(lines[-1].split()[1]) + 5000
    return lines + ["I %d 1" % cycle, "I %d 0" % (cycle + 20)]


def swap_issue(first, second):
    """Swap the issue cycles of two read bursts, so they are issued in the other order."""
    def change(lines):
        a = read_lines(lines, first)
        b = read_lines(lines, second)
        fa = lines[a].split()
        fb = lines[b].split()
        fa[1:3], fb[1:3] = fb[1:3], fa[1:3]
        lines[a] = " ".join(fa)
        lines[b] = " ".join(fb)
        return sort_dram(lines)
    return change


def issue_before_ready(run):
    """The first burst of the waiting job is issued before its last row is committed."""
    first, _ = run.reads_of[14]
    cycle = run.waiting_intake + 2

    def change(lines):
        index = read_lines(lines, first)
        fields = lines[index].split()
        fields[1:3] = [str(cycle), str(cycle)]
        lines[index] = " ".join(fields)
        return sort_dram(lines)
    return change


# arrival and DM fit

def subband_word(lines, tag, j, k):
    """Line index of word k of subband j in the vector of a tag."""
    vector = record_lines(lines, tag, m.REC_VECTOR)[0]
    return vector[1 + ta.VEC_SB_WORDS * j + k]


def subband_with(lines, tag, test):
    vector = record_lines(lines, tag, m.REC_VECTOR)[0]
    for j in range(SUBBANDS):
        if test(subband_flags(lines, vector[3 + ta.VEC_SB_WORDS * j])):
            return j
    raise AssertionError("tag %d has no such subband" % tag)


def word_of(lines, index):
    return int(lines[index].split()[2], 16)


def fault_moment(lines):
    j = subband_with(lines, 11, lambda flags: flags == 0)
    return rewrite_word(lines, subband_word(lines, 11, j, 5), lambda w: (w + 1) & WORD_MASK)


def set_arrival(tag, test, on):
    """ARRIVAL set or cleared on a subband and in its result's flags."""
    def change(lines):
        j = subband_with(lines, tag, test)
        index = subband_word(lines, tag, j, 2)
        result = record_lines(lines, tag, m.REC_RESULT)[0]
        bit = ta.FLAG_ARRIVAL
        rewrite_word(lines, index, lambda w: w | bit << 40 if on else w & ~(bit << 40))
        return rewrite_word(lines, result[1], lambda w: w | bit << 30 if on else w & ~(bit << 30))
    return change


def tau_step(tag, test, tau=0, error=0):
    """tau and err_tau of a subband moved by whole LSBs."""
    def change(lines):
        j = subband_with(lines, tag, test)
        return rewrite_word(lines, subband_word(lines, tag, j, 6),
                            lambda w: (((w >> 32) + tau) & 0xFFFFFFFF) << 32
                            | ((w & 0xFFFFFFFF) + error))
    return change


def dm_share(tag, word, share, error_word=None):
    """A DM field moved by a share of its error (or of its own value when error_word is None)."""
    def change(lines):
        result = record_lines(lines, tag, m.REC_RESULT)[0]
        value = word_of(lines, result[word])
        if error_word == "chi2":
            chi2 = value & 0xFFFFFF
            step = int(share * chi2) + 1
            return rewrite_word(lines, result[word], lambda w: w + step)
        if error_word is None:
            step = int(share * (value & 0xFFFFFFFF)) + 1
            return rewrite_word(lines, result[word], lambda w: w + step)
        step = int(share * (value & 0xFFFFFFFF)) + 1
        return rewrite_word(lines, result[word], lambda w: (w + (step << 32)) & WORD_MASK)
    return change


def result_word(tag, word, change_word):
    def change(lines):
        result = record_lines(lines, tag, m.REC_RESULT)[0]
        return rewrite_word(lines, result[word], change_word)
    return change


def untailed_fluence(run):
    """F of the subband with the longest tail as the window without its tail gives it."""
    def change(lines):
        j = max((k for k in run.untailed[16] if k != "dm"), key=lambda k: SCALES[k])
        return rewrite_word(lines, subband_word(lines, 16, j, 0),
                            lambda w: run.untailed[16][j] & WORD_MASK)
    return change


def untailed_dm(run):
    """DM words of a fit of tau without the half tails."""
    def change(lines):
        low, word5, word6, singular = run.untailed[16]["dm"]
        result = record_lines(lines, 16, m.REC_RESULT)[0]
        rewrite_word(lines, result[4], lambda w: (w & ~0xFFFFFFFF) | low)
        rewrite_word(lines, result[5], lambda w: word5)
        rewrite_word(lines, result[6], lambda w: word6)
        return rewrite_word(lines, result[1], lambda w: w | (DM_SINGULAR_BIT if singular else 0))
    return change


def apb_line(lines, cycle):
    return next(i for i, line in enumerate(lines) if line.startswith("W %d " % cycle))


def scale_accepted(run):
    def change(lines):
        i = apb_line(lines, run.scale_refused)
        lines[i] = lines[i][:-1] + "0"
        return lines
    return change


def late_switch(run):
    """The refused switch one edge later, when the reference has retired."""
    def change(lines):
        i = apb_line(lines, run.late_switch)
        fields = lines[i].split()
        fields[1] = str(run.late_switch + 1)
        lines[i] = " ".join(fields)
        return lines
    return change


def drop_dm_singular(lines):
    drop = record_lines(lines, 5)[0]
    return rewrite_word(lines, drop[1], lambda w: w | DM_SINGULAR_BIT)


def vectors_off(lines):
    """VECTOR_EN clear in every CTRL write."""
    out = []
    for line in lines:
        fields = line.split()
        if fields[0] == "W" and int(fields[2], 16) == m.REG_CTRL:
            fields[3] = "%08x" % (int(fields[3], 16) & ~m.CTRL_VECTOR_EN)
        out.append(" ".join(fields))
    return out


def vectors_off_late(run):
    """VECTOR_EN clear, and the refused switch moved to the last word of its target's last
    result, which is then the last word of the record."""
    def change(lines):
        lines = vectors_off(lines)
        i = apb_line(lines, run.late_switch)
        fields = lines[i].split()
        fields[1] = str(run.result_ends[3] + 1)
        lines[i] = " ".join(fields)
        return sorted(lines, key=lambda line: int(line.split()[1]))
    return change


def no_vectors(lines):
    gone = set()
    current = []
    for i, line in enumerate(lines):
        current.append(i)
        if line.split()[3] == "1":
            if m.unpack_word0(int(lines[current[0]].split()[2], 16))["type"] == m.REC_VECTOR:
                gone.update(current)
            current = []
    return [line for i, line in enumerate(lines) if i not in gone]


def without_vectors(change):
    """A fault planted in a run whose results carry no vector."""
    def edit_records(lines):
        return no_vectors(change(lines))
    return ("apb_log.txt", "rec_log.txt"), (vectors_off, edit_records)


def token_result_cleared(lines):
    lines = result_word(18, 1, lambda w: w & ~(m.FLAG_TABLE << 30))(lines)
    return no_vectors(lines)


def arrival_faults(run):
    fit = run.dm_fits[11]
    assert not fit.singular and fit.count >= 2, "tag 11 should have a DM fit"
    assert run.dm_fits[12].singular, "tag 12 should be DM_SINGULAR"
    clean = lambda flags: flags == 0  # noqa: E731
    cut = lambda flags: flags == ta.FLAG_ARRIVAL  # noqa: E731
    return [
        ("T of a clean subband one high", "rec_log.txt", fault_moment),
        ("ARRIVAL cleared on a cut subband", "rec_log.txt", set_arrival(12, cut, False)),
        ("ARRIVAL set on a centred subband", "rec_log.txt", set_arrival(11, clean, True)),
        ("ARRIVAL set on a RACE subband", "rec_log.txt",
         set_arrival(6, lambda flags: flags & m.FLAG_RACE, True)),
        ("tau three LSBs high", "rec_log.txt", tau_step(11, clean, tau=3)),
        ("err_tau three LSBs high", "rec_log.txt", tau_step(11, clean, error=3)),
        ("tau on a NEG subband", "rec_log.txt",
         tau_step(13, lambda flags: flags == m.FLAG_NEG, tau=1)),
        ("ARRIVAL subband left out of the spectral count", "rec_log.txt",
         result_word(12, 1, lambda w: w - (1 << 23))),
        ("DM offset off by 3% of its error", "rec_log.txt", dm_share(11, 5, 0.03, "error")),
        ("arrival offset off by 3% of its error", "rec_log.txt", dm_share(11, 6, 0.03, "error")),
        ("DM offset error 3% high", "rec_log.txt", dm_share(11, 5, 0.03)),
        ("arrival offset error 3% high", "rec_log.txt", dm_share(11, 6, 0.03)),
        ("DM chi-square 3% high", "rec_log.txt", dm_share(11, 4, 0.03, "chi2")),
        ("DM count one high", "rec_log.txt", result_word(11, 4, lambda w: w + (1 << 24))),
        ("DM_SINGULAR set on a DM fit", "rec_log.txt",
         result_word(11, 1, lambda w: w | DM_SINGULAR_BIT)),
        ("DM_SINGULAR cleared on a singular DM fit", "rec_log.txt",
         result_word(12, 1, lambda w: w & ~DM_SINGULAR_BIT)),
        ("DM offset in a DM_SINGULAR result", "rec_log.txt",
         result_word(12, 5, lambda w: w | 1 << 40)),
        ("DM offset in a nearest-mode result", "rec_log.txt",
         result_word(1, 5, lambda w: w | 1 << 40)),
        ("DM_SINGULAR in a nearest-mode result", "rec_log.txt",
         result_word(1, 1, lambda w: w | DM_SINGULAR_BIT)),
        ("DM_SINGULAR in a drop", "rec_log.txt", drop_dm_singular),
        ("DM offset off by 3% of its error without vectors",)
        + without_vectors(dm_share(11, 5, 0.03, "error")),
        ("DM count one high without vectors",)
        + without_vectors(result_word(11, 4, lambda w: w + (1 << 24))),
        ("ARRIVAL cleared in the result flags without vectors",)
        + without_vectors(result_word(12, 1, lambda w: w & ~(ta.FLAG_ARRIVAL << 30))),
        ("ARRIVAL set in the result flags without vectors",)
        + without_vectors(result_word(11, 1, lambda w: w | ta.FLAG_ARRIVAL << 30)),
    ]


def fault_after_reset(lines):
    # the drop of tag 5 is delivered after the reset instead of before it
    drop = record_lines(lines, 5)[0]
    moved = []
    for k, i in enumerate(drop):
        fields = lines[i].split()
        fields[1] = str(int(lines[-1].split()[1]) + 10 + k)
        moved.append(" ".join(fields))
    return [line for i, line in enumerate(lines) if i not in drop] + moved


def move_ready(cycle, to):
    """s_axis_cand_tready seen high again at another edge."""
    def change(lines):
        return [("T %d 1" % to) if line == "T %d 1" % cycle else line for line in lines]
    return change


def taken_late_as_future(late):
    """The late candidate taken once the gap is surely seen, yet dropped with FUTURE."""
    taken = late["tlast"] + 90

    def change(lines):
        out = []
        for line in lines:
            fields = line.split()
            if fields[0] == "C" and int(fields[1]) == late["accepted"]:
                out.append("C %d %s" % (taken, fields[2]))
            elif line == "T %d 0" % (late["accepted"] + 1):
                out.append("T %d 0" % (taken + 1))
            elif line == "T %d 1" % late["ready"]:
                out.append("T %d 1" % (taken + 10))
            else:
                out.append(line)
        return sorted(out, key=lambda line: int(line.split()[1]))

    def future(lines):
        drop = record_lines(lines, late["tag"])[0]
        mask = 0xF << 38
        return rewrite_word(lines, drop[1], lambda w: (w & ~mask) | (m.DROP_FUTURE << 38))
    return change, future


def late_faults(late):
    return [
        ("tready back at the fourth edge, no wait", "cand_log.txt",
         move_ready(late["ready"], late["accepted"] + 4), "could not be admitted"),
        ("tready back before the gap could be seen", "cand_log.txt",
         move_ready(late["ready"], late["tlast"] - 5), "could not be admitted"),
        ("waiting candidate checked before its acceptance", ("cand_log.txt", "rec_log.txt"),
         taken_late_as_future(late), "drop FUTURE"),
        ("tready high two cycles after an acceptance", "cand_log.txt",
         move_ready(late["ready"], late["accepted"] + 2), "tready high again"),
    ]


def faults(run):
    first = run.reads_of[1]
    second = run.reads_of[2]
    overlapped = run.reads_of[12]
    return [
        ("F of a clean subband", "rec_log.txt", fault_fluence),
        ("RACE cleared on a lapped subband", "rec_log.txt", fault_race_cleared),
        ("duplicate record", "rec_log.txt", fault_duplicate),
        ("missing record", "rec_log.txt", fault_missing),
        ("vector missing before a later record", "rec_log.txt", fault_vector_missing),
        ("wrong epoch", "rec_log.txt", fault_epoch),
        ("P of a clean linear subband", "rec_log.txt", fault_p_word),
        ("delay mode bit cleared on a linear result", "rec_log.txt", fault_mode_cleared),
        ("delay mode bit set in a drop", "rec_log.txt", fault_mode_in_drop),
        ("extra row of a linear span not read", "dram_log.txt", extra_row_unread(run)),
        ("extra row read by a nearest job", "dram_log.txt", extra_row_read(run)),
        ("impossible drop reason", "rec_log.txt", fault_reason),
        ("lost row", "dram_log.txt", fault_lost_row),
        ("33 read bursts outstanding", "dram_log.txt", extra_reads(33, run.abandoned_reads)),
        ("record of a job abandoned by a reset", "rec_log.txt", fault_after_reset),
        ("read bursts of a job swapped", "dram_log.txt", swap_issue(first[0], first[0] + 1)),
        ("read burst issued for the next job", "dram_log.txt",
         swap_issue(first[1] - 1, second[0])),
        ("overlapping jobs' bursts interleaved", "dram_log.txt",
         swap_issue(overlapped[1] - 1, overlapped[1])),
        ("read burst issued before the job is ready", "dram_log.txt", issue_before_ready(run)),
        ("dispatch counter one high", "apb_log.txt", counter_off(m.CNT_DISPATCH)),
        ("GAP counter one high", "apb_log.txt", counter_off(m.CNT_GAP)),
        ("irq pulse with no cause enabled", "irq_log.txt", irq_pulse),
        ("TABLE cleared on a clipped subband", "rec_log.txt", fault_table_cleared),
        ("TABLE cleared on a clipped RACE subband", "rec_log.txt", fault_table_on_race),
        ("TABLE cleared on a clipped token", "rec_log.txt", token_table(3, False)),
        ("TABLE set on an unclipped token", "rec_log.txt", token_table(0, True)),
        ("TABLE cleared on a clipped token without vectors", ("apb_log.txt", "rec_log.txt"),
         (vectors_off_late(run), token_result_cleared)),
        ("F of a clipped subband with its delays unclipped", "rec_log.txt",
         unclipped_fluence(run)),
        ("gap range counted before its row's tlast", "apb_log.txt",
         counter_at(run.read_ranges, m.CNT_INVALID_RANGE, 1)),
        ("long packet's range counted only from its tlast", "apb_log.txt",
         counter_at(run.read_long, m.CNT_INVALID_RANGE, -1)),
        ("reads of a job dropped from the queue", "dram_log.txt", read_twice(run)),
        ("row refused before a bump with a place free", "dram_log.txt", held_row_freed(run)),
        ("F of a tail subband with W = on", "rec_log.txt", untailed_fluence(run)),
        ("DM fit of tau without the half tails", "rec_log.txt", untailed_dm(run)),
        ("SCALE above 1.0 accepted", "apb_log.txt", scale_accepted(run)),
        ("switch refused after its target's last retirement", "apb_log.txt", late_switch(run)),
    ] + arrival_faults(run)


# faults whose report must name what was planted, not a side effect
REPORTS = {"overlapping jobs' bursts interleaved": "not the next burst of any job",
           "read burst issued before the job is ready": "not the next burst of any job",
           "reads of a job dropped from the queue": "not the next burst of any job",
           "row refused before a bump with a place free": "spectrum lost",
           "TABLE cleared on a clipped subband": "TABLE clear",
           "TABLE cleared on a clipped RACE subband": "TABLE clear",
           "TABLE cleared on a clipped token": "TABLE clear",
           "TABLE set on an unclipped token": "TABLE set",
           "TABLE cleared on a clipped token without vectors": "expected GAP TABLE",
           "gap range counted before its row's tlast": "COUNTER[1]",
           "long packet's range counted only from its tlast": "COUNTER[1]",
           "T of a clean subband one high": "T",
           "ARRIVAL cleared on a cut subband": "flags 00",
           "ARRIVAL set on a RACE subband": "ARRIVAL on a subband that is not measured",
           "tau three LSBs high": "tau",
           "err_tau three LSBs high": "err_tau",
           "tau on a NEG subband": "expected 0 and 0",
           "DM offset off by 3% of its error": "DM offset ",
           "arrival offset off by 3% of its error": "arrival offset ",
           "DM offset error 3% high": "DM offset error",
           "arrival offset error 3% high": "arrival offset error",
           "DM chi-square 3% high": "DM chi-square",
           "DM count one high": "DM subband count",
           "DM_SINGULAR set on a DM fit": "DM_SINGULAR 1, expected 0",
           "DM_SINGULAR cleared on a singular DM fit": "DM_SINGULAR 0, expected 1",
           "DM offset in a DM_SINGULAR result": "DM_SINGULAR result with DM fields",
           "DM offset in a nearest-mode result": "nearest-mode result with DM fields",
           "DM_SINGULAR in a nearest-mode result": "nearest-mode result with DM fields",
           "F of a tail subband with W = on": "reference model F",
           "DM fit of tau without the half tails": "DM fit",
           "SCALE above 1.0 accepted": "must be refused",
           "switch refused after its target's last retirement": "refused at edge"}


def scoreboard(case_dir):
    done = subprocess.run([sys.executable, os.path.join(HERE, "traffic_check.py"), case_dir],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return done.returncode, done.stdout


def main():
    failures = 0
    with tempfile.TemporaryDirectory() as work:
        base = os.path.join(work, "base")
        run = Emulator(base)
        run.run()
        code, text = scoreboard(base)
        if not run.overlap:
            failures += 1
            print("Error: the reads of the two overlapping jobs do not overlap")
        untailed = run.untailed.get(16, {})
        if len(untailed) < 2 or untailed.get("dm") == ta.pack_dm(run.dm_fits[16],
                                                                 m.DELAY_LINEAR):
            failures += 1
            print("Error: the job with a tail has no tail subband, or a DM fit the half tails "
                  "do not move")
        if code or "TEST PASSED" not in text:
            failures += 1
            print("Error: the clean run fails the scoreboard:")
            print("\n".join("    " + line for line in text.splitlines()[:30]))

        # the same run with the refused row in the new generation
        other = os.path.join(work, "refused_new")
        Emulator(other, refused_new=True).run()
        code, text = scoreboard(other)
        if code or "TEST PASSED" not in text:
            failures += 1
            print("Error: the run with a refused row in the new generation fails the scoreboard:")
            print("\n".join("    " + line for line in text.splitlines()[:30]))
        else:
            print("%-40s %s" % ("refused row in the new generation", "passed as it should"))

        # a candidate whose checks waited until a short packet had brought its rows within the ring
        late = os.path.join(work, "late_intake")
        late_run = Emulator(late, late_intake=True)
        late_run.run()
        code, text = scoreboard(late)
        if code or "TEST PASSED" not in text or "FIGURE intake_late_outcomes 1" not in text:
            failures += 1
            print("Error: the run with a late intake check fails the scoreboard or is not counted:")
            print("\n".join("    " + line for line in text.splitlines()[:30]))
        else:
            print("%-40s %s" % ("intake checked after a wait", "passed as it should"))
        for name, path, change, want in late_faults(late_run.late):
            case = os.path.join(work, name.replace(" ", "_"))
            shutil.copytree(late, case)
            if isinstance(path, tuple):
                for one_path, one_change in zip(path, change):
                    edit(os.path.join(case, one_path), one_change)
            else:
                edit(os.path.join(case, path), change)
            code, text = scoreboard(case)
            first = next((line for line in text.splitlines() if line.startswith("Error:")), "")
            if code == 0 or want not in text:
                failures += 1
                print("Error: %s: expected a report of %r, got %s" % (name, want,
                                                                       first or "a pass"))
            else:
                print("%-40s %s" % (name, first[7:]))

        legal = [("32 read bursts outstanding at the end", "dram_log.txt",
                  extra_reads(32, run.abandoned_reads)),
                 ("vector of the last result cut by the reset", "rec_log.txt", vector_cut),
                 ("DM offset off by 1% of its error", "rec_log.txt",
                  dm_share(11, 5, 0.01, "error")),
                 ("no vectors", ("apb_log.txt", "rec_log.txt"), (vectors_off_late(run),
                                                                no_vectors)),
                 ("reads returning 40 cycles before a bump that drops a queued job on their rows",
                  "dram_log.txt", reads_before_bump(run))]
        checks = faults(run) + legal
        for name, path, change in checks:
            case = os.path.join(work, name.replace(" ", "_"))
            shutil.copytree(base, case)
            if isinstance(path, tuple):
                for one_path, one_change in zip(path, change):
                    edit(os.path.join(case, one_path), one_change)
            else:
                edit(os.path.join(case, path), change)
            code, text = scoreboard(case)
            caught = code != 0 and "Error:" in text
            want = name not in [legal_name for legal_name, _, _ in legal]
            first = next((line for line in text.splitlines() if line.startswith("Error:")), "")
            if caught != want:
                failures += 1
                print("Error: %s: scoreboard %s" % (name, "passed" if not caught else
                                                   "failed: " + first))
            elif caught and REPORTS.get(name, "") not in text:
                failures += 1
                print("Error: %s: caught, but not reported as %r: %s" % (name, REPORTS[name],
                                                                          first))
            else:
                print("%-40s %s" % (name, first[7:] if caught else "passed as it should"))
    if failures:
        print("Error: %d self-test checks failed" % failures)
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
