"""Directed top-level cases of the per-subband arrival and the DM fit.

The model gives every record its expected value. Each case also writes the
property it is about to arrival_checks.json, and running this file on the
case directory checks that property on the records the testbench saw."""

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

CHECK_FILE = "arrival_checks.json"
BRIGHT_SIGMA = 1.0
BRIGHT_SNR = 600.0
PULSE_WIDTH = 4
WIDE_CODE = 3
# a predicted centroid this far inside or outside the ARRIVAL threshold decides the flag
CUT_MARGIN = 0.75
# sweep: recovered DM offsets within this many errors of the injected ones, plus a floor
SWEEP_SIGMAS = 5.0
SWEEP_FLOOR = 0.002
SWEEP_SLOPE_TOL = 0.02
MODE_NAMES = {m.DELAY_NEAREST: "nearest", m.DELAY_LINEAR: "linear"}


# bank loads with the arrival tables

def arrival_tables(t, edges=None, refs=None):
    """EDGE of every entry (default a quarter row) and REF_DELAY (default the subband means)."""
    t.arrival_edge = list(edges) if edges is not None else [64] * ta.EDGE_ENTRIES
    t.edges = list(t.arrival_edge)
    t.ref_delay = None if refs is None else [int(r) for r in refs]
    if t.ref_delays() != (list(refs) if refs is not None else ta.mean_constants(
            t.delay, t.subbands, t.sb_channels)):
        raise ValueError("REF_DELAY of the tables differs from the case's")
    return t


def switch_to(s, t):
    """Load the inactive bank once the records of the active one are out, and switch."""
    s.wait_records()
    s.load_bank(1 - s.block.active, t)
    s.switch()
    s.wait(16)


# pulses

def pulse(s, sky, t, beam, seq, dm, wcode, offset=0.0, width=None, snr=BRIGHT_SNR, index=0.0,
          sigma=BRIGHT_SIGMA):
    """A box pulse of the given width, centred in the window at the true DM dm + offset."""
    from hvf_stim import Burst, power_law, snr_level
    on, pre, post, guard = t.windows[wcode]
    width = width or on
    level = snr_level(t, (on, pre, post, guard), sigma, index, 0.0, snr, t.sb_channels)
    amplitude = power_law(t, level, index) * on / width
    start = t.arrivals(dm + offset) + (on - width) / 2.0
    sky.add_burst(Burst(beam, seq, dm, wcode, amplitude, None, width, placement="box",
                        arrivals=start))
    return start


def window_starts(t, dm):
    """Start of every channel's window after s, in rows."""
    if t.delay_mode == m.DELAY_LINEAR:
        shift = m.CONST_FRAC - m.DFRAC
        d8 = (dm * t.delay + (1 << (shift - 1))) >> shift
        return np.minimum(d8, m.largest_delay8(dm, t.c_max)) / 256.0
    delays, _ = t.delays(dm)
    return delays.astype(np.float64)


def centroids(t, dm, wcode, start, width, exact=False):
    """Per subband, the mean over its channels of the centroid of the pulse part inside the
    window, in rows after the window's middle. An exact window starts at the table's delay
    instead of the bank's placement."""
    on = t.windows[wcode][0]
    window = t.arrivals(dm) if exact else window_starts(t, dm)
    low = np.maximum(start, window)
    high = np.minimum(start + width, window + on)
    inside = np.clip(high - low, 0.0, None)
    centre = np.where(inside > 0, 0.5 * (low + high), window + on / 2.0) - (window + on / 2.0)
    return centre.reshape(t.subbands, t.sb_channels).mean(axis=1)


def reach(t, seq, dm, wcode):
    on, pre, post, guard = t.windows[wcode]
    big_d = m.largest_delay(dm, t.c_max, t.delay_mode)
    return seq + big_d + on + 1 + guard + post


class Checks:
    """Properties of each case, written beside the model's expectation."""

    def __init__(self, s):
        self.s = s
        self.tags = {}
        self.groups = {}

    def add(self, cand, mode, **checks):
        checks["mode"] = mode
        self.tags[str(cand.tag)] = checks

    def group(self, name, **values):
        self.groups[name] = values

    def write(self):
        with open(os.path.join(self.s.outdir, CHECK_FILE), "w") as f:
            json.dump({"tags": self.tags, "groups": self.groups}, f, indent=1,
                      default=lambda v: v.item() if hasattr(v, "item") else float(v))


