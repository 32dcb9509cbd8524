#!/usr/bin/env python3
"""Draw one-line RTL mutants into mutants.tsv, or add rows to an existing table."""
import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
SEED = "iloilo-mutants-1"
PER_CLASS = 15
COLUMNS = ["id", "class", "operator", "file", "line", "test", "run", "old", "new", "waiver"]

# Unit of each RTL file and the test that must catch its faults
UNITS = [
    (r"rtl/fe/", "fe"),
    (r"rtl/sched/ilo_(sched|hazard)", "sched"),
    (r"rtl/sched/|rtl/retry/", "issue"),
    (r"rtl/ecc/|rtl/data/", "ecc"),
    (r"rtl/regs/|rtl/errlog/|rtl/scrub/", "regs"),
    (r"rtl/seq/", "seq"),
    (r"rtl/top/", "top"),
]
SKIP_FILES = r"rtl/pkg/|rtl/prim/|rtl/lint/"

CONTROL = set("""
    state fsm valid ready gnt grant req ack count cnt busy full empty push pop en enable ptr timer
    step pend pending urgent hit sel mode drain stall hold go first last head tail done start credit
    wait lock locked alert retry kill issue issued fire ok elig owed postpone age aged turn cancel
    flush replay phase idle open legal ev need pick claim block free next horizon settle train init
    win limit old now act pre quiet fatal mark refused mapped writable back cand load insert want
    seen filled retire dropping halt rule use""".split())
DATA = set("""
    data addr row synd check par sym symbols err strb value coef line tag resp poison mask root
    det num prod word beat payload bank cmd id offset size len burst rdata wdata prdata entry
    field sum node pattern fixed""".split())
CONTROL_FILES = r"rtl/sched/ilo_(timing|bank_state|refresh)|rtl/seq/"
STRUCTURE = r".*rst_ni|for\s*\(|\.\w+\s*\(|\)\s*u_|.*#\(|always|for\s*\(\s*genvar|(end\s*)?(else\s*)?if\s*\(\w+\s*[<>=!]=?\s*\w+\)\s*begin\s*:"
DECL = re.compile(
    r"^(module|endmodule|package|endpackage|import|parameter|localparam|input|output|inout|"
    r"logic|wire|reg|bit|byte|int|integer|genvar|typedef|function|endfunction|task|endtask|"
    r"struct|enum|`include|`define|`ifn?def|`else|`endif|\w+_[te](\s+|\s*\[)\S*\s*[;,=\[])")


def depth0_assign(code):
    """Index of the first assignment operator outside parentheses, or -1."""
    depth = 0
    for i, ch in enumerate(code):
        depth += (ch in "([{") - (ch in ")]}")
        if depth == 0 and ch == "=" and code[i - 1:i] not in ("=", "!", ">") \
                and code[i + 1:i + 2] != "=":
            return i - 1 if code[i - 1:i] == "<" else i
    return -1


def operand_end(code, i):
    """End of one operand starting at i (a negation, a bracketed group or a name)."""
    while i < len(code) and code[i] in "!~ ":
        i += 1
    depth, start = 0, i
    while i < len(code):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and not (ch.isalnum() or ch in "_.'$:"):
            break
        i += 1
    return i if i > start else -1


def sub_first(pattern, repl, code, start=0, check=None):
    for m in re.finditer(pattern, code[start:]):
        a, b = start + m.start(), start + m.end()
        if check and not check(code, a, b):
            continue
        new = repl(m) if callable(repl) else m.expand(repl)
        return code[:a] + new + code[b:]
    return None


def binary(code, a, b):
    """The operator at a..b has an operand on its left, so it is not a reduction."""
    left = code[:a].rstrip()
    return bool(left) and (left[-1].isalnum() or left[-1] in "_)]'")


def after_assign(code):
    i = depth0_assign(code)
    return i + 2 if i >= 0 and code[i] == "<" else i + 1


# The fixed operator list: name and function from code text to mutated text or None
def op_invert_condition(code):
    m = re.match(r"(\s*(?:end else |else )?if\s*)\(", code)
    if not m:
        return None
    i, depth = m.end() - 1, 0
    for j in range(i, len(code)):
        depth += (code[j] == "(") - (code[j] == ")")
        if depth == 0:
            return code[:i] + "(!" + code[i:j + 1] + ")" + code[j + 1:]
    return None


def op_swap_and_or(code):
    return sub_first(r"&&", "||", code) or sub_first(r"\|\|", "&&", code)


def op_drop_term(code):
    for m in re.finditer(r"\s*(&&|\|\|)\s*", code):
        end = operand_end(code, m.end())
        if end > 0:
            return code[:m.start()] + code[end:]
    return None


