#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

# UNITS
# The test that runs each unit's lines. The tas folder's top module is built
# into the crossbar's unit testbench, not into the schedule's.
UNIT_TESTS = {
    "rx": "unit.rx",
    "buf": "unit.buf",
    "ord": "unit.ord",
    "xbar": "unit.xbar",
    "tas": "unit.tas",
    "tx": "top.random",
    "cfg": "top.routing",
    "top": "top.random",
    "ram": "unit.buf",
}
FILE_TESTS = {"rtl/tas/cps_tas.sv": "unit.xbar"}
EXCLUDED = re.compile(r"_checker\.sv$|_bind\.sv$|/fake\w+\.sv$")
COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "build", "result"]

DECLARATION = re.compile(
    r"^\s*(logic|input|output|inout|wire|reg|bit|int|integer|genvar|parameter|localparam|typedef|"
    r"import|export|module|endmodule|package|endpackage|function|endfunction|task|endtask|"
    r"interface|endinterface|modport|struct|enum|`|\)|\}|[\w:]+_[te]\s+\w+(\s*\[[^]]*\])*\s*[;,]$)"
)
PARAMETER = re.compile(r"^\s*\.[A-Z][A-Z0-9_]*\s*\(|.*\bbegin\s*:\s*g_")
LOOP = re.compile(r"^\s*(for|foreach|repeat)\b")
SIMULATION_ONLY = re.compile(r"\$(error|fatal|display|warning|info)|\b(assert|assume|cover)\b")
CONTROL_NAME = re.compile(
    r"valid|ready|state|req|gnt|grant|ack|enable|\ben\b|_en\b|busy|full|empty|count|credit|"
    r"ptr|head|tail|rst|err|abort|kill|flush|held|take|push|pop|retire|stall|hold|mark|rewind|"
    r"up\b|down\b|pending|open|done|start|last|first|sel\b|match|hit|drop|wait|block|turn"
)
IDENT = r"!?[A-Za-z_][\w.]*(\[[^\]\[]*\])*"


# OPERATORS
def invert_condition(text, context):
    match = re.search(r"\b(if|while)\s*\(", text)
    if not match:
        return None
    start = match.end()
    depth = 1
    for pos in range(start, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return text[:start] + "!(" + text[start:pos] + ")" + text[pos:]
    return None


def swap_first(pattern, swaps):
    def operator(text, context):
        match = re.search(pattern, text)
        if not match:
            return None
        return text[: match.start(1)] + swaps[match.group(1)] + text[match.end(1) :]

    return operator


def nonblocking_end(text):
    # Position after the assignment's own <=, so comparisons after it count
    match = re.match(r"^\s*[\w.]+(\[[^\]]*\])*(\.\w+)*\s*<=", text)
    return match.end() if match else 0


def swap_relational(text, context):
    skip = nonblocking_end(text)
    swaps = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for match in re.finditer(r" (<=|>=|<|>) ", text[skip:]):
        begin = skip + match.start(1)
        return text[:begin] + swaps[match.group(1)] + text[skip + match.end(1) :]
    return None


def change_constant(text, context):
    skip = max(nonblocking_end(text), text.find(" = ") + 1 if " = " in text else 0)
    body = text[skip:]
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)|'([01])\b|(?<![\w'\[:$])(\d+)(?![\w'\]:])", body):
        begin = skip + match.start()
        end = skip + match.end()
        if match.group(1):
            radix = {"b": 2, "d": 10, "h": 16}[match.group(2)]
            width = int(match.group(1))
            value = int(match.group(3).replace("_", ""), radix)
            value = value + 1 if value + 1 < 2**width else value - 1
            digits = {2: format(value, "b"), 10: str(value), 16: format(value, "x")}[radix]
            return text[:begin] + f"{width}'{match.group(2)}{digits}" + text[end:]
        if match.group(4):
            return text[:begin] + ("'1" if match.group(4) == "0" else "'0") + text[end:]
        value = int(match.group(5))
        return text[:begin] + str(value + 1) + text[end:]
    return None


def drop_term(text, context):
    match = re.search(rf"\s*(&&|\|\|)\s*{IDENT}(?=\s*[);]|\s*(&&|\|\|))", text)
    if match:
        return text[: match.start()] + text[match.end() :]
    return None


def drop_reset(text, context):
    if not context["in_reset"] or not re.match(r"^\s*[\w.]+(\[[^\]]*\])*\s*<=\s*[^;]+;\s*$", text):
        return None
    if not re.search(r"(\bbegin|;)\s*$", context["previous"]):
        return None
    return ""


def stuck_zero(text, context):
    match = re.match(rf"^(\s*(assign\s+)?[\w.]+(\[[^\]]*\])*\s*(<=|=)\s*)({IDENT});\s*$", text)
    if not match or match.group(5) == "'0" or re.fullmatch(r"[A-Z][A-Z0-9_]*", match.group(5)):
        return None
    return match.group(1) + "'0;"


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_equality": swap_first(r"(==|!=)", {"==": "!=", "!=": "=="}),
    "swap_logical": swap_first(r"(&&|\|\|)", {"&&": "||", "||": "&&"}),
    "swap_bitwise": swap_first(r"[\w)\]] (&|\|) [\w(!~']", {"&": "|", "|": "&"}),
    "swap_relational": swap_relational,
    "swap_arithmetic": swap_first(r"[\w)\]] ([+-]) [\w(']", {"+": "-", "-": "+"}),
    "change_constant": change_constant,
    "drop_term": drop_term,
    "drop_reset": drop_reset,
    "stuck_zero": stuck_zero,
}


# CANDIDATE LINES
def logic_lines(path):
    in_block_comment = False
    depth = 0
    reset_depth = None
    previous = ""
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.rstrip()
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if text.lstrip().startswith("/*"):
            in_block_comment = "*/" not in text
            continue
        code = re.sub(r"//.*", "", text).rstrip()
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        depth -= closes
        if reset_depth is not None and depth <= reset_depth:
            reset_depth = None
        context = {"in_reset": reset_depth is not None, "previous": previous}
        reset_branch = re.search(r"\bif\s*\(\s*!rst_n\s*\)", code)
        if reset_branch and opens:
            reset_depth = depth
        depth += opens
        skipped = DECLARATION.match(code) or SIMULATION_ONLY.search(code) or LOOP.match(code) or PARAMETER.match(code)
        if code.strip() and not (skipped or reset_branch):
            yield number, text, code, context
        if code.strip():
            previous = code


def is_control(text):
    parts = re.split(r"<=|=", text, maxsplit=1)
    lhs = parts[0]
    flag = len(parts) == 2 and re.match(r"\s*1'b[01];", parts[1])
    return bool(re.search(r"\b(if|case|while)\b|\?|==|!=|&&|\|\||!", text) or CONTROL_NAME.search(lhs) or flag)


def candidates(root):
    rows = []
    for unit in UNIT_TESTS:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            relative = path.relative_to(root).as_posix()
            if EXCLUDED.search(relative):
                continue
            for number, text, code, context in logic_lines(path):
                applicable = [name for name, op in OPERATORS.items() if op(code, context) is not None]
                if applicable:
                    kind = "control" if is_control(code) else "data"
                    rows.append((unit, kind, relative, number, text, code, context, applicable))
    return rows


# DRAW
def random_source(seed, folder):
    # A fixed stream for shuf, so that a draw can be repeated exactly
    path = Path(folder) / f"source_{hashlib.sha256(seed.encode()).hexdigest()[:12]}"
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}/{block}".encode()).digest())
    return path


