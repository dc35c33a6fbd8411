#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table, or add rows to it."""

import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from pathlib import Path

import run_mutants
from run_mutants import ROOT, TABLE, COLUMNS

RANDOM_SOURCE = Path(__file__).resolve().parent / "random_source.bin"

TABLE_TITLE = ("# Deliberate test bugs for mutation testing, drawn by dv/mutants/draw_mutants.py "
               "from the RTL of commit {commit}. Rows are only ever added.")

# Units and their files. dem_ram_macro.v and rtl/macros/ are the synthesis
# view and are never drawn from.
UNITS = [
    ("hash", ["dem_hash*.v"]),
    ("bkt", ["dem_bkt.v"]),
    ("key", ["dem_key*.v"]),
    ("upd", ["dem_upd*.v"]),
    ("cmd", ["dem_cmd*.v"]),
    ("mig", ["dem_mig.v"]),
    ("lrn", ["dem_lrn*.v"]),
    ("top", ["dem_top.v"]),
    ("sfu_top", ["dem_sfu_top.v"]),
    ("sfu_ctr", ["dem_sfu_ctr*.v"]),
    ("sfu_mtr", ["dem_sfu_mtr*.v"]),
    ("sfu_cmd", ["dem_sfu_cmd*.v"]),
    ("common", ["dem_fifo.v", "dem_ram_sp.v", "dem_reset_sync.v"]),
]

# Rows of the first draw, as (control, data) per unit: 15 and 15 of 30. The
# update engine is the largest unit and gets the most. The migration engine is
# a walk state machine whose few data lines only pass registers on.
QUOTA = {
    "hash": (2, 2),
    "bkt": (1, 2),
    "key": (2, 2),
    "upd": (3, 4),
    "cmd": (2, 2),
    "mig": (2, 0),
    "lrn": (1, 1),
    "top": (1, 1),
    "common": (1, 1),
}

# Rows of the second draw, 15 control and 15 data, taken after the update
# engine was split into sequencer and datapath and the command unit gained a
# register slice. The units whose RTL changed get at least four rows each.
# The migration engine's data lines were all taken by the first draw or
# take no operator, so its four rows are control.
QUOTA_SECOND = {
    "hash": (1, 2),
    "bkt": (1, 1),
    "key": (1, 2),
    "upd": (2, 4),
    "cmd": (2, 2),
    "mig": (4, 0),
    "lrn": (2, 2),
    "top": (1, 1),
    "common": (1, 1),
}

# Rows of the stateful stage, 15 control and 15 data, at least four per
# unit. The meter pipeline holds the most logic and gets the most.
QUOTA_SFU = {
    "sfu_top": (4, 3),
    "sfu_ctr": (3, 4),
    "sfu_mtr": (4, 5),
    "sfu_cmd": (4, 3),
}

SHARES = {"first": QUOTA, "second": QUOTA_SECOND, "sfu": QUOTA_SFU}

# Files with a formal job that proves their whole behaviour at the formal
# size. Their rows are run against the proof instead of a simulation.
FORMAL_TESTS = {
    "dem_upd_sched.v": "formal:upd_sched",
    "dem_cmd_axil.v": "formal:cmd_axil",
    "dem_fifo.v": "formal:fifo",
}

# Operators, in the order that breaks a tie. Each applies to the first match
# on the line. For an assignment only the right-hand side is searched.
OPERATORS = [
    "eq-ne",
    "ne-eq",
    "land-lor",
    "lor-land",
    "and-or",
    "or-and",
    "lt-le",
    "le-lt",
    "gt-ge",
    "ge-gt",
    "inc-dec",
    "dec-inc",
    "const-flip",
    "cond-negate",
    "reset-invert",
    "index-off",
]

