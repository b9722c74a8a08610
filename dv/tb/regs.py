"""Register map read from the C register header"""

import re
from pathlib import Path

from .apb import ApbError

HEADER = Path(__file__).resolve().parents[2] / "sw" / "sdf_regs.h"

_DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?\s*(.*)$")
_INT_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
_CAST = re.compile(r"\(\s*(?:unsigned|signed|int|long|uint\d+_t|int\d+_t|size_t)(?:\s+\w+)*\s*\)")


class RegMap:
    """Object-like and function-like macros of the header, evaluated on demand."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        if not self.path.exists():
            raise FileNotFoundError(f"register header {self.path} is missing")
        self.macros = {}
        self.values = {}
        self._parse(self.path.read_text())

    def _parse(self, text):
        # Join continued lines and drop comments
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = re.sub(r"\\\n", " ", text)
        for line in text.splitlines():
            line = line.split("//")[0]
            match = _DEFINE.match(line)
            if not match:
                continue
            name, has_args, args, body = match.groups()
            body = body.strip()
            if not body:
                continue
            params = [a.strip() for a in args.split(",") if a.strip()] if has_args else None
            self.macros[name] = (params, body)

    def names(self, prefix=""):
        return sorted(n for n in self.macros if n.startswith(prefix))

    def __contains__(self, name):
        return name in self.macros

    def _expand(self, text, depth=0):
        if depth > 32:
            raise ValueError(f"macro expansion too deep: {text}")
        out = []
        pos = 0
        for match in re.finditer(r"[A-Za-z_]\w*", text):
            if match.start() < pos:
                continue
            name = match.group(0)
            out.append(text[pos:match.start()])
            pos = match.end()
            if name not in self.macros:
                out.append(name)
                continue
            params, body = self.macros[name]
            if params is None:
                out.append("(" + self._expand(body, depth + 1) + ")")
                continue

            # Collect the argument list of a function-like macro
            rest = text[pos:]
            start = rest.find("(")
            level = 0
            args = []
            current = ""
            for index, char in enumerate(rest[start:]):
                if char == "(":
                    level += 1
                    if level == 1:
                        continue
                elif char == ")":
                    level -= 1
                    if level == 0:
                        args.append(current)
                        pos += start + index + 1
                        break
                elif char == "," and level == 1:
                    args.append(current)
                    current = ""
                    continue
                current += char
            args = [self._expand(a, depth + 1) for a in args if a.strip() or params]
            substituted = body
            for param, arg in zip(params, args):
                substituted = re.sub(rf"\b{param}\b", f"({arg})", substituted)
            out.append("(" + self._expand(substituted, depth + 1) + ")")
        out.append(text[pos:])
        return "".join(out)

    def value(self, name, *args):
        """Value of a macro, with arguments for a function-like one."""
        if name not in self.macros:
            raise KeyError(f"{name} is not defined in {self.path.name}")
        params, _ = self.macros[name]
        call = name if params is None else f"{name}({', '.join(str(a) for a in args)})"

        # Keep each evaluated call, because the capture readback asks for thousands of addresses
        if call in self.values:
            return self.values[call]
        expression = self._expand(call)
        expression = _INT_SUFFIX.sub(r"\1", expression)
        expression = _CAST.sub("", expression)
        expression = expression.replace("&&", " and ").replace("||", " or ")
        expression = re.sub(r"!(?!=)", " not ", expression)
        expression = re.sub(r"(?<!/)/(?!/)", "//", expression)
        self.values[call] = int(eval(expression, {"__builtins__": {}}, {}))
        return self.values[call]

    def field(self, name):
        """(shift, width) of a field from NAME_SHIFT and NAME_MASK or NAME_WIDTH."""
        shift = self.value(f"{name}_SHIFT") if f"{name}_SHIFT" in self else 0
        if f"{name}_WIDTH" in self:
            return shift, self.value(f"{name}_WIDTH")
        mask = self.value(f"{name}_MASK")
        if mask >> shift and (mask & ((1 << shift) - 1)) == 0:
            mask >>= shift
        return shift, mask.bit_length()


class Registers:
    """Register access by name over an APB master.

    Names may omit the SDF_ prefix. The group of each carrier is tracked from
    the BR_GROUP writes made through this object, so carrier accesses go to the
    operator window of its group unless a group is given.
    """

    def __init__(self, apb, regmap=None, num_branches=4):
        self.apb = apb
        self.map = regmap if regmap is not None else RegMap()
        self.groups = [0] * num_branches

    def _name(self, name):
        return name if name.startswith("SDF_") else "SDF_" + name

    def const(self, name, *args):
        return self.map.value(self._name(name), *args)

    def mask(self, field):
        return self.const(field + "_MASK")

    def shift(self, field):
        return self.const(field + "_SHIFT")

    def pack(self, register, **fields):
        """Word with each named field of register placed by its shift and mask."""
        word = 0
        for field, value in fields.items():
            shift = self.shift(f"{register}_{field}")
            mask = self.mask(f"{register}_{field}")
            word |= (int(value) << shift) & mask
        return word

    def global_address(self, name, *args):
        return self.const("GLOBAL_BASE") + self.const(name, *args)

    def branch_address(self, branch, name, *args):
        return self.const("BRANCH_BASE", branch) + self.const(name, *args)

    def carrier_address(self, branch, carrier, name, *args, group=None):
        if group is None:
            group = (self.groups[branch] >> carrier) & 1
        return self.const("CARRIER_BASE", group, branch, carrier) + self.const(name, *args)

    def engine_address(self, name, *args):
        return self.const("ENG_BASE") + self.const(name, *args)

    def engine_branch_address(self, branch, name, *args):
        return self.const("ENG_BRANCH_BASE", branch) + self.const(name, *args)

    def coef_address(self, branch, term, part, previous=False):
        half = self.const("COEF_PREVIOUS") if previous else self.const("COEF_CURRENT")
        return self.const("COEF_BASE", branch) + half + self.const("COEF_OFFSET", term, part)

    def capture_address(self, word):
        return self.const("CAP_WINDOW_BASE") + self.const("CAP_WINDOW_OFFSET", word)

    def lut_address(self, branch, term, entry, part, active=False):
        view = self.const("LUT_ACTIVE") if active else self.const("LUT_SHADOW")
        return self.const("LUT_BASE", branch) + view + self.const("LUT_OFFSET", term, entry, part)

    async def _write(self, address, data, label, check, strobe=0xF):
        error = await self.apb.write(address, int(data) & 0xFFFFFFFF, strobe=strobe)
        if check and error:
            raise ApbError(f"PSLVERR on write of {label} at 0x{address:x}")
        return error

    async def _read(self, address, label, check):
        data, error = await self.apb.read(address)
        if check and error:
            raise ApbError(f"PSLVERR on read of {label} at 0x{address:x}")
        return (data, error) if not check else data

    async def write_global(self, name, data, *args, check=True):
        return await self._write(self.global_address(name, *args), data, name, check)

    async def read_global(self, name, *args, check=True):
        return await self._read(self.global_address(name, *args), name, check)

    async def write_branch(self, branch, name, data, *args, check=True, strobe=0xF):
        if self._name(name) == "SDF_BR_GROUP":
            self.groups[branch] = int(data) & 0xF
        return await self._write(self.branch_address(branch, name, *args), data,
                                 f"{name}{args} of branch {branch}", check, strobe)

    async def read_branch(self, branch, name, *args, check=True):
        return await self._read(self.branch_address(branch, name, *args),
                                f"{name}{args} of branch {branch}", check)

    async def write_carrier(self, branch, carrier, name, data, *args, group=None, check=True):
        address = self.carrier_address(branch, carrier, name, *args, group=group)
        return await self._write(address, data, f"{name}{args} of carrier {branch}.{carrier}", check)

    async def read_carrier(self, branch, carrier, name, *args, group=None, check=True):
        address = self.carrier_address(branch, carrier, name, *args, group=group)
        return await self._read(address, f"{name}{args} of carrier {branch}.{carrier}", check)

    async def write_lut(self, branch, term, entry, part, value, check=True):
        address = self.lut_address(branch, term, entry, part)
        return await self._write(address, int(value) & 0x3FFFF,
                                 f"LUT {term}.{entry}.{part} of branch {branch}", check)

    async def read_lut(self, branch, term, entry, part, active=False, check=True):
        address = self.lut_address(branch, term, entry, part, active)
        result = await self._read(address, f"LUT {term}.{entry}.{part} of branch {branch}", check)
        return result

    async def write_engine(self, name, data, *args, check=True):
        return await self._write(self.engine_address(name, *args), data, name, check)

    async def read_engine(self, name, *args, check=True):
        return await self._read(self.engine_address(name, *args), name, check)

    async def write_engine_branch(self, branch, name, data, *args, check=True):
        return await self._write(self.engine_branch_address(branch, name, *args), data,
                                 f"{name}{args} of branch {branch}", check)

    async def read_engine_branch(self, branch, name, *args, check=True):
        return await self._read(self.engine_branch_address(branch, name, *args),
                                f"{name}{args} of branch {branch}", check)

    async def write_coef(self, branch, term, part, bits, check=True):
        """Write the FP32 bits of one part of a current coefficient."""
        return await self._write(self.coef_address(branch, term, part), bits,
                                 f"coefficient {term}.{part} of branch {branch}", check)

    async def read_coef(self, branch, term, part, previous=False, check=True):
        return await self._read(self.coef_address(branch, term, part, previous),
                                f"coefficient {term}.{part} of branch {branch}", check)

    async def read_capture(self, buffer, stream, sample, check=True):
        """Read one {Q, I} sample of a held capture buffer, moving ENG_CAP_PAGE first."""
        words = self.const("CAP_WINDOW_WORDS")
        page = self.pack("ENG_CAP_PAGE", BUFFER=buffer, STREAM=stream, PAGE=sample // words)
        await self.write_engine("ENG_CAP_PAGE", page)
        return await self._read(self.capture_address(sample % words),
                                f"capture sample {sample} of buffer {buffer} stream {stream}", check)

    async def write_pulse(self, branch, carrier, index, value, group=None, check=True):
        return await self.write_carrier(branch, carrier, "CAR_PULSE", int(value) & 0xFFFF,
                                        index, group=group, check=check)
