#!/usr/bin/env python3
"""Mutation row draw"""

import argparse
import re
import subprocess
import sys
import tempfile
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "appleby-llc-mutants-1"
ROWS_PER_UNIT = 3

# Each unit draws three rows with shuf from a fixed random source, so a draw
# can be repeated. The unit takes the first control lines and the first data
# lines of the shuffled order, as many of each as its share below, which
# keeps 15 of the 30 rows in control logic. A drawn line that no operator
# applies to is passed over for the next one. A unit already in the table is
# not drawn again, except to refill rows that have left it.
CONTROL_SHARE = {
    "apl_ingress": 2,
    "apl_tagpipe": 2,
    "apl_home": 2,
    "apl_trk": 2,
    "apl_data": 1,
    "apl_mem": 2,
    "apl_evict": 1,
    "apl_stash": 1,
    "apl_maint": 1,
    "apl_regs": 1,
}

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

HEADER = """\
# Mutation check rows
# Every row is a deliberate test bug. run.py plants it in a copy of the RTL in
# the build folder, never in rtl/. draw.py appends rows and never rewrites
# them, and a row leaves only if its mutant does not build or its line is gone.
# test names the suite and the test expected to catch the bug.
"""

# Faults, applied only inside conditions and right-hand sides. The operator is
# shuffled from those that apply to the line, then its place on the line.
#   cond-invert    if (X)     ->  if (!(X))
#   eq-ne          ==         ->  !=, and != to ==
#   and-or         &&         ->  ||, and || to &&
#   bitand-bitor   &          ->  |, and | to &
#   lt-le          <          ->  <=, <= to <, > to >=, >= to >
#   plus-minus     + N        ->  - N, and - N to + N, where N is a number or a
#                                 constant, outside an index or replication count
#   const-flip     1'b1       ->  1'b0, and 1'b0 to 1'b1
#   drop-not       ~X or !X   ->  X
#   ternary-swap   C ? A : B  ->  C ? B : A, with the whole ternary on the line
#   index-swap     x[N]       ->  x[N xor 1] for a number, x[N ^ 1] for a name
#   add-not        y = X      ->  y = ~X, where X is one operand holding a signal
OPERATORS = [
    "cond-invert",
    "eq-ne",
    "and-or",
    "bitand-bitor",
    "lt-le",
    "plus-minus",
    "const-flip",
    "drop-not",
    "ternary-swap",
    "index-swap",
    "add-not",
]

# Logic lines are the lines of an if condition, a case selector, or the
# right-hand side of a continuous or procedural assignment (case items
# included), inside a module body. Declarations, comments, port lists,
# instance connections, loop headers and blank lines are not. Nor is the reset
# test of a register block, because a fault there holds the unit in reset, a
# test of parameters alone, which picks a build, or an assignment to an
# unused-signal sink, which only quiets lint.
#
# A line is control when it holds a condition or a case selector, assigns a
# one-bit condition (logic or compare operators and no ternary), or assigns a
# signal whose name ends in a control word. It is data when the name ends in a
# data word. Otherwise any control word in the name makes it control, and the
# rest is data. A record field (an index named *_LSB) is control only if the
# field name holds a control word.
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "en", "enable", "state", "st", "busy", "full", "empty",
    "stall", "hold", "take", "grant", "gnt", "ack", "done", "wait", "fire", "go", "kill",
    "flush", "pend", "pending", "push", "pop", "accept", "clear", "clr", "lock", "fence",
    "fenced", "hit", "sel", "pick", "issue", "issued", "cancel", "retire", "claim", "free",
    "free2", "last", "req", "start", "stop", "bypass", "replay", "move", "match", "eq",
    "mode", "alloc", "win", "avail", "found", "credit", "drop", "request", "ok", "legal",
    "err", "error", "slverr",
}
DATA_WORDS = {
    "data", "payload", "line", "addr", "address", "id", "tag", "set", "way", "seq", "count",
    "cnt", "ptr", "index", "idx", "bits", "beat", "part", "mask", "syndrome", "ecc", "code",
    "row", "field", "op", "flit", "msg", "word", "value", "sharers", "rrpv", "age", "trk",
    "wbb", "pwt", "job", "resp", "kind", "byte", "strb", "len", "size", "burst", "check",
}
SUFFIX_WORDS = {"q", "d", "o", "i", "n", "r", "w", "next", "nxt", "reg", "or", "and", "comb"}

