"""Flit layouts, opcodes and register offsets as the testbench uses them."""

import os
import re
from pathlib import Path

import shn_pkg

ROOT = Path(__file__).resolve().parents[2]
# A suite built with SHN_SMALL_ARRAYS runs its model at the reduced sizes too
SMALL_ARRAYS = "SHN_SMALL_ARRAYS" in os.environ.get("SIM_DEFINES", "").split()
PKG = shn_pkg.load(small=SMALL_ARRAYS)
REQ = PKG.structs["shn_req_flit_t"]
RSP = PKG.structs["shn_rsp_flit_t"]
SNP = PKG.structs["shn_snp_flit_t"]
DAT = PKG.structs["shn_dat_flit_t"]
P = PKG.params


def _names(prefix, enum):
    """Protocol names, such as ReadShared, from package names, such as REQ_READ_SHARED."""
    table = {}
    for name, code in PKG.enums[enum].items():
        words = name[len(prefix):].split("_")
        table["".join(word.capitalize() for word in words)] = code
    return table


REQ_OP = _names("REQ_", "shn_req_op_e")
RSP_OP = _names("RSP_", "shn_rsp_op_e")
SNP_OP = {("Snp" + name if name != "LcrdReturn" else name): code
          for name, code in _names("SNP_", "shn_snp_op_e").items()}
DAT_OP = _names("DAT_", "shn_dat_op_e")
# The package spells these with the protocol's capitals
for table, fixes in ((REQ_OP, {"ReadNoSnp": "ReadNoSnp", "WriteNoSnpFull": "WriteNoSnpFull",
                               "WriteNoSnpPtl": "WriteNoSnpPtl"}),
                     (RSP_OP, {"CompDbid": "CompDBIDResp", "Dbid": "DBIDResp",
                               "PcrdGrant": "PCrdGrant"}),
                     (DAT_OP, {"CopyBackWr": "CopyBackWrData", "NonCopyBackWr": "NonCopyBackWrData",
                               "SnpRespDataFwded": "SnpRespDataFwded"})):
    for old, new in fixes.items():
        if old in table and old != new:
            table[new] = table.pop(old)
REQ_NAME = {code: name for name, code in REQ_OP.items()}
RSP_NAME = {code: name for name, code in RSP_OP.items()}
SNP_NAME = {code: name for name, code in SNP_OP.items()}
DAT_NAME = {code: name for name, code in DAT_OP.items()}

ST_I, ST_SC, ST_UC, ST_UD = 0, 1, 2, 3
PCRD_GENERAL = P["PCRD_GENERAL"]
PCRD_COPY_BACK = P["PCRD_COPY_BACK"]
COPY_BACK_OPS = {"Evict", "WriteEvictFull", "WriteCleanFull", "WriteBackFull", "WriteBackPtl"}
BE_ALL = (1 << P["BE_W"]) - 1
BEAT_MASK = (1 << P["DATA_W"]) - 1


def resp(state, pass_dirty=0):
    return (pass_dirty << 2) | state


def resp_state(value):
    return value & 3, (value >> 2) & 1


def beat_data(line_data, beat):
    return (line_data >> (beat * P["DATA_W"])) & BEAT_MASK


def beat_poison(line_poison, beat):
    return (line_poison >> (beat * P["WORDS_PER_BEAT"])) & ((1 << P["WORDS_PER_BEAT"]) - 1)


class Flit(dict):
    """Unpacked flit fields, with the channel name for messages."""

    def __init__(self, channel, fields):
        super().__init__(fields)
        self.channel = channel

    def __getattr__(self, name):
        try:
            return self[name]
        except KeyError as error:
            raise AttributeError(name) from error

    def opname(self):
        table = {"REQ": REQ_NAME, "RSP": RSP_NAME, "SNP": SNP_NAME, "DAT": DAT_NAME}[self.channel]
        return table.get(self["opcode"], f"op{self['opcode']:#x}")

    def __repr__(self):
        keys = [k for k in self if k not in ("opcode", "data", "be") and (self[k] or k in ("tgt_id", "txn_id"))]
        text = ",".join(f"{k}={self[k]:#x}" for k in keys)
        if "data" in self:
            text += f",be={self['be']:#x},data={self['data']:#x}"[:200]
        return f"{self.channel}:{self.opname()}({text})"


def unpack(channel, word):
    struct = {"REQ": REQ, "RSP": RSP, "SNP": SNP, "DAT": DAT}[channel]
    return Flit(channel, struct.unpack(word))


class Registers:
    """Register offsets from the software header."""

    def __init__(self, path=ROOT / "include" / "shn_hnf_regs.h"):
        self.values = {}
        self.functions = {}
        text = Path(path).read_text()
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        for name, arg, body in re.findall(r"#define\s+(\w+)(?:\((\w+)\))?[ \t]+([^\n]+)", text):
            body = re.sub(r"\b(0x[0-9a-fA-F]+|\d+)[uU]\b", r"\1", body.strip())
            if arg:
                self.functions[name] = (arg, body)
            else:
                self.values[name] = body

    def _eval(self, body, scope):
        names = dict(scope)
        for name, text in self.values.items():
            if name not in names and re.search(rf"\b{name}\b", body):
                names[name] = self[name]
        for name in self.functions:
            if re.search(rf"\b{name}\(", body):
                names[name] = getattr(self, name)
        return eval(body, {"__builtins__": {}}, names)

    def __getitem__(self, name):
        return self._eval(self.values[name], {})

    def __getattr__(self, name):
        if name in ("values", "functions"):
            raise AttributeError(name)
        if name in self.functions:
            arg, body = self.functions[name]
            return lambda value: self._eval(body, {arg: value})
        if name in self.values:
            return self[name]
        raise AttributeError(name)
