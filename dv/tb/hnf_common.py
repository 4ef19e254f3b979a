"""Shared steps of the top-level tests."""

from hnf_env import HnfEnv
from hnf_flits import PKG, ST_I, ST_SC, ST_UC, ST_UD
from hnf_links import generate_block, value_of

# The RAM models holding the SLC tags and the snoop filter: (path of a bank's storage array with
# {bank} in it, number of banks). Set s lives in bank s % banks at row s // banks. The names were
# read from the simulator's hierarchy and the row order from the contents, so they wait for the
# designers' confirmation; with ARRAY_PATHS = None every test reports the contents as not checked.
ARRAY_PATHS = {"slc": ("u_dut.u_pipe.u_tag_array.g_bank[{bank}].u_bank.u_ram.mem", 8),
               "sf": ("u_dut.u_sf.u_array.g_bank[{bank}].u_bank.u_ram.mem", 16)}


# The SLC data RAMs: (path of a RAM's storage array with {ram} in it, RAM of (set, way), row of
# (set, beat), bit width of one stored word, offset of the data bits inside it). Way w of set s is
# stored in RAM (w + s) mod 4 of its way group of four.
DATA_RAM = ("u_dut.u_data.g_ram[{ram}].u_ram.mem",
            lambda set_index, way: way // 4 * 4 + (way + set_index) % 4,
            lambda set_index, beat: 2 * set_index + beat, 73, 0)


def flip_data_bits(env, set_index, way, beat, word, count):
    """Flip data bits of one stored 64-bit word in the data RAM model, as a soft error would."""
    if DATA_RAM is None:
        raise AssertionError("the SLC data RAM instance names and word layout are not known yet, "
                             "so no error can be injected")
    path, ram_of, row_of, word_bits, data_lsb = DATA_RAM
    handle = _row_handle(env.dut, path.format(ram=ram_of(set_index, way)), row_of(set_index, beat))
    value = int(handle.value)
    for bit in range(count):
        value ^= 1 << (word * word_bits + data_lsb + 7 + 13 * bit)
    handle.value = value
    env.model.corrupt.setdefault((set_index, way), {})[beat * 4 + word] = count


def _row_handle(dut, path, index):
    handle = dut
    for part in path.split("."):
        name, _, rest = part.partition("[")
        if not rest:
            handle = getattr(handle, name)
            continue
        number, _, rest = rest.partition("]")
        handle = generate_block(handle, name, int(number))
        while rest:
            number, _, rest = rest[1:].partition("]")
            handle = handle[int(number)]
    return handle[index]


