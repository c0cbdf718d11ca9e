"""Attribution of read bursts to jobs from the dispatch order."""

import bisect
import itertools
from collections import Counter

import hvf_model as m
import traffic_arrival as ta
from traffic_ring import BUMP_ISSUE, SETTLE

# a generation check at a burst's return is made at its last beat, or later behind the returns
# of earlier bursts; a change this many cycles after that return may still be seen, as at issue
RETURN_LATE = BUMP_ISSUE


def job_plan(job):
    """Per subband, the (address, beats) of every read burst of the job, or None."""
    if m.DROP_NONE not in job.intake or not getattr(job, "generations", None):
        return None
    tables = job.tables
    generation = max(job.generations, key=lambda g: g.start_cycle)
    layout = generation.layout
    if (tables.channels, tables.subbands, tables.sb_channels) != layout.key():
        return None
    cand = job.cand
    window = tables.window[cand.wcode]
    delays, _ = m.channel_delays(tables, cand.dm, job.big_d)
    plan = []
    for j, (lo, hi) in enumerate(m.subband_spans(tables, cand, window, delays)):
        slot = generation.offset(m.seq_add(cand.seq, lo)) % layout.depth
        plan.append(m.read_bursts(layout, cand.beam, j, slot, hi - lo + 1))
    return plan


def reads_possible(job):
    """A record whose job may have been dispatched and read the ring."""
    record = job.record
    if record.kind == m.REC_RESULT:
        return True
    if m.unpack_word1(record.words[1])["reason"] != m.DROP_GENERATION:
        return False

    # a job dropped before its last row was committed was never dispatched, and its drop from
    # the queue can leave ahead of the result of a job that read the same rows
    return ready_cycle(job) < record.first


def ready_cycle(job):
    """Earliest cycle at which the job's last row was committed, so it could be dispatched."""
    generations = getattr(job, "generations", None)
    if not generations or getattr(job, "last", None) is None:
        return -1
    return min(g.commit_time(job.last, early=True) for g in generations)


def tokens(job):
    """Per subband, whether the job's fluence vector shows it was never read."""
    vector = job.record.vector if job.record is not None else None
    if vector is None:
        return itertools.repeat(False)
    out = []
    for j in range(ta.subband_count(vector)):
        got = ta.vector_subband(vector, j)
        out.append(bool(got["flags"] & m.FLAG_GAP) and not got["flags"] & m.FLAG_MASKED
                   and (got["f"], got["q"], got["p"], got["n"], got["x"]) == (0, 0, 0, 0, 0))
    return out


