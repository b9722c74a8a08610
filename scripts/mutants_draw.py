#!/usr/bin/env python3
"""Draw mutant rows for one unit and add them to the mutant table."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

SKIP_START = re.compile(
    r"^((module|endmodule|input|output|inout|parameter|localparam|typedef|import|package|"
    r"endpackage|logic|wire|reg|bit|int|integer|genvar|function|endfunction|task|endtask|"
    r"begin|end|endcase|endgenerate|generate|always_ff|always_comb|always_latch|initial|"
    r"assert|assume|cover|default)\b|else\s+(begin\b|\$)|[$`.)]|for\s*\(\s*genvar\b)")
DECLARATION = re.compile(r"^[A-Za-z_]\w*(::\w+)?\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[;,]")
ASSIGNMENT_LHS = re.compile(
    r"^((assign\s+)?(?!(if|else|for|case|unique|priority|while|return)\b)[A-Za-z_{][^=<>!;?(]*?\s(<=|=)\s)")
CONTROL_WORDS = re.compile(
    r"\b\w*(state|valid|ready|busy|count|enable|clear|start|done|grant|request|req|ack|full|"
    r"empty|pointer|ptr|select|sel|swap|trip|pending|owner|free|flag|bank|bypass|error|"
    r"strobe|timer|timeout|hold|active|stall|wait|last|first|write|read|reset)\w*\b")
CONDITION = re.compile(r"^(if|else\s+if|case|unique\s+case|priority\s+case)\b|\?")
RESET_NAMES = r"(clear|\w+_clear|soft_reset|flush)"

COMPARE = {"==": "!=", "!=": "==", "<": ">=", ">=": "<", ">": "<=", "<=": ">"}


def read_filelist(name):
    """Expand a .f list (paths relative to the repository root)."""
    sources = []
    for line in (ROOT / name).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith(("//", "#")):
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        else:
            sources.append(line)
    return sources


def split_code(text):
    """Return the code part of a line and its trailing comment."""
    index = text.find("//")
    if index < 0:
        return text, ""
    return text[:index], text[index:]


def label_end(code):
    """Return the index just past a case item label, or 0 if the line has none."""
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char in "?;=<>" and depth == 0:
            return 0
        elif char == ":" and depth == 0:
            if code[index:index + 2] == "::" or code[index - 1:index] == ":":
                continue
            return index + 1 if code[index + 1:index + 2] == " " else 0
    return 0


def expression_span(code):
    """Return the start of the part of a statement that operators may change."""
    start = label_end(code)
    rest = code[start:]
    match = ASSIGNMENT_LHS.match(rest.lstrip())
    offset = start + len(rest) - len(rest.lstrip())
    return offset + (match.end() if match else 0)


def bracket_depth(code, index):
    return code.count("[", 0, index) - code.count("]", 0, index)


def substitute(code, start, pattern, replace, rng, outside_brackets=False):
    """Apply replace() to one match of pattern at or after start, picked by rng."""
    matches = [match for match in re.finditer(pattern, code) if match.start() >= start]
    if outside_brackets:
        matches = [match for match in matches if bracket_depth(code, match.start()) == 0]
    if not matches:
        return None
    match = rng.choice(matches)
    new = replace(match)
    if new is None or new == match.group(0):
        return None
    return code[:match.start()] + new + code[match.end():]


def bump_literal(match):
    """Add one to a sized literal, wrapping at its width."""
    width, signed, base, digits = match.groups()
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base.lower()]
    digits_clean = digits.replace("_", "")
    if re.search(r"[xXzZ?]", digits_clean):
        return None
    value = (int(digits_clean, radix) + 1) % (1 << int(width))
    text = {10: str(value), 16: format(value, "x"), 2: format(value, "b"), 8: format(value, "o")}
    return f"{width}'{signed}{base}{text[radix]}"


def op_compare(code, start, rng):
    return substitute(code, start, r"(?<=\s)(==|!=|<=|>=|<|>)(?=\s)",
                      lambda match: COMPARE[match.group(1)], rng)


def op_invert(code, start, rng):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[match.end():index]
            return code[:match.end()] + "!(" + inner + ")" + code[index:]
    return None


def op_constant(code, start, rng):
    sized = r"(\d+)'([sS]?)([dDhHbBoO])([0-9a-fA-F_xXzZ?]+)"
    unsized = r"(?<![\w'$])\d+(?![\w'.])"
    fill = r"(?<![\w\d])'([01])\b"
    choices = []
    for pattern, replace in (
            (sized, bump_literal),
            (unsized, lambda match: str(int(match.group(0)) + 1)),
            (fill, lambda match: "'" + ("1" if match.group(1) == "0" else "0"))):
        new = substitute(code, start, pattern, replace, rng, outside_brackets=True)
        if new is not None:
            choices.append(new)
    return rng.choice(choices) if choices else None


def op_plus_minus(code, start, rng):
    return substitute(code, start, r"(?<=\s)[+-](?=\s)|(?<=[\s(=:?])-(?=[A-Za-z_(])",
                      lambda match: "-" if match.group(0) == "+" else "+", rng)


def op_reset_term(code, start, rng):
    patterns = [
        (rf"\b{RESET_NAMES}\s*\|\|\s*", ""),
        (rf"\s*\|\|\s*!?{RESET_NAMES}\b", ""),
        (rf"\s*&&\s*!{RESET_NAMES}\b", ""),
        (rf"!{RESET_NAMES}\s*&&\s*", ""),
        (rf"(?<=if \(){RESET_NAMES}(?=\))", "1'b0"),
    ]
    choices = []
    for pattern, replacement in patterns:
        new = substitute(code, start, pattern, lambda match, text=replacement: text, rng)
        if new is not None:
            choices.append(new)
    return rng.choice(choices) if choices else None


def op_swap_operands(code, start, rng):
    simple = r"[\w.'\[\]]+"
    patterns = [
        (rf"\?\s*({simple})\s*:\s*({simple})(?=\s*[;)])", lambda m: f"? {m.group(2)} : {m.group(1)}"),
        (rf"(?<![\w.\]])({simple})\s-\s({simple})(?![\w\[(])", lambda m: f"{m.group(2)} - {m.group(1)}"),
        (rf"\{{({simple}),\s*({simple})\}}", lambda m: f"{{{m.group(2)}, {m.group(1)}}}"),
    ]
    choices = []
    for pattern, replace in patterns:
        new = substitute(code, start, pattern, replace, rng)
        if new is not None:
            choices.append(new)
    return rng.choice(choices) if choices else None


def op_logic(code, start, rng):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return substitute(code, start, r"(?<=\s)(&&|\|\||&|\|)(?=\s)",
                      lambda match: swap[match.group(1)], rng)


def op_negation(code, start, rng):
    return substitute(code, start, r"[!~](?=[\w(])", lambda match: "", rng)


# Operators tried first on each class of line; the rest are the fallback
PREFERRED = {
    "control": ["compare", "invert", "reset-term", "logic", "negation"],
    "datapath": ["plus-minus", "swap-operands", "logic", "negation"],
}

OPERATORS = {
    "compare": op_compare,
    "invert": op_invert,
    "constant": op_constant,
    "plus-minus": op_plus_minus,
    "reset-term": op_reset_term,
    "swap-operands": op_swap_operands,
    "logic": op_logic,
    "negation": op_negation,
}


def block_change(code):
    """Return how far a line opens (begin) or closes (end) blocks."""
    return len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))


def candidates(path):
    """Yield (line number, text, class) for every statement line a fault can go on."""
    depth_excluded = 0
    reset_depth = 0
    lines = (ROOT / path).read_text().splitlines()
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if re.match(r"`ifn?def\s+SYNTHESIS|`ifndef\s+VERILATOR", stripped) or \
                (depth_excluded and stripped.startswith(("`ifdef", "`ifndef"))):
            depth_excluded += 1
            continue
        if depth_excluded:
            if stripped.startswith("`endif"):
                depth_excluded -= 1
            continue
        code, _ = split_code(text)

        # Skip the asynchronous reset branches, which only load reset values
        if reset_depth:
            reset_depth += block_change(code)
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", code):
            reset_depth = block_change(code)
            continue

        statement = re.sub(r"^end\s+(?=else\b)", "", code.strip())
        if not statement or SKIP_START.match(statement) or DECLARATION.match(statement):
            continue
        if "#(" in statement or "\t" in text or re.search(r"\brst_n\b", statement):
            continue
        kind = "control" if CONDITION.search(statement) or CONTROL_WORDS.search(statement) else "datapath"
        yield number, text, kind


def applicable(text, rng):
    """Return {operator: new line} for every operator that changes the line."""
    code, comment = split_code(text)
    start = expression_span(code)
    result = {}
    for name, operator in OPERATORS.items():
        new = operator(code, start, rng)
        if new is not None and new != code:
            result[name] = new + comment
    return result


def shuffle(items, count, seed):
    """Draw count items with GNU shuf, seeded through its random source."""
    if count <= 0 or not items:
        return []
    command = f"shuf -n {count} --random-source=<(yes {seed})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def read_table(path):
    header = []
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            header.append(line)
        elif line.split("\t")[0] == "id":
            header.append(line)
        else:
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="unit file list rtl/<unit>.f")
    parser.add_argument("--count", type=int, required=True, help="rows to draw")
    parser.add_argument("--control", type=int, help="rows in control logic (default half, rounded up)")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--test", required=True, help="pytest path or node id that must catch the rows")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--dry-run", action="store_true", help="print the rows without writing")
    args = parser.parse_args()

    table = ROOT / args.table
    if not table.exists():
        sys.exit(f"mutants_draw: {args.table} not found")
    if not (ROOT / args.test.split("::")[0]).exists():
        sys.exit(f"mutants_draw: test {args.test} not found")
    header, rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}

    # Collect candidate lines of the unit
    files = [name for name in read_filelist(f"rtl/{args.unit}.f") if not name.endswith("_pkg.sv")]
    print(f"mutants_draw: unit {args.unit}, files {' '.join(files)}", flush=True)
    pool = {"control": [], "datapath": []}
    for path in files:
        for number, text, kind in candidates(path):
            rng = random.Random(f"{args.seed}:{path}:{number}")
            if (path, text.strip()) in taken or not applicable(text, rng):
                continue
            pool[kind].append(f"{path}:{number}")
    print(f"mutants_draw: {len(pool['control'])} control and {len(pool['datapath'])} datapath lines",
          flush=True)

    # Draw each class with shuf
    control = args.control if args.control is not None else (args.count + 1) // 2
    wanted = {"control": control, "datapath": args.count - control}
    drawn = []
    for kind, count in wanted.items():
        picked = shuffle(pool[kind], count, args.seed)
        if len(picked) < count:
            print(f"mutants_draw: only {len(picked)} {kind} lines for {count} rows", flush=True)
        drawn += [(kind, item) for item in picked]

    # Pick one operator per line
    next_id = 1 + max([int(row["id"].lstrip("m")) for row in rows] or [0])
    new_rows = []
    for kind, item in drawn:
        path, number = item.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        rng = random.Random(f"{args.seed}:{path}:{number}")
        choices = applicable(text, rng)
        preferred = [name for name in PREFERRED[kind] if name in choices]
        operator = rng.choice(preferred or sorted(choices))
        row = {
            "id": f"m{next_id:03d}", "unit": args.unit, "file": path, "line": number,
            "class": kind, "operator": operator, "old": text.strip(),
            "new": choices[operator].strip(), "test": args.test,
        }
        next_id += 1
        new_rows.append(row)
        print(f"mutants_draw: {row['id']} {path}:{number} {kind} {operator}: "
              f"{row['old']}  ->  {row['new']}", flush=True)

    if args.dry_run:
        print(f"mutants_draw: dry run, {len(new_rows)} rows not written", flush=True)
        return
    with table.open("a") as handle:
        for row in new_rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    print(f"mutants_draw: added {len(new_rows)} rows to {args.table}", flush=True)


if __name__ == "__main__":
    main()
