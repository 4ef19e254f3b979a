"""The atomic ALU alone, one request a cycle, against the reference operations."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import atomic_ref as ref

# Cycles from a request to its result
LATENCY = 4

SPECIAL = [0, 1, 0x7F, 0x80, 0xFF, 0x7FFF, 0x8000, 0xFFFF, 0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF,
           0x7FFF_FFFF_FFFF_FFFF, 0x8000_0000_0000_0000, 0xFFFF_FFFF_FFFF_FFFF]


def operand_value(nbytes):
    if random.random() < 0.3:
        return random.choice(SPECIAL) & ((1 << (8 * nbytes)) - 1)
    return random.getrandbits(8 * nbytes)


def place(beat, value, offset, nbytes):
    mask = ((1 << (8 * nbytes)) - 1) << (8 * offset)
    return (beat & ~mask) | ((value << (8 * offset)) & mask)


def vector(opcode, aop, size, legal=True):
    mem = random.getrandbits(256)
    opnd = random.getrandbits(256)
    if opcode == ref.COMPARE:
        half = (1 << size) // 2 if size >= 1 else 1
        choices = [o for o in range(32) if o % half == 0 and o + half <= 32]
        offset = random.choice(choices) if legal else random.randrange(32)
        nbytes = min(half, 32 - offset)
        if random.random() < 0.5:
            same = (mem >> (8 * offset)) & ((1 << (8 * nbytes)) - 1)
            opnd = place(opnd, same, offset, nbytes)
        elif random.random() < 0.5 and nbytes > 1:
            # Differ in one byte only
            same = (mem >> (8 * offset)) & ((1 << (8 * nbytes)) - 1)
            same ^= 1 << (8 * random.randrange(nbytes) + random.randrange(8))
            opnd = place(opnd, same, offset, nbytes)
    else:
        nbytes = 1 << min(size, 3)
        choices = [o for o in range(32) if o % nbytes == 0]
        offset = random.choice(choices) if legal else random.randrange(32)
        nbytes = min(nbytes, 32 - offset)
        mem = place(mem, operand_value(nbytes), offset, nbytes)
        if random.random() < 0.2:
            opnd = place(opnd, (mem >> (8 * offset)) & ((1 << (8 * nbytes)) - 1), offset, nbytes)
        else:
            opnd = place(opnd, operand_value(nbytes), offset, nbytes)
    mem_poison = random.getrandbits(4) if random.random() < 0.3 else 0
    opnd_poison = random.getrandbits(4) if random.random() < 0.3 else 0
    return dict(opcode=opcode, aop=aop, size=size, offset=offset, mem=mem, opnd=opnd,
                mem_poison=mem_poison, opnd_poison=opnd_poison)


async def run_vectors(dut, vectors):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.in_valid_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    pipe = [None] * LATENCY
    checked = 0
    pending = list(vectors)
    idle = 0
    while pending or idle <= LATENCY:
        await FallingEdge(dut.clk_i)
        sent = None
        if pending and random.random() > 0.1:
            sent = pending.pop(0)
            dut.in_opcode_i.value = sent["opcode"]
            dut.in_aop_i.value = sent["aop"]
            dut.in_size_i.value = sent["size"]
            dut.in_offset_i.value = sent["offset"]
            dut.in_mem_i.value = sent["mem"]
            dut.in_opnd_i.value = sent["opnd"]
            dut.in_mem_poison_i.value = sent["mem_poison"]
            dut.in_opnd_poison_i.value = sent["opnd_poison"]
        dut.in_valid_i.value = int(sent is not None)
        idle = idle + 1 if not pending else 0
        await ReadOnly()
        done = pipe.pop(0)
        pipe.append(sent)
        assert int(dut.out_valid_o.value) == int(done is not None)
        if done is not None:
            expect, expect_be = ref.apply(done["opcode"], done["aop"], done["size"],
                                          done["offset"], done["mem"], done["opnd"])
            got = int(dut.out_data_o.value)
            assert got == expect, (done, hex(got), hex(expect))
            assert int(dut.out_be_o.value) == expect_be, (done, hex(int(dut.out_be_o.value)))
            legal = ref.is_legal(done["opcode"], done["aop"], done["size"], done["offset"])
            assert int(dut.out_legal_o.value) == int(legal), done
            if legal:
                expect_poison = ref.poison(done["opcode"], done["size"], done["offset"],
                                           done["mem_poison"], done["opnd_poison"])
            else:
                expect_poison = done["mem_poison"]
            assert int(dut.out_poison_o.value) == expect_poison, done
            checked += 1
    return checked


@cocotb.test()
async def test_every_operation(dut):
    """Every atomic_op at every size, swap at every size, compare at every size, legal operands."""
    vectors = []
    for size in range(4):
        for aop in range(8):
            for opcode in (ref.STORE, ref.LOAD):
                vectors += [vector(opcode, aop, size) for _ in range(120)]
        vectors += [vector(ref.SWAP, random.randrange(16), size) for _ in range(200)]
    for size in range(1, 6):
        vectors += [vector(ref.COMPARE, 0, size) for _ in range(300)]
    random.shuffle(vectors)
    checked = await run_vectors(dut, vectors)
    assert checked == len(vectors)


@cocotb.test()
async def test_illegal(dut):
    """Bad sizes, misaligned offsets and atomic_op codes 8 to 15 leave the beat unchanged."""
    vectors = []
    for _ in range(1500):
        kind = random.randrange(4)
        if kind == 0:
            vec = vector(random.choice([ref.STORE, ref.LOAD, ref.SWAP]), random.randrange(8),
                         random.randrange(8), legal=False)
        elif kind == 1:
            vec = vector(random.choice([ref.STORE, ref.LOAD]), random.randrange(8, 16),
                         random.randrange(4))
        elif kind == 2:
            vec = vector(ref.COMPARE, 0, random.choice([0, 6, 7]), legal=False)
        else:
            vec = vector(ref.COMPARE, 0, random.randrange(1, 6), legal=False)
        vectors.append(vec)
    checked = await run_vectors(dut, vectors)
    assert checked == len(vectors)
