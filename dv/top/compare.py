"""Scoreboard of a top-level test: compares what the testbench saw with
the reference model's expectation and prints TEST PASSED when all match."""

import itertools
import json
import math
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import hvf_model as m  # noqa: E402

INDEX_TOL = 0.005
ERROR_REL = 0.02
AMP_TOL = 0.005
CURV_TOL = 0.01
CURV_REL = 0.01
CHI_REL = 0.02
CHI_TOL = 0.01
RES_LSB = 2.0 ** -m.RES_FRAC
CHI_WEIGHT_LIMIT = 2.0 ** 20
DM_CHI_WEIGHT_LIMIT = 2.0 ** 17
RESULT_WORDS = m.RESULT_WORDS
DM_REL = 0.02
TAU_REL = 2.0 ** -18
TAU_ABS = 2.0 ** -16
ERR_TAU_REL = 2.0 ** -12
ERR_TAU_ABS = 2.0 ** -16
# spectral-fit outcome of a subband: left out, with ARRIVAL only, or in both fits
LEFT_OUT, SPECTRAL, BOTH = 0, 1, 2
DROP_WORDS = 2
# the edges around a bound at which the beam-start case offers candidates
SPREAD = 20


class Report:
    def __init__(self, limit=40):
        self.errors = 0
        self.limit = limit

    def error(self, text):
        self.errors += 1
        if self.errors <= self.limit:
            print("Error: " + text)


def read_lines(path, report, required=True):
    if not os.path.exists(path):
        if required:
            report.error("missing output file %s" % os.path.basename(path))
        return []
    with open(path) as f:
        return [line.split() for line in f if line.strip()]


class SubbandView:
    def __init__(self, exp):
        self.f = int(exp["f"])
        self.q = int(exp["q"])
        self.p = int(exp.get("p", 0))
        self.t = int(exp.get("t", 0))
        self.n = exp["n"]
        self.x = exp["x"]
        self.tail = exp.get("tail", 0)
        self.flags = exp["flags"]
        self.free = exp["free_flags"]
        self.values_free = exp["values_free"]
        self.neg = exp["neg"]


def vector_subband(vector, j):
    start = 1 + m.VEC_SB_WORDS * j
    return m.unpack_vector_subband(vector[start:start + m.VEC_SB_WORDS])


def fit_of(subbands, included, alt):
    window = m.Window(on=alt["on"], pre=alt["n_off"], post=0)
    x, y, w = [], [], []
    for sb, inc in zip(subbands, included):
        if not inc:
            continue
        if sb.f <= 0 or sb.q == 0 or sb.n == 0:
            return None
        yy, ww = m.log_domain(sb, window)
        x.append(sb.x / 2.0 ** m.LOGFREQ_FRAC)
        y.append(yy)
        w.append(ww)
    return m.wls_fit(x, y, w, alt["mode"], alt["det_thresh"])


def window_of(alt):
    return m.Window(on=alt["on"], pre=alt["n_off"], post=0)


def dm_of(subbands, classes, alt):
    """Float64 DM fit over the subbands whose outcome is BOTH."""
    flags = [0 if c == BOTH else m.FLAG_GAP for c in classes]
    return m.dm_fit_subbands(subbands, window_of(alt), alt.get("ref_delay", []),
                             alt.get("delay_mode", m.DELAY_NEAREST), alt["det_thresh"], flags)


def outcome_class(flags):
    if flags & ~m.FLAG_ARRIVAL:
        return LEFT_OUT
    return SPECTRAL if flags & m.FLAG_ARRIVAL else BOTH


def check_arrival(got, sb, flags, alt, accuracy=None):
    """tau and err_tau of one vector subband against float64 from the exact
    T, F, Q, P, N and W; zero where the subband is not measured or W = 1."""
    tau, _, err = m.arrival(sb, window_of(alt), flags)
    if err == 0.0:
        if got["tau_raw"] or got["err_raw"]:
            return ["tau %.6f err_tau %.6f, expected 0 for a subband without an arrival"
                    % (got["tau"], got["err_tau"])]
        return []
    tau = saturate(tau, m.TAU_FRAC, symmetric=True)
    err = saturate(err, m.RES_FRAC, False)
    problems = []
    tau_bound = TAU_REL * abs(tau) + TAU_ABS
    err_bound = ERR_TAU_REL * err + ERR_TAU_ABS
    if abs(got["tau"] - tau) > tau_bound:
        problems.append("tau %.7f, T / 2F %.7f" % (got["tau"], tau))
    if abs(got["err_tau"] - err) > err_bound:
        problems.append("err_tau %.7f, float64 %.7f" % (got["err_tau"], err))
    if accuracy is not None:
        accuracy.append((abs(got["tau"] - tau) / tau_bound, abs(got["err_tau"] - err) / err_bound,
                         alt.get("delay_mode", m.DELAY_NEAREST)))
    return problems


