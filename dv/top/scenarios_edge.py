"""Directed top-level scenarios: the counterexamples of the protocol
models, the second review's cases and the corner cases of the
requirements.  Each takes a Session and the parameters of its case file."""

import numpy as np

import hvf_model as m
from hvf_stim import Burst, Packet, Sky
from scenarios import SIGMA, START, fill, inject, span, tables_for


def row(sky, beam, seq, **kw):
    return Packet(beam, seq, sky.row(beam, seq), **kw)


# protocol model counterexamples

def slot_reuse(s, p):
    """Minimum depth, one-beat subbands: a held write response must keep
    the write of the row a depth later from landing first."""
    t = tables_for(s, subbands=4, sb_channels=32)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 8
    hold = p.get("hold", 1000)
    idle = p.get("idle", 80)
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=0, vector=True)
    # rows a depth apart share a slot; row START+4's data lands late
    held = START + 4
    cands = [
        inject(s, sky, t, 0, START + 12, 0, 2, index=-2.0, snr=20.0),
        inject(s, sky, t, 0, START + 11, 0, 4, index=1.5, snr=20.0),
    ]
    s.packets([row(sky, 0, START)])
    s.wait_ingest()
    s.write_hold(0, 0, held, hold)
    s.packets([row(sky, 0, START + i, idle=idle) for i in range(1, 15)])
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    # the model's trace: short row P, rows P + depth (held) and P + 2 depth
    base = START + 15
    late = inject(s, sky, t, 0, base + 17, 0, 2, index=0.5, snr=20.0)
    s.write_hold(0, 0, base + 8, hold)
    s.packets([row(sky, 0, base, kind="short", cut=3), row(sky, 0, base + 8)]
              + [row(sky, 0, base + 16 + i) for i in range(3)])
    s.wait_ingest()
    s.candidates([late])
    s.wait_records()
    s.counters([m.CNT_ROW_OK, m.CNT_NOBUF, m.CNT_INVALID_RANGE, m.CNT_GAP, m.CNT_RACE])


def restart_fence(s, p):
    """A restart backwards while an old-generation write to the slot of a
    new row is held: the new row's write waits for it."""
    t = tables_for(s, subbands=4, sb_channels=32)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 8
    hold = p.get("hold", 600)
    idle = p.get("idle", 120)
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=0, vector=True)
    old = s.candidate(0, START + 16, 0, 2)  # waits for old rows, then GENERATION
    s.packets([row(sky, 0, START + i) for i in range(11)])
    s.wait_ingest()
    s.candidates([old])
    s.wait_cands()
    # old row START + 11 sits in slot 3, as does new row START + 6 after the restart at START + 3
    s.write_hold(0, 0, START + 11, hold)
    s.packets([row(sky, 0, START + 11)])
    new = [
        inject(s, sky, t, 0, START + 6, 0, 2, index=-1.0, snr=20.0),
        inject(s, sky, t, 0, START + 6, 0, 4, index=2.0, snr=20.0),
    ]
    s.packets([row(sky, 0, START + 2, idle=idle)]
              + [row(sky, 0, START + 3 + i, idle=idle) for i in range(7)])
    s.wait_ingest()
    s.candidates(new)
    s.wait_records()
    s.counters([m.CNT_PKT_SEQ, m.CNT_RESTART, m.CNT_NOBUF, m.CNT_ROW_OK])


