"""Far atomics at the home node, checked flit by flit against the reference model."""

import cocotb

from hnf_atomics import OPERATIONS, atomic_line, operand_enables, operand_window
from hnf_common import ST_I, expect, finish, start
from hnf_model import ERR_NDERR, ERRK_PROTOCOL

IO = 32
LEGAL = ([("AtomicStore", op, size) for op in range(8) for size in range(4)]
         + [("AtomicLoad", op, size) for op in range(8) for size in range(4)]
         + [("AtomicSwap", 0, size) for size in range(4)]
         + [("AtomicCompare", 0, size) for size in range(1, 6)])


async def get(env, requester, opcode, addr, **fields):
    """One read, waited for; the arrays are compared once, at the end of the test."""
    txn = env.requesters[requester].read(opcode, addr, **fields)
    await env.wait_done([txn], limit=5_000)
    return txn


def line_addr(index):
    return (0x6A_0000 + index * 0x101) << 6


def random_offset(env, opcode, size):
    step = 1 << (size - 1 if opcode == "AtomicCompare" else size)
    return env.rng.randrange(0, 64, step)


def operand(env, opcode, size, addr, old=None, equal=False):
    """Write data for an atomic. With equal set, the compare half matches the old line."""
    data = env.rng.getrandbits(512)
    if equal:
        first, count = operand_window(opcode, size, addr)
        mask = ((1 << (8 * count)) - 1) << (8 * first)
        data = (data & ~mask) | (old & mask)
    return data & mask_of(operand_enables(opcode, size, addr))