def check_dm(res, w1, dm, alt):
    """Empty list when the DM words agree with the float64 DM fit."""
    problems = []
    bit = w1["dm_singular"]
    if alt.get("delay_mode", m.DELAY_NEAREST) != m.DELAY_LINEAR:
        if bit or res["dm_count"] or any(res["dm_raw"]):
            problems.append("DM fields, count or DM_SINGULAR set in nearest mode")
        return problems
    if res["dm_count"] != dm.count:
        problems.append("DM count %d, expected %d" % (res["dm_count"], dm.count))
    if dm.singular and not dm.singular_free and not bit:
        problems.append("DM_SINGULAR expected (det %.3g)" % dm.det)
    if not dm.singular and not dm.singular_free and bit:
        problems.append("DM_SINGULAR not expected (det %.3g)" % dm.det)
    if bit:
        if any(res["dm_raw"]):
            problems.append("DM_SINGULAR result with non-zero DM fields")
        return problems
    half = 0.5 * RES_LSB
    checks = [
        ("DM offset", res["dm_offset"], saturate(dm.offset, m.RES_FRAC), DM_REL * dm.error, 0.0,
         half),
        ("DM offset error", res["dm_error"], saturate(dm.error, m.RES_FRAC, False), 0.0, DM_REL,
         half),
        ("arrival offset", res["arrival"], saturate(dm.arrival, m.RES_FRAC),
         DM_REL * dm.arrival_error, 0.0, half),
        ("arrival offset error", res["arrival_error"],
         saturate(dm.arrival_error, m.RES_FRAC, False), 0.0, DM_REL, half),
    ]
    # the DM chi-square limit holds while every arrival weight is below 2^17
    if dm.max_weight < DM_CHI_WEIGHT_LIMIT:
        checks.append(("DM chi-square", res["dm_chi2"],
                       min(dm.chi2, ((1 << m.DMCHI_BITS) - 1) / 2.0 ** m.CHI_FRAC), CHI_TOL,
                       CHI_REL, 0.0))
    for name, got, ref, abs_tol, rel_tol, floor in checks:
        if not close(got, ref, abs_tol, rel_tol, floor):
            problems.append("%s %.6f, float64 DM fit %.6f" % (name, got, ref))
    return problems


def dm_figures(res, dm):
    """Differences of one DM result, each over the bound it is held to."""
    return {
        "offset": (res["dm_offset"] - dm.offset) / dm.error,
        "arrival": (res["arrival"] - dm.arrival) / dm.arrival_error,
        "error_rel": (res["dm_error"] - dm.error) / dm.error,
        "arrival_error_rel": (res["arrival_error"] - dm.arrival_error) / dm.arrival_error,
        "chi2": (abs(res["dm_chi2"] - dm.chi2) / (CHI_TOL + CHI_REL * dm.chi2)
                 if dm.max_weight < DM_CHI_WEIGHT_LIMIT else 0.0),
        "float64_offset": dm.offset,
        "float64_error": dm.error,
        "block_offset": res["dm_offset"],
        "block_error": res["dm_error"],
        "block_arrival": res["arrival"],
        "float64_arrival": dm.arrival,
        "float64_arrival_error": dm.arrival_error,
    }


def close(got, ref, abs_tol, rel_tol, floor=0.0):
    return abs(got - ref) <= max(abs_tol + rel_tol * abs(ref), floor)


def saturate(value, frac, signed=True, symmetric=False):
    scale = 2.0 ** frac
    if signed:
        low = -(2.0 ** 31 - 1) if symmetric else -2.0 ** 31
        return max(low / scale, min((2.0 ** 31 - 1) / scale, value))
    return max(0.0, min((2.0 ** 32 - 1) / scale, value))


def check_fit(res, fit, mode):
    """Empty list when the result words agree with the float64 fit."""
    problems = []
    singular_bit = bool(res["flags"] & m.FLAG_SINGULAR)
    if fit.singular and not fit.singular_free and not singular_bit:
        problems.append("SINGULAR expected (det %.3g)" % fit.det)
    if not fit.singular and not fit.singular_free and singular_bit:
        problems.append("SINGULAR not expected (det %.3g)" % fit.det)
    if singular_bit:
        if any(res["raw"]) or res["chi2_raw"]:
            problems.append("SINGULAR result with non-zero fields")
        return problems
    checks = [
        ("index", res["index"], saturate(fit.index, m.RES_FRAC), INDEX_TOL, 0.0, 0.0),
        ("error", res["error"], saturate(fit.error, m.RES_FRAC, False), 0.0, ERROR_REL,
         0.5 * RES_LSB),
        ("amplitude", res["amplitude"], saturate(fit.amplitude, m.RES_FRAC), AMP_TOL, 0.0, 0.0),
    ]
    # the chi-square limit holds while every weight is below 2^20
    if fit.max_weight < CHI_WEIGHT_LIMIT:
        checks.append(("chi2", res["chi2"], saturate(fit.chi2, m.CHI_FRAC, False), CHI_TOL, CHI_REL,
                       0.0))
    if mode:
        checks.append(("curvature", res["curvature"], saturate(fit.curvature, m.RES_FRAC), CURV_TOL,
                       CURV_REL, 0.0))
    elif res["raw"][2] != 0:
        problems.append("curvature %g in power-law mode" % res["curvature"])
    for name, got, ref, abs_tol, rel_tol, floor in checks:
        if not close(got, ref, abs_tol, rel_tol, floor):
            problems.append("%s %.6f, float64 fit %.6f" % (name, got, ref))
    return problems


