"""Directed top-level scenario of gaps directly followed by short and long
rows, which fill the invalid-range table and retire its entries in order."""

import hvf_model as m
from hvf_block import ScenarioError
from hvf_stim import Packet, Sky
from scenarios import SIGMA, START, inject, tables_for

DEPTH = 128
UNIT = 12
UNITS = 8
PROBED = [0, 1, 2, 3]
FILLERS = [4, 5, 6, 7]
WCODE = 4
DM = 8
# pairs retired by the ranges of the second step
RETIRED = 6


def gap_length(unit, beam):
    return 1 + (unit + 2 * beam) % 3


def unit_packets(sky, beam, unit, samples):
    """A good row, a gap, a short or long row and good rows up to the next unit."""
    base = START + UNIT * unit
    invalid = base + gap_length(unit, beam) + 1
    kind = "short" if (unit + beam) % 2 == 0 else "long"
    out = [Packet(beam, base, sky.row(beam, base))]
    out.append(Packet(beam, invalid, sky.row(beam, invalid), kind=kind, cut=samples // 2,
                      extra=5))
    out += [Packet(beam, r, sky.row(beam, r)) for r in range(invalid + 1, base + UNIT)]
    return out


def clear_row(unit, beam):
    """First row after the unit's range."""
    return START + UNIT * unit + gap_length(unit, beam) + 2


class Fillers:
    """Pairs of one missing row and a short or long row on beams without candidates."""

    def __init__(self, sky):
        self.sky = sky
        self.next = {beam: None for beam in FILLERS}
        self.count = 0

    def pairs(self, count):
        out = []
        for _ in range(count):
            beam = FILLERS[self.count % len(FILLERS)]
            if self.next[beam] is None:
                out.append(Packet(beam, START, self.sky.row(beam, START)))
                self.next[beam] = START + 1
            invalid = self.next[beam] + 1
            kind = "long" if self.count % 2 else "short"
            out.append(Packet(beam, invalid, self.sky.row(beam, invalid), kind=kind, cut=3,
                              extra=2))
            out.append(Packet(beam, invalid + 1, self.sky.row(beam, invalid + 1)))
            self.next[beam] = invalid + 2
            self.count += 1
        return out


def range_pairs(s, p):
    """Gaps each directly followed by a short or long row on four beams fill
    the table of 32 ranges, one range a pair. Ranges of other beams then
    retire the oldest pairs one by one, and a ring lap makes one beam's
    entries dead, so that they are retired first. After each step the
    oldest valid row of every beam is probed from both sides."""
    t = tables_for(s)
    sky = Sky(t.channels, s.seed, sigma=SIGMA)
    samples = t.channels // 4
    _, pre, _, guard = t.windows[WCODE]
    lead = pre + guard
    if UNITS * len(PROBED) != m.INVALID_RANGES:
        raise ScenarioError("the pairs of the probed beams must fill the table exactly")
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t, DEPTH, margin=0, vector=True)

    # oldest valid row of each probed beam after each step, in the order the pairs retire
    order = [(unit, beam) for unit in range(UNITS) for beam in PROBED]
    oldest_after_b = {beam: START for beam in PROBED}
    for unit, beam in order[:RETIRED]:
        oldest_after_b[beam] = clear_row(unit, beam)
    lap_beam = PROBED[-1]
    last_range_row = clear_row(UNITS - 1, lap_beam) - 1
    # the lap ends with a short row, which moves issued and so oldest valid
    lap_end = last_range_row + DEPTH + 2
    oldest_after_c = dict(oldest_after_b)
    live = [e for e in order[RETIRED:] if e[1] != lap_beam]
    for unit, beam in live[:2]:
        oldest_after_c[beam] = clear_row(unit, beam)
    oldest_after_c[lap_beam] = lap_end + 1 - DEPTH

    # bursts of the admitted probes, placed before their rows are made
    def probe(beam, first, dm=0, index=0.0):
        return inject(s, sky, t, beam, first + lead, dm, WCODE, index=index, snr=20.0)

    at_start = [s.candidate(beam, START + lead, 0, WCODE) for beam in PROBED]
    crossing = probe(0, clear_row(0, 0), DM, index=-2.0)
    admit_b = [probe(beam, oldest_after_b[beam], DM if beam == 2 else 0, index=beam - 1.5)
               for beam in PROBED]
    admit_c = [probe(beam, oldest_after_c[beam], DM if beam == 1 else 0, index=1.5 - beam)
               for beam in PROBED]

    # counter 1, then each beam's row before its oldest valid and the admitted probes
    def probe_oldest(oldest, admitted):
        s.wait_ingest()
        s.counters([m.CNT_INVALID_RANGE])
        expired = [s.candidate(beam, oldest[beam] - 1 + lead, 0, WCODE) for beam in PROBED]
        s.candidates(expired + admitted)
        s.wait_records()

    # step a: 32 pairs, no retirement
    for unit in range(UNITS):
        for beam in PROBED:
            s.packets(unit_packets(sky, beam, unit, samples))
    s.wait_ingest()
    s.counters([m.CNT_INVALID_RANGE, m.CNT_SHORT, m.CNT_LONG])
    s.candidates(at_start + [crossing])
    s.wait_records()

    # step b: more ranges retire as many of the oldest pairs
    fillers = Fillers(sky)
    s.packets(fillers.pairs(RETIRED))
    probe_oldest(oldest_after_b, admit_b)

    # step c: the lap leaves the lapped beam's pairs dead, so they go before the oldest live;
    # with the lap's own short row, two of the new ranges retire live pairs
    s.packets([Packet(lap_beam, r, sky.row(lap_beam, r))
               for r in range(START + UNIT * UNITS, lap_end)])
    s.packets([Packet(lap_beam, lap_end, sky.row(lap_beam, lap_end), kind="short", cut=1)])
    s.wait_ingest()
    dead = UNITS - 1
    s.packets(fillers.pairs(dead - 1 + 2))
    probe_oldest(oldest_after_c, admit_c)
    s.counters([m.CNT_INVALID_RANGE, m.CNT_SHORT, m.CNT_LONG, m.CNT_ADMIT, m.CNT_GAP,
                m.CNT_DROP_REASON0 + m.DROP_EXPIRED])


RANGE_SCENARIOS = {
    "range-pairs": range_pairs,
}