SUBSTITUTIONS = {
    "eq-ne": (r"==", "!="),
    "ne-eq": (r"!=", "=="),
    "land-lor": (r"&&", "||"),
    "lor-land": (r"\|\|", "&&"),
    "and-or": (r"(?<=\s)&(?=\s)", "|"),
    "or-and": (r"(?<=\s)\|(?=\s)", "&"),
    "lt-le": (r"(?<=\s)<(?=\s)", "<="),
    "le-lt": (r"(?<=\s)<=(?=\s)", "<"),
    "gt-ge": (r"(?<=\s)>(?=\s)", ">="),
    "ge-gt": (r"(?<=\s)>=(?=\s)", ">"),
    "inc-dec": (r"\+(\s*)(1'[bdh]1\b|1\b(?!')|\w+_ONE\b)", r"-\1\2"),
    "dec-inc": (r"(?<=\s)-(\s*)(1'[bdh]1\b|1\b(?!')|\w+_ONE\b)", r"+\1\2"),
}

CONSTANT = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
INDEX = re.compile(r"\[(\w+)\]")
RESET_CONDITION = re.compile(r"^\s*if\s*\(\s*!\s*\w*rst_n\w*\s*\)")
ASSIGNMENT = re.compile(r"^\s*(?:assign\s+)?[A-Za-z_]\w*(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=)")
TARGET = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_]\w*)")

DECLARATION_WORDS = {"input", "output", "inout", "wire", "reg", "integer", "genvar",
                     "localparam", "parameter"}
SKIP_WORDS = {"begin", "end", "endcase", "endmodule", "generate", "endgenerate", "default",
              "always", "initial", "for", "case", "casez", "function", "endfunction", "else"}
KEYWORDS = DECLARATION_WORDS | SKIP_WORDS | {"assign", "if", "module"}

# Class of an assignment, by the last word of its target's name. Stage and
# register suffixes are skipped. Counters and other one-bit targets are control.
STAGE_WORDS = {"a", "f", "m", "d", "r", "s", "o", "q", "n", "next", "sync", "h0", "h1", "h2",
               "h3", "h4", "h5", "h6", "h7"}
CONTROL_WORDS = {"valid", "ready", "state", "count", "grant", "busy", "done", "run", "full",
                 "empty", "level", "ptr", "pending", "start", "resume", "push", "pop", "accept",
                 "en", "we", "sent", "pick", "phase", "fin", "commit", "irq", "req", "hold",
                 "stall", "last", "again", "fresh", "ok", "fire", "kind", "mask", "select",
                 "read", "write", "match", "release", "drop", "error", "enable", "doorbell", "gap"}
DATA_WORDS = {"word", "words", "key", "data", "action", "digest", "bucket", "slot", "addr",
              "poly", "xorout", "init", "value", "wdata", "rdata", "index", "column", "columns",
              "chunk", "chunks", "crc", "matrix", "seq", "tag", "status", "result", "moves",
              "loc", "info", "reflect", "degree", "onehot", "way", "ways", "head", "store", "mux",
              "span", "merged", "offset"}


class LogicLine:
    def __init__(self, path, number, raw, kind, target, reset, first):
        self.path = path
        self.number = number
        self.raw = raw
        self.kind = kind
        self.target = target
        self.reset = reset
        self.first = first
        self.klass = None
        self.partial_default = False
        self.unit = None


def unit_of(name):
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return None


def code_of(raw):
    return raw.split("//", 1)[0].rstrip()


def paren_balance(text):
    return text.count("(") - text.count(")")


def one_bit_names(lines):
    """Names declared without a range, so one bit wide."""
    names = set()
    pattern = re.compile(r"^\s*(?:input|output|inout|wire|reg)\b(?:\s+(?:wire|reg))?\s+"
                         r"(?!\[)([A-Za-z_][\w\s,]*?)\s*[;,)]?\s*$")
    for raw in lines:
        match = pattern.match(code_of(raw))
        if match:
            names.update(name.strip() for name in match.group(1).split(",") if name.strip())
    return names


def label_prefix(code):
    """True for a case item label, where a colon ends the part before any '='."""
    depth = 0
    for char in code:
        if char in "[{(":
            depth += 1
        elif char in "]})":
            depth -= 1
        elif char == "=" and depth == 0:
            return False
        elif char == "?" and depth == 0:
            return False
        elif char == ":" and depth == 0:
            return True
    return False