def match_result(words, vector, alt, accuracy, arrivals=None):
    """Return a list of problems; empty when the record matches this alternative.

    accuracy collects the spectral fit's differences, and arrivals, when
    given, a dict with the lists "tau" and "dm" of the arrival figures."""
    problems = []
    if words[0] != alt["w0"]:
        return ["word 0 %016x, expected %016x" % (words[0], alt["w0"])]
    if len(words) != RESULT_WORDS:
        return ["result of %d words" % len(words)]
    w1 = m.unpack_word1(words[1])
    for field in ("dm", "beam", "snr"):
        if w1[field] != alt[field]:
            problems.append("%s %d, expected %d" % (field, w1[field], alt[field]))
    if w1["reason"] != 0 or w1["reserved"] != 0:
        problems.append("reason or reserved bits set in a result")
    if w1["delay_mode"] != alt.get("delay_mode", m.DELAY_NEAREST):
        problems.append("delay mode %d in word 1, expected %d" % (w1["delay_mode"],
                                                                 alt.get("delay_mode", 0)))
    res = m.unpack_result(words)
    res["flags"] = w1["flags"]
    subbands = [SubbandView(s) for s in alt["subbands"]]
    tau_figures = []

    if alt["vector"] is True and vector is None:
        problems.append("fluence vector missing")
    if alt["vector"] is False and vector is not None:
        problems.append("fluence vector not expected")
    if problems:
        return problems

    if vector is not None:
        if len(vector) != m.vector_words(len(subbands)):
            return ["vector of %d words for %d subbands" % (len(vector), len(subbands))]
        v0 = m.unpack_word0(vector[0])
        r0 = m.unpack_word0(words[0])
        if (v0["epoch"], v0["wcode"], v0["tag"], v0["seq"]) != (r0["epoch"], r0["wcode"], r0["tag"],
                                                                  r0["seq"]):
            problems.append("vector word 0 %016x does not match its result" % vector[0])
        choices = []
        for j, sb in enumerate(subbands):
            got = vector_subband(vector, j)
            if got["reserved"]:
                problems.append("subband %d: reserved bits set" % j)
            fixed = sb.flags & ~sb.free
            if (got["flags"] & ~sb.free) != fixed:
                problems.append("subband %d flags %02x, expected %02x (free %02x)"
                                % (j, got["flags"], sb.flags, sb.free))
            others = got["flags"] & ~m.FLAG_NEG
            if bool(got["flags"] & m.FLAG_NEG) != (others == 0 and sb.neg):
                problems.append("subband %d flags %02x: NEG is for F <= 0 or Q = 0 without another "
                                "flag" % (j, got["flags"]))
            if not sb.values_free or not others & ~m.FLAG_ARRIVAL:
                exp = (sb.f, sb.q, sb.p, sb.t, sb.n, sb.x)
                if sb.flags & (m.FLAG_MASKED | m.FLAG_GAP):
                    exp = (0, 0, 0, 0, 0, 0)
                seen = (got["f"], got["q"], got["p"], got["t"], got["n"], got["x"])
                if seen != exp:
                    problems.append("subband %d F %d Q %d P %d T %d n %d x %d, expected F %d Q %d "
                                    "P %d T %d n %d x %d" % ((j,) + seen + exp))
                else:
                    problems += ["subband %d: %s" % (j, p) for p in
                                 check_arrival(got, sb, got["flags"], alt, tau_figures)]
                    # with the values known, ARRIVAL follows from them and the other flags
                    want = (not got["flags"] & m.FLAGS_UNMEASURED and m.arrival_rule(
                        sb.f, sb.q, sb.t, alt["on"] + sb.tail, alt.get("edge", 0),
                        alt.get("delay_mode", m.DELAY_NEAREST)))
                    if bool(got["flags"] & m.FLAG_ARRIVAL) != want:
                        problems.append("subband %d flags %02x: ARRIVAL %s" % (
                            j, got["flags"], "expected" if want else "not expected"))
            elif got["tau_raw"] or got["err_raw"] or got["flags"] & m.FLAG_ARRIVAL:
                problems.append("subband %d flags %02x with an arrival" % (j, got["flags"]))
            choices.append([outcome_class(got["flags"])])
        flag_union = 0
        for j in range(len(subbands)):
            flag_union |= vector_subband(vector, j)["flags"]
        if (res["flags"] & ~m.FLAG_SINGULAR) != flag_union:
            problems.append("result flags %02x, OR of subband flags %02x" % (res["flags"], flag_union))
        if problems:
            return problems
    else:
        choices = []
        for sb in subbands:
            opts = []
            if (sb.flags & ~sb.free & ~m.FLAG_ARRIVAL) == 0 and not sb.neg:
                # a free ARRIVAL is decided by the values once the subband stays clean
                opts.append(SPECTRAL if (sb.flags | sb.free) & m.FLAG_ARRIVAL else BOTH)
            if sb.flags & ~m.FLAG_ARRIVAL or sb.free & (m.FLAG_GAP | m.FLAG_RACE | m.FLAG_RDERR):
                opts.append(LEFT_OUT)
            choices.append(opts)

    need = 0
    allow = m.FLAG_SINGULAR
    for sb in subbands:
        need |= sb.flags & ~sb.free
        allow |= sb.flags | sb.free
    if vector is None:
        if res["flags"] & need != need or res["flags"] & ~allow:
            problems.append("flags %02x, expected %02x (free %02x)" % (res["flags"], need,
                                                                       allow & ~need))
            return problems

    best = None
    combos = list(itertools.product(*choices))
    if len(combos) > 4096:
        return ["too many open subband outcomes to check"]
    for combo in combos:
        count = sum(1 for c in combo if c != LEFT_OUT)
        if count != w1["count"]:
            best = best or ["subband count %d, expected %d" % (w1["count"], count)]
            continue
        fit = fit_of(subbands, [c != LEFT_OUT for c in combo], alt)
        if fit is None:
            continue
        issues = check_fit(res, fit, alt["mode"])
        dm = dm_of(subbands, combo, alt)
        issues += check_dm(res, w1, dm, alt)
        if not issues:
            if not fit.singular:
                accuracy.append((res["index"] - fit.index, res["error"], fit.error,
                                 alt.get("delay_mode", m.DELAY_NEAREST)))
            if arrivals is not None:
                arrivals["tau"].extend(tau_figures)
                if not dm.singular and not w1["dm_singular"] and dm.count:
                    arrivals["dm"].append(dm_figures(res, dm))
            return problems
        best = issues
    return problems + (best or ["no subband outcome fits"])


