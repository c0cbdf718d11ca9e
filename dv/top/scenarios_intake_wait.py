"""Directed top-level scenario of a candidate that waits before its checks
while the ring of its beam changes."""

import hvf_model as m
from hvf_block import ScenarioError
from hvf_stim import Packet, Sky
from scenarios import SIGMA, START, fill, inject, tables_for

DEPTH = 64
FILLED = 20
# rows of the gap that the short packet reveals during the hold
GAP = 20
# the candidate's last row lies this far past its beam's expected row at the bump
REACH = DEPTH + 6
# the short packet is released this many cycles before the switch write starts, so that its
# sequence beat falls a few edges after the switch edge
PACKET_IDLE = 8


def switch_in_hold(s, cand, packet, delay=1):
    """A switch that bumps the generation, a candidate taken delay edges after
    the switch edge and a packet already on its way, applied to the model in
    the order the block sees them."""
    beats = packet.beats()
    s.spec_file.write("p %d %d\n" % (packet.idle, len(beats)))
    s.spec_file.write("".join("%08x %d\n" % (d, int(last)) for d, last in beats))
    s.packets_sent.append((packet.beam, packet.seq, packet.kind))
    s.script.append("spec 1")

    before = s.block.active
    s.block.apb_write(m.REG_SWITCH, 1)
    if s.block.active == before:
        raise ScenarioError("switch refused")
    s.block.candidate(cand)
    s.cand_file.write("0 %032x\n" % cand.tdata())
    s.script.append("swcand %d" % delay)
    s.block.packet(packet.beam, packet.seq, packet.kind, packet.samples, packet.ptype)
    # the tb figure counts from the edge at which pready is seen, one after the switch edge
    s.target("intake_after_switch", "==", delay - 1)


def intake_wait(s, p):
    """A candidate taken in the first cycle of the admission hold of a bump
    waits until the hold ends. A short packet that reveals a gap arrives
    during the hold and brings the candidate's rows within the ring, so it
    is refused as FUTURE with the pointers of its acceptance edge and
    admitted with those of the end of the hold."""
    t0 = tables_for(s, subbands=16, sb_channels=32)
    t1 = tables_for(s, subbands=8, sb_channels=64, seed_offset=3)
    sky = Sky(t0.channels, s.seed, sigma=SIGMA)
    beam = 0
    wcode = 0
    on, pre, post, guard = t1.windows[wcode]
    s.memory(20, 40, 1, 1, 0, 0, 0)
    s.bring_up(t0, DEPTH, vector=True)
    s.edge_log()
    fill(s, sky, [beam], START, FILLED)
    s.wait_ingest()
    s.load_bank(1, t1)

    # the candidate's window ends REACH rows past the new generation's first row
    expected = START + FILLED
    seq = expected + REACH - (on + guard + post - 1)
    gap_row = expected + GAP
    if m.seq_diff(seq - pre - guard, gap_row) <= 0:
        raise ScenarioError("the window must start after the short row")
    cand = inject(s, sky, t1, beam, seq, 0, wcode, index=-1.5, snr=40.0)
    samples = t0.channels // 4
    short = Packet(beam, gap_row, sky.row(beam, gap_row), kind="short", cut=samples - 1,
                   idle=PACKET_IDLE)
    switch_in_hold(s, cand, short)

    # a candidate with a bad beam shows when tready is high again
    follower = s.candidate(40, START, 0, wcode)
    s.candidates([follower])
    s.wait_cands()
    job = next(j for j in s.block.queue + s.block.unresolved if j.cand.tag == cand.tag)
    reasons = sorted(v.reason for v in job.variants)
    if reasons != [m.DROP_NONE, m.DROP_FUTURE]:
        raise ScenarioError("the model allows %s, not FUTURE and admission" % reasons)
    last = next(v.last for v in job.variants if v.reason == m.DROP_NONE)

    # rows up to the window's last, and no further, so that none of it expires
    fill(s, sky, [beam], gap_row + 1, m.seq_diff(last, gap_row))
    s.wait_ingest()
    s.wait_records()
    s.timing["intake_wait"] = {"tag": cand.tag, "follower": follower.tag, "beam": beam,
                               "gap_row": gap_row}
    s.counters([m.CNT_CAND_IN, m.CNT_ADMIT, m.CNT_SHORT, m.CNT_INVALID_RANGE,
                m.CNT_DROP_REASON0 + m.DROP_FUTURE, m.CNT_DROP_REASON0 + m.DROP_BAD_PARAM,
                m.CNT_GEN_BUMP])


INTAKE_WAIT_SCENARIOS = {
    "intake-wait": intake_wait,
}
