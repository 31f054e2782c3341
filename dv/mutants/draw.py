#!/usr/bin/env python3
"""Draw RTL lines for the mutation check and add their rows to table.rst."""
import argparse
import fnmatch
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
import table  # noqa: E402

UNITS = ["bar", "ctrl", "queue", "fetch", "decode", "ctx", "xfer", "dma", "stage", "pi", "be",
         "cpl", "intr", "mbox", "err"]
SEED = "placid-nvme mutants"
PER_CLASS = 15

# The test proposed for a new row, before it is chosen by hand.
DEFAULT_TEST = {
    "bar": "reg_access large 2",
    "ctrl": "enable_disable large 3",
    "queue": "admin_queues large 4",
    "fetch": "io_basic large 6",
    "decode": "io_errors large 10",
    "ctx": "io_random large 12",
    "xfer": "io_prp large 8",
    "dma": "unit_dma - 1",
    "stage": "io_random large 12",
    "pi": "unit_pi - 1",
    "be": "io_basic large 6",
    "cpl": "cq_wrap large 11",
    "intr": "msix large 19",
    "mbox": "features large 5",
    "err": "abort_states large 60",
}

SKIP_START = re.compile(
    r"^(logic|wire|reg|input|output|inout|localparam|parameter|typedef|import|export|module|"
    r"interface|package|genvar|int|integer|bit|byte|shortint|longint|function|task|modport|enum|"
    r"struct|union|automatic|static|return|for|foreach|generate|always_ff|always_comb|always|"
    r"initial|final|pln_\w+_if\.|\)|#\()\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence|expect)\b|\$(error|fatal|warning|"
                       r"display|info)|\|->|\|=>")
BLOCK_ONLY = re.compile(r"^((end|begin|else|endcase|endmodule|endgenerate|endfunction|endtask|"
                        r"default)\b\s*:?\s*)+(:\s*\w+)?\s*;?$")
CONTROL_NAME = re.compile(
    r"state|valid|ready|rdy|vld|cnt|count|credit|busy|idle|done|full|empty|ptr|pend|held|hold|"
    r"grant|issue|enable|flush|halt|abort|drain|stall|wait|fire|retire|written|active|complete|"
    r"last|first|head|tail|room|avail|free|wake|kill|keep|seen|take|push|pop|load|start|stop|"
    r"phase|left|more|any|"
    r"(^|_)(st|en|go|ok|we|sel|del|hit|req|ack|run|live|clr|arm|win|need|pick)(_|$|\d)")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case|casez|while)\b"
                       r"|^\w+\s*:\s*if\b|\?")
LHS = re.compile(r"^(assign\s+)?([\w.\[\]()+\-:'* ]+?)\s*(<=|=)(?!=)")


def git(root, *words):
    return subprocess.run(["git", "-C", root, *words], capture_output=True, text=True,
                          check=True).stdout


def code_lines(content):
    """Yield (number, full text, code part) outside comments."""
    in_block = False
    for number, text in enumerate(content.split("\n"), 1):
        code = ""
        rest = text
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    in_block = False
                    rest = rest[end + 2:]
            else:
                start_block = rest.find("/*")
                start_line = rest.find("//")
                if start_line >= 0 and (start_block < 0 or start_line < start_block):
                    code += rest[:start_line]
                    rest = ""
                elif start_block >= 0:
                    code += rest[:start_block] + " "
                    rest = rest[start_block + 2:]
                    in_block = True
                else:
                    code += rest
                    rest = ""
        yield number, text, code.strip()


def bracket_depth(code, pos):
    return code.count("[", 0, pos) - code.count("]", 0, pos)


def paren_depth(code, pos):
    return code.count("(", 0, pos) - code.count(")", 0, pos)


def operand_before(code, pos):
    before = code[:pos].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]'}")


# OPERATORS
def in_cast_width(code, pos):
    """True inside the width of a cast such as (W + 1)'(x)."""
    close = code.find(")", pos)
    return close >= 0 and code[close + 1:close + 2] == "'" and "(" not in code[pos:close]


