"""Directed top-level scenarios whose legal outcomes depend on exact port
timing.  The model allows every outcome the timing may select, and the
comparison decides which one was legal from the edges in edges.txt."""

import hvf_model as m
from hvf_block import ScenarioError, drop_variant
from hvf_stim import Packet, Sky
from scenarios import SIGMA, START, fill, inject, tables_for

# candidates are offered at every edge within SPREAD of a bound, STEP apart on one beam
SPREAD = 20
STEP = 4
DROP_BUFFER = 8


def row(sky, beam, seq, **kw):
    return Packet(beam, seq, sky.row(beam, seq), **kw)


def beam_start(s, p):
    """Candidates around the edges at which a beam's first packet makes it
    count as started, for a first packet of one sample beat (whose two
    bounds meet) and one of full length."""
    t = tables_for(s, subbands=16, sb_channels=32)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    lead = p.get("lead", SPREAD)
    wcode = 4
    on, pre, post, guard = t.windows[wcode]
    samples = t.channels // 4
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=0, vector=True)
    s.edge_log()

    # bounds in edges after the header: not started before seq + 3, started from tlast + 2
    windows = [("short", "low", 4), ("full", "low", 4), ("full", "high", samples + 3)]
    probes = []
    beam = 0
    for kind, bound, offset in windows:
        for phase in range(STEP):
            first_row = START + 64 * beam
            seq = first_row + 1 + pre + guard
            burst = inject(s, sky, t, beam, seq, 0, wcode, index=float(phase - 1), snr=20.0)
            cands = [burst]
            edges = list(range(offset - SPREAD + phase, offset + SPREAD + 1, STEP))
            while len(cands) < len(edges):
                cands.append(s.candidate(beam, seq, 0, wcode, snr=burst.snr))
            # both sources load at the first edge after the sync, the header is
            # taken lead + 1 edges later and a candidate idle + 1 edges later
            idles = [lead + edges[0]] + [STEP - 1] * (len(edges) - 1)
            if idles[0] < 0:
                raise ScenarioError("lead too short for the first candidate")
            if kind == "short":
                packet = row(sky, beam, first_row, kind="short", cut=samples - 1, idle=lead)
            else:
                packet = row(sky, beam, first_row, idle=lead)
            s.sync()
            s.packets([packet])
            s.candidates(cands, idles=idles)
            s.wait_cands()
            probes += [{"tag": c.tag, "beam": beam, "window": "%s_%s" % (kind, bound),
                        "bound": bound} for c in cands]
            last = seq + on + guard + post - 1
            fill(s, sky, [beam], first_row + 1, last - first_row + 1)
            s.wait_ingest()
            s.wait_records()
            beam += 1
    s.timing["beam_start"] = probes
    for kind, bound, _ in windows:
        s.target("start_offsets_%s_%s" % (kind, bound), "==", 2 * SPREAD + 1)
    s.counters([m.CNT_SHORT, m.CNT_ADMIT, m.CNT_DROP_REASON0 + m.DROP_GENERATION])


def covering(t, dm, wcode, lag):
    """Subbands of a candidate at row P - lag whose span holds row P."""
    on, pre, post, guard = t.windows[wcode]
    delays, _ = t.delays(dm)
    width = t.sb_channels
    out = []
    for j in range(t.subbands):
        low = int(delays[j * width:(j + 1) * width].min()) - pre - guard
        high = int(delays[j * width:(j + 1) * width].max()) + on + guard + post - 1
        if low <= lag <= high:
            out.append(j)
    return out


