import re
from pathlib import Path

from .pkg import REPO

HEADER = REPO / "sw" / "include" / "gsk_regs.h"


def _clean(expr):
    expr = re.sub(r"/\*.*?\*/", "", expr)
    expr = re.sub(r"//.*", "", expr)
    expr = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)[uUlL]+\b", r"\1", expr)
    expr = re.sub(r"\(\s*(?:u?int\d+_t|unsigned(?:\s+int)?|int)\s*\)", "", expr)
    return expr.strip()


class RegisterHeader:
    """Integer #define values of the header, expressions of earlier names included."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        if not self.path.exists():
            raise FileNotFoundError(f"register header {self.path} is missing")
        self.values = {}
        text = re.sub(r"/\*.*?\*/", "", self.path.read_text(), flags=re.S)
        for line in text.splitlines():
            match = re.match(r"\s*#\s*define\s+(\w+)\s+(.+)$", line)
            if not match:
                continue
            python = _clean(match.group(2)).replace("/", "//")
            try:
                self.values[match.group(1)] = int(eval(python, {"__builtins__": {}},  # noqa: S307
                                                       dict(self.values)))
            except (NameError, SyntaxError, TypeError):
                continue

    def has(self, name):
        return name in self.values

    def get(self, name):
        if name not in self.values:
            raise KeyError(f"{name} is not defined in {self.path.name}")
        return self.values[name]


class RegisterMap:
    """Offsets, fields and codes of the register header by their specification names.

    Global registers are GSK_<NAME>. Ring and region registers are offsets within their
    block, placed at GSK_RING0_BLOCK + r GSK_RING_STRIDE and GSK_REGION0_BLOCK + k
    GSK_REGION_STRIDE. A region register outside the block has its own array,
    GSK_REGION_<NAME>0 + k GSK_REGION_<NAME>_STRIDE. A field is GSK_<GROUP>_<FIELD>_MASK,
    in place.
    """

    def __init__(self, header=None):
        self.header = header or RegisterHeader()

    def value(self, name):
        return self.header.get(f"GSK_{name}")

    def offset(self, name, ring=None, region=None):
        if ring is not None:
            stem = name if name.startswith("RING_") else f"RING_{name}"
            return self.value("RING0_BLOCK") + ring * self.value("RING_STRIDE") + self.value(stem)
        if region is not None:
            stem = name if name.startswith("REGION_") else f"REGION_{name}"
            if self.header.has(f"GSK_{stem}0"):
                return self.value(f"{stem}0") + region * self.value(f"{stem}_STRIDE")
            return (self.value("REGION0_BLOCK") + region * self.value("REGION_STRIDE")
                    + self.value(stem))
        return self.value(name)

    def field(self, group, field):
        """(shift, width) of a field from its in-place mask."""
        mask = self.value(f"{group}_{field}_MASK")
        shift = (mask & -mask).bit_length() - 1
        return shift, (mask >> shift).bit_length()

    def code(self, name):
        """A status, error or log code by its specification name."""
        for stem in ("STATUS_", "ERR_", "LOG_"):
            if self.header.has(f"GSK_{stem}{name}"):
                return self.value(f"{stem}{name}")
        raise KeyError(f"no code {name} in the register header")

    def encode(self, group, **fields):
        word = 0
        for name, value in fields.items():
            shift, width = self.field(group, name)
            if int(value) >> width:
                raise ValueError(f"{group}.{name} = {value} does not fit {width} bits")
            word |= int(value) << shift
        return word

    def decode(self, group, word, name):
        shift, width = self.field(group, name)
        return (int(word) >> shift) & ((1 << width) - 1)


class Registers:
    """Register reads and writes by name through a cocotbext-axi AxiLiteMaster."""

    def __init__(self, axil, regmap=None):
        self.axil = axil
        self.map = regmap or RegisterMap()

    def _address(self, name, ring, region):
        return self.map.offset(name, ring=ring, region=region)

    async def write(self, name, value, ring=None, region=None):
        address = self._address(name, ring, region)
        result = await self.axil.write(address, int(value).to_bytes(4, "little"))
        return result.resp

    async def read(self, name, ring=None, region=None):
        address = self._address(name, ring, region)
        result = await self.axil.read(address, 4)
        return int.from_bytes(result.data, "little")

    def _group(self, name, ring, region):
        if ring is not None and not name.startswith("RING_"):
            return f"RING_{name}"
        if region is not None and not name.startswith("REGION_"):
            return f"REGION_{name}"
        return name

    async def read_field(self, name, field, ring=None, region=None):
        word = await self.read(name, ring, region)
        return self.map.decode(self._group(name, ring, region), word, field)

    async def write_fields(self, name, ring=None, region=None, **fields):
        word = self.map.encode(self._group(name, ring, region), **fields)
        return await self.write(name, word, ring, region)
