"""Directed top-level cases of the window tail and the SCALE table.

Besides the model's expected records, each case writes its own property to
tail_checks.json, and check() holds the records seen to it."""

import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import hvf_model as m  # noqa: E402
import traffic_arrival as ta  # noqa: E402
from scenarios_arrival import Verdict  # noqa: E402

CHECK_FILE = "tail_checks.json"
SCALE_FRAC = 16
SCALE_ONE = 1 << SCALE_FRAC
TAIL_CODE = 9
PLAIN_CODE = 10
MARGIN = 16
# the ceiling of X_j makes the smallest non-zero SCALE give a whole row
SCALE_TINY = 1
SCATTER_ALPHA = 4.0


# tail arithmetic, from the specification

def subband_tail(tail, scale):
    return (tail * scale + SCALE_ONE - 1) >> SCALE_FRAC


def tails_of(t, code):
    tail = t.tails[code]
    return [subband_tail(tail, int(v)) for v in t.scale[:t.subbands]]


def longest_tail(t, code):
    return subband_tail(t.tails[code], max(int(v) for v in t.scale[:t.subbands]))


def row_range(t, seq, dm, code):
    """first and last of a candidate, with the row range taken from X_max."""
    on, pre, post, guard = t.windows[code]
    big_d = m.largest_delay(dm, t.c_max, t.delay_mode)
    first = seq - pre - guard
    last = seq + big_d + on + longest_tail(t, code) + m.extra_rows(t.delay_mode) + guard + post - 1
    return first, last


def spans(t, seq, dm, code):
    """Rows of every subband's span, with its own tail."""
    on, pre, post, guard = t.windows[code]
    delays, _ = t.delays(dm)
    width = t.sb_channels
    out = []
    for j, x in enumerate(tails_of(t, code)):
        d = delays[j * width:(j + 1) * width]
        out.append((seq + int(d.min()) - pre - guard,
                    seq + int(d.max()) + on + x + m.extra_rows(t.delay_mode) + guard + post - 1))
    return out


def hit(t, seq, dm, code, rows):
    """Subbands whose span holds any of these rows."""
    rows = set(rows)
    return [j for j, (lo, hi) in enumerate(spans(t, seq, dm, code))
            if any(lo <= r <= hi for r in rows)]


# bank tables

def set_entry(t, code, on, pre, post, guard, tail=0, **kw):
    t.set_window(code, on, pre, post, guard, **kw)
    if tail or t.tails_loaded:
        tails = list(t.tails)
        tails[code] = tail
        t.set_tails(tails=tails)


def set_scales(t, values):
    """SCALE of every subband, and of entries past SUBBANDS where values is longer."""
    values = [int(v) for v in values]
    if not t.subbands <= len(values) <= t.build.subbands or not all(
            0 <= v <= SCALE_ONE for v in values):
        raise ValueError("SCALE table of %d to %d entries from 0 to 1.0 expected"
                         % (t.subbands, t.build.subbands))
    t.set_tails(scale=values)


def scatter_scales(t, alpha=SCATTER_ALPHA, top=1.0):
    """SCALE_j = (f_low / f_j)^alpha at the middle of each subband, times top."""
    return [min(SCALE_ONE, int(round(top * v))) for v in t.scatter_scale(alpha)]


def tail_tables(s, **kw):
    from scenarios import tables_for
    t = tables_for(s, **kw)
    set_scales(t, [0] * t.subbands)
    return t


class Checks:
    def __init__(self, s):
        self.s = s
        self.tags = {}
        self.groups = {}

    def add(self, cand, **want):
        self.tags[str(cand.tag)] = want

    def group(self, name, **values):
        self.groups[name] = values

    def write(self):
        with open(os.path.join(self.s.outdir, CHECK_FILE), "w") as f:
            json.dump({"tags": self.tags, "groups": self.groups}, f, indent=1,
                      default=lambda v: v.item() if hasattr(v, "item") else float(v))


def need(condition, text):
    if not condition:
        from hvf_session import ScenarioError
        raise ScenarioError(text)


# cases

