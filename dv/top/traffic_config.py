"""Registers, banks, switches and generation bumps rebuilt from the APB log."""

import bisect

import hvf_model as m
import traffic_arrival as ta

STATUS_ACTIVE_VALID = 1 << 0
STATUS_ACTIVE_BANK = 1 << 1
STATUS_DRAINING = 1 << 2
STATUS_BUMP_BUSY = 1 << 3
NEVER = float("inf")
# a record retires its bank reference at the edge after the one that accepts its last word
RETIRE_LAG = 1
GEOMETRY = (m.REG_RING_BASE_LO, m.REG_RING_BASE_HI, m.REG_BEAM_STRIDE_LO, m.REG_BEAM_STRIDE_HI,
            m.REG_RING_DEPTH)


class Timeline:
    """A register value that changes at known cycles."""

    def __init__(self, value):
        self.cycles = [-1]
        self.values = [value]

    def set(self, cycle, value):
        self.cycles.append(cycle)
        self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def span(self, lo, hi):
        """Every value held at some cycle of [lo, hi]."""
        i = bisect.bisect_right(self.cycles, lo) - 1
        j = bisect.bisect_right(self.cycles, hi)
        return self.values[i:max(j, i + 1)]


class Switch:
    def __init__(self, cycle, target, epoch, old_bank, old_epoch):
        self.cycle = cycle
        # the switch takes effect one edge before pready is seen high
        self.effect = cycle - 1
        self.target = target
        self.epoch = epoch
        self.old_bank = old_bank
        self.old_epoch = old_epoch
        self.bump = False
        # refused although the target was written and consistent
        self.contested = False


class Bump:
    def __init__(self, cycle, layout, cause):
        self.cycle = cycle
        self.layout = layout
        self.cause = cause


class Access:
    def __init__(self, cycle, bank, write, addr, data, strobe, err):
        self.cycle = cycle
        self.bank = bank
        self.write = write
        self.addr = addr
        self.data = data
        self.strobe = strobe
        self.err = err


