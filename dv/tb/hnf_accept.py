"""Measurement probes and extra stimulus for the acceptance, power, link and corner-case tests."""

from cocotb.triggers import ReadOnly, RisingEdge

from hnf_common import expect
from hnf_flits import BE_ALL, DAT, DAT_OP, P, REQ, REQ_OP, RSP, RSP_OP, beat_data, unpack
from hnf_links import generate_block, value_of
from hnf_power import power_up_group

N_UNIT = P["N_UNIT"]
UNIT_NAMES = ["ingress", "poc", "pipe", "sf", "data", "snoop", "mem", "dbuf", "atom", "part", "cfg"]


def made_by(test):
    """Where a figure comes from; test is a module of dv/tb, or names its suite (tb_small/...)."""
    return f"measured by make test, dv/{test if '/' in test.split('::')[0] else 'tb/' + test}"


# Clock enables
_enable_pins = []


def clock_enables(dut):
    """The enable pin of every unit clock gate, read at the gate cell's port."""
    if not _enable_pins:
        _enable_pins.extend(generate_block(dut.u_dut, "g_cg", unit).u_cg.en_i for unit in range(N_UNIT))
    return [value_of(pin) for pin in _enable_pins]


async def cycles_until_enables_low(env, limit):
    """Cycles from now until every unit enable has been sampled low, or None after limit cycles."""
    for cycle in range(limit + 1):
        await ReadOnly()
        enables = clock_enables(env.dut)
        if all(enable == 0 for enable in enables):
            return cycle, enables
        await RisingEdge(env.clock)
    return None, clock_enables(env.dut)


# Channel activity
class FlitLog:
    """Cycles at which an outbound channel delivered a flit to the testbench."""

    def __init__(self, link):
        self.cycles = []
        handler = link.handler

        def logged(flit, cycle):
            self.cycles.append(cycle)
            handler(flit, cycle)

        link.handler = logged

    def busy_fraction(self, first, last):
        beats = sum(1 for cycle in self.cycles if first <= cycle <= last)
        return beats, beats / (last - first + 1)


class RequestLog:
    """Cycles at which REQ flits entered the node, and which of them were retried."""

    def __init__(self, env):
        self.sent = []
        self.retried = 0
        scoreboard = env.scoreboard
        request_sent = scoreboard.request_sent
        retry = scoreboard.retry

        def on_sent(txn, cycle):
            self.sent.append(cycle)
            request_sent(txn, cycle)

        def on_retry(txn, flit, cycle):
            self.retried += 1
            retry(txn, flit, cycle)

        scoreboard.request_sent = on_sent
        scoreboard.retry = on_retry


# Register access
async def waygroup_status(env):
    regs = env.regs
    value = await env.apb.read(regs.SHN_WAYGRP_STATUS)
    off = value & regs.SHN_WAYGRP_STATUS_OFF_MASK
    busy = (value & regs.SHN_WAYGRP_STATUS_BUSY_MASK) >> regs.SHN_WAYGRP_STATUS_BUSY_SHIFT
    return off, busy


def ram_states(dut):
    value = int(dut.sram_pwr_o.value)
    return [(value >> (2 * group)) & 3 for group in range(P["N_RAM_GRP"])]


# Raw requests outside the agents
class RawPort:
    """A requester whose answers the test reads itself, for requests the agents do not drive.

    The agent's own handlers are set aside for this node ID, so its messages are not checked
    against the model and the test must check them."""

    def __init__(self, env, nid):
        self.env = env
        self.nid = nid
        self.flits = []
        agent = env.requesters[nid]
        agent.on_rsp = self._take
        agent.on_dat = lambda flit, cycle, origin="node": self._take(flit, cycle, origin)

    def _take(self, flit, cycle, origin="node"):
        self.flits.append((cycle, origin, flit))

    def send_request(self, opcode, addr, txn_id, size=6, atomic_op=0, exp_comp_ack=0, qos=0):
        word = REQ.pack(qos=qos, tgt_id=self.env.node_id, src_id=self.nid, txn_id=txn_id, opcode=REQ_OP[opcode],
                        size=size, addr=addr, allow_retry=1, pcrd_type=0, atomic_op=atomic_op,
                        exp_comp_ack=exp_comp_ack)
        self.env.req_link.send(word)

    def send_data(self, dbid, data, be, qos=0):
        for beat in range(2):
            word = DAT.pack(qos=qos, tgt_id=self.env.node_id, src_id=self.nid, txn_id=dbid,
                            opcode=DAT_OP["NonCopyBackWrData"], resp=0, data_id=beat,
                            be=(be >> (32 * beat)) & BE_ALL, data=beat_data(data, beat))
            self.env.dat_link.send(word)

    def send_ack(self, dbid, qos=0):
        word = RSP.pack(qos=qos, tgt_id=self.env.node_id, src_id=self.nid, txn_id=dbid, opcode=RSP_OP["CompAck"])
        self.env.rsp_link.send(word)

    async def wait_for(self, name, txn_id=None, count=1, limit=5_000):
        start = self.env.cycle
        while True:
            found = [entry for entry in self.flits
                     if entry[2].opname() == name and (txn_id is None or entry[2]["txn_id"] == txn_id)]
            if len(found) >= count:
                return found
            expect(self.env.cycle - start < limit, f"node {self.nid}: no {name} within {limit} cycles; "
                   f"got {[e[2] for e in self.flits]}")
            await RisingEdge(self.env.clock)


