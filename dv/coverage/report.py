"""Line and branch coverage of rtl/ from merged Verilator coverage data.

usage: report.py MERGED EXCLUSIONS PLAN REPORT TEST=DATA...
"""

import os
import re
import sys

TARGET = 90.0
RTL = "rtl/"
# line points that are arms of an if chain or a case
BRANCH_LINES = ("if", "elsif", "else", "case")


def read_points(path):
    points = []
    with open(path, errors="replace") as f:
        for number, text in enumerate(f, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, errors):
    exclusions = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(rtl/[^\s:]+):(\d+)(?:-(\d+))?(?::(\w+))?\s+(\S.*)$", text)
            if not match or len(match.group(5).split()) < 3:
                errors.append("%s:%d: needs FILE:LINE[-LINE][:ARM] and a reason" % (path, number))
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if not os.path.isfile(match.group(1)):
                errors.append("%s:%d: no file %s" % (path, number, match.group(1)))
            exclusions.append({"file": match.group(1), "first": first, "last": last,
                               "arm": match.group(4), "reason": match.group(5),
                               "where": number, "lines": 0,
                               "branches": 0, "hit": 0})
    return exclusions


def read_plan(path, errors):
    plan = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            name, _, case = text.partition(" ")
            if not case.strip():
                errors.append("%s:%d: needs a cover label and its corner case" % (path, number))
                continue
            plan.append((name, case.strip()))
    return plan


def excluded(exclusions, path, line, arm=None):
    for item in exclusions:
        if item["file"] == path and item["first"] <= line <= item["last"]:
            if arm is None or item["arm"] in (None, arm):
                return item
    return None


def unit_of(path):
    return path[len(RTL):].split("/")[0]


def pct(hit, total):
    return 100.0 * hit / total if total else None


def text_pct(value):
    return "n/a" if value is None else "%.1f" % value