def window_limit(s, p):
    """on + TAIL at the build's largest window is admitted and measured with
    W_j up to that window, and one row more is BAD_PARAM, for a short on
    with a long tail and for a long on with a short one."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject
    t = tail_tables(s, subbands=p.get("subbands", 32), sb_channels=32)
    largest = s.build.max_window
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    entries = {
        9: (8, 4, 4, 1, largest - 8),
        10: (8, 4, 4, 1, largest - 7),
        11: (1, 2, 2, 0, largest - 1),
        12: (1, 2, 2, 0, largest),
        13: (largest, 4, 4, 1, 0),
        14: (largest, 4, 4, 1, 1),
    }
    for code, (on, pre, post, guard, tail) in entries.items():
        set_entry(t, code, on, pre, post, guard, tail)
    set_scales(t, scatter_scales(t))
    need(max(t.scale[:t.subbands]) == SCALE_ONE, "no subband with SCALE 1.0")
    checks = Checks(s)
    depth = 128
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    cands = []
    for beam, code in enumerate(sorted(entries)):
        seq = START + 30 + 2 * beam
        on, pre, post, guard, tail = entries[code]
        if on + tail > largest:
            cand = s.candidate(beam, seq, 3, code)
            checks.add(cand, reason=m.DROP_BAD_PARAM)
        else:
            cand = inject(s, sky, t, beam, seq, 3, code, index=float(beam - 2), snr=40.0)
            checks.add(cand, reason=0, widths=[on + x for x in tails_of(t, code)])
        cands.append(cand)
    last = max(row_range(t, c.seq, c.dm, c.wcode)[1] for c in cands)
    fill(s, sky, range(len(cands)), START, last - START + 1)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.counters([m.CNT_DROP_REASON0 + m.DROP_BAD_PARAM])

    # SCALE above 1.0 and past the build's subbands is refused in the idle bank
    idle = m.BANK_BASE[1]
    s.write(idle + m.TBL_SCALE, SCALE_ONE + 1)
    s.write(idle + m.TBL_SCALE + 4, SCALE_ONE)
    s.write(idle + m.TBL_SCALE + 4 * s.build.subbands, 0)
    s.write(idle + m.TBL_TAIL + 4 * TAIL_CODE, largest)
    for offset in (m.TBL_SCALE, m.TBL_SCALE + 4, m.TBL_TAIL + 4 * TAIL_CODE):
        s.read(idle + offset)
    s.counters([m.CNT_APB_REFUSED])
    checks.write()


def admission(s, p):
    """TOO_LONG and FUTURE caused by the tail alone: the same candidate on
    the entry without its tail is admitted and measured, and a tail that
    ends exactly at the bound is admitted too. X_max comes from a largest
    SCALE of 0.5."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject
    t = tail_tables(s)
    on, pre, post, guard = 4, 4, 4, 2
    depth = 128
    fixed = on + pre + post + 2 * guard
    dm = max(d for d in range(4096) if m.largest_delay(d, t.c_max) + fixed < depth - MARGIN)
    slack = depth - MARGIN - (m.largest_delay(dm, t.c_max) + fixed)
    need(1 <= slack <= 40, "slack of %d rows below the TOO_LONG bound" % slack)
    # X_max = ceil(TAIL / 2)
    set_entry(t, PLAIN_CODE, on, pre, post, guard)
    set_entry(t, TAIL_CODE, on, pre, post, guard, 2 * slack + 1)
    set_entry(t, 11, on, pre, post, guard, 2 * slack)
    set_entry(t, 12, on, pre, post, guard, 1)
    set_scales(t, [SCALE_ONE // 2 if j % 3 == 0 else SCALE_ONE // 4 for j in range(t.subbands)])
    need(longest_tail(t, TAIL_CODE) == slack + 1 and longest_tail(t, 11) == slack
         and longest_tail(t, 12) == 1, "X_max does not meet the bound")
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=MARGIN, vector=True)

    # TOO_LONG at a range as long as the ring less the margin
    seq = START + MARGIN + pre + guard
    long_plain = inject(s, sky, t, 0, seq, dm, PLAIN_CODE, index=-2.0, snr=30.0)
    long_fit = inject(s, sky, t, 1, seq, dm, 11, index=2.0, snr=30.0)
    long_tail = s.candidate(0, seq, dm, TAIL_CODE)
    checks.add(long_plain, reason=0)
    checks.add(long_fit, reason=0)
    checks.add(long_tail, reason=m.DROP_TOO_LONG)
    fill(s, sky, [0, 1], START, depth)
    s.wait_ingest()
    s.candidates([long_plain, long_fit, long_tail])
    s.wait_records()

    # FUTURE with the last row a ring depth ahead of committed
    committed = START + depth
    seq = committed + depth - 1 - (on + guard + post - 1)
    ahead_plain = inject(s, sky, t, 2, seq, 0, PLAIN_CODE, index=1.0, snr=30.0)
    ahead_tail = s.candidate(2, seq, 0, 12)
    need(row_range(t, seq, 0, 12)[1] - committed == depth, "the tail does not reach FUTURE")
    checks.add(ahead_plain, reason=0)
    checks.add(ahead_tail, reason=m.DROP_FUTURE)
    fill(s, sky, [2], START, depth)
    s.wait_ingest()
    s.candidates([ahead_plain, ahead_tail])
    s.wait_cands()
    fill(s, sky, [2], committed, row_range(t, seq, 0, PLAIN_CODE)[1] - committed + 1)
    s.wait_ingest()
    s.wait_records()
    s.counters([m.CNT_DROP_REASON0 + m.DROP_TOO_LONG, m.CNT_DROP_REASON0 + m.DROP_FUTURE])
    checks.write()


def wait_rows(s, p):
    """A candidate is ready only once the last row of its longest tail is
    committed: with every row but that one written it stays in the queue,
    then the row is sent and the job runs clean. The same candidate without
    its tail runs at once."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject
    mode = p.get("delay_mode", m.DELAY_NEAREST)
    t = tail_tables(s, delay_mode=mode)
    set_entry(t, PLAIN_CODE, 4, 4, 4, 2)
    set_entry(t, TAIL_CODE, 4, 4, 4, 2, 12)
    set_scales(t, scatter_scales(t, top=0.75))
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    checks = Checks(s)
    depth = 256
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    dm = 12
    seq = START + 40
    plain = inject(s, sky, t, 0, seq, dm, PLAIN_CODE, index=-1.0, snr=30.0)
    tail = s.candidate(0, seq, dm, TAIL_CODE, snr=500)
    _, last = row_range(t, seq, dm, TAIL_CODE)
    need(last - row_range(t, seq, dm, PLAIN_CODE)[1] == longest_tail(t, TAIL_CODE),
         "the tail does not move the last row")
    checks.add(plain, reason=0)
    checks.add(tail, reason=0, gap=[])
    fill(s, sky, [0], START, last - START)
    s.wait_ingest()
    s.candidates([plain])
    s.wait_records()

    s.candidates([tail])
    s.wait_cands()
    s.wait(p.get("hold", 4000))
    # the plain job alone has been dispatched
    s.counters([m.CNT_DISPATCH])
    fill(s, sky, [0], last, 1)
    s.wait_ingest()
    s.wait_records(p.get("record_limit", 200000))
    s.counters([m.CNT_DISPATCH])
    checks.write()


def largest_scale(s, p):
    """A bank whose scales are all below 1.0 takes its row range from X_max,
    not TAIL: a candidate whose range from TAIL exceeds the ring less the
    margin is admitted, and with rows written only up to its last row from
    X_max it is dispatched and measured. A bank of zero scales admits an
    entry whose on + TAIL is the largest window with no tail row read, and
    refuses one row more. SCALE entries past SUBBANDS hold 1.0 in both banks
    and must not count."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject
    mode = p.get("delay_mode", m.DELAY_NEAREST)
    layout = {"subbands": 8, "sb_channels": 64, "delay_mode": mode}
    t = tail_tables(s, **layout)
    unused = [SCALE_ONE] * (s.build.subbands - t.subbands)
    depth = 256
    on, pre, post, guard, tail = 16, 8, 8, 4, 100
    fixed = on + pre + post + 2 * guard + m.extra_rows(mode)
    set_entry(t, TAIL_CODE, on, pre, post, guard, tail)
    set_scales(t, scatter_scales(t, top=0.5) + unused)
    x_max = longest_tail(t, TAIL_CODE)
    need(x_max < tail, "X_max is TAIL")
    target = depth - MARGIN - fixed - x_max
    dm = max(d for d in range(4096) if m.largest_delay(d, t.c_max, mode) <= target)
    big_d = m.largest_delay(dm, t.c_max, mode)
    need(big_d + fixed + tail > depth - MARGIN, "a range from TAIL would still fit")
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=MARGIN, vector=True)
    seq = START + MARGIN + pre + guard
    cand = inject(s, sky, t, 0, seq, dm, TAIL_CODE, index=-3.0, snr=40.0)
    _, last = row_range(t, seq, dm, TAIL_CODE)
    checks.add(cand, reason=0, gap=[])
    fill(s, sky, [0], START, last - START + 1)
    s.wait_ingest()
    s.candidates([cand])
    # a range from TAIL would wait for rows that never come
    s.wait_records(p.get("record_limit", 200000))

    # no subband reads a tail row when every SCALE is 0
    zero = tail_tables(s, **layout)
    set_scales(zero, [0] * zero.subbands + unused)
    largest = s.build.max_window
    for code, (w_on, w_tail) in {11: (1, largest - 1), 12: (1, largest),
                                 13: (on, largest - on), 14: (on, largest - on + 1)}.items():
        set_entry(zero, code, w_on, 2 if w_on == 1 else pre, 2 if w_on == 1 else post,
                  0 if w_on == 1 else guard, w_tail)
    s.load_bank(1, zero)
    need(s.switch(), "switch to the bank of zero scales refused")
    s.wait(16)
    cands = []
    for beam, code in enumerate((11, 12, 13, 14)):
        c_on = zero.windows[code][0]
        admitted = c_on + zero.tails[code] <= largest
        seq = START + 80 + 3 * beam
        if admitted:
            cand = inject(s, sky, zero, beam + 1, seq, 2, code, index=float(beam), snr=30.0)
            checks.add(cand, reason=0, widths=[c_on] * zero.subbands)
        else:
            cand = s.candidate(beam + 1, seq, 2, code)
            checks.add(cand, reason=m.DROP_BAD_PARAM)
        cands.append(cand)
    fill(s, sky, range(1, 5), START + 40, 100)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    checks.write()


