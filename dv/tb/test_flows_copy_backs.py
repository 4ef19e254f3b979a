"""Full copy-backs at the top level, one test per row of the deciding-pass table and data case."""

import cocotb

from hnf_accept import cycles_until_enables_low
from hnf_common import (ST_I, ST_UC, ST_UD, expect, fill_slc_set, finish, own_line, select_events, set_way_mask,
                        start, step)

WRITER = 3
ADDR = 0x0000_2468_ACC0
NO_WAY_PART = 5
PARTIAL_ENABLES = 0x0F0F_00FF_0000_FFFF
IDLE_LIMIT = 200

# name: (request, SLC before, the writer's state when it sends the data)
ROWS = {
    "write_back_full_hit_clean": ("WriteBackFull", "clean", ST_UD),
    "write_back_full_hit_dirty": ("WriteBackFull", "dirty", ST_UD),
    "write_back_full_miss_free_way": ("WriteBackFull", "miss", ST_UD),
    "write_back_full_miss_clean_victim": ("WriteBackFull", "clean_set", ST_UD),
    "write_back_full_miss_dirty_victim": ("WriteBackFull", "dirty_set", ST_UD),
    "write_back_full_no_way": ("WriteBackFull", "no_way", ST_UD),
    "write_back_full_clean_data_hit_clean": ("WriteBackFull", "clean", ST_UC),
    "write_back_full_clean_data_hit_dirty": ("WriteBackFull", "dirty", ST_UC),
    "write_back_full_clean_data_miss": ("WriteBackFull", "miss", ST_UC),
    "write_back_full_clean_data_no_way": ("WriteBackFull", "no_way", ST_UC),
    "write_back_full_lost_line_hit_dirty": ("WriteBackFull", "dirty", ST_I),
    "write_back_full_lost_line_miss": ("WriteBackFull", "dirty_set", ST_I),
    "write_back_full_lost_line_no_way": ("WriteBackFull", "no_way", ST_I),
    "write_evict_full_hit_clean": ("WriteEvictFull", "clean", ST_UC),
    "write_evict_full_hit_dirty": ("WriteEvictFull", "dirty", ST_UC),
    "write_evict_full_miss_free_way": ("WriteEvictFull", "miss", ST_UC),
    "write_evict_full_miss_dirty_victim": ("WriteEvictFull", "dirty_set", ST_UC),
    "write_evict_full_no_way": ("WriteEvictFull", "no_way", ST_UC),
    "write_evict_full_dirty_data_hit_clean": ("WriteEvictFull", "clean", ST_UD),
    "write_evict_full_dirty_data_miss": ("WriteEvictFull", "clean_set", ST_UD),
    "write_evict_full_dirty_data_no_way": ("WriteEvictFull", "no_way", ST_UD),
    "write_evict_full_lost_line_hit_clean": ("WriteEvictFull", "clean", ST_I),
    "write_evict_full_lost_line_miss": ("WriteEvictFull", "miss", ST_I),
    "write_clean_full_hit_clean": ("WriteCleanFull", "clean", ST_UD),
    "write_clean_full_hit_dirty": ("WriteCleanFull", "dirty", ST_UD),
    "write_clean_full_miss_dirty_victim": ("WriteCleanFull", "dirty_set", ST_UD),
    "write_clean_full_no_way": ("WriteCleanFull", "no_way", ST_UD),
    "write_clean_full_clean_data_miss": ("WriteCleanFull", "miss", ST_UC),
    "write_clean_full_lost_line_hit_dirty": ("WriteCleanFull", "dirty", ST_I),
}


async def copy_back_row(dut, opcode, slc, state):
    env = await start(dut)
    await select_events(env)
    agent = env.requesters[WRITER]
    line = ADDR >> 6
    part_id = 0

    # The SLC, and the writer holding the line
    if slc in ("clean", "dirty"):
        # WriteCleanFull leaves the line in the SLC while the writer keeps it in UC
        await own_line(env, WRITER, ADDR, dirty=slc == "dirty")
        await step(env, WRITER, "WriteCleanFull", ADDR)
        slc_set, way = env.model.slc.lookup(line)
        expect(way is not None and env.model.slc.row(slc_set)[way].dirty == int(slc == "dirty"),
               "the setup did not leave the line in the SLC as the row needs")
    else:
        if slc in ("clean_set", "dirty_set"):
            await fill_slc_set(env, ADDR, dirty=slc == "dirty_set")
        if slc == "no_way":
            await set_way_mask(env, NO_WAY_PART, 0)
            part_id = NO_WAY_PART
        await own_line(env, WRITER, ADDR, dirty=False)

    # The writer's state when the data leaves
    if state == ST_UD:
        agent.store(line, env.rng.getrandbits(512))
    elif state == ST_I:
        agent.lines.pop(line, None)
    expect(agent.state(line) == state, f"the writer holds state {agent.state(line)}, the row needs {state}")

    txn = await step(env, WRITER, opcode, ADDR, events=True, part_id=part_id, be=PARTIAL_ENABLES)
    fill = txn.plan.fill
    if slc in ("clean_set", "dirty_set"):
        expect(fill is not None and fill[3] is not None, f"the model evicted no victim for {txn}")
    if slc == "no_way":
        expect(fill is not None and fill[2] is None, f"the model found a way for {txn}")

    # Read the line back from an I/O requester; the scoreboard checks where the data comes from
    await step(env, 33, "ReadOnce", ADDR)
    await finish(env)
    await expect_idle(env)


async def expect_idle(env):
    """Every unit goes idle, so no tracker, write-back queue entry or line buffer stays held."""
    waited, enables = await cycles_until_enables_low(env, IDLE_LIMIT)
    expect(waited is not None, f"unit clock enables {enables} still high {IDLE_LIMIT} cycles after the flow")


def row_test(name, opcode, slc, state, module=__name__):
    async def run(dut):
        await copy_back_row(dut, opcode, slc, state)

    run.__doc__ = f"{opcode}, SLC {slc}, data in state {['I', 'SC', 'UC', 'UD'][state]}"
    run.__module__ = module
    run.__qualname__ = name
    return cocotb.test(name=name)(run)


for _name, (_opcode, _slc, _state) in ROWS.items():
    globals()[_name] = row_test(_name, _opcode, _slc, _state)
