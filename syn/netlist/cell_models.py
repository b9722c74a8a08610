#!/usr/bin/env python3
"""Verilog models of the ASAP7 cells from their Liberty functions."""

import argparse
import gzip
import re
import sys
from pathlib import Path

GROUP = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!'*&+|^()])")


class Unsupported(Exception):
    pass


def open_text(path):
    return gzip.open(path, "rt") if path.suffix == ".gz" else open(path)


def read_cells(path):
    """Return each cell's pins and its ff or latch group, read line by line."""
    cells = {}
    stack = []
    with open_text(path) as lines:
        for line in lines:
            group = GROUP.match(line)
            if group:
                kind, name = group.group(1), group.group(2).strip().strip('"')
                entry = {"kind": kind, "name": name, "attributes": {}}
                if kind == "cell":
                    cells[name] = {"pins": {}, "state": None, "statetable": False}
                    entry["cell"] = cells[name]
                elif stack and stack[-1]["kind"] == "cell":
                    cell = stack[-1]["cell"]
                    if kind == "pin":
                        cell["pins"][name] = entry["attributes"]
                    elif kind in ("ff", "latch"):
                        cell["state"] = (kind, [part.strip() for part in name.split(",")], entry["attributes"])
                    elif kind == "statetable":
                        cell["statetable"] = True
                stack.append(entry)
                if line.rstrip().endswith("}"):
                    stack.pop()
                continue
            if line.strip() == "}":
                if stack:
                    stack.pop()
                continue
            attribute = ATTRIBUTE.match(line)
            if attribute and stack:
                stack[-1]["attributes"].setdefault(attribute.group(1), attribute.group(2).strip())
    return cells


def translate(function):
    """Turn a Liberty Boolean function into a Verilog expression."""
    tokens = TOKEN.findall(function)
    if "".join(tokens) != re.sub(r"\s+", "", function):
        raise Unsupported(f"function not understood: {function}")
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    # Apply Liberty precedence, from ! and ' down to ^, AND and OR
    def primary():
        token = take()
        if token == "!":
            return f"~{primary()}"
        if token == "(":
            inner = disjunction()
            if take() != ")":
                raise Unsupported(f"unbalanced parentheses: {function}")
            value = f"({inner})"
        elif token in ("0", "1"):
            value = f"1'b{token}"
        elif re.fullmatch(r"[A-Za-z_]\w*", token):
            value = token
        else:
            raise Unsupported(f"unexpected {token!r} in {function}")
        while peek() == "'":
            take()
            value = f"~{value}"
        return value

    def exclusive():
        value = primary()
        while peek() == "^":
            take()
            value = f"{value} ^ {primary()}"
        return value

    def conjunction():
        value = exclusive()
        while peek() in ("*", "&") or (peek() is not None and peek() not in ("+", "|", ")")):
            if peek() in ("*", "&"):
                take()
            value = f"{value} & {exclusive()}"
        return value

    def disjunction():
        value = conjunction()
        while peek() in ("+", "|"):
            take()
            value = f"{value} | {conjunction()}"
        return value

    result = disjunction()
    if position != len(tokens):
        raise Unsupported(f"trailing tokens in {function}")
    return result


def edge(expression, function):
    """Return the event and the condition of a single-pin clock, clear or preset."""
    match = re.fullmatch(r"\s*(!?)\s*([A-Za-z_]\w*)\s*('?)\s*", expression)
    if not match:
        raise Unsupported(f"{function} {expression!r} is not a single pin")
    inverted = bool(match.group(1)) != bool(match.group(3))
    pin = match.group(2)
    return ("negedge" if inverted else "posedge") + f" {pin}", (f"!{pin}" if inverted else pin)


def preset_value(code, own, other):
    """Value of a state variable when clear and preset are both active."""
    values = {"L": "1'b0", "H": "1'b1", "N": own, "T": f"~{own}", "X": "1'b0"}
    if code not in values:
        raise Unsupported(f"clear_preset_var {code}")
    return values[code]


