"""Top-level test scenarios.  Each takes a Session and the parameters of
its case file and describes the traffic; the model fills in the expected
records as the description runs."""

import numpy as np

import hvf_model as m
from hvf_stim import Burst, Packet, Sky, Tables, power_law, snr_level

SIGMA = 4.0
START = 1000


def tables_for(s, subbands=16, sb_channels=32, seed_offset=0, **kw):
    kw.setdefault("dm_unit", 0.25)
    t = Tables(s.build, subbands, sb_channels, seed=s.seed + seed_offset, **kw)
    w = min(s.build.max_window, 32)
    t.set_window(0, 4, 16, 16, 2)
    t.set_window(1, 8, 12, w, 4)
    t.set_window(2, 1, 1, 1, 0)
    t.set_window(3, 16, w, w, 8)
    t.set_window(4, 2, 2, 2, 0)
    t.set_window(5, 0, 4, 4, 0)  # invalid: on = 0
    return t


def inject(s, sky, tables, beam, seq, dm, wcode, index=0.0, curvature=0.0, snr=30.0,
           figure_snr=None, sign=1.0, placement="row"):
    """A dispersed burst in the sky and the candidate that points at it.

    The rows it falls in must be generated after this call. The row placement
    puts the pulse at the nearest-mode delays, the box placement at each
    channel's exact arrival."""
    on, pre, post, guard = tables.windows[wcode]
    delays, _ = tables.delays(dm)
    level = snr_level(tables, (on, pre, post, guard), SIGMA, index, curvature, snr,
                      tables.sb_channels)
    amplitude = sign * power_law(tables, level, index, curvature)
    sky.add_burst(Burst(beam, seq, dm, wcode, amplitude, delays, on, placement=placement,
                        arrivals=tables.arrivals(dm)))
    return s.candidate(beam, seq, dm, wcode, snr=figure_snr or int(snr * 10))


def span(tables, seq, dm, wcode):
    on, pre, post, guard = tables.windows[wcode]
    mode = tables.delay_mode
    big_d = m.largest_delay(dm, tables.c_max, mode)
    return seq - pre - guard, seq + big_d + on + m.extra_rows(mode) + guard + post - 1


def fill(s, sky, beams, first, count, idle=0):
    s.packets(s.rows(sky, beams, first, count, idle=idle))


# tests

def basic(s, p):
    t = tables_for(s, subbands=p.get("subbands", 16), sb_channels=p.get("sb_channels", 32))
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = p.get("depth", 256)
    s.memory(*p.get("memory", (20, 60, 1, 1, 0, 0, 0)))
    s.bring_up(t, depth, vector=p.get("vector", True))
    registers(s)
    beams = [0, 1, 2, 3]
    cands = [
        inject(s, sky, t, 0, START + 40, 0, 0, index=-2.0),
        inject(s, sky, t, 1, START + 40, 12, 0, index=3.0),
        inject(s, sky, t, 2, START + 36, 6, 1, index=0.5),
        inject(s, sky, t, 3, START + 44, 0, 4, index=-6.0),
    ]
    rows = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands) - START + 2
    fill(s, sky, beams, START, rows)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    # an intake drop of each early kind
    s.candidates([
        s.candidate(40, START + 40, 0, 0),          # BAD_PARAM: beam
        s.candidate(0, START + 40, 0, 5),           # BAD_PARAM: window
        s.candidate(4, START + 40, 0, 0),           # GENERATION: beam not started
        s.candidate(0, START + 10, 0, 0),           # GENERATION: before gen_start
        s.candidate(0, START + 23, 0, 0),           # EXPIRED
        s.candidate(0, START + rows + depth, 0, 0),  # FUTURE
    ])
    s.wait_records()
    s.counters([m.CNT_ROW_OK, m.CNT_CAND_IN, m.CNT_ADMIT, m.CNT_RESULT, m.CNT_DROP])
    s.wait_ingest()