def scan_file(path):
    """The logic lines of one file, with the statement each belongs to."""
    lines = path.read_text(encoding="utf-8").splitlines()
    found = []
    state = None
    balance = 0
    depth = 0
    reset_depth = None
    ifdef = 0
    in_block_comment = False
    current = None

    for number, raw in enumerate(lines, 1):
        code = code_of(raw)
        if in_block_comment:
            if "*/" in code:
                code = code.split("*/", 1)[1]
                in_block_comment = False
            else:
                continue
        if "/*" in code:
            before, _, after = code.partition("/*")
            if "*/" in after:
                code = before + after.split("*/", 1)[1]
            else:
                code = before
                in_block_comment = True
        stripped = code.strip()
        if not stripped:
            continue

        in_reset = reset_depth is not None and depth > reset_depth
        for token in re.findall(r"\b(begin|end)\b", stripped):
            depth += 1 if token == "begin" else -1
            if reset_depth is not None and depth <= reset_depth:
                reset_depth = None

        if stripped.startswith("`"):
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                ifdef += 1
            elif stripped.startswith("`endif"):
                ifdef -= 1
            continue
        if ifdef:
            continue

        # Continuations
        if state in ("header", "decl", "instance"):
            balance += paren_balance(stripped)
            if balance <= 0 and stripped.endswith(";"):
                state = None
            continue
        if state == "stmt":
            found.append(LogicLine(path, number, raw, current.kind, current.target,
                                   current.reset, False))
            if stripped.endswith(";"):
                state = None
            continue
        if state == "cond":
            found.append(LogicLine(path, number, raw, "cond", None, False, False))
            balance += paren_balance(stripped)
            if balance <= 0:
                state = None
            continue

        first_word = re.match(r"[A-Za-z_]\w*", stripped)
        first_word = first_word.group(0) if first_word else ""
        rest = re.sub(r"^(end\s+)?(else\s+)?", "", stripped)

        if first_word == "module":
            state, balance = "header", paren_balance(stripped)
            if balance <= 0 and stripped.endswith(";"):
                state = None
            continue
        if first_word in DECLARATION_WORDS:
            if not stripped.endswith(";"):
                state, balance = "decl", 0
            continue
        if rest.startswith("if") and re.match(r"if\s*\(", rest):
            if RESET_CONDITION.match(rest):
                reset_depth = depth - 1
                continue
            if re.search(r"begin\s*:\s*\w+\s*$", stripped):
                continue
            found.append(LogicLine(path, number, raw, "cond", None, False, True))
            balance = paren_balance(rest)
            if balance > 0:
                state = "cond"
            continue
        if first_word in SKIP_WORDS or not first_word:
            continue
        if first_word not in KEYWORDS and re.match(r"[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()",
                                                   stripped):
            state, balance = "instance", paren_balance(stripped)
            if balance <= 0 and stripped.endswith(";"):
                state = None
            continue
        if first_word != "assign" and label_prefix(stripped):
            continue
        if not ASSIGNMENT.match(stripped):
            continue
        target = TARGET.match(stripped).group(1)
        current = LogicLine(path, number, raw, "stmt", target, in_reset, True)
        found.append(current)
        if not stripped.endswith(";"):
            state = "stmt"

    # Every assignment to a target shares the class of the most telling one,
    # so a counter's reset and load are control like its increment
    one_bit = one_bit_names(lines)
    firsts = [line for line in found if line.first]
    for line in firsts:
        line.klass = classify(line, one_bit)
    control_targets = {line.target for line in firsts
                       if line.kind == "stmt" and line.klass == "control"}
    for line, after in zip(firsts, firsts[1:]):
        if (line.kind == "stmt" and after.kind == "stmt" and after.target == line.target
                and re.match(r"\s*%s\s*\[" % re.escape(line.target), code_of(after.raw))):
            line.partial_default = True
    statement = None
    for line in found:
        if line.first:
            statement = line
            if line.kind == "stmt" and line.target in control_targets:
                line.klass = "control"
        else:
            line.klass = statement.klass if statement else "data"
    return found