def match_drop(words, alt):
    if len(words) != DROP_WORDS:
        return ["drop record of %d words" % len(words)]
    if words[0] != alt["w0"]:
        return ["word 0 %016x, expected %016x" % (words[0], alt["w0"])]
    got = words[1]
    exp = alt["w1"]
    # a job dropped after dispatch may carry what it gathered so far
    mask = ~((0xFF << 30) | (0x7F << 23)) if alt["flags_free"] else ~0
    if (got & mask) != (exp & mask):
        g = m.unpack_word1(got)
        e = m.unpack_word1(exp)
        return ["word 1 %016x (%s), expected %016x (%s)" % (
            got, m.REASON_NAMES.get(g["reason"], g["reason"]), exp,
            m.REASON_NAMES.get(e["reason"], e["reason"]))]
    return []


def describe(alt):
    if alt["kind"] == "drop":
        return "drop %s epoch %d" % (m.REASON_NAMES.get(m.unpack_word1(alt["w1"])["reason"]),
                                     alt["epoch"])
    return "result epoch %d" % alt["epoch"]


def check_records(outdir, expect, report, accuracy, matched=None, arrivals=None):
    lines = read_lines(os.path.join(outdir, "records.txt"), report)
    accepted = read_lines(os.path.join(outdir, "accepted.txt"), report)
    records = expect["records"]
    acc_era = {}
    for fields in accepted:
        era, tag = int(fields[1]), int(fields[2])
        if tag in acc_era:
            report.error("host tag %d accepted twice" % tag)
        acc_era[tag] = era

    stream = []
    for fields in lines:
        era = int(fields[1])
        if any(c in w for w in fields[3:] for c in "xXzZ"):
            report.error("record with unknown bits: %s" % " ".join(fields[3:6]))
            continue
        words = [int(w, 16) for w in fields[3:]]
        if len(words) != int(fields[2]) or not words:
            report.error("malformed record line: %s" % " ".join(fields))
            continue
        stream.append((era, words))

    seen = {}
    i = 0
    while i < len(stream):
        era, words = stream[i]
        kind = m.unpack_word0(words[0])["type"]
        tag = m.unpack_word0(words[0])["tag"]
        vector = None
        if kind == m.REC_VECTOR:
            report.error("fluence vector for tag %d without its result" % tag)
            i += 1
            continue
        if kind == m.REC_RESULT and i + 1 < len(stream):
            nera, nwords = stream[i + 1]
            if m.unpack_word0(nwords[0])["type"] == m.REC_VECTOR and nera == era:
                vector = nwords
                i += 1
        i += 1
        if kind not in (m.REC_RESULT, m.REC_DROP):
            report.error("record of type %d: %s" % (kind, " ".join("%016x" % w for w in words)))
            continue
        if tag in seen:
            report.error("second record for host tag %d" % tag)
            continue
        seen[tag] = era
        exp = records.get(str(tag))
        if exp is None:
            report.error("record for host tag %d, which the model did not expect" % tag)
            continue
        if acc_era.get(tag) != era:
            report.error("record for host tag %d in reset era %d, accepted in era %s"
                         % (tag, era, acc_era.get(tag)))
        failures = []
        for alt in exp["alts"]:
            if kind == m.REC_DROP and alt["kind"] == "drop":
                problems = match_drop(words, alt)
            elif kind == m.REC_RESULT and alt["kind"] == "result":
                before = len(arrivals["dm"]) if arrivals is not None else 0
                problems = match_result(words, vector, alt, accuracy, arrivals)
                if not problems and arrivals is not None and len(arrivals["dm"]) > before:
                    arrivals["by_tag"][tag] = arrivals["dm"][-1]
            else:
                problems = ["a %s was expected" % describe(alt)]
            if not problems:
                failures = None
                if matched is not None:
                    matched[tag] = (words, vector, alt)
                break
            failures.append("%s: %s" % (describe(alt), "; ".join(problems)))
        if failures is not None:
            report.error("host tag %d mismatch: %s" % (tag, " | ".join(failures)))
        elif str(tag) in expect["injections"] and kind == m.REC_RESULT:
            injected = expect["injections"][str(tag)]
            res = m.unpack_result(words)
            if abs(res["index"] - injected) > 4.0 * res["error"] + 0.02:
                report.error("host tag %d: index %.4f +- %.4f, injected %.4f"
                             % (tag, res["index"], res["error"], injected))

    for key, exp in records.items():
        tag = int(key)
        if tag not in seen and not exp["optional"]:
            report.error("no record for host tag %d (expected %s)"
                         % (tag, " or ".join(describe(a) for a in exp["alts"])))
        if tag not in acc_era and not exp["optional"]:
            report.error("host tag %d was never accepted on s_axis_cand" % tag)
    for tag in acc_era:
        if str(tag) not in records:
            report.error("host tag %d accepted but not known to the model" % tag)
    results = sum(1 for _, w in stream if m.unpack_word0(w[0])["type"] == m.REC_RESULT)
    drops = sum(1 for _, w in stream if m.unpack_word0(w[0])["type"] == m.REC_DROP)
    print("records: %d results, %d drops, %d candidates accepted" % (results, drops, len(acc_era)))