def op_constant(code):
    return (sub_first(r"1'b1", "1'b0", code) or sub_first(r"1'b0", "1'b1", code)
            or sub_first(r"(?<![\w'])'1(?!\w)", "'0", code)
            or sub_first(r"(?<![\w'])'0(?!\w)", "'1", code))


def op_off_by_one_compare(code):
    start = max(after_assign(code), 0)
    ok = lambda c, a, b: c[a - 1:a] not in "<>=!" and c[b:b + 1] not in "<>=:"
    return (sub_first(r"<=", "<", code, start, ok) or sub_first(r">=", ">", code, start, ok)
            or sub_first(r"<", "<=", code, start, ok) or sub_first(r">", ">=", code, start, ok))


def op_off_by_one_count(code):
    return (sub_first(r"([+-]) 1'b1\b", r"\1 2'd2", code)
            or sub_first(r"([+-]) 1\b(?!')", r"\1 2", code)
            or sub_first(r"(==|!=|>=|<=|<|>) (\d+'d)?(\d+)\b(?!')",
                         lambda m: f"{m[1]} {m[2] or ''}{int(m[3]) + 1}", code,
                         max(after_assign(code), 0)))


def op_swap_compare(code):
    return sub_first(r"==", "!=", code) or sub_first(r"!=", "==", code)


def op_stuck_next(code):
    """A register or next-state value holds its old value (never on a reset line)."""
    for pattern, old in ((r"(\s*)((\w+)_q(?:\[[^\]]*\])*)(\s*<=\s*)([^;]+);", "_q"),
                         (r"(\s*(?:assign\s+)?)((\w+)_d(?:\[[^\]]*\])*)(\s*=\s*)([^;]+);", "_q")):
        m = re.match(pattern, code)
        if not m or re.fullmatch(r"'[01]|\d*'[bdh]\w+|\d+|[A-Z][A-Z0-9_]*", m[5].strip()):
            continue
        held = m[3] + old + m[2][len(m[3]) + 2:]
        if m[5].strip() != held:
            return f"{m[1]}{m[2]}{m[4]}{held};" + code[m.end():]
    return None


def op_swap_bitwise(code):
    start = max(after_assign(code), 0)
    lone = lambda ch: rf"(?<![{ch}~])[{ch}](?![{ch}~=])"
    return (sub_first(lone("\\^"), "|", code, start, binary)
            or sub_first(lone("&"), "|", code, start, binary)
            or sub_first(lone("|"), "&", code, start, binary))


def op_swap_plus_minus(code):
    start = max(after_assign(code), 0)
    # Widths such as [W-1:0] are left alone, because a wider select is cut back on assignment
    ok = lambda c, a, b: binary(c, a, b) and c[b:b + 1] not in "+-:=" and \
        not re.match(r"\s*1\s*:", c[b:])
    return sub_first(r"(?<![+-])\+", "-", code, start, ok) or \
        sub_first(r"(?<![+-])-", "+", code, start, ok)


OPERATORS = {
    "invert_condition": op_invert_condition,
    "swap_and_or": op_swap_and_or,
    "drop_term": op_drop_term,
    "constant": op_constant,
    "off_by_one_compare": op_off_by_one_compare,
    "off_by_one_count": op_off_by_one_count,
    "swap_compare": op_swap_compare,
    "stuck_next": op_stuck_next,
    "swap_bitwise": op_swap_bitwise,
    "swap_plus_minus": op_swap_plus_minus,
}


def unit_of(path):
    return next((unit for pattern, unit in UNITS if re.match(pattern, path)), None)


