"""Top-level scenarios at the survey configuration: 4,096 channels in 16
subbands of 256 on the default build."""

import math

import numpy as np

import hvf_model as m
from hvf_session import ScenarioError
from hvf_stim import Sky, offset_burst, offset_limit, power_law, snr_level
from scenarios import SIGMA, START, fill, inject, tables_for
from scenarios_tail import longest_tail, scatter_scales, set_entry, set_scales

WINDOW_CODE = 7
DM_WINDOW_CODE = 8
MARGIN = 16
# candidates released at once stay below the 64 queue entries
BATCH = 48


def model_bank(s, tables):
    """The bank as the model holds it once the host has loaded these tables."""
    bank = m.Bank(s.build)
    for addr, data in tables.apb_writes(0):
        kind, index = bank.decode(addr - m.BANK_BASE[0])
        bank.write(kind, index, data)
    return bank


def subband_snr(bank, cand, rows):
    """S/N of every subband as the fit sees it: F over the square root of its variance."""
    window = bank.window[cand.wcode]
    big_d = m.largest_delay(cand.dm, bank.c_max, bank.delay_mode)
    delays, _ = m.channel_delays(bank, cand.dm, big_d)
    out = []
    for j in range(bank.subbands):
        sb = m.integrate_subband(bank, cand.beam, cand, window, delays, j, rows)
        if sb.flags or sb.f <= 0 or sb.q == 0:
            out.append(0.0)
            continue
        _, weight = m.log_domain(sb, window)
        out.append(math.sqrt(weight) / math.log(2))
    return out