def main():
    merged, exclusion_path, plan_path, report_path = sys.argv[1:5]
    tests = [arg.split("=", 1) for arg in sys.argv[5:]]
    errors = []
    out = []

    exclusions = read_exclusions(exclusion_path, errors)
    plan = read_plan(plan_path, errors)
    points = read_points(merged)

    # a point counts once over every instance and parameter set; a line is hit
    # when any point that spans it is
    branches = {}
    lines = {}
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t")
        if not path.startswith(RTL) or kind not in ("line", "branch"):
            continue
        line = int(fields.get("l", 0))
        if kind == "branch" or fields.get("o") in BRANCH_LINES:
            key = (path, line, fields.get("n"), fields.get("o"))
            branches[key] = branches.get(key, 0) + count
        for number in span_lines(fields.get("S", "")):
            key = (path, number)
            lines[key] = max(lines.get(key, 0), count)

    # exclusions
    counted_lines = {}
    for key, count in lines.items():
        item = excluded(exclusions, *key)
        if item:
            item["lines"] += 1
            item["hit"] += count > 0
        else:
            counted_lines[key] = count
    counted_branches = {}
    for key, count in branches.items():
        item = excluded(exclusions, key[0], key[1], key[3])
        if item:
            item["branches"] += 1
            item["hit"] += count > 0
        else:
            counted_branches[key] = count
    for item in exclusions:
        if item["lines"] + item["branches"] == 0:
            errors.append("%s:%d: exclusion %s:%d-%d matches no coverage point"
                          % (exclusion_path, item["where"], item["file"], item["first"],
                             item["last"]))

    # per unit
    units = {}
    for (path, _), count in counted_lines.items():
        unit = units.setdefault(unit_of(path), [0, 0, 0, 0])
        unit[0] += count > 0
        unit[1] += 1
    for key, count in counted_branches.items():
        unit = units.setdefault(unit_of(key[0]), [0, 0, 0, 0])
        unit[2] += count > 0
        unit[3] += 1
    total = [sum(unit[i] for unit in units.values()) for i in range(4)]
    line_pct = pct(total[0], total[1])
    branch_pct = pct(total[2], total[3])

    out.append("Line and branch coverage of rtl/ (target %.0f%%)" % TARGET)
    out.append("")
    out.append("%-8s %8s %8s %7s %9s %9s %7s" % ("unit", "lines", "hit", "%", "branches",
                                                  "hit", "%"))
    for name in sorted(units) + ["total"]:
        unit = total if name == "total" else units[name]
        out.append("%-8s %8d %8d %7s %9d %9d %7s" % (
            name, unit[1], unit[0], text_pct(pct(unit[0], unit[1])), unit[3], unit[2],
            text_pct(pct(unit[2], unit[3]))))
    out.append("")
    out.append("tests merged: %d" % len(tests))

    # exclusions
    out.append("")
    out.append("Exclusions")
    for item in exclusions:
        note = "  (hit %d times in this run)" % item["hit"] if item["hit"] else ""
        out.append("  %s:%d-%d%s  %d lines, %d branches%s  %s" % (
            item["file"], item["first"], item["last"],
            ":" + item["arm"] if item["arm"] else "", item["lines"], item["branches"],
            note, item["reason"]))

    # cover points
    plan_hits = {name: [] for name, _ in plan}
    plan_counts = {name: 0 for name, _ in plan}
    other_covers = {}
    for fields, count in points:
        if fields.get("t") != "user":
            continue
        name = fields.get("o", "")
        if name in plan_counts:
            plan_counts[name] += count
        else:
            label = "%s:%s %s" % (fields.get("f"), fields.get("l"), name)
            other_covers[label] = other_covers.get(label, 0) + count
    for test, path in tests:
        for fields, count in read_points(path):
            name = fields.get("o", "")
            if fields.get("t") == "user" and name in plan_hits and count > 0:
                if test not in plan_hits[name]:
                    plan_hits[name].append(test)
    out.append("")
    out.append("Test plan cover points")
    plan_hit = 0
    for name, case in plan:
        hit = plan_counts[name] > 0
        plan_hit += hit
        out.append("  %-22s %8d  %-44s %s" % (name, plan_counts[name], case,
                                              " ".join(plan_hits[name]) or "NOT HIT"))
        if not hit:
            errors.append("cover point %s (%s) not hit" % (name, case))
    out.append("")
    out.append("Checker cover properties")
    for label in sorted(other_covers):
        out.append("  %8d  %s" % (other_covers[label], label))

    # missed points
    out.append("")
    out.append("Missed branches")
    for key in sorted(counted_branches):
        if counted_branches[key] == 0:
            out.append("  %s:%d %s" % (key[0], key[1], key[3]))
    out.append("")
    out.append("Missed lines")
    missed = {}
    for (path, number), count in sorted(counted_lines.items()):
        if count == 0:
            missed.setdefault(path, []).append(number)
    for path, numbers in missed.items():
        ranges = []
        for number in numbers:
            if ranges and ranges[-1][1] == number - 1:
                ranges[-1][1] = number
            else:
                ranges.append([number, number])
        out.append("  %s: %s" % (path, ",".join(
            "%d" % a if a == b else "%d-%d" % (a, b) for a, b in ranges)))

    if line_pct is None or branch_pct is None:
        errors.append("no rtl line or branch points in %s" % merged)
    else:
        if line_pct < TARGET:
            errors.append("line coverage %.1f%% below %.0f%%" % (line_pct, TARGET))
        if branch_pct < TARGET:
            errors.append("branch coverage %.1f%% below %.0f%%" % (branch_pct, TARGET))

    out.append("")
    for name in sorted(units):
        unit = units[name]
        out.append("FIGURE coverage_line_%s %s" % (name, text_pct(pct(unit[0], unit[1]))))
        out.append("FIGURE coverage_branch_%s %s" % (name, text_pct(pct(unit[2], unit[3]))))
    out.append("FIGURE coverage_line %s" % text_pct(line_pct))
    out.append("FIGURE coverage_branch %s" % text_pct(branch_pct))
    out.append("FIGURE coverage_plan_points_hit %d" % plan_hit)
    for error in errors:
        out.append("Error: %s" % error)

    with open(report_path, "w") as f:
        f.write("\n".join(out) + "\n")
    print("\n".join(line for line in out if line.startswith(("FIGURE", "Error"))))
    print("report: %s" % report_path)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