def registers(s):
    """Read-back of the registers and the accesses that must be refused."""
    for reg in (m.REG_ID, m.REG_BUILD, m.REG_BUILD2, m.REG_CTRL, m.REG_STATUS, m.REG_RING_DEPTH,
                m.REG_MARGIN, m.REG_TIMEOUT, m.REG_RING_BASE_LO, m.REG_BEAM_STRIDE_LO,
                m.REG_IRQ_COUNT):
        s.read(reg)
    s.write(m.REG_ID, 0)
    s.write(m.REG_MARGIN, 16, strobe=0x3)
    s.read(0x0FC)
    s.write(m.REG_RING_DEPTH, 64)
    s.read(m.BANK_BASE[0] + m.TBL_CHANNELS)
    s.read(m.BANK_BASE[1] + m.TBL_DET_THRESH + 4)
    s.counters([m.CNT_APB_REFUSED])


def accuracy(s, p):
    """Many bursts over the index range, in both fit modes, against the float64 fit."""
    count = p.get("count", 2000)
    subbands = p.get("subbands", 8)
    t0 = tables_for(s, subbands=subbands, sb_channels=32, fit_mode=0, det_thresh=16)
    t1 = tables_for(s, subbands=subbands, sb_channels=32, fit_mode=1, det_thresh=1)
    t1.gain = t0.gain.copy()
    for t in (t0, t1):
        t.set_window(7, 2, 4, 4, 1)
    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    rng = np.random.default_rng(s.seed)
    beams = p.get("beams", m.BEAMS)
    depth = 1024
    spacing = 14
    batch = 48
    s.memory(20, 80, 1, 1, 0, 0, 0)
    s.bring_up(t0, depth, vector=False)
    start = START
    for phase, t in enumerate((t0, t1)):
        if phase:
            s.load_bank(1, t1)
            s.switch()
            s.wait(64)
        per_beam = (count // 2 + beams - 1) // beams
        cands = []
        for k in range(per_beam):
            for beam in range(beams):
                if len(cands) == count // 2:
                    break
                index = float(rng.uniform(-10.0, 10.0))
                curvature = float(rng.uniform(-20.0, 20.0)) if phase else 0.0
                snr = float(rng.uniform(5.0, 20.0))
                dm = int(rng.integers(0, 5))
                cands.append(inject(s, sky, t, beam, start + 30 + spacing * k, dm, 7, index=index,
                                    curvature=curvature, snr=snr))
        rows = 30 + spacing * per_beam + 20
        fill(s, sky, range(beams), start, rows)
        s.wait_ingest()
        for i in range(0, len(cands), batch):
            s.candidates(cands[i:i + batch])
            s.wait_records()
        start += rows
    s.wait_ingest()


def dm_large(s, p):
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = p.get("depth", 128)
    margin = 16
    s.memory(40, 80, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=margin, vector=True)
    on, pre, post, guard = t.windows[0]
    fixed = on + pre + post + 2 * guard
    # largest D that fits depth - margin
    best = max(dm for dm in range(0, 4096) if m.largest_delay(dm, t.c_max) + fixed <= depth - margin)
    rows = depth
    first = START + margin
    seq = first + pre + guard
    cand = inject(s, sky, t, 0, seq, best, 0, index=-4.0, snr=20.0)
    fill(s, sky, [0], START, rows)
    s.wait_ingest()
    too_long = best + 1
    while m.largest_delay(too_long, t.c_max) == m.largest_delay(best, t.c_max):
        too_long += 1
    bad_dm = 1
    while m.largest_delay(bad_dm, t.c_max) < depth:
        bad_dm += 1
    s.candidates([
        cand,
        s.candidate(0, seq, too_long, 0),
        s.candidate(0, seq, bad_dm, 0),
        s.candidate(0, seq, 65535, 0),
    ])
    s.wait_records()
    s.wait_ingest()


def wrap(s, p):
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(30, 90, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    # slots wrap at row START + depth; the tracks straddle it
    cands = [
        inject(s, sky, t, 0, START + depth - 20, 16, 0, index=2.0),
        inject(s, sky, t, 1, START + depth - 8, 10, 1, index=-1.0),
        inject(s, sky, t, 0, START + depth + 2, 0, 0, index=0.0, snr=15.0),
    ]
    last = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands)
    fill(s, sky, [0, 1], START, last - START + 1)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.wait_ingest()


def fit_modes(s, p):
    t0 = tables_for(s, fit_mode=0, det_thresh=64)
    t1 = tables_for(s, fit_mode=1, det_thresh=1)
    t1.gain = t0.gain.copy()
    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t0, depth, vector=True)
    first_batch = []
    for i, index in enumerate((-10.0, -4.0, 0.0, 4.0, 10.0)):
        first_batch.append(inject(s, sky, t0, i, START + 40, 4 * i, 0, index=index, snr=12.0))
    fill(s, sky, range(5), START, 100)
    s.wait_ingest()
    s.candidates(first_batch)
    s.load_bank(1, t1)
    s.wait_records()
    s.switch()
    s.wait(16)
    second = []
    for i, (index, curv) in enumerate(((-10.0, 0.0), (-3.0, 20.0), (2.0, -30.0), (10.0, 5.0))):
        second.append(inject(s, sky, t1, i, START + 140, 3 * i, 1, index=index, curvature=curv,
                             snr=20.0))
    fill(s, sky, range(5), START + 100, 120)
    s.wait_ingest()
    s.candidates(second)
    s.wait_records()
    s.wait_ingest()