def check_apb(outdir, expect, report):
    lines = read_lines(os.path.join(outdir, "apb.txt"), report)
    exp = expect["apb"]
    if len(lines) != len(exp):
        report.error("%d APB accesses logged, %d expected" % (len(lines), len(exp)))
    for got, want in zip(lines, exp):
        op, addr = got[0], int(got[1], 16)
        if op != want["op"] or addr != want["addr"]:
            report.error("APB log out of step: %s 0x%05x against %s 0x%05x"
                         % (op, addr, want["op"], want["addr"]))
            return
        err = int(got[-1])
        if err != want["err"]:
            report.error("APB %s 0x%05x: pslverr %d, expected %d" % (op, addr, err, want["err"]))
            continue
        if op == "r" and not err:
            if any(c in got[2] for c in "xXzZ"):
                report.error("APB read 0x%05x returned unknown bits %s" % (addr, got[2]))
                continue
            data = int(got[2], 16)
            if "lo" in want:
                if not want["lo"] <= data <= want["hi"]:
                    report.error("APB read 0x%05x: %d, expected %d to %d"
                                 % (addr, data, want["lo"], want["hi"]))
            elif (data ^ want["value"]) & want["mask"]:
                report.error("APB read 0x%05x: 0x%08x, expected 0x%08x under mask 0x%08x"
                             % (addr, data, want["value"], want["mask"]))


def check_dram(outdir, expect, report, figures):
    """Ring rows still held in DRAM, beat by beat; a row with any wrong beat is lost."""
    if not expect["dram_check"]:
        return
    # a beam may have several placements when a bump left its first row open
    placements = {}
    for fields in read_lines(os.path.join(outdir, "dram_expect.txt"), report):
        beam, seq, alt = int(fields[2]), int(fields[3]), int(fields[4])
        placements.setdefault(beam, {}).setdefault(alt, []).append((int(fields[0], 16), fields[1], seq))
    got = {}
    for fields in read_lines(os.path.join(outdir, "dram.txt"), report):
        if any(c in fields[1] for c in "xXzZ"):
            got[int(fields[0], 16)] = fields[1]
            continue
        got[int(fields[0], 16)] = int(fields[1], 16).to_bytes(32, "little").hex()
    bad = 0
    lost = set()
    beats = 0
    rows = 0
    for beam, alts in sorted(placements.items()):
        best = None
        for alt, entries in alts.items():
            wrong = [(a, d, q) for a, d, q in entries if got.get(a) != d]
            if best is None or len(wrong) < len(best[1]):
                best = (entries, wrong)
        entries, wrong = best
        beats += len(entries)
        rows += len({q for _, _, q in entries})
        for addr, data, seq in wrong:
            bad += 1
            lost.add((beam, seq))
            if bad <= 5:
                report.error("DRAM 0x%x (beam %d row %d) holds %s, expected %s"
                             % (addr, beam, seq, got.get(addr), data))
    if bad:
        report.error("%d of %d ring beats wrong in DRAM" % (bad, beats))
    print("dram: %d ring beats of %d rows checked" % (beats, rows))
    figures["lost_spectra"] = len(lost)
    print("FIGURE lost_spectra %d" % len(lost))


def figure(figures, name, value):
    figures[name] = value
    print("FIGURE %s %.6f" % (name, value))


MODE_NAMES = {m.DELAY_NEAREST: "nearest", m.DELAY_LINEAR: "linear"}


def check_captures(expect, report, matched, figures):
    """Fluence of each subband over the pulse's own, and the box formula, from the vectors."""
    captured = {}
    for key, spec in sorted(expect.get("captures", {}).items()):
        if int(key) not in matched or matched[int(key)][1] is None:
            report.error("host tag %s: no checked result with its vector" % key)
            continue
        vector = matched[int(key)][1]
        for j, (norm, exact) in enumerate(zip(spec["norm"], spec["exact"])):
            f = vector_subband(vector, j)["f"]
            if exact is not None and f != int(exact):
                report.error("host tag %s subband %d: F %d, the formula gives %s"
                             % (key, j, f, exact))
            captured.setdefault(spec["label"], []).append(f / norm)
    for label, values in sorted(captured.items()):
        figure(figures, "captured_%s_min" % label, min(values))
        figure(figures, "captured_%s_max" % label, max(values))
        figure(figures, "captured_%s_mean" % label, sum(values) / len(values))


def index_offsets(expect, matched, figures):
    """Fitted index against the injected one, per delay mode, as figures only."""
    offsets = {}
    for key, injected in expect.get("injected_index", {}).items():
        if int(key) not in matched:
            continue
        words, _, alt = matched[int(key)]
        if m.unpack_word1(words[1])["flags"] & m.FLAG_SINGULAR:
            continue
        offset = m.unpack_result(words)["index"] - injected
        offsets.setdefault(MODE_NAMES[alt.get("delay_mode", 0)], []).append(offset)
    for mode, values in sorted(offsets.items()):
        mean = sum(values) / len(values)
        spread = math.sqrt(sum((v - mean) ** 2 for v in values) / len(values))
        figure(figures, "index_offset_%s_mean" % mode, mean)
        figure(figures, "index_offset_%s_rms" % mode, spread)
        figure(figures, "index_offset_%s_count" % mode, len(values))


def worst(values):
    return max(abs(v) for v in values) if values else 0.0


