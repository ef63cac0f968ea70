import re
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
PKG_FILE = REPO / "rtl" / "pkg" / "gsk_pkg.sv"


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _eval(expr, params):
    expr = expr.strip()
    tokens = re.split(r"(\b[A-Za-z_]\w*\b)", expr)
    out = []
    for token in tokens:
        if re.fullmatch(r"[A-Za-z_]\w*", token):
            if token not in params:
                raise KeyError(f"unknown parameter {token} in '{expr}'")
            out.append(str(params[token]))
        else:
            out.append(token)
    python = "".join(out).replace("/", "//")
    return int(eval(python, {"__builtins__": {}}))  # noqa: S307 (package constants only)


def _sv_int(literal):
    literal = literal.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([dbhDBH])([0-9a-fA-F]+)", literal)
    if match:
        base = {"d": 10, "b": 2, "h": 16}[match.group(2).lower()]
        return int(match.group(3), base)
    return int(literal, 0)


@dataclass
class Field:
    name: str
    base: str  # "logic" or a type name
    dims: list  # array sizes, outermost first
    elem_width: int

    @property
    def count(self):
        total = 1
        for size in self.dims:
            total *= size
        return total


class Layout:
    """A packed struct, enum or logic vector with pack and unpack."""

    def __init__(self, name, kind, width, fields=None, values=None, types=None):
        self.name = name
        self.kind = kind  # struct, enum, logic
        self.width = width
        self.fields = fields or []
        self.values = values or {}
        self._types = types

    def field_offsets(self):
        offset = self.width
        out = {}
        for fld in self.fields:
            size = fld.count * fld.elem_width
            offset -= size
            out[fld.name] = (offset, fld)
        return out

    def _elem(self, fld):
        if fld.base == "logic":
            return None
        return self._types[fld.base]

    def unpack(self, value):
        value = int(value)
        if self.kind != "struct":
            return value & ((1 << self.width) - 1)
        out = {}
        for name, (offset, fld) in self.field_offsets().items():
            raw = (value >> offset) & ((1 << (fld.count * fld.elem_width)) - 1)
            out[name] = self._unpack_field(fld, raw)
        return out

    def _unpack_field(self, fld, raw):
        elem = self._elem(fld)
        mask = (1 << fld.elem_width) - 1

        def one(bits):
            return elem.unpack(bits) if elem is not None else bits

        if not fld.dims:
            return one(raw)

        def nest(bits, dims):
            if not dims:
                return one(bits)
            inner = 1
            for size in dims[1:]:
                inner *= size
            chunk = inner * fld.elem_width
            return [nest((bits >> (i * chunk)) & ((1 << chunk) - 1), dims[1:]) for i in range(dims[0])]

        del mask
        return nest(raw, fld.dims)

    def pack(self, value=None, **kwargs):
        if self.kind != "struct":
            return int(value or 0) & ((1 << self.width) - 1)
        value = dict(value or {})
        value.update(kwargs)
        unknown = set(value) - {f.name for f in self.fields}
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for name, (offset, fld) in self.field_offsets().items():
            if name in value:
                word |= self._pack_field(fld, value[name]) << offset
        return word

    def _pack_field(self, fld, item):
        elem = self._elem(fld)

        def one(bits):
            if elem is not None and isinstance(bits, dict):
                return elem.pack(bits)
            return int(bits) & ((1 << fld.elem_width) - 1)

        def nest(obj, dims):
            if not dims:
                return one(obj)
            inner = 1
            for size in dims[1:]:
                inner *= size
            chunk = inner * fld.elem_width
            word = 0
            if isinstance(obj, int):
                return obj & ((1 << (dims[0] * chunk)) - 1)
            for i, sub in enumerate(obj):
                if i >= dims[0]:
                    raise ValueError(f"{fld.name}: {len(obj)} elements for {dims[0]}")
                word |= nest(sub, dims[1:]) << (i * chunk)
            return word

        return nest(item, fld.dims)