def shuffle(items, seed, folder):
    text = "".join(f"{index}\n" for index in range(len(items)))
    order = subprocess.run(
        ["shuf", f"--random-source={random_source(seed, folder)}"],
        input=text, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [items[int(index)] for index in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--draw", type=int, required=True, help="number of this draw")
    parser.add_argument("--count", type=int, default=30)
    args = parser.parse_args()
    root = Path(__file__).resolve().parents[2]
    table = root / args.table

    existing = []
    if table.exists():
        existing = [line.split("\t") for line in table.read_text().splitlines()[1:] if line]
    taken = {(row[3], row[4]) for row in existing}
    prefix = f"D{args.draw}_"
    if any(row[0].startswith(prefix) for row in existing):
        sys.exit(f"draw {args.draw} is already in the table")

    pool = [c for c in candidates(root) if (c[2], str(c[3])) not in taken]
    per_kind = args.count // 2
    new_rows = []
    with tempfile.TemporaryDirectory() as folder:
        for kind in ("control", "data"):
            # Units take turns, in a drawn order, each taking its next drawn line
            drawn = shuffle([c for c in pool if c[1] == kind], f"caracas-psw/{args.draw}/{kind}", folder)
            queues = {unit: [c for c in drawn if c[0] == unit] for unit in UNIT_TESTS}
            turns = shuffle(list(UNIT_TESTS), f"caracas-psw/{args.draw}/{kind}/units", folder)
            chosen = []
            while len(chosen) < per_kind and any(queues.values()):
                for unit in turns:
                    if queues[unit] and len(chosen) < per_kind:
                        chosen.append(queues[unit].pop(0))
            for unit, _, relative, number, text, code, context, applicable in chosen:
                row_id = f"{prefix}{len(new_rows) + 1:02d}"
                operator = shuffle(applicable, f"caracas-psw/{args.draw}/{row_id}", folder)[0]
                new = OPERATORS[operator](code, context) + text[len(code):]
                test = FILE_TESTS.get(relative, UNIT_TESTS[unit])
                new_rows.append([row_id, unit, kind, relative, str(number), operator,
                                 text.strip(), new.strip(), test, "small", "not run"])

    lines = [] if existing else ["\t".join(COLUMNS)]
    lines += ["\t".join(row) for row in new_rows]
    with open(table, "a") as handle:
        handle.write("".join(line + "\n" for line in lines))
    for row in new_rows:
        print("  ".join(row))


if __name__ == "__main__":
    main()