class ReadOrder:
    def __init__(self, board, era, ring, jobs):
        self.board = board
        self.report = board.report
        self.ring = ring
        self.limit = board.logs.eras.limit(era)
        self.reads = sorted(ring.reads, key=lambda b: b.hs)
        self.position = {id(b): k for k, b in enumerate(self.reads)}

        # the last return of every burst issued up to each one
        self.release = []
        for burst in self.reads:
            self.release.append(max(burst.last_cycle, self.release[-1] if self.release else -1))
        recorded = sorted([j for j in jobs if j.record is not None], key=lambda j: j.record.first)
        self.dispatched = [j for j in recorded if reads_possible(j)]
        self.abandoned = [j for j in jobs if j.record is None]
        self.plans = {}
        for job in jobs:
            job.claimed = None
        for job in self.dispatched + self.abandoned:
            plan = job_plan(job)
            if plan is not None:
                self.plans[id(job)] = [[] if token else expected
                                       for expected, token in zip(plan, tokens(job))]

        # positions of the jobs that may issue each burst, abandoned jobs last
        self.index = {}
        tail = len(self.dispatched)
        for position, job in enumerate(self.dispatched + self.abandoned):
            for expected in self.plans.get(id(job), []):
                for key in expected:
                    self.index.setdefault(key, []).append(min(position, tail))

    def fits_from(self, burst, position):
        positions = self.index.get((burst.addr, burst.length), [])
        return bisect.bisect_left(positions, position) < len(positions)

    def stray(self, burst, after):
        where = "after the reads of tag %d" % after.cand.tag if after else "before any job"
        self.report.error("read burst to %x of %d beats issued at cycle %d (ID %d) is not the "
                          "next burst of any job in dispatch order, seen %s"
                          % (burst.addr, burst.length, burst.hs, burst.id, where))

    def run(self):
        reads = self.reads
        cursor = 0
        previous = None
        for position, job in enumerate(self.dispatched):
            plan = self.plans.get(id(job))
            if plan is None:
                continue
            claimed, after, strays = self.walk(job, plan, position, cursor)

            # a GENERATION drop may come from the queue, where a job never reads, so its
            # claim stands only if a generation check after the change could have dropped it
            if any(claimed) and job.record.kind == m.REC_DROP and not self.dropped_reading(
                    job, plan, claimed, after):
                claimed, after, strays = [[] for _ in plan], cursor, []
            for burst in strays:
                self.stray(burst, previous)
            job.claimed = claimed
            cursor = after
            if any(job.claimed):
                previous = job
            self.check_drop_reads(job)

        # jobs abandoned by a reset read last, in an order no record shows
        for burst in reads[cursor:]:
            owners = [j for j in self.abandoned if id(j) in self.plans and j.cycle < burst.hs
                      and ready_cycle(j) < burst.valid
                      and any((burst.addr, burst.length) in expected
                              for expected in self.plans[id(j)])]
            if self.limit is None or not owners:
                self.stray(burst, previous)
        self.board.figures["read_bursts_attributed"] = self.board.figures.get(
            "read_bursts_attributed", 0) + sum(
                len(c) for j in self.dispatched if j.claimed for c in j.claimed)

    def walk(self, job, plan, position, cursor):
        """The bursts the job takes from the cursor on, the cursor after them, and the bursts
        passed over as belonging to no job."""
        reads = self.reads
        claimed = [[] for _ in plan]
        strays = []
        remaining = Counter(key for expected in plan for key in expected)
        for j, expected in enumerate(plan):
            for addr, beats in expected:
                while cursor < len(reads) and not remaining[
                        (reads[cursor].addr, reads[cursor].length)] and not self.fits_from(
                            reads[cursor], position + 1):
                    strays.append(reads[cursor])
                    cursor += 1
                remaining[(addr, beats)] -= 1
                if cursor == len(reads):
                    break
                burst = reads[cursor]

                # a subband with an invalid row is flagged GAP and never read, so it must
                # not take the bursts of the job dispatched after it
                if (burst.addr, burst.length) == (addr, beats) and (
                        job.cycle < burst.hs < job.record.first) and (
                            ready_cycle(job) < burst.valid) and self.returned(
                            burst, job) and (claimed[j] or self.readable(job, j, burst)):
                    claimed[j].append(burst)
                    cursor += 1
        return claimed, cursor, strays

    def dropped_reading(self, job, plan, claimed, after):
        """Whether a job that issued the claimed bursts can have been dropped with GENERATION.

        It was dropped by a check at or after the change of its generation: the return check
        of a burst, which can wait for every burst issued before it, or an issue check that
        stopped its reads, after which the next burst on AR is presented. A job whose bursts had
        all returned before the change had made its last check, so it was dropped in the queue
        and read nothing."""
        generation = max(job.generations, key=lambda g: g.start_cycle)
        change = generation.end_cycle
        last = max(self.position[id(b)] for c in claimed for b in c)
        if self.release[last] + RETURN_LATE >= change:
            return True
        stopped = sum(len(c) for c in claimed) < sum(len(p) for p in plan)
        return stopped and (last + 1 == len(self.reads)
                            or self.reads[last + 1].valid >= change - BUMP_ISSUE)

    def readable(self, job, subband, burst):
        """Whether no row of the subband's span was surely invalid when the burst was presented."""
        generation = max(job.generations, key=lambda g: g.start_cycle)
        tables = job.tables
        cand = job.cand
        window = tables.window[cand.wcode]
        delays, _ = m.channel_delays(tables, cand.dm, job.big_d)
        lo, hi = m.subband_spans(tables, cand, window, delays)[subband]
        cycle = burst.valid - SETTLE
        return not any(generation.in_range(m.seq_add(cand.seq, k), cycle)
                       for k in range(lo, hi + 1))

    def returned(self, burst, job):
        """A result leaves only after every read of its job has returned."""
        return job.record.kind != m.REC_RESULT or burst.last_cycle < job.record.first

    def check_drop_reads(self, job):
        if job.record.kind == m.REC_RESULT:
            return
        generation = max(job.generations, key=lambda g: g.start_cycle)
        # a bump is timed exactly by its APB write, a restart only by its packet; a burst
        # presented within BUMP_ISSUE cycles of a bump may still be issued
        late = SETTLE if generation.cause in ("restart", "start") else BUMP_ISSUE
        for burst in [b for claimed in job.claimed for b in claimed]:
            if burst.valid > generation.end_cycle + late:
                self.report.error("%s: read burst to %x issued at cycle %d, %d cycles after "
                                  "generation %d of beam %d ended, but no burst may follow the "
                                  "GENERATION drop" % (job.stimulus(), burst.addr, burst.hs,
                                                        burst.hs - generation.end_cycle,
                                                        generation.number, job.cand.beam))
                return