def range_retire(s, p):
    """R2: a job's missing row leaves the invalid-range table under it, by
    ranges of other beams, while its subbands are read."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 256
    lat = p.get("latency", (150, 250))
    s.memory(lat[0], lat[1], 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    dm = 24
    seq = START + 40
    cand = inject(s, sky, t, 0, seq, dm, 0, index=-1.0)
    delays, _ = t.delays(dm)
    on, pre, post, guard = t.windows[0]
    ends = [seq + int(delays[j * 32:(j + 1) * 32].max()) + on + guard + post - 1
            for j in range(t.subbands)]
    lost = ends[-1]
    if ends[-2] >= lost:
        raise ValueError("lost row is in two subbands")
    fill(s, sky, [0], START, lost - START)
    fill(s, sky, [0], lost + 1, 8)
    s.wait_ingest()
    s.candidates([cand])
    s.wait(p.get("delay", 200))
    # 31 short rows and one gap on other beams: 32 new ranges retire beam 0's
    shorts = [row(sky, b, START, kind="short", cut=t.channels // 4 - 1) for b in range(1, 32)]
    shorts.append(row(sky, 1, START + 3))
    s.packets(shorts)
    s.wait_ingest()
    s.wait_records()
    after = inject(s, sky, t, 0, lost + 45, 0, 0, index=0.5)
    fill(s, sky, [0], lost + 9, 60)
    s.wait_ingest()
    s.candidates([after])
    s.wait_records()
    s.counters([m.CNT_INVALID_RANGE, m.CNT_GAP, m.CNT_RACE])


def switch_intake(s, p):
    """R3, a dropped candidate holding its bank, a switch in the cycle of an
    intake, and a switch refused while both banks are referenced."""
    t0 = tables_for(s)
    t1 = tables_for(s, seed_offset=5, gain_spread=30)
    t1.set_window(0, 6, 20, 20, 2)
    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t0, depth, vector=True)
    x = inject(s, sky, t0, 0, START + 40, 3, 0, index=1.0)
    y = inject(s, sky, t0, 1, START + 44, 5, 0, index=-1.0)
    w = inject(s, sky, t1, 2, START + 48, 2, 0, index=2.0)
    z = inject(s, sky, t0, 3, START + 52, 4, 0, index=-2.0)
    fill(s, sky, range(4), START, 100)
    s.wait_ingest()
    s.load_bank(1, t1)
    s.write(m.REG_IRQ_ENABLE, m.IRQ_SWITCH_DONE)

    # R3: X latches bank 0, a switch follows at once, then a write to bank 0
    s.sink(100)
    s.candidates([x])
    s.wait_cands()
    s.write(m.REG_IRQ_STATUS, 0x7)
    s.switch_watch(1)
    if not s.switch():
        raise ValueError("switch to bank 1 refused")
    s.write(m.BANK_BASE[0] + m.TBL_C_MAX, t0.c_max)
    s.read(m.REG_STATUS)
    s.sink(0)
    s.wait_records()
    s.switch_watch(0)

    # a candidate dropped at intake holds bank 1 until its record retires
    s.sink(100)
    s.candidates([s.candidate(0, START + 40, 0, 5)])
    s.wait_cands()
    s.write(m.REG_IRQ_STATUS, 0x7)
    s.switch_watch(2)
    if not s.switch():
        raise ValueError("switch to bank 0 refused")
    s.write(m.BANK_BASE[1] + m.TBL_C_MAX, t1.c_max)
    s.sink(0)
    s.wait_records()
    s.switch_watch(0)

    # Y is taken in the cycle of the switch: it latches bank 0
    s.sink(100)
    s.write(m.REG_IRQ_STATUS, 0x7)
    s.switch_watch(3)
    s.switch_with_candidate(y)
    s.write(m.BANK_BASE[0] + m.TBL_C_MAX, t0.c_max)
    s.read(m.REG_STATUS)
    s.sink(0)
    s.wait_records()
    s.switch_watch(0)

    # W holds bank 1, a switch to bank 0, Z holds bank 0: the switch back is
    # refused, counted and raises ERROR
    s.sink(100)
    s.candidates([w])
    s.wait_cands()
    if not s.switch():
        raise ValueError("switch to bank 0 refused")
    s.candidates([z])
    s.wait_cands()
    s.write(m.REG_IRQ_STATUS, m.IRQ_ERROR)
    s.read(m.REG_IRQ_STATUS)
    if s.switch():
        raise ValueError("switch with both banks referenced was taken")
    s.read(m.REG_IRQ_STATUS)
    s.read(m.REG_STATUS)
    s.counters([m.CNT_SWITCH_REFUSED, m.CNT_APB_REFUSED])
    s.sink(0)
    s.wait_records()
    s.counters([m.CNT_SWITCH_DONE])
    for suffix in ("", "_2", "_3"):
        s.target("switch_done_cycles" + suffix, "<=", 8)
        s.target("switch_done_early" + suffix, "==", 0)
    s.wait_ingest()


# second review

def corrupt_seq(s, p):
    """S3: one corrupted sequence number per beam costs one row."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    bad = START + 30
    cands = [
        s.candidate(0, bad, 0, 4),                                   # the lost row: GAP
        inject(s, sky, t, 0, bad + 4, 0, 4, index=-1.0, snr=20.0),   # a few rows on: clean
        inject(s, sky, t, 0, bad + 20, 8, 0, index=2.0),
        inject(s, sky, t, 1, bad + 4, 0, 4, index=1.0, snr=20.0),
        inject(s, sky, t, 1, bad + 20, 6, 1, index=-3.0),
    ]
    rows = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands) - START + 1
    packets = []
    for i in range(rows):
        seq = START + i
        for beam in (0, 1):
            if seq == bad:
                # bit 30 flipped on beam 0, a jump backwards on beam 1
                wrong = seq ^ (1 << 30) if beam == 0 else seq - 5000
                packets.append(Packet(beam, wrong, sky.row(beam, seq)))
                continue
            packets.append(row(sky, beam, seq))
    s.packets(packets)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.counters([m.CNT_PKT_SEQ, m.CNT_RESTART, m.CNT_INVALID_RANGE, m.CNT_ROW_OK])


