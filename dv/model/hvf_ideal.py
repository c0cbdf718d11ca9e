"""Output files of an ideal block for a generated top-level case: records
from the float64 fits of the model's exact sums, with a fault planted on
request, so that the record matcher can be tested without a simulator."""

import json
import os

import hvf_model as m

FAULTS = ("t", "arrival", "tau", "err_tau", "dm_offset", "dm_singular", "dm_count",
          "nearest_dm")


def ideal_words(alt, fault=None):
    """Result and vector words of the first outcome of a result; the fault,
    when given, is applied to every record it can reach."""
    import compare

    subbands = [compare.SubbandView(sb) for sb in alt["subbands"]]
    window = compare.window_of(alt)
    linear = alt.get("delay_mode", m.DELAY_NEAREST) == m.DELAY_LINEAR
    classes = [compare.outcome_class(sb.flags) for sb in subbands]
    fit = compare.fit_of(subbands, [c != compare.LEFT_OUT for c in classes], alt)
    dm = compare.dm_of(subbands, classes, alt)
    flags = 0
    for sb in subbands:
        flags |= sb.flags
    if fit.singular:
        flags |= m.FLAG_SINGULAR
    dm_singular = dm.singular and linear
    body = m.pack_result(fit, dm)
    if fault == "dm_offset" and linear and not dm.singular:
        body[3] += int(0.03 * dm.error * 2 ** m.RES_FRAC + 1) << 32
    if fault == "dm_singular" and linear:
        dm_singular = not dm_singular
    if fault == "dm_count" and linear:
        body[2] += 1 << 24
    if fault == "nearest_dm" and not linear:
        body[4] = 1
    w1 = m.record_word1(alt["dm"], alt["beam"], 0, flags, fit.count, alt["snr"],
                        alt.get("delay_mode", 0), dm_singular)
    words = [alt["w0"], w1] + body
    if not alt["vector"]:
        return words, None
    vector = [(alt["w0"] & ~(0xF << 60)) | (m.REC_VECTOR << 60)]
    for j, sb in enumerate(subbands):
        tau, _, err = m.arrival(sb, window)
        if err and j == 1:
            if fault == "tau":
                tau += 2.0 ** -14
            if fault == "err_tau":
                err *= 1.0 + 2.0 ** -10
        if fault == "t" and j == 2:
            sb.t += 1
        if fault == "arrival" and j == 2 and not sb.flags & ~m.FLAG_ARRIVAL:
            sb.flags ^= m.FLAG_ARRIVAL
        vector += m.pack_vector_subband(sb, tau, err)
    return words, vector


def write_outputs(outdir, fault=None):
    with open(os.path.join(outdir, "expect.json")) as f:
        expect = json.load(f)
    records = []
    accepted = []
    for key, exp in sorted(expect["records"].items(), key=lambda item: int(item[0])):
        alt = exp["alts"][0]
        accepted.append("acc %d %s\n" % (exp["era"], key))
        if alt["kind"] == "drop":
            records.append((exp["era"], [alt["w0"], alt["w1"]]))
            continue
        words, vector = ideal_words(alt, fault)
        records.append((exp["era"], words))
        if vector is not None:
            records.append((exp["era"], vector))
    with open(os.path.join(outdir, "records.txt"), "w") as f:
        for era, words in records:
            f.write("rec %d %d %s\n" % (era, len(words), " ".join("%016x" % w for w in words)))
    with open(os.path.join(outdir, "accepted.txt"), "w") as f:
        f.writelines(accepted)
    with open(os.path.join(outdir, "done.txt"), "w") as f:
        f.write("done 1\n")
    with open(os.path.join(outdir, "apb.txt"), "w") as f:
        for access in expect["apb"]:
            if access["op"] == "w":
                f.write("w %05x %d\n" % (access["addr"], access["err"]))
            else:
                f.write("r %05x %08x %d\n" % (access["addr"], access.get("lo", access["value"]),
                                              access["err"]))
    with open(os.path.join(outdir, "dram.txt"), "w") as f:
        for line in open(os.path.join(outdir, "dram_expect.txt")):
            addr, data = line.split()[:2]
            f.write("%s %064x\n" % (addr, int.from_bytes(bytes.fromhex(data), "little")))
