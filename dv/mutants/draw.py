#!/usr/bin/env python3
# Draws RTL lines for the mutant table with shuf and picks one fault on each from a fixed list of
# operators. Rows already in the table keep their place, so a later draw only fills the shares
# that rows leaving the table have opened, with new ids at the end.
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
TOTAL = 30  # half control, half data
COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "outcome", "reason"]

# FAULT OPERATORS
# Each entry is a name, a pattern and its replacement, tried in this order on the logic of a line.
OPERATORS = [
    ("eq", r"==", "!="),
    ("ne", r"!=", "=="),
    ("lt", r"(?<![<=!>])<(?![<=])", "<="),
    ("le", r"(?<![<>=!])<=(?!=)", "<"),
    ("gt", r"(?<![->=])>(?![>=])", ">="),
    ("ge", r"(?<![>=])>=", ">"),
    ("add", r" \+ ", " - "),
    ("sub", r" - ", " + "),
    ("land", r"&&", "||"),
    ("lor", r"\|\|", "&&"),
    ("and", r" & ", " | "),
    ("or", r" \| ", " & "),
    ("not", r"!(?!=)", ""),
    ("const", r"(?<![\w'.$])\d+(?![\w'])", None),
    ("ones", r"(?<!\w)'1(?!\w)", "'0"),
    ("zeros", r"(?<!\w)'0(?!\w)", "'1"),
    ("bit1", r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    ("bit0", r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    ("drop", r" (?:&&|\|\||&|\||\+|-) (?:!?[\w.:]+(?:\[[^\]]*\])*(?:'\([^()]*\))?|\([^()]*\))(?![\w'.\[(])", ""),
    ("invert", None, None),
]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|input|output|inout|localparam|parameter|typedef|genvar|"
    r"import|module|package|function|task|for|always_ff|always_comb|always_latch|initial|final)\b"
    r"|^\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,]")
INSTANCE = re.compile(r"^\w+\s+(#\(|\w+\s*\()")
CHECK = re.compile(r"\b(assert|assume|cover|\$error|\$fatal|\$warning|\$display|\$info)\b|^\w+\s*:\s*$")
SIMULATION_DEFINES = {"VERILATOR"}
RESET_IF = re.compile(r"^(end\s+else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)")
CONTROL_NAME = re.compile(
    r"valid|ready|_en\b|^en_|enable|state|busy|full|empty|req|ack|grant|start|done|last|pend|"
    r"first|flag|hit|sel|lock|stall|drop|credit|ptr|cnt|count|head|tail|clear|commit|rebase|"
    r"release|fire|active|armed|err|push|pop|write|read|\bwe\b|\bre\b|wr_|rd_|step|wrap|phase|tag|"
    r"match|seen|irq|reject|accept|allow|stop|wait|keep|idle|\bok\b|\bgo\b|kill|flush|owner|level|"
    r"room|free|avail|inflight|stored|space|occup")
DATA_NAME = re.compile(r"(slot|sym|prb|addr|data|word|bytes|len|length|beats|num|sum|time|air|"
                       r"deadline|exp|mant|sample)(_r|_nxt|_q)?$")
UNUSED_NAME = re.compile(r"^\s*unused")
LOGICAL = re.compile(r"==|!=|&&|\|\||(?<![<=!>])<(?![<=])|(?<![->=])>(?![>=])|<=|>=|!")


def balanced_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def assignment_split(code):
    """Offset just after the first top-level assignment operator, or -1."""
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and code[index - 1:index] not in ("=", "!", "<", ">") \
                and code[index + 1:index + 2] != "=":
            return index + 1
        elif depth == 0 and code[index:index + 2] == "<=" and code[index - 1:index] != "<":
            return index + 2
    return -1


def scan(path):
    """Yields (line number, text, class, regions) for every line that carries logic."""
    lines = path.read_text().splitlines()
    block_comment = False
    skip_stack = []
    statement = None  # kind of the statement that continues on the next line
    statement_control = False
    depth = 0
    reset_depth = None
    reset_next = False
    instance_ports = False
    for number, raw in enumerate(lines, 1):
        code = raw
        if block_comment:
            if "*/" not in code:
                continue
            code = " " * (code.index("*/") + 2) + code[code.index("*/") + 2:]
            block_comment = False
        code = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group()), code)
        if "/*" in code:
            code = code[:code.index("/*")]
            block_comment = True
        code = code.split("//")[0].rstrip()
        text = code.strip()
        offset = len(code) - len(code.lstrip())
        # Only code that simulation builds, and no checks
        if text.startswith("`"):
            guard = re.match(r"`(ifdef|ifndef)\s+(\w+)", text)
            if guard:
                defined = guard.group(2) in SIMULATION_DEFINES
                checks = guard.group(2) == "SYNTHESIS"
                skip_stack.append([checks or defined == (guard.group(1) == "ifndef"), checks])
            elif text.startswith("`else") and skip_stack:
                skip_stack[-1][0] = skip_stack[-1][1] or not skip_stack[-1][0]
            elif text.startswith("`endif") and skip_stack:
                skip_stack.pop()
            continue
        if not text or any(skip for skip, _ in skip_stack):
            continue

        opens = len(re.findall(r"\bbegin\b|\bcase\b|\bcasez\b", text))
        closes = len(re.findall(r"\bend\b|\bendcase\b", text))
        in_reset = reset_depth is not None or reset_next
        depth_before = depth
        depth += opens - closes
        if reset_depth is not None and depth <= reset_depth:
            reset_depth = None
        reset_next = False

        # Statements that carry no logic, to their semicolon
        if statement in ("skip", "check"):
            if text.endswith(";") and text.count("(") <= text.count(")"):
                statement = None
            continue
        if statement is None and (DECLARATION.match(text) or CHECK.search(text)):
            if not (text.endswith(";") or text.endswith(",")) or text.startswith(("module", "function", "task")):
                statement = "skip"
            if text.startswith(("module", "function", "task", "always", "for", "initial")):
                statement = None if text.startswith(("always", "for")) else statement
            if text.startswith(("function", "task")) and text.endswith(";"):
                statement = None
            continue
        if "begin :" in text and not RESET_IF.match(text):
            continue

        # Instances, whose port expressions are logic
        if statement is None and INSTANCE.match(text) and not text.startswith(("assign", "return", "if", "else", "case", "unique")):
            statement = "instance"
            instance_ports = not text.rstrip().endswith("#(")
            continue
        if statement == "instance":
            if re.match(r"^\)\s*\w+\s*\($", text):
                instance_ports = True
                continue
            if text.startswith(");"):
                statement = None
                continue
            port = re.match(r"^\.(\w+)\s*\((.*)\),?$", text)
            tie_off = re.fullmatch(r"\s*('[01]|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*", port.group(2)) if port else None
            if instance_ports and port and not tie_off:
                start = offset + text.index("(") + 1
                end = offset + len(text) - (2 if text.endswith("),") else 1)
                control = bool(CONTROL_NAME.search(port.group(1))) or bool(LOGICAL.search(port.group(2)))
                yield number, raw, control, [(start, end)], False
            continue

        # Reset branches load constants and are left out
        reset = RESET_IF.match(text)
        if reset:
            if text.endswith("begin"):
                reset_depth = depth_before
            elif text.endswith(")"):
                reset_next = True
            continue
        if in_reset:
            if statement is None and not text.endswith(";") and assignment_split(text) > 0:
                statement = "reset"
            continue
        if statement == "reset":
            if text.endswith(";"):
                statement = None
            continue

        regions = []
        control = statement_control
        condition = False
        rest = text
        rest_at = offset
        item = re.match(r"^(end\s+)?(else\s+)?(if|case|unique\s+case)\s*\(", rest)
        if item:
            open_at = rest.index("(", item.start(3))
            close_at = balanced_paren(rest, open_at)
            if close_at < 0:
                statement = "condition"
                statement_control = True
                regions.append((rest_at + open_at + 1, rest_at + len(rest)))
                yield number, raw, True, regions, False
                continue
            regions.append((rest_at + open_at + 1, rest_at + close_at))
            condition = item.group(3) == "if" and rest_at + close_at - (rest_at + open_at + 1) > 0
            control = True
            rest_at += close_at + 1
            rest = rest[close_at + 1:]
        else:
            label = re.match(r"^(else\s+)?[\w', ]+:(?!:)\s*", rest)
            if label and statement is None and "?" not in rest[:label.end()]:
                rest_at += label.end()
                rest = rest[label.end():]
        body = rest.strip()
        body_at = rest_at + len(rest) - len(rest.lstrip())
        if statement in ("assign", "condition"):
            regions.append((offset, offset + len(text)))
            if statement == "condition" and ")" in text:
                statement = None
            elif text.endswith(";"):
                statement = None
        elif body:
            if body.startswith("return "):
                regions.append((body_at + 7, body_at + len(body)))
            else:
                split = assignment_split(body.removeprefix("assign "))
                if split > 0:
                    shift = len(body) - len(body.removeprefix("assign "))
                    lhs = body[shift:shift + split]
                    regions.append((body_at + shift + split, body_at + len(body)))
                    rhs = body[shift + split:]
                    if UNUSED_NAME.match(lhs):
                        continue
                    name = lhs.split("[")[0].strip(" =<")
                    named = CONTROL_NAME.search(name) and not DATA_NAME.search(name)
                    control = control or bool(named) or (
                        bool(LOGICAL.search(rhs)) and not re.search(r" [-+*] ", rhs))
                    if not body.endswith(";"):
                        statement = "assign"
                        statement_control = control
        if statement is None:
            statement_control = False
        if regions:
            yield number, raw, control, regions, condition