class Package:
    """Parameters, build configurations and type layouts of one SystemVerilog package."""

    def __init__(self, path=PKG_FILE, defines=()):
        text = _strip_comments(Path(path).read_text())
        text = self._preprocess(text, set(defines))
        self.params = {}
        self.configs = {}
        self.types = {}
        self._parse(text)

    @staticmethod
    def _preprocess(text, defines):
        out = []
        stack = []
        for line in text.splitlines():
            stripped = line.strip()
            match = re.match(r"`(ifdef|ifndef)\s+(\w+)", stripped)
            if match:
                taken = (match.group(2) in defines) == (match.group(1) == "ifdef")
                stack.append(taken)
                continue
            if stripped.startswith("`else"):
                stack[-1] = not stack[-1]
                continue
            if stripped.startswith("`endif"):
                stack.pop()
                continue
            if all(stack):
                out.append(line)
        return "\n".join(out)

    def _parse(self, text):
        statement = re.compile(
            r"localparam\s+(?:int\s+(?:unsigned|signed)\s+|int\s+)(\w+)\s*=\s*([^;]+);"
            r"|localparam\s+gsk_cfg_t\s+(\w+)\s*=\s*'\{([^}]*)\}\s*;"
            r"|localparam\s+gsk_cfg_t\s+(\w+)\s*=\s*(\w+)\s*;"
            r"|typedef\s+enum\s+logic\s*\[([^\]]+):([^\]]+)\]\s*\{([^}]*)\}\s*(\w+)\s*;"
            r"|typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;",
            re.S,
        )
        for match in statement.finditer(text):
            groups = match.groups()
            if groups[0]:
                self.params[groups[0]] = _eval(groups[1], self.params)
            elif groups[2]:
                cfg = {}
                for item in groups[3].split(","):
                    key, val = item.split(":")
                    cfg[key.strip()] = _eval(val, self.params)
                self.configs[groups[2]] = cfg
            elif groups[4]:
                self.configs[groups[4]] = dict(self.configs[groups[5]])
            elif groups[6]:
                width = _eval(groups[6], self.params) - _eval(groups[7], self.params) + 1
                values = {}
                nxt = 0
                for item in groups[8].split(","):
                    item = item.strip()
                    if not item:
                        continue
                    if "=" in item:
                        key, val = item.split("=")
                        nxt = _sv_int(val)
                        item = key.strip()
                    values[item] = nxt
                    nxt += 1
                self.types[groups[9]] = Layout(groups[9], "enum", width, values=values)
            else:
                self.types[groups[11]] = self._struct(groups[11], groups[10])

    def _struct(self, name, body):
        fields = []
        for decl in body.split(";"):
            decl = re.sub(r"^int\s+(unsigned\s+)?", "logic [31:0] ", decl.strip())
            if not decl:
                continue
            match = re.fullmatch(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)", decl)
            if not match:
                raise ValueError(f"cannot parse field '{decl}' of {name}")
            base, dims_text, fname = match.groups()
            dims = []
            for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", dims_text):
                dims.append(_eval(high, self.params) - _eval(low, self.params) + 1)
            if base == "logic":
                elem_width = dims.pop() if dims else 1
            else:
                elem_width = self.types[base].width
            fields.append(Field(fname, base, dims, elem_width))
        width = sum(f.count * f.elem_width for f in fields)
        return Layout(name, "struct", width, fields=fields, types=self.types)

    def __getitem__(self, name):
        return self.types[name]

    def enum(self, type_name, item):
        return self.types[type_name].values[item]


@lru_cache(maxsize=None)
def package(defines=()):
    return Package(PKG_FILE, defines)


@dataclass(frozen=True)
class Build:
    """Derived sizes of one build, as the package helpers compute them."""

    name: str
    num_paths: int
    num_cores: int
    num_pe: int
    n_max_log2: int
    buf_words: int

    @property
    def n_max(self):
        return 1 << self.n_max_log2

    @property
    def path_w(self):
        return max(1, (self.num_paths - 1).bit_length())

    @property
    def row_llrs(self):
        return 2 * self.num_pe

    @property
    def chan_rows(self):
        return self.n_max // self.row_llrs

    @property
    def chan_row_w(self):
        return max(1, (self.chan_rows - 1).bit_length())

    @property
    def cce_slots(self):
        return self.buf_words // 8

    @property
    def define(self):
        return "GSK_BUILD_SMALL" if self.name == "small" else None


def build(name):
    cfg = package().configs["GskCfgSmall" if name == "small" else "GskCfgLarge"]
    return Build(name, cfg["NumPaths"], cfg["NumCores"], cfg["NumPe"], cfg["NMaxLog2"],
                 cfg["BufWords"])