class Config:
    """One reset era of the register file."""

    def __init__(self, build, era, start, apb, record_epochs):
        self.build = build
        self.era = era
        self.start = start
        self.ctrl = Timeline(0)
        self.margin = Timeline(16)
        self.timeout = Timeline(0xFFFFFFFF)
        self.age_tick = Timeline(0)
        self.depth_register = Timeline(32768)
        self.banks = [m.Bank(build), m.Bank(build)]
        self.switches = []
        self.refused_switches = []
        self.bumps = []
        self.accesses = []
        self.status_reads = []
        self.apb_errors = []
        self.counter_reads = []
        self.counter_clears = []
        self.apb_writes = []
        self.epochs = {}
        self.active = Timeline((None, 0))
        self.notes = []
        self.replay(apb, record_epochs)

    def active_at(self, cycle):
        """(bank, epoch) that a candidate accepted at this edge latches."""
        return self.active.at(cycle)

    def tables(self, epoch):
        return self.epochs[epoch]["tables"] if epoch in self.epochs else None

    def layout_at(self, cycle):
        i = bisect.bisect_right([b.cycle for b in self.bumps], cycle) - 1
        return self.bumps[i].layout if i >= 0 else None

    def replay(self, apb, record_epochs):
        aw = self.build.addr_width
        hi_mask = (1 << (aw - 32)) - 1
        base = 0
        stride = 0
        depth = 32768
        ctrl = 0
        active = None
        next_epoch = 1
        layout = None
        geometry_written = False
        reads = [(i, e) for i, e in enumerate(apb) if e[0] == "R" and e[2] == m.REG_STATUS
                 and not e[4]]
        for position, entry in enumerate(apb):
            tag, cycle, addr = entry[0], entry[1], entry[2]
            bank_index = 0 if 0x20000 <= addr < 0x30000 else 1 if 0x30000 <= addr < 0x40000 else None
            if entry[-1]:
                self.apb_errors.append(cycle)
            if tag == "R":
                rdata, err = entry[3], entry[4]
                if bank_index is not None:
                    self.accesses.append(Access(cycle, bank_index, False, addr, rdata, 0xF, err))
                elif addr == m.REG_STATUS and not err:
                    self.status_reads.append((cycle, rdata))
                elif m.REG_COUNTER0 <= addr < m.REG_COUNTER0 + 4 * m.COUNTERS and not err:
                    self.counter_reads.append((cycle, (addr - m.REG_COUNTER0) >> 2, rdata))
                continue
            data, strobe, err = entry[3], entry[4], entry[5]
            self.apb_writes.append(entry)
            if bank_index is not None:
                self.accesses.append(Access(cycle, bank_index, True, addr, data, strobe, err))
                if not err:
                    bank = self.banks[bank_index]
                    offset = addr - m.BANK_BASE[bank_index]
                    decoded = bank.decode(offset)
                    arrival = ta.decode(self.build, offset)
                    if arrival is not None:
                        ta.write(bank, arrival[0], arrival[1], data)
                        bank.written = True
                        if decoded is None:
                            continue
                    if decoded is None:
                        self.notes.append("write to undefined bank address %05x at cycle %d "
                                          "completed without pslverr" % (addr, cycle))
                    else:
                        bank.write(decoded[0], decoded[1], data)
                        bank.written = True
                continue
            if err:
                continue
            if addr in GEOMETRY:
                if addr == m.REG_RING_DEPTH:
                    depth = data & 0xFFFF
                    self.depth_register.set(cycle, depth)
                elif addr == m.REG_RING_BASE_LO:
                    base = (base & ~0xFFFFFFFF) | (data & 0xFFFFFF00)
                elif addr == m.REG_RING_BASE_HI:
                    base = (base & 0xFFFFFFFF) | ((data & hi_mask) << 32)
                elif addr == m.REG_BEAM_STRIDE_LO:
                    stride = (stride & ~0xFFFFFFFF) | (data & 0xFFFFFF00)
                else:
                    stride = (stride & 0xFFFFFFFF) | ((data & hi_mask) << 32)
                geometry_written = True
            elif addr == m.REG_CTRL:
                old = ctrl
                ctrl = data & 0x7
                self.ctrl.set(cycle, ctrl)
                if (not old & m.CTRL_INGEST_EN and ctrl & m.CTRL_INGEST_EN and geometry_written
                        and layout is not None):
                    bank = self.epochs[self.active.values[-1][1]]["tables"]
                    layout = m.Layout(base, stride, depth, bank.channels, bank.subbands,
                                      bank.sb_channels)
                    self.bumps.append(Bump(cycle, layout, "ingest enabled after a geometry write"))
                    geometry_written = False
            elif addr == m.REG_MARGIN:
                self.margin.set(cycle, data & 0xFFFF)
            elif addr == m.REG_TIMEOUT:
                self.timeout.set(cycle, data)
            elif addr == m.REG_AGE_TICK:
                self.age_tick.set(cycle, data)
            elif addr == m.REG_COUNTER_CLEAR and data & 1:
                self.counter_clears.append(cycle)
            elif addr == m.REG_SWITCH and data & 1:
                target = 0 if active is None else 1 - active
                bank = self.banks[target]
                old_epoch = self.active.values[-1][1]
                switch = Switch(cycle, target, next_epoch, active, old_epoch)
                if not bank.written or not bank.consistent():
                    self.refused_switches.append(switch)
                    continue
                if not self.switch_taken(switch, position, apb, reads, record_epochs):
                    switch.contested = True
                    self.refused_switches.append(switch)
                    continue
                self.switches.append(switch)
                self.epochs[next_epoch] = {"bank": target, "tables": bank.tables(),
                                           "switch": switch}
                # a candidate accepted at the switch edge still latches the old bank
                self.active.set(switch.cycle, (target, next_epoch))
                active = target
                next_epoch = 1 if next_epoch == 255 else next_epoch + 1
                new_layout = m.Layout(base, stride, depth, bank.channels, bank.subbands,
                                      bank.sb_channels)
                if layout is None or new_layout.key() != layout.key():
                    layout = new_layout
                    switch.bump = True
                    geometry_written = False
                    self.bumps.append(Bump(switch.effect, layout, "switch to epoch %d"
                                           % switch.epoch))

    def switch_taken(self, switch, position, apb, reads, record_epochs):
        """Whether a legal-looking switch request took effect, from what was observed."""
        later_switch = None
        for entry in apb[position + 1:]:
            if entry[0] == "W" and entry[2] == m.REG_SWITCH and entry[3] & 1 and not entry[5]:
                later_switch = entry[1]
                break
        for _, read in reads:
            cycle, value = read[1], read[3]
            if cycle <= switch.cycle:
                continue
            if later_switch is not None and cycle >= later_switch:
                break
            epoch = (value >> 8) & 0xFF
            return bool(value & STATUS_ACTIVE_VALID) and epoch == switch.epoch
        for cand_cycle, epoch in record_epochs:
            if epoch == switch.epoch and cand_cycle >= switch.cycle and (
                    later_switch is None or cand_cycle < later_switch):
                return True
        return False

    def status_expected(self, cycle):
        bank, epoch = self.active_at(cycle)
        value = (int(bank is not None) | ((bank if bank is not None else 1) << 1) | (epoch << 8))
        return value

    def bank_written_by(self, bank_index, cycle):
        if not hasattr(self, "first_write"):
            self.first_write = {}
            for a in self.accesses:
                if a.write and not a.err and a.strobe == 0xF:
                    self.first_write.setdefault(a.bank, a.cycle)
        return self.first_write.get(bank_index, NEVER) <= cycle
