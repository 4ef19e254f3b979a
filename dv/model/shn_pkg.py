"""Widths, encodings and flit layouts read from the RTL package."""

import re
from pathlib import Path

PKG_FILE = Path(__file__).resolve().parents[2] / "rtl" / "shn_pkg.sv"


class Field:
    def __init__(self, name, width, lsb, kind=None):
        self.name = name
        self.width = width
        self.lsb = lsb
        self.kind = kind

    def __repr__(self):
        return f"Field({self.name}, w={self.width}, lsb={self.lsb})"


class Struct:
    """A packed struct; the first field declared is the most significant."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = {}
        self.order = []
        lsb = sum(width for _, width, _ in fields)
        self.width = lsb
        for field_name, width, kind in fields:
            lsb -= width
            self.fields[field_name] = Field(field_name, width, lsb, kind)
            self.order.append(field_name)

    def pack(self, values=None, **kwargs):
        values = dict(values or {}, **kwargs)
        word = 0
        for name, value in values.items():
            field = self.fields[name]
            value = int(value)
            if value < 0 or value >> field.width:
                raise ValueError(f"{self.name}.{name} = {value:#x} does not fit {field.width} bits")
            word |= value << field.lsb
        return word

    def unpack(self, word):
        word = int(word)
        return {name: (word >> f.lsb) & ((1 << f.width) - 1) for name, f in self.fields.items()}


class Package:
    def __init__(self, path=PKG_FILE, defines=()):
        self.params = {}
        self.enums = {}
        self.enum_widths = {}
        self.structs = {}
        self.type_widths = {}
        self._parse(self._preprocess(Path(path).read_text(), set(defines)))

    @staticmethod
    def _preprocess(text, defines):
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        out = []
        # Each level holds whether its branch is live and whether an earlier branch was taken
        stack = []
        for line in text.splitlines():
            words = line.split()
            if words[:1] == ["`ifdef"]:
                stack.append([words[1] in defines, words[1] in defines])
            elif words[:1] == ["`ifndef"]:
                stack.append([words[1] not in defines, words[1] not in defines])
            elif words[:1] == ["`elsif"]:
                live = not stack[-1][1] and words[1] in defines
                stack[-1] = [live, stack[-1][1] or live]
            elif words[:1] == ["`else"]:
                stack[-1] = [not stack[-1][1], True]
            elif words[:1] == ["`endif"]:
                stack.pop()
            elif all(level[0] for level in stack):
                out.append(line)
        return "\n".join(out)

    def _eval(self, expr):
        expr = expr.strip()
        expr = re.sub(r"\$clog2\(([^()]*)\)", lambda m: str(max(int(self._eval(m.group(1))) - 1, 0).bit_length()), expr)
        expr = re.sub(r"\b(\d+)'[dD](\d+)\b", r"\2", expr)
        expr = re.sub(r"\b(\d+)'[hH]([0-9a-fA-F]+)\b", r"0x\2", expr)
        expr = re.sub(r"\b(\d+)'[bB]([01]+)\b", r"0b\2", expr)
        expr = expr.replace("**", "^^").replace("/", "//").replace("^^", "**")
        names = {k: v for k, v in self.params.items()}
        return int(eval(expr, {"__builtins__": {}}, names))

    def _width_of(self, decl):
        """Width of a field's type text, such as 'logic [NID_W-1:0]' or 'shn_resp_t'."""
        decl = decl.strip()
        match = re.match(r"^(logic|bit)\s*(.*)$", decl)
        if match:
            width = 1
            for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", match.group(2)):
                width *= self._eval(high) - self._eval(low) + 1
            return width, None
        match = re.match(r"^(\w+)\s*(.*)$", decl)
        base = match.group(1)
        width = self.type_widths[base]
        for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", match.group(2)):
            width *= self._eval(high) - self._eval(low) + 1
        return width, base

    def _parse(self, text):
        body = re.search(r"package\s+\w+;(.*)endpackage", text, re.S).group(1)
        statements = self._split(body)
        for statement in statements:
            statement = " ".join(statement.split())
            match = re.match(r"^localparam (?:int unsigned |int |logic \S+ )?(\w+) = (.+)$", statement)
            if match:
                self.params[match.group(1)] = self._eval(match.group(2))
                continue
            match = re.match(r"^typedef enum logic \[([^:]+):0\] \{(.*)\} (\w+)$", statement)
            if match:
                width = self._eval(match.group(1)) + 1
                values = {}
                for item in match.group(2).split(","):
                    key, value = item.split("=")
                    values[key.strip()] = self._eval(value)
                    self.params[key.strip()] = values[key.strip()]
                self.enums[match.group(3)] = values
                self.enum_widths[match.group(3)] = width
                self.type_widths[match.group(3)] = width
                continue
            match = re.match(r"^typedef struct packed \{(.*)\} (\w+)$", statement)
            if match:
                fields = []
                for item in match.group(1).split(";"):
                    item = item.strip()
                    if not item:
                        continue
                    decl, name = item.rsplit(" ", 1)
                    width, kind = self._width_of(decl)
                    fields.append((name, width, kind))
                struct = Struct(match.group(2), fields)
                self.structs[struct.name] = struct
                self.type_widths[struct.name] = struct.width
                continue
            match = re.match(r"^typedef (\w+) (\[[^\]]+\]) (\w+)$", statement)
            if match:
                width, _ = self._width_of(match.group(1) + " " + match.group(2))
                self.type_widths[match.group(3)] = width

    @staticmethod
    def _split(body):
        """Statements at depth zero, skipping function bodies."""
        body = re.sub(r"function\b.*?endfunction", "", body, flags=re.S)
        statements = []
        depth = 0
        current = []
        for char in body:
            if char == "{":
                depth += 1
            elif char == "}":
                depth -= 1
            if char == ";" and depth == 0:
                statements.append("".join(current).strip())
                current = []
            else:
                current.append(char)
        return [s for s in statements if s]


_cache = {}


def load(small=False):
    key = bool(small)
    if key not in _cache:
        _cache[key] = Package(defines={"SHN_SMALL_ARRAYS"} if small else ())
    return _cache[key]