def arrival_figures(arrivals, figures):
    """Worst arrival and DM differences, each over its own bound (1 is the bound)."""
    if arrivals["tau"]:
        figure(figures, "tau_worst_of_bound", worst([a[0] for a in arrivals["tau"]]))
        figure(figures, "err_tau_worst_of_bound", worst([a[1] for a in arrivals["tau"]]))
        figure(figures, "arrivals_checked", len(arrivals["tau"]))
    if arrivals["dm"]:
        dm = arrivals["dm"]
        figure(figures, "dm_offset_worst_of_error", worst([d["offset"] for d in dm]))
        figure(figures, "arrival_offset_worst_of_error", worst([d["arrival"] for d in dm]))
        figure(figures, "dm_error_worst_rel", worst([d["error_rel"] for d in dm]))
        figure(figures, "arrival_error_worst_rel", worst([d["arrival_error_rel"] for d in dm]))
        figure(figures, "dm_chi2_worst_of_bound", worst([d["chi2"] for d in dm]))
        figure(figures, "dm_fits_checked", len(dm))


def injected_dm_figures(expect, arrivals, matched, figures):
    """DM pulls against the injected offsets in linear mode, and the arrival
    bias of nearest mode against the true arrivals."""
    injected = expect.get("injected_dm", {})
    pulls = []
    block_pulls = []
    arrival_pulls = []
    bias = []
    for key, truth in sorted(injected.items()):
        tag = int(key)
        if truth["mode"] == m.DELAY_LINEAR and tag in arrivals["by_tag"]:
            d = arrivals["by_tag"][tag]
            pulls.append((d["float64_offset"] - truth["offset"]) / d["float64_error"])
            arrival_pulls.append((d["float64_arrival"] - truth["arrival"])
                                 / d["float64_arrival_error"])
            if d["block_error"] > 0:
                block_pulls.append((d["block_offset"] - truth["offset"]) / d["block_error"])
        if truth["mode"] == m.DELAY_NEAREST and tag in matched and matched[tag][1] is not None:
            _, vector, alt = matched[tag]
            for j, true_tau in enumerate(truth["tau"]):
                got = vector_subband(vector, j)
                # tau is taken from the middle of the window with its tail, the truth from
                # the middle of on
                tail = int(alt["subbands"][j].get("tail", 0))
                if got["err_raw"]:
                    bias.append(got["tau"] + 0.5 * tail - true_tau)
    if pulls:
        figure(figures, "dm_pull_rms", math.sqrt(sum(p * p for p in pulls) / len(pulls)))
        figure(figures, "dm_pull_mean", sum(pulls) / len(pulls))
        figure(figures, "dm_pull_count", len(pulls))
    if arrival_pulls:
        figure(figures, "arrival_pull_rms",
               math.sqrt(sum(p * p for p in arrival_pulls) / len(arrival_pulls)))
    if block_pulls:
        figure(figures, "dm_pull_rms_block",
               math.sqrt(sum(p * p for p in block_pulls) / len(block_pulls)))
    if bias:
        figure(figures, "arrival_bias_nearest", sum(bias) / len(bias))
        figure(figures, "arrival_bias_nearest_count", len(bias))


def check_figures(outdir, expect, report, accuracy, figures, matched=None, arrivals=None):
    for fields in read_lines(os.path.join(outdir, "figures.txt"), report, required=False):
        figures[fields[0]] = float(fields[1])
    if accuracy:
        index_worst = max(abs(a[0]) for a in accuracy)
        error_worst = max(abs(a[1] - a[2]) / a[2] if a[2] > 0 else 0.0 for a in accuracy)
        figures["index_worst"] = index_worst
        figures["error_worst_rel"] = error_worst
        print("FIGURE index_worst %.6f" % index_worst)
        print("FIGURE error_worst_rel %.6f" % error_worst)
        modes = {a[3] for a in accuracy}
        if len(modes) > 1:
            for mode in sorted(modes):
                part = [a for a in accuracy if a[3] == mode]
                figure(figures, "index_worst_%s" % MODE_NAMES[mode], max(abs(a[0]) for a in part))
                figure(figures, "error_worst_rel_%s" % MODE_NAMES[mode],
                       max(abs(a[1] - a[2]) / a[2] if a[2] > 0 else 0.0 for a in part))
    if matched is not None:
        check_captures(expect, report, matched, figures)
        index_offsets(expect, matched, figures)
    if arrivals is not None:
        arrival_figures(arrivals, figures)
        if matched is not None:
            injected_dm_figures(expect, arrivals, matched, figures)
    for name, (low, high) in expect.get("ranges", {}).items():
        if name not in figures:
            report.error("figure %s was not measured" % name)
        elif not low <= figures[name] <= high:
            report.error("figure %s is %g, outside %g to %g" % (name, figures[name], low, high))
    for name, (op, value) in expect["targets"].items():
        if name not in figures:
            report.error("figure %s was not measured" % name)
            continue
        got = figures[name]
        ok = {">=": got >= value, "<=": got <= value, "==": got == value}[op]
        if not ok:
            report.error("figure %s is %g, target %s %g" % (name, got, op, value))