def read_rows(env, kind, sets):
    """Rows of the SLC tag or SF array as the RAM models hold them, one entry tuple a way."""
    path, banks = ARRAY_PATHS[kind]
    struct = PKG.structs["shn_tag_entry_t" if kind == "slc" else "shn_sf_entry_t"]
    rows = {}
    for set_index in sets:
        word = value_of(_row_handle(env.dut, path.format(bank=set_index % banks), set_index // banks))
        if word is None:
            rows[set_index] = None
            continue
        entries = []
        for way in range(16):
            fields = struct.unpack(word >> (way * struct.width))
            if not fields["valid"]:
                entries.append((0,))
            elif kind == "slc":
                entries.append((1, fields["dirty"], fields["tag"], fields["part_id"], fields["rrip"]))
            else:
                entries.append((1, fields["tag"], fields["presence"], fields["unique_flag"], fields["nru"]))
        rows[set_index] = entries
    return rows


def compare_arrays(env):
    """Every set the model touched, and a few it did not, against the RAM models, way by way."""
    mismatches = []
    model = env.model
    for kind, sets, model_row in (("slc", model.slc.sets, model.slc_row), ("sf", model.sf.sets, model.sf_row)):
        chosen = set(sets) | {env.rng.randrange(model.geo.slc_sets if kind == "slc" else model.geo.sf_sets)
                              for _ in range(8)}
        for set_index, row in read_rows(env, kind, sorted(chosen)).items():
            want = model_row(set_index)
            if row != want:
                mismatches.append(f"{kind} set {set_index:#x}: RAM {row}, model {want}")
    return mismatches


def arrays_status(env):
    if ARRAY_PATHS is None:
        env.log.warning("SLC and SF contents: NOT YET CHECKED (the RAM instance names are not known)")
        return "not checked"
    mismatches = compare_arrays(env)
    if mismatches:
        raise AssertionError("array contents differ from the model: " + "; ".join(mismatches[:6]))
    return "checked"


async def start(dut, watchdog=200_000, **config):
    env = HnfEnv(dut, watchdog=watchdog)
    await env.bring_up(**config)
    return env


async def finish(env, limit=40_000):
    await env.drain(limit)
    arrays_status(env)
    env.scoreboard.final_check()
    env.log.info(f"{env.scoreboard.checked_responses} responses checked in {env.cycle} cycles")


async def read(env, requester, opcode, addr, **fields):
    """Issue one read, wait for its CompAck and, where the RAM names are known, check the arrays."""
    txn = env.requesters[requester].read(opcode, addr, **fields)
    await env.wait_done([txn], limit=5_000)
    if ARRAY_PATHS is not None:
        await env.drain()
        arrays_status(env)
    return txn


# Events compared around one request, eight counters' worth
FLOW_EVENTS = ["PIPE_COMPLETE", "SLC_FILL", "SLC_EVICT", "MEM_WRITE", "SLC_HIT", "SLC_MISS", "SNP_SENT", "SF_ALLOC"]


async def select_events(env, names=FLOW_EVENTS):
    for counter, name in enumerate(names):
        await env.apb.write(env.regs.SHN_EVT_SEL(counter), env.regs[f"SHN_EVT_{name}"])
    env.counted_events = list(names)


async def read_events(env):
    return {name: await env.apb.read(env.regs.SHN_EVT_CNT(counter))
            for counter, name in enumerate(env.counted_events)}


async def step(env, requester, opcode, addr, events=False, **fields):
    """One request alone on the node: wait for it, drain, compare the arrays and, with events, compare
    the counters' increments over the request with the model's."""
    if events:
        before = await read_events(env)
        predicted = dict(env.model.events)
    agent = env.requesters[requester]
    if opcode.startswith("Read"):
        txn = agent.read(opcode, addr, **fields)
    else:
        txn = agent.request(opcode, addr, **fields)
    await env.wait_done([txn], limit=5_000)
    await env.drain()
    if ARRAY_PATHS is not None:
        arrays_status(env)
    if events:
        await env.wait_cycles(8)
        after = await read_events(env)
        wrong = []
        for name in env.counted_events:
            if name == "PIPE_COMPLETE" and not txn.plan.passes_given:
                continue
            got = (after[name] - before[name]) & 0xFFFF_FFFF
            want = env.model.events[name] - predicted.get(name, 0)
            if got != want:
                wrong.append(f"{name} counted {got}, model {want}")
        expect(not wrong, f"{txn}: events " + ", ".join(wrong))
    return txn


async def set_way_mask(env, part_id, mask):
    await env.apb.write(env.regs.SHN_PART_SEL, part_id)
    await env.apb.write(env.regs.SHN_PART_WAY_MASK, mask)
    env.config.way_masks[part_id] = mask


async def set_capacity(env, part_id, limit):
    await env.apb.write(env.regs.SHN_PART_SEL, part_id)
    await env.apb.write(env.regs.SHN_PART_CAP_LIMIT, limit)
    env.config.cap_limits[part_id] = limit


async def own_line(env, requester, addr, dirty=True):
    """The requester reads the line as the only holder (UC) and, if dirty, writes it (UD)."""
    agent = env.requesters[requester]
    await step(env, requester, "ReadShared", addr)
    expect(agent.state(addr >> 6) == ST_UC, f"cluster {requester} got {addr:#x} in state "
           f"{agent.state(addr >> 6)}, not UC, so the setup is wrong")
    if dirty:
        agent.store(addr >> 6, env.rng.getrandbits(512))


async def put_in_slc(env, addr, dirty, keeper=30, part_id=0):
    """Leave the line in the SLC, clean or dirty, with no cluster holding it."""
    await own_line(env, keeper, addr, dirty)
    await step(env, keeper, "WriteBackFull" if dirty else "WriteEvictFull", addr, part_id=part_id)
    slc_set, way = env.model.slc.lookup(addr >> 6)
    expect(way is not None and env.model.slc.row(slc_set)[way].dirty == int(dirty),
           f"the model does not hold {addr:#x} {'dirty' if dirty else 'clean'} in the SLC after the setup")


async def fill_slc_set(env, addr, dirty, tag_base=0x5A00, part_id=0):
    """Fill every way of the line's SLC set with other lines."""
    geo = env.model.geo
    slc_set = geo.slc_set(addr >> 6)
    for index in range(16):
        other = geo.slc_line(slc_set, tag_base + index) << 6
        await put_in_slc(env, other, dirty, keeper=16 + index % 14, part_id=part_id)


def expect(condition, text):
    if not condition:
        raise AssertionError(text)


def sf_set_lines(env, sf_set, count, tag_base=0x2000):
    geo = env.model.geo
    return [geo.sf_line(sf_set, tag_base + index) << 6 for index in range(count)]


__all__ = ["ST_I", "ST_SC", "ST_UC", "ST_UD", "start", "finish", "read", "expect", "sf_set_lines",
           "arrays_status", "step", "select_events", "read_events", "set_way_mask", "set_capacity", "own_line",
           "put_in_slc", "fill_slc_set", "FLOW_EVENTS"]