def restart_low(s, p):
    """S3: the spectrometer restarts its counter lower; two agreeing packets
    restart the beam and its queued candidates end with GENERATION."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    ready = [inject(s, sky, t, 0, START + 40, 4, 0, index=1.0),
             inject(s, sky, t, 1, START + 40, 4, 0, index=-1.0)]
    top = max(span(t, c.seq, c.dm, c.wcode)[1] for c in ready) + 1
    fill(s, sky, [0, 1], START, top - START)
    s.wait_ingest()
    s.candidates(ready)
    s.wait_records()
    # waiting for rows of the old counter
    waiting = [s.candidate(0, top + 10, 2, 0), s.candidate(0, top + 15, 0, 4),
               inject(s, sky, t, 1, top + 10, 2, 0, index=0.5)]
    s.candidates(waiting)
    s.wait_cands()
    low = 100
    new = [inject(s, sky, t, 0, low + 40, 6, 0, index=-2.0),
           inject(s, sky, t, 0, low + 50, 0, 4, index=3.0, snr=20.0)]
    packets = [row(sky, 0, low), row(sky, 0, low + 1)]
    packets += [row(sky, 1, top + i) for i in range(50)]
    s.packets(packets)
    fill(s, sky, [0], low + 2, max(span(t, c.seq, c.dm, c.wcode)[1] for c in new) - low - 1)
    s.wait_ingest()
    s.candidates(new)
    s.wait_records()
    s.counters([m.CNT_PKT_SEQ, m.CNT_RESTART, m.CNT_DROP_REASON0 + m.DROP_GENERATION])


def sink_stall(s, p):
    """S2: long sink stalls with many jobs in flight and the vector on."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(20, 80, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    count = p.get("jobs", 24)
    cands = [inject(s, sky, t, i % 4, START + 40 + 2 * (i // 4), i % 7, i % 2,
                    index=float(i % 5 - 2)) for i in range(count)]
    last = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands)
    fill(s, sky, range(4), START, last - START + 1)
    s.wait_ingest()
    s.sink(100)
    s.candidates(cands)
    s.wait(p.get("stop", 20000))
    s.sink(p.get("stall", 90))
    s.wait_records()
    s.sink(100)
    s.candidates([s.candidate(0, START + 40, 0, 5), s.candidate(1, START + 42, 0, 5)])
    s.wait(3000)
    s.sink(0)
    s.wait_records()
    s.counters([m.CNT_RESULT, m.CNT_DROP])