def classify(line, one_bit):
    if line.kind == "cond":
        return "control"
    code = code_of(line.raw)
    right = code[ASSIGNMENT.match(code).end():] if ASSIGNMENT.match(code) else code
    if re.search(r"\b%s\b\s*[-+]" % re.escape(line.target), right):
        return "control"
    words = [word for word in line.target.split("_") if word not in STAGE_WORDS]
    last = words[-1] if words else ""
    if last in CONTROL_WORDS:
        return "control"
    if last in DATA_WORDS:
        return "data"
    return "control" if line.target in one_bit else "data"


# Operators

def flip_constant(match):
    width, base, digits = match.group(1), match.group(2), match.group(3)
    if base == "d":
        value = int(digits.replace("_", "")) ^ 1
        if value >= 1 << int(width):
            return None
        return f"{width}'d{value}"
    last = len(digits.rstrip("_")) - 1
    digit = f"{int(digits[last], 16) ^ 1:x}"
    if digits[last].isupper():
        digit = digit.upper()
    return f"{width}'{base}{digits[:last]}{digit}{digits[last + 1:]}"


def mutate(line, operator):
    """The mutated code of a logic line, or None where the operator does not apply."""
    raw = line.raw
    code = code_of(raw)
    tail = raw[len(code):]
    start = 0
    if line.first and line.kind == "stmt":
        start = ASSIGNMENT.match(code).end()
    head, body = code[:start], code[start:]

    if operator == "reset-invert":
        # Data registers may hold any value until their first load
        if not line.reset or not line.first or line.klass != "control":
            return None
        value = body.strip().rstrip(";").strip()
        if re.search(r"1'b[01]", value):
            flipped = re.sub(r"1'b([01])", lambda bit: "1'b" + ("1" if bit.group(1) == "0" else "0"),
                             value)
        elif re.fullmatch(r"[\w']+", value):
            flipped = "~" + value
        else:
            return None
        new_body = body.replace(value, flipped, 1)
    elif line.reset:
        return None
    elif operator == "cond-negate":
        if line.kind != "cond" or not line.first:
            return None
        prefix = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()", code)
        if not prefix:
            return None
        open_at = prefix.end() - 1
        level = 0
        close_at = None
        for position in range(open_at, len(code)):
            if code[position] == "(":
                level += 1
            elif code[position] == ")":
                level -= 1
                if level == 0:
                    close_at = position
                    break
        if close_at is None:
            return None
        inner = code[open_at + 1:close_at]
        simple = re.fullmatch(r"!\s*([A-Za-z_]\w*(?:\[[^\]]*\])?)", inner.strip())
        negated = simple.group(1) if simple else f"!({inner})"
        return code[:open_at + 1] + negated + code[close_at:] + tail
    elif operator == "const-flip":
        # A default that the next statement overwrites in part is often
        # overwritten whole in the shipped builds, which would make the mutant
        # equivalent
        if line.partial_default:
            return None
        match = CONSTANT.search(body)
        if not match:
            return None
        flipped = flip_constant(match)
        if flipped is None:
            return None
        new_body = body[:match.start()] + flipped + body[match.end():]
    elif operator == "index-off":
        match = INDEX.search(body)
        if not match:
            return None
        inner = match.group(1)
        shifted = str(int(inner) + 1) if inner.isdigit() else f"{inner} + 1"
        new_body = body[:match.start()] + f"[{shifted}]" + body[match.end():]
    else:
        pattern, replacement = SUBSTITUTIONS[operator]
        new_body, count = re.subn(pattern, replacement, body, count=1)
        if not count:
            return None
    return head + new_body + tail


# Elaboration probe. Put an undeclared name into the line's expression: slang
# reports it only where the line is elaborated, so a line in a generate branch
# that the build does not take never becomes a row. The left-hand side is left
# alone because an undeclared net there is legal Verilog.

PROBE_NAME = "mutant_probe_undeclared"
IDENTIFIER = re.compile(r"(?<![\w'$`])[A-Za-z_]\w*")
VERILOG_WORDS = {"assign", "if", "else", "end", "begin", "case", "endcase", "default"}