def narrow_onebeat(s, p):
    t = tables_for(s, subbands=32, sb_channels=32)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    cands = []
    for i in range(6):
        cands.append(inject(s, sky, t, i % 2, START + 20 + 3 * i, 0, 2 if i % 2 else 4,
                            index=float(i - 3), snr=10.0))
    cands.append(inject(s, sky, t, 0, START + 36, 8, 0, index=1.0, snr=10.0))
    fill(s, sky, [0, 1], START, 80)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.wait_ingest()


def back_to_back(s, p):
    sb_channels = p.get("sb_channels", 1024)
    subbands = s.build.channels // sb_channels
    t = tables_for(s, subbands=subbands, sb_channels=sb_channels)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    s.memory(10, 30, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    cands = [inject(s, sky, t, 0, START + 20 + i, 0, 4, index=float(i % 5 - 2), snr=20.0)
             for i in range(p.get("jobs", 8))]
    fill(s, sky, [0], START, 34)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.wait_ingest()


def gap(s, p):
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    dm = 24
    whole = inject(s, sky, t, 0, START + 40, 0, 0, index=1.0)
    lost_whole = START + 42
    one = inject(s, sky, t, 1, START + 40, dm, 0, index=-1.0)
    delays, _ = t.delays(dm)
    on, pre, post, guard = t.windows[0]
    ends = [START + 40 + int(delays[j * 32:(j + 1) * 32].max()) + on + guard + post - 1
            for j in range(t.subbands)]
    lost_one = ends[-1]
    if ends[-2] >= lost_one:
        raise m_error("lost row is in two subbands")
    after = inject(s, sky, t, 0, START + 64, 0, 0, index=0.0)
    packets = []
    for i in range(lost_one - START + 10):
        seq = START + i
        for beam in (0, 1):
            if (beam, seq) in ((0, lost_whole), (1, lost_one)):
                continue
            packets.append(Packet(beam, seq, sky.row(beam, seq)))
    s.packets(packets)
    s.wait_ingest()
    s.candidates([whole, one, after])
    s.wait_records()
    # 32 more ranges on beam 2 retire beam 0's oldest range and move its oldest valid
    packets = []
    for i in range(34):
        seq = START + 2 * i
        packets.append(Packet(2, seq, sky.row(2, seq)))
    s.packets(packets)
    s.wait_ingest()
    s.candidates([s.candidate(0, START + 44, 0, 0), inject(s, sky, t, 0, lost_one + 40, 0, 0)])
    fill(s, sky, [0], lost_one + 10, 60)
    s.wait_ingest()
    s.wait_records()
    s.counters([m.CNT_INVALID_RANGE, m.CNT_GAP])


def widths(s, p):
    t = tables_for(s, det_thresh=16)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    cands = []
    for i in range(4):
        cands.append(inject(s, sky, t, i, START + 50, 5 * i, 0, index=float(2 * i - 3), snr=6.0))
        cands.append(inject(s, sky, t, i, START + 100, 5 * i, 1, index=float(3 - 2 * i), snr=6.0))
    last = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands)
    fill(s, sky, range(4), START, last - START + 1)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.wait_ingest()