def faults(raw, regions, condition):
    """Every fault the operator list allows on one line, in list order."""
    found = []
    for name, pattern, replacement in OPERATORS:
        if name == "invert":
            if condition:
                start, end = regions[0]
                found.append((name, start, end, "!(" + raw[start:end] + ")"))
            continue
        for start, end in regions:
            for match in re.finditer(pattern, raw[start:end]):
                new = replacement
                if name == "const":
                    new = str(int(match.group()) + 1)
                found.append((name, start + match.start(), start + match.end(), new))
    return found


def random_stream(draw):
    stream = tempfile.NamedTemporaryFile(delete=False)
    for block in range(1 << 15):
        stream.write(hashlib.sha256(f"gascoyne mutants draw {draw} block {block}".encode()).digest())
    stream.close()
    return stream.name


def shuffled(items, stream):
    """The items in the order shuf gives them with the fixed random stream."""
    text = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(["shuf", f"--random-source={stream}"], input=text, capture_output=True,
                            text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def main():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    taken = {(row["file"], row["old"].strip()) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    stream = random_stream(next_id)

    # Candidate lines by unit and class
    pools = {}
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        unit = path.parent.name
        relative = str(path.relative_to(ROOT))
        # A line must be unique in its file, so that it can be found again after lines move.
        texts = [line.strip() for line in path.read_text().splitlines()]
        for number, raw, control, regions, condition in scan(path):
            unique = texts.count(raw.strip()) == 1
            if unique and faults(raw, regions, condition) and (relative, raw.strip()) not in taken:
                key = (unit, "control" if control else "data")
                pools.setdefault(key, []).append((relative, number, raw, regions, condition))
    units = sorted({unit for unit, _ in pools} - {"common"})

    # Shares: one line of each class per unit, the rest of each half from every unit
    have = {}
    for row in rows:
        unit = pathlib.Path(row["file"]).parent.name
        have[(unit, row["class"])] = have.get((unit, row["class"]), 0) + 1
    drawn = []
    for kind in ("control", "data"):
        for unit in units:
            if have.get((unit, kind), 0) == 0:
                drawn += [(kind, line) for line in shuffled(pools.get((unit, kind), []), stream)[:1]]
        left = TOTAL // 2 - sum(count for (unit, k), count in have.items() if k == kind) \
            - sum(1 for k, _ in drawn if k == kind)
        chosen = {(line[0], line[1]) for _, line in drawn}
        pooled = [line for (unit, k), lines in sorted(pools.items()) if k == kind for line in lines
                  if (line[0], line[1]) not in chosen]
        drawn += [(kind, line) for line in shuffled(pooled, stream)[:max(left, 0)]]

    # One fault per line
    for kind, (relative, number, raw, regions, condition) in drawn:
        options = faults(raw, regions, condition)
        name, start, end, new = shuffled(options, stream)[0]
        mutated = raw[:start] + new + raw[end:]
        rows.append({"id": f"M{next_id:02d}", "file": relative, "line": str(number), "class": kind,
                     "old": raw.strip(), "new": mutated.strip(), "test": "", "outcome": "", "reason": ""})
        next_id += 1
    pathlib.Path(stream).unlink()

    header = "# Deliberate test bugs: one-line RTL faults that the named test must catch\n"
    TABLE.write_text(header + "\t".join(COLUMNS) + "\n" +
                     "".join("\t".join(row[c] for c in COLUMNS) + "\n" for row in rows))
    print(f"{len(drawn)} rows drawn, {len(rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
