#!/usr/bin/env python3
"""Write every mutant of the table into one copy of the tree.

Each mutated line keeps its original text and gains the faulty text under a
run-time select, so that one build of the copy runs any mutant:
+MUTANT=<id> selects one, and no plusarg (or 0) runs the unmutated design.
With --plain, one mutant's file is written with the new text alone, for a
proof that cannot read a plusarg.
"""
import argparse
import re
import sys

PACKAGE = """`ifndef TSH_MUTANT_SELECT
`define TSH_MUTANT_SELECT
/* verilator lint_off DECLFILENAME */
package tsh_mutant_pkg;
  function automatic int unsigned selected();
    int unsigned id;
    if (!$value$plusargs("MUTANT=%d", id)) id = 0;
    return id;
  endfunction
  int unsigned active = selected();
endpackage
/* verilator lint_on DECLFILENAME */
`endif
"""

IDENT = re.compile(r"[A-Za-z0-9_'$.]")
BINARY = re.compile(r"&&|\|\||==|!=|<=|>=|<<|>>|[<>+\-*/%&|^?:]")
IF_LINE = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin(?:\s*:\s*\w+)?)?$")
STATEMENT = re.compile(r"^((?:assign\s+)?(?:\w+\s*:\s*)?)([^=<>!;]+?)\s*(<=|=)(?!=)\s*(.*);$")
RETURN = re.compile(r"^(return\s+)(.*);$")


def balanced(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def simple(text):
    """A primary with an optional unary prefix: no binary operator or comma at depth 0."""
    text = text.strip()
    if not text or not balanced(text):
        return False
    body = text.lstrip("!~-")
    depth = 0
    index = 0
    while index < len(body):
        char = body[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and (char == "," or (char != "'" and BINARY.match(body, index))):
            return False
        index += 1
    return True


def group_end(text, start):
    """Index after the bracket group that opens at text[start]."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index + 1
    return len(text)


def token_diff(old, new):
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix and
           old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    start = prefix
    while start > 0 and IDENT.match(old[start - 1]):
        start -= 1
    old_end = len(old) - suffix
    new_end = len(new) - suffix
    while old_end < len(old) and IDENT.match(old[old_end]):
        old_end += 1
        new_end += 1
    # a call or an index that follows belongs to the operand
    while old_end < len(old) and old[old_end] in "([" and old_end > start:
        grown = group_end(old, old_end) - old_end
        old_end += grown
        new_end += grown
    return old[:start], old[start:old_end], new[start:new_end], old[old_end:]


def switch(old, new, select):
    head, old_mid, new_mid, tail = token_diff(old, new)
    if simple(old_mid) and simple(new_mid):
        return f"{head}(({select}) ? ({new_mid}) : ({old_mid})){tail}"

    # a dropped term of an AND or OR chain
    for mid_long, mid_short, order in ((old_mid, new_mid, "drop"), (new_mid, old_mid, "add")):
        if mid_short.strip():
            continue
        match = (re.match(r"^(\s*)(&&|\|\|)\s*(.+?)\s*$", mid_long) or
                 re.match(r"^(\s*)(.+?)\s*(&&|\|\|)(\s*)$", mid_long))
        if not match:
            continue
        groups = match.groups()
        operator, term = (groups[1], groups[2]) if groups[1] in ("&&", "||") else (groups[2], groups[1])
        if not simple(term):
            continue
        neutral = "1'b1" if operator == "&&" else "1'b0"
        kept = f"(({select}) ? {neutral} : ({term}))" if order == "drop" else \
            f"(({select}) ? ({term}) : {neutral})"
        if groups[1] in ("&&", "||"):
            return f"{head}{groups[0]}{operator} {kept}{tail}"
        return f"{head}{groups[0]}{kept} {operator}{groups[3]}{tail}"

    old_if, new_if = IF_LINE.match(old), IF_LINE.match(new)
    if old_if and new_if and old_if.group(1, 3) == new_if.group(1, 3):
        return (f"{old_if.group(1)}(({select}) ? ({new_if.group(2)}) : ({old_if.group(2)}))"
                f"{old_if.group(3) or ''}")
    old_st, new_st = STATEMENT.match(old), STATEMENT.match(new)
    if old_st and new_st and old_st.group(1, 2, 3) == new_st.group(1, 2, 3):
        return (f"{old_st.group(1)}{old_st.group(2)} {old_st.group(3)} "
                f"({select}) ? ({new_st.group(4)}) : ({old_st.group(4)});")
    old_ret, new_ret = RETURN.match(old), RETURN.match(new)
    if old_ret and new_ret:
        return f"return ({select}) ? ({new_ret.group(2)}) : ({old_ret.group(2)});"
    return None


def read_table(path):
    rows = []
    with open(path) as table:
        header = table.readline().rstrip("\n").split("\t")
        for line in table:
            if line.strip():
                rows.append(dict(zip(header, line.rstrip("\n").split("\t"))))
    return rows


def line_moved(row, lines):
    """None when the mutant's line still reads as its old text, else the report."""
    text = lines[int(row["line"]) - 1]
    if text.strip() == row["old text"]:
        return None
    found = [str(index + 1) for index, other in enumerate(lines)
             if other.strip() == row["old text"]]
    return (f"mutant {row['id']}: {row['file']}:{row['line']} reads \"{text.strip()}\", "
            f"the old text is at line {', '.join(found) or 'none'}")


def with_indent(text, replacement):
    return text[:len(text) - len(text.lstrip())] + replacement


def write_plain(rows, mutant, tree, output):
    """Write the mutant's file with the new text in place of the old, for a proof."""
    row = next((row for row in rows if row["id"] == mutant), None)
    if row is None:
        print(f"mutant {mutant}: no such row in the table")
        sys.exit(1)
    with open(f"{tree}/{row['file']}") as source:
        lines = source.read().split("\n")
    report = line_moved(row, lines)
    if report:
        print(report)
        sys.exit(1)
    number = int(row["line"]) - 1
    lines[number] = with_indent(lines[number], row["new text"])
    with open(output, "w") as target:
        target.write("\n".join(lines))
    print(row["file"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("tree")
    parser.add_argument("--show", action="store_true", help="print every switched line")
    parser.add_argument("--plain", nargs=2, metavar=("ID", "OUTPUT"),
                        help="write one mutant plainly into OUTPUT and print its file")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.plain:
        write_plain(rows, args.plain[0], args.tree, args.plain[1])
        return

    edits = {}
    failed = False
    for row in rows:
        path = f"{args.tree}/{row['file']}"
        if path not in edits:
            with open(path) as source:
                edits[path] = source.read().split("\n")
        lines = edits[path]
        report = line_moved(row, lines)
        if report:
            print(report)
            failed = True
            continue
        number = int(row["line"]) - 1
        select = f"tsh_mutant_pkg::active == 32'd{row['id']}"
        switched = switch(row["old text"], row["new text"], select)
        if switched is None:
            print(f"mutant {row['id']}: no run-time switch for \"{row['new text']}\"")
            failed = True
            continue
        lines[number] = with_indent(lines[number], switched)
        if args.show:
            print(f"{row['id']:>3} {row['file']}:{row['line']}\n      {switched}")
    if failed:
        sys.exit(1)

    for path, lines in edits.items():
        with open(path, "w") as source:
            name = path[len(args.tree) + 1:]
            source.write(PACKAGE + f'`line 1 "{name}" 0\n' + "\n".join(lines))


if __name__ == "__main__":
    main()