def masked_index(s, p):
    t = tables_for(s, mask_mult=3 * 256)
    t.mask[3 * 32:3 * 32 + 16] = True
    t.mask[7 * 32:8 * 32] = True
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    sky.noisy(0, list(range(5 * 32, 5 * 32 + 6)), factor=10.0)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    index = p.get("index", -3.0)
    cand = inject(s, sky, t, 0, START + 60, 8, 3, index=index, snr=60.0)
    fill(s, sky, [0], START, span(t, cand.seq, cand.dm, cand.wcode)[1] - START + 1)
    s.wait_ingest()
    s.candidates([cand])
    s.injected(cand.tag, index)
    s.wait_records()
    s.wait_ingest()


def queue(s, p):
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=False)
    beams = range(4)
    # 64 entries waiting for rows fill the queue
    waiting = []
    for i in range(64):
        waiting.append(inject(s, sky, t, i % 4, START + 40 + 4 * (i // 4), 0, 4,
                              index=float(i % 5 - 2), snr=15.0, figure_snr=200 + i))
    fill(s, sky, beams, START, 40)
    s.wait_ingest()
    s.candidates(waiting)
    s.wait_cands()
    # lower than every entry: refused; higher: the lowest entry is evicted
    s.candidates([s.candidate(0, START + 45, 0, 4, snr=150)])
    s.wait_cands()
    s.candidates([inject(s, sky, t, 1, START + 106, 0, 4, snr=15.0, figure_snr=900)])
    s.wait_cands()
    s.candidates([s.candidate(2, START + 47, 0, 4, snr=200)])
    s.wait_cands()
    fill(s, sky, beams, START + 40, 72)
    s.wait_ingest()
    s.wait_records()
    s.counters([m.CNT_DROP_REASON0 + m.DROP_QUEUE_FULL, m.CNT_DROP_REASON0 + m.DROP_EVICTED])
    s.wait_ingest()


def backpressure(s, p):
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 256
    s.memory(50, 150, 1, 1, 40, 40, 40)
    s.sink(60)
    s.bring_up(t, depth, vector=True)
    cands = [inject(s, sky, t, i % 4, START + 40 + 2 * i, 2 * i, i % 2, index=float(i - 3))
             for i in range(8)]
    last = max(span(t, c.seq, c.dm, c.wcode)[1] for c in cands)
    fill(s, sky, range(4), START, last - START + 1, idle=20)
    s.wait_ingest()
    s.candidates(cands, idle=3)
    s.wait_records()
    s.wait_ingest()


def reset(s, p):
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(20, 60, 1, 1, 10, 10, 10)
    s.sink(30)
    s.bring_up(t, depth, vector=True)
    cands = [inject(s, sky, t, i, START + 40, 4 * i, 0, index=1.0) for i in range(4)]
    fill(s, sky, range(4), START, 90)
    s.wait_ingest()
    s.candidates(cands)
    fill(s, sky, range(4), START + 90, 6)
    s.wait(p.get("reset_after", 1500))
    s.reset(7)
    # a transfer on every port in the first cycle after reset
    fill(s, sky, [0], START + 500, 1)
    s.candidates([s.candidate(0, START + 10, 0, 0)])
    s.first_cycle_read(m.REG_ID)
    s.wait_ingest()
    s.wait_records()
    s.read(m.REG_CTRL)
    s.read(m.REG_STATUS)
    s.counters([m.CNT_DISCARD, m.CNT_CAND_IN, m.CNT_DROP])
    # the block runs again after a fresh bring-up
    s.bring_up(t, depth, vector=True)
    later = [inject(s, sky, t, 0, START + 1040, 5, 0, index=-2.0)]
    fill(s, sky, [0, 1], START + 1000, 80)
    s.wait_ingest()
    s.candidates(later)
    s.wait_records()
    s.wait_ingest()


def throughput(s, p):
    subbands = p.get("subbands", 16)
    sb_channels = p.get("sb_channels", 32)
    mode = p.get("delay_mode", m.DELAY_NEAREST)
    t = tables_for(s, subbands=subbands, sb_channels=sb_channels, delay_mode=mode)
    on, pre, post, guard = p.get("window", (8, 8, 8, 2))
    t.set_window(6, on, pre, post, guard)
    short = p.get("short", False)
    if short:
        t.set_window(6, p.get("short_on", 1), 1, 1, 0)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = p.get("depth", 64)
    margin = 16
    latency = p.get("latency", 200)
    s.memory(latency, latency, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=margin, vector=False)
    fixed = sum(t.windows[6]) + t.windows[6][3] + m.extra_rows(mode)
    if short:
        dm = 0
    else:
        dm = max(d for d in range(0, 4096)
                 if m.largest_delay(d, t.c_max, mode) + fixed <= depth - margin)
    job_beams = list(range(8))
    rows = depth
    cands = []
    w_on, w_pre, w_post, w_guard = t.windows[6]
    first = START + margin if not short else START + rows - 20
    seq0 = first + w_pre + w_guard
    for i in range(64):
        beam = job_beams[i % len(job_beams)]
        seq = seq0 + (i // len(job_beams)) % 2
        if span(t, seq, dm, 6)[1] >= START + rows:
            seq = seq0
        cands.append(inject(s, sky, t, beam, seq, dm, 6, index=float(i % 7 - 3), snr=8.0,
                            figure_snr=1000 + i, placement=p.get("placement", "row")))
    fill(s, sky, job_beams, START, rows)
    s.wait_ingest()
    # ingest at full rate on the other beams while the jobs run
    other = [b for b in range(m.BEAMS) if b not in job_beams]
    s.measure(True)
    s.packets(s.rows(sky, other, START, p.get("ingest_rows", 16)))
    s.candidates(cands)
    s.wait_records(p.get("record_limit", 2000000))
    s.measure(False)
    s.wait_ingest()
    s.target("lost_spectra", "==", 0)
    if not short:
        s.target("read_data_use", ">=", 0.85)
        s.target("integ_stall_cycles", "==", 0)


def switch(s, p):
    t0 = tables_for(s)
    t1 = tables_for(s, seed_offset=7, gain_spread=40)
    t1.set_window(0, 6, 20, 20, 2)
    t2 = tables_for(s, seed_offset=11, gain_spread=20, fit_mode=1)
    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    depth = 256
    beams = range(4)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t0, depth, vector=True)
    s.write(m.REG_IRQ_STATUS, 0x7)
    first = [inject(s, sky, t0, b, START + 40, 2 * b, 0, index=1.0) for b in beams]
    first += [inject(s, sky, t0, b, START + 44, 2 * b + 1, 0, index=-1.0) for b in beams]
    around = [inject(s, sky, t0, b, START + 60, 3, 0, index=-2.0) for b in beams]
    after = [inject(s, sky, t1, b, START + 80, 5, 0, index=2.0) for b in beams]
    third = [inject(s, sky, t2, b, START + 100, 1, 4, index=1.0, curvature=10.0) for b in beams]
    third += [inject(s, sky, t2, b, START + 104, 2, 4, index=-1.0, curvature=-10.0) for b in beams]
    waiting = [inject(s, sky, t2, b, START + 140, 0, 0, index=-1.0) for b in range(2)]
    waiting_new = [inject(s, sky, t1, b, START + 140, 0, 0, index=1.0) for b in range(2, 4)]
    fill(s, sky, beams, START, 120)
    s.wait_ingest()

    # table writes to the idle bank while candidates arrive on the active one
    s.candidates(first[:4])
    for addr, data in t1.apb_writes(1)[:40]:
        s.write(addr, data)
    s.candidates(first[4:])
    s.load_bank(1, t1)
    # bank 0 is active: its window refuses access
    s.read(m.BANK_BASE[0] + m.TBL_CHANNELS)
    s.wait_cands()

    # a switch while candidates are in flight: either bank may be latched
    s.write(m.REG_IRQ_ENABLE, m.IRQ_SWITCH_DONE)
    s.switch_watch(1)
    s.candidates(around)
    s.switch()
    s.candidates(after)
    s.wait_records()
    s.switch_watch(0)
    s.target("switch_done_cycles", "<=", 8)
    s.target("switch_done_early", "==", 0)
    s.write(m.REG_IRQ_ENABLE, 0)
    s.read(m.REG_BANK_REFS)

    # bank 0 is free again: reload it and switch back
    s.load_bank(0, t2)
    s.read(m.BANK_BASE[0] + m.TBL_C_MAX)
    s.switch()
    s.wait(16)
    s.candidates(third)
    s.wait_records()

    # candidates waiting for rows hold bank 0, so a switch to bank 1 is taken; with
    # both banks referenced the switch back to bank 0 is refused
    s.candidates(waiting)
    s.wait_cands()
    s.switch()
    s.candidates(waiting_new)
    s.wait_cands()
    s.switch()
    s.read(m.REG_STATUS)
    fill(s, sky, beams, START + 120, 50)
    s.wait_ingest()
    s.wait_records()
    s.counters([m.CNT_SWITCH_REFUSED, m.CNT_SWITCH_DONE])
    s.wait_ingest()


def layout_switch(s, p):
    t0 = tables_for(s, subbands=16, sb_channels=32)
    t1 = tables_for(s, subbands=8, sb_channels=64, seed_offset=3)
    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t0, depth, vector=True)
    beams = list(range(4))
    post = [inject(s, sky, t1, b, START + 110, 3 * b, 0, index=-1.0) for b in beams]
    fill(s, sky, beams, START, 60)
    s.wait_ingest()
    s.load_bank(1, t1)
    # ingest keeps running across the switch
    fill(s, sky, beams, START + 60, 6)
    s.switch()
    s.candidates([s.candidate(b, START + 30, 2, 0) for b in beams])
    s.wait_cands()
    fill(s, sky, beams, START + 66, 90)
    s.wait_ingest()
    s.wait_records()
    s.candidates(post)
    s.wait_records()
    s.counters([m.CNT_NOBUF, m.CNT_DISCARD, m.CNT_INVALID_RANGE])
    s.wait_ingest()