def rpl_offset(s, p):
    """S6: running power law with the weighted mean frequency well away
    from the reference frequency, on both sides."""
    low = tables_for(s, fit_mode=1, det_thresh=1, f_ref=1.0)
    high = tables_for(s, fit_mode=1, det_thresh=1, f_ref=2.0, seed_offset=3)
    high.gain = low.gain.copy()
    sky = Sky(low.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(low, depth, vector=True)
    shapes = ((-3.0, -2.0), (2.0, 10.0), (0.0, -20.0), (5.0, 5.0))
    first = [inject(s, sky, low, i, START + 40, 2 * i, 1, index=a, curvature=c, snr=25.0)
             for i, (a, c) in enumerate(shapes)]
    fill(s, sky, range(4), START, 100)
    if max(span(low, c.seq, c.dm, c.wcode)[1] for c in first) >= START + 100:
        raise ValueError("first batch needs more rows")
    s.wait_ingest()
    s.candidates(first)
    s.load_bank(1, high)
    s.wait_records()
    s.switch()
    s.wait(16)
    second = [inject(s, sky, high, i, START + 140, 3 * i, 1, index=-a, curvature=c, snr=25.0)
              for i, (a, c) in enumerate(shapes)]
    fill(s, sky, range(4), START + 100,
         max(span(high, c.seq, c.dm, c.wcode)[1] for c in second) - START - 99)
    s.wait_ingest()
    s.candidates(second)
    s.wait_records()


# corner cases

def onebeat_b2b(s, p):
    """One-beat subbands, jobs on back-to-back rows of one beam."""
    t = tables_for(s, subbands=s.build.subbands, sb_channels=32)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    cands = [inject(s, sky, t, 0, START + 20 + i, i % 2, 2 if i % 3 else 4,
                    index=float(i % 5 - 2), snr=12.0) for i in range(12)]
    cands += [inject(s, sky, t, 1, START + 24 + i, 0, 2, index=1.0, snr=12.0) for i in range(4)]
    fill(s, sky, [0, 1], START, 40)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()


def wrap_dm_edge(s, p):
    """DM 0 and the largest DM the ring admits, both across the ring wrap."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    margin = 16
    s.memory(30, 90, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=margin, vector=True)
    on, pre, post, guard = t.windows[0]
    fixed = on + pre + post + 2 * guard
    best = max(dm for dm in range(0, 4096)
               if m.largest_delay(dm, t.c_max) + fixed <= depth - margin)
    first = START + 100
    seq = first + pre + guard
    big = inject(s, sky, t, 0, seq, best, 0, index=-3.0, snr=20.0)
    _, last = span(t, seq, best, 0)
    if last - first + 1 + fixed < depth - margin or last - START < depth:
        raise ValueError("largest DM does not reach the ring's limit across the wrap")
    zero = inject(s, sky, t, 1, START + 2 * depth + 2, 0, 0, index=2.0)
    fill(s, sky, [0], START, last - START + 1)
    fill(s, sky, [1], START, 2 * depth + 30)
    s.wait_ingest()
    s.candidates([big, zero])
    s.wait_records()


# jobs held in flight

def restarts_back_to(sky, beam, seq, count):
    """Restarts of a beam, each a jump of 2^24 confirmed by the next
    sequence, the last one landing on seq."""
    packets = []
    for k in range(count):
        point = m.seq_add(seq, (k + 1 - count) << 24)
        packets += [row(sky, beam, m.seq_add(point, -1)), row(sky, beam, point)]
    return packets


def lap_race(s, p):
    """Ingest laps a job while memory keeps back the reads of its upper
    subbands: RACE on the held subbands whose first row was overwritten."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    dm = p.get("dm", 20)
    held = list(range(p.get("held_from", 8), t.subbands))
    raced = p.get("raced", 4)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    seq = START + 20
    cand = inject(s, sky, t, 0, seq, dm, 4, index=1.0, snr=20.0)
    _, last = span(t, seq, dm, 4)
    fill(s, sky, [0], START, last - START + 1)
    s.wait_ingest()

    # the lap overwrites the first two rows of the last raced subband
    delays, _ = t.delays(dm)
    _, pre, _, guard = t.windows[4]
    width = t.sb_channels
    firsts = [seq + int(delays[j * width:(j + 1) * width].min()) - pre - guard for j in held]
    lap_end = firsts[raced - 1] + depth + 1
    if firsts[raced] + depth <= lap_end or lap_end <= last:
        raise ValueError("the lap does not split the held subbands")

    s.read_hold(0, held)
    s.candidates([cand])
    s.wait_reads_held()
    fill(s, sky, [0], last + 1, lap_end - last)
    s.wait_ingest()
    s.read_release()
    s.wait_records()
    s.counters([m.CNT_RACE, m.CNT_GAP])


def gen_wrap(s, p):
    """A job in flight, its reads held and the sink stalled, while its beam
    restarts 256 times and comes back to the job's rows: the 8-bit
    generation compares equal again, and the job must still be dropped."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    dm = p.get("dm", 20)
    restarts = p.get("restarts", 256)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    seq = START + 20
    stale = inject(s, sky, t, 0, seq, dm, 4, index=-1.0, snr=20.0)
    _, last = span(t, seq, dm, 4)
    fill(s, sky, [0], START, last - START + 1)
    s.wait_ingest()

    s.sink(100)
    s.read_hold(0, range(t.subbands))
    s.candidates([stale])
    s.wait_reads_held()

    # landing on START leaves the job's rows readable under the new generation
    s.packets(restarts_back_to(sky, 0, START, restarts))
    fill(s, sky, [0], START + 1, last - START)
    s.wait_ingest()

    s.read_release()
    s.sink(0)
    s.wait_records()
    s.counters([m.CNT_PKT_SEQ, m.CNT_RESTART, m.CNT_RACE, m.CNT_GAP,
                m.CNT_DROP_REASON0 + m.DROP_GENERATION])


def gen_wrap_sink(s, p):
    """A long job stopped part way through its reads by the jobs ahead of it,
    whose records the stalled sink does not take, while its beam restarts
    256 times and comes back to the job's rows."""
    t = tables_for(s, subbands=4, sb_channels=256)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 256
    dm = p.get("dm", 10)
    restarts = p.get("restarts", 256)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=False)
    ahead = [inject(s, sky, t, 1, START + 20 + i, 0, 4, index=1.0, snr=20.0)
             for i in range(p.get("ahead", 10))]
    seq = START + 60
    stale = inject(s, sky, t, 0, seq, dm, 3, index=-1.0, snr=20.0)
    _, last = span(t, seq, dm, 3)
    fill(s, sky, [0, 1], START, last - START + 1)
    s.wait_ingest()

    # the jobs ahead fill the record path, so the long job's reads stop part way
    s.sink(100)
    s.candidates(ahead)
    s.wait_cands()
    s.count_reads(0)
    s.candidates([stale])
    s.wait_read_stall()

    s.packets(restarts_back_to(sky, 0, START, restarts))
    fill(s, sky, [0], START + 1, last - START)
    s.wait_ingest()
    s.reads_still()

    s.sink(0)
    s.wait_records()
    s.counters([m.CNT_RESTART, m.CNT_DROP_REASON0 + m.DROP_GENERATION])


