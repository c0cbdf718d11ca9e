"""Script writer: each call adds a testbench command and applies it to the
reference model, so stimulus and expectation come from one description."""

import json
import os

import numpy as np

import hvf_model as m
from hvf_block import Block, ScenarioError  # noqa: F401  (re-exported for scenarios)
from hvf_stim import Packet


class Session:
    def __init__(self, outdir, build_name, seed):
        self.outdir = outdir
        self.build = m.Build(build_name)
        self.seed = seed
        self.block = Block(self.build)
        self.script = []
        self.targets = {}
        self.injections = {}
        self.injected_index = {}
        self.captures = {}
        self.figures_expected = []
        self.ranges = {}
        self.injected_dms = {}
        # port timing a case decides its outcomes from, for the comparison
        self.timing = {}
        self.notes = []
        os.makedirs(outdir, exist_ok=True)
        self.spec_file = open(os.path.join(outdir, "spec.txt"), "w")
        self.cand_file = open(os.path.join(outdir, "cand.txt"), "w")
        self.packets_sent = []
        self.next_tag = 1

    # registers and tables

    def write(self, addr, data, strobe=0xF):
        err = self.block.apb_write(addr, data, strobe)
        self.script.append("apbw %05x %08x %x" % (addr, data & 0xFFFFFFFF, strobe))
        return err

    def read(self, addr):
        exp = self.block.expect_read(addr)
        self.script.append("apbr %05x" % addr)
        return exp

    def load_bank(self, index, tables):
        for addr, data in tables.apb_writes(index):
            if self.write(addr, data):
                raise m_error("bank %d write at 0x%05x would be refused" % (index, addr))

    def geometry(self, depth, base=0x1000000, stride=None):
        channels = self.build.channels
        if stride is None:
            stride = ((depth * channels + 0xFFFF) // 0x10000) * 0x10000
        self.write(m.REG_RING_BASE_LO, base & 0xFFFFFFFF)
        self.write(m.REG_RING_BASE_HI, base >> 32)
        self.write(m.REG_BEAM_STRIDE_LO, stride & 0xFFFFFFFF)
        self.write(m.REG_BEAM_STRIDE_HI, stride >> 32)
        self.write(m.REG_RING_DEPTH, depth)

    def bring_up(self, tables, depth, margin=16, vector=False, base=0x1000000, stride=None,
                 timeout=None, age_tick=0):
        """Reset values to a running block on bank 0."""
        self.geometry(depth, base, stride)
        self.write(m.REG_MARGIN, margin)
        if timeout is not None:
            self.write(m.REG_TIMEOUT, timeout)
        if age_tick:
            self.write(m.REG_AGE_TICK, age_tick)
        self.load_bank(0, tables)
        self.switch()
        self.ctrl(enable=True, ingest=True, vector=vector)
        # admissions are held while the new pointers are announced
        self.wait(64)

    def ctrl(self, enable=True, ingest=True, vector=False):
        value = (m.CTRL_ENABLE if enable else 0) | (m.CTRL_INGEST_EN if ingest else 0) | (
            m.CTRL_VECTOR_EN if vector else 0)
        self.write(m.REG_CTRL, value)

    def switch(self):
        before = self.block.active
        self.write(m.REG_SWITCH, 1)
        return self.block.active != before

    # streams

    def packets(self, packets):
        for p in packets:
            if p.write_error:
                self.arm_write_error(p)
            self.block.packet(p.beam, p.seq, p.kind, p.samples, p.ptype, p.write_error,
                              p.contested)
            beats = p.beats()
            self.spec_file.write("p %d %d\n" % (p.idle, len(beats)))
            self.spec_file.write("".join("%08x %d\n" % (d, int(last)) for d, last in beats))
            self.packets_sent.append((p.beam, p.seq, p.kind))
        self.script.append("spec %d" % len(packets))

    def arm_write_error(self, p):
        ring = self.block.ring.beams[p.beam]
        layout = self.block.layout
        start = p.seq if not ring.started else ring.gen_start
        slot = m.seq_diff(p.seq, start) % layout.depth
        self.script.append("wrerr %x" % layout.address(p.beam, 0, slot))

    def rows(self, sky, beams, first, count, idle=0):
        """Good packets of consecutive rows, beams interleaved as a spectrometer sends them."""
        out = []
        for i in range(count):
            seq = m.seq_add(first, i)
            for beam in beams:
                out.append(Packet(beam, seq, sky.row(beam, seq), idle=idle))
        return out

    def candidates(self, cands, idle=0, idles=None):
        """idles, when given, holds the idle cycles ahead of each candidate."""
        for i, c in enumerate(cands):
            self.block.candidate(c)
            self.cand_file.write("%d %032x\n" % (idle if idles is None else idles[i], c.tdata()))
        self.script.append("cand %d" % len(cands))

    def tag(self):
        t = self.next_tag
        self.next_tag += 1
        return t

    def candidate(self, beam, seq, dm, wcode, snr=1000, tag=None):
        return m.Candidate(seq, dm, wcode, beam, snr, self.tag() if tag is None else tag)

    # barriers and settings

    def wait_ingest(self, quiet=300):
        self.script.append("wingest %d" % quiet)
        self.block.ingest_settled()

    def wait_cands(self):
        self.script.append("wcand")
        self.block.resolve_pending()

    def wait_records(self, limit=2000000):
        self.script.append("wrec %d" % limit)
        self.block.records_barrier()

    def wait(self, cycles):
        self.script.append("wait %d" % cycles)
        self.block.wait_cycles(cycles)

    def reset(self, cycles=5):
        self.script.append("reset %d" % cycles)
        self.block.reset()

    def first_cycle_read(self, addr):
        """APB read whose access phase is the first cycle after reset."""
        exp = self.block.expect_read(addr)
        self.script.append("apbr_first %05x" % addr)
        return exp

    def edge_log(self):
        """Log the edge of every stream transfer, AW and W beat from here on."""
        self.script.append("edges")

    def sync(self):
        """Continue the script at the next falling edge, so that sources
        released together start at the same rising edge."""
        self.script.append("sync")

    def w_gate(self, period, delay=-1):
        """Memory takes W beats only at every period-th edge from delay edges
        on (never while delay is negative); period 0 lifts the gate."""
        self.script.append("wgate %d %d" % (period, delay))

    def memory(self, lat_min=20, lat_max=40, reorder=1, interleave=1, ar_stall=0, aw_stall=0,
               w_stall=0):
        self.script.append("mem %d %d %d %d %d %d %d" % (lat_min, lat_max, reorder, interleave,
                                                          ar_stall, aw_stall, w_stall))

    def sink(self, stall=0):
        self.script.append("sink %d" % stall)
        self.block.hold_sink(stall >= 100)

    def write_hold(self, beam, subband, seq, cycles):
        """Memory keeps back the data and response of one write burst."""
        ring = self.block.ring.beams[beam]
        layout = self.block.layout
        start = seq if not ring.started else ring.gen_start
        slot = m.seq_diff(seq, start) % layout.depth
        self.script.append("wrhold %x %d" % (layout.address(beam, subband, slot), cycles))

    def read_hold(self, beam, subbands):
        """Memory keeps back the read data of these subbands until read_release."""
        layout = self.block.layout
        for j in subbands:
            self.script.append("rdhold %x %x" % (layout.address(beam, j, 0),
                                                 layout.address(beam, j, layout.depth)))
        self.block.hold_reads(beam, subbands)

    def read_hold_rows(self, beam, subband, rows):
        """Memory keeps back the read data of single rows of one subband until
        read_release; each row of the subband must be one burst."""
        layout = self.block.layout
        ring = self.block.ring.beams[beam]
        for r in rows:
            slot = m.seq_diff(r, ring.gen_start) % layout.depth
            addr = layout.address(beam, subband, slot)
            self.script.append("rdhold %x %x" % (addr, addr + layout.sb_channels))
        self.block.hold_reads(beam, [subband], rows)

    def wait_reads_held(self, limit=200000):
        beats = self.block.reads_held()
        self.script.append("rdwait %d %d" % (beats, limit))
        return beats

    def read_release(self):
        self.script.append("rdrelease")
        self.block.release_reads()

    def count_reads(self, beam):
        """Count the read beats returned from a beam's ring."""
        layout = self.block.layout
        self.script.append("rdcount %x %x" % (layout.address(beam, 0, 0),
                                              layout.address(beam, layout.subbands, 0)))
        self.block.count_reads(beam)

    def wait_read_stall(self, quiet=5000, limit=2000000):
        """Wait until reads stop with the counted job part read."""
        beats = self.block.read_stall()
        self.script.append("rdstall 1 %d %d %d" % (beats - 1, quiet, limit))

    def reads_still(self):
        self.script.append("rdstill")
        self.block.reads_still()

    def switch_with_candidate(self, cand, delay=0):
        """A candidate taken in the cycle of a switch latches the old bank."""
        self.block.candidate(cand)
        self.block.resolve_pending()
        self.cand_file.write("%d %032x\n" % (0, cand.tdata()))
        self.block.apb_write(m.REG_SWITCH, 1)
        self.script.append("swcand %d" % delay)
        # the intake is taken at the edge the switch takes effect, one edge
        # before pready is seen
        self.target("intake_after_switch", "==", -1)

    def read_error(self, beam, subband, seq):
        layout = self.block.layout
        ring = self.block.ring.beams[beam]
        slot = m.seq_diff(seq, ring.gen_start) % layout.depth
        addr = layout.address(beam, subband, slot)
        self.block.read_errors.add(addr)
        self.block.irq_error = None
        self.script.append("rderr %x" % addr)
        return addr

    def measure(self, on):
        self.script.append("meas %d" % int(on))

    def switch_watch(self, old_epoch):
        self.script.append("swatch %d" % old_epoch)

    def counters(self, which=None):
        for i in which if which is not None else range(m.COUNTERS):
            self.read(m.REG_COUNTER0 + 4 * i)

    def injected(self, tag, index):
        """Ask the checker to hold the measured index to the injected one."""
        self.injections[tag] = index

    def injected_only(self, tag, index):
        """Report the measured index against the injected one, as a figure only."""
        self.injected_index[tag] = index

    def injected_dm(self, tag, burst, tables):
        """Report the DM fit and the arrivals of a result against what was injected."""
        truth = burst.truth(tables)
        self.injected_dms[tag] = truth
        return truth

    def target_range(self, name, low, high):
        self.ranges[name] = (low, high)

    def capture(self, tag, label, norm, exact=None):
        """Report F of every subband of a vector over norm, as the figures of label,
        and hold F to exact where it is given."""
        if exact is None:
            exact = [None] * len(norm)
        self.captures[tag] = {"label": label, "norm": [float(v) for v in norm],
                              "exact": [None if v is None else str(int(v)) for v in exact]}

    def target(self, name, op, value):
        self.targets[name] = (op, value)

    def figure(self, name, value):
        """A figure of the stimulus itself, reported beside those of the run."""
        print("FIGURE %s %.6g" % (name, value))

    # output

    def finish(self, dram_check=True):
        self.script.append("end")
        self.spec_file.close()
        self.cand_file.close()
        with open(os.path.join(self.outdir, "script.txt"), "w") as f:
            f.write("\n".join(self.script) + "\n")
        dram = []
        if dram_check:
            layout = self.block.layout
            for beam, seq, slot, data, placement in self.block.dram_expect():
                for j in range(layout.subbands):
                    piece = data[j * layout.sb_channels:(j + 1) * layout.sb_channels]
                    addr = layout.address(beam, j, slot)
                    for o in range(0, layout.sb_channels, m.BEAT_BYTES):
                        dram.append("%x %s %d %d %d\n" % (
                            addr + o, piece[o:o + m.BEAT_BYTES].tobytes().hex(), beam, seq,
                            placement))
        with open(os.path.join(self.outdir, "dram_expect.txt"), "w") as f:
            f.writelines(dram)
        expect = {
            "build": self.build.name,
            "seed": self.seed,
            "eras": self.block.era + 1,
            "records": {str(k): v for k, v in self.block.expect.items()},
            "apb": self.block.apb_expect,
            "targets": self.targets,
            "injections": {str(k): v for k, v in self.injections.items()},
            "injected_index": {str(k): v for k, v in self.injected_index.items()},
            "injected_dm": {str(k): v for k, v in self.injected_dms.items()},
            "ranges": self.ranges,
            "captures": {str(k): v for k, v in self.captures.items()},
            "packets": len(self.packets_sent),
            "dram_check": dram_check,
            "timing": self.timing,
        }
        with open(os.path.join(self.outdir, "expect.json"), "w") as f:
            json.dump(expect, f, default=json_default)


def json_default(obj):
    if isinstance(obj, (np.integer,)):
        return int(obj)
    if isinstance(obj, (np.floating,)):
        return float(obj)
    if isinstance(obj, (np.bool_,)):
        return bool(obj)
    raise TypeError(type(obj))


def m_error(text):
    return ScenarioError(text)