def bad_input(s, p):
    t = tables_for(s, c_max_scale=0.97, det_thresh=64)
    t.mask[2 * 32:3 * 32] = True
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    dip = inject(s, sky, t, 0, START + 25, 0, 4, snr=40.0, sign=-1.0)
    table = inject(s, sky, t, 0, START + 22, 12, 4, index=1.0)
    lap = inject(s, sky, t, 0, START + 70, 10, 4, index=2.0)
    packets = []
    for i in range(60):
        seq = START + i
        for beam in (0, 1, 2, 3):
            kind = "good"
            if beam == 1 and i == 32:
                continue                      # sequence gap
            if beam == 1 and i == 34:
                kind = "short"
            if beam == 1 and i == 36:
                kind = "long"
            if beam == 2 and i == 30:
                packets.append(Packet(2, 0x7FFF0000, sky.row(2, seq)))  # corrupted sequence
                continue
            pk = Packet(beam, seq, sky.row(beam, seq), kind=kind, cut=3, extra=5)
            if beam == 3 and i == 40:
                pk.write_error = True
            packets.append(pk)
        if i == 5:
            packets.append(Packet(5, seq, sky.row(5, seq), kind="header_last", header_last_at=0))
            packets.append(Packet(6, seq, sky.row(6, seq), ptype=0x3))
            packets.append(Packet(40, seq, sky.row(0, seq)))
    s.packets(packets)
    s.wait_ingest()
    cands = [
        s.candidate(1, START + 34, 0, 4),          # short row inside: GAP
        s.candidate(1, START + 44, 0, 4),          # clean
        s.candidate(2, START + 32, 0, 4),          # the corrupted row: GAP
        s.candidate(2, START + 44, 0, 4),          # beam recovered
        s.candidate(3, START + 42, 0, 4),          # write error: GAP
        table,                                     # TABLE on the lowest subbands
        dip,                                       # NEG everywhere, so SINGULAR
    ]
    s.read_error(0, 5, START + 52)
    cands.append(s.candidate(0, START + 52, 0, 4))  # RDERR in subband 5
    s.candidates(cands)
    s.wait_records()
    # ingest laps a fetch on beam 0: one record, flagged or clean
    fill(s, sky, [0], START + 60, 20)
    s.wait_ingest()
    s.candidates([lap])
    s.wait_cands()
    fill(s, sky, [0], START + 80, 40)
    s.wait_ingest()
    s.wait_records()
    s.counters([m.CNT_SHORT, m.CNT_LONG, m.CNT_PKT_SEQ, m.CNT_WR_ERROR, m.CNT_DISCARD])


