"""Memory nodes that answer a write with an error."""

import cocotb

from hnf_common import expect, finish, put_in_slc, start, step
from hnf_model import ERRK_MEM_ERR

ADDR = 0x0000_0D1E_5A40
REQUESTER = 33


@cocotb.test()
async def clean_shared_write_answered_with_error(dut):
    """CleanShared writes a dirty SLC line to memory, which answers NDERR.

    The error makes a memory-error record, and the CleanShared's Comp carries what the model
    predicts for a mapped address."""
    env = await start(dut)
    await put_in_slc(env, ADDR, dirty=True)
    for node in env.memory:
        node.write_error_rate = 1.0

    await step(env, REQUESTER, "CleanShared", ADDR)
    errors = sum(node.write_errors for node in env.memory)
    expect(errors == 1, f"the memory nodes answered {errors} writes with an error, expected the CleanShared's one")
    count = await env.apb.read(env.regs.SHN_ERR_COUNT(ERRK_MEM_ERR))
    expect(count == 1, f"ERR_COUNT of memory errors is {count}, expected 1")
    await finish(env)