def read_edges(outdir, report):
    """Candidates taken (tag to edge), sequence beats and tlasts by beam and
    sequence, and the AW and W transfers in order."""
    edges = {"cand": {}, "seq": {}, "first": {}, "last": {}, "aw": [], "w": [], "stalls": 0}
    pending = {}
    for fields in read_lines(os.path.join(outdir, "edges.txt"), report):
        kind, edge = fields[0], int(fields[1])
        if kind == "C":
            tag = int(fields[2])
            if tag in edges["cand"]:
                report.error("host tag %d taken twice on s_axis_cand" % tag)
            edges["cand"][tag] = edge
        elif kind == "c":
            edges["stalls"] += 1
        elif kind == "S":
            beam, seq = int(fields[2]), int(fields[3])
            edges["seq"][(beam, seq)] = edge
            edges["first"].setdefault(beam, edge)
            pending[beam] = edge
        elif kind == "L":
            beam = int(fields[2])
            if beam in pending:
                edges["last"].setdefault(pending.pop(beam), edge)
        elif kind == "A":
            edges["aw"].append((edge, int(fields[2], 16), int(fields[3]) + 1))
        elif kind == "W":
            edges["w"].append(edge)
    return edges


def record_kind(matched, tag):
    """'generation' for a GENERATION drop, 'result', 'drop' or None."""
    if tag not in matched:
        return None
    words = matched[tag][0]
    kind = m.unpack_word0(words[0])["type"]
    if kind == m.REC_RESULT:
        return "result"
    if m.unpack_word1(words[1])["reason"] == m.DROP_GENERATION:
        return "generation"
    return "drop"


def check_beam_start(outdir, expect, report, matched, figures):
    """A candidate taken before the third edge after the sequence beat of its
    beam's first packet must find the beam not started, and one taken at the
    second edge after that packet's tlast or later must find it started."""
    probes = expect.get("timing", {}).get("beam_start")
    if not probes:
        return
    edges = read_edges(outdir, report)
    classes = {"before": 0, "between": 0, "after": 0}
    dropped_between = 0
    offsets = {}
    hits = set()
    for probe in probes:
        tag, beam = probe["tag"], probe["beam"]
        taken = edges["cand"].get(tag)
        seq_edge = edges["first"].get(beam)
        last_edge = edges["last"].get(seq_edge)
        if taken is None or seq_edge is None or last_edge is None:
            report.error("host tag %d: candidate, sequence beat or tlast of beam %d not seen"
                         % (tag, beam))
            continue
        outcome = record_kind(matched, tag)
        if outcome is None:
            report.error("host tag %d: no record that matches the model" % tag)
            continue
        if taken < seq_edge + 3:
            kind = "before"
            legal = outcome == "generation"
        elif taken >= last_edge + 2:
            kind = "after"
            legal = outcome != "generation"
        else:
            kind = "between"
            legal = True
            dropped_between += outcome == "generation"
        classes[kind] += 1
        if not legal:
            report.error("host tag %d on beam %d taken at edge %d, sequence beat at %d, tlast at "
                         "%d: %s, but the beam must count as %s"
                         % (tag, beam, taken, seq_edge, last_edge,
                            "GENERATION drop" if outcome == "generation" else outcome,
                            "not started" if kind == "before" else "started"))
        bound = seq_edge + 3 if probe["bound"] == "low" else last_edge + 2
        offsets.setdefault(probe["window"], set()).add(taken - bound)
        if last_edge + 2 == seq_edge + 3:
            hits.add(taken - seq_edge)
    for window, seen in sorted(offsets.items()):
        inside = [o for o in seen if -SPREAD <= o <= SPREAD]
        figure(figures, "start_offsets_%s" % window, len(inside))
    for offset in (2, 3):
        if offset not in hits:
            report.error("no candidate of a one-beat first packet taken at its sequence beat + %d"
                         % offset)
    for kind, count in classes.items():
        figure(figures, "start_%s" % kind, count)
    figure(figures, "start_between_generation", dropped_between)
    figure(figures, "start_cand_stalls", edges["stalls"])


def row_writes(edges, timing):
    """W edges of every row written, by (beam, sequence), in transfer order."""
    base, stride = timing["base"], timing["stride"]
    depth, width = timing["depth"], timing["sb_channels"]
    rows = {}
    position = 0
    for _, addr, beats in edges["aw"]:
        offset = addr - base
        beam = offset // stride
        slot = (offset % stride) % (depth * width) // width
        seq = m.seq_add(timing["gen_start"].get(str(beam), 0), slot)
        rows.setdefault((beam, seq), []).extend(edges["w"][position:position + beats])
        position += beats
    return rows