DECL_KEYWORDS = {
    "input", "output", "inout", "wire", "reg", "integer", "genvar", "localparam", "parameter",
    "real", "time", "tri", "supply0", "supply1", "event", "defparam", "logic",
}
SKIP_KEYWORDS = {"generate", "endgenerate", "end", "endfunction", "endtask", "else", "initial"}
LOGIC_OPERATORS = {"&&", "||", "!", "==", "!=", "===", "!==", "<", ">", "<=", ">="}

TOKEN = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+|\d[\d_]*(?:\.\d+)?)"
    r"|(?P<name>[A-Za-z_][A-Za-z0-9_$]*|\$[A-Za-z_][A-Za-z0-9_$]*|`[A-Za-z_]\w*)"
    r"|(?P<string>\"(?:[^\"\\]|\\.)*\")"
    r"|(?P<op><<<|>>>|===|!==|<=|>=|==|!=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|->|.)"
)


@dataclass
class Token:
    text: str
    kind: str
    line: int
    column: int


@dataclass
class Item:
    kind: str
    lhs: list = field(default_factory=list)
    expr: list = field(default_factory=list)
    open_paren: int | None = None
    close_paren: int | None = None
    control: bool = False


def blank_comments(text):
    # Replace comments by spaces, keeping every line and column in place
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))

    return re.sub(r"/\*.*?\*/|//[^\n]*|\"(?:[^\"\\\n]|\\.)*\"",
                  lambda m: m.group(0) if m.group(0).startswith('"') else blank(m), text, flags=re.S)


def tokenize(text):
    tokens = []
    line = 1
    line_start = 0
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        kind = match.lastgroup
        value = match.group(kind)
        if kind != "space":
            tokens.append(Token(value, kind, line, position - line_start))
        newlines = value.count("\n")
        if newlines:
            line += newlines
            line_start = position + value.rindex("\n") + 1
        position = match.end()
    return tokens


def matching(tokens, index):
    # Index of the bracket closing the one at index
    pairs = {"(": ")", "[": "]", "{": "}"}
    opener = tokens[index].text
    depth = 0
    for position in range(index, len(tokens)):
        text = tokens[position].text
        if text == opener:
            depth += 1
        elif text == pairs[opener]:
            depth -= 1
            if depth == 0:
                return position
    raise ValueError(f"line {tokens[index].line}: unbalanced {opener}")


def find_at_depth(tokens, start, stop_texts, limit=None):
    # First token at bracket depth 0 whose text is in stop_texts
    depth = 0
    end = len(tokens) if limit is None else limit
    for position in range(start, end):
        text = tokens[position].text
        if depth == 0 and text in stop_texts:
            return position
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
    return None


def module_bodies(tokens):
    # Token ranges between each module header and its endmodule
    index = 0
    while index < len(tokens):
        if tokens[index].text in ("module", "macromodule"):
            header_end = find_at_depth(tokens, index, {";"})
            end = next(p for p in range(header_end, len(tokens)) if tokens[p].text == "endmodule")
            yield header_end + 1, end
            index = end
        index += 1


def is_case_label(tokens, index, end):
    stop = find_at_depth(tokens, index, {":", "=", "<=", ";", "begin"}, end)
    return stop is not None and tokens[stop].text == ":"