def op_sites(code, in_reset):
    """Each applicable fault as (operator, start, end, replacement)."""
    sites = []

    def add(name, match, new, group=0):
        if not in_cast_width(code, match.start(group)):
            sites.append((name, match.start(group), match.end(group), new))

    for m in re.finditer(r"(?<![=!<>])==(?!=)", code):
        add("== to !=", m, "!=")
    for m in re.finditer(r"!=(?!=)", code):
        add("!= to ==", m, "==")
    for m in re.finditer(r"&&", code):
        add("&& to ||", m, "||")
    for m in re.finditer(r"\|\|", code):
        add("|| to &&", m, "&&")
    for m in re.finditer(r"(?<![<])<(?![<=])", code):
        add("< to <=", m, "<=")
    for m in re.finditer(r"(?<![<>=!])<=", code):
        if paren_depth(code, m.start()) > 0:
            add("<= to <", m, "<")
    for m in re.finditer(r"(?<![>\-=|])>(?![>=])", code):
        add("> to >=", m, ">=")
    for m in re.finditer(r"(?<![>])>=", code):
        add(">= to >", m, ">")
    for m in re.finditer(r"([+-])\s*(1'b1|1'd1|1)(?![\w'.])", code):
        if bracket_depth(code, m.start()) == 0 and operand_before(code, m.start()) \
                and code[m.start() - 1:m.start()] not in "+-":
            sign = "-" if m.group(1) == "+" else "+"
            add("+ 1 to - 1" if sign == "-" else "- 1 to + 1", m, sign, 1)
    for m in re.finditer(r"(?<![+\-])([+-])(?![+\-:=])", code):
        if bracket_depth(code, m.start()) == 0 and operand_before(code, m.start()):
            add("+ to -" if m.group(1) == "+" else "- to +", m, "-" if m.group(1) == "+" else "+")
    for m in re.finditer(r"(?<![&|~^])([&|])(?![&|=])", code):
        if operand_before(code, m.start()):
            add("& to |" if m.group(1) == "&" else "| to &", m, "|" if m.group(1) == "&" else "&")
    for m in re.finditer(r"(?<![!=<>])([!~])(?![=&|^])", code):
        if not re.match(r"\s*rst_n\b", code[m.end():]):
            add("negation removed", m, "")
    const = "reset value inverted" if in_reset else "constant bit flipped"
    for m in re.finditer(r"(?<![\w'])(\d+)'([bdh])([0-9a-fA-F_]+)(?![\w'])", code):
        base = {"b": 2, "d": 10, "h": 16}[m.group(2)]
        value = int(m.group(3).replace("_", ""), base) ^ 1
        width = len(m.group(3).replace("_", "")) if base != 10 else 1
        digits = {2: format(value, "b"), 10: str(value), 16: format(value, "X")}[base].zfill(width)
        add(const, m, f"{m.group(1)}'{m.group(2)}{digits}")
    for m in re.finditer(r"(?<![\w'])'([01])(?![\w'])", code):
        add(const, m, "'1" if m.group(1) == "0" else "'0")
    lhs = LHS.match(code)
    for m in re.finditer(r"(?<=[\w\]])\[(\d+)\]", code):
        if lhs and m.start() < lhs.end():
            continue
        index = int(m.group(1))
        add("index off by one", m, str(index - 1 if index else 1), 1)
    return sites


def classify(code):
    if CONDITION.search(code):
        return "control"
    lhs = LHS.match(code)
    if not lhs:
        return "control" if re.search(r"&&|\|\||!|==|<|>", code) else "data"
    target = lhs.group(2)
    while re.search(r"\[[^\[\]]*\]", target):
        target = re.sub(r"\[[^\[\]]*\]", "", target)
    names = re.findall(r"[A-Za-z_]\w*", target)
    if names and CONTROL_NAME.search(names[-1].lower()):
        return "control"
    return "control" if re.search(r"&&|\|\|", code[lhs.end():]) else "data"


def candidates(root, commit, units=UNITS):
    rows = []
    for unit in units:
        names = git(root, "ls-tree", "--name-only", commit, f"rtl/{unit}/").split()
        for path in sorted(names):
            if not path.endswith(".sv"):
                continue
            reset_block = False  # inside the begin-end of a reset branch
            reset_next = False  # the one statement of a reset branch without begin
            for number, text, code in code_lines(git(root, "show", f"{commit}:{path}")):
                in_reset = reset_block or reset_next
                reset_next = False
                if re.search(r"\bif\s*\(\s*!\s*rst_n\b", code):
                    reset_block = code.endswith("begin")
                    reset_next = not reset_block
                    continue
                if reset_block and re.match(r"^end\b", code):
                    reset_block = False
                if not code or code.startswith("`") or SKIP_START.match(code):
                    continue
                if BLOCK_ONLY.match(code) or ASSERTION.search(code):
                    continue
                if not re.search(r"(?<!')\b[A-Za-z_]\w*", re.sub(r"\d+'[bdh]\w+", "", code)):
                    continue
                rows.append((unit, path, number, text, code, in_reset))
    return rows


def changed_lines(root, base, commit):
    """Line numbers of every RTL line that commit adds or changes against base, by file."""
    lines = {}
    path = None
    for text in git(root, "diff", "-U0", base, commit, "--", "rtl/").splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
            continue
        match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and path:
            first = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            lines.setdefault(path, set()).update(range(first, first + count))
    return lines


