"""Parse sdf_regs.h into Python values and functions."""

import itertools
import re
from dataclasses import dataclass
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "sdf_regs.h"

# Basis terms of the default build (CFG.max_basis)
MAX_BASIS = 24

INDEX_RANGES = {"c": range(4), "d": range(4), "g": range(2), "s": range(2), "j": range(12), "k": range(32),
                "t": range(MAX_BASIS)}

# Memory windows, which hold no registers
WINDOWS = ("SDF_LUT_", "SDF_COEF_", "SDF_CAP_WINDOW_", "SDF_CAR_PULSE")

DEFINE = re.compile(r"^#define\s+(\w+)(\(([^)]*)\))?\s+(.*?)\s*(/\*\s*(\w+)\s*\*/)?\s*$")


def _to_python(body):
    body = re.sub(r"/\*.*?\*/", "", body).strip()
    body = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)[uU]\b", r"\1", body)
    return body.replace("/", "//")


class Header:
    """Macros of the header: values, functions of their arguments, and access types."""

    def __init__(self, path=HEADER):
        self.namespace = {}
        self.access = {}
        self.sources = {}
        for line in Path(path).read_text().splitlines():
            match = DEFINE.match(line)
            if not match or match.group(1) == "SDF_REGS_H":
                continue
            name, _, args, body, _, access = match.groups()
            self.sources[name] = (args, _to_python(body))
            if access:
                self.access[name] = access
        for name, (args, body) in self.sources.items():
            if args is None:
                self.namespace[name] = eval(body, {}, self.namespace)
            else:
                self.namespace[name] = eval(f"lambda {args}: {body}", self.namespace)

    def __getattr__(self, name):
        try:
            return self.namespace[name]
        except KeyError as exc:
            raise AttributeError(name) from exc

    def has(self, name):
        return name in self.namespace

    def fields(self, register):
        """Field masks of a register, by field name, leaving out those of longer register names."""
        longer = [name for name in self.access if name != register and name.startswith(register + "_")]
        masks = {}
        for name, value in self.namespace.items():
            if name.startswith(register + "_") and name.endswith("_MASK"):
                if any(name.startswith(other + "_") for other in longer):
                    continue
                field = name[len(register) + 1:-len("_MASK")]
                if register + "_" + field + "_SHIFT" in self.namespace:
                    masks[field] = value
        return masks


@dataclass
class Register:
    label: str
    scope: str
    branch: int
    carrier: int
    offset: int
    access: str
    reset: int
    writable: int

    def address(self, header, group=0):
        if self.scope == "branch":
            return header.SDF_BRANCH_BASE(self.branch) + self.offset
        if self.scope == "engine":
            return header.SDF_ENG_BASE + self.offset
        if self.scope == "engine_branch":
            return header.SDF_ENG_BRANCH_BASE(self.branch) + self.offset
        if self.scope == "carrier":
            return header.SDF_CARRIER_BASE(group, self.branch, self.carrier) + self.offset
        return header.SDF_GLOBAL_BASE + self.offset


def register_instances(header, branches):
    """Every register instance that the header describes, memory windows left out."""
    found = []
    for name, access in header.access.items():
        if name.startswith(WINDOWS):
            continue
        args = header.sources[name][0]
        params = [arg.strip() for arg in args.split(",")] if args else []
        for values in itertools.product(*(INDEX_RANGES[param] for param in params)):
            offset = header.namespace[name](*values) if params else header.namespace[name]
            reset = None
            if header.has(name + "_RESET"):
                reset = header.namespace[name + "_RESET"]
                if callable(reset):
                    reset = reset(*values)
            elif access == "WC":
                reset = header.SDF_CNT_RESET
            fields = header.fields("SDF_CNT" if access == "WC" else name)
            if name in ("SDF_BR_EVT_FLAG", "SDF_BR_EVT_ENABLE", "SDF_BR_EVT_PENDING"):
                fields = {"ALL": header.SDF_EVT_ALL_MASK}
            writable = 0
            for mask in fields.values():
                writable |= mask

            # Take a per-instance writable mask where the header gives one
            if header.has(name + "_WRITABLE"):
                writable = header.namespace[name + "_WRITABLE"]
                if callable(writable):
                    writable = writable(*values)
            label = name + (str(values) if params else "")
            if name.startswith("SDF_BR_") or name.startswith("SDF_ENG_BR_"):
                scope = "branch" if name.startswith("SDF_BR_") else "engine_branch"
                for branch in range(branches):
                    found.append(Register(f"{label} branch {branch}", scope, branch, 0, offset,
                                          access, reset, writable))
            elif name.startswith("SDF_ENG_"):
                found.append(Register(label, "engine", 0, 0, offset, access, reset, writable))
            elif name.startswith("SDF_CAR_"):
                for branch, carrier in itertools.product(range(branches), range(4)):
                    found.append(Register(f"{label} branch {branch} carrier {carrier}", "carrier",
                                          branch, carrier, offset, access, reset, writable))
            else:
                found.append(Register(label, "global", 0, 0, offset, access, reset, writable))
    return found
