"""Readers of the traffic test's stimulus and log files."""

import bisect
import os


class LogError(Exception):
    pass


def lines_of(case_dir, name, required=True):
    path = os.path.join(case_dir, name)
    if not os.path.exists(path):
        if required:
            raise LogError("missing file %s" % name)
        return []
    with open(path) as f:
        return [(number + 1, line.split()) for number, line in enumerate(f) if line.strip()]


def number(text, name, line, base=10):
    try:
        return int(text, base)
    except ValueError:
        raise LogError("%s line %d: %r is not a number" % (name, line, text)) from None


def parse(case_dir, name, layouts, required=True):
    """Lines of a log as tuples of ints, checked against layouts[tag] (d decimal, h hex)."""
    out = []
    for line, fields in lines_of(case_dir, name, required):
        tag = fields[0]
        if tag not in layouts:
            raise LogError("%s line %d: unknown record %r" % (name, line, tag))
        layout = layouts[tag]
        if len(fields) != len(layout) + 1:
            raise LogError("%s line %d: %d fields, expected %d" % (name, line, len(fields) - 1,
                                                                  len(layout)))
        values = tuple(number(text, name, line, 16 if kind == "h" else 10)
                       for text, kind in zip(fields[1:], layout))
        out.append((tag,) + values)
    return out


class Packet:
    def __init__(self, index, idle, beats):
        self.index = index
        self.idle = idle
        self.data = [d for d, _ in beats]
        self.last = [last for _, last in beats]


def read_spec(case_dir):
    packets = []
    rows = lines_of(case_dir, "spec.txt")
    i = 0
    while i < len(rows):
        line, fields = rows[i]
        if fields[0] != "p" or len(fields) != 3:
            raise LogError("spec.txt line %d: expected a packet header" % line)
        count = number(fields[2], "spec.txt", line)
        beats = []
        for _, beat in rows[i + 1:i + 1 + count]:
            if len(beat) != 2:
                raise LogError("spec.txt line %d: bad beat" % line)
            beats.append((number(beat[0], "spec.txt", line, 16), beat[1] != "0"))
        if len(beats) != count:
            raise LogError("spec.txt ends inside packet %d" % len(packets))
        packets.append(Packet(len(packets), number(fields[1], "spec.txt", line), beats))
        i += 1 + count
    return packets


class Logs:
    def __init__(self, case_dir):
        self.packets = read_spec(case_dir)
        self.spec = parse(case_dir, "spec_log.txt", {"P": "ddd", "A": "ddd"})
        intake = parse(case_dir, "cand_log.txt", {"C": "dh", "T": "dd"})
        self.cand = [e for e in intake if e[0] == "C"]
        # s_axis_cand_tready: (cycle, level) at every edge that sees it change
        self.cand_ready = [e[1:] for e in intake if e[0] == "T"]
        self.apb = parse(case_dir, "apb_log.txt", {"W": "dhhhd", "R": "dhhd"})
        self.rec = parse(case_dir, "rec_log.txt", {"D": "dhd"})
        self.dram = parse(case_dir, "dram_log.txt", {
            "AW": "dddhd",
            "W": "dhh",
            "B": "dddh",
            "AR": "dddhd",
            "R": "ddhddh",
        })
        self.irq = parse(case_dir, "irq_log.txt", {"I": "dd"})
        self.resets = [(a, r) for _, a, r in parse(case_dir, "reset_log.txt", {"X": "dd"})]
        start = parse(case_dir, "start.txt", {"S": "d", "E": "d"})
        ends = {tag: value for tag, value in start}
        if "S" not in ends or "E" not in ends:
            raise LogError("start.txt lacks its S or E line")
        self.start = ends["S"]
        self.end = ends["E"]
        self.eras = Eras(self.resets)
        for index in [e[1] for e in self.spec]:
            if not 0 <= index < len(self.packets):
                raise LogError("spec_log.txt names packet %d, spec.txt has %d" % (index,
                                                                                 len(self.packets)))


class Eras:
    """Reset eras: era k runs from the end of reset k to the assertion of reset k + 1."""

    def __init__(self, resets):
        self.resets = sorted(resets)
        self.asserts = [a for a, _ in self.resets]
        # the block leaves reset two rising edges after the release
        self.starts = [0] + [r + 2 for _, r in self.resets]

    def of(self, cycle):
        return bisect.bisect_right(self.asserts, cycle)

    def in_reset(self, cycle):
        return any(a <= cycle < r + 2 for a, r in self.resets)

    def limit(self, era):
        """First cycle at which era no longer runs."""
        return self.asserts[era] if era < len(self.asserts) else None

    def count(self):
        return len(self.resets) + 1
