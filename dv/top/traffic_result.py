"""Check of one result record: its reads, subband flags, exact sums and fit."""

import itertools

import hvf_model as m
import compare
import traffic_arrival as ta
from traffic_ring import SETTLE, beat_bytes

READ_FLAGS = m.FLAG_GAP | m.FLAG_RACE | m.FLAG_RDERR


class Subband:
    def __init__(self, index, rows, beats):
        self.index = index
        self.rows = rows
        # expected beat addresses in read order, and the row and offset of each
        self.beats = beats
        self.position = {addr: k for k, (addr, _, _) in enumerate(beats)}
        self.bursts = []
        self.covered = set()


class ResultCheck:
    def __init__(self, board, job, w1, config, ring):
        self.board = board
        self.report = board.report
        self.job = job
        self.w1 = w1
        self.config = config
        self.ring = ring
        self.record = job.record
        for figure in ("token_subbands_table_set", "token_subbands_table_clear"):
            board.figures.setdefault(figure, 0)

    def fail(self, text):
        self.report.error("%s: %s" % (self.job.stimulus(), text))

    def run(self):
        job = self.job
        cand = job.cand
        tables = job.tables
        record = self.record
        if len(record.words) != ta.RESULT_WORDS:
            self.fail("result of %d words" % len(record.words))
            return
        if self.w1["reason"] or (record.words[1] >> 16) & 0x1F:
            self.fail("result with a drop reason or reserved bits (%016x)" % record.words[1])
        self.mode = m.delay_mode_of(tables)
        if self.w1["delay_mode"] != self.mode:
            self.fail("result word 1 %016x shows delay mode %d, the job's bank has %d"
                      % (record.words[1], self.w1["delay_mode"], self.mode))
        self.board.tally("result_records", self.mode)
        generations = sorted(job.generations, key=lambda g: g.start_cycle)
        generation = generations[-1]
        if generation.end_cycle <= job.cycle:
            self.fail("result for generation %d of beam %d, which had ended at cycle %s"
                      % (generation.number, cand.beam, generation.end_cycle))
            return
        self.generation = generation
        window = tables.window[cand.wcode]
        self.window = window
        self.tails = ta.tails_of(tables, cand.wcode)
        if self.tails != m.Bank.tails(tables, window):
            self.fail("tails %s from the bank's TAIL and SCALE writes, the reference model has "
                      "%s" % (self.tails, m.Bank.tails(tables, window)))
            return
        if ta.longest_tail(tables, cand.wcode) != max(self.tails + [0]):
            self.fail("X_max %d is not the largest tail of %s"
                      % (ta.longest_tail(tables, cand.wcode), self.tails))
        delays, clipped = m.channel_delays(tables, cand.dm, job.big_d)
        self.delays = delays
        spans = m.subband_spans(tables, cand, window, delays)
        layout = generation.layout
        width = tables.sb_channels
        if (tables.channels, tables.subbands, width) != layout.key():
            self.fail("job bank layout %s differs from the ring layout %s of its generation"
                      % ((tables.channels, tables.subbands, width), layout.key()))
            return
        end = record.cycle
        if m.older(generation.committed(end, True), m.seq_add(job.last, 1)):
            self.fail("result at cycle %d, but row %d was not committed by then (committed %d)"
                      % (end, job.last, generation.committed(end, True)))
        subbands = []
        for j, (lo, hi) in enumerate(spans):
            rows = [m.seq_add(cand.seq, off) for off in range(lo, hi + 1)]
            beats = []
            for r in rows:
                slot = generation.offset(r) % layout.depth
                start = layout.address(cand.beam, j, slot)
                for o in range(0, width, m.BEAT_BYTES):
                    beats.append((start + o, r, o))
            subbands.append(Subband(j, rows, beats))
        self.subbands = subbands
        self.attach_reads()

        vector = self.vector_rule(record)
        if vector is True and record.vector is None and not record.cut:
            self.fail("fluence vector missing (VECTOR_EN set from intake to record)")
            return
        if vector is False and record.vector is not None:
            self.fail("fluence vector present, VECTOR_EN clear from intake to record")
            return
        if record.vector is not None:
            if len(record.vector) != ta.vector_words(len(subbands)):
                self.fail("vector of %d words for %d subbands" % (len(record.vector),
                                                                  len(subbands)))
                return
            head = m.unpack_word0(record.vector[0])
            res = m.unpack_word0(record.words[0])
            if any(head[k] != res[k] for k in ("epoch", "wcode", "tag", "seq")):
                self.fail("vector word 0 %016x does not match its result" % record.vector[0])

        returns = [b.last_cycle for sb in subbands for b in sb.bursts]
        if returns and max(returns) >= record.first:
            self.fail("result leaves at cycle %d, before its last read burst returned (cycle %s)"
                      % (record.first, max(returns)))
            return
        late = SETTLE if generation.cause in ("restart", "start") else 0
        if returns and generation.end_cycle + late < max(returns):
            self.fail("result, but generation %d of beam %d ended at cycle %d (%s) before its "
                      "last read returned at cycle %d; expected a GENERATION drop"
                      % (generation.number, cand.beam, generation.end_cycle,
                         self.ended_by(generation), max(returns)))
            return

        if clipped.any():
            self.board.tally("clipped_jobs", self.mode)
        results = []
        for sb in subbands:
            sb.clipped = bool(clipped[sb.index * width:(sb.index + 1) * width].any())
            if sb.clipped:
                self.board.tally("clipped_subbands", self.mode)
            sb.need, sb.allow, sb.why = self.read_flags(sb, end)
            sb.model = None
            if not sb.need:
                sb.model = m.integrate_subband(tables, cand.beam, cand, window, delays, sb.index,
                                               self.row_samples)
                if sb.clipped:
                    sb.model.flags |= m.FLAG_TABLE
                sb.model.settle_neg()
                self.arrival_sums(sb)
            if record.vector is not None:
                got = ta.vector_subband(record.vector, sb.index)
                self.check_vector_subband(sb, got)
                results.append(got)
        self.check_fit(results, clipped)

    def ended_by(self, generation):
        beam = self.ring.beams[generation.beam]
        later = [g for g in beam.generations if g.start_cycle >= generation.end_cycle]
        return later[0].cause if later else "reset"

    def vector_rule(self, record):
        values = self.config.ctrl.span(self.job.cycle, record.cycle)
        bits = {bool(v & m.CTRL_VECTOR_EN) for v in values}
        return bits.pop() if len(bits) == 1 else None

    def arrival_sums(self, sb):
        """T, ARRIVAL and the float64 arrival of a read subband; F, Q, P and n are summed a
        second time beside T and must agree with the reference model."""
        model = sb.model
        tables = self.job.tables
        cand = self.job.cand
        if not hasattr(self, "fractions"):
            self.fractions = m.channel_fractions(tables, cand.dm)
        tail = self.tails[sb.index]
        sums = ta.subband_sums(tables, cand.beam, cand, self.window, self.delays, self.fractions,
                               sb.index, self.row_samples, tail)
        ours = (sums.f, sums.q, sums.p, sums.t, sums.n)
        theirs = (model.f, model.q, model.p, getattr(model, "t", sums.t), model.n)
        if ours != theirs:
            self.fail("subband %d: the arrival sums give F %d Q %d P %d T %d n %d, the "
                      "reference model F %d Q %d P %d T %d n %d" % ((sb.index,) + ours + theirs))
        model.t = sums.t
        edge = ta.edges_of(tables)[cand.wcode]
        if ta.arrival_flag(model.f, model.q, model.t, model.flags, self.window.on + tail,
                           self.mode, edge):
            model.flags |= ta.FLAG_ARRIVAL
        sb.arrival = ta.arrival(model.f, model.q, model.p, model.t, model.flags, self.window,
                                tail)

    def row_samples(self, seq):
        row = self.generation.rows.get(seq)
        return row.samples

    # reads

    def attach_reads(self):
        claimed = self.job.claimed or [[] for _ in self.subbands]
        for sb, bursts in zip(self.subbands, claimed):
            for burst in bursts:
                start = sb.position[burst.addr]
                sb.bursts.append(burst)
                sb.covered.update(range(start, start + burst.length))

    def read_flags(self, sb, end):
        """(needed, allowed, reason) read flags of a subband."""
        generation = self.generation
        depth = generation.layout.depth
        need = 0
        why = []
        allow = 0
        rows_ok = all(generation.rows.get(r) is not None and generation.rows[r].status == "written"
                      for r in sb.rows)
        if not rows_ok:
            bad = [r for r in sb.rows if generation.rows.get(r) is None
                   or generation.rows[r].status != "written"]
            need |= m.FLAG_GAP
            why.append("row %d is %s" % (bad[0], generation.rows[bad[0]].status
                                          if bad[0] in generation.rows else "not in the ring"))
        complete = len(sb.covered) == len(sb.beats)
        if not complete:
            need |= m.FLAG_GAP
            why.append("%d of %d beats read" % (len(sb.covered), len(sb.beats)))
        wrong = []
        errors = []
        for burst in sb.bursts:
            for cycle, addr, resp, _, data in burst.beats:
                k = sb.position.get(addr)
                if k is None:
                    wrong.append((cycle, addr, None))
                    continue
                _, r, o = sb.beats[k]
                if resp:
                    errors.append((cycle, addr))
                    continue
                row = generation.rows.get(r)
                lo = sb.index * generation.layout.sb_channels + o
                truth = row.samples[lo:lo + m.BEAT_BYTES].tobytes() if (
                    row is not None and row.samples is not None) else None
                if beat_bytes(data) != truth:
                    wrong.append((cycle, addr, r))
        sb.wrong = wrong
        if wrong:
            need |= m.FLAG_RACE
            allow |= m.FLAG_RACE | m.FLAG_GAP
            why.append("beat %x at cycle %d did not hold row %s" % (wrong[0][1], wrong[0][0],
                                                                   wrong[0][2]))
        if errors:
            need |= m.FLAG_RDERR
            allow |= m.FLAG_RDERR
            why.append("error response on beat %x at cycle %d" % (errors[0][1], errors[0][0]))
        if need & m.FLAG_GAP:
            allow |= m.FLAG_GAP
        oldest = generation.oldest(end, True)
        for r in sb.rows:
            if m.older(r, oldest) or generation.in_range(r, end):
                allow |= m.FLAG_GAP
                break
        ended = generation.end_cycle <= end
        issued = generation.issued(end, True)
        for burst in sb.bursts:
            k = sb.position[burst.addr]
            r = sb.beats[k][1]
            if m.seq_diff(issued, r) > depth or m.older(r, oldest) or ended:
                allow |= m.FLAG_RACE
        sb.rows_ok = rows_ok
        return need, allow, "; ".join(why)

    def need_met(self, need, flags):
        if need & m.FLAG_RACE and not flags & (m.FLAG_RACE | m.FLAG_GAP):
            return False
        if need & m.FLAG_GAP and not flags & m.FLAG_GAP:
            return False
        if need & m.FLAG_RDERR and not flags & m.FLAG_RDERR:
            return False
        return True

    def check_vector_subband(self, sb, got):
        flags = got["flags"]
        read = flags & READ_FLAGS
        if got["reserved"]:
            self.fail("subband %d: reserved bits set" % sb.index)
        if not self.need_met(sb.need, flags):
            self.fail("subband %d flags %02x, expected %s because %s"
                      % (sb.index, flags, flag_names(sb.need), sb.why))
            return
        if read & ~sb.allow:
            self.fail("subband %d flags %02x: %s not allowed for the observed reads and pointers"
                      % (sb.index, flags, flag_names(read & ~sb.allow)))
            return

        if bool(flags & m.FLAG_TABLE) != sb.clipped:
            self.fail("subband %d flags %02x: TABLE %s, but %s channel meets the TABLE "
                      "condition" % (sb.index, flags, "set" if flags & m.FLAG_TABLE else "clear",
                                     "a" if sb.clipped else "no"))
            return
        empty = (got["f"], got["q"], got["p"], got["n"], got["x"]) == (0, 0, 0, 0, 0)
        if read:
            if flags & m.FLAG_GAP and not sb.bursts:
                figure = "token_subbands_table_" + ("set" if sb.clipped else "clear")
                self.board.figures[figure] += 1
                if not empty or flags & m.FLAG_MASKED or got["t"]:
                    self.fail("subband %d: token with F %d Q %d P %d T %d n %d x %d flags %02x"
                              % (sb.index, got["f"], got["q"], got["p"], got["t"], got["n"],
                                 got["x"], flags))
            self.check_unmeasured(sb, got)
            return
        model = sb.model
        want = (model.f, model.q, model.p, model.t, model.n, model.x, model.flags)
        seen = (got["f"], got["q"], got["p"], got["t"], got["n"], got["x"], flags)
        if seen != want:
            self.fail("subband %d F %d Q %d P %d T %d n %d x %d flags %02x, reference model F %d "
                      "Q %d P %d T %d n %d x %d flags %02x" % ((sb.index,) + seen + want))
            return
        problems = ta.check_arrival(got, sb.arrival)
        if problems:
            self.fail("subband %d: %s" % (sb.index, "; ".join(problems)))
            return
        self.board.tally("arrivals_checked", self.mode)
        if flags & ta.FLAG_ARRIVAL:
            self.board.tally("arrival_flags", self.mode)
        self.board.exact += 1
        self.board.tally("subbands_exact", self.mode)
        if self.tails[sb.index]:
            self.board.tally("tail_subbands_exact", self.mode)
        if sb.clipped:
            self.board.tally("clipped_exact", self.mode)

    def check_unmeasured(self, sb, got):
        """A subband with a read flag is not measured: no ARRIVAL, tau or err_tau."""
        if got["flags"] & ta.FLAG_ARRIVAL:
            self.fail("subband %d flags %02x: ARRIVAL on a subband that is not measured"
                      % (sb.index, got["flags"]))
        elif got["tau_raw"] or got["err_tau_raw"]:
            self.fail("subband %d flags %02x: tau %.6f err_tau %.6f on a subband that is not "
                      "measured" % (sb.index, got["flags"], got["tau"], got["err_tau"]))

    def check_dm(self, rows, quiet=False):
        """DM fields of the result against a float64 DM fit of (flags, F, Q, P, T) per subband."""
        res = ta.unpack_result(self.record.words)
        fit = None
        if self.mode == m.DELAY_LINEAR:
            fit = ta.job_dm_fit(rows, self.job.tables, self.window, self.tails)
        problems = ta.check_dm(res, fit, self.mode)
        if problems and not quiet:
            self.fail("DM fit: " + "; ".join(problems))
        if not problems and not quiet:
            self.board.tally("dm_fields_checked", self.mode)
            if fit is not None and not res["dm_singular"]:
                self.board.tally("dm_fits", self.mode)
                share = abs(res["dm_offset"] - fit.offset) / fit.offset_error
                self.board.dm_accuracy.append(share)
            elif fit is not None:
                self.board.tally("dm_singular", self.mode)
        return problems

    # fit

    def check_fit(self, results, clipped):
        record = self.record
        res = m.unpack_result(record.words)
        res["flags"] = self.w1["flags"]
        tables = self.job.tables
        alt = {"on": self.window.on, "n_off": self.window.n_off, "mode": tables.fit_mode,
               "det_thresh": tables.det_thresh}
        if results:
            union = 0
            for got in results:
                union |= got["flags"]
            if (res["flags"] & ~m.FLAG_SINGULAR) != union:
                self.fail("result flags %02x, OR of subband flags %02x" % (res["flags"], union))
            used = [not got["flags"] & ~ta.FLAG_ARRIVAL for got in results]
            if sum(used) != self.w1["count"]:
                self.fail("subband count %d, %d subbands without a flag other than ARRIVAL"
                          % (self.w1["count"], sum(used)))
                return
            views = [View(g["f"], g["q"], g["n"], g["x"], g["p"], tail)
                     for g, tail in zip(results, self.tails)]
            self.judge(res, views, used, alt)
            self.check_dm([(g["flags"], g["f"], g["q"], g["p"], g["t"]) for g in results])
            return

        # without a vector, each subband that may carry a read flag is tried both ways
        need = 0
        allow = m.FLAG_SINGULAR
        choices = []
        views = []
        for sb in self.subbands:
            model = sb.model
            allow |= sb.allow
            if sb.clipped:
                need |= m.FLAG_TABLE
            if sb.need:
                need |= m.FLAG_GAP if sb.need & m.FLAG_GAP else sb.need & m.FLAG_RDERR
                choices.append([False])
                views.append(None)
                continue
            # a read flag would take ARRIVAL away with the measurement
            need |= model.flags & ~(m.FLAG_TABLE | (ta.FLAG_ARRIVAL if sb.allow else 0))
            allow |= model.flags
            views.append(View(model.f, model.q, model.n, model.x, model.p,
                              self.tails[sb.index]))
            views[-1].dm_row = (model.flags, model.f, model.q, model.p, model.t)
            usable = not model.flags & ~ta.FLAG_ARRIVAL
            options = [True] if usable else []
            if sb.allow or not usable:
                options.append(False)
            choices.append(options)
        flags = res["flags"]
        if flags & need != need or flags & ~(allow | need):
            self.fail("flags %02x, expected %s with %s allowed" % (
                flags, flag_names(need), flag_names(allow & ~need)))
            return
        combos = list(itertools.product(*choices))
        if len(combos) > 4096:
            self.fail("too many open subband outcomes to check")
            return
        problems = None
        for combo in combos:
            if sum(combo) != self.w1["count"]:
                problems = problems or ["subband count %d, expected %d"
                                        % (self.w1["count"], sum(combo))]
                continue
            issues = self.judge(res, views, combo, alt, quiet=True)
            rows = [view.dm_row if inc else (m.FLAG_GAP, 0, 0, 0, 0)
                    for view, inc in zip(views, combo)]
            issues = issues or ["DM fit: " + p for p in self.check_dm(rows, quiet=True)]
            if not issues:
                self.check_dm(rows)
                return
            problems = issues
        self.fail("; ".join(problems or ["no subband outcome fits"]))

    def judge(self, res, views, used, alt, quiet=False):
        for view, inc in zip(views, used):
            if inc and (view.f <= 0 or view.q == 0 or view.n == 0):
                issue = ["subband without a flag has F %d Q %d n %d" % (view.f, view.q, view.n)]
                if not quiet:
                    self.fail(issue[0])
                return issue
        fit = compare.fit_of(views, used, alt)
        issues = compare.check_fit(res, fit, alt["mode"])
        if issues and not quiet:
            self.fail("fit: " + "; ".join(issues))
        if not issues and not fit.singular:
            relative = abs(res["error"] - fit.error) / fit.error if fit.error > 0 else 0.0
            self.board.accuracy.append((res["index"] - fit.index, relative))
        return issues


class View:
    def __init__(self, f, q, n, x, p=0, tail=0):
        self.f = f
        self.q = q
        self.n = n
        self.x = x
        self.p = p
        self.tail = tail


def flag_names(flags):
    if flags & m.FLAG_RACE and flags & m.FLAG_GAP:
        return "RACE or GAP"
    return ta.flag_names(flags)