def bank_pair(s, wcode_edges, seed_offset=0, **kw):
    """Nearest and linear tables with the same constants, windows and edges."""
    from scenarios import tables_for
    out = []
    for mode in (m.DELAY_NEAREST, m.DELAY_LINEAR):
        t = tables_for(s, delay_mode=mode, seed_offset=seed_offset, **kw)
        edges = [64] * ta.EDGE_ENTRIES
        for code, value in wcode_edges(mode).items():
            edges[code] = value
        out.append(arrival_tables(t, edges))
    return out


def pulse_edges(mode):
    """Half the 4-row pulse, plus a row in linear mode, on the wide entry."""
    return {WIDE_CODE: 256 * (PULSE_WIDTH // 2) + (256 if mode == m.DELAY_LINEAR else 0)}


# cases

def window_one(s, p):
    """W = 1 in both delay modes: every measured subband ARRIVAL, tau and err_tau 0, and
    in linear mode a DM fit of no subband, DM_SINGULAR with zeros."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject, span
    nearest, linear = bank_pair(s, lambda mode: {2: 0})
    sky = Sky(nearest.channels, s.seed, sigma=SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(nearest, 256, vector=True)
    dms = (0, 3, 7, 12)
    bursts = [(beam, START + 40 + 4 * beam, dm) for beam, dm in enumerate(dms)]
    cands = [inject(s, sky, nearest, beam, seq, dm, 2, index=float(beam - 2), snr=30.0)
             for beam, seq, dm in bursts]
    last = max(span(linear, c.seq, c.dm, 2)[1] for c in cands)
    fill(s, sky, range(len(dms)), START, last - START + 2)
    s.wait_ingest()
    s.candidates(cands)
    for c in cands:
        checks.add(c, m.DELAY_NEAREST, all_arrival=True, tau_zero=True, dm_zero=True)
    switch_to(s, linear)
    again = [s.candidate(beam, seq, dm, 2, snr=300) for beam, seq, dm in bursts]
    s.candidates(again)
    for c in again:
        checks.add(c, m.DELAY_LINEAR, all_arrival=True, tau_zero=True, dm_singular=0)
    s.wait_records()
    checks.group("measured", least=8 * len(dms))
    checks.write()


def window_two(s, p):
    """W = 2 with no edge margin: in linear mode every measured subband ARRIVAL and the DM
    fit DM_SINGULAR, in nearest mode a centred pulse keeps every subband clear of ARRIVAL."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject, span
    nearest, linear = bank_pair(s, lambda mode: {4: 0})
    sky = Sky(nearest.channels, s.seed, sigma=SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(nearest, 256, vector=True)
    dms = (0, 5, 9, 14)
    bursts = [(beam, START + 40 + 3 * beam, dm) for beam, dm in enumerate(dms)]
    cands = [inject(s, sky, nearest, beam, seq, dm, 4, index=float(1 - beam), snr=40.0)
             for beam, seq, dm in bursts]
    last = max(span(linear, c.seq, c.dm, 4)[1] for c in cands)
    fill(s, sky, range(len(dms)), START, last - START + 2)
    s.wait_ingest()
    s.candidates(cands)
    for c in cands:
        checks.add(c, m.DELAY_NEAREST, no_arrival=True, dm_zero=True)
    switch_to(s, linear)
    again = [s.candidate(beam, seq, dm, 4, snr=400) for beam, seq, dm in bursts]
    s.candidates(again)
    for c in again:
        checks.add(c, m.DELAY_LINEAR, all_arrival=True, dm_singular=0)
    s.wait_records()
    checks.group("measured", least=8 * len(dms))
    checks.write()


def window_cut(s, p):
    """A pulse four rows wide in a 16-row window, moved by a DM offset so that the window
    cuts it in the subbands of largest delay: ARRIVAL on those, the spectral fit keeping
    them, and in linear mode the DM fit leaving them out."""
    from hvf_stim import Sky
    from scenarios import START, fill
    nearest, linear = bank_pair(s, pulse_edges)
    sky = Sky(nearest.channels, s.seed, sigma=BRIGHT_SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(nearest, 512, vector=True)
    offset = p.get("offset", 5.0)
    dm = 12
    bursts = []
    for beam, sign in enumerate((1.0, -1.0)):
        seq = START + 100 + 7 * beam
        start = pulse(s, sky, nearest, beam, seq, dm, WIDE_CODE, sign * offset, PULSE_WIDTH)
        bursts.append((beam, seq, start))
    last = max(reach(linear, seq, dm, WIDE_CODE) for _, seq, _ in bursts)
    fill(s, sky, range(len(bursts)), START, last - START + 2)
    s.wait_ingest()
    on = nearest.windows[WIDE_CODE][0]
    cut_seen = 0
    for t, first in ((nearest, True), (linear, False)):
        if not first:
            switch_to(s, t)
        edge = t.arrival_edge[WIDE_CODE] / 256.0
        threshold = on / 2.0 - edge
        cands = []
        for beam, seq, start in bursts:
            cand = s.candidate(beam, seq, dm, WIDE_CODE, snr=2000 + beam)
            cands.append(cand)
            tau = centroids(t, dm, WIDE_CODE, start, PULSE_WIDTH)
            flagged = [j for j in range(t.subbands) if abs(tau[j]) > threshold + CUT_MARGIN]
            clear = [j for j in range(t.subbands) if abs(tau[j]) < threshold - CUT_MARGIN]
            cut_seen += len(flagged)
            extra = {"dm_fit": True} if t.delay_mode == m.DELAY_LINEAR else {"dm_zero": True}
            checks.add(cand, t.delay_mode, arrival_on=flagged, arrival_off=clear,
                       spectral_count=True, least_on=1, **extra)
        s.candidates(cands)
    if cut_seen < 4:
        from hvf_session import ScenarioError
        raise ScenarioError("the offset cuts too few subbands (%d)" % cut_seen)
    s.wait_records()
    checks.write()


def single_subband(s, p):
    """One usable subband in linear mode (DM_SINGULAR, zeros, count 1), every REF_DELAY
    equal (DM_SINGULAR from the determinant with every subband used), and the one subband
    in nearest mode (no DM fit, DM_SINGULAR clear)."""
    from hvf_stim import Sky
    from scenarios import SIGMA, START, fill, inject, span, tables_for
    keep = p.get("subband", 5)
    masked = []
    for mode in (m.DELAY_LINEAR, m.DELAY_NEAREST):
        t = arrival_tables(tables_for(s, delay_mode=mode))
        for j in range(t.subbands):
            if j != keep:
                t.mask[j * t.sb_channels:(j + 1) * t.sb_channels] = True
        masked.append(t)
    flat = tables_for(s, delay_mode=m.DELAY_LINEAR)
    level = int(np.asarray(flat.delay, dtype=np.int64).mean())
    arrival_tables(flat, refs=[level] * flat.subbands)
    sky = Sky(flat.channels, s.seed, sigma=SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(masked[0], 256, vector=True)
    bursts = [(beam, START + 40 + 5 * beam, dm) for beam, dm in enumerate((4, 10))]
    cands = [inject(s, sky, flat, beam, seq, dm, 0, index=-1.0, snr=40.0)
             for beam, seq, dm in bursts]
    last = max(span(flat, c.seq, c.dm, 0)[1] for c in cands) + 1
    fill(s, sky, range(len(bursts)), START, last - START + 2)
    s.wait_ingest()
    s.candidates(cands)
    for c in cands:
        checks.add(c, m.DELAY_LINEAR, dm_singular=1, measured_least=1)
    for t, mode, check in ((flat, m.DELAY_LINEAR, {"dm_singular": "unflagged"}),
                           (masked[1], m.DELAY_NEAREST, {"dm_zero": True})):
        switch_to(s, t)
        again = [s.candidate(beam, seq, dm, 0, snr=500 + beam) for beam, seq, dm in bursts]
        s.candidates(again)
        for c in again:
            checks.add(c, mode, measured_least=1, **check)
    s.wait_records()
    checks.write()


def dm_low(s, p):
    """DM code 0 and 1 in both modes with the pulse at its table delay: the linear DM fit
    recovers no offset and the arrival in the middle of the window, and nearest mode reports
    its per-subband arrival bias."""
    from hvf_stim import Sky
    from scenarios import START, fill
    nearest, linear = bank_pair(s, pulse_edges)
    sky = Sky(nearest.channels, s.seed, sigma=BRIGHT_SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(nearest, 256, vector=True)
    on = nearest.windows[WIDE_CODE][0]
    bursts = []
    for beam, dm in enumerate((0, 1, 0, 1)):
        seq = START + 100 + 3 * beam
        start = pulse(s, sky, nearest, beam, seq, dm, WIDE_CODE, 0.0, PULSE_WIDTH,
                      index=float(beam - 1))
        bursts.append((beam, seq, dm, start))
    last = max(reach(linear, seq, dm, WIDE_CODE) for _, seq, dm, _ in bursts)
    fill(s, sky, range(len(bursts)), START, last - START + 2)
    s.wait_ingest()
    for t in (nearest, linear):
        if t is linear:
            switch_to(s, t)
        cands = []
        for beam, seq, dm, start in bursts:
            cand = s.candidate(beam, seq, dm, WIDE_CODE, snr=3000 + beam)
            cands.append(cand)
            truth = list(centroids(t, dm, WIDE_CODE, start, PULSE_WIDTH, exact=True))
            if t is linear:
                checks.add(cand, t.delay_mode, no_arrival=True, dm_fit=True,
                           dm_offset=[0.0, SWEEP_SIGMAS, SWEEP_FLOOR],
                           arrival_offset=[on / 2.0, SWEEP_SIGMAS, SWEEP_FLOOR],
                           true_tau=truth, label="dm%d" % dm)
            else:
                checks.add(cand, t.delay_mode, no_arrival=True, dm_zero=True,
                           true_tau=truth, label="dm%d" % dm)
        s.candidates(cands)
    s.wait_records()
    checks.write()


def dm_sweep(s, p):
    """A sweep of the DM offset at high S/N over the same bursts in both modes: recovered
    against injected offset in linear mode, and the per-subband arrival bias of nearest mode."""
    from hvf_stim import Sky
    from scenarios import START, fill
    nearest, linear = bank_pair(s, pulse_edges)
    sky = Sky(nearest.channels, s.seed, sigma=BRIGHT_SIGMA)
    checks = Checks(s)
    s.memory(20, 60, 1, 1, 0, 0, 0)
    s.bring_up(nearest, 512, vector=True)
    count = p.get("count", 16)
    limit = p.get("limit", 1.5)
    dm = p.get("dm", 10)
    rng = np.random.default_rng(s.seed)
    offsets = np.linspace(-limit, limit, count) + rng.uniform(-0.02, 0.02, count)
    beams = p.get("beams", 8)
    bursts = []
    for i, offset in enumerate(offsets):
        beam = i % beams
        seq = START + 100 + 160 * (i // beams) + 3 * beam
        start = pulse(s, sky, nearest, beam, seq, dm, WIDE_CODE, float(offset), PULSE_WIDTH)
        bursts.append((beam, seq, float(offset), start))
    last = max(reach(linear, seq, dm, WIDE_CODE) for _, seq, _, _ in bursts)
    fill(s, sky, range(beams), START, last - START + 2)
    s.wait_ingest()
    for t in (nearest, linear):
        if t is linear:
            switch_to(s, t)
        cands = []
        for beam, seq, offset, start in bursts:
            cand = s.candidate(beam, seq, dm, WIDE_CODE, snr=4000)
            cands.append(cand)
            truth = list(centroids(t, dm, WIDE_CODE, start, PULSE_WIDTH, exact=True))
            if t is linear:
                checks.add(cand, t.delay_mode, no_arrival=True, dm_fit=True, sweep=offset,
                           true_tau=truth, label="sweep")
            else:
                checks.add(cand, t.delay_mode, no_arrival=True, dm_zero=True,
                           true_tau=truth, label="sweep")
        s.candidates(cands)
    s.wait_records()
    checks.group("sweep", sigmas=SWEEP_SIGMAS, floor=SWEEP_FLOOR, slope=SWEEP_SLOPE_TOL)
    checks.write()


ARRIVAL_SCENARIOS = {
    "arrival-w1": window_one,
    "arrival-w2": window_two,
    "arrival-cut": window_cut,
    "arrival-single": single_subband,
    "arrival-dm-low": dm_low,
    "arrival-dm-sweep": dm_sweep,
}


# checks on the records seen

class Seen:
    def __init__(self, words, vector):
        self.words = words
        self.vector = vector
        self.w1 = m.unpack_word1(words[1])
        self.res = ta.unpack_result(words) if len(words) == ta.RESULT_WORDS else None
        self.subbands = [] if vector is None else [ta.vector_subband(vector, j)
                                                   for j in range(ta.subband_count(vector))]

    def measured(self):
        return [j for j, g in enumerate(self.subbands) if ta.measured(g["f"], g["q"], g["flags"])]


def read_records(outdir):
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
        if head["type"] != m.REC_RESULT:
            continue
        vector = None
        if i + 1 < len(stream) and m.unpack_word0(stream[i + 1][0])["type"] == m.REC_VECTOR:
            vector = stream[i + 1]
        out[head["tag"]] = Seen(words, vector)
    return out


class Verdict:
    def __init__(self):
        self.errors = 0
        self.figures = {}

    def error(self, text):
        self.errors += 1
        print("Error: " + text)

    def figure(self, name, value):
        self.figures[name] = value
        print("FIGURE %s %.6f" % (name, value))


def check_tag(tag, want, seen, verdict, totals):
    if seen.vector is None or seen.res is None:
        verdict.error("host tag %d: no result of %d words with its vector" % (tag,
                                                                            ta.RESULT_WORDS))
        return
    if seen.w1["delay_mode"] != want["mode"]:
        verdict.error("host tag %d: delay mode %d, the case used %d" % (tag, seen.w1["delay_mode"],
                                                                       want["mode"]))
    res = seen.res
    measured = seen.measured()
    totals["measured"] = totals.get("measured", 0) + len(measured)
    flags = [g["flags"] for g in seen.subbands]
    arrival = [j for j in measured if flags[j] & ta.FLAG_ARRIVAL]
    name = "host tag %d" % tag
    if len(measured) < want.get("measured_least", 1):
        verdict.error("%s: %d measured subbands, the case needs %d" % (
            name, len(measured), want.get("measured_least", 1)))
    if want.get("all_arrival") and arrival != measured:
        verdict.error("%s: ARRIVAL on subbands %s of the measured %s" % (name, arrival, measured))
    if want.get("no_arrival") and arrival:
        verdict.error("%s: ARRIVAL on subbands %s, the pulse is centred" % (name, arrival))
    for j in want.get("arrival_on", []):
        if not flags[j] & ta.FLAG_ARRIVAL:
            verdict.error("%s: subband %d flags %02x, ARRIVAL expected for a cut pulse"
                          % (name, j, flags[j]))
    for j in want.get("arrival_off", []):
        if flags[j] & ta.FLAG_ARRIVAL or j not in measured:
            verdict.error("%s: subband %d flags %02x, measured without ARRIVAL expected"
                          % (name, j, flags[j]))
    if len(want.get("arrival_on", [])) < want.get("least_on", 0):
        verdict.error("%s: the case cuts no subband" % name)
    if want.get("tau_zero"):
        moved = [j for j, g in enumerate(seen.subbands) if g["tau_raw"] or g["err_tau_raw"]]
        if moved:
            verdict.error("%s: tau or err_tau not 0 on subbands %s with W = 1" % (name, moved))
    if want.get("spectral_count"):
        usable = sum(1 for f in flags if not f & ~ta.FLAG_ARRIVAL)
        if seen.w1["count"] != usable:
            verdict.error("%s: subband count %d, %d subbands without a flag other than ARRIVAL"
                          % (name, seen.w1["count"], usable))
    raw = (res["dm_offset_raw"], res["dm_error_raw"], res["arrival_raw"],
           res["arrival_error_raw"], res["dm_chi2_raw"])
    clean = sum(1 for f in flags if f == 0)
    if want.get("dm_zero") and (any(raw) or res["dm_count"] or res["dm_singular"]):
        verdict.error("%s: nearest-mode DM fields %s, count %d, DM_SINGULAR %d"
                      % (name, " ".join("%x" % v for v in raw), res["dm_count"],
                         res["dm_singular"]))
    if "dm_singular" in want:
        count = clean if want["dm_singular"] == "unflagged" else want["dm_singular"]
        if not res["dm_singular"] or any(raw) or res["dm_count"] != count:
            verdict.error("%s: DM_SINGULAR %d, DM count %d, fields %s; expected DM_SINGULAR "
                          "with count %d and zeros" % (name, res["dm_singular"], res["dm_count"],
                                                       " ".join("%x" % v for v in raw), count))
    if want.get("dm_fit"):
        if res["dm_singular"] or res["dm_count"] != clean or clean < 2:
            verdict.error("%s: DM_SINGULAR %d with DM count %d, %d subbands without a flag"
                          % (name, res["dm_singular"], res["dm_count"], clean))
        if want.get("arrival_on") and res["dm_count"] + len(want["arrival_on"]) > len(measured):
            verdict.error("%s: DM count %d includes cut subbands (%d measured, %d cut)"
                          % (name, res["dm_count"], len(measured), len(want["arrival_on"])))
    for key, field, error in (("dm_offset", "dm_offset", "dm_error"),
                              ("arrival_offset", "arrival", "arrival_error")):
        if key in want:
            value, sigmas, floor = want[key]
            if abs(res[field] - value) > sigmas * res[error] + floor:
                verdict.error("%s: %s %.5f +- %.5f, the pulse gives %.5f"
                              % (name, key.replace("_", " "), res[field], res[error], value))
    if "true_tau" in want:
        for j in measured:
            bias = seen.subbands[j]["tau"] - want["true_tau"][j]
            key = "bias_%s_%s" % (MODE_NAMES[want["mode"]], want.get("label", ""))
            totals.setdefault(key, []).append(bias)
    if "sweep" in want and not res["dm_singular"]:
        totals.setdefault("sweep", []).append((want["sweep"], res["dm_offset"], res["dm_error"]))


def check_sweep(points, rule, verdict):
    injected = np.array([p[0] for p in points])
    got = np.array([p[1] for p in points])
    error = np.array([p[2] for p in points])
    residual = got - injected
    slope = float(np.polyfit(injected, got, 1)[0]) if len(points) > 1 else 0.0
    verdict.figure("dm_sweep_linear_count", len(points))
    verdict.figure("dm_sweep_linear_residual_rms", float(np.sqrt((residual ** 2).mean())))
    verdict.figure("dm_sweep_linear_residual_max", float(np.abs(residual).max()))
    verdict.figure("dm_sweep_linear_pull_rms", float(np.sqrt(((residual / error) ** 2).mean())))
    verdict.figure("dm_sweep_linear_error_mean", float(error.mean()))
    verdict.figure("dm_sweep_linear_slope", slope)
    for value, seen, sigma in points:
        print("sweep: injected %+.4f recovered %+.4f +- %.4f" % (value, seen, sigma))
    bad = [(v, g, e) for v, g, e in points if abs(g - v) > rule["sigmas"] * e + rule["floor"]]
    for value, seen, sigma in bad:
        verdict.error("DM offset %.4f +- %.4f recovered for %.4f injected" % (seen, sigma, value))
    if abs(slope - 1.0) > rule["slope"]:
        verdict.error("recovered DM offsets follow the injected ones with slope %.4f" % slope)


def main(outdir):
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
            verdict.error("host tag %d: no result" % tag)
            continue
        check_tag(tag, want, seen[tag], verdict, totals)
    groups = case["groups"]
    if "measured" in groups and totals.get("measured", 0) < groups["measured"]["least"]:
        verdict.error("%d measured subbands in the case, it needs %d"
                      % (totals.get("measured", 0), groups["measured"]["least"]))
    verdict.figure("arrival_measured_subbands", totals.get("measured", 0))
    for key, values in sorted(totals.items()):
        if key.startswith("bias_"):
            values = np.array(values)
            label = "arrival_bias_" + key[5:]
            verdict.figure(label + "_mean", float(values.mean()))
            verdict.figure(label + "_max", float(np.abs(values).max()))
    if "sweep" in groups:
        points = totals.get("sweep", [])
        if len(points) < 2:
            verdict.error("%d linear-mode DM fits in the sweep" % len(points))
        else:
            check_sweep(points, groups["sweep"], verdict)
    with open(os.path.join(outdir, "figures.txt"), "a") as f:
        f.writelines("%s %.6f\n" % item for item in sorted(verdict.figures.items()))
    if verdict.errors:
        print("Error: %d arrival checks failed" % verdict.errors)
        return 1
    return 0


if __name__ == "__main__":
    from scenarios_tail import check as check_tail
    arrival_status = main(sys.argv[1])
    sys.exit(check_tail(sys.argv[1]) or arrival_status)