def line_from_beats(flits):
    data = 0
    for _, _, flit in flits:
        data |= flit["data"] << (flit["data_id"] * P["DATA_W"])
    return data


__all__ = ["clock_enables", "cycles_until_enables_low", "FlitLog", "RequestLog", "waygroup_status",
           "ram_states", "RawPort", "line_from_beats", "made_by", "unpack", "UNIT_NAMES"]


# Way groups in the model
def model_power_up_group(env, group):
    power_up_group(env.model, group)


def lines_in_group(env, group):
    """(line, dirty) of every valid model SLC way in the group."""
    slc = env.model.slc
    found = []
    for set_index, row in slc.sets.items():
        for way in range(4 * group, 4 * group + 4):
            if row[way].valid:
                found.append((slc.line_of(set_index, way), row[way].dirty))
    return found


async def wait_group_state(env, group, off, limit=200_000, poll=16):
    """Poll WAYGRP_STATUS until group's OFF bit is off and BUSY is clear; returns the cycles taken."""
    start = env.cycle
    while True:
        status_off, busy = await waygroup_status(env)
        if ((status_off >> group) & 1) == off and not (busy >> group) & 1:
            return env.cycle - start
        expect(env.cycle - start < limit, f"way group {group} not {'OFF' if off else 'on'} after {limit} "
               f"cycles (OFF {status_off:#x}, BUSY {busy:#x}); {env.scoreboard.memory_writes_seen} memory "
               f"writes so far, {len(env.scoreboard.write_log)} expected writes not seen")
        await env.wait_cycles(poll)


async def set_off_req(env, mask):
    await env.apb.write(env.regs.SHN_WAYGRP_CTRL, mask)
    env.scoreboard.off_request(mask)


def slc_set_lines(env, slc_set, count, tag_base=0x3000):
    """Byte addresses of count lines that share one SLC set."""
    geo = env.model.geo
    return [geo.slc_line(slc_set, tag_base + index) << 6 for index in range(count)]



async def reset_node(env, cycles=6):
    """The environment's reset steps, but rst_ni rises between clock edges, so that the first cycle
    after it is a whole cycle."""
    from cocotb.triggers import FallingEdge
    from hnf_model import reset_regions
    dut = env.dut
    env.in_reset = True
    dut.rst_ni.value = 0
    for link in env.inbound:
        link.reset()
        link.flitv.value = 0
        link.flitpend.value = 0
        link.valid_q = 0
        link.pend_q = 0
    for link in env.outbound:
        link.set_up(False)
        link.lnkup.value = 0
        link.up_q = False
        if link.lcrdv is not None:
            link.lcrdv.value = 0
            link.lcrdv_q = 0
    env.timers.clear()
    for agent in env.requesters.values():
        agent.reset()
    for node in env.memory:
        node.reset()
    env.scoreboard.reset()
    # The scoreboard's reset keeps completing passes and expected memory writes from before the
    # reset, which would land in the fresh model afterwards, so they are dropped here as well.
    env.scoreboard.pending.clear()
    env.scoreboard.write_log.clear()
    env.scoreboard.writes_in_memory.clear()
    env.model.reset_arrays()
    env.config.dmt_en = True
    env.config.dct_en = True
    env.config.instr_alloc_en = False
    env.config.regions = reset_regions()
    for _ in range(cycles):
        await RisingEdge(env.clock)
    await FallingEdge(env.clock)
    dut.rst_ni.value = 1
    # Reset ends at the third rising edge after rst_ni rises (Reset), so the caller's next edge
    # starts the first cycle after it
    await RisingEdge(env.clock)
    await RisingEdge(env.clock)
    env.in_reset = False
    for link in env.outbound:
        link.set_up(True)
