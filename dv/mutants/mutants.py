#!/usr/bin/env python3

import argparse
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

UNITS = ["cfg", "ingest", "cand", "delay", "fetch", "integ", "mask", "log", "fit", "out"]
ROWS_PER_UNIT = 3
MAX_WAIVERS = 2
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "ci", "waiver"]
OPERATORS = ["not-cond", "eq", "rel", "arith", "bitwise", "logical", "drop-not", "const",
             "drop-or", "off-by-one"]

TABLE = Path("dv/mutants/table.tsv")
SEED = Path("dv/mutants/seed")
WORK = Path(os.environ.get("MUTANT_DIR", "build/mutants"))
LOG_LIMIT = 1 << 20
ERROR_LINE = re.compile(r"^(\[[^]]*\] )?(%Error|%Fatal|ERROR|FATAL|Error:|Fatal:)|[Aa]ssertion failed")

CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "state", "busy", "active", "count", "cnt", "ptr",
    "credit", "credits", "take", "fire", "done", "end", "pop", "push", "empty", "req",
    "ack", "sel", "next", "stall", "idx", "phase", "start", "started", "run", "go", "tick",
    "step", "issue", "issued", "claim", "live", "wait", "grant", "head", "tail", "room", "used",
    "free", "skip", "kind", "ok", "hit", "wr", "rd", "we", "wen", "ren", "load", "new", "drop", "accept", "release",
    "idle", "send", "evict", "insert", "refuse", "unclaim", "scanned", "reload",
    "expired", "fail", "bad", "err", "pending", "doomed",
}
STAGE_SUFFIX = re.compile(r"^([qd]|[a-z]\d+)$")
SKIP_WORDS = {"input", "output", "inout", "localparam", "parameter", "integer", "genvar",
              "module", "endmodule", "function", "endfunction", "generate", "endgenerate",
              "always", "initial", "begin", "end", "endcase", "else"}


# table

def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"{TABLE}: header must be: {' '.join(COLUMNS)}")
    rows = []
    for number, text in enumerate(lines[1:], 2):
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{TABLE}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(row[column] for column in COLUMNS) + "\n"
    TABLE.write_text(text)


def find_row(ident):
    for row in read_table():
        if row["id"] == ident:
            return row
    sys.exit(f"{TABLE}: no row {ident}")


# source scanning

def strip_comment(text, in_block):
    code = ""
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return code, True
            i = end + 2
            in_block = False
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        elif text.startswith("//", i):
            break
        else:
            code += text[i]
            i += 1
    return code, in_block


# true where a character sits in an expression that a mutant may change
def depth_mask(code):
    ok = [True] * len(code)
    depth = 0
    for i, char in enumerate(code):
        if char == "[":
            depth += 1
        if depth:
            ok[i] = False
        if char == "]":
            depth = max(depth - 1, 0)
    for match in re.finditer(r"\{\s*(\([^{}]*\)|\w+)\s*\{", code):
        for i in range(match.start(1), match.end(1)):
            ok[i] = False
    for match in re.finditer(r"\$\w+\s*\(", code):
        level = 0
        for i in range(match.start(), len(code)):
            ok[i] = False
            if code[i] == "(":
                level += 1
            elif code[i] == ")":
                level -= 1
                if level == 0:
                    break
    return ok


# index just past the assignment operator at depth 0, or 0
def assignment_split(code):
    depth = 0
    i = 0
    while i < len(code):
        char = code[i]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and code[i + 1:i + 2] != "=" and code[i - 1:i] not in ("=", "!", ">"):
            return i + 1
        i += 1
    return 0


def condition_span(code):
    match = re.match(r"\s*(end\s+)?(else\s+)?(if|while|case[zx]?)\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    level = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            level += 1
        elif code[i] == ")":
            level -= 1
            if level == 0:
                return match.group(3), start + 1, i
    return match.group(3), start + 1, len(code)


def lvalue_words(lvalue):
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[[^\]]*\]", "", lvalue))
    words = set()
    for name in names:
        for part in name.lower().split("_"):
            if not STAGE_SUFFIX.match(part):
                words.add(part)
                words.update(w for w in ("valid", "ready", "err") if part.endswith(w))
    return words