def elaborated(tree, line, build, slang="slang"):
    copy = line.path
    original = copy.read_text(encoding="utf-8")
    code = code_of(line.raw)
    start = ASSIGNMENT.match(code).end() if line.first and line.kind == "stmt" else 0
    match = next((found for found in IDENTIFIER.finditer(code, start)
                  if found.group(0) not in VERILOG_WORDS), None)
    if match is None:
        match = CONSTANT.search(code, start)
    if match is None:
        return False
    lines = original.splitlines(keepends=True)
    probe = code[:match.start()] + PROBE_NAME + code[match.end():]
    lines[line.number - 1] = probe + "\n"
    copy.write_text("".join(lines), encoding="utf-8")
    try:
        result = subprocess.run([slang, "-q", "--std", "1364-2005", "-f", f"rtl/{build}.f",
                                 "--top", run_mutants.TOPS[build]], cwd=tree, capture_output=True,
                                text=True)
    finally:
        copy.write_text(original, encoding="utf-8")
    return result.returncode != 0 and PROBE_NAME in result.stdout + result.stderr


def other_build(test):
    if test.startswith(run_mutants.FORMAL_PREFIX) or run_mutants.build_of(test) == "sfu":
        return test
    if "-flow" in test:
        return test.replace("-flow", "-host", 1)
    return test.replace("-host", "-flow", 1)


# Tests

# Tests of the stateful stage. A full-size run waits out the 32,768-cycle
# init sweep, and the meter pipeline's own testbench is both the quickest
# and the one that checks every slot of that unit against a model.
# REFRESH drops need the narrow timestamp, where a REFRESH falls due often.
SFU_RESET_TEST = "tb-sfu-reset_mid-1"
SFU_RANDOM_TEST = "tb-sfu-random-1"
SFU_STARVE_TEST = "tb-sfunarrow-starve_unhonored-1"


def sfu_test_for(unit, line, operator):
    name = line.path.name
    code = code_of(line.raw)
    if unit == "sfu_mtr":
        return "tb-sfu-mtr-full-1"
    if operator == "reset-invert":
        return SFU_RESET_TEST
    if unit == "sfu_ctr":
        return SFU_RANDOM_TEST
    if unit == "sfu_top":
        # The smoke test starts after init and never resets or wraps
        if re.search(r"init|stamp|rst", code):
            return SFU_RANDOM_TEST
        return "tb-sfu-smoke-1"
    if re.search(r"slot|gap|quiet", code):
        return "tb-sfu-slot_pacing-1"
    if "drop" in code:
        return SFU_STARVE_TEST
    if name in ("dem_sfu_cmd_regs.v", "dem_sfu_cmd_count.v"):
        if re.search(r"refus|answer|error", code):
            return "tb-sfu-errors-1"
        return "tb-sfu-regs-1"
    if re.search(r"bad|known|answer|status", code):
        return "tb-sfu-errors-1"
    # Queues, issue register, reservations, refresh walk and completions
    return SFU_RANDOM_TEST


def test_for(unit, line, operator=None):
    name = line.path.name
    code = code_of(line.raw)
    if unit.startswith("sfu_"):
        return sfu_test_for(unit, line, operator)
    if name in FORMAL_TESTS:
        return FORMAL_TESTS[name]
    if unit == "hash":
        return "hash-sim-flow"
    if operator == "reset-invert":
        return "tb-sim-flow-reset-1"
    if unit == "bkt":
        return "tb-sim-flow-seq_order_dr7-1" if "scan" in code else "tb-sim-flow-random-1"
    if unit == "key":
        return "tb-sim-flow-latency-1"
    if unit == "upd":
        if name == "dem_upd_roles.v" or re.search(
                r"mig|move|rehash|scan|role|walk|spare|from|hash_|loadpoly", code, re.I):
            return "tb-sim-flow-seq_order_dr7-1"
        if name == "dem_upd_place.v" or re.search(r"victim|evict|stash", code):
            return "tb-sim-flow-latency-1"
        return "tb-sim-flow-random-1"
    if unit == "cmd":
        # Register words are all read back during the reset test, and the
        # descriptor, completion and counter paths carry every command
        target = line.target or ""
        if target.endswith("_word"):
            return "tb-sim-host-reset-1"
        if re.search(r"bad|known|err|refus|irq", code):
            return "tb-sim-host-errors-1"
        if "cnt" in target or line.klass == "data":
            return "tb-sim-host-smoke-1"
        return "tb-sim-host-errors-1"
    if unit == "mig":
        return "tb-sim-flow-seq_order_dr7-1"
    if unit == "lrn":
        return "tb-sim-flow-random-1"
    if unit == "top":
        return "tb-sim-flow-smoke-1"
    if name == "dem_fifo.v":
        return "tb-sim-host-errors-1"
    if name == "dem_reset_sync.v":
        return "tb-sim-flow-reset-1"
    return "tb-sim-flow-smoke-1"