def model(name, cell):
    inputs = sorted(pin for pin, attributes in cell["pins"].items() if attributes.get("direction") == "input")
    outputs = sorted(pin for pin, attributes in cell["pins"].items() if attributes.get("direction") == "output")
    if cell["statetable"] and cell["state"] is None:
        raise Unsupported("statetable without ff or latch")
    if not outputs:
        raise Unsupported("no output pin")
    for pin in cell["pins"]:
        if cell["pins"][pin].get("direction") not in ("input", "output"):
            raise Unsupported(f"pin {pin} is {cell['pins'][pin].get('direction')}")
        if "three_state" in cell["pins"][pin]:
            raise Unsupported(f"pin {pin} is three-state")

    lines = [f"module {name} ("]
    ports = [f"  input {pin}" for pin in inputs] + [f"  output {pin}" for pin in outputs]
    lines.append(",\n".join(ports))
    lines.append(");")

    # Declare the state variables and their update
    if cell["state"] is not None:
        kind, (first, second), attributes = cell["state"]
        lines.append(f"  reg {first}, {second};")
        if kind == "ff":
            clock_event, _ = edge(attributes["clocked_on"], "clocked_on")
            data = translate(attributes["next_state"])
            events = [clock_event]
            branches = []
            clear = attributes.get("clear")
            preset = attributes.get("preset")
            if clear:
                clear_event, clear_condition = edge(clear, "clear")
                events.append(clear_event)
            if preset:
                preset_event, preset_condition = edge(preset, "preset")
                events.append(preset_event)
            # Give clear the priority and fold the values of clear and preset together into it
            if clear:
                value, complement = "1'b0", "1'b1"
                if preset:
                    both_first = preset_value(attributes.get("clear_preset_var1", "X"), first, second)
                    both_second = preset_value(attributes.get("clear_preset_var2", "X"), second, first)
                    value = value if both_first == value else f"{preset_condition} ? {both_first} : {value}"
                    if both_second != complement:
                        complement = f"{preset_condition} ? {both_second} : {complement}"
                branches.append((clear_condition, value, complement))
            if preset:
                branches.append((preset_condition, "1'b1", "1'b0"))
            lines.append(f"  always @({' or '.join(events)}) begin")
            keyword = "if"
            for condition, value, complement in branches:
                lines.append(f"    {keyword} ({condition}) begin")
                lines.append(f"      {first} <= {value};")
                lines.append(f"      {second} <= {complement};")
                lines.append("    end")
                keyword = "else if"
            indent = "    " if not branches else "      "
            if branches:
                lines.append("    else begin")
            lines.append(f"{indent}{first} <= {data};")
            lines.append(f"{indent}{second} <= ~({data});")
            if branches:
                lines.append("    end")
            lines.append("  end")
        else:
            if "clear" in attributes or "preset" in attributes:
                raise Unsupported("latch with clear or preset")
            enable = translate(attributes["enable"])
            data = translate(attributes["data_in"])
            lines.append("  always @* begin")
            lines.append(f"    if ({enable}) begin")
            lines.append(f"      {first} = {data};")
            lines.append(f"      {second} = ~({data});")
            lines.append("    end")
            lines.append("  end")

    # Drive the outputs from their functions
    for pin in outputs:
        function = cell["pins"][pin].get("function")
        if function is None:
            raise Unsupported(f"output {pin} has no function")
        lines.append(f"  assign {pin} = {translate(function)};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("libraries", type=Path, nargs="+")
    args = parser.parse_args()

    text = ["// Generated by syn/netlist/cell_models.py from the Liberty files below, do not edit"]
    text += [f"// {library.name}" for library in args.libraries]
    text.append("")
    written = skipped = 0
    for library in args.libraries:
        for name, cell in read_cells(library).items():
            try:
                text.append(model(name, cell))
                written += 1
            except (Unsupported, KeyError) as error:
                print(f"cell_models: {name} left out, {error}", flush=True)
                skipped += 1
        print(f"cell_models: read {library.name}", flush=True)
    # Keep the old file when nothing changed, so that the merged netlists stay current
    args.out.parent.mkdir(parents=True, exist_ok=True)
    if not args.out.exists() or args.out.read_text() != "\n".join(text):
        args.out.write_text("\n".join(text))
    print(f"cell_models: {written} cells written to {args.out}, {skipped} left out", flush=True)
    if written == 0:
        sys.exit(1)


if __name__ == "__main__":
    main()