def random_bytes(size):
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{SEED}/{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuffled(keys):
    with tempfile.TemporaryDirectory() as tmp:
        source = os.path.join(tmp, "random")
        with open(source, "wb") as f:
            f.write(random_bytes(1 << 20))
        result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=os.path.join(os.path.dirname(__file__), "..", ".."))
    parser.add_argument("--table", default=table.DEFAULT)
    parser.add_argument("--commit", default="HEAD")
    parser.add_argument("--unit", action="append", default=[], choices=UNITS,
                        help="draw from this unit only (repeatable)")
    parser.add_argument("--files", action="append", default=[], metavar="GLOB",
                        help="draw from the unit files that match, such as 'rtl/xfer/pln_xfer_sgl*.sv'")
    parser.add_argument("--rows", type=int, help="rows to add in a held draw, half of each class")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines that the commit adds or changes against REV")
    args = parser.parse_args()
    commit = git(args.root, "rev-parse", "--short=12", args.commit).strip()
    scope = args.unit + args.files
    if bool(scope or args.since) != (args.rows is not None):
        parser.error("--unit, --files and --since go with --rows")
    if args.rows is not None and (args.rows <= 0 or args.rows % 2):
        parser.error("--rows must be even, to give both classes the same share")

    rows = table.read(args.table)
    live = [r for r in rows if r["result"] not in table.DROPPED]
    removed = table.read_removed(args.table)
    removed += [(r["id"], r["result"], r["file"], r["old"]) for r in rows if r not in live]
    rows = live
    taken = {(r["file"], r["old"]) for r in rows} | {(path, old) for _, _, path, old in removed}
    draws = table.read_draws(args.table)

    # A held draw adds its own rows. The general draw keeps 15 of each class among
    # the rows it drew itself, so rows of held draws never stand in for them.
    if scope or args.since:
        need = {"control": args.rows // 2, "data": args.rows // 2}
    else:
        need = {"control": PER_CLASS, "data": PER_CLASS}
        held = {str(n) for first, last, _, names in draws if names
                for n in range(int(first), int(last) + 1)}
        for r in live:
            if r["id"] not in held:
                need[r["class"]] -= 1

    pool = candidates(args.root, commit, args.unit if args.unit and not args.files else UNITS)
    if scope:
        pool = [p for p in pool if p[0] in args.unit
                or any(fnmatch.fnmatch(p[1], pattern) for pattern in args.files)]
    if args.since:
        fresh = changed_lines(args.root, args.since, commit)
        pool = [p for p in pool if p[2] in fresh.get(p[1], ())]
    by_key = {f"{p[1]}:{p[2]}": p for p in pool}
    # Ids of rows that left the table are never given again.
    next_id = max([int(r["id"]) for r in rows] + [int(ident) for ident, _, _, _ in removed] + [0]) + 1
    added = []
    for key in shuffled(sorted(by_key)):
        if need["control"] <= 0 and need["data"] <= 0:
            break
        unit, path, number, text, code, in_reset = by_key[key]
        old = text.strip()
        kind = classify(code)
        if need[kind] <= 0 or (path, old) in taken:
            continue
        sites = op_sites(code, in_reset)
        if not sites:
            continue
        if in_reset and kind == "data":
            continue

        # Operator first, then its place in the line, so that constants do not crowd out the rest.
        digest = int(hashlib.sha256(f"{path}:{old}".encode()).hexdigest(), 16)
        operators = sorted({site[0] for site in sites})
        chosen = operators[digest % len(operators)]
        places = [site for site in sites if site[0] == chosen]
        operator, start, end, new_code = places[(digest // len(operators)) % len(places)]
        new = (code[:start] + new_code + code[end:]).strip()
        if new == code:
            continue
        comment = old[len(code):] if old.startswith(code) else ""
        added.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
                      "class": kind, "operator": operator, "old": old, "new": new + comment,
                      "test": DEFAULT_TEST[unit], "result": "not run"})
        taken.add((path, old))
        need[kind] -= 1
        next_id += 1

    if need["control"] > 0 or need["data"] > 0:
        print(f"draw: lines ran out, still short of {need}", file=sys.stderr)
        return 1
    if added:
        if args.since:
            scope = scope + [f"lines new since {git(args.root, 'rev-parse', '--short=12', args.since).strip()}"]
        draws.append((added[0]["id"], added[-1]["id"], commit, scope))
    table.write(args.table, rows + added, draws, removed)
    for r in added:
        print(f"{r['id']:>3} {r['unit']:<6} {r['class']:<7} {r['file']}:{r['line']}  {r['operator']}")
    print(f"draw: {len(added)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