# Draw

def logic_lines(tree):
    lines = []
    for path in sorted((tree / "rtl").glob("*.v")):
        unit = unit_of(path.name)
        if unit is None:
            continue
        for line in scan_file(path):
            line.unit = unit
            lines.append(line)
    return lines


def shuffled(keys, random_source):
    result = subprocess.run(["shuf", f"--random-source={random_source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def export(revision, tree):
    """The RTL and lint waivers of one commit, so a draw does not depend on
    edits in the working tree."""
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", "--format=tar", revision, "rtl",
                              "lint"], capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(tree)], input=archive.stdout, check=True)
    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", revision],
                            capture_output=True, text=True, check=True)
    return commit.stdout.strip()


def draw(quota, existing, random_source, tree, log):
    """Rows for the quota, as dicts without ids, in the order they were drawn."""
    lines = logic_lines(tree)
    by_key = {f"{line.path.relative_to(tree)}:{line.number}": line for line in lines}
    taken = {(row["file"], row["old"]) for row in existing}
    usage = {operator: 0 for operator in OPERATORS}
    for row in existing:
        usage[row["operator"]] = usage.get(row["operator"], 0) + 1
    left = dict(quota)

    rows = []
    for key in shuffled(list(by_key), random_source):
        if not any(left.values()):
            break
        line = by_key[key]
        slot = (line.unit, line.klass)
        if not left.get(slot):
            continue
        relative = str(line.path.relative_to(tree))
        old = line.raw.strip()
        if (relative, old) in taken:
            continue
        if sum(1 for other in line.path.read_text(encoding="utf-8").splitlines()
               if other.strip() == old) != 1:
            log.write(f"{key}\t{line.unit}\t{line.klass}\ttext not unique in its file\n")
            continue
        applicable = [operator for operator in OPERATORS if mutate(line, operator) is not None]
        if not applicable:
            log.write(f"{key}\t{line.unit}\t{line.klass}\tno operator applies\n")
            continue
        test = test_for(line.unit, line)
        if not elaborated(tree, line, run_mutants.build_of(test)):
            test = other_build(test)
            if line.unit == "lrn" or not elaborated(tree, line, run_mutants.build_of(test)):
                log.write(f"{key}\t{line.unit}\t{line.klass}\tnot elaborated in a tested build\n")
                continue
        operator = min(applicable, key=lambda name: (usage[name], OPERATORS.index(name)))
        if operator == "reset-invert":
            build = run_mutants.build_of(test)
            test = test_for(line.unit, line, operator)
            if run_mutants.build_of(test) != build:
                test = other_build(test)
        new = mutate(line, operator).strip()
        row = {"file": relative, "line": line.number, "unit": line.unit, "class": line.klass,
               "operator": operator, "old": old, "new": new, "test": test}

        copy = tree / relative
        original = copy.read_text(encoding="utf-8")
        run_mutants.apply_row(tree, row)
        built, message = run_mutants.lint_design(tree, run_mutants.build_of(row["test"]))
        copy.write_text(original, encoding="utf-8")
        if not built:
            log.write(f"{key}\t{line.unit}\t{line.klass}\t{operator} does not build: "
                      f"{new}\n")
            continue

        log.write(f"{key}\t{line.unit}\t{line.klass}\t{operator} taken\n")
        rows.append(row)
        taken.add((relative, old))
        usage[operator] += 1
        left[slot] -= 1

    missing = {slot: count for slot, count in left.items() if count}
    return rows, missing


