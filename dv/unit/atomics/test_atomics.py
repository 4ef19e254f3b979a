"""Atomics on line buffers and the exclusive monitors."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import atomic_ref as ref
from shn_pkg import load

PKG = load()
P = PKG.params
CMD = PKG.structs["shn_atom_cmd_t"]
LB_WR = PKG.structs["shn_lb_wr_t"]
LB_RD = PKG.structs["shn_lb_rd_t"]
LB_DATA = PKG.structs["shn_lb_data_t"]
DONE = PKG.structs["shn_atom_done_t"]
ALL_BE = (1 << 32) - 1
EXCL_SET, EXCL_CHECK = P["EXCL_SET"], P["EXCL_CHECK"]
EXCL_CLEAR, EXCL_CLEAR_OTHERS = P["EXCL_CLEAR"], P["EXCL_CLEAR_OTHERS"]
EXCL_SET_UNIQUE = P["EXCL_SET_UNIQUE"]
ERR_OK, ERR_DERR, ERR_NDERR = P["ERR_OK"], P["ERR_DERR"], P["ERR_NDERR"]


class Bench:
    def __init__(self, dut, ready_prob=0.7):
        self.dut = dut
        self.ready_prob = ready_prob
        self.lb = {i: [(random.getrandbits(256), random.getrandbits(4)) for _ in range(2)]
                   for i in range(32)}
        # Read error of each row, by (buffer, beat); rows not listed are OK
        self.err = {}
        self.cmds = []
        self.rd_pending = None
        self.dones = []
        self.excl = []
        self.excl_seen = []
        self.excl_last = None
        self.reads = 0
        self.writes = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("cmd_valid_i", "cmd_i", "lb_wr_ready_i", "lb_rd_ready_i", "lb_rd_data_i",
                     "excl_valid_i", "excl_op_i", "excl_cluster_i", "excl_line_i",
                     "excl_next_line_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 2)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.cmd_valid_i.value = int(bool(self.cmds))
            dut.cmd_i.value = CMD.pack(self.cmds[0]) if self.cmds else 0
            dut.lb_wr_ready_i.value = int(random.random() < self.ready_prob)
            dut.lb_rd_ready_i.value = int(random.random() < self.ready_prob)
            if self.rd_pending is not None:
                (data, poison), err = self.rd_pending
                dut.lb_rd_data_i.value = LB_DATA.pack(be=ALL_BE, data=data, poison=poison, err=err)
            else:
                dut.lb_rd_data_i.value = 0
            op = self.excl.pop(0) if self.excl else None
            dut.excl_valid_i.value = int(op is not None)
            if op is not None:
                dut.excl_op_i.value = op[0]
                dut.excl_cluster_i.value = op[1]
                dut.excl_line_i.value = op[2]
                dut.excl_next_line_i.value = op[3]
            await ReadOnly()
            if self.cmds and int(dut.cmd_ready_o.value):
                self.cmds.pop(0)
            self.rd_pending = None
            if int(dut.lb_rd_valid_o.value) and int(dut.lb_rd_ready_i.value):
                rd = LB_RD.unpack(dut.lb_rd_o.value)
                self.rd_pending = (self.lb[rd["lb"]][rd["beat"]],
                                   self.err.get((rd["lb"], rd["beat"]), ERR_OK))
                self.reads += 1
            if int(dut.lb_wr_valid_o.value) and int(dut.lb_wr_ready_i.value):
                wr = LB_WR.unpack(dut.lb_wr_o.value)
                assert wr["be"] == ALL_BE and wr["merge"] == 0
                self.lb[wr["lb"]][wr["beat"]] = (wr["data"], wr["poison"])
                self.err[(wr["lb"], wr["beat"])] = wr["err"]
                self.writes += 1
            if int(dut.done_valid_o.value):
                self.dones.append(DONE.unpack(dut.done_o.value))
            # The match is registered, so this cycle shows the one of the last operation
            if self.excl_last is not None:
                self.excl_seen.append((self.excl_last, int(dut.excl_next_match_o.value)))
            self.excl_last = op

    async def wait(self, cond, limit=5000):
        for _ in range(limit):
            if cond():
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError("timed out")


def random_atomic():
    opcode = random.choice([ref.STORE, ref.LOAD, ref.SWAP, ref.COMPARE])
    if opcode == ref.COMPARE:
        size = random.randrange(1, 6)
        half = (1 << size) // 2
        offset = random.randrange(0, 64, half)
    else:
        size = random.randrange(4)
        offset = random.randrange(0, 64, 1 << size)
    return opcode, random.randrange(8), size, offset


@cocotb.test()
async def test_atomics_on_line_buffers(dut):
    """Each atomic writes its new beat into line_lb and, unless a store, the old line into operand_lb."""
    bench = Bench(dut)
    await bench.start()
    for trk in range(150):
        opcode, aop, size, offset = random_atomic()
        line_lb, operand_lb = random.sample(range(32), 2)
        beat = offset >> 5
        old_line = list(bench.lb[line_lb])
        operand = list(bench.lb[operand_lb])
        if opcode == ref.COMPARE and random.random() < 0.5:
            # Make the compare succeed
            data, poison = operand[beat]
            half = (1 << size) // 2
            o = offset & 31
            mask = ((1 << (8 * half)) - 1) << (8 * o)
            data = (data & ~mask) | (old_line[beat][0] & mask)
            operand[beat] = (data, poison)
            bench.lb[operand_lb] = list(operand)
        new_data, written = ref.apply(opcode, aop, size, offset & 31, old_line[beat][0],
                                      operand[beat][0])
        new_poison = ref.poison(opcode, size, offset & 31, old_line[beat][1], operand[beat][1])
        bench.cmds.append(dict(trk=trk % 64, opcode=opcode, aop=aop, size=size, offset=offset,
                               line_lb=line_lb, operand_lb=operand_lb))
        count = len(bench.dones)
        await bench.wait(lambda: len(bench.dones) > count)
        assert bench.dones[-1] == dict(trk=trk % 64, illegal=0)
        expect_line = list(old_line)
        expect_line[beat] = (new_data, new_poison)
        assert bench.lb[line_lb] == expect_line, (trk, opcode, size, offset)
        if opcode == ref.STORE:
            assert bench.lb[operand_lb] == operand
        else:
            assert bench.lb[operand_lb] == old_line
    await ClockCycles(dut.clk_i, 3)
    assert not int(dut.busy_o.value)


def random_illegal():
    """An atomic outside the operand table: bad size, misalignment or atomic_op 8 to 15."""
    while True:
        opcode = random.choice([ref.STORE, ref.LOAD, ref.SWAP, ref.COMPARE])
        aop = random.randrange(16)
        size = random.randrange(8)
        offset = random.randrange(64)
        if not ref.is_legal(opcode, aop, size, offset & 31):
            return opcode, aop, size, offset


@cocotb.test()
async def test_illegal_atomics(dut):
    """An illegal atomic reads and writes no line buffer and is reported done with illegal set."""
    bench = Bench(dut)
    await bench.start()
    before = {lb: list(beats) for lb, beats in bench.lb.items()}
    for trk in range(100):
        opcode, aop, size, offset = random_illegal()
        line_lb, operand_lb = random.sample(range(32), 2)
        bench.cmds.append(dict(trk=trk % 64, opcode=opcode, aop=aop, size=size, offset=offset,
                               line_lb=line_lb, operand_lb=operand_lb))
        count = len(bench.dones)
        await bench.wait(lambda: len(bench.dones) > count)
        assert bench.dones[-1] == dict(trk=trk % 64, illegal=1), (opcode, aop, size, offset)
    assert bench.reads == 0 and bench.writes == 0
    assert bench.lb == before
    await ClockCycles(dut.clk_i, 3)
    assert not int(dut.busy_o.value)


@cocotb.test()
async def test_poisoned_operands(dut):
    """Poison in the old line or the write data reaches the words the atomic writes."""
    bench = Bench(dut, ready_prob=1.0)
    await bench.start()
    for trk in range(120):
        opcode, aop, size, offset = random_atomic()
        line_lb, operand_lb = random.sample(range(32), 2)
        beat = offset >> 5
        data, _ = bench.lb[line_lb][beat]
        bench.lb[line_lb][beat] = (data, 1 << random.randrange(4) if trk % 2 else 0)
        data, _ = bench.lb[operand_lb][beat]
        bench.lb[operand_lb][beat] = (data, 0 if trk % 2 else 1 << random.randrange(4))
        old_line = list(bench.lb[line_lb])
        operand = list(bench.lb[operand_lb])
        expect = ref.poison(opcode, size, offset & 31, old_line[beat][1], operand[beat][1])
        bench.cmds.append(dict(trk=trk % 64, opcode=opcode, aop=aop, size=size, offset=offset,
                               line_lb=line_lb, operand_lb=operand_lb))
        count = len(bench.dones)
        await bench.wait(lambda: len(bench.dones) > count)
        assert bench.lb[line_lb][beat][1] == expect, (opcode, size, offset, old_line[beat][1],
                                                      operand[beat][1])
        assert bench.lb[line_lb][1 - beat] == old_line[1 - beat]
        if opcode != ref.STORE:
            assert bench.lb[operand_lb] == old_line


@cocotb.test()
async def test_read_errors_stay_with_their_beat(dut):
    """The old line's copy keeps each beat's read error, and the new beat goes back without one."""
    bench = Bench(dut)
    await bench.start()
    for trk in range(80):
        opcode, aop, size, offset = random_atomic()
        line_lb, operand_lb = random.sample(range(32), 2)
        beat = offset >> 5
        errors = [random.choice([ERR_OK, ERR_DERR, ERR_NDERR]) for _ in range(2)]
        for number, err in enumerate(errors):
            bench.err[(line_lb, number)] = err
            bench.err[(operand_lb, number)] = ERR_OK
        bench.cmds.append(dict(trk=trk % 64, opcode=opcode, aop=aop, size=size, offset=offset,
                               line_lb=line_lb, operand_lb=operand_lb))
        count = len(bench.dones)
        await bench.wait(lambda: len(bench.dones) > count)
        assert bench.err[(line_lb, beat)] == ERR_OK, (trk, opcode, size, offset)
        assert bench.err[(line_lb, 1 - beat)] == errors[1 - beat]
        if opcode != ref.STORE:
            assert [bench.err[(operand_lb, number)] for number in range(2)] == errors, (trk, errors)


@cocotb.test()
async def test_exclusive_monitors(dut):
    """Every monitor operation against a model of 32 monitors, with few lines so they collide.
    The match for the next pass's line must give the monitors as they are after the operation,
    one cycle after it."""
    bench = Bench(dut)
    await bench.start()
    lines = [random.getrandbits(P["LINE_W"]) for _ in range(5)]
    clusters = P["N_CLUSTER"]
    model = {}
    expected = []
    spared = 0
    cleared = 0
    forwarded = 0
    for _ in range(4000):
        op = random.choice([EXCL_SET, EXCL_CHECK, EXCL_CHECK, EXCL_CLEAR, EXCL_CLEAR_OTHERS,
                            EXCL_SET_UNIQUE])
        cluster = random.randrange(clusters)
        line = random.choice(lines)
        next_line = random.choice(lines)
        before = {c for c in range(clusters) if model.get(c) == next_line}
        if op == EXCL_SET:
            model[cluster] = line
        elif op == EXCL_CLEAR:
            model = {c: l for c, l in model.items() if l != line}
        elif op == EXCL_CLEAR_OTHERS:
            spared += int(model.get(cluster) == line)
            model = {c: l for c, l in model.items() if l != line or c == cluster}
        elif op == EXCL_SET_UNIQUE:
            cleared += sum(1 for c, l in model.items() if l == line and c != cluster)
            model = {c: l for c, l in model.items() if l != line}
            model[cluster] = line
        after = {c for c in range(clusters) if model.get(c) == next_line}
        forwarded += int(after != before)
        expected.append(sum(1 << c for c in after))
        bench.excl.append((op, cluster, line, next_line))
    await bench.wait(lambda: len(bench.excl_seen) == len(expected))
    for (op, seen), expect in zip(bench.excl_seen, expected):
        assert seen == expect, (op, f"{seen:#x}", f"{expect:#x}")
    assert any(e != 0 for e in expected) and any(e == 0 for e in expected)
    assert forwarded > 100, forwarded
    assert spared > 10 and cleared > 10