def rowbuf_place(s, p):
    """Four rows fill the row buffer while the memory takes no W beat, and
    the next packet's sequence beat is swept across the band in which the
    first row's place may or may not be free again, with W beats taken at
    every first, second or third edge once the gate opens."""
    t = tables_for(s, subbands=16, sb_channels=32)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 64
    samples = t.channels // 4
    wcode = 4
    dm = p.get("dm", 8)
    lag = p.get("lag", 6)
    sweeps = p.get("sweeps", [[1, 8, 14], [2, 19, 29], [3, 31, 43]])
    opening = 3
    on, pre, post, guard = t.windows[wcode]
    big_d = m.largest_delay(dm, t.c_max)
    subbands = covering(t, dm, wcode, lag)
    if not 0 < len(subbands) < t.subbands:
        raise ScenarioError("the probe row must lie in some subbands of its candidate, not all")
    lead = lag + pre + guard - 4
    trials = sum(high - low + 1 for _, low, high in sweeps)
    if trials > m.BEAMS or trials > m.INVALID_RANGES:
        raise ScenarioError("one beam per trial, and no more refusals than the range table holds")

    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, margin=0, vector=True)
    s.edge_log()
    probe_row = START + lead + 4
    cands = [inject(s, sky, t, beam, probe_row - lag, dm, wcode, index=float(beam % 7 - 3),
                    snr=20.0) for beam in range(trials)]
    if lead > 0:
        fill(s, sky, range(trials), START, lead)
        s.wait_ingest()

    entries = []
    beam = 0
    for period, low, high in sweeps:
        for sweep in range(low, high + 1):
            s.w_gate(1)
            s.packets([row(sky, beam, START + lead + i) for i in range(4)])
            s.wait(4 * (samples + 2) + 100)
            # the gate opens at the second edge after the sync and the sequence
            # beat is taken at edge idle + 2, so idle is the sweep position
            s.sync()
            s.packets([row(sky, beam, probe_row, idle=sweep, contested=True)])
            s.w_gate(period, opening)
            s.wait_ingest()
            s.w_gate(0)
            s.read(m.REG_COUNTER0 + 4 * m.CNT_NOBUF)
            entries.append({"beam": beam, "seq": probe_row, "period": period, "sweep": sweep,
                            "tag": cands[beam].tag, "read": len(s.block.apb_expect) - 1,
                            "dram": probe_beats(s, beam, probe_row)})
            beam += 1

    last = probe_row - lag + big_d + on + guard + post - 1
    fill(s, sky, range(trials), probe_row + 1, last - probe_row + 1)
    s.wait_ingest()
    s.candidates(cands)
    s.wait_records()
    s.counters([m.CNT_NOBUF, m.CNT_INVALID_RANGE, m.CNT_GAP])
    layout = s.block.layout
    s.timing["rowbuf"] = {
        "base": layout.base, "stride": layout.stride, "depth": layout.depth,
        "sb_channels": layout.sb_channels, "subbands": subbands,
        "gen_start": {str(b): START for b in range(trials)}, "trials": entries,
    }
    for name in ("free", "band", "held"):
        s.target("rowbuf_%s" % name, ">=", 1)


def probe_beats(s, beam, seq):
    """Address and content of every beat of a row, as it lies in DRAM when written."""
    layout = s.block.layout
    ring = s.block.ring.beams[beam]
    data = s.block.rows[beam][(ring.gen, seq)]
    slot = m.seq_diff(seq, ring.gen_start) % layout.depth
    beats = []
    for j in range(layout.subbands):
        piece = data[j * layout.sb_channels:(j + 1) * layout.sb_channels]
        for o in range(0, layout.sb_channels, m.BEAT_BYTES):
            beats.append([layout.address(beam, j, slot) + o,
                          piece[o:o + m.BEAT_BYTES].tobytes().hex()])
    return beats