def dead_beam(s, p):
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    timeout = 20000
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=False, timeout=timeout)
    fill(s, sky, [7, 8], START, 40)
    s.wait_ingest()
    live = inject(s, sky, t, 8, START + 50, 0, 0)
    s.candidates([s.candidate(7, START + 50, 0, 0), live])
    s.wait_cands()
    fill(s, sky, [8], START + 40, 40)
    s.wait_ingest()
    s.wait(timeout + 2000)
    s.wait_records()
    s.read(m.REG_BANK_REFS)
    s.counters([m.CNT_DROP_REASON0 + m.DROP_TIMEOUT])


def m_error(text):
    from hvf_block import ScenarioError
    return ScenarioError(text)


SCENARIOS = {
    "basic": basic,
    "accuracy": accuracy,
    "dm-large": dm_large,
    "wrap": wrap,
    "fit-modes": fit_modes,
    "narrow-onebeat": narrow_onebeat,
    "back-to-back": back_to_back,
    "gap": gap,
    "widths": widths,
    "masked-index": masked_index,
    "queue": queue,
    "backpressure": backpressure,
    "reset": reset,
    "throughput": throughput,
    "switch": switch,
    "layout-switch": layout_switch,
    "bad-input": bad_input,
    "dead-beam": dead_beam,
}

