#!/usr/bin/env python3
"""Read and write the mutant table, and apply one row to a copy of the tree."""
import os
import re
import subprocess
import sys

DEFAULT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "table.rst")
COLUMNS = [("id", "Id"), ("unit", "Unit"), ("file", "File"), ("line", "Line"), ("class", "Class"),
           ("operator", "Fault"), ("old", "Old text"), ("new", "New text"),
           ("test", "Test that catches it"), ("result", "Result")]
LITERAL = {"file", "operator", "old", "new", "test"}
DROPPED = {"no build", "line gone"}

HEADING = """\
Mutants
=======

Every row below is a deliberate test bug. ``dv/mutants/run.sh`` applies
exactly one row to a copy of ``rtl/`` and ``dv/`` under ``build/mutants/``
and runs the row's test on that copy. No mutant is ever applied to the
design in the repository, and none can be switched on in it.

The lines were drawn by ``dv/mutants/draw.py``. A row is removed only when
its mutant does not build or its line is gone, and later draws only add
rows. The test column is a line of ``dv/tests.list`` (name, build and seed,
or ``unit_<unit> - <seed>`` for a unit testbench). Line numbers are those
of the commit that a row was drawn from, or of the file that its line has
since moved to, and a mutant is applied by its old text.

"""
DRAW = re.compile(r"^- Rows (\d+) to (\d+) were drawn from commit ([0-9a-f]+)(?: for (.+))?\.$")
REMOVED = re.compile(r"^- Row (\d+) left the table \((no build|line gone)\): ``(.+?)`` ``(.+)``$")


def literal(text):
    return f"``{text}``" if text else ""


def unliteral(text):
    if text.startswith("``") and text.endswith("``") and len(text) >= 4:
        return text[2:-2]
    return text


def read_draws(path=DEFAULT):
    """Each draw as (first, last, commit, scope), where scope lists the units or files of a
    draw that was held to them and is empty for a draw across every unit."""
    if not os.path.exists(path):
        return []
    with open(path) as f:
        matches = [m for m in map(DRAW.match, f.read().split("\n")) if m]
    return [(m.group(1), m.group(2), m.group(3), re.findall(r"``(.+?)``", m.group(4) or ""))
            for m in matches]


def draw_line(first, last, commit, scope):
    held = " for " + ", ".join(literal(name) for name in scope) if scope else ""
    return f"- Rows {first} to {last} were drawn from commit {commit}{held}."


def read_removed(path=DEFAULT):
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return [m.groups() for m in map(REMOVED.match, f.read().split("\n")) if m]


def read(path=DEFAULT):
    rows = []
    if not os.path.exists(path):
        return rows
    cells = None
    with open(path) as f:
        for text in f:
            text = text.rstrip("\n")
            if text.startswith("   * - "):
                cells = [text[7:]]
                rows.append(cells)
            elif text.startswith("     -") and cells is not None:
                cells.append(text[7:])
    out = []
    for cells in rows[1:]:
        row = {key: unliteral(value.strip()) for (key, _), value in zip(COLUMNS, cells)}
        out.append(row)
    return out


def write(path, rows, draws=None, removed=None):
    draws = read_draws(path) if draws is None else draws
    removed = read_removed(path) if removed is None else removed
    lines = [HEADING.rstrip("\n") + "\n"]
    lines += [draw_line(*draw) for draw in draws]
    lines += [f"- Row {ident} left the table ({why}): ``{path}`` ``{old}``"
              for ident, why, path, old in removed]
    lines += ["", ".. list-table::", "   :header-rows: 1", ""]
    lines += ["   * - " + COLUMNS[0][1]] + [f"     - {title}" for _, title in COLUMNS[1:]]
    for row in rows:
        for number, (key, _) in enumerate(COLUMNS):
            value = literal(row[key]) if key in LITERAL else row[key]
            lead = "   * -" if number == 0 else "     -"
            lines.append(f"{lead} {value}".rstrip())
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def same_line(text, old):
    """Equal statements, apart from the runs of spaces that the formatter aligns."""
    return text.split() == old.split()


def find(rows, ident):
    for row in rows:
        if row["id"] == ident:
            return row
    sys.exit(f"table: no row {ident}")


# COMMANDS
def cmd_rows(names):
    """Rows of the units named, and rows named by their id."""
    for row in read():
        if not names or row["unit"] in names or row["id"] in names:
            print("\t".join([row["id"], row["unit"], row["result"], row["test"]]))


def drawn_hits(row):
    """Line indices of the row's old text in the file as it was drawn."""
    commit = next((c for first, last, c, _ in read_draws() if int(first) <= int(row["id"]) <= int(last)),
                  None)
    if commit is None:
        return []
    shown = subprocess.run(["git", "-C", os.path.dirname(DEFAULT), "show", f"{commit}:{row['file']}"],
                           capture_output=True, text=True)
    if shown.returncode != 0:
        return []
    return [n for n, text in enumerate(shown.stdout.split("\n")) if same_line(text, row["old"])]


def cmd_apply(ident, root):
    """Replace the row's line in the copy under root, by its text."""
    row = find(read(), ident)
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        print(f"table: {row['file']} is gone", file=sys.stderr)
        return 3
    with open(path) as f:
        lines = f.readlines()
    hits = [n for n, text in enumerate(lines) if same_line(text, row["old"])]
    if not hits:
        print(f"table: line of row {ident} is gone from {row['file']}", file=sys.stderr)
        return 3

    # Equal lines in one file keep their order from the draw, and the nearest
    # line number decides when the order cannot be recovered.
    number = min(hits, key=lambda n: abs(n + 1 - int(row["line"])))
    drawn = drawn_hits(row)
    if len(hits) > 1 and drawn and len(drawn) == len(hits) and int(row["line"]) - 1 in drawn:
        number = hits[drawn.index(int(row["line"]) - 1)]
    text = lines[number]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w") as f:
        f.writelines(lines)
    print(f"{row['file']}:{number + 1}")
    return 0


def cmd_record(ident, result):
    rows = read()
    find(rows, ident)["result"] = result
    write(DEFAULT, rows)
    return 0


def main(argv):
    if len(argv) >= 1 and argv[0] == "rows":
        return cmd_rows(set(argv[1:])) or 0
    if len(argv) == 3 and argv[0] == "apply":
        return cmd_apply(argv[1], argv[2])
    if len(argv) == 3 and argv[0] == "record":
        return cmd_record(argv[1], argv[2])
    print("usage: table.py rows [UNIT|ID...] | apply ID ROOT | record ID RESULT", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
