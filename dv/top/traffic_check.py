"""Scoreboard of the full-traffic top-level test.

Replays the logs of one run in cycle order and decides whether every record,
pointer move, write and read that the testbench saw is one the interface
specification allows for the observed times."""

import bisect
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import hvf_model as m  # noqa: E402
import compare  # noqa: E402
import traffic_arrival as ta  # noqa: E402
from traffic_config import Config, RETIRE_LAG, STATUS_DRAINING, STATUS_BUMP_BUSY  # noqa: E402
from traffic_logs import Logs, LogError  # noqa: E402
from traffic_order import ReadOrder  # noqa: E402
from traffic_irq import IrqCheck  # noqa: E402
from traffic_result import ResultCheck  # noqa: E402
from traffic_ring import Ring, SETTLE, NEVER  # noqa: E402

SWITCH_LIMIT = 2000
SWITCH_DONE_WAIT = 8
READS_OUTSTANDING = 32
HOLD_MIN = 35
# a read may take a register's value at any edge from its setup phase on, and an access
# completes at most 4 cycles after that phase, so an event is surely in a counter read only
# when it came this many cycles before the read completed
READ_SAMPLE = 5
# s_axis_cand_tready is low in the three cycles after an acceptance, so it can be seen high again
# at the fourth edge; a later return shows that the candidate may have waited for its checks
INTAKE_INTERVAL = 4
MODE_FIGURES = ("records_checked", "result_records", "subbands_exact", "tail_subbands_exact",
                "clipped_jobs",
                "clipped_subbands", "clipped_exact", "arrivals_checked", "arrival_flags",
                "dm_fields_checked", "dm_fits", "dm_singular")
INTAKE_REASONS = (m.DROP_DISABLED, m.DROP_BAD_PARAM, m.DROP_BAD_DM, m.DROP_TOO_LONG,
                  m.DROP_GENERATION, m.DROP_EXPIRED, m.DROP_FUTURE)
CHECKED_COUNTERS = (m.CNT_ROW_OK, m.CNT_INVALID_RANGE, m.CNT_SHORT, m.CNT_LONG, m.CNT_NOBUF,
                    m.CNT_PKT_SEQ, m.CNT_RESTART, m.CNT_WR_ERROR, m.CNT_DISCARD, m.CNT_CAND_IN,
                    m.CNT_ADMIT, m.CNT_DISPATCH, m.CNT_RESULT,
                    m.CNT_DROP, m.CNT_RD_ERROR, m.CNT_APB_REFUSED, m.CNT_SWITCH_REFUSED,
                    m.CNT_SWITCH_DONE, m.CNT_RACE, m.CNT_GAP, m.CNT_GEN_BUMP) + tuple(
                        m.CNT_DROP_REASON0 + r for r in range(1, 11))


class Report:
    def __init__(self, limit=50):
        self.errors = 0
        self.limit = limit

    def error(self, text):
        self.errors += 1
        if self.errors <= self.limit:
            print("Error: " + text)


class Record:
    def __init__(self, era, first, cycle, words):
        self.era = era
        self.first = first
        self.cycle = cycle
        self.words = words
        self.vector = None
        self.cut = False
        self.retire = cycle + RETIRE_LAG
        head = m.unpack_word0(words[0])
        self.kind = head["type"]
        self.tag = head["tag"]
        self.epoch = head["epoch"]


class Job:
    def __init__(self, era, cycle, tdata):
        self.era = era
        self.cycle = cycle
        self.cand = m.Candidate(tdata & m.SEQ_MASK, tdata >> 32, tdata >> 48, tdata >> 52,
                                tdata >> 64, tdata >> 80)
        self.record = None
        self.intake = set()
        self.strict = set()
        self.ready = NEVER
        self.variant = None

    def stimulus(self):
        c = self.cand
        return "tag %d beam %d sequence %d DM %d S/N %d accepted at cycle %d" % (
            c.tag, c.beam, c.seq, c.dm, c.snr, self.cycle)