def candidates():
    """Every drawable line: (file, number, text, class), in file order."""
    found = []
    for path in sorted(ROOT.glob("rtl/**/*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        text = path.read_text().splitlines()
        if re.match(SKIP_FILES, rel) or not unit_of(rel) or "Generated by" in text[0]:
            continue
        # The runner finds a row by its text, so a line that repeats in its file is not drawn
        repeats = {}
        for line in text:
            repeats[line.strip()] = repeats.get(line.strip(), 0) + 1
        header = comment = False
        depth = reset = 0
        for number, line in enumerate(text, 1):
            code = line.split("//")[0].rstrip()
            stripped = code.strip()
            if comment:
                comment = "*/" not in code
                continue
            if stripped.startswith("/*"):
                comment = "*/" not in code
                continue
            if re.match(r"(module|function|task|typedef)\b", stripped) and not stripped.endswith(";"):
                header = not re.search(r"[)}]\s*(\w+\s*)?;$", stripped)
                continue
            if header:
                header = not re.search(r"[)}]\s*(\w+\s*)?;$", stripped)
                continue
            # Assertion macros and anything else that carries on past its line
            if depth or re.match(r"`ILO_|assert|assume|cover|\$(error|fatal|display|info)", stripped):
                depth += code.count("(") - code.count(")")
                continue
            # Reset values of datapath registers are don't-care, so faults there are equivalent
            if reset:
                reset += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
                words = set(re.split(r"[^a-z0-9]+", stripped.split("<=")[0].lower()))
                if reset > 0 and words & DATA and not words & CONTROL:
                    continue
            if re.match(r"if \(!rst_ni\) begin", stripped):
                reset = 1
            if not stripped or DECL.match(stripped) or re.match(STRUCTURE, stripped):
                continue
            if repeats[line.strip()] > 1 or not mutate(line, OPERATORS)[0]:
                continue
            kind = classify(rel, stripped)
            found.append((rel, number, line, kind))
    return found


def classify(rel, code):
    """Control decides state, handshakes, grants, counters and FSMs, data is datapath values."""
    decision = r"&&|\|\||!|==|(?<![<>])[<>](?![<>])"
    if re.match(r"(end )?(else )?(if|case|unique|priority)\b", code) or re.match(CONTROL_FILES, rel):
        return "control"
    i = depth0_assign(code)
    if i < 0:
        return "control" if re.search(decision, code) else "data"
    target = re.sub(r"^assign\s+|^.*\)\s+", "", code[:i]).strip()
    words = set(re.split(r"[^a-z0-9]+", target.lower()))
    if words & CONTROL:
        return "control"
    if words & DATA:
        return "data"
    return "control" if re.search(decision, code[i + 2:]) else "data"


def mutate(code, ops):
    """First operator of ops that changes the line."""
    for name in ops:
        new = OPERATORS[name](code)
        if new and new != code:
            return name, new
    return None, None


def shuffled(keys, seed):
    """shuf with a fixed random source, so the draw is repeatable."""
    stream = b"".join(hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(1 << 14))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        out = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(keys),
                             capture_output=True, text=True, check=True)
    return out.stdout.split("\n")


def read_table():
    rows, left, header = [], [], COLUMNS
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("# left\t"):
                left.append(line.split("\t")[1:])
            elif line.startswith("id\t"):
                header = line.split("\t")
            elif line and not line.startswith("#"):
                row = dict(zip(header, line.split("\t")))
                rows.append({c: row.get(c, "") for c in COLUMNS})
    return rows, left


def write_table(rows, left):
    out = [
        "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies",
        "# to a copy of the tree to check that the named unit test catches it. None of them",
        "# is ever part of the product RTL.",
        f"# Drawn by dv/mutants/draw.py with seed {SEED}. A row leaves only when it does",
        "# not build or its line is gone, and later draws only add rows.",
        "\t".join(COLUMNS),
    ]
    out += ["\t".join(str(row.get(c, "")) for c in COLUMNS) for row in rows]
    out += ["\t".join(["# left"] + item) for item in left]
    TABLE.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--drop", nargs=2, metavar=("ID", "REASON"),
                        help="take a row out of the table (no build, or line gone)")
    args = parser.parse_args()

    rows, left = read_table()
    if args.drop:
        row = next(r for r in rows if r["id"] == args.drop[0])
        rows.remove(row)
        left.append([row["id"], row["file"], row["line"], row["operator"], args.drop[1]])
        write_table(rows, left)
        return 0

    pool = candidates()
    if args.list:
        for rel, number, line, kind in pool:
            print(f"{kind}\t{rel}:{number}\t{line.strip()}")
        return 0

    taken = {(r["file"], r["old"].strip()) for r in rows}
    taken |= {(item[1], item[2]) for item in left}
    rng = random.Random(SEED)
    next_id = 1 + max((int(i[1:]) for i in [r["id"] for r in rows] + [x[0] for x in left]),
                      default=0)
    for kind in ("control", "data"):
        have = sum(r["class"] == kind for r in rows)
        lines = {f"{rel}:{number}": (rel, number, line) for rel, number, line, k in pool if k == kind}
        for key in shuffled(sorted(lines), f"{SEED}:{kind}"):
            if have >= PER_CLASS:
                break
            rel, number, line = lines[key]
            if (rel, line.strip()) in taken or (rel, str(number)) in taken:
                continue
            names = list(OPERATORS)
            rng.shuffle(names)
            name, new = mutate(line, names)
            if not name:
                continue
            rows.append({"id": f"M{next_id:02d}", "class": kind, "operator": name, "file": rel,
                         "line": number, "test": unit_of(rel), "old": line, "new": new,
                         "waiver": ""})
            taken.add((rel, line.strip()))
            next_id += 1
            have += 1
    write_table(rows, left)
    return 0


if __name__ == "__main__":
    sys.exit(main())