def intake_stall(s, p):
    """A full queue, a stalled record port and a full drop record buffer while
    candidates keep arriving back to back, with a layout bump and its hold in
    the same window."""
    t0 = tables_for(s, subbands=16, sb_channels=32)
    t1 = tables_for(s, subbands=8, sb_channels=64, seed_offset=3)
    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    depth = 128
    beams = range(4)
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t0, depth, vector=False)
    fill(s, sky, beams, START, 40)
    s.wait_ingest()
    s.load_bank(1, t1)

    # 64 entries waiting for rows fill the queue
    waiting = [s.candidate(i % 4, START + 60 + 4 * (i // 4), 0, 4, snr=100 + i)
               for i in range(64)]
    s.candidates(waiting)
    s.wait_cands()

    # refused candidates fill the drop record buffer behind the stalled port (beam 40 fails
    # BAD_PARAM, beam 10 never started fails GENERATION)
    s.sink(100)
    s.candidates([s.candidate(40 if i % 2 else 10, START + 20, 0, 4, snr=50)
                  for i in range(DROP_BUFFER)])
    s.wait_cands()
    s.wait(p.get("lead", 100))

    # the bump drops every queued entry while the buffer is full and candidates keep coming
    if not s.switch():
        raise ScenarioError("switch to bank 1 refused")
    s.candidates([s.candidate(40 if i % 2 else 10, START + 30, 0, 4, snr=60)
                  for i in range(p.get("flood", 24))])
    s.wait(p.get("stall", 400))

    # the port takes records slowly, so the buffer fills again after each one
    s.sink(p.get("drain", 90))
    s.wait(p.get("slow", 3000))
    s.sink(0)
    s.wait_records()
    s.counters([m.CNT_CAND_IN, m.CNT_DROP, m.CNT_DROP_REASON0 + m.DROP_GENERATION,
                m.CNT_DROP_REASON0 + m.DROP_BAD_PARAM, m.CNT_GEN_BUMP])


def intake_backlog(s, p):
    """Candidates back to back, each evicting the lowest entry of a full queue,
    while dispatch claims entries that become ready meanwhile. Admission waits
    through every claim, so the intake pipeline backs up to its first stage."""
    t = tables_for(s, subbands=16, sb_channels=32)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    depth = 128
    ready = p.get("ready", 16)
    heads = p.get("heads", 1200)
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, depth, vector=False)
    fill(s, sky, range(4), START, 41)
    s.wait_ingest()

    # the highest entries wait for two rows of beam 0, the lowest for rows far ahead
    fillers = [s.candidate(0, START + 38, 0, 4, snr=60000 + i) for i in range(ready)]
    waiters = [s.candidate(1 + i % 3, START + 100, 0, 4, snr=100 + i)
               for i in range(m.QUEUE_ENTRIES - ready)]
    s.candidates(fillers + waiters)
    s.wait_cands()

    # every head evicts the lowest entry unless a dispatch has just left room, and the ready
    # entries are all dispatched within the flood (about 2,500 of its 4,800 cycles), so the
    # lowest heads - ready entries are evicted whatever the timing. The model's own rule
    # refuses to predict a full queue that holds ready entries, so it is set aside here.
    block = s.block
    block.queue_decision = lambda job, admitted, certain: None
    flood = [s.candidate(1 + i % 3, START + 100 + i % 8, 0, 4, snr=1000 + i)
             for i in range(heads)]
    s.candidates(flood)
    s.packets([Packet(0, START + 41 + i, sky.row(0, START + 41 + i)) for i in range(2)])
    s.wait_cands()
    del block.queue_decision
    order = sorted([j for j in block.queue if not j.done and j.cand.snr < 60000],
                   key=lambda j: j.cand.snr)
    for victim in order[:heads - ready]:
        victim.evicted = True
        victim.done = True
        block.queue.remove(victim)
        victim.variants = [drop_variant(v, m.DROP_EVICTED) for v in victim.variants]
        block.count_drop(m.DROP_EVICTED)
        block.record_drops(victim)
        block.unresolved.append(victim)

    # the rows of the entries left in the queue
    fill(s, sky, range(1, 4), START + 41, 70)
    s.wait_ingest()
    s.wait_records()
    s.counters([m.CNT_CAND_IN, m.CNT_ADMIT, m.CNT_DISPATCH, m.CNT_RESULT,
                m.CNT_DROP_REASON0 + m.DROP_EVICTED])


TIMING_SCENARIOS = {
    "beam-start": beam_start,
    "rowbuf-place": rowbuf_place,
    "intake-stall": intake_stall,
    "intake-backlog": intake_backlog,
}
