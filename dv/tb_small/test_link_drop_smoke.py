"""The memory partner resets in mid-traffic: a link-drop record, the interrupt, and a clean run after
the node's reset."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from hnf_common import expect, finish, start
from hnf_env import N_IO
from hnf_model import ERRK_LINK

READS = 24
LATENCY = (150, 200)
DOWN_CYCLES = 20
MEM_REQ = 0x08
MEM_DAT_OUT = 0x10
READ = 0x20


async def wait_for(env, condition, limit, text):
    for _ in range(limit):
        await RisingEdge(env.clock)
        if condition():
            return
    raise AssertionError(text)


@cocotb.test()
async def memory_partner_reset_with_reads_in_flight(dut):
    env = await start(dut, dmt=False)
    regs = env.regs
    for node in env.memory:
        node.latency = LATENCY
    sent_nodes = set()
    requests = []

    # Reads to the node that miss, spread over the memory nodes, held by memory for a while
    for index in range(READS):
        addr = 0x4000_0000 + 0x1_0000 * index + 0x100 * index
        requests.append(env.requesters[32 + index % N_IO].read("ReadNoSnp", addr))
        sent_nodes.add(env.config.mem_node(addr))
    await wait_for(env, lambda: sum(node.reads for node in env.memory) >= READS // 2, 2_000,
                   "memory never saw half of the reads")

    # The memory partner resets: both link-ups fall in one cycle, and what it held is gone
    for node in env.memory:
        node._read_data = lambda flit, cycle: None
    env.mem_rsp_link.queue.clear()
    env.mem_dat_link.queue.clear()
    # The pins fall first and the receivers' own state a cycle later, so that a flit sent in the
    # last cycle of the old link is not taken for one sent while it was down
    await FallingEdge(env.clock)
    for link in (env.mem_req, env.mem_dat_out):
        link.enabled = False
        link.lnkup.value = 0
    await RisingEdge(env.clock)
    for link in (env.mem_req, env.mem_dat_out):
        link.set_up(False)
    await RisingEdge(env.clock)
    await ReadOnly()
    expect(int(dut.mem_rsp_in_lnkup_o.value) == 0 and int(dut.mem_dat_in_lnkup_o.value) == 0,
           "the memory inbound link-ups stayed high after the partner's reset")
    for _ in range(DOWN_CYCLES):
        await RisingEdge(env.clock)
    for link in (env.mem_req, env.mem_dat_out):
        link.enabled = True
    await wait_for(env, lambda: int(dut.mem_dat_in_lnkup_o.value) == 1, 200,
                   "mem_dat_in link-up did not rise again after the partner came back")

    # One record: both memory channels, a read, and only nodes that had reads
    status = await env.apb.read(regs.SHN_ERR_STATUS(ERRK_LINK))
    info = await env.apb.read(regs.SHN_ERR_INFO(ERRK_LINK))
    addr_lo = await env.apb.read(regs.SHN_ERR_ADDR_LO(ERRK_LINK))
    addr_hi = await env.apb.read(regs.SHN_ERR_ADDR_HI(ERRK_LINK))
    count = await env.apb.read(regs.SHN_ERR_COUNT(ERRK_LINK))
    irq = await env.apb.read(regs.SHN_IRQ_STATUS)
    env.log.info(f"link-drop record: status {status:#x} count {count} info {info:#04x} "
                 f"nodes {addr_lo:#04x}")
    expect(status == 0x1 and count == 1, f"link-drop record status {status:#x}, count {count}")
    expect(info == MEM_REQ | MEM_DAT_OUT | READ, f"link-drop info {info:#04x}, expected 0x38")
    node_mask = sum(1 << node for node in sent_nodes)
    expect(addr_lo != 0 and (addr_lo & ~node_mask) == 0 and addr_hi == 0,
           f"link-drop nodes {addr_hi:#x}:{addr_lo:#x}, reads went to {node_mask:#x}")
    expect(irq & (1 << ERRK_LINK), f"IRQ_STATUS {irq:#x} without the link-drop bit")
    expect(int(dut.irq_err_o.value) == 1, "irq_err_o low with a link-drop record")
    expect(not all(txn.done.is_set() for txn in requests), "every read completed, so nothing was lost")

    # Only the node's reset clears it, and the node then runs clean
    for node in env.memory:
        del node._read_data
        node.latency = (20, 20)
    await env.reset(cycles=5)
    await env.wait_link_up()
    await env.configure(dmt=False)
    status = await env.apb.read(regs.SHN_ERR_STATUS(ERRK_LINK))
    expect(status == 0, f"link-drop record status {status:#x} after the reset")
    expect(int(dut.irq_err_o.value) == 0, "irq_err_o high after the reset")
    again = [env.requesters[32 + index % N_IO].read("ReadNoSnp", 0x5000_0000 + 0x140 * index)
             for index in range(READS)]
    await env.wait_done(again, limit=5_000)
    await finish(env)
    status = await env.apb.read(regs.SHN_ERR_STATUS(ERRK_LINK))
    expect(status == 0, f"a link-drop record after the clean run, status {status:#x}")
