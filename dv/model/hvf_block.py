"""Block-level state of the reference model: registers, banks, ring,
admission, queue and jobs, driven in script order.

The testbench does not time its stimulus to the cycle, so the model keeps
bounds. Packets released to the spectrometer are applied at once and every
ring state is kept in a timeline; a barrier (ingest settled, candidates
accepted, records received) fixes which states an event may have seen.
Checks are evaluated at both ends of that interval. Where the two ends
disagree the expectation holds both outcomes, and where that would make a
test meaningless the model raises ScenarioError so the scenario is fixed.
"""

import numpy as np

import hvf_model as m


class ScenarioError(Exception):
    pass


class Counter:
    """A counter known to lie in [lo, hi]."""

    def __init__(self):
        self.lo = 0
        self.hi = 0

    def add(self, n=1, certain=True):
        self.hi += n
        if certain:
            self.lo += n

    def clear(self):
        self.lo = 0
        self.hi = 0


class Variant:
    """One way a candidate may have been taken in: the bank it latched."""

    def __init__(self, bank_index, epoch, tables, reason, first, last, big_d, gen):
        self.bank_index = bank_index
        self.epoch = epoch
        self.tables = tables
        self.reason = reason
        self.first = first
        self.last = last
        self.big_d = big_d
        self.gen = gen


class Job:
    def __init__(self, cand, era):
        self.cand = cand
        self.era = era
        self.variants = []
        self.lo_index = 0  # timeline index known to precede its intake
        self.vector = None
        self.done = False
        self.waited = 0  # cycles surely spent in the queue
        self.vector_free = False
        self.timeout_drop = False
        self.hold = None
        # reads seen stopped part way, and the state after which they may move
        self.stalled = False
        self.resumed = None


class Pending:
    """A candidate released to the source and not yet resolved."""

    def __init__(self, cand, lo_index, configs):
        self.cand = cand
        self.lo_index = lo_index
        self.configs = configs
        self.waited = 0
        self.vector_free = False


class ReadHold:
    """Subbands of one beam whose read data the memory keeps back."""

    def __init__(self, beam, subbands, rows=None):
        self.beam = beam
        self.subbands = set(subbands)
        # when set, only these rows of the subbands are held, one burst each
        self.rows = None if rows is None else set(rows)
        self.seen = None  # every held burst issued, no other read open
        self.released = None