# (line number, class, code, eligible mask) of every statement line
def scan_file(path):
    lines = Path(path).read_text().splitlines()
    if lines and "generated by" in lines[0]:
        return
    genvars = set()
    in_block = False
    header = False
    instance = False
    open_class = None
    open_depth = 0
    for number, text in enumerate(lines, 1):
        was_block = in_block
        code, in_block = strip_comment(text, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        if was_block or "/*" in text:
            continue
        first = stripped.split()[0]
        if first == "module":
            header = not stripped.endswith(");")
            continue
        if header:
            header = not stripped.endswith(");")
            continue
        if instance:
            instance = not stripped.endswith(");")
            continue
        if first == "genvar":
            genvars.update(re.findall(r"\w+", stripped[len("genvar"):]))
            continue

        if open_class:
            statement_class = open_class
            ok = depth_mask(code)
            open_depth += code.count("(") - code.count(")")
            if stripped.endswith(";") or (open_class == "control" and open_depth <= 0 and ";" not in stripped):
                open_class = None
            yield number, statement_class, code, ok
            continue

        if first.startswith("`") or first.startswith(".") or first in SKIP_WORDS - {"end", "else"}:
            continue
        if re.match(r"\w+\s*(#\s*\(|\w+\s*\()", stripped) and first not in (
                "if", "for", "while", "case", "casez", "assign", "wire", "reg", "end", "else"):
            instance = not stripped.endswith(");")
            continue

        ok = depth_mask(code)
        loop = re.match(r"\s*for\s*\((\s*(\w+)[^;]*);([^;]*);", code)
        if loop:
            if loop.group(2) in genvars:
                continue
            ok = [loop.start(3) <= i < loop.end(3) and ok[i] for i in range(len(code))]
            yield number, "control", code, ok
            continue

        if re.match(r"\s*if\s*\(\s*!\s*rst_n\s*\)", code):
            continue
        condition = condition_span(code)
        if condition:
            _, start, stop = condition
            signals = set(re.findall(r"(?<!')\b[A-Za-z_]\w*", code[start:stop])) - genvars
            if not any(name != name.upper() for name in signals):
                continue
            rest = code[stop + 1:]
            split = assignment_split(rest)
            for i in range(stop + 1, stop + 1 + split):
                ok[i] = False
            if stop >= len(code):
                open_class = "control"
                open_depth = code.count("(") - code.count(")")
            yield number, "control", code, ok
            continue

        body = code
        offset = 0
        label = re.match(r"\s*[\w'`]+(\s*,\s*[\w'`]+)*\s*:\s*(?!=)", code)
        if label and not re.match(r"\s*(assign|wire|reg)\b", code):
            offset = label.end()
            body = code[offset:]
            for i in range(offset):
                ok[i] = False
        split = assignment_split(body)
        if not split:
            continue
        lvalue = re.sub(r"^\s*(assign|wire|reg)\b(\s*signed)?(\s*\[[^\]]*\])?", "", body[:split - 1])
        for i in range(offset + split):
            ok[i] = False
        names = re.findall(r"[A-Za-z_]\w*", lvalue)
        counter = names and re.search(rf"\b{names[0]}\b\s*[+-]", body[split:])
        statement_class = "control" if counter or lvalue_words(lvalue) & CONTROL_WORDS else "data"
        if not stripped.endswith(";"):
            open_class = statement_class
            open_depth = 0
        yield number, statement_class, code, ok


# operators

def operand_end(code, i):
    j = i - 1
    while j >= 0 and code[j] == " ":
        j -= 1
    return j >= 0 and (code[j].isalnum() or code[j] in "_)]}'")


# (operator, new code) of every place in a line, in operator order
def sites(code, ok):
    found = {name: [] for name in OPERATORS}

    def put(name, start, stop, text):
        if all(ok[start:stop]) and code[start:stop] != text:
            found[name].append(code[:start] + text + code[stop:])

    condition = condition_span(code)
    if condition and condition[0] in ("if", "while") and condition[2] < len(code):
        _, start, stop = condition
        if all(ok[start:stop]):
            found["not-cond"].append(code[:start] + "!(" + code[start:stop] + ")" + code[stop:])

    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        put("eq", match.start(), match.end(), "!=" if match.group() == "==" else "==")

    for match in re.finditer(r"(?<![<>=-])(<=|>=|<|>)(?![<>=])", code):
        if match.group() in ("<", ">") and code[match.end():match.end() + 1] == "=":
            continue
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        put("rel", match.start(), match.end(), swap)

    for match in re.finditer(r"(?<![+\-])[+\-](?![+\-:=])", code):
        if operand_end(code, match.start()):
            put("arith", match.start(), match.end(), "-" if match.group() == "+" else "+")

    for match in re.finditer(r"(?<![&|~])[&|](?![&|])", code):
        put("bitwise", match.start(), match.end(), "|" if match.group() == "&" else "&")

    for match in re.finditer(r"&&|\|\|", code):
        put("logical", match.start(), match.end(), "||" if match.group() == "&&" else "&&")

    for match in re.finditer(r"~(?![&|^])|!(?!=)", code):
        put("drop-not", match.start(), match.end(), "")

    for match in re.finditer(r"\b1'[bB]([01])\b", code):
        put("const", match.start(), match.end(), "1'b" + ("0" if match.group(1) == "1" else "1"))

    term = r"~?[A-Za-z_]\w*(\[[^\[\]]*\])?"
    for match in re.finditer(r"\s*\|\|?\s*" + term + r"(?=\s*([);|?]|$))", code):
        bar = code.index("|", match.start())
        if code[bar - 1:bar] not in ("|", "~") and operand_end(code, bar):
            put("drop-or", match.start(), match.end(), "")

    for match in re.finditer(r"(?<![\w'.])(\d+)'[dD](\d+)\b|(?<![\w'.])(\d+)\b(?!')", code):
        if match.group(3):
            put("off-by-one", match.start(), match.end(), str(int(match.group(3)) + 1))
        else:
            width, value = int(match.group(1)), int(match.group(2))
            value = value + 1 if value + 1 < (1 << width) else value - 1
            put("off-by-one", match.start(), match.end(), f"{width}'d{value}")

    return [(name, new) for name in OPERATORS for new in found[name]]


# drawing

def random_source(key):
    seed = SEED.read_text().strip()
    path = WORK / "random" / hashlib.sha256(key.encode()).hexdigest()[:16]
    path.parent.mkdir(parents=True, exist_ok=True)
    blocks = [hashlib.sha256(f"{seed} {key} {n}".encode()).digest() for n in range(4096)]
    path.write_bytes(b"".join(blocks))
    return path


def shuffle(items, key):
    if not items:
        return []
    result = subprocess.run(["shuf", f"--random-source={random_source(key)}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def file_list(path, seen=None):
    seen = set() if seen is None else seen
    files = []
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if text.startswith("-f "):
            included = text[3:].strip()
            if included not in seen:
                seen.add(included)
                files += file_list(included, seen)
        elif text and not text.startswith(("+", "-", "//", "#")):
            files.append(text)
    return files


def rtl_list(path):
    lines = []
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if text.startswith("-f "):
            lines += rtl_list(text[3:].strip())
        elif text.startswith(("+incdir+", "+define+", "rtl/")) and text not in lines:
            lines.append(text)
    return lines


def unit_files(unit):
    return [f for f in file_list(f"rtl/{unit}/{unit}.f") if f.startswith(f"rtl/{unit}/")]


def unit_test(unit, path):
    tests = sorted(Path(f"dv/unit/{unit}").glob("*.f"))
    covering = [t.stem for t in tests if "__" not in t.stem and path in file_list(t)]
    for name in (f"tb_{Path(path).stem}", f"tb_hvf_{unit}"):
        if name in covering:
            return name
    return covering[0] if covering else ""


def candidates(unit):
    lines = []
    for path in unit_files(unit):
        text = Path(path).read_text().splitlines()
        for number, statement_class, code, ok in scan_file(path):
            options = sites(code, ok)
            if options:
                lines.append((path, number, statement_class, text[number - 1], options))
    return lines


def control_share(unit):
    return 2 if UNITS.index(unit) % 2 == 0 else 1


# the fault of a drawn line: an operator, then one of its places
def mutant_row(serial, unit, statement_class, key, text, options, ci):
    path, number = key.rsplit(":", 1)
    operator = shuffle(sorted({name for name, _ in options}), key)[0]
    choices = [new for name, new in options if name == operator]
    new = choices[int(shuffle([str(i) for i in range(len(choices))], f"{key} {operator}")[0])]
    comment = text[len(text.split("//")[0]):]
    return {
        "id": f"m{serial:02d}", "unit": unit, "class": statement_class,
        "file": path, "line": number, "operator": operator,
        "old": text.strip(), "new": (new + comment).strip(),
        "test": unit_test(unit, path), "ci": ci, "waiver": "",
    }


def draw(units):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    serial = max([int(row["id"][1:]) for row in rows] + [0])
    for unit in units:
        if not Path(f"rtl/{unit}/{unit}.f").exists() or not list(Path(f"dv/unit/{unit}").glob("*.f")):
            sys.exit(f"{unit}: no file list or no unit test yet")
        pool = candidates(unit)
        share = {"control": control_share(unit)}
        share["data"] = ROWS_PER_UNIT - share["control"]
        for statement_class in ("control", "data"):
            have = sum(1 for row in rows if row["unit"] == unit and row["class"] == statement_class)
            need = share[statement_class] - have
            by_key = {f"{p}:{n}": (p, n, t, o) for p, n, c, t, o in pool if c == statement_class}
            for key in shuffle(sorted(by_key), f"{unit} {statement_class}"):
                if need <= 0:
                    break
                path, number, text, options = by_key[key]
                if (path, text.strip()) in taken:
                    continue
                serial += 1
                rows.append(mutant_row(serial, unit, statement_class, key, text, options, "no"))
                taken.add((path, text.strip()))
                need -= 1
            if need > 0:
                sys.exit(f"{unit}: only {share[statement_class] - need} {statement_class} lines")
    write_table(rows)


# lines of a file that git diff shows as added or changed since a revision
def changed_lines(revision, path):
    known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"], capture_output=True)
    if known.returncode != 0:
        return set(range(1, len(Path(path).read_text().splitlines()) + 1))
    result = subprocess.run(["git", "diff", "--no-color", "--no-ext-diff", "-U0", revision, "--", path],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"git diff {revision} -- {path}: {result.stderr.strip()}")
    lines = set()
    for match in re.finditer(r"^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        lines.update(range(start, start + count))
    return lines


def changed_candidates(unit, revision):
    changed = {path: changed_lines(revision, path) for path in unit_files(unit)}
    return [line for line in candidates(unit) if line[1] in changed[line[0]]]


def check_revision(revision):
    result = subprocess.run(["git", "rev-parse", "--verify", "--quiet", f"{revision}^{{commit}}"],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"{revision}: not a commit")


def draw_changed(revision, count, units):
    check_revision(revision)
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    serial = max([int(row["id"][1:]) for row in rows] + [0])
    short = []
    for unit in units:
        if not Path(f"rtl/{unit}/{unit}.f").exists() or not list(Path(f"dv/unit/{unit}").glob("*.f")):
            sys.exit(f"{unit}: no file list or no unit test yet")
        pool = changed_candidates(unit, revision)
        order = {}
        for statement_class in ("control", "data"):
            by_key = {f"{p}:{n}": (p, t, o) for p, n, c, t, o in pool if c == statement_class}
            keys = shuffle(sorted(by_key), f"{unit} {statement_class}")
            order[statement_class] = [(key, by_key[key]) for key in keys
                                      if (by_key[key][0], by_key[key][1].strip()) not in taken]

        # half control, and the other class makes up a shortage of either
        control = min(count // 2, len(order["control"]))
        data = min(count - control, len(order["data"]))
        control = min(count - data, len(order["control"]))
        for statement_class, need in (("control", control), ("data", data)):
            for key, (path, text, options) in order[statement_class][:need]:
                serial += 1
                rows.append(mutant_row(serial, unit, statement_class, key, text, options, "yes"))
                taken.add((path, text.strip()))
        if control + data < count:
            short.append(f"{unit}: {control + data} of {count} rows, "
                         f"{len(pool)} changed candidate lines")
    write_table(rows)
    for text in short:
        print(text)


# running

def apply(row, copy):
    target = copy / row["file"]
    if not target.is_file():
        return f"{row['file']} is gone", ""
    lines = target.read_text().split("\n")
    number = int(row["line"])
    note = ""
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # an edit above the line moves it, so take the nearest copy of its text
        found = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if not found:
            return f"old text of line {number} is gone", ""
        number = min(found, key=lambda n: abs(n - number))
        note = f" (now line {number})"
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    return "", note


# eqy runs its partitions under a make of their own process group, so a stop
# kills every process of the step's session, not only its group
def kill_session(leader):
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
            if int(fields[3]) == leader:
                os.kill(int(entry.name), signal.SIGKILL)
        except (OSError, IndexError, ValueError):
            continue


# a failing mutant can print an error every cycle, so the run stops at the
# first error line and the log keeps only its head
def run_step(command, cwd, log, limit):
    process = subprocess.Popen(["bash", "-c", command], cwd=cwd, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, start_new_session=True)
    seen = {"error": "", "passed": False}

    def drain():
        written = 0
        with open(log, "wb") as out:
            for raw in process.stdout:
                if written < LOG_LIMIT:
                    out.write(raw)
                    written += len(raw)
                text = raw.decode(errors="replace").rstrip("\n")
                if text == "TEST PASSED":
                    seen["passed"] = True
                if not seen["error"] and ERROR_LINE.search(text):
                    seen["error"] = text.strip()
                    kill_session(process.pid)

    reader = threading.Thread(target=drain)
    reader.start()
    try:
        code = process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        kill_session(process.pid)
        process.wait()
        code = None
    reader.join()
    return code, seen["error"], seen["passed"]


def equivalent(row):
    return row["waiver"].startswith("equivalent")


# proof engine, top, outputs masked by a valid and unmatched nets
PROOF = re.compile(r"proved by eqy( and pdr)? on (\w+)"
                   r"(?: with ([\w, ]+?) masked by (\w+))?"
                   r"(?: (?:with|and) ([\w.*\[\], ]+?) unmatched)?\s*$")


def name_list(text):
    return [name for name in re.split(r",\s*|\s+and\s+", text or "") if name]


def proof_plan(row, copy):
    line_top = re.search(r"^\s*module\s+(\w+)", (copy / row["file"]).read_text(), re.M).group(1)
    match = PROOF.search(row["waiver"])
    if not match:
        return {"top": line_top, "unmatched": [], "pdr": False, "masked": [], "valid": ""}
    return {"top": match.group(2), "unmatched": name_list(match.group(5)),
            "pdr": bool(match.group(1)), "masked": name_list(match.group(3)),
            "valid": match.group(4) or ""}


# a payload that only counts while its valid is high is compared through a
# wrapper that zeroes it while the valid is low, in gold and gate alike. The
# wrapper gives the valid and every other output out one cycle late through a
# register, because eqy cuts the design at each output port, and a cut net
# that also drives the module's own logic (a mask, or a state decode that a
# case shares) becomes a free input there.
MASK_INSTANCE = "dut"
CLOCK = "clk"


def mask_wrapper(top, masked, valid, read_command, work):
    ports_file = (work / "ports.json").resolve()
    result = subprocess.run(["yosys", "-q", "-p", f"{read_command}; hierarchy -top {top}; proc; "
                             f"write_json {ports_file}"], cwd=work, capture_output=True, text=True)
    if result.returncode != 0:
        return "", f"ports of {top} not read: {result.stderr.strip()[-200:]}"
    ports = json.loads(ports_file.read_text())["modules"][top]["ports"]
    missing = [name for name in masked + [valid] if name not in ports]
    if missing:
        return "", f"{top} has no port {', '.join(missing)}"
    if any(ports[name]["direction"] != "output" for name in masked + [valid]):
        return "", "a masked port or its valid is not an output"
    if len(ports[valid]["bits"]) != 1:
        return "", f"{valid} is not one bit"

    def width(name):
        return len(ports[name]["bits"])

    inner = {name: f"unmasked_{name}" for name in masked}
    delayed = [name for name in ports if ports[name]["direction"] == "output" and name not in masked]
    for name in delayed:
        inner[name] = f"unregistered_{name}"
    wrapper = f"{top}_masked"
    lines = [f"module {wrapper} ("]
    lines.append(",\n".join(f"    {ports[name]['direction']} {'reg' if name in delayed else 'wire'} "
                             f"[{width(name) - 1}:0] {name}" for name in ports))
    lines.append(");")
    for name in masked + delayed:
        lines.append(f"  wire [{width(name) - 1}:0] {inner[name]};")
    lines.append(f"  {top} {MASK_INSTANCE} (")
    lines.append(",\n".join(f"      .{name}({inner.get(name, name)})" for name in ports))
    lines.append("  );")
    for name in masked:
        lines.append(f"  assign {name} = {inner[valid]} ? {inner[name]} : {width(name)}'d0;")
    for name in delayed:
        lines.append(f"  always @(posedge {CLOCK}) {name} <= {inner[name]};")
    lines.append("endmodule")
    (work / "mask.v").write_text("\n".join(lines) + "\n")
    return wrapper, list(inner.values()) + [f"{MASK_INSTANCE}.{name}" for name in inner]


# a waiver that claims equivalence is proved again on every run: the module
# named in the reason (or that of the changed line), with the copy as gate and
# the tree as gold
def prove(row, copy, rtl, eqy, limit):
    plan = proof_plan(row, copy)
    top, unmatched = plan["top"], plan["unmatched"]
    work = copy / "proof"
    work.mkdir()
    sections = []
    flatten = "flatten\n" if unmatched or plan["masked"] else ""
    # abc's pdr reads no memory cell, so the ROMs that proc infers from case
    # statements become logic
    roms = "memory_map -rom-only\n" if plan["pdr"] else ""
    reads = {}
    for name, tree in (("gold", Path.cwd()), ("gate", copy.resolve())):
        options = [f"-I{tree / line[len('+incdir+'):]}" for line in rtl if line.startswith("+incdir+")]
        options += [f"-D{line[len('+define+'):]}" for line in rtl if line.startswith("+define+")]
        files = [str(tree / line) for line in rtl if line.startswith("rtl/")]
        reads[name] = f"read_verilog -sv {' '.join(options + files)}"
    if plan["masked"]:
        top, inner = mask_wrapper(top, plan["masked"], plan["valid"], reads["gold"], work)
        if not top:
            return inner
        reads = {name: f"{read}\nread_verilog {work.resolve() / 'mask.v'}" for name, read in reads.items()}
        unmatched = [f"{MASK_INSTANCE}.{net}" for net in unmatched] + inner
    for name in ("gold", "gate"):
        sections.append(f"[{name}]\n{reads[name]}\nprep -top {top}\n{flatten}{roms}")
    if unmatched:
        sections.append("[match *]\n" + "".join(f"gold-nomatch {net}\n" for net in unmatched))
    sections.append("[collect *]\njoin *\n")
    # pdr finds its own invariant, for a partition whose differing registers
    # can be held longer than any induction depth; the cheaper induction runs
    # first because a flattened unit has thousands of partitions
    if plan["pdr"]:
        sections.append("[strategy sat]\nuse sat\ndepth 5\n")
        sections.append("[strategy pdr]\nuse sby\nengine abc pdr\n")
    else:
        sections.append("[strategy sby]\nuse sby\nengine smtbmc yices\ndepth 5\n")
    (work / "proof.eqy").write_text("\n".join(sections))
    code, _, _ = run_step(f"{eqy} -f -j 4 proof.eqy", work, work / "log", limit)
    if code is None:
        return f"equivalence proof timed out after {limit} s"
    if code != 0:
        return f"{top} not proved equivalent, see {work / 'log'}"
    # a passed proof keeps only its script and log
    shutil.rmtree(work / "proof", ignore_errors=True)
    return ""


# a reason that says "proved by induction" pairs each register of the copy
# with its namesake in the tree and checks one clock step from any state in
# which the pairs are equal. The outputs and next states must be equal again.
# A guarded register may differ while each of its guard registers is zero,
# and a masked output counts only while its valid output is high.
INDUCTION = re.compile(r"proved by induction on (\w+)(?: with (.+?))?\s*$")
GUARDED = re.compile(r"^([\w.\[\]$*]+) guarded by ([\w.\[\]$*]+(?: or [\w.\[\]$*]+)*)$")
MASKED = re.compile(r"^(\w+) masked by (\w+)$")
FLOP_PARTS = ("q", "d", "c", "r", "v")


def guard_map(text):
    guards = {}
    masks = {}
    for item in name_list(text):
        match = GUARDED.match(item)
        if match and match.group(1) not in guards:
            guards[match.group(1)] = match.group(2).split(" or ")
            continue
        match = MASKED.match(item)
        if not match or match.group(1) in masks:
            return None
        masks[match.group(1)] = match.group(2)
    return guards, masks


# a * in a register name stands for any text; in a guard it stands for the
# text of the guarded name's single *, or else for any text
def star_pattern(text):
    return re.compile("^" + "(.*?)".join(re.escape(part) for part in text.split("*")) + "$")


def expand_guards(patterns, flops):
    guards = {}
    for pattern, names in patterns.items():
        matcher = star_pattern(pattern)
        registers = [flop for flop in flops if matcher.match(flop)]
        if not registers:
            return None, f"no register {pattern}"
        for register in registers:
            star = matcher.match(register).group(1) if pattern.count("*") == 1 else None
            expanded = []
            for name in names:
                if "*" not in name:
                    expanded.append(name)
                elif star is not None:
                    expanded.append(name.replace("*", star))
                else:
                    found = [flop for flop in flops if star_pattern(name).match(flop)]
                    if not found:
                        return None, f"no register {name}"
                    expanded += found
            if register in guards:
                return None, f"{register} is guarded twice"
            guards[register] = expanded
    return guards, ""


# the RTL as one module whose registers are cut into a state input (.q), a
# next state (.d), a clock (.c) and for an asynchronous reset its enable (.r)
# and value (.v)
def flop_script(name, read, top):
    return "\n".join([
        read,
        f"prep -top {top}",
        "flatten",
        "delete t:$scopeinfo",
        "memory_map",
        # word selects become multiplexers; division is left alone, because a
        # rewrite of it would choose the result of a division by zero
        "peepopt t:$div t:$mod %u t:$divfloor %u t:$modfloor %u %n",
        "opt_clean",
        "dffunmap",
        "select -assert-none t:* t:$* %d",
        "select -assert-none t:$*ff* t:$*latch* %u t:$sr %u t:$_* %u t:$mem* %u t:$any* %u t:$all* %u"
        " t:$initstate %u t:$check %u t:$assert %u t:$assume %u t:$cover %u t:$print %u"
        " t:$dff %d t:$adff %d",
        "select -assert-none t:$dff t:$adff %u r:CLK_POLARITY=1'0 %i",
        # a flop that drives several named nets is cut once per name, and only
        # the first cut reaches its loads
        "opt_clean -purge",
        "expose -evert-dff t:$dff t:$adff",
        "opt_clean",
        "select -assert-none t:$dff t:$adff",
        f"rename {top} {name}",
        f"hierarchy -top {name}",
        f"write_json {name}.json",
        f"write_rtlil {name}.il",
    ]) + "\n"


def escaped(name):
    return "\\" + name + " "


def step_module(gold, gate, guards, masks):
    if gold.keys() != gate.keys():
        names = sorted(set(gold) ^ set(gate))
        return "", [], f"the designs differ in registers or ports: {', '.join(names[:5])}"
    for port, info in gold.items():
        other = gate[port]
        if info["direction"] != other["direction"] or len(info["bits"]) != len(other["bits"]):
            return "", [], f"{port} differs in direction or width"
    flops = sorted(port[:-2] for port, info in gold.items()
                   if port.endswith(".q") and info["direction"] == "input")
    parts = {f"{flop}.{part}" for flop in flops for part in FLOP_PARTS}
    top = [port for port in gold if port not in parts]
    for flop in flops:
        if f"{flop}.d" not in gold or f"{flop}.c" not in gold or \
                (f"{flop}.r" in gold) != (f"{flop}.v" in gold):
            return "", [], f"register {flop} is not cut as expected"
    inputs = {tuple(gold[port]["bits"]) for port in top if gold[port]["direction"] == "input"}
    for design in (gold, gate):
        clocks = {tuple(design[f"{flop}.c"]["bits"]) for flop in flops}
        if len(clocks) > 1 or not clocks <= inputs:
            return "", [], "the registers do not share one clock input"
    for flop, names in guards.items():
        for name in [flop] + names:
            if name not in flops:
                return "", [], f"no register {name}"
        for name in names:
            if name in guards:
                return "", [], f"guard {name} is itself guarded"
    outputs = {port: number for number, port in enumerate(top) if gold[port]["direction"] == "output"}
    for port, valid in masks.items():
        if port not in outputs or valid not in outputs:
            return "", [], f"no output {port if port not in outputs else valid}"
        if len(gold[valid]["bits"]) != 1 or valid in masks:
            return "", [], f"valid {valid} is not a one-bit output of its own"
    index = {flop: number for number, flop in enumerate(flops)}

    # a guard is high while any of its registers is not zero
    def guard(flop, value):
        return "(" + " || ".join(f"|{value}{index[name]}" for name in guards[flop]) + ")"

    def width(port):
        return len(gold[port]["bits"])

    ports = [f"    input [{width(port) - 1}:0] in{number}" for number, port in enumerate(top)
             if gold[port]["direction"] == "input"]
    ports += [f"    input [{width(flop + '.q') - 1}:0] state{number}" for number, flop in enumerate(flops)]
    for flop in guards:
        ports += [f"    input [{width(flop + '.q') - 1}:0] {design}_idle{index[flop]}"
                  for design in ("gold", "gate")]
    checks = []
    body = []
    for design in ("gold", "gate"):
        connections = []
        for number, port in enumerate(top):
            net = f"in{number}" if gold[port]["direction"] == "input" else f"{design}_out{number}"
            if net != f"in{number}":
                body.append(f"  wire [{width(port) - 1}:0] {net};")
            connections.append(f"      .{escaped(port)}({net})")
        for number, flop in enumerate(flops):
            for part in FLOP_PARTS:
                if f"{flop}.{part}" in gold:
                    body.append(f"  wire [{width(flop + '.' + part) - 1}:0] {design}_{part}{number};")
                    connections.append(f"      .{escaped(flop + '.' + part)}({design}_{part}{number})")
            # an asynchronous reset acts within the step, as async2sync has it
            state = f"state{number}"
            if flop in guards:
                state = f"({guard(flop, 'state')} ? state{number} : {design}_idle{number})"
            body.append(f"  wire [{width(flop + '.q') - 1}:0] {design}_next{number};")
            if f"{flop}.r" in gold:
                body.append(f"  assign {design}_q{number} = {design}_r{number} ? {design}_v{number} : {state};")
                body.append(f"  assign {design}_next{number} = {design}_r{number} ? {design}_v{number} : "
                            f"{design}_d{number};")
            else:
                body.append(f"  assign {design}_q{number} = {state};")
                body.append(f"  assign {design}_next{number} = {design}_d{number};")
        body.append(f"  {design} {design}_step (\n" + ",\n".join(connections) + "\n  );")
    for port, number in outputs.items():
        differs = f"gold_out{number} != gate_out{number}"
        if port in masks:
            differs = f"gold_out{outputs[masks[port]]} && ({differs})"
        body.append(f"  assign fail[{len(checks)}] = {differs};")
        checks.append(f"output {port}")
    for number, flop in enumerate(flops):
        differs = f"gold_next{number} != gate_next{number}"
        if flop in guards:
            differs = f"{guard(flop, 'gold_next')} && ({differs})"
        body.append(f"  assign fail[{len(checks)}] = {differs};")
        checks.append(f"register {flop}")
    ports.append(f"    output [{len(checks) - 1}:0] fail")
    text = "module induction_step (\n" + ",\n".join(ports) + "\n);\n" + "\n".join(body) + "\nendmodule\n"
    return text, checks, ""


# identical logic of the two designs is merged before it is bit-blasted, so
# abc sees only the logic that the fault can reach
STEP_SCRIPT = """read_rtlil gold.il
read_rtlil gate.il
read_verilog step.v
hierarchy -top induction_step
flatten
opt_clean
opt_merge
opt_clean
opt_expr -keepdc
opt_clean
techmap
aigmap
opt_clean
setundef -undriven -anyseq
write_aiger -symbols step.aig
"""


# output literals, input names and the inputs that the outputs read, of a
# binary AIGER file without latches
def aiger_outputs(path):
    data = path.read_bytes()
    position = data.index(b"\n") + 1
    _, inputs, latches, outputs, gates = (int(field) for field in data[:position].split()[1:6])
    literals = []
    for _ in range(latches + outputs):
        end = data.index(b"\n", position)
        literals.append(int(data[position:end].split()[0]))
        position = end + 1

    # each gate is two deltas of seven bits a byte
    def delta():
        nonlocal position
        value = shift = 0
        while True:
            byte = data[position]
            position += 1
            value |= (byte & 0x7F) << shift
            shift += 7
            if not byte & 0x80:
                return value

    fanins = []
    for number in range(gates):
        left = 2 * (inputs + latches + number + 1)
        first = left - delta()
        fanins.append((first >> 1, (first - delta()) >> 1))
    support = set()
    pending = [literal >> 1 for literal in literals]
    seen = set()
    while pending:
        variable = pending.pop()
        if variable in seen or variable == 0:
            continue
        seen.add(variable)
        if variable <= inputs:
            support.add(variable - 1)
        elif variable > inputs + latches:
            pending.extend(fanins[variable - inputs - latches - 1])
    names = [""] * inputs
    for line in data[position:].split(b"\n"):
        match = re.match(rb"^i(\d+) (\S+)$", line)
        if match:
            names[int(match.group(1))] = match.group(2).decode()
        elif line.startswith(b"c"):
            break
    return literals[latches:], names, support


def run_abc(script, work, log, deadline):
    return run_step(f"yosys-abc -c '{script}' >{log}", work, work / "log",
                    max(1, round(deadline - time.time())))[0]


# a check whose cofactor at one value of a guard bit is the constant 0 can
# fail only with the other value, so that value is set in its cone. The mux
# of each register that the guard covers then selects the shared state in
# both designs, and the two copies of a product behind it become equal nodes
# that SAT sweeping merges, where SAT alone cannot compare them.
def prove_output(work, number, guard_bits, deadline):
    cone = f"cone{number}"
    if run_abc(f"read_aiger swept.aig; cone -O {number}; write_aiger -s {cone}.aig", work,
               f"{cone}.log", deadline) is None:
        return "timeout"
    if not (work / f"{cone}.aig").is_file():
        return "undecided"
    fixed = {}
    while True:
        _, names, support = aiger_outputs(work / f"{cone}.aig")
        support = {names[position] for position in support}
        tried = [(bit, value) for bit in guard_bits if bit in support and bit not in fixed
                 for value in (0, 1)]
        if not tried:
            break
        script = [f"read_aiger {cone}.aig; logic; backup"]
        for index, (bit, value) in enumerate(tried):
            script.append(f"cof {bit} {value}; strash; write_aiger try{index}.aig; restore")
        if run_abc("; ".join(script), work, f"{cone}.log", deadline) is None:
            return "timeout"
        paths = [work / f"try{index}.aig" for index in range(len(tried))]
        if not all(path.is_file() for path in paths):
            return "undecided"
        implied = {}
        both = False
        for path, (bit, value) in zip(paths, tried):
            if aiger_outputs(path)[0] == [0]:
                both = both or bit in implied
                implied[bit] = 1 - value
            path.unlink()
        # a check that is 0 in both cofactors of a bit is 0
        if both:
            return "proved"
        if not implied:
            break
        fixed.update(implied)
        settings = "; ".join(f"cof {bit} {value}" for bit, value in implied.items())
        if run_abc(f"read_aiger {cone}.aig; logic; {settings}; strash; write_aiger -s {cone}.aig",
                   work, f"{cone}.log", deadline) is None:
            return "timeout"
    if run_abc(f"read_aiger {cone}.aig; strash; dc2; iprove", work, f"{cone}.log", deadline) is None:
        return "timeout"
    result = (work / f"{cone}.log").read_text()
    if re.search(r"^UNSATISFIABLE\b", result, re.M):
        return "proved"
    return "failed" if re.search(r"\bSATISFIABLE\b", result) else "undecided"


def prove_by_induction(row, copy, rtl, limit):
    match = INDUCTION.search(row["waiver"])
    top, plan = match.group(1), guard_map(match.group(2))
    if plan is None:
        return f"cannot read the guards in: {match.group(2)}"
    guards, masks = plan
    deadline = time.time() + limit
    work = (copy / "proof").resolve()
    work.mkdir()

    # gold and gate are cut in parallel
    for name, tree in (("gold", Path.cwd()), ("gate", copy.resolve())):
        options = [f"-I{tree / line[len('+incdir+'):]}" for line in rtl if line.startswith("+incdir+")]
        options += [f"-D{line[len('+define+'):]}" for line in rtl if line.startswith("+define+")]
        files = [str(tree / line) for line in rtl if line.startswith("rtl/")]
        (work / f"{name}.ys").write_text(flop_script(name, f"read_verilog -sv {' '.join(options + files)}", top))
    command = ("yosys -q -l gold.log -s gold.ys >/dev/null & gold=$!; "
               "yosys -q -l gate.log -s gate.ys >/dev/null & gate=$!; "
               "wait $gold; first=$?; wait $gate; test $first = 0 -a $? = 0")
    code, _, _ = run_step(command, work, work / "log", max(1, round(deadline - time.time())))
    if code is None:
        return f"induction proof timed out after {limit} s"
    if code != 0 or not all((work / f"{name}.il").is_file() for name in ("gold", "gate")):
        return f"registers of {top} not cut, see {work}"

    models = [json.loads((work / f"{name}.json").read_text())["modules"][name]["ports"]
              for name in ("gold", "gate")]
    flops = sorted(port[:-2] for port, info in models[0].items()
                   if port.endswith(".q") and info["direction"] == "input")
    guards, problem = expand_guards(guards, flops)
    if problem:
        return problem
    step, checks, problem = step_module(*models, guards, masks)
    if problem:
        return problem
    (work / "step.v").write_text(step)
    (work / "step.ys").write_text(STEP_SCRIPT)
    code, _, _ = run_step("yosys -q -l step.log -s step.ys >/dev/null", work, work / "log",
                          max(1, round(deadline - time.time())))
    if code is None:
        return f"induction proof timed out after {limit} s"
    if code != 0:
        return f"induction step of {top} not built, see {work / 'step.log'}"

    # the header gives the count of fail bits, which must all be proved zero
    header = (work / "step.aig").read_bytes().split(b"\n", 1)[0].split()
    if header[0] != b"aig" or int(header[3]) != 0 or int(header[4]) != len(checks):
        return f"induction step of {top} has {int(header[4])} outputs for {len(checks)} checks"

    # SAT sweeping proves most checks at once, and each one left is then
    # proved on its own cone
    code = run_abc("read_aiger step.aig; strash; dc2; &get -n; &fraig -C 200; &put; write_aiger -s swept.aig",
                   work, "abc.log", deadline)
    if code is None:
        return f"induction proof timed out after {limit} s"
    if code != 0 or not (work / "swept.aig").is_file():
        return f"induction step of {top} not swept, see {work / 'abc.log'}"
    literals, names, _ = aiger_outputs(work / "swept.aig")
    if len(literals) != len(checks):
        return f"swept step of {top} has {len(literals)} outputs for {len(checks)} checks"
    # the bits tried are those of the guards and the one-bit inputs, among
    # them the reset, under which a reset value differs whatever the guard
    index = {flop: number for number, flop in enumerate(flops)}
    stems = {f"state{index[flop]}" for names_of in guards.values() for flop in names_of if flop in index}
    parts = {f"{flop}.{part}" for flop in flops for part in FLOP_PARTS}
    top_ports = [port for port in models[0] if port not in parts]
    stems |= {f"in{number}" for number, port in enumerate(top_ports)
              if models[0][port]["direction"] == "input" and len(models[0][port]["bits"]) == 1}
    guard_bits = [name for name in names if name.split("[")[0] in stems]
    for number, literal in enumerate(literals):
        if literal == 0:
            continue
        outcome = prove_output(work, number, guard_bits, deadline)
        if outcome == "timeout":
            return f"induction proof timed out after {limit} s"
        if outcome == "failed":
            return f"{checks[number]} differs after one step from equal states"
        if outcome != "proved":
            return f"{checks[number]} undecided after one step, see {work / f'cone{number}.log'}"
        for path in work.glob(f"cone{number}.*"):
            path.unlink()
    for name in ("gold.il", "gate.il", "gold.json", "gate.json", "step.aig", "swept.aig"):
        (work / name).unlink()
    return ""


def judge(row, baseline, build_command, sim_command, eqy, limit, proof_limit):
    root = Path.cwd()
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(root / "rtl", copy / "rtl")
    (copy / "dv").symlink_to(root / "dv")

    if row["old"] == row["new"]:
        return "FAIL", "new text equals old text"
    if not Path(f"dv/unit/{row['unit']}/{row['test']}.f").is_file():
        return "FAIL", f"no test {row['test']} in dv/unit/{row['unit']}"
    verdict = Path(baseline).read_text().split() if Path(baseline).is_file() else []
    if not verdict or verdict[0] not in ("PASS", "KNOWN-PASS"):
        return "FAIL", f"{row['test']} does not pass without the mutant"
    problem, note = apply(row, copy)
    if problem:
        return "FAIL", problem

    # the build check reads the test's RTL alone, because the testbenches use
    # constructs that only the simulator accepts
    rtl = rtl_list(f"dv/unit/{row['unit']}/{row['test']}.f")
    (copy / "mutant.f").write_text("\n".join(rtl) + "\n")

    code, _, _ = run_step(build_command, copy, copy / "build.log", limit)
    if code != 0:
        return "FAIL", "does not build" if code is not None else f"build timed out after {limit} s"

    code, error, passed = run_step(sim_command, copy, copy / "log", limit)
    if error:
        return "KILLED", error[:100] + note
    if code is None:
        return "FAIL", f"timed out after {limit} s"
    if code == 0 and passed:
        if equivalent(row):
            if INDUCTION.search(row["waiver"]):
                problem = prove_by_induction(row, copy, rtl, proof_limit)
            else:
                problem = prove(row, copy, rtl, eqy, proof_limit)
            if problem:
                return "FAIL", problem
            return "PROVED", row["waiver"] + note
        if row["waiver"]:
            return "WAIVED", row["waiver"] + note
        return "SURVIVED", "test passed" + note
    if code == 0:
        return "KILLED", "no TEST PASSED line" + note
    return "FAIL", f"exit code {code} with no error line" + note


def run(ident, baseline, build_command, sim_command, eqy, limit, proof_limit):
    row = find_row(ident)
    start = time.time()
    result, reason = judge(row, baseline, build_command, sim_command, eqy, limit, proof_limit)
    seconds = round(time.time() - start)
    line = f"{result:<9} {ident:<4} {row['unit']:<7} {row['test']:<26} {seconds:4d}s  {reason}"
    (WORK / ident / "status").write_text(line + "\n")
    print(line, flush=True)


def known_survivors():
    """Row ids listed as mutant-<id> in the known-issues file."""
    path = Path("dv/known_issues.txt")
    if not path.is_file():
        return set()
    ids = set()
    for line in path.read_text().splitlines():
        name = line.split("#", 1)[0].strip()
        if name.startswith("mutant-"):
            ids.add(name[len("mutant-"):])
    return ids


def summary(statuses):
    rows = read_table()
    counts = {}
    failed = False
    print("\nMutants")
    for status in statuses:
        path = Path(status)
        if not path.is_file() or not path.read_text().strip():
            print(f"FAIL      {path.parent.name:<4} no verdict")
            counts["FAIL"] = counts.get("FAIL", 0) + 1
            continue
        line = path.read_text().strip()
        result = line.split()[0]
        # a survivor listed as a known issue is reported, not failed
        if result == "SURVIVED" and path.parent.name in known_survivors():
            result = "KNOWN-SURVIVED"
            line = "KNOWN-" + line
        print(line)
        counts[result] = counts.get(result, 0) + 1
    # a proved equivalence is no waiver
    waivers = sum(1 for row in rows if row["waiver"] and not equivalent(row))
    print()
    if waivers > MAX_WAIVERS:
        print(f"{waivers} waivers in {TABLE}, at most {MAX_WAIVERS} allowed")
        failed = True
    if not statuses:
        print("no mutant is marked for CI")
        failed = True
    verdicts = ("KILLED", "PROVED", "WAIVED", "SURVIVED", "KNOWN-SURVIVED", "FAIL")
    print(", ".join(f"{counts.get(k, 0)} {k.lower()}" for k in verdicts))

    # counts for the figures of make ci
    print(f"FIGURE mutant_rows {len(rows)}")
    print(f"FIGURE mutant_rows_run {len(statuses)}")
    for verdict in verdicts:
        print(f"FIGURE mutant_{verdict.lower().replace('-', '_')} {counts.get(verdict, 0)}")
    if counts.get("SURVIVED") or counts.get("FAIL"):
        failed = True
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("draw", help="add the rows of units that lack their share")
    command.add_argument("units", nargs="+", choices=UNITS)
    command = commands.add_parser("draw-changed",
                                  help="add rows drawn from the lines changed since a revision")
    command.add_argument("--since", required=True, metavar="REV")
    command.add_argument("--rows", type=int, required=True, metavar="N")
    command.add_argument("units", nargs="+", choices=UNITS)
    command = commands.add_parser("candidates", help="list the lines a draw chooses from")
    command.add_argument("--since", metavar="REV", help="only lines changed since REV")
    command.add_argument("unit", choices=UNITS)
    command = commands.add_parser("rows", help="print id and test of rows")
    command.add_argument("--ci", action="store_true")
    command = commands.add_parser("run", help="apply one mutant to a copy and run its test")
    command.add_argument("id")
    command.add_argument("baseline", help="status of the test run without the mutant")
    command.add_argument("build_command")
    command.add_argument("sim_command")
    command.add_argument("--timeout", type=int, default=300)
    command.add_argument("--proof-timeout", type=int, default=1800)
    command.add_argument("--eqy", default="eqy")
    command = commands.add_parser("summary", help="print the verdicts and fail on a survivor")
    command.add_argument("statuses", nargs="*")
    args = parser.parse_args()

    if args.command == "draw":
        draw(args.units)
    elif args.command == "draw-changed":
        if args.rows < 1:
            sys.exit("--rows must be at least 1")
        draw_changed(args.since, args.rows, args.units)
    elif args.command == "candidates":
        if args.since:
            check_revision(args.since)
        lines = changed_candidates(args.unit, args.since) if args.since else candidates(args.unit)
        for path, number, statement_class, text, options in lines:
            print(f"{statement_class:<8}{path}:{number}: {text.strip()}  [{len(options)}]")
    elif args.command == "rows":
        for row in read_table():
            if row["ci"] == "yes" or not args.ci:
                print(f"{row['id']}:{row['test']}")
    elif args.command == "run":
        run(args.id, args.baseline, args.build_command, args.sim_command, args.eqy, args.timeout,
            args.proof_timeout)
    elif args.command == "summary":
        sys.exit(summary(args.statuses))


if __name__ == "__main__":
    main()
