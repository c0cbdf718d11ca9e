"""Check of the interrupt line against the causes seen in the logs."""

import bisect

import hvf_model as m
from traffic_config import RETIRE_LAG
from traffic_ring import SETTLE, NEVER

# cycles from an APB write that clears a cause or an enable to irq going low
CLEAR_LAG = 4


class Timeline:
    def __init__(self, changes, initial=0):
        self.cycles = [c for c, _ in changes]
        self.values = [v for _, v in changes]
        self.initial = initial

    def at(self, cycle):
        k = bisect.bisect_right(self.cycles, cycle) - 1
        return self.values[k] if k >= 0 else self.initial

    def steady(self, lo, hi):
        """The value held over the whole of [lo, hi], or None if it changed."""
        value = self.at(lo)
        k = bisect.bisect_right(self.cycles, lo)
        j = bisect.bisect_right(self.cycles, hi)
        return value if all(v == value for v in self.values[k:j]) else None


def within(times, lo, hi):
    k = bisect.bisect_left(times, lo)
    return k < len(times) and times[k] <= hi


class IrqCheck:
    def __init__(self, board, era, config, ring, jobs):
        self.board = board
        self.report = board.report
        logs = board.logs
        self.start = logs.eras.starts[era]
        limit = logs.eras.limit(era)
        self.end = min(limit if limit is not None else NEVER, logs.end)
        self.config = config
        self.ring = ring
        self.jobs = jobs
        changes = [(c, v) for _, c, v in logs.irq if self.start <= c < self.end]
        self.level = Timeline(changes, 0)
        self.changes = changes

        writes = [e for e in config.apb_writes if not e[5]]
        self.enable = Timeline([(e[1], e[3] & 7) for e in writes
                                if e[2] == m.REG_IRQ_ENABLE], 0)
        self.enable_writes = sorted(e[1] for e in writes if e[2] == m.REG_IRQ_ENABLE)
        self.clears = {bit: sorted(e[1] for e in writes if e[2] == m.REG_IRQ_STATUS
                                   and e[3] & bit)
                       for bit in (m.IRQ_RECORDS, m.IRQ_ERROR, m.IRQ_SWITCH_DONE)}
        self.status_writes = sorted(e[1] for e in writes if e[2] == m.REG_IRQ_STATUS)

        errors = list(config.apb_errors) + [s.cycle for s in config.refused_switches]
        # a read error counts at the last beat of its burst
        failed = set()
        for entry in logs.dram:
            if entry[0] == "B" and entry[3] and self.start <= entry[1] < self.end:
                errors.append(entry[1])
            elif entry[0] == "R" and self.start <= entry[1] < self.end:
                _, cycle, rid, _, resp, last, _ = entry
                if resp:
                    failed.add(rid)
                if last and rid in failed:
                    failed.discard(rid)
                    errors.append(cycle)
        self.errors = sorted(errors)
        self.retired = sorted(c + RETIRE_LAG for _, c, _, last in logs.rec
                              if last and self.start <= c < self.end)
        self.done = []
        for switch in config.switches:
            held = [j for j in jobs if switch.old_bank is not None and j.bank == switch.old_bank
                    and j.epoch == switch.old_epoch]
            ends = [j.record.retire if j.record else NEVER for j in held]
            self.done.append((switch.effect, max(ends + [switch.cycle]) + 8))

    def run(self):
        self.check_falls()
        self.check_rises()
        for cycle in self.errors:
            self.must_rise(m.IRQ_ERROR, cycle, cycle + SETTLE, "error response or refusal")
        for effect, bound in self.done:
            if bound != NEVER:
                self.must_rise(m.IRQ_SWITCH_DONE, effect, bound + 2, "switch completion")

    def check_falls(self):
        for cycle, value in self.changes:
            if value or cycle == self.start:
                continue
            if within(self.status_writes, cycle - CLEAR_LAG, cycle) or within(
                    self.enable_writes, cycle - CLEAR_LAG, cycle):
                continue
            self.report.error("irq fell at cycle %d with no write of IRQ_STATUS or IRQ_ENABLE "
                              "in the %d cycles before" % (cycle, CLEAR_LAG))

    def cause_seen(self, bit, cycle):
        clears = self.clears[bit]
        k = bisect.bisect_right(clears, cycle) - 1
        since = clears[k] - 2 if k >= 0 else self.start
        if bit == m.IRQ_RECORDS:
            return within(self.retired, since, cycle)
        if bit == m.IRQ_ERROR:
            return within(self.errors, since, cycle)
        return any(effect <= cycle and bound >= since for effect, bound in self.done)

    def check_rises(self):
        for cycle, value in self.changes:
            if not value:
                continue
            if within(self.enable_writes, cycle - CLEAR_LAG, cycle):
                continue
            enabled = self.enable.at(cycle)
            if any(enabled & bit and self.cause_seen(bit, cycle)
                   for bit in (m.IRQ_RECORDS, m.IRQ_ERROR, m.IRQ_SWITCH_DONE)):
                continue
            self.report.error("irq rose at cycle %d with no enabled cause (IRQ_ENABLE %x) since "
                              "its last clear" % (cycle, enabled))

    def must_rise(self, bit, cycle, by, what):
        if by >= self.end or self.enable.steady(cycle, by) is None:
            return
        if not self.enable.at(cycle) & bit or within(self.clears[bit], cycle - 2, by):
            return
        if not self.level.at(by):
            self.report.error("irq low at cycle %d after the %s at cycle %d with its cause "
                              "enabled and not cleared" % (by, what, cycle))