def scan_body(tokens, start, end):
    items = []
    index = start
    while index < end:
        token = tokens[index]
        text = token.text
        if text in DECL_KEYWORDS or text in ("function", "task"):
            index = find_at_depth(tokens, index, {";"}, end) + 1
        elif token.kind == "name" and text.startswith("`"):
            # Skip a directive and the rest of its line
            line = token.line
            while index < end and tokens[index].line == line:
                index += 1
        elif text in SKIP_KEYWORDS or text in ("endcase",):
            index += 1
        elif text == "begin":
            index += 1
            if index < end and tokens[index].text == ":":
                index += 2
        elif text == "always":
            index += 1
            if tokens[index].text == "@":
                index += 1
                if tokens[index].text == "(":
                    index = matching(tokens, index) + 1
                else:
                    index += 1
        elif text in ("for", "while", "repeat"):
            index = matching(tokens, index + 1) + 1
        elif text in ("if", "case", "casez", "casex"):
            close = matching(tokens, index + 1)
            inner = [tokens[i].text for i in range(index + 2, close)]
            names = [tokens[i].text for i in range(index + 2, close) if tokens[i].kind == "name"]
            if text == "if" and inner in (["!", "rst_n"], ["~", "rst_n"], ["rst_n"]):
                # A fault in a reset test holds the whole unit in reset
                index = close + 1
                continue
            if all(re.fullmatch(r"[A-Z][A-Z0-9_]*", name) for name in names):
                # A test of parameters alone picks a build, not logic
                index = close + 1
                continue
            items.append(
                Item(
                    kind="condition" if text == "if" else "selector",
                    expr=list(range(index + 2, close)),
                    open_paren=index + 1,
                    close_paren=close,
                    control=True,
                ))
            index = close + 1
        elif text == "assign":
            index = scan_assignment(tokens, index + 1, end, items)
        elif token.kind in ("name", "number") and is_case_label(tokens, index, end):
            index = find_at_depth(tokens, index, {":"}, end) + 1
        elif text == "default" and tokens[index + 1].text == ":":
            index += 2
        elif (token.kind == "name" and index + 2 < end
              and (tokens[index + 1].text == "#"
                   or (tokens[index + 1].kind == "name" and tokens[index + 2].text == "("))):
            # Instances are port lists, not logic
            index = find_at_depth(tokens, index, {";"}, end) + 1
        else:
            index = scan_assignment(tokens, index, end, items)
    return items


def scan_assignment(tokens, index, end, items):
    semicolon = find_at_depth(tokens, index, {";"}, end)
    if semicolon is None:
        raise ValueError(f"line {tokens[index].line}: statement without a semicolon")
    operator = find_at_depth(tokens, index, {"=", "<="}, semicolon)
    lint_sink = any("unused" in tokens[i].text for i in range(index, operator or index))
    if operator is not None and not lint_sink:
        items.append(Item(kind="assignment", lhs=list(range(index, operator)),
                          expr=list(range(operator + 1, semicolon))))
    return semicolon + 1


def name_words(name):
    return [w for w in name.lower().split("_") if w]


def classify(item, tokens):
    if item.kind != "assignment":
        return True
    texts = {tokens[i].text for i in item.expr}
    if "?" not in texts and texts & LOGIC_OPERATORS:
        return True
    # Name the targets, or for a record field the field
    names = []
    fields = []
    depth = 0
    for index in item.lhs:
        token = tokens[index]
        if token.text == "[":
            depth += 1
        elif token.text == "]":
            depth -= 1
        elif token.kind == "name" and depth == 0:
            names.append(token.text)
        elif token.kind == "name" and re.fullmatch(r"[A-Z][A-Z0-9_]*_LSB", token.text):
            fields.append(token.text.removesuffix("_LSB"))
    if fields:
        return any(w in CONTROL_WORDS for name in fields for w in name_words(name))
    verdicts = []
    for name in names:
        words = name_words(name)
        meaningful = list(words)
        while meaningful and (meaningful[-1] in SUFFIX_WORDS or re.fullmatch(r"s\d+", meaningful[-1])):
            meaningful.pop()
        if not meaningful:
            continue
        if meaningful[-1] in CONTROL_WORDS:
            verdicts.append(True)
        elif meaningful[-1] in DATA_WORDS:
            verdicts.append(False)
        elif any(w in CONTROL_WORDS for w in meaningful):
            verdicts.append(True)
        elif any(w in DATA_WORDS for w in meaningful):
            verdicts.append(False)
    return any(verdicts)


@dataclass
class Edit:
    operator: str
    start: int
    stop: int
    replacement: str


def bracket_depths(tokens, indices):
    depth = 0
    depths = {}
    for index in indices:
        text = tokens[index].text
        if text == "]":
            depth -= 1
        depths[index] = depth
        if text == "[":
            depth += 1
    return depths


def operand_end(tokens, index, stop):
    # Index of the last token of the operand that starts at index
    text = tokens[index].text
    if text in "([{":
        return matching(tokens, index)
    last = index
    position = index + 1
    while position < stop and tokens[position].text in ("[", "("):
        last = matching(tokens, position)
        position = last + 1
    return last