def check_rowbuf(outdir, expect, report, matched, figures):
    """A packet must be written when fewer than four earlier rows can hold a
    row-buffer place at its sequence beat (edge n), and refused when four
    surely do. A row surely freed its place if its last W beat was taken at
    n + 3 or earlier, and surely held it if the W beat four places before
    its last was taken at n + 1 or later."""
    timing = expect.get("timing", {}).get("rowbuf")
    if not timing:
        return
    edges = read_edges(outdir, report)
    rows = row_writes(edges, timing)
    apb = read_lines(os.path.join(outdir, "apb.txt"), report)
    dram = {}
    for fields in read_lines(os.path.join(outdir, "dram.txt"), report):
        if not any(c in fields[1] for c in "xXzZ"):
            dram[int(fields[0], 16)] = int(fields[1], 16).to_bytes(32, "little").hex()
    counts = {"free": 0, "band": 0, "held": 0}
    band_refused = 0
    refused_before = 0
    for trial in timing["trials"]:
        beam, seq, tag = trial["beam"], trial["seq"], trial["tag"]
        key = (beam, seq)
        n = edges["seq"].get(key)
        if n is None:
            report.error("beam %d row %d: sequence beat not seen" % key)
            continue
        surely = 0
        possibly = 0
        earlier = []
        for other, writes in rows.items():
            start = edges["seq"].get(other)
            if other == key or start is None or start >= n:
                continue
            if len(writes) < 5:
                report.error("beam %d row %d has %d W beats, too few to judge its place"
                             % (other + (len(writes),)))
                continue
            earlier.append((start, writes))
            if writes[-1] <= n + 3:
                continue
            possibly += 1
            if writes[-5] >= n + 1:
                surely += 1
        kind = "held" if surely >= 4 else "free" if possibly < 4 else "band"
        counts[kind] += 1

        written = key in rows
        if trial["read"] >= len(apb) or any(c in apb[trial["read"]][2] for c in "xXzZ"):
            report.error("beam %d row %d: refused-packet counter not read" % key)
            continue
        refused_count = int(apb[trial["read"]][2], 16)
        counted = refused_count - refused_before
        refused_before = refused_count
        gap = None
        if tag in matched and matched[tag][1] is not None:
            flags = {vector_subband(matched[tag][1], j)["flags"] & m.FLAG_GAP
                     for j in timing["subbands"]}
            gap = bool(flags.pop()) if len(flags) == 1 else None
        if gap is None:
            report.error("host tag %d: no vector with GAP on all or none of the subbands over "
                         "beam %d row %d" % ((tag,) + key))
        if counted != (0 if written else 1) or (gap is not None and gap == written):
            report.error("beam %d row %d: written %d, counted refused %d, GAP over it %s"
                         % (key + (written, counted, gap)))
        if written:
            wrong = [a for a, data in trial["dram"] if dram.get(a) != data]
            if wrong:
                report.error("beam %d row %d written, but %d of its beats differ in DRAM"
                             % (key + (len(wrong),)))
        else:
            band_refused += kind == "band"
        if (kind == "held" and written) or (kind == "free" and not written):
            report.error("beam %d row %d, sequence beat at edge %d: %s, but %d earlier rows "
                         "surely and %d possibly hold a place"
                         % (key + (n, "written" if written else "refused", surely, possibly)))
        # the fourth row back is the one whose place the packet needs
        detail = ""
        if len(earlier) >= 4:
            writes = sorted(earlier)[-4][1]
            detail = ", fourth row back has W beats at n%+d (fifth last) and n%+d (last)" % (
                writes[-5] - n, writes[-1] - n)
        print("rowbuf: beam %d sweep %d period %d: %s, %s%s"
              % (beam, trial["sweep"], trial["period"], kind,
                 "written" if written else "refused", detail))
    for kind, count in counts.items():
        figure(figures, "rowbuf_%s" % kind, count)
    figure(figures, "rowbuf_band_refused", band_refused)


def check_intake_wait(outdir, expect, report, matched, figures):
    """A candidate taken in the first cycle of the hold after a bump begins its
    checks by the edge before the one at which tready is seen high again (the
    follower's intake). It may be admitted only if the gap that the short
    packet reveals can be seen by then, from the 6th edge after its tlast."""
    timing = expect.get("timing", {}).get("intake_wait")
    if not timing:
        return
    edges = read_edges(outdir, report)
    tag = timing["tag"]
    taken = edges["cand"].get(tag)
    ready = edges["cand"].get(timing["follower"])
    seq_edge = edges["seq"].get((timing["beam"], timing["gap_row"]))
    tlast = edges["last"].get(seq_edge)
    outcome = record_kind(matched, tag)
    if None in (taken, ready, seq_edge, tlast, outcome):
        report.error("host tag %d: intake, follower, short packet or matching record not seen"
                     % tag)
        return
    print("intake-wait: taken at edge %d, short packet's sequence beat at %d and tlast at %d, "
          "tready high again at %d, outcome %s" % (taken, seq_edge, tlast, ready, outcome))
    if ready <= taken + 4:
        report.error("host tag %d: tready high again at edge %d, so the candidate taken at %d "
                     "did not wait" % (tag, ready, taken))
    if tlast <= taken:
        report.error("host tag %d: the short packet's tlast at edge %d is not after the intake "
                     "at %d, so the gap does not arrive during the wait" % (tag, tlast, taken))
    admitted = outcome == "result"
    if admitted and tlast + 6 > ready:
        report.error("host tag %d admitted, but the gap of tlast %d cannot be seen before edge %d"
                     % (tag, tlast, ready))
    figure(figures, "intake_wait_cycles", ready - taken)
    figure(figures, "intake_wait_admitted", int(admitted))
    # the pointers of the acceptance edge and the edge before leave only FUTURE
    figure(figures, "intake_wait_acceptance_edge_rejects", int(admitted and tlast > taken))


def main():
    outdir = sys.argv[1]
    report = Report()
    with open(os.path.join(outdir, "expect.json")) as f:
        expect = json.load(f)
    done = read_lines(os.path.join(outdir, "done.txt"), report)
    if done and done[0][0] != "done":
        report.error("the testbench did not reach the end of its script")
    accuracy = []
    matched = {}
    arrivals = {"tau": [], "dm": [], "by_tag": {}}
    check_records(outdir, expect, report, accuracy, matched, arrivals)
    check_apb(outdir, expect, report)
    figures = {}
    check_dram(outdir, expect, report, figures)
    check_beam_start(outdir, expect, report, matched, figures)
    check_rowbuf(outdir, expect, report, matched, figures)
    check_intake_wait(outdir, expect, report, matched, figures)
    check_figures(outdir, expect, report, accuracy, figures, matched, arrivals)
    if report.errors:
        print("Error: %d mismatches" % report.errors)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