# directed cases, kept in their own file
from scenarios_edge import EDGE_SCENARIOS  # noqa: E402

SCENARIOS.update(EDGE_SCENARIOS)

# survey configuration
from scenarios_survey import SURVEY_SCENARIOS  # noqa: E402

SCENARIOS.update(SURVEY_SCENARIOS)

# outcomes decided from the port edges the testbench logged
from scenarios_timing import TIMING_SCENARIOS  # noqa: E402

SCENARIOS.update(TIMING_SCENARIOS)

# per-subband arrival and the DM fit
from scenarios_arrival import ARRIVAL_SCENARIOS  # noqa: E402

SCENARIOS.update(ARRIVAL_SCENARIOS)

# window tails and the SCALE table
from scenarios_tail import TAIL_SCENARIOS  # noqa: E402

SCENARIOS.update(TAIL_SCENARIOS)

# a candidate whose checks wait while its ring changes
from scenarios_intake_wait import INTAKE_WAIT_SCENARIOS  # noqa: E402

SCENARIOS.update(INTAKE_WAIT_SCENARIOS)

# gaps directly followed by short and long rows, and the retirement of their ranges
from scenarios_ranges import RANGE_SCENARIOS  # noqa: E402

SCENARIOS.update(RANGE_SCENARIOS)