def in_replication_count(tokens, expr, index):
    # True inside the count of {N{...}}, where a change mostly moves zero padding
    members = set(expr)
    depth = 0
    position = index - 1
    while position in members:
        text = tokens[position].text
        if text in ")]}":
            depth += 1
        elif text in "([{":
            if depth == 0:
                if text != "(":
                    return False
                close = matching(tokens, position)
                return close + 1 < len(tokens) and tokens[close + 1].text == "{"
            depth -= 1
        position -= 1
    return False


def ternary_arms(tokens, expr, question):
    # Token ranges of the two arms of the ternary whose ? is at question
    members = set(expr)
    depth = 0
    nested = 0
    colon = None
    position = question + 1
    while position in members:
        text = tokens[position].text
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
            if depth < 0:
                return None
        elif depth == 0 and text == "?":
            nested += 1
        elif depth == 0 and text == ":":
            if nested == 0:
                colon = position
                break
            nested -= 1
        position += 1
    if colon is None:
        return None
    depth = 0
    position = colon + 1
    stop = colon + 1
    while position in members:
        text = tokens[position].text
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
            if depth < 0:
                break
        elif depth == 0 and text in (",", "?", ":"):
            break
        stop = position + 1
        position += 1
    if stop == colon + 1:
        return None
    return (question + 1, colon), (colon + 1, stop)


def edits_for_line(line_number, items, tokens, source_line):
    edits = []
    for item in items:
        on_line = [i for i in item.expr if tokens[i].line == line_number]
        if not on_line:
            continue
        depths = bracket_depths(tokens, item.expr)

        def span(first, last):
            return tokens[first].column, tokens[last].column + len(tokens[last].text)

        if (item.kind == "condition" and tokens[item.open_paren].line == line_number
                and tokens[item.close_paren].line == line_number):
            start, stop = span(item.open_paren, item.close_paren)
            inner = source_line[start + 1:stop - 1]
            edits.append(Edit("cond-invert", start, stop, f"(!({inner}))"))

        for index in on_line:
            token = tokens[index]
            text = token.text
            start, stop = span(index, index)
            previous = tokens[index - 1] if index - 1 in item.expr else None
            following = tokens[index + 1] if index + 1 in item.expr else None
            binary = previous is not None and (previous.kind in ("name", "number") or previous.text in ")]}")
            swaps = {
                "==": ("eq-ne", "!="), "!=": ("eq-ne", "=="),
                "&&": ("and-or", "||"), "||": ("and-or", "&&"),
                "&": ("bitand-bitor", "|"), "|": ("bitand-bitor", "&"),
                "<": ("lt-le", "<="), "<=": ("lt-le", "<"), ">": ("lt-le", ">="), ">=": ("lt-le", ">"),
            }
            if text in swaps:
                name, replacement = swaps[text]
                edits.append(Edit(name, start, stop, replacement))
            elif text in ("+", "-") and binary and depths[index] == 0 and following is not None and (
                    following.kind == "number" or re.fullmatch(r"[A-Z][A-Z0-9_]*", following.text)) and (
                    not in_replication_count(tokens, item.expr, index)):
                edits.append(Edit("plus-minus", start, stop, "-" if text == "+" else "+"))
            elif token.kind == "number" and re.fullmatch(r"1'b[01]", text):
                edits.append(Edit("const-flip", start, stop, "1'b0" if text.endswith("1") else "1'b1"))
            elif text in ("~", "!") and following is not None and following.line == line_number:
                edits.append(Edit("drop-not", start, tokens[index + 1].column, ""))
            elif text == "?":
                arms = ternary_arms(tokens, item.expr, index)
                if arms is not None and all(tokens[i].line == line_number for i in range(arms[0][0], arms[1][1])):
                    true_start, true_stop = span(arms[0][0], arms[0][1] - 1)
                    false_start, false_stop = span(arms[1][0], arms[1][1] - 1)
                    swapped = (source_line[false_start:false_stop] + source_line[true_stop:false_start]
                               + source_line[true_start:true_stop])
                    edits.append(Edit("ternary-swap", true_start, false_stop, swapped))
            elif (text == "[" and previous is not None and (previous.kind == "name" or previous.text == "]")
                  and following is not None and following.kind in ("name", "number")
                  and re.fullmatch(r"\d+|[A-Za-z_]\w*", following.text)
                  and index + 2 in item.expr and tokens[index + 2].text == "]"
                  and following.line == line_number):
                index_start, index_stop = span(index + 1, index + 1)
                if following.kind == "number":
                    replacement = str(int(following.text) ^ 1)
                else:
                    replacement = f"{following.text} ^ 1"
                edits.append(Edit("index-swap", index_start, index_stop, replacement))

        # Invert a right-hand side that is a single operand
        if item.kind == "assignment" and item.expr and all(tokens[i].line == line_number for i in item.expr):
            first = item.expr[0]
            last = item.expr[-1]
            whole = tokens[first].kind in ("name", "number") or (
                tokens[first].text in "({" and matching(tokens, first) == last)
            signal = any(tokens[i].kind == "name" and not re.fullmatch(r"[A-Z][A-Z0-9_]*", tokens[i].text)
                         for i in item.expr)
            if whole and signal and operand_end(tokens, first, last + 1) == last:
                start, stop = span(first, last)
                edits.append(Edit("add-not", start, start, "~"))
    return edits