# linear delay mode

def staggered(t, step, fractions):
    """Delay constants giving subband j a delay of step * j rows plus
    fractions[j] / 256 at DM code step, the same for all its channels.  The
    constants hold less than 16 rows, so the DM code spreads the subbands."""
    shift = m.CONST_FRAC - m.DFRAC - step.bit_length() + 1
    if step & (step - 1) or shift < 0:
        raise ValueError("step must be a power of 2 up to 2^12")
    rows = [(j << m.CONST_FRAC) + (fractions[j] << shift) for j in range(t.subbands)]
    t.set_constants(np.repeat(rows, t.sb_channels))
    return step


def mode_tables(s, **kw):
    """Nearest-mode and linear-mode tables that differ only in DELAY_MODE."""
    return (tables_for(s, delay_mode=m.DELAY_NEAREST, **kw),
            tables_for(s, delay_mode=m.DELAY_LINEAR, **kw))


def to_linear(s, lin):
    """Load the idle bank with the linear tables and switch to it; the layout
    is the same, so there is no generation bump."""
    s.load_bank(1, lin)
    if not s.switch():
        raise m_error("switch to the linear bank refused")
    s.wait(16)


def m_error(text):
    from hvf_block import ScenarioError
    return ScenarioError(text)


def linear_wrap(s, p):
    """The extra row of a span in the first slot after the ring wraps, and a
    track that straddles the wrap, in linear mode."""
    t = tables_for(s, delay_mode=m.DELAY_LINEAR)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(30, 90, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    wrap = START + depth
    on, pre, post, guard = t.windows[0]
    tail = on + 1 + guard + post - 1
    dm = p.get("dm", 16)
    delays, _ = t.delays(dm)
    dmax = int(delays[7 * 32:8 * 32].max())
    cands = [
        inject(s, sky, t, 0, wrap - tail, 0, 0, index=1.0, placement="box"),
        inject(s, sky, t, 1, wrap - tail - dmax, dm, 0, index=-2.0, placement="box"),
        inject(s, sky, t, 2, wrap - 30, 10, 1, index=3.0, placement="box"),
    ]
    if span(t, cands[1].seq, dm, 0)[1] <= wrap:
        raise m_error("the DM %d track does not cross the wrap" % dm)
    last = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands)
    fill(s, sky, [0, 1, 2], START, last - START + 1)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.wait_ingest()