class Block:
    def __init__(self, build, margin_default=16):
        self.build = build
        self.banks = [m.Bank(build), m.Bank(build)]
        self.era = 0
        self.expect = {}
        self.apb_expect = []
        self.reset_state()

    # reset

    def reset_state(self):
        self.ctrl = 0
        self.ring_base = 0
        self.beam_stride = 0
        self.ring_depth = 32768
        self.margin = 16
        self.age_tick = 0
        self.timeout = 0xFFFFFFFF
        self.irq_enable = 0
        self.irq_count = 1
        self.irq_time = 0
        self.active = None
        self.active_field = 1
        self.next_epoch = 1
        self.layout = None
        self.geometry_written = False
        self.switch_seen = False
        for bank in self.banks:
            bank.written = False
            bank.epoch = 0
            bank.clear_parameters()
        self.counters = [Counter() for _ in range(m.COUNTERS)]
        self.ring = m.RingState()
        self.timeline = [self.ring.copy()]
        self.settled = 0
        self.rows = [dict() for _ in range(m.BEAMS)]
        self.contested = set()
        self.pending = []
        self.queue = []  # admitted jobs whose record is not yet covered
        self.unresolved = []  # resolved jobs waiting for a record barrier
        self.covered_all = True
        self.read_errors = set()
        self.bump_window = {}
        self.wait_since = 0
        # records cannot retire while the sink is held
        self.sink_blocked = False
        # IRQ_STATUS.ERROR: False, True, or None once an error response may set it
        self.irq_error = False
        self.read_hold = None
        self.read_count = None

    def reset(self):
        """A reset in mid-traffic: every outstanding candidate may or may
        not get its record, and nothing about it is tracked further."""
        self.resolve_pending()
        for job in self.unresolved + self.queue:
            self.process_job(job, optional=True)
        self.era += 1
        self.reset_state()

    # helpers

    def index(self):
        return len(self.timeline) - 1

    def state(self, i):
        return self.timeline[i]

    def enabled(self):
        return bool(self.ctrl & m.CTRL_ENABLE)

    def ingest_enabled(self):
        return bool(self.ctrl & m.CTRL_INGEST_EN)

    def vector_enabled(self):
        return bool(self.ctrl & m.CTRL_VECTOR_EN)

    def admission_config(self):
        bank = self.banks[self.active] if self.active is not None else None
        return {
            "enabled": self.enabled(),
            "bank_index": self.active,
            "epoch": bank.epoch if bank else 0,
            "tables": bank.tables() if bank else None,
            "depth": self.ring_depth,
            "margin": self.margin,
        }

    def config_changed(self):
        """Candidates in flight may have seen the configuration before or after."""
        config = self.admission_config()
        for p in self.pending:
            p.configs.append(config)

    # APB

    def bank_refs(self, index):
        """(certain, possible) references held on a bank."""
        certain = 0
        possible = 0
        now = self.index()
        for job in self.queue + self.unresolved:
            banks = {v.bank_index for v in job.variants if v.bank_index is not None}
            if index in banks:
                possible += 1
                waiting = job in self.queue and not job.done and not self.ready_any(job, now)
                if len(banks) == 1 and (waiting or getattr(job, "held", False)):
                    certain += 1
        for p in self.pending:
            if any(c["bank_index"] == index for c in p.configs):
                possible += 1
        return certain, possible

    def bank_free(self, index, what):
        certain, possible = self.bank_refs(index)
        if possible == 0:
            return True
        if certain > 0:
            return False
        raise ScenarioError("%s depends on whether bank %d still has references" % (what, index))

    def apb_write(self, addr, data, strobe=0xF):
        """Apply a write; return the expected pslverr."""
        err = self._apb_write(addr, data, strobe)
        if err:
            self.counters[m.CNT_APB_REFUSED].add()
            self.set_irq_error(True)
        self.apb_expect.append({"op": "w", "addr": addr, "err": int(err)})
        return err

    def _apb_write(self, addr, data, strobe):
        data &= 0xFFFFFFFF
        if strobe != 0xF:
            return True
        bank_index = self.bank_of(addr)
        if bank_index is not None:
            return self.table_access(bank_index, addr, data)
        aw = self.build.addr_width
        geometry = (m.REG_RING_BASE_LO, m.REG_RING_BASE_HI, m.REG_BEAM_STRIDE_LO,
                    m.REG_BEAM_STRIDE_HI, m.REG_RING_DEPTH)
        if addr in geometry:
            if self.ingest_enabled():
                return True
            if addr == m.REG_RING_DEPTH:
                depth = data & 0xFFFF if data < 0x10000 else data
                if data % 8 or not 8 <= data <= 32768:
                    return True
                self.ring_depth = depth
            elif addr == m.REG_RING_BASE_LO:
                self.ring_base = (self.ring_base & ~0xFFFFFFFF) | (data & 0xFFFFFF00)
            elif addr == m.REG_RING_BASE_HI:
                self.ring_base = (self.ring_base & 0xFFFFFFFF) | ((data & ((1 << (aw - 32)) - 1)) << 32)
            elif addr == m.REG_BEAM_STRIDE_LO:
                self.beam_stride = (self.beam_stride & ~0xFFFFFFFF) | (data & 0xFFFFFF00)
            else:
                self.beam_stride = (self.beam_stride & 0xFFFFFFFF) | ((data & ((1 << (aw - 32)) - 1)) << 32)
            self.geometry_written = True
            return False
        if addr == m.REG_CTRL:
            old = self.ctrl
            self.ctrl = data & 0x7
            if (old ^ self.ctrl) & m.CTRL_VECTOR_EN:
                for job in self.queue + self.unresolved:
                    job.vector_free = True
                for p in self.pending:
                    p.vector_free = True
            if (old ^ self.ctrl) & m.CTRL_ENABLE:
                self.config_changed()
            if not old & m.CTRL_INGEST_EN and self.ctrl & m.CTRL_INGEST_EN and self.geometry_written:
                self.geometry_written = False
                if self.layout is not None:
                    self.bump(self.layout_from(self.banks[self.active]))
            return False
        if addr == m.REG_SWITCH:
            if data & 1:
                self.switch()
            return False
        if addr == m.REG_MARGIN:
            self.margin = data & 0xFFFF
            self.config_changed()
            return False
        if addr == m.REG_AGE_TICK:
            self.age_tick = data
            return False
        if addr == m.REG_TIMEOUT:
            self.timeout = data
            return False
        if addr == m.REG_IRQ_STATUS:
            if data & m.IRQ_ERROR:
                self.set_irq_error(False)
            return False
        if addr == m.REG_IRQ_ENABLE:
            self.irq_enable = data & 0x7
            return False
        if addr == m.REG_IRQ_COUNT:
            self.irq_count = data & 0xFFFF
            return False
        if addr == m.REG_IRQ_TIME:
            self.irq_time = data
            return False
        if addr == m.REG_COUNTER_CLEAR:
            if data & 1:
                for c in self.counters:
                    c.clear()
            return False
        # read-only or undefined
        return True

    def bank_of(self, addr):
        if 0x20000 <= addr < 0x30000:
            return 0
        if 0x30000 <= addr < 0x40000:
            return 1
        return None

    def table_access(self, index, addr, data=None):
        bank = self.banks[index]
        decoded = bank.decode(addr - m.BANK_BASE[index])
        if decoded is None:
            return True
        if self.active == index:
            return True
        if not self.bank_free(index, "access to bank %d" % index):
            return True
        if data is not None and bank.refuses(decoded[0], data):
            return True
        if data is not None:
            bank.write(decoded[0], decoded[1], data)
            bank.written = True
        return False

    def apb_read(self, addr):
        """Return the expectation of a read: (err, value, mask, lo, hi)."""
        bank_index = self.bank_of(addr)
        full = 0xFFFFFFFF
        if bank_index is not None:
            err = self.table_access(bank_index, addr)
            if err:
                self.counters[m.CNT_APB_REFUSED].add()
                self.set_irq_error(True)
                return {"err": 1, "value": 0, "mask": 0}
            bank = self.banks[bank_index]
            kind, i = bank.decode(addr - m.BANK_BASE[bank_index])
            return {"err": 0, "value": bank.read(kind, i), "mask": full}
        aw = self.build.addr_width
        hi_mask = (1 << (aw - 32)) - 1
        if addr == m.REG_ID:
            return {"err": 0, "value": m.ID_VALUE, "mask": full}
        if addr == m.REG_BUILD:
            b = self.build
            return {"err": 0, "value": b.channels | (b.subbands << 16) | (aw << 24), "mask": full}
        if addr == m.REG_BUILD2:
            return {"err": 0, "value": self.build.max_window, "mask": 0xFFFF}
        if addr == m.REG_CTRL:
            return {"err": 0, "value": self.ctrl, "mask": 0x7}
        if addr == m.REG_STATUS:
            value = (int(self.active is not None) | (self.active_field << 1)
                     | ((self.banks[self.active].epoch if self.active is not None else 0) << 8)
                     | (int(self.banks[0].written) << 16) | (int(self.banks[1].written) << 17))
            return {"err": 0, "value": value, "mask": 0x3FF03}
        if addr == m.REG_BANK_REFS:
            known = [self.bank_refs(i) for i in (0, 1)]
            if all(possible == 0 for _, possible in known):
                return {"err": 0, "value": 0, "mask": full}
            return {"err": 0, "value": 0, "mask": 0}
        if addr == m.REG_RING_BASE_LO:
            return {"err": 0, "value": self.ring_base & 0xFFFFFF00, "mask": full}
        if addr == m.REG_RING_BASE_HI:
            return {"err": 0, "value": (self.ring_base >> 32) & hi_mask, "mask": hi_mask}
        if addr == m.REG_BEAM_STRIDE_LO:
            return {"err": 0, "value": self.beam_stride & 0xFFFFFF00, "mask": full}
        if addr == m.REG_BEAM_STRIDE_HI:
            return {"err": 0, "value": (self.beam_stride >> 32) & hi_mask, "mask": hi_mask}
        if addr == m.REG_RING_DEPTH:
            return {"err": 0, "value": self.ring_depth, "mask": 0xFFFF}
        if addr == m.REG_MARGIN:
            return {"err": 0, "value": self.margin, "mask": 0xFFFF}
        if addr == m.REG_AGE_TICK:
            return {"err": 0, "value": self.age_tick, "mask": full}
        if addr == m.REG_TIMEOUT:
            return {"err": 0, "value": self.timeout, "mask": full}
        if addr == m.REG_IRQ_STATUS:
            if self.irq_error is None:
                return {"err": 0, "value": 0, "mask": 0}
            return {"err": 0, "value": m.IRQ_ERROR if self.irq_error else 0, "mask": m.IRQ_ERROR}
        if addr == m.REG_IRQ_ENABLE:
            return {"err": 0, "value": self.irq_enable, "mask": 0x7}
        if addr == m.REG_IRQ_COUNT:
            return {"err": 0, "value": self.irq_count, "mask": 0xFFFF}
        if addr == m.REG_IRQ_TIME:
            return {"err": 0, "value": self.irq_time, "mask": full}
        if m.REG_COUNTER0 <= addr < m.REG_COUNTER0 + 4 * m.COUNTERS and not addr & 3:
            c = self.counters[(addr - m.REG_COUNTER0) >> 2]
            return {"err": 0, "value": c.lo, "mask": full, "lo": c.lo, "hi": c.hi}
        self.counters[m.CNT_APB_REFUSED].add()
        self.set_irq_error(True)
        return {"err": 1, "value": 0, "mask": 0}

    def set_irq_error(self, value):
        if self.irq_error is not None:
            self.irq_error = value

    def hold_sink(self, blocked):
        self.sink_blocked = blocked
        for job in self.queue + self.unresolved:
            job.held = blocked
        for p in self.pending:
            p.held = blocked

    def expect_read(self, addr):
        exp = self.apb_read(addr)
        exp.update({"op": "r", "addr": addr})
        self.apb_expect.append(exp)
        return exp

    # epochs and layout

    def layout_from(self, bank):
        return m.Layout(self.ring_base, self.beam_stride, self.ring_depth,
                        bank.channels, bank.subbands, bank.sb_channels)

    def switch(self):
        target = 0 if self.active is None else 1 - self.active
        bank = self.banks[target]
        if not bank.written or not bank.consistent() or not self.bank_free(target, "switch"):
            self.counters[m.CNT_SWITCH_REFUSED].add()
            self.set_irq_error(True)
            return False
        old = self.active
        self.active = target
        self.active_field = target
        bank.epoch = self.next_epoch
        self.next_epoch = 1 if self.next_epoch == 255 else self.next_epoch + 1
        self.counters[m.CNT_SWITCH_DONE].add(1, certain=old is None)
        new_layout = self.layout_from(bank)
        if self.layout is None or new_layout.key() != self.layout.key():
            self.bump(new_layout)
        self.config_changed()
        return True

    def bump(self, layout):
        if self.pending:
            raise ScenarioError("generation bump while candidates are in flight")
        settled = self.state(self.settled)
        for beam, ring in enumerate(self.ring.beams):
            # packets still in flight may land on either side of the bump
            if ring.started and settled.beams[beam].started:
                self.bump_window[beam] = (settled.beams[beam].expected, ring.expected, ring.gen)
            elif ring.started:
                self.bump_window[beam] = (ring.gen_start, ring.expected, ring.gen)
        self.layout = layout
        self.geometry_written = False
        self.counters[m.CNT_GEN_BUMP].add()
        for ring in self.ring.beams:
            ring.gen += 1
            ring.restart_point = None
            if ring.started:
                ring.gen_start = ring.expected
                ring.issued = ring.expected
                ring.committed = ring.expected
                ring.oldest = ring.expected
        self.ring.ranges = []
        self.push_state()
        # in-flight packets are taken as landing before the bump
        self.settled = self.index()

    def push_state(self):
        self.timeline.append(self.ring.copy())

    # ingest

    def packet(self, beam, seq, kind="good", data=None, ptype=0xA, write_error=False,
               contested=False):
        """Apply one spectrum packet.  kind: good, short, long, header_last.
        A contested packet is written or refused for lack of row-buffer
        space: it is kept as written, and every use of its row allows both."""
        layout = self.layout
        if (not self.ingest_enabled() or layout is None or ptype != 0xA or beam >= m.BEAMS
                or kind == "header_last"):
            self.counters[m.CNT_DISCARD].add()
            return "discard"
        ring = self.ring.beams[beam]
        if not ring.started:
            ring.start(seq)
        d = m.seq_diff(seq, ring.expected)
        depth = layout.depth
        gap = None
        if 0 <= d < depth:
            if d > 0:
                gap = ring.expected
            ring.restart_point = None
        elif ring.restart_point is not None and seq == ring.restart_point:
            self.restart(beam, seq)
        else:
            self.counters[m.CNT_PKT_SEQ].add()
            ring.restart_point = seq_next(seq) if ring.restart_point is None else None
            self.push_state()
            return "seq_drop"
        ring.expected = seq_next(seq)
        if kind in ("short", "long"):
            if kind == "short":
                self.counters[m.CNT_SHORT].add()
            else:
                self.counters[m.CNT_LONG].add()

            ring.issued = seq_next(seq)
            ring.raise_oldest(m.seq_add(ring.issued, -depth))

            # a gap and the invalid row right after it are one range
            self.ring.add_range(beam, seq if gap is None else gap, seq)
            self.counters[m.CNT_INVALID_RANGE].add()
            result = "invalid"
        elif write_error:
            # the row's range enters at its last write response, after the gap's, so the
            # two stay apart
            if gap is not None:
                self.ring.add_range(beam, gap, m.seq_add(seq, -1))
                self.counters[m.CNT_INVALID_RANGE].add()
            self.counters[m.CNT_WR_ERROR].add()
            self.irq_error = None
            ring.issued = seq_next(seq)
            ring.raise_oldest(m.seq_add(ring.issued, -depth))
            self.ring.add_range(beam, seq, seq)
            self.counters[m.CNT_INVALID_RANGE].add()
            result = "invalid"
        else:
            # a contested row after a gap is one range whether it is written or refused
            if gap is not None:
                self.ring.add_range(beam, gap, m.seq_add(seq, -1))
                self.counters[m.CNT_INVALID_RANGE].add()
            ring.issued = seq_next(seq)
            ring.raise_oldest(m.seq_add(ring.issued, -depth))
            self.rows[beam][(ring.gen, seq)] = data
            self.counters[m.CNT_ROW_OK].add(1, certain=not contested)
            if contested:
                self.contested.add((beam, ring.gen, seq))
                self.counters[m.CNT_NOBUF].add(1, certain=False)
                if gap is None:
                    self.counters[m.CNT_INVALID_RANGE].add(1, certain=False)
            result = "written"
        ring.committed = ring.expected
        self.ring.drop_dead_ranges()
        self.push_state()
        return result

    def restart(self, beam, seq):
        ring = self.ring.beams[beam]
        ring.gen += 1
        ring.expected = seq
        ring.issued = seq
        ring.committed = seq
        ring.oldest = seq
        ring.gen_start = seq
        ring.restart_point = None
        self.ring.retire_beam_ranges(beam)
        self.counters[m.CNT_RESTART].add()

    def ingest_settled(self):
        self.settled = self.index()

    # held reads

    def hold_reads(self, beam, subbands, rows=None):
        if self.read_hold is not None and self.read_hold.released is None:
            raise ScenarioError("a read hold is already set")
        if rows is not None and self.layout.sb_channels != m.BURST_BYTES:
            raise ScenarioError("a hold of single rows needs rows of one burst")
        self.read_hold = ReadHold(beam, subbands, rows)

    def only_job(self, beam):
        self.resolve_pending()
        jobs = [q for q in self.queue if not q.done and q.cand.beam == beam]
        if len(jobs) != 1:
            raise ScenarioError("a read hold or count needs exactly one job on beam %d" % beam)
        return jobs[0]

    def job_beats(self, job, subbands, only_rows=None):
        """Read beats of these subbands of a job that is certain to be dispatched."""
        now = self.index()
        counts = set()
        for v in job.variants:
            if v.reason != m.DROP_NONE:
                raise ScenarioError("tag %d may be dropped before its reads" % job.cand.tag)
            a = self.ready_index(job, v)
            if a is None:
                raise ScenarioError("tag %d is not ready" % job.cand.tag)
            if m.dispatch_check(job_view(job, v), self.state(now), self.margin):
                raise ScenarioError("tag %d may be dropped at dispatch" % job.cand.tag)
            bank = v.tables
            delays, _ = m.channel_delays(bank, job.cand.dm, v.big_d)
            spans = m.subband_spans(bank, job.cand, bank.window[job.cand.wcode], delays)
            beats = 0
            for j in sorted(subbands):
                lo, hi = spans[j]
                rows = [m.seq_add(job.cand.seq, off) for off in range(lo, hi + 1)]
                for state in (self.state(a), self.state(now)):
                    if any(not state.readable(job.cand.beam, r) for r in rows):
                        raise ScenarioError("subband %d of tag %d may not be read"
                                            % (j, job.cand.tag))
                if only_rows is not None:
                    rows = [r for r in rows if r in only_rows]
                beats += len(rows) * (bank.sb_channels // m.BEAT_BYTES)
            counts.add(beats)
        if len(counts) != 1:
            raise ScenarioError("the beats of tag %d depend on its bank" % job.cand.tag)
        return counts.pop()

    def reads_held(self):
        """The testbench waits until the one job of the held beam has issued
        every burst of the held subbands; return the beats it waits for."""
        hold = self.read_hold
        job = self.only_job(hold.beam)
        beats = self.job_beats(job, hold.subbands, hold.rows)
        hold.seen = self.index()
        job.hold = hold
        return beats

    def release_reads(self):
        # pointers not yet settled may reach the block after the release
        self.read_hold.released = self.settled

    def count_reads(self, beam):
        self.read_count = beam

    def read_stall(self):
        """The testbench waits until reads stop with part of the counted job
        returned; return the job's beats."""
        job = self.only_job(self.read_count)
        beats = self.job_beats(job, range(job.variants[0].tables.subbands))
        job.stalled = True
        return beats

    def reads_still(self):
        """No read has moved since the stall, so the rest of the job comes
        after the pointers settled so far."""
        job = self.only_job(self.read_count)
        job.resumed = self.settled

    # candidates

    def candidate(self, cand):
        """A candidate released to the source.  Resolved at the next barrier."""
        self.counters[m.CNT_CAND_IN].add()
        p = Pending(cand, self.settled, [self.admission_config()])
        p.held = self.sink_blocked
        self.pending.append(p)

    def resolve_pending(self):
        hi = self.index()
        for p in self.pending:
            self.resolve(p, hi)
        self.pending = []

    def resolve(self, p, hi):
        cand = p.cand
        if cand.tag in self.expect and self.expect[cand.tag]["era"] == self.era:
            raise ScenarioError("host tag %d used twice" % cand.tag)
        job = Job(cand, self.era)
        job.held = getattr(p, "held", False) or self.sink_blocked
        job.lo_index = p.lo_index
        # the source may take a few hundred cycles to hand it over
        job.waited = max(0, p.waited - 400)
        job.vector_free = p.vector_free
        outcomes = []
        seen = set()
        for config in p.configs:
            for index in (p.lo_index, hi):
                key = (id(config), index)
                if key in seen:
                    continue
                seen.add(key)
                state = self.state(index)
                reason, first, last, big_d = m.admission(
                    cand, config["enabled"], config["tables"], self.build, config["depth"],
                    config["margin"], state)
                gen = state.beams[cand.beam].gen if cand.beam < m.BEAMS else 0
                bank_index = config["bank_index"]
                epoch = config["epoch"]
                outcomes.append(Variant(bank_index, epoch, config["tables"], reason, first, last,
                                        big_d, gen))
        window = self.bump_window.get(cand.beam)
        for v in outcomes:
            if window and v.reason in (m.DROP_NONE, m.DROP_GENERATION) and window[0] != window[1]:
                lo, hi = window[:2]
                if m.older(v.first, hi) and not m.older(v.first, lo):
                    raise ScenarioError("tag %d starts in rows whose generation the bump leaves open"
                                        % cand.tag)
        # keep distinct outcomes
        variants = []
        for v in outcomes:
            if not any(same_variant(v, u) for u in variants):
                variants.append(v)
        job.variants = variants

        admitted = [v for v in variants if v.reason == m.DROP_NONE]
        dropped = [v for v in variants if v.reason != m.DROP_NONE]
        certain = not (admitted and dropped)
        if admitted:
            self.counters[m.CNT_ADMIT].add(1, certain=not dropped)
        if admitted:
            self.queue_decision(job, admitted, certain)
            admitted = [v for v in job.variants if v.reason == m.DROP_NONE]
        for v in job.variants:
            if v.reason != m.DROP_NONE:
                self.count_drop(v.reason, certain=len(job.variants) == 1)
        if not admitted:
            self.record_drops(job)
            job.done = True
            self.unresolved.append(job)
        else:
            self.queue.append(job)

    def queue_decision(self, job, admitted, certain):
        waiting = [q for q in self.queue if not q.done]
        if len(waiting) < m.QUEUE_ENTRIES - 1:
            return
        if self.age_tick:
            raise ScenarioError("queue full with aging on: eviction is not predictable")
        hi = self.index()
        not_ready = [q for q in waiting if not self.ready_any(q, hi)]
        if len(not_ready) != len(waiting) or len(waiting) < m.QUEUE_ENTRIES:
            if len(waiting) >= m.QUEUE_ENTRIES:
                raise ScenarioError("queue occupancy is not predictable")
            return
        snr = job.cand.snr
        victim = None
        for q in waiting:
            if victim is None or q.cand.snr <= victim.cand.snr:
                victim = q
        if victim.cand.snr < snr:
            victim.evicted = True
            victim.done = True
            self.queue.remove(victim)
            victim.variants = [drop_variant(v, m.DROP_EVICTED) for v in victim.variants]
            self.count_drop(m.DROP_EVICTED)
            self.record_drops(victim)
            self.unresolved.append(victim)
        else:
            for i, v in enumerate(job.variants):
                if v.reason == m.DROP_NONE:
                    job.variants[i] = drop_variant(v, m.DROP_QUEUE_FULL)
            self.counters[m.CNT_ADMIT].add(-1)

    def count_drop(self, reason, certain=True):
        self.counters[m.CNT_DROP].add(1, certain)
        self.counters[m.CNT_DROP_REASON0 + reason].add(1, certain)

    def ready_any(self, job, index):
        state = self.state(index)
        return any(v.reason == m.DROP_NONE and m.older(v.last, state.beams[job.cand.beam].committed)
                   for v in job.variants)

    # barriers

    def wait_cycles(self, n):
        for job in self.queue:
            job.waited += n
        for p in self.pending:
            p.waited += n

    def records_barrier(self):
        """Every accepted candidate has its record: resolve the queue."""
        self.resolve_pending()
        hi = self.index()
        for job in list(self.queue):
            if job.done:
                continue
            if not self.ready_any(job, hi):
                if job.waited >= self.timeout + 80:
                    job.variants = [drop_variant(v, m.DROP_TIMEOUT) for v in job.variants]
                    self.count_drop(m.DROP_TIMEOUT)
                    self.record_drops(job)
                    job.done = True
                    continue
                if self.timeout != 0xFFFFFFFF and not any(
                        self.dispatch_drop_certain(job, v, hi) for v in job.variants):
                    raise ScenarioError("tag %d waits for rows and its timeout is not yet due"
                                        % job.cand.tag)
                if not any(self.dispatch_drop_certain(job, v, hi) for v in job.variants):
                    raise ScenarioError("tag %d can never become ready" % job.cand.tag)
            self.process_job(job)
        for job in self.unresolved:
            if not job.done:
                self.process_job(job)
        self.queue = []
        self.unresolved = []

    def dispatch_drop_certain(self, job, variant, index):
        return m.dispatch_check(job_view(job, variant), self.state(index), self.margin) != 0

    # job processing

    def ready_index(self, job, variant):
        for i in range(job.lo_index, len(self.timeline)):
            if m.older(variant.last, self.timeline[i].beams[job.cand.beam].committed):
                return i
        return None

    def process_job(self, job, optional=False):
        """Turn a resolved job into its expected record alternatives."""
        alts = []
        for v in job.variants:
            if v.reason != m.DROP_NONE:
                alts.append(drop_alt(job, v, free_flags=False))
                continue
            a = self.ready_index(job, v)
            b = self.index()
            if a is None:
                # not ready: only a queue drop can end it
                view = job_view(job, v)
                reason = m.dispatch_check(view, self.state(b), self.margin)
                if reason:
                    alts.append(queue_drop(job, drop_variant(v, reason)))
                elif job.waited >= self.timeout + 80:
                    alts.append(queue_drop(job, drop_variant(v, m.DROP_TIMEOUT)))
                elif not optional:
                    raise ScenarioError("tag %d is never ready" % job.cand.tag)
                continue
            alts.extend(self.job_outcomes(job, v, a, b))
        if not alts and not optional:
            raise ScenarioError("tag %d has no outcome" % job.cand.tag)
        job.done = True
        self.count_outcomes(alts)
        self.count_queue_drops(alts)
        self.expect[job.cand.tag] = {
            "tag": job.cand.tag,
            "era": job.era,
            "optional": optional,
            "alts": alts,
        }

    def count_queue_drops(self, alts):
        """Drops decided in the queue or at dispatch count like intake drops."""
        late = [a for a in alts if a.get("queue")]
        if not late:
            return
        reasons = {a["reason"] for a in late}
        certain = len(late) == len(alts) and len(reasons) == 1
        self.counters[m.CNT_DROP].add(1, certain)
        for r in reasons:
            self.counters[m.CNT_DROP_REASON0 + r].add(1, certain)

    def count_outcomes(self, alts):
        kinds = {a["kind"] for a in alts}
        certain = len(kinds) == 1
        for flag, counter in ((m.FLAG_GAP, m.CNT_GAP), (m.FLAG_RACE, m.CNT_RACE)):
            low = []
            high = []
            for a in alts:
                if a["kind"] != "result":
                    low.append(0)
                    high.append(0)
                    continue
                low.append(sum(1 for sb in a["subbands"] if sb["flags"] & flag))
                high.append(sum(1 for sb in a["subbands"] if (sb["flags"] | sb["free_flags"]) & flag))
            self.counters[counter].lo += min(low)
            self.counters[counter].hi += max(high)
        if "result" in kinds:
            self.counters[m.CNT_RESULT].add(1, certain)
        dispatched = [a for a in alts if a["kind"] == "result" or a.get("dispatched")]
        if dispatched:
            self.counters[m.CNT_DISPATCH].add(1, len(dispatched) == len(alts))
        if kinds & {"drop_late"}:
            self.counters[m.CNT_DISPATCH].add(1, False)

    def record_drops(self, job):
        alts = [drop_alt(job, v, free_flags=False) for v in job.variants]
        self.expect[job.cand.tag] = {
            "tag": job.cand.tag,
            "era": job.era,
            "optional": False,
            "alts": alts,
        }

    def job_outcomes(self, job, v, a, b):
        """Outcomes of a job dispatched somewhere between states a and b."""
        view = job_view(job, v)
        if job.hold is not None:
            return self.held_outcomes(job, v, a, job.hold)
        if job.stalled:
            if job.resumed is None:
                raise ScenarioError("tag %d is never seen to stay stalled" % job.cand.tag)
            if self.state(job.resumed).beams[job.cand.beam].gen != v.gen:
                return [late_drop(job, v)]
        state_a = self.state(a)
        state_b = self.state(b)
        alts = []
        reason_a = m.dispatch_check(view, state_a, self.margin)
        if reason_a:
            return [queue_drop(job, drop_variant(v, reason_a))]
        reason_b = m.dispatch_check(view, state_b, self.margin)
        if reason_b:
            # dropped in the queue, at dispatch or, for GENERATION, later on
            alts.append(queue_drop(job, drop_variant(v, reason_b)))
        if reason_b == m.DROP_GENERATION and state_b.beams[job.cand.beam].gen != v.gen:
            # nothing read under the new generation can be trusted
            pass
        alts.append(self.result_alt(job, v, state_a, state_b))
        return alts

    def held_outcomes(self, job, v, a, hold):
        """A job whose held reads the testbench saw issued: it was dispatched
        by hold.seen, and its held bursts return after hold.released."""
        if hold.released is None:
            raise ScenarioError("the reads of tag %d are never released" % job.cand.tag)
        beam = job.cand.beam
        seen = self.state(hold.seen)
        released = self.state(hold.released)
        end = self.state(self.index())
        if seen.beams[beam].gen != v.gen:
            raise ScenarioError("the generation of tag %d changes before its reads are held"
                                % job.cand.tag)
        if released.beams[beam].gen != v.gen:
            # a held burst returns under a later generation, however many came between
            return [late_drop(job, v)]
        alts = [self.result_alt(job, v, self.state(a), seen, hold=(hold, released, end))]
        if end.beams[beam].gen != v.gen:
            alts.append(late_drop(job, v))
        return alts

    def result_alt(self, job, v, state_a, state_b, hold=None):
        bank = v.tables
        cand = job.cand
        window = bank.window[cand.wcode]
        layout = self.layout
        delays, clipped = m.channel_delays(bank, cand.dm, v.big_d)
        spans = m.subband_spans(bank, cand, window, delays)
        width = bank.sb_channels
        beam = cand.beam
        gen_b = state_b.beams[beam].gen
        subbands = []
        for j, (lo, hi) in enumerate(spans):
            rows = [m.seq_add(cand.seq, off) for off in range(lo, hi + 1)]
            gap_a = any(not state_a.readable(beam, r) for r in rows)
            gap_b = any(not state_b.readable(beam, r) for r in rows)
            ring_b = state_b.beams[beam]
            race_b = any(m.seq_diff(ring_b.issued, r) > layout.depth or m.older(r, ring_b.oldest)
                         or not m.older(r, ring_b.issued) for r in rows)
            if gap_a:
                # a token: F = Q = n = x = 0 with its read flags
                sb = m.SubbandResult()
                sb.tail = m.bank_tail(bank, window, j)
                sb.flags = m.FLAG_GAP
                sb.free_flags = m.FLAG_TABLE
                subbands.append(sb)
                continue
            def row_data(r, beam=beam, gen=v.gen):
                return self.rows[beam][(gen, r)]
            sb = m.integrate_subband(bank, beam, cand, window, delays, j, row_data)
            if clipped[j * width:(j + 1) * width].any():
                sb.flags |= m.FLAG_TABLE
            if any((beam, v.gen, r) in self.contested for r in rows):
                # a refused row makes the subband a token with GAP
                sb.free_flags |= m.FLAG_GAP
                sb.values_free = True
            rderr = self.read_error(layout, beam, j, rows, width, state_a)
            if rderr == "certain":
                sb.flags |= m.FLAG_RDERR
                sb.values_free = True
            elif rderr == "possible":
                sb.free_flags |= m.FLAG_RDERR
                sb.values_free = True
            held = []
            if hold is not None and j in hold[0].subbands:
                held = [r for r in rows if hold[0].rows is None or r in hold[0].rows]
            if held:
                # held bursts return between the release and the end of the test
                _, released, end = hold
                if any(raced(released.beams[beam], r, layout.depth) for r in held):
                    sb.flags |= m.FLAG_RACE
                    sb.values_free = True
                elif any(raced(end.beams[beam], r, layout.depth) for r in held):
                    sb.free_flags |= m.FLAG_RACE
                    sb.values_free = True
                others = [r for r in rows if r not in held]
                if any(raced(state_b.beams[beam], r, layout.depth) for r in others):
                    sb.free_flags |= m.FLAG_RACE
                    sb.values_free = True
                if gap_b or end.beams[beam].gen != v.gen:
                    sb.free_flags |= m.FLAG_GAP | m.FLAG_RACE
                    sb.values_free = True
            elif gap_b or race_b or gen_b != v.gen:
                sb.free_flags |= m.FLAG_GAP | m.FLAG_RACE
                sb.values_free = True
            sb.settle_neg()
            sb.settle_arrival(window.on + sb.tail, int(bank.edge[cand.wcode]),
                              m.delay_mode_of(bank))
            subbands.append(sb)
        vector = None if job.vector_free else self.vector_enabled()
        return {
            "kind": "result",
            "epoch": v.epoch,
            "bank": v.bank_index,
            "w0": m.record_word0(m.REC_RESULT, v.epoch, cand.wcode, cand.tag, cand.seq),
            "dm": cand.dm,
            "beam": cand.beam,
            "snr": cand.snr,
            "mode": bank.fit_mode,
            "delay_mode": m.delay_mode_of(bank),
            "det_thresh": bank.det_thresh,
            "on": window.on,
            "tail": window.tail,
            "n_off": window.n_off,
            "edge": int(bank.edge[cand.wcode]),
            "ref_delay": [int(r) for r in bank.ref_delay[:bank.subbands]],
            "vector": vector,
            "subbands": [sb.to_json() for sb in subbands],
        }

    def read_error(self, layout, beam, sb, rows, width, state):
        if not self.read_errors:
            return None
        beats = set()
        blocks = set()
        ring = state.beams[beam]
        for r in rows:
            slot = m.seq_diff(r, ring.gen_start) % layout.depth
            start = layout.address(beam, sb, slot)
            for o in range(0, width, m.BEAT_BYTES):
                beats.add(start + o)
                blocks.add((start + o) // m.BURST_BYTES)
        if beats & self.read_errors:
            return "certain"
        if any(a // m.BURST_BYTES in blocks for a in self.read_errors):
            return "possible"
        return None

    # end of test

    def dram_expect(self):
        """Rows of the current generation that must still sit in DRAM, as
        (beam, seq, slot, data, placement).  Where a bump left a beam's first
        new row open, every possible first row is a placement of its own."""
        out = []
        layout = self.layout
        if layout is None:
            return out
        for beam, ring in enumerate(self.ring.beams):
            if not ring.started:
                continue
            rows = {seq: data for (gen, seq), data in self.rows[beam].items()
                    if gen == ring.gen and self.ring.readable(beam, seq)
                    and (beam, gen, seq) not in self.contested}
            window = self.bump_window.get(beam)
            starts = [ring.gen_start]
            if window and window[0] != window[1] and window[1] == ring.gen_start:
                old_gen = window[2]
                starts = [m.seq_add(window[0], i) for i in range(m.seq_diff(window[1], window[0]) + 1)]
                for (gen, seq), data in self.rows[beam].items():
                    if (gen == old_gen and not m.older(seq, window[0]) and m.older(seq, window[1])
                            and not m.older(seq, m.seq_add(ring.issued, -layout.depth))):
                        rows.setdefault(seq, data)
            for placement, start in enumerate(starts):
                for seq, data in rows.items():
                    if m.older(seq, start):
                        continue
                    slot = m.seq_diff(seq, start) % layout.depth
                    out.append((beam, seq, slot, data, placement))
        return out


def seq_next(seq):
    return m.seq_add(seq, 1)


def raced(ring, row, depth):
    """The return check of a burst whose oldest row is row."""
    return m.seq_diff(ring.issued, row) > depth or m.older(row, ring.oldest)


class JobView:
    def __init__(self, cand, first, last, gen):
        self.cand = cand
        self.first = first
        self.last = last
        self.gen = gen


def job_view(job, variant):
    return JobView(job.cand, variant.first, variant.last, variant.gen)


def drop_variant(v, reason):
    return Variant(v.bank_index, v.epoch, v.tables, reason, v.first, v.last, v.big_d, v.gen)


def queue_drop(job, v):
    alt = drop_alt(job, v, free_flags=False)
    alt["queue"] = True
    alt["reason"] = v.reason
    return alt


def late_drop(job, v):
    """GENERATION found at a burst issue or return of a dispatched job."""
    alt = queue_drop(job, drop_variant(v, m.DROP_GENERATION))
    alt["dispatched"] = True
    return alt


def same_variant(a, b):
    return (a.bank_index == b.bank_index and a.epoch == b.epoch and a.reason == b.reason
            and a.first == b.first and a.last == b.last and a.gen == b.gen)


def drop_alt(job, v, free_flags):
    cand = job.cand
    epoch = v.epoch if v.bank_index is not None else 0
    return {
        "kind": "drop",
        "epoch": epoch,
        "w0": m.record_word0(m.REC_DROP, epoch, cand.wcode, cand.tag, cand.seq),
        "w1": m.record_word1(cand.dm, cand.beam, v.reason, 0, 0, cand.snr),
        "flags_free": free_flags,
    }