def wrap(s, p):
    """Tail rows in the first slots after the ring wraps, and a track whose
    tails straddle the wrap, in both delay modes."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject
    from scenarios_edge import mode_tables
    near, lin = mode_tables(s)
    for t in (near, lin):
        set_entry(t, TAIL_CODE, 4, 4, 4, 2, 10)
        set_entry(t, PLAIN_CODE, 4, 4, 4, 2)
        set_scales(t, scatter_scales(t))
    sky = Sky(near.channels, s.seed, sigma=SIGMA)
    depth = 128
    s.memory(30, 90, 1, 1, 0, 0, 0)
    s.bring_up(near, depth, vector=True)
    wrap_row = START + depth
    on, _, post, guard = near.windows[TAIL_CODE]
    plain_end = on + 1 + guard + post - 1
    dm = 16
    delays, _ = near.delays(dm)
    low = int(delays[-near.sb_channels:].max())
    bursts = [
        # the tails alone lie past the wrap
        (0, wrap_row - plain_end, 0, -1.0),
        # every subband's span crosses it, its tail after it
        (1, wrap_row - plain_end - low, dm, 2.0),
        (2, wrap_row - 30, 10, 0.5),
    ]
    cands = [inject(s, sky, lin, beam, seq, d, TAIL_CODE, index=index, placement="box")
             for beam, seq, d, index in bursts]
    need(spans(lin, bursts[0][1], 0, TAIL_CODE)[0][1] >= wrap_row, "no tail past the wrap")
    last = max(row_range(lin, c.seq, c.dm, TAIL_CODE)[1] for c in cands)
    fill(s, sky, [0, 1, 2], START, last - START + 1)
    s.wait_ingest()
    s.candidates([s.candidate(beam, seq, d, TAIL_CODE) for beam, seq, d, _ in bursts])
    s.wait_records()
    from scenarios_edge import to_linear
    to_linear(s, lin)
    s.candidates(cands)
    s.wait_records()
    s.wait_ingest()


def gap(s, p):
    """Missing rows just past the tail-free span of chosen subbands, whose
    tails differ: GAP on exactly the subbands whose tail reaches a missing
    row, none on the same candidate without its tail, in both delay modes.
    Subband j's delay is 16 j rows, so the spans do not meet."""
    from hvf_stim import Packet, Sky
    from scenarios import SIGMA, START
    from scenarios_edge import mode_tables, staggered, to_linear
    near, lin = mode_tables(s)
    step = 16
    tail = 6
    scales = [0] * near.subbands
    for j in range(near.subbands):
        scales[j] = (SCALE_TINY, 0, SCALE_ONE // 2, SCALE_ONE, SCALE_ONE // 3)[j % 5]
    for t in (near, lin):
        dm = staggered(t, step, [0] * t.subbands)
        set_entry(t, TAIL_CODE, 2, 2, 2, 0, tail)
        set_entry(t, PLAIN_CODE, 2, 2, 2, 0)
        set_scales(t, scales)
    sky = Sky(near.channels, s.seed, sigma=SIGMA)
    depth = 512
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(near, depth, vector=True)
    seq = START + 40
    # beam 0 misses the first row after each even subband's tail-free span
    # in nearest mode and beam 1 the second, and beam 2 misses none
    missing = {0: set(), 1: set()}
    for beam, lag in ((0, 0), (1, 1)):
        for j in range(0, near.subbands, 2):
            missing[beam].add(spans(near, seq, dm, PLAIN_CODE)[j][1] + 1 + lag)
    need(sum(len(v) for v in missing.values()) <= 24, "more ranges than the table holds")
    last = row_range(lin, seq, dm, TAIL_CODE)[1]
    packets = [Packet(b, r, sky.row(b, r)) for r in range(START, last + 2) for b in (0, 1, 2)
               if r not in missing.get(b, ())]
    s.packets(packets)
    s.wait_ingest()
    gapped = 0
    for t in (near, lin):
        if t is lin:
            to_linear(s, lin)
        cands = []
        for beam in (0, 1, 2):
            for code in (TAIL_CODE, PLAIN_CODE):
                cand = s.candidate(beam, seq, dm, code, snr=100 + beam)
                want = hit(t, seq, dm, code, missing.get(beam, ()))
                checks.add(cand, reason=0, gap=want)
                gapped += len(want) if code == TAIL_CODE else 0
                cands.append(cand)
        s.candidates(cands)
        s.wait_records()
    need(gapped >= 8, "too few subbands reach a missing row")
    s.counters([m.CNT_INVALID_RANGE, m.CNT_GAP])
    checks.write()


def race(s, p):
    """Memory holds the read of one tail row of the last subband while
    ingest laps exactly that row: RACE on that subband alone. Subband j's
    delay is 8 j rows, each row of a subband is one burst, and only the last
    subband has a tail long enough to reach the row."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject
    from scenarios_edge import mode_tables, staggered
    mode = p.get("delay_mode", m.DELAY_NEAREST)
    near, lin = mode_tables(s, subbands=4, sb_channels=256)
    t = lin if mode == m.DELAY_LINEAR else near
    step = 8
    dm = staggered(t, step, [(37 * j) % 128 for j in range(t.subbands)])
    set_entry(t, TAIL_CODE, 2, 1, 1, 0, 6)
    set_entry(t, PLAIN_CODE, 2, 1, 1, 0)
    set_scales(t, [0, SCALE_ONE // 3, SCALE_ONE // 6, SCALE_ONE])
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=True)
    seq = START + 20
    last_sb = t.subbands - 1
    _, last = row_range(t, seq, dm, TAIL_CODE)
    held = last
    need(spans(t, seq, dm, TAIL_CODE)[last_sb][1] == last, "the last subband's tail ends early")
    need(hit(t, seq, dm, TAIL_CODE, [held]) == [last_sb], "the held row is read by another subband")
    need(hit(t, seq, dm, PLAIN_CODE, [held]) == [], "the held row lies outside the tail")
    bursts = [inject(s, sky, t, b, seq, dm, TAIL_CODE, index=1.0 - b, snr=30.0, placement="box")
              for b in (0, 1)]
    fill(s, sky, [0, 1], START, last - START + 1)
    s.wait_ingest()

    # without the lap the held row comes back clean
    s.read_hold_rows(0, last_sb, [held])
    s.candidates([bursts[0]])
    s.wait_reads_held()
    s.read_release()
    s.wait_records()
    checks.add(bursts[0], reason=0, race=[], gap=[])

    s.read_hold_rows(1, last_sb, [held])
    s.candidates([bursts[1]])
    s.wait_reads_held()
    fill(s, sky, [1], last + 1, depth)
    s.wait_ingest()
    s.read_release()
    s.wait_records()
    checks.add(bursts[1], reason=0, race=[last_sb], gap=[])
    s.counters([m.CNT_RACE, m.CNT_GAP])
    checks.write()


def linear_two(s, p):
    """on 1 with a tail of 1 row on half the subbands, in linear mode: the
    subbands with W_j = 1 are ARRIVAL with tau and err_tau 0, those with
    W_j = 2 are ARRIVAL with their arrival reported, and the DM fit has no
    subband. In nearest mode a pulse of one row keeps the W_j = 2 subbands
    clear of ARRIVAL with an edge margin of 0."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject
    from scenarios_edge import mode_tables, to_linear
    near, lin = mode_tables(s)
    scales = [(0, SCALE_ONE, SCALE_TINY, 0)[j % 4] for j in range(near.subbands)]
    for t in (near, lin):
        set_entry(t, TAIL_CODE, 1, 2, 2, 0, 1, edge=0)
        set_scales(t, scales)
    widths = [1 + x for x in tails_of(lin, TAIL_CODE)]
    need(sorted(set(widths)) == [1, 2], "widths other than 1 and 2")
    sky = Sky(near.channels, s.seed, sigma=SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(near, 256, vector=True)
    dms = (0, 5, 9, 14)
    bursts = [(beam, START + 40 + 3 * beam, dm) for beam, dm in enumerate(dms)]
    cands = [inject(s, sky, near, beam, seq, dm, TAIL_CODE, index=float(1 - beam), snr=40.0)
             for beam, seq, dm in bursts]
    last = max(row_range(lin, c.seq, c.dm, TAIL_CODE)[1] for c in cands)
    fill(s, sky, range(len(dms)), START, last - START + 2)
    s.wait_ingest()
    s.candidates(cands)
    for c in cands:
        checks.add(c, reason=0, widths=widths, mode=m.DELAY_NEAREST)
    s.wait_records()
    to_linear(s, lin)
    again = [s.candidate(beam, seq, dm, TAIL_CODE, snr=400) for beam, seq, dm in bursts]
    s.candidates(again)
    for c in again:
        checks.add(c, reason=0, widths=widths, mode=m.DELAY_LINEAR)
    s.wait_records()
    checks.group("two", least=len(dms) * widths.count(2))
    checks.write()


def scatter_sweep(s, p):
    """Scattered bursts at several scattering times, fitted from a bank
    without a tail and from one whose tail is three scattering times at the
    lowest subband with SCALE following f^-4. Reports the fluence kept in
    the lowest subband and the fitted index against the injected one for
    both, and holds the kept fluence with the tail above that without."""
    from hvf_stim import Sky, offset_burst, power_law, snr_level
    from scenarios import SIGMA, START, fill, tables_for
    times = p.get("times", [0.5, 1.0, 2.0, 4.0])
    per_time = p.get("bursts", 8)
    width = p.get("width", 2)
    on, pre, post, guard = p.get("window", (4, 8, 8, 2))
    snr = p.get("snr", 40.0)
    beams = p.get("beams", 8)
    mode = p.get("delay_mode", m.DELAY_NEAREST)
    depth = 512
    plain = tables_for(s, delay_mode=mode)
    tailed = tables_for(s, delay_mode=mode)
    tailed.gain = plain.gain.copy()
    law = scatter_scales(plain)
    for t in (plain, tailed):
        set_scales(t, law)
    for k, tau in enumerate(times):
        tail = max(1, int(math.ceil(3.0 * tau)))
        need(on + tail <= s.build.max_window, "tail past the largest window")
        set_entry(plain, 9 + k, on, pre, post, guard)
        set_entry(tailed, 9 + k, on, pre, post, guard, tail)
    sky = Sky(plain.channels, s.seed, sigma=SIGMA)
    rng = np.random.default_rng(s.seed)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(plain, depth, vector=True)

    lowest = plain.subbands - 1
    rows_of = slice(lowest * plain.sb_channels, (lowest + 1) * plain.sb_channels)
    group = np.arange(plain.channels) // m.GAIN_GROUP
    bursts = []
    # a scattered tail fades within eight scattering times, clear of the next pre-flank
    spacing = (pre + 2 * guard + on + post + int(math.ceil(8.0 * max(times)))
               + m.largest_delay(4, plain.c_max, mode) + 1)
    for i in range(len(times) * per_time):
        k = i % len(times)
        beam = i % beams
        seq = START + 30 + spacing * (i // beams)
        dm = int(rng.integers(0, 5))
        index = float(rng.uniform(-3.0, 3.0))
        level = snr_level(plain, (on, pre, post, guard), SIGMA, index, 0.0, snr,
                          plain.sb_channels, width=width)
        amplitude = power_law(plain, level, index)
        sky.add_burst(offset_burst(plain, beam, seq, dm, 9 + k, amplitude, width,
                                   tau_ref=times[k]))
        gains = plain.gain[beam * plain.build.gain_groups + group[rows_of]]
        norm = 256 * (pre + post) * float((gains * amplitude[rows_of]).sum()) * width
        bursts.append((beam, seq, dm, k, index, norm))
    last = max(row_range(tailed, seq, dm, 9 + k)[1] for _, seq, dm, k, _, _ in bursts)
    fill(s, sky, range(beams), START, last - START + 2)
    s.wait_ingest()
    for t, label in ((plain, "off"), (tailed, "on")):
        if t is tailed:
            s.wait_records()
            s.load_bank(1, tailed)
            need(s.switch(), "switch to the tailed bank refused")
            s.wait(16)
        cands = []
        for beam, seq, dm, k, index, norm in bursts:
            cand = s.candidate(beam, seq, dm, 9 + k, snr=1000 + k)
            checks.add(cand, reason=0, scatter={"tail": label, "time": times[k],
                                                 "index": index, "norm": norm,
                                                 "subband": lowest})
            s.injected_only(cand.tag, index)
            cands.append(cand)
        s.candidates(cands)
    s.wait_records()
    checks.group("scatter", times=times)
    checks.write()


def throughput(s, p):
    """Use case 2 at the survey configuration with on + TAIL at the largest
    window and every SCALE 1.0, so every subband reads the longest span."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject, tables_for
    mode = p.get("delay_mode", m.DELAY_NEAREST)
    t = tables_for(s, subbands=16, sb_channels=256, delay_mode=mode)
    on, pre, post, guard = p.get("window", (512, 512, 512, 64))
    tail = s.build.max_window - on
    set_entry(t, 6, on, pre, post, guard, tail)
    set_scales(t, [SCALE_ONE] * t.subbands)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = p.get("depth", 4096)
    latency = p.get("latency", 200)
    s.memory(latency, latency, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=MARGIN, vector=False)
    fixed = on + tail + pre + post + 2 * guard + m.extra_rows(mode)
    dm = max(d for d in range(4096) if m.largest_delay(d, t.c_max, mode) + fixed <= depth - MARGIN)
    job_beams = list(range(8))
    seq0 = START + MARGIN + pre + guard
    cands = []
    for i in range(64):
        seq = seq0 + (i // len(job_beams)) % 2
        if row_range(t, seq, dm, 6)[1] >= START + depth:
            seq = seq0
        cands.append(inject(s, sky, t, job_beams[i % len(job_beams)], seq, dm, 6,
                            index=float(i % 7 - 3), snr=8.0, figure_snr=1000 + i,
                            placement=p.get("placement", "row")))
    fill(s, sky, job_beams, START, depth)
    s.wait_ingest()
    other = [b for b in range(m.BEAMS) if b not in job_beams]
    s.measure(True)
    s.packets(s.rows(sky, other, START, p.get("ingest_rows", 640)))
    s.candidates(cands)
    s.wait_records(p.get("record_limit", 40000000))
    s.measure(False)
    s.wait_ingest()
    s.figure("throughput_dm", dm)
    s.figure("throughput_largest_delay", m.largest_delay(dm, t.c_max, mode))
    s.target("lost_spectra", "==", 0)
    s.target("read_data_use", ">=", 0.85)
    s.target("integ_stall_cycles", "==", 0)


TAIL_SCENARIOS = {
    "tail-window": window_limit,
    "tail-admission": admission,
    "tail-wait": wait_rows,
    "tail-scale": largest_scale,
    "tail-wrap": wrap,
    "tail-gap": gap,
    "tail-race": race,
    "tail-linear-w2": linear_two,
    "tail-scatter": scatter_sweep,
    "tail-throughput": throughput,
}


# checks on the records seen

def read_records(outdir):
    """Results with their vectors, and drops, by host tag."""
    out = {}
    path = os.path.join(outdir, "records.txt")
    if not os.path.exists(path):
        return out
    stream = []
    with open(path) as f:
        for line in f:
            fields = line.split()
            if len(fields) < 4 or any(c in "".join(fields[3:]) for c in "xXzZ"):
                continue
            stream.append([int(w, 16) for w in fields[3:]])
    for i, words in enumerate(stream):
        head = m.unpack_word0(words[0])
        if head["type"] == m.REC_VECTOR:
            continue
        vector = None
        if (head["type"] == m.REC_RESULT and i + 1 < len(stream)
                and m.unpack_word0(stream[i + 1][0])["type"] == m.REC_VECTOR):
            vector = stream[i + 1]
        out[head["tag"]] = (head["type"], words, vector)
    return out


def flagged(subbands, bit):
    return [j for j, g in enumerate(subbands) if g["flags"] & bit]


def check_widths(name, want, w1, res, subbands, verdict, totals):
    """The arrival rules of W = 1 and of W <= 2 in linear mode, per subband."""
    mode = want.get("mode", w1["delay_mode"])
    for j, (width, g) in enumerate(zip(want["widths"], subbands)):
        if not ta.measured(g["f"], g["q"], g["flags"]):
            continue
        arrival = bool(g["flags"] & ta.FLAG_ARRIVAL)
        if width == 1 and (g["tau_raw"] or g["err_tau_raw"] or not arrival):
            verdict.error("%s: subband %d with W 1 has flags %s, tau %x, err_tau %x"
                          % (name, j, ta.flag_names(g["flags"]), g["tau_raw"], g["err_tau_raw"]))
        if width >= 2 and not g["err_tau_raw"]:
            verdict.error("%s: subband %d with W %d has no arrival error" % (name, j, width))
        if width == 2 and mode == m.DELAY_LINEAR and not arrival:
            verdict.error("%s: subband %d with W 2 in linear mode is not ARRIVAL" % (name, j))
        if width == 2 and mode == m.DELAY_NEAREST and arrival:
            verdict.error("%s: subband %d with W 2 and a pulse of one row is ARRIVAL in "
                          "nearest mode" % (name, j))
        if width == 2:
            totals["two"] = totals.get("two", 0) + 1
    if mode == m.DELAY_LINEAR and max(want["widths"]) <= 2:
        if not res["dm_singular"] or res["dm_count"] or res["dm_offset_raw"]:
            verdict.error("%s: DM_SINGULAR %d, DM count %d with every subband ARRIVAL"
                          % (name, res["dm_singular"], res["dm_count"]))


def check_tag(tag, want, seen, verdict, totals):
    name = "host tag %d" % tag
    kind, words, vector = seen
    w1 = m.unpack_word1(words[1])
    if want["reason"]:
        if kind != m.REC_DROP or w1["reason"] != want["reason"]:
            verdict.error("%s: %s, expected a drop with %s" % (
                name, "result" if kind == m.REC_RESULT else m.REASON_NAMES.get(w1["reason"]),
                m.REASON_NAMES[want["reason"]]))
        return
    if kind != m.REC_RESULT:
        verdict.error("%s: drop %s, expected a result" % (name, m.REASON_NAMES.get(w1["reason"])))
        return
    if vector is None:
        verdict.error("%s: result without its vector" % name)
        return
    subbands = [ta.vector_subband(vector, j) for j in range(ta.subband_count(vector))]
    for key, bit in (("gap", m.FLAG_GAP), ("race", m.FLAG_RACE)):
        if key in want and flagged(subbands, bit) != sorted(want[key]):
            verdict.error("%s: %s on subbands %s, the tails reach %s"
                          % (name, key.upper(), flagged(subbands, bit), sorted(want[key])))
        if key in want:
            totals[key] = totals.get(key, 0) + len(want[key])
    if "widths" in want:
        check_widths(name, want, w1, ta.unpack_result(words), subbands, verdict, totals)
    if "scatter" in want:
        spec = want["scatter"]
        g = subbands[spec["subband"]]
        res = m.unpack_result(words)
        singular = w1["flags"] & m.FLAG_SINGULAR
        key = (spec["tail"], spec["time"])
        entry = totals.setdefault("scatter", {}).setdefault(key, {"kept": [], "offset": []})
        if ta.measured(g["f"], g["q"], g["flags"]):
            entry["kept"].append(g["f"] / spec["norm"])
        if not singular:
            entry["offset"].append(res["index"] - spec["index"])


def mean(values):
    return sum(values) / len(values) if values else 0.0


def rms(values):
    return math.sqrt(sum(v * v for v in values) / len(values)) if values else 0.0


def check_scatter(points, times, verdict):
    for label in ("off", "on"):
        kept = [v for (tail, _), e in points.items() if tail == label for v in e["kept"]]
        offsets = [v for (tail, _), e in points.items() if tail == label for v in e["offset"]]
        verdict.figure("scatter_kept_lowest_%s_mean" % label, mean(kept))
        verdict.figure("scatter_index_offset_%s_mean" % label, mean(offsets))
        verdict.figure("scatter_index_offset_%s_rms" % label, rms(offsets))
    for time in times:
        off = points.get(("off", time), {"kept": [], "offset": []})
        on = points.get(("on", time), {"kept": [], "offset": []})
        if not off["kept"] or not on["kept"]:
            verdict.error("scattering time %g: no measured lowest subband" % time)
            continue
        tag = ("%g" % time).replace(".", "p")
        verdict.figure("scatter_kept_lowest_%s_off" % tag, mean(off["kept"]))
        verdict.figure("scatter_kept_lowest_%s_on" % tag, mean(on["kept"]))
        verdict.figure("scatter_index_offset_%s_off" % tag, mean(off["offset"]))
        verdict.figure("scatter_index_offset_%s_on" % tag, mean(on["offset"]))
        print("scatter: time %.2f rows, lowest subband keeps %.3f without the tail and %.3f "
              "with it, index offset %+.3f and %+.3f" % (time, mean(off["kept"]), mean(on["kept"]),
                                                        mean(off["offset"]), mean(on["offset"])))
        if mean(on["kept"]) <= mean(off["kept"]):
            verdict.error("scattering time %g: the tail keeps %.3f of the lowest subband's "
                          "fluence, %.3f without it" % (time, mean(on["kept"]), mean(off["kept"])))


def check(outdir):
    path = os.path.join(outdir, CHECK_FILE)
    if not os.path.exists(path):
        return 0
    with open(path) as f:
        case = json.load(f)
    seen = read_records(outdir)
    verdict = Verdict()
    totals = {}
    for key, want in sorted(case["tags"].items(), key=lambda item: int(item[0])):
        tag = int(key)
        if tag not in seen:
            verdict.error("host tag %d: no record" % tag)
            continue
        check_tag(tag, want, seen[tag], verdict, totals)
    groups = case["groups"]
    if "two" in groups and totals.get("two", 0) < groups["two"]["least"]:
        verdict.error("%d measured subbands with W 2, the case needs %d"
                      % (totals.get("two", 0), groups["two"]["least"]))
    for key in ("gap", "race"):
        if key in totals:
            verdict.figure("tail_%s_subbands" % key, totals[key])
    if "scatter" in groups:
        check_scatter(totals.get("scatter", {}), groups["scatter"]["times"], verdict)
    with open(os.path.join(outdir, "figures.txt"), "a") as f:
        f.writelines("%s %.6f\n" % item for item in sorted(verdict.figures.items()))
    if verdict.errors:
        print("Error: %d tail checks failed" % verdict.errors)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(check(sys.argv[1]))