def linear_gap(s, p):
    """One missing row on exactly the extra row of three subbands: GAP on
    those three in linear mode, and no flag in nearest mode, whose spans end
    a row earlier. Window code 2 has on = 1."""
    near, lin = mode_tables(s)
    fractions = [0, 1, 128, 255] * (near.subbands // 4)
    gapped = {2: 0, 5: 1, 11: 127}
    for j, f in gapped.items():
        fractions[j] = f
    step = 8
    for t in (near, lin):
        dm = staggered(t, step, fractions)
    sky = Sky(near.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(near, depth, vector=True)
    seq = START + 40
    on, pre, post, guard = lin.windows[2]
    missing = {seq + step * j + on + 1 + guard + post - 1 for j in gapped}
    burst = inject(s, sky, lin, 0, seq, dm, 2, index=-1.0, snr=20.0, placement="box")
    control = inject(s, sky, lin, 1, seq, dm, 2, index=2.0, snr=20.0, placement="box")
    last = span(lin, seq, dm, 2)[1]
    packets = [Packet(b, r, sky.row(b, r)) for r in range(START, last + 2) for b in (0, 1)
               if not (b == 0 and r in missing)]
    s.packets(packets)
    s.wait_ingest()
    s.candidates([s.candidate(0, seq, dm, 2)])
    s.wait_records()
    to_linear(s, lin)
    s.candidates([burst, control])
    s.wait_records()
    s.counters([m.CNT_INVALID_RANGE, m.CNT_GAP])


def linear_race(s, p):
    """Memory holds the read of the extra row of the last subband while
    ingest laps exactly that row: RACE on that subband alone in linear mode.
    The nearest-mode job never reads the row, so it completes while the
    row's block is held."""
    near, lin = mode_tables(s, subbands=16, sb_channels=256)
    step = 8
    fractions = [(37 * j) % 128 for j in range(near.subbands)]
    for t in (near, lin):
        dm = staggered(t, step, fractions)
    sky = Sky(near.channels, s.seed, sigma=SIGMA)
    depth = 256
    last_sb = near.subbands - 1
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(near, depth, vector=True)
    seq = START + 40
    on, pre, post, guard = lin.windows[2]
    extra = seq + step * last_sb + on + 1 + guard + post - 1
    last = span(lin, seq, dm, 2)[1]
    if last != extra:
        raise m_error("the last subband's extra row is not the job's last row")
    bursts = [inject(s, sky, lin, b, seq, dm, 2, index=1.0 - b, snr=20.0, placement="box")
              for b in (0, 1)]
    fill(s, sky, [0, 1], START, last - START + 1)
    s.wait_ingest()

    s.read_hold_rows(0, last_sb, [extra])
    s.candidates([s.candidate(0, seq, dm, 2)])
    s.wait_records()
    s.read_release()

    to_linear(s, lin)
    s.read_hold_rows(1, last_sb, [extra])
    s.candidates([bursts[1]])
    s.wait_reads_held()
    fill(s, sky, [1], last + 1, depth)
    s.wait_ingest()
    s.read_release()
    s.wait_records()
    s.counters([m.CNT_RACE, m.CNT_GAP])


def linear_dm(s, p):
    """DM 0 and the largest DM the ring admits in linear mode, the latter
    across the wrap with TABLE on the channels above C_MAX, and the drops one
    DM code above it."""
    t = tables_for(s, delay_mode=m.DELAY_LINEAR, c_max_scale=p.get("c_max_scale", 0.97))
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    margin = 16
    s.memory(30, 90, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=margin, vector=True)
    on, pre, post, guard = t.windows[0]
    fixed = on + 1 + pre + post + 2 * guard
    best = max(dm for dm in range(0, 4096)
               if m.largest_delay(dm, t.c_max, m.DELAY_LINEAR) + fixed <= depth - margin)
    first = START + 100
    seq = first + pre + guard
    big = inject(s, sky, t, 0, seq, best, 0, index=-3.0, snr=20.0, placement="box")
    _, last = span(t, seq, best, 0)
    if last - first + 1 < depth - margin - 1 or last - START < depth:
        raise m_error("largest DM does not reach the ring's limit across the wrap")
    zero = inject(s, sky, t, 1, START + 60, 0, 0, index=2.0, placement="box")
    too_long = best + 1
    while m.largest_delay(too_long, t.c_max, m.DELAY_LINEAR) == m.largest_delay(
            best, t.c_max, m.DELAY_LINEAR):
        too_long += 1
    bad_dm = 1
    while m.largest_delay(bad_dm, t.c_max, m.DELAY_LINEAR) < depth:
        bad_dm += 1
    fill(s, sky, [0], START, last - START + 1)
    fill(s, sky, [1], START, 100)
    s.wait_ingest()
    s.candidates([big, zero, s.candidate(0, seq, too_long, 0), s.candidate(0, seq, bad_dm, 0),
                  s.candidate(0, seq, 65535, 0)])
    s.wait_records()
    s.wait_ingest()


def linear_onebeat_b2b(s, p):
    """One-beat subbands, jobs on back-to-back rows of one beam, linear mode."""
    t = tables_for(s, subbands=s.build.subbands, sb_channels=32, delay_mode=m.DELAY_LINEAR)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    cands = [inject(s, sky, t, 0, START + 20 + i, 3 * (i % 4), 2 if i % 3 else 4,
                    index=float(i % 5 - 2), snr=12.0, placement="box") for i in range(12)]
    cands += [inject(s, sky, t, 1, START + 24 + i, 5, 2, index=1.0, snr=12.0, placement="box")
              for i in range(4)]
    last = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands)
    fill(s, sky, [0, 1], START, last - START + 2)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()


def phase_sweep(s, p):
    """Noise-free pulses at 32 phases of a row, one phase per subband, in
    both delay modes: a Gaussian of FWHM 2 rows and a box as wide as the
    window of 3 rows. Every F is checked against the model, the box's F
    against the fluence the specification gives, and the captured share of
    each pulse is reported."""
    near, lin = mode_tables(s, subbands=32, sb_channels=32)
    phases = near.subbands
    base = p.get("rows", 2)
    width = 3
    amplitude = 128
    for t in (near, lin):
        rows = [(base << m.CONST_FRAC) + (j << (m.CONST_FRAC - 5)) for j in range(phases)]
        t.set_constants(np.repeat(rows, t.sb_channels))
        t.set_window(6, width, 4, 4, 4)
    sky = Sky(near.channels, s.seed, sigma=0.0)
    # whole-sample baseline on the box's beam keeps every sample exact
    sky.mean[1] = np.round(sky.mean[1])
    flat = np.full(near.channels, float(amplitude))
    arrivals = near.arrivals(1)
    seq = START + 30
    sky.add_burst(Burst(0, seq, 1, 6, flat, None, width, placement="gauss",
                        arrivals=arrivals, fwhm=2.0))
    sky.add_burst(Burst(1, seq, 1, 6, flat, None, width, placement="box",
                        arrivals=arrivals))
    depth = 64
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(near, depth, vector=True)
    fill(s, sky, [0, 1], START, 50)
    s.wait_ingest()

    _, pre, post, _ = near.windows[6]
    big_n = pre + post
    for t in (near, lin):
        if t is lin:
            to_linear(s, lin)
        label = "nearest" if t is near else "linear"
        gauss = s.candidate(0, seq, 1, 6)
        box = s.candidate(1, seq, 1, 6)
        gains = {}
        for beam in (0, 1):
            group = beam * t.build.gain_groups + np.arange(t.channels) // m.GAIN_GROUP
            gains[beam] = [int(t.gain[group[j * t.sb_channels:(j + 1) * t.sb_channels]].sum())
                           for j in range(phases)]
        # both pulses carry amplitude * width of signal per channel
        s.capture(gauss.tag, "gauss_" + label,
                  [256 * big_n * g * amplitude * width for g in gains[0]])
        exact = []
        for j in range(phases):
            f = 8 * j
            if t is lin:
                lost = amplitude * f * (256 - f) // 128
            else:
                lost = 256 * amplitude * min(j, phases - j) // phases
            exact.append(big_n * gains[1][j] * (256 * amplitude * width - lost))
        s.capture(box.tag, "box_" + label,
                  [256 * big_n * g * amplitude for g in gains[1]], exact)
        s.candidates([gauss, box])
        s.wait_records()
    check_box(s)


def check_box(s):
    """The model must agree with the box formula before the block is held to it."""
    for tag, spec in s.captures.items():
        if not spec["label"].startswith("box"):
            continue
        alts = s.block.expect[tag]["alts"]
        for j, value in enumerate(spec["exact"]):
            got = [int(a["subbands"][j]["f"]) for a in alts if a["kind"] == "result"]
            if got != [int(value)]:
                raise m_error("model F %s of subband %d against the box formula %s"
                              % (got, j, value))


EDGE_SCENARIOS = {
    "slot-reuse": slot_reuse,
    "restart-fence": restart_fence,
    "range-retire": range_retire,
    "switch-intake": switch_intake,
    "corrupt-seq": corrupt_seq,
    "restart-low": restart_low,
    "sink-stall": sink_stall,
    "rpl-offset": rpl_offset,
    "onebeat-b2b": onebeat_b2b,
    "wrap-dm-edge": wrap_dm_edge,
    "lap-race": lap_race,
    "gen-wrap": gen_wrap,
    "gen-wrap-sink": gen_wrap_sink,
    "linear-wrap": linear_wrap,
    "linear-gap": linear_gap,
    "linear-race": linear_race,
    "linear-dm": linear_dm,
    "linear-onebeat-b2b": linear_onebeat_b2b,
    "phase-sweep": phase_sweep,
}