def group_records(logs, report):
    records = []
    words = []
    first = None
    era = None
    for _, cycle, data, last in logs.rec:
        this_era = logs.eras.of(cycle)
        if words and this_era != era:
            # a record cut by a reset is abandoned with its job
            words = []
        if not words:
            first = cycle
            era = this_era
        words.append(data)
        if last:
            records.append(Record(era, first, cycle, words))
            words = []
    if words:
        report.error("record stream ends inside a record of %d words" % len(words))
    out = []
    for record in records:
        if record.kind == m.REC_VECTOR:
            if out and out[-1].kind == m.REC_RESULT and out[-1].vector is None and (
                    out[-1].era == record.era):
                out[-1].vector = record.words
                out[-1].retire = record.cycle + RETIRE_LAG
            else:
                report.error("fluence vector for tag %d at cycle %d does not follow its result"
                             % (record.tag, record.cycle))
            continue
        out.append(record)

    # the vector of the last result before a reset may be cut or not yet started
    for record, after in zip(out, out[1:] + [None]):
        if logs.eras.limit(record.era) is not None and (after is None or after.era != record.era):
            record.cut = True
    return out


class Scoreboard:
    def __init__(self, case_dir, report):
        self.case_dir = case_dir
        self.report = report
        self.logs = Logs(case_dir)
        with open(os.path.join(case_dir, "stim.json")) as f:
            stim = json.load(f)
        self.build = m.Build(stim["build"])
        self.params = stim.get("params", {})
        self.figures = {}
        self.exact = 0
        self.epochs_matched = 0
        self.accuracy = []
        self.dm_accuracy = []
        self.by_mode = {}

    def run(self):
        logs = self.logs
        self.records = group_records(logs, self.report)
        self.jobs = [Job(logs.eras.of(c), c, t) for _, c, t in logs.cand]
        by_tag = {}
        for job in self.jobs:
            key = (job.era, job.cand.tag)
            if key in by_tag:
                self.report.error("host tag %d accepted twice (cycles %d and %d); the scoreboard "
                                  "cannot match its records" % (job.cand.tag, by_tag[key].cycle,
                                                                job.cycle))
            by_tag[key] = job
        self.match_records(by_tag)
        self.time_intake()

        self.configs = []
        self.rings = []
        for era in range(logs.eras.count()):
            start = logs.eras.starts[era]
            apb = [e for e in logs.apb if logs.eras.of(e[1]) == era]
            epochs = sorted((j.cycle, j.record.epoch) for j in self.jobs
                            if j.era == era and j.record is not None)
            config = Config(self.build, era, start, apb, epochs)
            for note in config.notes:
                self.report.error(note)
            self.configs.append(config)
            self.rings.append(Ring(config, logs, era, self.report))

        for era in range(logs.eras.count()):
            self.check_era(era)
        self.print_figures()
        self.check_minimums()

    def match_records(self, by_tag):
        for record in self.records:
            job = by_tag.get((record.era, record.tag))
            if job is None:
                self.report.error("record of type %d at cycle %d for tag %d, which no candidate "
                                  "accepted in this reset era carries" % (record.kind, record.cycle,
                                                                           record.tag))
                continue
            if job.record is not None:
                self.report.error("%s: second record at cycle %d, first at cycle %d"
                                  % (job.stimulus(), record.cycle, job.record.cycle))
                continue
            if record.first <= job.cycle:
                self.report.error("%s: record at cycle %d before the candidate"
                                  % (job.stimulus(), record.first))
            job.record = record
        for job in self.jobs:
            if job.record is None and self.logs.eras.limit(job.era) is None:
                self.report.error("%s: no record, expected exactly one" % job.stimulus())

    def time_intake(self):
        """The edge at which s_axis_cand_tready is seen high again after each candidate."""
        logs = self.logs
        changes = logs.cand_ready
        if logs.cand and not changes:
            self.report.error("cand_log.txt holds no s_axis_cand_tready level, so the start of "
                              "each candidate's checks cannot be bounded")
        cycles = [cycle for cycle, _ in changes]
        waited = 0
        for job in self.jobs:
            limit = logs.eras.limit(job.era)
            end = logs.end if limit is None else limit
            k = bisect.bisect_right(cycles, job.cycle)
            if k < len(changes) and changes[k][0] == job.cycle + 1 and not changes[k][1]:
                k += 1
            elif job.cycle + 1 < end:
                self.report.error("%s: s_axis_cand_tready still high at cycle %d"
                                  % (job.stimulus(), job.cycle + 1))
            if k < len(changes) and changes[k][0] < end:
                cycle, level = changes[k]
                if level and cycle < job.cycle + INTAKE_INTERVAL:
                    self.report.error("%s: s_axis_cand_tready high again at cycle %d"
                                      % (job.stimulus(), cycle))
                job.ready = cycle
            else:
                job.ready = end
            waited += job.ready > job.cycle + INTAKE_INTERVAL
        self.figures["intake_waits"] = waited

    # per era

    def check_era(self, era):
        config = self.configs[era]
        ring = self.rings[era]
        jobs = [j for j in self.jobs if j.era == era]
        for job in jobs:
            self.intake(job, config, ring)
        self.era_jobs = jobs
        ReadOrder(self, era, ring, jobs).run()
        self.figures["generation_drops_dispatched"] = self.figures.get(
            "generation_drops_dispatched", 0) + sum(
                1 for j in jobs if j.record is not None and j.record.kind == m.REC_DROP
                and m.unpack_word1(j.record.words[1])["reason"] == m.DROP_GENERATION
                and any(getattr(j, "claimed", None) or []))
        for job in sorted([j for j in jobs if j.record], key=lambda j: j.record.cycle):
            self.check_record(job, config, ring)
        self.check_bank_access(config, jobs)
        self.check_status(config, jobs)
        self.check_outstanding(ring)
        self.check_hold(config, jobs)
        self.check_counters(config, ring, jobs)
        IrqCheck(self, era, config, ring, jobs).run()

    def generation(self, ring, beam, cycle, early):
        for generation in reversed(ring.beams[beam].generations):
            if (generation.start_cycle if early else generation.visible) <= cycle:
                return generation
        return None

    def intake(self, job, config, ring):
        cand = job.cand
        bank, epoch = config.active_at(job.cycle)
        job.bank = bank
        job.epoch = epoch if bank is not None else 0
        job.tables = config.tables(epoch) if bank is not None else None
        # a candidate accepted at the edge of a switch latches the bank active before it, and
        # the block may check it against the ring pointers from before the bump as well
        for ctrl in config.ctrl.span(job.cycle - 1, job.cycle + 1):
            for margin in config.margin.span(job.cycle - 1, job.cycle + 1):
                for early in (True, False):
                    for at in (job.cycle - 1, job.cycle):
                        job.strict.add(self.admission(job, ctrl, margin, config, ring, early,
                                                      at))
        job.intake |= job.strict

        # a candidate that waited behind a held one may begin its checks at any edge until
        # tready is seen high again, and before its record at the latest
        latest = job.cycle
        if job.ready > job.cycle + INTAKE_INTERVAL:
            latest = job.ready if job.record is None else min(job.ready, job.record.first)
        for at in range(job.cycle + 1, latest + 1):
            for ctrl in config.ctrl.span(at - 1, at + 1):
                for margin in config.margin.span(at - 1, at + 1):
                    for early in (True, False):
                        job.intake.add(self.admission(job, ctrl, margin, config, ring, early,
                                                      at))

    def late_outcome(self, job, reason):
        """Whether only the edges after acceptance allow a record with this reason."""
        if reason in job.strict:
            return False
        if reason in (m.DROP_GENERATION, m.DROP_EXPIRED):
            return m.DROP_NONE not in job.strict
        if reason in INTAKE_REASONS:
            return True
        return m.DROP_NONE not in job.strict

    def admission(self, job, ctrl, margin, config, ring, early, at):
        cand = job.cand
        tables = job.tables
        if not ctrl & m.CTRL_ENABLE or tables is None:
            return m.DROP_DISABLED
        window = tables.window[cand.wcode]
        if cand.beam >= m.BEAMS or not window.valid(self.build):
            return m.DROP_BAD_PARAM
        first, last, big_d = m.row_range(cand, window, tables.c_max, m.delay_mode_of(tables),
                                         ta.longest_tail(tables, cand.wcode))
        job.first, job.last, job.big_d = first, last, big_d
        layout = config.layout_at(at)
        depth = layout.depth if layout else config.depth_register.at(at)
        if big_d >= depth or big_d >= 65536:
            return m.DROP_BAD_DM
        if m.seq_diff(last, first) + 1 > depth - margin:
            return m.DROP_TOO_LONG
        generation = self.generation(ring, cand.beam, at, early)
        if generation is None or m.older(first, generation.gen_start):
            return m.DROP_GENERATION
        if m.older(first, m.seq_add(generation.oldest(at, early), margin)):
            return m.DROP_EXPIRED
        if m.seq_diff(last, generation.committed(at, early)) >= depth:
            return m.DROP_FUTURE
        job.generations = getattr(job, "generations", set()) | {generation}
        return m.DROP_NONE

    def tally(self, name, mode):
        key = "%s_%s" % (name, compare.MODE_NAMES[mode])
        self.by_mode[key] = self.by_mode.get(key, 0) + 1

    def check_record(self, job, config, ring):
        record = job.record
        cand = job.cand
        if job.tables is not None:
            self.tally("records_checked", m.delay_mode_of(job.tables))
        w0 = m.unpack_word0(record.words[0])
        w1 = m.unpack_word1(record.words[1]) if len(record.words) > 1 else None
        if record.kind not in (m.REC_RESULT, m.REC_DROP):
            self.report.error("%s: record of type %d" % (job.stimulus(), record.kind))
            return
        if w1 is None or (w0["wcode"], w0["seq"], w1["dm"], w1["beam"], w1["snr"]) != (
                cand.wcode, cand.seq, cand.dm, cand.beam, cand.snr):
            self.report.error("%s: record words %s do not carry the candidate's fields"
                              % (job.stimulus(), " ".join("%016x" % w for w in record.words[:2])))
            return
        if record.epoch != job.epoch:
            self.report.error("%s: epoch %d, expected %d (bank %s active at intake)"
                              % (job.stimulus(), record.epoch, job.epoch, job.bank))
        else:
            self.epochs_matched += 1
        if record.kind == m.REC_DROP:
            self.check_drop(job, w1, config, ring)
        else:
            self.check_result(job, w1, config, ring)

    def allowed(self, job):
        return ", ".join(m.REASON_NAMES.get(r, "admission") for r in sorted(job.intake))

    def check_drop(self, job, w1, config, ring):
        record = job.record
        reason = w1["reason"]
        name = m.REASON_NAMES.get(reason, str(reason))
        self.figures["drop_records_" + name] = self.figures.get("drop_records_" + name, 0) + 1
        if len(record.words) != 2 or w1["flags"] or w1["count"] or w1["reserved"] or w1[
                "delay_mode"] or (record.words[1] >> ta.DM_SINGULAR_BIT) & 1:
            self.report.error("%s: drop record %s has flags, a count, a delay mode or extra words"
                              % (job.stimulus(), " ".join("%016x" % w for w in record.words)))
        if reason in job.intake:
            self.count_late(job, reason)
            return
        if reason in INTAKE_REASONS and reason not in (m.DROP_GENERATION, m.DROP_EXPIRED):
            self.report.error("%s: drop %s at cycle %d, admission allowed only %s"
                              % (job.stimulus(), name, record.cycle, self.allowed(job)))
            return
        if m.DROP_NONE not in job.intake:
            self.report.error("%s: drop %s at cycle %d, but the candidate could not be admitted "
                              "(admission allowed only %s)" % (job.stimulus(), name, record.cycle,
                                                               self.allowed(job)))
            return
        why = self.late_drop(job, reason, config, ring)
        if why:
            self.report.error("%s: drop %s at cycle %d not possible: %s"
                              % (job.stimulus(), name, record.cycle, why))
        else:
            self.count_late(job, reason)

    def count_late(self, job, reason):
        if self.late_outcome(job, reason):
            self.figures["intake_late_outcomes"] = self.figures.get("intake_late_outcomes", 0) + 1
            print("late intake check: %s, record %s, acceptance edge allowed only %s, tready "
                  "high again at cycle %d" % (job.stimulus(), m.REASON_NAMES.get(reason, "result"),
                                              ", ".join(m.REASON_NAMES.get(r, "admission")
                                                        for r in sorted(job.strict)), job.ready))

    def late_drop(self, job, reason, config, ring):
        cand = job.cand
        end = job.record.cycle
        if reason == m.DROP_GENERATION:
            for generation in job.generations:
                if generation.end_cycle <= end:
                    return None
            return "the beam's generation did not change between intake and record"
        if reason == m.DROP_EXPIRED:
            margin = max(config.margin.span(job.cycle, end))
            for generation in job.generations:
                limit = m.seq_add(generation.oldest(end, True), margin)
                if m.older(job.first, limit):
                    return None
            return "first row %d is not older than oldest valid + MARGIN by the record" % job.first
        if reason == m.DROP_TIMEOUT:
            limit = min(config.timeout.span(job.cycle, end))
            if end - job.cycle >= limit:
                return None
            return "waited at most %d cycles, TIMEOUT %d" % (end - job.cycle, limit)
        if reason == m.DROP_QUEUE_FULL:
            held = self.queued(job.cycle, job)
            age = any(config.age_tick.span(0, job.cycle))
            strong = held if age else [j for j in held if j.cand.snr >= cand.snr]
            if len(strong) >= m.QUEUE_ENTRIES:
                return None
            return "at most %d queue entries could have priority %d or more" % (len(strong),
                                                                                 cand.snr)
        if reason == m.DROP_EVICTED:
            for other in self.era_jobs:
                if not job.cycle < other.cycle <= end or other.cand.snr <= cand.snr:
                    continue
                if m.DROP_NONE in other.intake and len(self.queued(other.cycle, other)) >= (
                        m.QUEUE_ENTRIES):
                    return None
            return "no candidate of higher S/N arrived at a full queue before the record"
        return "reason %d is not one a queued candidate can get" % reason

    def queued(self, cycle, job):
        """Candidates that may have held a queue entry at a cycle."""
        return [j for j in self.era_jobs if j is not job and j.cycle < cycle
                and m.DROP_NONE in j.intake and (j.record is None or j.record.cycle > cycle)]

    # results

    def check_result(self, job, w1, config, ring):
        self.figures["result_records"] = self.figures.get("result_records", 0) + 1
        if m.DROP_NONE not in job.intake:
            self.report.error("%s: result at cycle %d, but admission allowed only %s"
                              % (job.stimulus(), job.record.cycle, self.allowed(job)))
            return
        self.count_late(job, m.DROP_NONE)
        ResultCheck(self, job, w1, config, ring).run()

    # configuration

    def check_bank_access(self, config, jobs):
        spans = {}
        for bank in (0, 1):
            held = [(j.cycle, j.record.retire if j.record else NEVER) for j in jobs
                    if j.bank == bank]
            spans[bank] = (sorted(s for s, _ in held), sorted(e for _, e in held))
        for access in config.accesses:
            bank, epoch = config.active_at(access.cycle)
            active = bank == access.bank
            starts, ends = spans[access.bank]
            cycle = access.cycle
            # a reference retires with the last word of the job's vector, or of its record
            surely = bisect.bisect_left(starts, cycle) > bisect.bisect_right(ends, cycle + 1)
            possibly = bisect.bisect_right(starts, cycle) > bisect.bisect_left(ends, cycle - 1)
            what = "%s of bank %d at %05x, cycle %d" % ("write" if access.write else "read",
                                                       access.bank, access.addr, cycle)
            offset = access.addr - m.BANK_BASE[access.bank]
            decoded = config.banks[access.bank].decode(offset) or ta.decode(self.build, offset)
            if not access.err and (active or surely):
                self.report.error("%s accepted while the bank is %s; expected pslverr"
                                  % (what, "active" if active else "referenced by a queued job"))
            arrival = ta.decode(self.build, offset)
            too_large = access.write and arrival is not None and ta.refused_value(arrival[0],
                                                                                 access.data)
            if too_large:
                self.figures["scale_writes_above_one"] = self.figures.get(
                    "scale_writes_above_one", 0) + 1
                if not access.err:
                    self.report.error("%s of %08x accepted; a SCALE above 1.0 must be refused"
                                      % (what, access.data))
            legal = decoded is not None and access.strobe == 0xF and not too_large
            if access.err and legal and not active and not possibly:
                self.report.error("%s refused while the bank is inactive and unreferenced" % what)

    def check_status(self, config, jobs):
        for cycle, value in config.status_reads:
            want = config.status_expected(cycle)
            if (value ^ want) & 0xFF03:
                self.report.error("STATUS read at cycle %d: %08x, expected active bank and epoch "
                                  "%08x" % (cycle, value, want))
            for bank in (0, 1):
                written = config.bank_written_by(bank, cycle - 1)
                if bool(value >> (16 + bank) & 1) != written:
                    self.report.error("STATUS read at cycle %d: bank %d written bit %d, expected %d"
                                      % (cycle, bank, value >> (16 + bank) & 1, written))
            if value & STATUS_BUMP_BUSY and not any(
                    b.cycle <= cycle <= b.cycle + 80 + SETTLE for b in config.bumps):
                self.report.error("STATUS read at cycle %d shows BUMP_BUSY with no bump in the "
                                  "previous %d cycles" % (cycle, 80 + SETTLE))
        self.check_switches(config, jobs)
        self.check_switch_references(config, jobs)

    def check_switch_references(self, config, jobs):
        """A switch is accepted exactly when its target holds no reference at the edge it
        takes effect. A retirement at that edge is applied first."""
        checked = self.figures.get("switches_checked_against_references", 0)
        close = self.figures.get("switches_near_retirement", 0)
        requests = [(s, True) for s in config.switches if s.old_bank is not None]
        requests += [(s, False) for s in config.refused_switches if s.contested]
        for switch, taken in requests:
            held = [j for j in jobs if j.bank == switch.target and j.cycle <= switch.effect]
            ends = [j.record.retire if j.record else NEVER for j in held]
            busy = [e for e in ends if e > switch.effect]
            if any(abs(e - switch.effect) <= 2 for e in ends):
                close += 1
            if taken and busy:
                self.report.error("switch to epoch %d at cycle %d accepted at edge %d while bank "
                                  "%d still held %d references, the first retiring at edge %s"
                                  % (switch.epoch, switch.cycle, switch.effect, switch.target,
                                     len(busy), min(busy)))
            elif not taken and not busy and not any(
                    b.cycle <= switch.effect <= b.cycle + 80 + SETTLE for b in config.bumps):
                self.report.error("switch at cycle %d refused at edge %d although bank %d was "
                                  "written, consistent and free of references, with no bump in "
                                  "progress" % (switch.cycle, switch.effect, switch.target))
            checked += 1
        self.figures["switches_checked_against_references"] = checked
        self.figures["switches_near_retirement"] = close

    def check_switches(self, config, jobs):
        worst = self.figures.get("switch_completion_worst", 0)
        for position, switch in enumerate(config.switches):
            if switch.old_bank is None:
                continue
            held = [j for j in jobs if j.epoch == switch.old_epoch and j.bank == switch.old_bank]
            if any(j.record is None for j in held):
                # a job abandoned by the reset keeps the old bank referenced to the end of the era
                for cycle, value in config.status_reads:
                    if cycle > switch.effect + 1 and not value & STATUS_DRAINING:
                        self.report.error("switch to epoch %d at cycle %d: STATUS read at cycle %d "
                                          "shows DRAINING clear while a job of epoch %d holds the "
                                          "old bank" % (switch.epoch, switch.cycle, cycle,
                                                        switch.old_epoch))
                        break
                continue
            old = [j.record.retire for j in held]
            last = max([c for c in old] + [switch.effect])
            seen = None
            for cycle, value in config.status_reads:
                if cycle > last and not value & STATUS_DRAINING:
                    seen = cycle
                    break
            later = [s.effect for s in config.switches[position + 1:]]
            if later and (seen is None or later[0] < seen):
                seen = max(later[0], last)
            if seen is None:
                limit = self.logs.eras.limit(config.era) or self.logs.end
                if limit - last > SWITCH_LIMIT:
                    self.report.error("switch to epoch %d at cycle %d: no STATUS read with "
                                      "DRAINING clear after the last epoch %d record at cycle %d"
                                      % (switch.epoch, switch.cycle, switch.old_epoch, last))
                continue
            worst = max(worst, seen - last)
            if seen - last > SWITCH_LIMIT:
                self.report.error("switch to epoch %d at cycle %d: completion seen %d cycles after "
                                  "the last epoch %d record, limit %d"
                                  % (switch.epoch, switch.cycle, seen - last, switch.old_epoch,
                                     SWITCH_LIMIT))
        self.figures["switch_completion_worst"] = worst

    def check_outstanding(self, ring):
        events = []
        for burst in ring.reads:
            events.append((burst.hs, 1, burst))
            if burst.last_cycle != NEVER:
                events.append((burst.last_cycle, 0, burst))
        events.sort(key=lambda e: (e[0], e[1]))
        level = 0
        worst = self.figures.get("read_bursts_outstanding_worst", 0)
        reported = False
        for cycle, kind, burst in events:
            level += 1 if kind else -1
            worst = max(worst, level)
            if level > READS_OUTSTANDING and not reported:
                reported = True
                self.report.error("read burst to %x at cycle %d makes %d bursts outstanding, "
                                  "limit %d" % (burst.addr, cycle, level, READS_OUTSTANDING))
        self.figures["read_bursts_outstanding_worst"] = worst

    def check_hold(self, config, jobs):
        for bump in config.bumps:
            for job in jobs:
                if bump.cycle + 2 <= job.cycle < bump.cycle + HOLD_MIN:
                    self.report.error("%s: candidate accepted %d cycles after the generation bump "
                                      "at cycle %d, inside the admission hold"
                                      % (job.stimulus(), job.cycle - bump.cycle, bump.cycle))

    # counters

    def check_counters(self, config, ring, jobs):
        events = {c: [(early, late, 1, 1) for early, late in v] for c, v in ring.events.items()}
        for counter, spans in ring.possible.items():
            events.setdefault(counter, []).extend((early, late, 0, 1) for early, late in spans)

        def add(counter, early, late, surely=1, possibly=1):
            if possibly:
                events.setdefault(counter, []).append((early, late, surely, possibly))

        for job in jobs:
            add(m.CNT_CAND_IN, job.cycle, job.cycle + SETTLE)
            end = job.record.cycle if job.record else NEVER
            admitted = m.DROP_NONE in job.intake
            reason = m.unpack_word1(job.record.words[1])["reason"] if job.record else None
            # pointer slack at intake leaves GENERATION and EXPIRED drops open
            queued = job.record is not None and (job.record.kind == m.REC_RESULT or (
                reason in (m.DROP_TIMEOUT, m.DROP_EVICTED)))
            add(m.CNT_ADMIT, job.cycle, job.cycle + SETTLE, int(queued), int(admitted))
            if job.record is None:
                if admitted:
                    add(m.CNT_DISPATCH, job.cycle, end, 0, 1)
                continue
            if job.record.kind == m.REC_RESULT:
                # a result with a vector is counted when the vector retires
                add(m.CNT_RESULT, job.cycle, job.record.retire)
                add(m.CNT_DISPATCH, job.cycle, end)
                self.count_flags(job, add)
            else:
                add(m.CNT_DROP, job.cycle, end)
                add(m.CNT_DROP_REASON0 + reason, job.cycle, end)
                if admitted and reason in (m.DROP_GENERATION, m.DROP_EXPIRED):
                    # dropped in the queue, at dispatch or while being read
                    add(m.CNT_DISPATCH, job.cycle, end, 0, 1)
                    if reason == m.DROP_GENERATION:
                        subbands = len(job.claimed or [])
                        add(m.CNT_RACE, job.cycle, end, 0, subbands)
                        add(m.CNT_GAP, job.cycle, end, 0, subbands)
        for burst in ring.reads:
            if any(beat[2] for beat in burst.beats):
                add(m.CNT_RD_ERROR, burst.last_cycle, burst.last_cycle + SETTLE)
        for access in config.apb_errors:
            add(m.CNT_APB_REFUSED, access, access + SETTLE)
        for switch in config.refused_switches:
            add(m.CNT_SWITCH_REFUSED, switch.effect, switch.cycle + SETTLE)
        for switch in config.switches:
            held = [j for j in jobs if j.epoch == switch.old_epoch and j.bank == switch.old_bank
                    and switch.old_bank is not None]
            ends = [j.record.retire if j.record else NEVER for j in held]
            add(m.CNT_SWITCH_DONE, switch.effect, max(ends + [switch.cycle]) + SWITCH_DONE_WAIT)

        clears = [config.start - 1] + config.counter_clears
        for cycle, index, value in config.counter_reads:
            if index not in CHECKED_COUNTERS:
                continue
            clear = clears[bisect.bisect_left(clears, cycle) - 1]
            lo = hi = 0
            for early, late, surely, possibly in events.get(index, []):
                if early > clear and late + READ_SAMPLE <= cycle:
                    lo += surely
                if late >= clear and early <= cycle:
                    hi += possibly
            if not lo <= value <= hi:
                self.report.error("COUNTER[%d] read at cycle %d: %d, events seen allow %d to %d"
                                  % (index, cycle, value, lo, hi))

    def count_flags(self, job, add):
        end = job.record.cycle
        vector = job.record.vector
        if vector is not None:
            for j in range(ta.subband_count(vector)):
                flags = ta.vector_subband(vector, j)["flags"]
                if flags & m.FLAG_RACE:
                    add(m.CNT_RACE, job.cycle, end)
                if flags & m.FLAG_GAP:
                    add(m.CNT_GAP, job.cycle, end)
            return
        flags = m.unpack_word1(job.record.words[1])["flags"]
        subbands = job.tables.subbands
        for bit, counter in ((m.FLAG_RACE, m.CNT_RACE), (m.FLAG_GAP, m.CNT_GAP)):
            if flags & bit:
                add(counter, job.cycle, end, 1, subbands)

    # figures

    def check_minimums(self):
        for figure, key, what in (
                ("result_records", "min_results", "result records"),
                ("generation_drops_dispatched", "min_generation_drops",
                 "GENERATION drops of jobs that had issued reads"),
                ("dm_fits_linear", "min_dm_fits", "linear-mode DM fits checked")):
            least = self.params.get(key, 0)
            if self.figures[figure] < least:
                self.report.error("%d %s, the case asks for at least %d"
                                  % (self.figures[figure], what, least))
        for mode, least in zip(compare.MODE_NAMES.values(), self.params.get("min_clipped", [])):
            seen = self.figures["clipped_exact_" + mode]
            if seen < least:
                self.report.error("%d subbands with a clipped delay compared exactly in %s "
                                  "mode, the case asks for at least %d" % (seen, mode, least))

    def print_figures(self):
        figures = self.figures
        figures["records_checked"] = len(self.records)
        figures.setdefault("result_records", 0)
        figures.setdefault("generation_drops_dispatched", 0)
        figures.setdefault("scale_writes_above_one", 0)
        figures.setdefault("switches_checked_against_references", 0)
        figures.setdefault("switches_near_retirement", 0)
        figures.setdefault("intake_late_outcomes", 0)
        figures["subbands_exact"] = self.exact
        figures["epochs_matched"] = self.epochs_matched
        for name in MODE_FIGURES:
            for mode in compare.MODE_NAMES.values():
                figures["%s_%s" % (name, mode)] = self.by_mode.get("%s_%s" % (name, mode), 0)
        figures["rows_lost"] = sum(len(r.lost) for r in self.rings)
        figures["rows_refused"] = sum(len(r.refusals) for r in self.rings)
        for reason in range(1, 11):
            figures.setdefault("drop_records_" + m.REASON_NAMES[reason], 0)
        if self.accuracy:
            figures["index_worst"] = max(abs(a) for a, _ in self.accuracy)
            figures["error_worst_rel"] = max(e for _, e in self.accuracy)
        if self.dm_accuracy:
            figures["dm_offset_worst_share"] = max(self.dm_accuracy)
        lines = []
        for name in sorted(figures):
            value = figures[name]
            text = ("%.6f" % value) if isinstance(value, float) else str(value)
            print("FIGURE %s %s" % (name, text))
            lines.append("%s %s\n" % (name, text))
        with open(os.path.join(self.case_dir, "figures.txt"), "a") as f:
            f.writelines(lines)


def main(argv):
    if len(argv) != 2:
        print("usage: traffic_check.py CASE_DIR")
        return 2
    report = Report()
    try:
        board = Scoreboard(argv[1], report)
        board.run()
    except (LogError, OSError, ValueError, KeyError) as exc:
        report.error("cannot check the run: %s" % exc)
    if report.errors:
        print("Error: %d faults found" % report.errors)
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