def accuracy_survey(s, p):
    """Bursts over the index range in both fit modes and both delay modes, each
    kept only when every subband of the written data reaches the S/N floor.
    Every burst is a box at each channel's exact arrival. Nearest mode uses
    a window as wide as the box at the candidate's DM, so rows straddle its
    edges. Linear mode uses a wider window, with the box centred in it at a
    true DM that differs from the candidate's by a random offset, so the DM
    fit has a known answer."""
    count = p.get("count", 2000)
    beams = p.get("beams", 8)
    subbands = p.get("subbands", 16)
    sb_channels = p.get("sb_channels", 256)
    snr_floor = p.get("snr_floor", 5.0)
    snr_low, snr_high = p.get("snr", (5.0, 20.0))
    dm_max = p.get("dm_max", 4)
    per_beam_max = p.get("chunk", 12)
    depth = p.get("depth", 256)
    delay_modes = p.get("delay_modes", [m.DELAY_NEAREST, m.DELAY_LINEAR])
    placement = p.get("placement", "box")
    dm_window = p.get("dm_window", (8, 4, 4, 1))
    dm_width = p.get("dm_width", 2)
    # two rows of clearance keep ARRIVAL, whose margin is one row past the box, out of reach
    dm_clearance = p.get("dm_clearance", 2.0)
    pull_range = p.get("dm_pull_range", (0.8, 1.25))
    # bursts per phase when they are not shared equally
    phase_counts = p.get("phase_counts")
    # TAIL of entries 7 and 8, with SCALE following f^-4
    tails = p.get("tails", (0, 0))

    phases = []
    for mode in delay_modes:
        for fit_mode, det_thresh in ((0, 16), (1, 1)):
            phases.append(tables_for(s, subbands=subbands, sb_channels=sb_channels,
                                     fit_mode=fit_mode, det_thresh=det_thresh, delay_mode=mode))
    t0 = phases[0]
    for t in phases:
        t.gain = t0.gain.copy()
        set_entry(t, WINDOW_CODE, 2, 4, 4, 1, tails[0])
        set_entry(t, DM_WINDOW_CODE, *dm_window, tail=tails[1], width=dm_width)
        if any(tails):
            set_scales(t, scatter_scales(t))
    # a pulse at its exact arrival reaches one row past its whole-row delay
    largest = max(m.largest_delay(dm_max, t0.c_max, mode) for mode in delay_modes) + 1

    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    rng = np.random.default_rng(s.seed)
    # offsets come from a stream of their own, so the nearest-mode bursts stay as they were
    offsets = np.random.default_rng(s.seed + 1)
    s.memory(20, 80, 1, 1, 0, 0, 0)
    s.bring_up(t0, depth, margin=MARGIN, vector=True)

    # the first MARGIN rows of a ring are too old to admit, so no burst is placed there
    fill(s, sky, range(beams), START, MARGIN)
    start = START + MARGIN
    lowest = math.inf
    rejected = 0
    injected = {}
    limits = []
    for phase, t in enumerate(phases):
        if phase:
            s.load_bank(phase % 2, t)
            s.switch()
            s.wait(64)
        bank = model_bank(s, t)
        linear = t.delay_mode == m.DELAY_LINEAR
        wcode = DM_WINDOW_CODE if linear else WINDOW_CODE
        on, pre, post, guard = t.windows[wcode]
        # neighbours on one beam keep their on-pulses out of each other's off-pulse rows
        spacing = on + longest_tail(t, wcode) + guard + max(pre, post) + largest
        lead = pre + guard + 2
        # every burst of a fill must still be in the ring, MARGIN rows clear of its oldest row
        chunk = min(per_beam_max, (depth - MARGIN - lead - largest) // spacing)
        limit = offset_limit(t, t.windows[wcode], dm_width, dm_clearance) if linear else 0.0
        if linear:
            limits.append(limit)
        if phase_counts:
            wanted = phase_counts[phase]
        else:
            wanted = (count * (phase + 1)) // len(phases) - (count * phase) // len(phases)
        while wanted:
            # a quarter more bursts than needed, for those below the floor
            per_beam = min(chunk, math.ceil(1.25 * wanted / beams))
            cands = []
            bursts = {}
            for k in range(per_beam):
                for beam in range(beams):
                    index = float(rng.uniform(-10.0, 10.0))
                    curvature = float(rng.uniform(-20.0, 20.0)) if t.fit_mode else 0.0
                    snr = float(rng.uniform(snr_low, snr_high))
                    dm = int(rng.integers(0, dm_max + 1))
                    seq = start + lead + spacing * k
                    if linear:
                        offset = float(offsets.uniform(-limit, limit))
                        level = snr_level(t, t.windows[wcode], SIGMA, index, curvature, snr,
                                          t.sb_channels, width=dm_width)
                        burst = offset_burst(t, beam, seq, dm, wcode,
                                             power_law(t, level, index, curvature), dm_width,
                                             offset, placement=placement)
                        sky.add_burst(burst)
                        cands.append(s.candidate(beam, seq, dm, wcode, snr=int(snr * 10)))
                    else:
                        cands.append(inject(s, sky, t, beam, seq, dm, wcode, index=index,
                                            curvature=curvature, snr=snr, placement=placement))
                        burst = sky.bursts[-1]
                    injected[cands[-1].tag] = index
                    bursts[cands[-1].tag] = burst
            rows = lead + spacing * per_beam + largest
            packets = s.rows(sky, range(beams), start, rows)
            s.packets(packets)
            s.wait_ingest()
            # every burst of this fill ends inside it
            sky.bursts.clear()

            data = {(pk.beam, pk.seq): pk.samples for pk in packets}
            kept = []
            for cand in cands:
                if len(kept) == wanted:
                    break
                snr = min(subband_snr(bank, cand, lambda r, b=cand.beam: data[(b, r)]))
                if snr < snr_floor:
                    rejected += 1
                    continue
                lowest = min(lowest, snr)
                kept.append(cand)
                s.injected_only(cand.tag, injected[cand.tag])
                s.injected_dm(cand.tag, bursts[cand.tag], t)
            for i in range(0, len(kept), BATCH):
                s.candidates(kept[i:i + BATCH])
                s.wait_records()
            for cand in kept:
                if any(alt["kind"] != "result" for alt in s.block.expect[cand.tag]["alts"]):
                    raise ScenarioError("burst with tag %d would not be measured" % cand.tag)
            wanted -= len(kept)
            start += rows
    s.wait_ingest()
    s.figure("snr_lowest", lowest)
    s.figure("bursts_rejected", rejected)
    if limits:
        s.figure("dm_offset_limit", min(limits))
        s.target_range("dm_pull_rms", *pull_range)


SURVEY_SCENARIOS = {
    "accuracy-survey": accuracy_survey,
}