def apply_edit(source_line, edit):
    return source_line[:edit.start] + edit.replacement + source_line[edit.stop:]


def shuffled(values, salt):
    # Shuffle with GNU shuf from a fixed random source
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("".join(f"{v}\n" for v in values))
        listing.flush()
        result = subprocess.run(
            ["bash", "-c", 'shuf --random-source=<(yes "$1") "$2"', "shuf", f"{SEED} {salt}", listing.name],
            capture_output=True,
            text=True,
            check=True,
        )
    order = result.stdout.splitlines()
    if sorted(order) != sorted(values):
        raise RuntimeError("shuf did not return a permutation of its input")
    return order


@dataclass
class LogicLine:
    path: str
    number: int
    control: bool
    text: str
    edits: list


def unit_lines(unit):
    folder = ROOT / "rtl" / unit.removeprefix("apl_")
    files = sorted(folder.glob("*.v"))
    if not files:
        raise FileNotFoundError(f"{folder.relative_to(ROOT)} holds no Verilog file")
    lines = []
    for path in files:
        source = path.read_text()
        source_lines = source.splitlines()
        tokens = tokenize(blank_comments(source))
        items = []
        for start, end in module_bodies(tokens):
            items.extend(scan_body(tokens, start, end))
        by_line = {}
        for item in items:
            item.control = classify(item, tokens) if item.kind == "assignment" else True
            for index in item.expr:
                by_line.setdefault(tokens[index].line, [])
                if item not in by_line[tokens[index].line]:
                    by_line[tokens[index].line].append(item)
        for number in sorted(by_line):
            line_items = by_line[number]
            text = source_lines[number - 1]
            if "\t" in text:
                raise ValueError(f"{path.relative_to(ROOT)}:{number} holds a tab")
            lines.append(
                LogicLine(
                    path=str(path.relative_to(ROOT)),
                    number=number,
                    control=any(i.control for i in line_items),
                    text=text,
                    edits=edits_for_line(number, line_items, tokens, text),
                ))
    return lines


def pick_edit(line):
    key = f"{line.path}:{line.number}"
    operators = [name for name in OPERATORS if any(e.operator == name for e in line.edits)]
    operator = shuffled(operators, f"{key} operator")[0]
    places = [e for e in line.edits if e.operator == operator]
    place = int(shuffled([str(n) for n in range(len(places))], f"{key} {operator}")[0])
    return places[place]


# A row that leaves the table is turned into a comment that keeps its id, line
# and reason, written "# left ID FILE:LINE: REASON", so neither is drawn again.
LEFT = re.compile(r"# left (M\d+) (\S+):(\d+): \S.*")