def missing_targets(revision, tests, work):
    """The simulation tests that are no make target in the commit's tree."""
    tree = work.resolve() / "targets"
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", "--format=tar", revision],
                             capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(tree)], input=archive.stdout, check=True)
    missing = []
    for test in sorted(tests):
        if test.startswith(run_mutants.FORMAL_PREFIX):
            continue
        result = subprocess.run(["make", "-n", "--no-print-directory", test,
                                 f"BUILD={tree / 'build'}"], cwd=tree, capture_output=True,
                                text=True, env=run_mutants.child_environment())
        if result.returncode != 0:
            missing.append(test)
    shutil.rmtree(tree)
    return missing


def parse_additions(items):
    quota = {}
    for item in items:
        parts = item.split(":")
        if (len(parts) != 3 or parts[0] not in dict(UNITS) or parts[1] not in ("control", "data")
                or not parts[2].isdigit()):
            raise ValueError(f"--add takes UNIT:control|data:COUNT, not {item}")
        quota[(parts[0], parts[1])] = quota.get((parts[0], parts[1]), 0) + int(parts[2])
    return quota


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--random-source", type=Path, default=RANDOM_SOURCE)
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants" / "draw",
                        help="folder for the lint copy and the draw log")
    parser.add_argument("--rev", default="HEAD", help="commit whose RTL is drawn from")
    parser.add_argument("--add", action="append", default=[],
                        help="further rows for a table that exists, as UNIT:CLASS:COUNT")
    parser.add_argument("--shares", choices=[name for name in SHARES if name != "first"],
                        help="further rows for a table that exists, by a share table of "
                        "this script")
    options = parser.parse_args()

    if options.shares:
        options.add += [f"{unit}:{klass}:{count}"
                        for unit, counts in SHARES[options.shares].items()
                        for klass, count in zip(("control", "data"), counts) if count]
    if options.table.exists():
        if not options.add:
            print(f"draw_mutants: {options.table} exists. Rows are never drawn again; "
                  "use --add or --shares to append new ones", file=sys.stderr)
            return 2
        existing = run_mutants.read_table(options.table)
        try:
            quota = parse_additions(options.add)
        except ValueError as error:
            print(f"draw_mutants: {error}", file=sys.stderr)
            return 2
    else:
        if options.add:
            print(f"draw_mutants: {options.table} does not exist; --add needs a table",
                  file=sys.stderr)
            return 2
        existing = []
        quota = {}
        for unit, (control, data) in QUOTA.items():
            quota[(unit, "control")] = control
            quota[(unit, "data")] = data

    options.work.mkdir(parents=True, exist_ok=True)
    tree = options.work.resolve() / "tree"
    commit = export(options.rev, tree)
    log_path = options.work / "draw.log"
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(f"# RTL of commit {commit}, random source {options.random_source.name}\n")
        rows, missing = draw(quota, existing, options.random_source.resolve(), tree, log)
    if missing:
        for (unit, klass), count in sorted(missing.items()):
            print(f"draw_mutants: {count} {klass} rows of {unit} could not be drawn",
                  file=sys.stderr)
        print("draw_mutants: the table was not changed", file=sys.stderr)
        return 1

    # A row whose test the commit cannot run could never be killed
    missing = missing_targets(options.rev, {row["test"] for row in rows}, options.work)
    if missing:
        print(f"draw_mutants: no make target {' '.join(missing)} in {commit}; "
              "the table was not changed", file=sys.stderr)
        return 1

    numbers = [int(re.sub(r"\D", "", row["id"]) or 0) for row in existing]
    next_number = max(numbers, default=0) + 1
    before = options.table.read_bytes() if options.table.exists() else b""
    with open(options.table, "a", encoding="utf-8") as table:
        if not existing:
            table.write(TABLE_TITLE.format(commit=commit) + "\n")
            table.write("\t".join(COLUMNS) + "\n")
        for offset, row in enumerate(rows):
            row["id"] = f"m{next_number + offset:02d}"
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    if not options.table.read_bytes().startswith(before):
        print(f"draw_mutants: {options.table} changed above the new rows", file=sys.stderr)
        return 1

    print(f"draw_mutants: {len(rows)} rows from the RTL of {commit} added to {options.table}, "
          f"log in {log_path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