def mask_of(byte_enables):
    mask = 0
    for byte in range(64):
        if (byte_enables >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


async def atomic(env, requester, opcode, addr, size, atomic_op=0, data=0, poison=0, be=None):
    agent = env.requesters[requester]
    if be is None:
        be = operand_enables(opcode, size, addr)
    txn = agent.request(opcode, addr, data=data, be=be, size=size, atomic_op=atomic_op, poison=poison)
    await env.wait_done([txn], limit=5_000)
    return txn


def model_line(env, line):
    """The line as the model holds it now: SLC copy if any, else memory."""
    env.scoreboard.apply_pending()
    slc_set, way = env.model.slc.lookup(line)
    if way is not None:
        return env.model.slc.data[(slc_set, way)]
    return env.model.mem_read(line)[0]


async def place(env, addr, where, index):
    """Put the line in memory only, in the SLC, or dirty in a cluster."""
    owner = env.requesters[index % 8]
    if where == "memory":
        return
    await get(env, owner.nid, "ReadShared", addr)
    owner.store(addr >> 6, env.rng.getrandbits(512))
    if where == "slc":
        txn = owner.request("WriteBackFull", addr)
        await env.wait_done([txn], limit=3_000)


@cocotb.test()
async def every_operation_and_size(dut):
    """Every operation and size on a line in memory, in the SLC and held dirty by a cluster."""
    env = await start(dut)
    index = 0
    for where in ("memory", "slc", "cluster"):
        for opcode, atomic_op, size in LEGAL:
            addr = line_addr(index)
            await place(env, addr, where, index)
            addr |= random_offset(env, opcode, size)
            if where == "cluster":
                old = env.requesters[index % 8].lines[addr >> 6][1]
            else:
                old = model_line(env, addr >> 6)
            data = operand(env, opcode, size, addr, old, equal=opcode == "AtomicCompare")
            requester = IO if index % 3 else 8 + index % 8
            txn = await atomic(env, requester, opcode, addr, size, atomic_op, data)
            if opcode != "AtomicStore":
                expect(txn.data == txn.plan.data, f"{opcode} {OPERATIONS[atomic_op]} size {size}: old line differs")
            expect(env.requesters[index % 8].state(addr >> 6) == ST_I, "the holder kept the line")
            index += 1
    await finish(env)


@cocotb.test()
async def compare_that_fails(dut):
    """A failed compare returns the old line and leaves it as it was, a matching one swaps."""
    env = await start(dut)
    for size in range(1, 6):
        addr = line_addr(200 + size)
        await place(env, addr, "slc", size)
        addr |= random_offset(env, "AtomicCompare", size)
        old = model_line(env, addr >> 6)
        first, count = operand_window("AtomicCompare", size, addr)
        data = operand(env, "AtomicCompare", size, addr, old, equal=True)
        data ^= 1 << (8 * first + env.rng.randrange(8 * count))
        txn = await atomic(env, IO, "AtomicCompare", addr, size, data=data)
        expect(txn.data == old, f"size {size}: failed compare returned {txn.data:#x}, expected {old:#x}")
        expect(model_line(env, addr >> 6) == old, "the model changed the line on a failed compare")

        data = operand(env, "AtomicCompare", size, addr, old, equal=True)
        txn = await atomic(env, IO, "AtomicCompare", addr, size, data=data)
        expect(txn.data == old, f"size {size}: matching compare returned {txn.data:#x}")
        expect(model_line(env, addr >> 6) == atomic_line("AtomicCompare", 0, size, addr, old, data),
               "the model did not swap on a matching compare")
    read_back = await get(env, IO, "ReadOnce", line_addr(205))
    expect(read_back.data == model_line(env, line_addr(205) >> 6), "ReadOnce after the compares")
    await finish(env)


@cocotb.test()
async def illegal_size_alignment_and_operation(dut):
    """Protocol error 6: the node takes the data, changes nothing and answers NDERR."""
    env = await start(dut)
    cases = [("AtomicStore", 0, 4, 0), ("AtomicLoad", 1, 5, 0), ("AtomicLoad", 0, 2, 2), ("AtomicStore", 6, 3, 4),
             ("AtomicSwap", 0, 4, 0), ("AtomicSwap", 0, 1, 1), ("AtomicCompare", 0, 0, 0),
             ("AtomicCompare", 0, 6, 0), ("AtomicCompare", 0, 3, 2), ("AtomicCompare", 0, 5, 8),
             ("AtomicLoad", 8, 0, 0), ("AtomicStore", 15, 3, 0), ("AtomicLoad", 12, 1, 0)]
    holder = env.requesters[5]
    for number, (opcode, atomic_op, size, offset) in enumerate(cases):
        addr = line_addr(300 + number)
        await get(env, holder.nid, "ReadShared", addr)
        before = holder.state(addr >> 6)
        errors = len(env.model.errors[ERRK_PROTOCOL])
        txn = await atomic(env, IO, opcode, addr | offset, size, atomic_op, env.rng.getrandbits(512),
                           be=(1 << 64) - 1)
        expect(len(env.model.errors[ERRK_PROTOCOL]) == errors + 1, f"{opcode} size {size}: no protocol error")
        expect(env.model.errors[ERRK_PROTOCOL][-1][1] == 6, "protocol error code is not 6")
        expect(txn.plan.resp_err == ERR_NDERR, "the model does not answer NDERR")
        if opcode != "AtomicStore":
            expect(txn.data == 0, f"{opcode} with an illegal size returned data {txn.data:#x}")
        expect(holder.state(addr >> 6) == before, "an illegal atomic snooped the holder")

    # The node's own record: the first report fills it, each later one counts
    regs = env.regs
    status = await env.apb.read(regs.SHN_ERR_STATUS(regs.SHN_ERR_PROTOCOL))
    info = await env.apb.read(regs.SHN_ERR_INFO(regs.SHN_ERR_PROTOCOL))
    count = await env.apb.read(regs.SHN_ERR_COUNT(regs.SHN_ERR_PROTOCOL))
    expect(status & regs.SHN_ERR_STATUS_VALID, "no protocol-error record for the illegal atomics")
    expect(info & 0xF == regs.SHN_PERR_ATOMIC, f"protocol-error code {info & 0xF}, expected 6")
    expect(count & regs.SHN_ERR_COUNT_MASK == len(cases),
           f"ERR_COUNT of protocol errors is {count}, expected one for each of the {len(cases)} atomics")
    await finish(env)


@cocotb.test()
async def poisoned_operand_and_line(dut):
    """Poison on operand words and on a line word with a double-bit error stays with the word."""
    from hnf_common import DATA_RAM, flip_data_bits

    env = await start(dut)
    for size in range(4):
        addr = line_addr(400 + size)
        await place(env, addr, "slc", size)
        addr |= random_offset(env, "AtomicLoad", size)
        word = (addr & 0x3F) // 8
        data = operand(env, "AtomicLoad", size, addr)
        await atomic(env, IO, "AtomicLoad", addr, size, 0, data, poison=1 << word)
        read_back = await get(env, IO, "ReadOnce", addr & ~0x3F)
        expect((read_back.plan.poison >> word) & 1, "the model lost the operand's poison")
    expect(DATA_RAM is not None, "the SLC data RAM layout is not known, so no line poison can be made")
    addr = line_addr(410)
    await place(env, addr, "slc", 2)
    # The write-back's data may still be on its way to the data array after its Comp, and it
    # would overwrite the flipped bits, so the traffic is drained first
    await env.drain()
    env.scoreboard.apply_pending()
    slc_set, way = env.model.slc.lookup(addr >> 6)
    flip_data_bits(env, slc_set, way, 1, 2, 2)
    txn = await atomic(env, IO, "AtomicSwap", addr | 0x20, 3, 0, operand(env, "AtomicSwap", 3, addr | 0x20))
    expect((txn.plan.poison >> 6) & 1, "the model did not poison the word with the double-bit error")
    await finish(env)


async def race(env, first, second, offsets=range(-3, 4)):
    """Start two request makers so that the second goes offset cycles after the first."""
    for offset in offsets:
        started = []
        for cycle in range(-4, 5):
            if cycle == 0:
                started.append(first(offset))
            if cycle == offset:
                started.append(second(offset))
            await env.wait_cycles(1)
        await env.wait_done([txn for txn in started if txn is not None], limit=10_000)


@cocotb.test()
async def atomics_racing_other_requests(dut):
    """An atomic meets a read, a write-back, an exclusive CleanUnique and a back-invalidation on its line."""
    env = await start(dut)
    counter = [0]

    def fresh():
        counter[0] += 1
        return line_addr(500 + counter[0])

    def store_atomic(addr):
        offset = random_offset(env, "AtomicStore", 3)
        return env.requesters[IO].request("AtomicStore", addr | offset, data=operand(env, "AtomicStore", 3,
                                          addr | offset), be=operand_enables("AtomicStore", 3, addr | offset),
                                          size=3, atomic_op=0)

    for opcode in ("ReadShared", "ReadUnique", "ReadClean"):
        addr = fresh()
        await place(env, addr, "cluster", 1)
        await race(env, lambda _: store_atomic(addr),
                   lambda _, opcode=opcode: env.requesters[20].read(opcode, addr) if not
                   env.requesters[20].state(addr >> 6) else None)

    for offset in range(-3, 4):
        addr = fresh()
        owner = env.requesters[2]
        await get(env, owner.nid, "ReadShared", addr)
        owner.store(addr >> 6, env.rng.getrandbits(512))
        await race(env, lambda _: store_atomic(addr), lambda _: owner.request("WriteBackFull", addr),
                   offsets=[offset])

    for offset in range(-3, 4):
        addr = fresh()
        cluster = env.requesters[9]
        await get(env, cluster.nid, "ReadShared", addr, excl=1)
        await race(env, lambda _: store_atomic(addr),
                   lambda _: cluster.request("CleanUnique", addr, excl=1) if cluster.state(addr >> 6) else None,
                   offsets=[offset])
    await finish(env)


@cocotb.test()
async def atomic_on_back_invalidated_line(dut):
    """An atomic arrives as another cluster's miss back-invalidates its line."""
    from hnf_common import sf_set_lines

    env = await start(dut)
    owner = env.requesters[7]
    for round_index, offset in enumerate(range(-3, 5)):
        sf_set = 0x280 + 11 * round_index
        lines = sf_set_lines(env, sf_set, 17, tag_base=0x3000 + 0x40 * round_index)
        for addr in lines[:16]:
            await get(env, owner.nid, "ReadClean", addr)
        env.scoreboard.apply_pending()
        sf = env.model.sf
        victim = sf.line_of(sf_set, sf.choose_victim(sf_set)) << 6
        txns = []
        for cycle in range(-4, 6):
            if cycle == 0:
                txns.append(env.requesters[21].read("ReadShared", lines[16]))
            if cycle == offset:
                txns.append(env.requesters[IO].request("AtomicLoad", victim | 8, data=env.rng.getrandbits(64) << 64,
                                                       be=0xFF << 8, size=3, atomic_op=0))
            await env.wait_cycles(1)
        await env.wait_done(txns, limit=10_000)
    await finish(env)


@cocotb.test()
async def random_mix(dut):
    """Atomics among reads, stores, write-backs and evictions on a few lines, from many requesters."""
    env = await start(dut)
    rng = env.rng
    lines = [line_addr(700 + index) for index in range(6)]
    issued = []
    for step in range(400):
        addr = rng.choice(lines)
        line = addr >> 6
        requester = rng.choice([IO, IO + 1] + list(range(12)))
        agent = env.requesters[requester]
        if any(txn.line == line for txn in agent.outstanding.values()):
            await env.wait_cycles(1)
            continue
        state = agent.state(line)
        choice = rng.random()
        if choice < 0.45:
            opcode, atomic_op, size = rng.choice(LEGAL)
            target = addr | random_offset(env, opcode, size)
            issued.append(agent.request(opcode, target, data=rng.getrandbits(512) &
                                        mask_of(operand_enables(opcode, size, target)),
                                        be=operand_enables(opcode, size, target), size=size, atomic_op=atomic_op))
        elif requester >= IO:
            issued.append(agent.read("ReadOnce", addr))
        elif state == ST_I:
            issued.append(agent.read(rng.choice(["ReadShared", "ReadUnique", "ReadClean"]), addr))
        elif state == 3:
            issued.append(agent.request("WriteBackFull", addr))
        elif state == 2 and choice < 0.8:
            agent.store(line, rng.getrandbits(512))
        else:
            agent.drop_clean(line)
        await env.wait_cycles(rng.randrange(4))
    await env.wait_done(issued, limit=40_000)
    await finish(env)


@cocotb.test()
async def memory_error_on_old_line(dut):
    """The memory read of the old line answers DERR or NDERR: nothing is written, the errors come back."""
    from hnf_model import ERR_DERR

    env = await start(dut)
    env.model.memory_read_errors = {}
    cases = [("AtomicLoad", (ERR_DERR, 0)), ("AtomicStore", (0, ERR_NDERR)), ("AtomicCompare", (ERR_NDERR, ERR_NDERR)),
             ("AtomicSwap", (ERR_DERR, ERR_DERR))]
    for index, (opcode, errors) in enumerate(cases):
        addr = line_addr(800 + index)
        line = addr >> 6
        node = env.memory[env.model.cfg.mem_node(addr)]
        node.read_errors[line] = errors
        env.model.memory_read_errors[line] = errors
        size = 4 if opcode == "AtomicCompare" else 3
        txn = await atomic(env, IO, opcode, addr | 0x10, size, 0, operand(env, opcode, size, addr | 0x10))
        expect(txn.plan.new_line is None, f"{opcode}: the model performed the atomic")
        del node.read_errors[line]
        del env.model.memory_read_errors[line]
        again = await get(env, IO, "ReadOnce", addr)
        expect(again.data == env.model.mem_read(line)[0], f"{opcode}: the line changed after a failed read")
    await finish(env)