def read_left():
    if not TABLE.is_file():
        return []
    left = []
    for text in TABLE.read_text().splitlines():
        match = LEFT.fullmatch(text.strip())
        if match:
            left.append({"id": match.group(1), "file": match.group(2), "line": match.group(3)})
    return left


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for number, text in enumerate(TABLE.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{TABLE.relative_to(ROOT)}:{number}: {len(fields)} columns, expected {len(COLUMNS)}")
        if fields == COLUMNS:
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(unit, table_rows, left_rows):
    present = [r for r in table_rows if r["unit"] == unit]
    taken = {(r["file"], int(r["line"])) for r in present + left_rows}
    need_control = CONTROL_SHARE[unit] - sum(r["class"] == "control" for r in present)
    need_data = ROWS_PER_UNIT - CONTROL_SHARE[unit] - sum(r["class"] == "data" for r in present)
    lines = unit_lines(unit)
    print(f"draw: {unit}: {len(lines)} logic lines, "
          f"{sum(l.control for l in lines)} control, {sum(not l.control for l in lines)} data")
    by_key = {f"{l.path}:{l.number}": l for l in lines}
    drawn = []
    for key in shuffled(list(by_key), unit):
        line = by_key[key]
        if (line.path, line.number) in taken:
            continue
        if line.control and need_control > 0:
            need_control -= 1
        elif not line.control and need_data > 0:
            need_data -= 1
        else:
            continue
        if not line.edits:
            print(f"draw: {key} has no operator that applies, passed over")
            if line.control:
                need_control += 1
            else:
                need_data += 1
            continue
        drawn.append(line)
        if need_control <= 0 and need_data <= 0:
            break
    if need_control > 0 or need_data > 0:
        raise RuntimeError(f"{unit}: too few logic lines for its share")
    rows = []
    for line in drawn:
        edit = pick_edit(line)
        new = apply_edit(line.text, edit)
        if new.strip() == line.text.strip():
            raise RuntimeError(f"{line.path}:{line.number}: {edit.operator} leaves the line unchanged")
        rows.append({
            "unit": unit,
            "file": line.path,
            "line": str(line.number),
            "class": "control" if line.control else "data",
            "operator": edit.operator,
            "old": line.text.strip(),
            "new": new.strip(),
        })
    return rows


def next_ids(table_rows, count):
    numbers = [int(r["id"].lstrip("M")) for r in table_rows]
    first = max(numbers, default=0) + 1
    return [f"M{n:02d}" for n in range(first, first + count)]


def check_test(name):
    if not re.fullmatch(r"[\w]+/[\w]+\.[\w]+", name):
        raise ValueError(f"test {name} is not written as suite/module.test")
    return name


def main():
    parser = argparse.ArgumentParser(description="Draw mutation rows for a unit and append them to the table.")
    parser.add_argument("unit", choices=sorted(CONTROL_SHARE), help="unit to draw")
    parser.add_argument("--tests", nargs="+", metavar="SUITE/MODULE.TEST",
                        help="test expected to catch each drawn row, in the order shown; without it, only show")
    parser.add_argument("--list", action="store_true", help="list the unit's logic lines and stop")
    args = parser.parse_args()

    if args.list:
        for line in unit_lines(args.unit):
            operators = sorted({e.operator for e in line.edits}, key=OPERATORS.index)
            print(f"{line.path}:{line.number}\t{'control' if line.control else 'data'}\t"
                  f"{','.join(operators) or '-'}\t{line.text.strip()}")
        return 0

    table_rows = read_table()
    left_rows = read_left()
    rows = draw(args.unit, table_rows, left_rows)
    if not rows:
        print(f"draw: {args.unit} already holds its {ROWS_PER_UNIT} rows, nothing drawn")
        return 0
    ids = next_ids(table_rows + left_rows, len(rows))
    for identifier, row in zip(ids, rows):
        row["id"] = identifier
        print(f"draw: {identifier} {row['file']}:{row['line']} {row['class']} {row['operator']}")
        print(f"      old: {row['old']}")
        print(f"      new: {row['new']}")
    if args.tests is None:
        print("draw: shown only, give --tests to append")
        return 0
    if len(args.tests) != len(rows):
        sys.exit(f"draw: {len(rows)} rows drawn but {len(args.tests)} tests given")
    for row, test in zip(rows, args.tests):
        row["test"] = check_test(test)

    # Append, never rewrite
    if not TABLE.is_file():
        TABLE.write_text(HEADER + "\t".join(COLUMNS) + "\n")
    with open(TABLE, "a") as table:
        for row in rows:
            table.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"draw: appended {len(rows)} rows for {args.unit} to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
