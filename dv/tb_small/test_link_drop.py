"""Link partners that reset under the node: link-drop records, relinking, and the node reset after lost work."""

import heapq
import itertools

import cocotb
from cocotb.triggers import RisingEdge

from hnf_common import expect, finish, put_in_slc, start
from hnf_flits import RSP, RSP_OP, unpack
from hnf_model import ERRK_LINK
from test_random_mix import REGIONS, MixSource

# Link-drop info bits
RSP_OUT, SNP_OUT, DAT_OUT, MEM_REQ, MEM_DAT_OUT, READ, WRITE, TRACKER = (1 << bit for bit in range(8))
MESH_CHANNELS = RSP_OUT | SNP_OUT | DAT_OUT
MEMORY_CHANNELS = MEM_REQ | MEM_DAT_OUT

MESH_REPORT_CYCLES = 5
MEMORY_REPORT_CYCLES = 5
# A tracker retires within 16 cycles of its last message; one more covers our count of that cycle
RETIRE_CYCLES = 17
DOWN_CYCLES = 20
CREDIT_CYCLES = 20
OPEN_LIMIT = 40
INBOUND_MESH = ("req", "rsp_in", "dat_in")
INBOUND_MEMORY = ("mem_rsp_in", "mem_dat_in")
MESH_FLITPEND = ("rsp_out_flitpend_o", "snp_out_flitpend_o", "dat_out_flitpend_o")


class Probe:
    """Port values of every cycle, read in the testbench's step after the links have sampled.

    The step runs at a rising edge, where the node's outputs still show the cycle that the edge
    ends, so a value read in step s belongs to cycle s - 1. Cycle s is the one whose inputs step s
    drives."""

    def __init__(self, env):
        self.env = env
        self.cycles = {}
        self.running = True
        # The drain waits for an empty timer list, so a clean run stops the probe first
        env.probe = self
        dut = env.dut
        self.signals = {link.name: link.read_lnkup for link in env.inbound}
        self.signals.update({f"{link.name}_lcrdv": link.read_lcrdv for link in env.inbound})
        for name in ("irq_err_o", "qacceptn_o", "mem_req_flitpend_o") + MESH_FLITPEND:
            handle = getattr(dut, name)
            self.signals[name] = lambda handle=handle: int(handle.value) if handle.value.is_resolvable else None
        env.at(env.cycle + 1, self._sample)

    def _sample(self, cycle):
        if not self.running:
            return
        self.cycles[cycle - 1] = {name: read() for name, read in self.signals.items()}
        self.env.at(cycle + 1, self._sample)

    def value(self, cycle, name):
        return self.cycles.get(cycle, {}).get(name)

    def first(self, name, value, start, end):
        """The first cycle from start to end in which the signal had this value, or None."""
        for cycle in range(start, end + 1):
            if self.value(cycle, name) == value:
                return cycle
        return None

    def count(self, name, start, end):
        return sum(1 for cycle in range(start, end + 1) if self.value(cycle, name) == 1)


class MemoryRequest:
    def __init__(self, node, flit, txn):
        name = flit.opname()
        self.node = node
        self.txn = txn
        if name.startswith("Write"):
            self.kind = "write"
        elif flit["return_nid"] != flit["src_id"]:
            self.kind = "direct read"
        else:
            self.kind = "read"


class Partner:
    """One link partner of the node. It can lower its link-ups and raise them again with fresh
    credits, and on a reset it forgets the credits and the flits that it had not yet sent."""

    def __init__(self, env, side):
        self.env = env
        if side == "memory":
            self.outbound = [env.mem_req, env.mem_dat_out]
            self.inbound = [env.mem_rsp_link, env.mem_dat_link]
        else:
            self.outbound = [env.rsp_out, env.snp_out, env.dat_out]
            self.inbound = [env.req_link, env.rsp_link, env.dat_link]

    def lower(self, cycle, links=None):
        for link in links or self.outbound:
            link.enabled = False
            link.set_up(False)
            link.held.clear()
        # The partner is in reset from here and sends nothing until it is up again
        for link in self.inbound:
            link.queue.clear()
            link.credits = 0
            link.blocked = True

    def lift(self, cycle, links=None):
        for link in links or self.outbound:
            link.enabled = True
            link.set_up(True)
        if all(link.up for link in self.outbound):
            for link in self.inbound:
                link.blocked = False


class MemoryPartner(Partner):
    """The memory partner, which can hold its answers back and keeps a list of the requests that
    it has not answered."""

    def __init__(self, env):
        super().__init__(env, "memory")
        self.holding = False
        self.held = []
        self.open = {}
        self.lost = set()
        self.late_beats = []
        self.beats_at_fall = []
        self.fall_cycle = None
        self.on_request = []
        for node in env.memory:
            node.on_req = self._taking(node, node.on_req)
        self._rsp_send = env.mem_rsp_link.send
        self._dat_send = env.mem_dat_link.send
        self._route_direct = env.route_direct
        env.mem_rsp_link.send = self._send_rsp
        env.mem_dat_link.send = self._send_dat
        env.route_direct = self._direct
        handler = env.mem_dat_out.handler

        def on_write_beat(flit, cycle):
            key = (env.mem_write_node.get(flit["txn_id"], flit["tgt_id"]), flit["txn_id"])
            if key in self.lost:
                self.late_beats.append(f"{cycle}: {flit}")
                return
            handler(flit, cycle)

        env.mem_dat_out.handler = on_write_beat

        # Write beats may still be on the port in the cycle of the fall and the next one. The
        # partner is in reset by then and loses them, so the link does not report them.
        sample = env.mem_dat_out.sample

        def sample_beats(cycle):
            link = env.mem_dat_out
            if (not link.up and self.fall_cycle is not None and cycle <= self.fall_cycle + 2
                    and link.read_flitv() == 1):
                self.beats_at_fall.append(cycle - 1)
                return
            sample(cycle)

        env.mem_dat_out.sample = sample_beats

    def lower(self, cycle, links=None):
        if self.env.mem_dat_out in (links or self.outbound):
            self.fall_cycle = cycle
        super().lower(cycle, links)

    def _taking(self, node, on_req):
        def taken(flit, cycle):
            txn = None
            if flit.opname().startswith("Read") and flit["return_nid"] != flit["src_id"]:
                agent = self.env.requesters.get(flit["return_nid"])
                txn = agent.outstanding.get(flit["return_txn_id"]) if agent else None
            self.open[(node.number, flit["txn_id"])] = MemoryRequest(node.number, flit, txn)
            self.lost.discard((node.number, flit["txn_id"]))
            on_req(flit, cycle)
            for action in self.on_request:
                action(node.number, flit, cycle)

        return taken

    def _send_rsp(self, word, callback=None):
        flit = unpack("RSP", word)
        key = (flit["src_id"], flit["txn_id"])

        def taken(cycle):
            self.open.pop(key, None)
            if callback:
                callback(cycle)

        self._pass(self._rsp_send, word, taken, flit["src_id"])

    def _send_dat(self, word, callback=None):
        flit = unpack("DAT", word)
        key = (flit["src_id"], flit["dbid"])

        def taken(cycle):
            if flit["data_id"] == 1:
                self.open.pop(key, None)
            if callback:
                callback(cycle)

        self._pass(self._dat_send, word, taken, flit["src_id"])

    def _direct(self, word, origin, cycle):
        if self.holding and origin.startswith("memory"):
            send = lambda word, _: self._route_direct(word, origin, self.env.cycle)  # noqa: E731
            self.held.append((send, word, None, unpack("DAT", word)["src_id"]))
        else:
            self._route_direct(word, origin, cycle)

    def _pass(self, send, word, callback, node):
        if self.holding:
            self.held.append((send, word, callback, node))
        else:
            send(word, callback)

    def release(self, node=None):
        """Send the held answers, or those of one memory node, and stop holding."""
        if node is None:
            held, self.held = self.held, []
            self.holding = False
        else:
            held = [item for item in self.held if item[3] == node]
            self.held = [item for item in self.held if item[3] != node]
        for send, word, callback, _ in held:
            send(word, callback)

    def outstanding(self, fall):
        """Memory nodes with work the node must count at a fall, and those it may count: the direct
        reads whose tracker may or may not have retired."""
        required = optional = 0
        kinds = set()
        maybe_read = False
        for (node, _), request in self.open.items():
            if request.kind != "direct read":
                required |= 1 << node
                kinds.add(request.kind)
                continue
            txn = request.txn
            if txn is None:
                optional |= 1 << node
                maybe_read = True
            elif not txn.done.is_set():
                required |= 1 << node
                kinds.add("read")
            elif txn.done_cycle + RETIRE_CYCLES >= fall:
                optional |= 1 << node
                maybe_read = True
        return required, optional & ~required, kinds, maybe_read

    def forget(self, cycle):
        """The partner's reset: its answers, held or due, and its half-received writes are gone."""
        self.lost |= set(self.open)
        self.open.clear()
        self.held.clear()
        self.holding = False
        env = self.env
        env.timers = [timer for timer in env.timers
                      if not getattr(timer[2], "__qualname__", "").startswith("MemoryNode.")]
        heapq.heapify(env.timers)
        for node in env.memory:
            node.reset()

    def open_summary(self):
        """Open requests by kind and their nodes, leaving out the direct reads that have completed."""
        counts = {}
        nodes = set()
        for request in self.open.values():
            if request.kind == "direct read" and (request.txn is None or request.txn.done.is_set()):
                continue
            counts[request.kind] = counts.get(request.kind, 0) + 1
            nodes.add(request.node)
        return counts, sorted(nodes)


class MeshPartner(Partner):
    """The mesh partner. Its reset makes every requester forget its transactions, and what the node
    sends them afterwards is dropped until the node reset."""

    def __init__(self, env):
        super().__init__(env, "mesh")
        self.dropped = 0
        self.handlers = None

    def forget(self, cycle):
        env = self.env
        self.handlers = [link.handler for link in self.outbound]
        for link in self.outbound:
            link.handler = self._drop
        # A request whose answers are dropped never completes at the scoreboard, so it leaves the
        # order of its line when its tracker retires, and later requests of the line may decide
        scoreboard = env.scoreboard
        lost = {txn for queue in scoreboard.queues.values() for txn in queue}
        retired = scoreboard.tracker_retired

        def tracker_retired(trk):
            owner = scoreboard.live.get(trk)
            retired(trk)
            queue = scoreboard.queues.get(getattr(owner, "line", None))
            if owner in lost and queue is not None and owner in queue:
                queue.remove(owner)

        scoreboard.tracker_retired = tracker_retired
        for agent in env.requesters.values():
            agent.reset()
            agent.hold_acks = False
            agent.held = []
            agent.held_data = []
            agent.held_snoops = []
            agent.stash_pending.clear()
            agent.stash_beats.clear()
            agent.on_rsp = self._drop
            agent.on_dat = self._drop
            agent.on_snp = self._drop
            agent._answer_snoop = self._drop

    def _drop(self, *_):
        self.dropped += 1

    def restore(self):
        self.env.scoreboard.__dict__.pop("tracker_retired", None)
        for link, handler in zip(self.outbound, self.handlers or []):
            link.handler = handler
        for agent in self.env.requesters.values():
            for name in ("on_rsp", "on_dat", "on_snp", "_answer_snoop"):
                agent.__dict__.pop(name, None)
        self.handlers = None


async def at_next_cycle(env, action):
    """Run an action in the testbench's next step, before it drives that cycle's inputs."""
    done = []
    env.at(env.cycle + 1, lambda cycle: done.append((cycle, action(cycle))))
    while not done:
        await RisingEdge(env.clock)
    return done[0]


async def read_record(env):
    regs = env.regs
    return {
        "status": await env.apb.read(regs.SHN_ERR_STATUS(ERRK_LINK)),
        "count": await env.apb.read(regs.SHN_ERR_COUNT(ERRK_LINK)),
        "addr_lo": await env.apb.read(regs.SHN_ERR_ADDR_LO(ERRK_LINK)),
        "addr_hi": await env.apb.read(regs.SHN_ERR_ADDR_HI(ERRK_LINK)),
        "info": await env.apb.read(regs.SHN_ERR_INFO(ERRK_LINK)),
        "irq_status": await env.apb.read(regs.SHN_IRQ_STATUS),
    }


def record_is(record, info, addr, count, overflow):
    problems = []
    status = 1 | (2 if overflow else 0)
    if record["status"] != status:
        problems.append(f"ERR_STATUS {record['status']:#x}, expected {status:#x}")
    if record["count"] != count:
        problems.append(f"ERR_COUNT {record['count']}, expected {count}")
    if record["info"] != info:
        problems.append(f"ERR_INFO {record['info']:#x}, expected {info:#x}")
    if record["addr_lo"] != addr or record["addr_hi"] != 0:
        problems.append(f"ERR_ADDR {record['addr_hi']:#x}_{record['addr_lo']:08x}, expected {addr:#x}")
    if not record["irq_status"] & 1 << ERRK_LINK:
        problems.append("IRQ_STATUS.ERR[5] clear")
    return problems


def no_record(record, cleared=False):
    """Problems with a record that should be empty. Once software has cleared a record, its
    address and info keep the last report, so only the status and the count are read then."""
    problems = []
    for name in ("status", "count") if cleared else ("status", "count", "info", "addr_lo", "addr_hi"):
        if record[name]:
            problems.append(f"{name} {record[name]:#x}")
    if record["irq_status"]:
        problems.append(f"IRQ_STATUS {record['irq_status']:#x}")
    return problems


def inbound_relinked(probe, names, fall, up, exact):
    """The node's inbound link-ups of the partner: high in the cycle of the fall, low from the next
    cycle, high again in the cycle after the side is up (or later where the buffers may still have
    held flits), and then 8 credits."""
    problems = []
    for name in names:
        if probe.value(fall, name) != 1:
            problems.append(f"{name}_lnkup_o {probe.value(fall, name)} in the cycle of the fall ({fall})")
        low = probe.first(name, 0, fall, up + 1)
        if low != fall + 1:
            problems.append(f"{name}_lnkup_o first low in cycle {low}, expected {fall + 1} (fall in {fall})")
            continue
        still_high = [cycle for cycle in range(fall + 1, up + 1) if probe.value(cycle, name) != 0]
        if still_high:
            problems.append(f"{name}_lnkup_o high again in cycles {still_high[:4]} while the side was down "
                            f"(cycles {fall} to {up - 1})")
        rise = probe.first(name, 1, up, max(probe.cycles))
        if rise is None:
            problems.append(f"{name}_lnkup_o never rose after the side came up in cycle {up}")
            continue
        if (exact and rise != up + 1) or rise < up + 1:
            problems.append(f"{name}_lnkup_o rose in cycle {rise}, expected {up + 1} (side up in {up})")
        credits = probe.count(f"{name}_lcrdv", rise, rise + CREDIT_CYCLES)
        if credits != 8:
            problems.append(f"{name} returned {credits} credits in the {CREDIT_CYCLES} cycles after its "
                            f"link-up rose in cycle {rise}, expected 8")
    return problems


def stayed_up(probe, names, start, end):
    return [f"{name}_lnkup_o low in cycle {cycle}" for name in names for cycle in range(start, end + 1)
            if probe.value(cycle, name) != 1][:4]


def irq_deadline(probe, fall, limit):
    """Problems with irq_err_o: low before the fall and high by the deadline."""
    problems = []
    if probe.value(fall - 1, "irq_err_o") != 0:
        problems.append(f"irq_err_o {probe.value(fall - 1, 'irq_err_o')} in the cycle before the fall")
    risen = probe.first("irq_err_o", 1, fall, fall + 40)
    if risen is None or risen > fall + limit:
        problems.append(f"irq_err_o rose in cycle {risen}, the report is due by cycle {fall + limit} "
                        f"(fall in {fall})")
    return problems


def open_requests(env):
    return sum(len(agent.outstanding) for agent in env.requesters.values())


async def issue(env, source, count, stop=None):
    """Up to count requests of the mix, at most OPEN_LIMIT open; returns how many went out."""
    issued = 0
    waited = 0
    while issued < count and not (stop and stop()):
        if open_requests(env) >= OPEN_LIMIT:
            await RisingEdge(env.clock)
            waited += 1
            if waited > 5_000:
                break
            continue
        waited = 0
        if source.issue() is not None:
            issued += 1
        await env.wait_cycles(env.rng.randrange(0, 3))
    return issued


async def node_reset(env, dmt=True, keep_down=()):
    """A node reset in which every agent resets too. The links named in keep_down stay down after
    it. Memory keeps what reached it, so the model takes memory as the memory nodes hold it."""
    await env.reset(cycles=5)
    for link in keep_down:
        link.enabled = False
    scoreboard = env.scoreboard
    scoreboard.pending.clear()
    scoreboard.write_log.clear()
    scoreboard.writes_in_memory.clear()
    await env.wait_link_up()
    await env.configure(dmt=dmt, regions=REGIONS)
    env.model.memory = dict(env.store.lines)


async def clean_run(env, requests=120):
    """A short mix under the model's exact check: every request completes and the drained node
    accepts a stop request."""
    probe = getattr(env, "probe", None)
    if probe is not None:
        probe.running = False
    env.set_backpressure(withhold=0.2, gap=0.1)
    for node in env.memory:
        node.latency = (10, 40)
    source = MixSource(env)
    issued = await issue(env, source, requests)
    expect(issued == requests, f"only {issued} of {requests} requests went out after the reset; "
           f"{env.outstanding_summary()}")
    env.set_backpressure()
    await finish(env, limit=30_000)
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"the drained node answered {answer} to a stop request after the clean run")
    await env.qch.exit()


async def settle_and_deny(env, cycles=1_500):
    await env.wait_cycles(cycles)
    answer = await env.qch.request_stop()
    await env.qch.exit()
    return answer


FRESH_LINES = itertools.count(100)


def line_on_node(node, index):
    """A line of region 0 that maps to the given memory node, away from the mix's lines."""
    return 0x30_0000 + index * 0x800 + node * 0x100


async def fresh_reads(env, count=4):
    """Reads of lines that nothing else touches, to every memory node in turn."""
    txns = [env.requesters[index].read("ReadShared", line_on_node(index % 8, next(FRESH_LINES)))
            for index in range(count)]
    await env.wait_done(txns, limit=5_000)


# Mid-traffic resets of a partner
@cocotb.test()
async def memory_partner_reset_in_mid_traffic(dut):
    """Design review row 77. *Serchio-HNF interface specification*, Links (link drops), Errors (link
    drops) and Reset: the memory partner resets with reads and writes outstanding at known nodes."""
    env = await start(dut, watchdog=400_000, regions=REGIONS)
    env.set_backpressure(withhold=0.2, gap=0.1)
    for node in env.memory:
        node.latency = (10, 60)
    partner = MemoryPartner(env)
    source = MixSource(env)
    await issue(env, source, 150)

    # Hold every memory answer until reads and writes are open at several nodes
    partner.holding = True

    def enough():
        counts, nodes = partner.open_summary()
        return (counts.get("write", 0) and counts.get("read", 0) + counts.get("direct read", 0)
                and len(nodes) >= 3 and len(partner.open) >= 8)

    await issue(env, source, 600, stop=lambda: enough() or open_requests(env) >= OPEN_LIMIT)
    # The mix can fill its open requests with reads before any write reaches memory, so writes to
    # fresh lines, which miss the SLC, go to memory from the I/O requesters until one is held
    for index in range(16):
        if enough():
            break
        agent = env.requesters[32 + index % 4]
        agent.request("WriteNoSnpFull", env.rng.getrandbits(30) << 6, data=env.rng.getrandbits(512))
        await env.wait_cycles(60)
    counts, nodes = partner.open_summary()
    expect(enough(), f"the memory partner holds answers for {counts} at nodes {nodes}, so the stimulus "
           f"did not put reads and writes outstanding at three nodes")

    # The node must have emptied its memory receive buffers, so that the report is due 5 cycles after the fall
    env.set_backpressure(withhold=0.2)
    for _ in range(2_000):
        if all(link.idle() and link.credits == link.depth for link in partner.inbound):
            break
        await RisingEdge(env.clock)
    expect(all(link.credits == link.depth for link in partner.inbound),
           "the node did not return every memory receive credit while memory held its answers")
    probe = Probe(env)
    await env.wait_cycles(4)

    # Fall of both memory link-ups in one cycle, as the partner's reset
    seen = {}

    def fall(cycle):
        seen["work"] = partner.outstanding(cycle)
        partner.lower(cycle)
        partner.forget(cycle)

    fall_cycle, _ = await at_next_cycle(env, fall)
    required, optional, kinds, maybe_read = seen["work"]
    env.log.info(f"memory side fell in cycle {fall_cycle}; held {counts} at nodes {nodes}; must count nodes "
                 f"{required:#04x} ({sorted(kinds)}), may count {optional:#04x}")
    await env.wait_cycles(DOWN_CYCLES)

    # Answers to new requests wait until the fresh credits have been counted
    partner.holding = True
    up_cycle, _ = await at_next_cycle(env, partner.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)
    partner.release()
    problems = []

    # The record, with one memory node and one flag that we may not know of
    unseen_pick = any(probe.value(cycle, "mem_req_flitpend_o") for cycle in range(fall_cycle - 1, fall_cycle + 2))
    record = await read_record(env)
    problems += irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)
    if record["status"] != 1 or record["count"] != 1:
        problems.append(f"ERR_STATUS {record['status']:#x} ERR_COUNT {record['count']}, expected one report")
    info, addr = record["info"], record["addr_lo"]
    flags = (READ if "read" in kinds else 0) | (WRITE if "write" in kinds else 0)
    allowed_flags = flags | (READ if maybe_read or unseen_pick else 0) | (WRITE if unseen_pick else 0)
    if info & ~(READ | WRITE) != MEMORY_CHANNELS or info & flags != flags or info & ~allowed_flags & (READ | WRITE):
        problems.append(f"ERR_INFO {info:#x}, expected channels {MEMORY_CHANNELS:#x} and flags {flags:#x} "
                        f"(flags {allowed_flags:#x} allowed)")
    extra = addr & ~required & ~optional
    if addr & required != required or addr >> 8 or bin(extra).count("1") > int(unseen_pick) or record["addr_hi"]:
        problems.append(f"ERR_ADDR {record['addr_hi']:#x}_{addr:08x}, expected memory nodes {required:#04x}, "
                        f"maybe {optional:#04x}{' and one more' if unseen_pick else ''}")
    if not record["irq_status"] & 1 << ERRK_LINK or not int(dut.irq_err_o.value):
        problems.append(f"IRQ_STATUS {record['irq_status']:#x}, irq_err_o {dut.irq_err_o.value}")
    problems += inbound_relinked(probe, INBOUND_MEMORY, fall_cycle, up_cycle, exact=True)
    problems += stayed_up(probe, INBOUND_MESH, fall_cycle, up_cycle + CREDIT_CYCLES)

    # The node goes on with fresh lines, and its lost work keeps it from stopping
    await fresh_reads(env)
    answer = await settle_and_deny(env)
    if answer != "deny":
        problems.append(f"the node answered {answer} to a stop request with lost memory work")
    if partner.late_beats:
        problems.append(f"write beats of lost writes sent after the fall: {partner.late_beats[:3]}")

    # A second fall reports the lost work again, and the partner stays down across the node reset
    await at_next_cycle(env, lambda cycle: (partner.lower(cycle), partner.forget(cycle)))
    await env.wait_cycles(12)
    record = await read_record(env)
    if record["status"] != 3 or record["count"] != 2:
        problems.append(f"after a second fall ERR_STATUS {record['status']:#x} ERR_COUNT {record['count']}, "
                        f"expected OVERFLOW and a count of 2")
    await node_reset(env, keep_down=partner.outbound)
    probe = Probe(env)
    await env.wait_cycles(30)
    up_cycle, _ = await at_next_cycle(env, partner.lift)
    await env.wait_cycles(30)
    problems += stayed_up(probe, INBOUND_MEMORY, up_cycle - 20, up_cycle + 20)
    problems += [f"after the node reset: {problem}" for problem in no_record(await read_record(env))]
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def mesh_partner_reset_in_mid_traffic(dut):
    """Design review row 73. *Serchio-HNF interface specification*, Links (link drops), Errors (link
    drops) and Reset: the mesh partner resets with trackers live and flits waiting for its channels."""
    env = await start(dut, watchdog=400_000, regions=REGIONS)
    env.set_backpressure(withhold=0.2, gap=0.1)
    for node in env.memory:
        node.latency = (10, 60)
    partner = MeshPartner(env)
    source = MixSource(env)
    await issue(env, source, 150)

    # Keep the mesh credits and the CompAcks back, so that trackers stay live and flits wait
    for link in partner.outbound:
        link.held.add(0)
    for agent in env.requesters.values():
        agent.hold_acks = True
    await issue(env, source, 60, stop=lambda: open_requests(env) >= OPEN_LIMIT)
    env.set_backpressure(withhold=0.2)
    for _ in range(3_000):
        if all(link.idle() and link.credits == link.depth for link in partner.inbound):
            break
        await RisingEdge(env.clock)
    empty = all(link.idle() and link.credits == link.depth for link in partner.inbound)
    held_acks = sum(len(agent.held) for agent in env.requesters.values())
    probe = Probe(env)
    await env.wait_cycles(4)

    def fall(cycle):
        env.log.info(f"cycle {cycle}: the mesh side falls with the node holding {env.rsp_out.outstanding[0]} "
                     f"rsp_out, {env.snp_out.outstanding[0]} snp_out and {env.dat_out.outstanding[0]} dat_out "
                     f"credits")
        partner.lower(cycle)
        partner.forget(cycle)

    fall_cycle, _ = await at_next_cycle(env, fall)
    await env.wait_cycles(DOWN_CYCLES)
    up_cycle, _ = await at_next_cycle(env, partner.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)
    owed = [name for name in MESH_FLITPEND
            if any(probe.value(cycle, name) for cycle in range(fall_cycle - 1, fall_cycle + 2))]
    env.log.info(f"mesh side fell in cycle {fall_cycle} with {held_acks} CompAcks held and flits waiting for "
                 f"{owed}; mesh receive buffers {'empty' if empty else 'not known to be empty'}; "
                 f"{partner.dropped} flits for forgotten transactions dropped by the mesh")
    expect(held_acks and owed, f"{held_acks} CompAcks held and flit-pending high on {owed} after the fall, so "
           f"the stimulus did not leave trackers live and flits owed")

    problems = irq_deadline(probe, fall_cycle, MESH_REPORT_CYCLES)
    problems += record_is(await read_record(env), MESH_CHANNELS | TRACKER, 0, 1, False)
    problems += inbound_relinked(probe, INBOUND_MESH, fall_cycle, up_cycle, exact=empty)
    problems += stayed_up(probe, INBOUND_MEMORY, fall_cycle, up_cycle + CREDIT_CYCLES)
    answer = await settle_and_deny(env)
    if answer != "deny":
        problems.append(f"the node answered {answer} to a stop request with live trackers of the lost mesh")

    await node_reset(env)
    partner.restore()
    problems += [f"after the node reset: {problem}" for problem in no_record(await read_record(env))]
    expect(not problems, "; ".join(problems))
    await clean_run(env)


# A partner that resets while idle
async def idle_partner_reset(dut, side):
    env = await start(dut, regions=REGIONS)
    partner = MemoryPartner(env) if side == "memory" else MeshPartner(env)
    own, other = (INBOUND_MEMORY, INBOUND_MESH) if side == "memory" else (INBOUND_MESH, INBOUND_MEMORY)
    await fresh_reads(env, count=8)
    await env.drain()
    expect(all(all(count == link.depth for count in link.outstanding) for link in partner.outbound
               if link.has_credits), "the node does not hold all of its credits before the idle reset")
    probe = Probe(env)
    await env.wait_cycles(4)
    fall_cycle, _ = await at_next_cycle(env, partner.lower)
    await env.wait_cycles(DOWN_CYCLES)
    up_cycle, _ = await at_next_cycle(env, partner.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)

    problems = inbound_relinked(probe, own, fall_cycle, up_cycle, exact=True)
    problems += stayed_up(probe, other, fall_cycle, up_cycle + CREDIT_CYCLES)
    if probe.first("irq_err_o", 1, fall_cycle - 1, max(probe.cycles)) is not None:
        problems.append("irq_err_o rose after an idle partner's reset")
    problems += no_record(await read_record(env))
    for link in partner.inbound:
        if link.credits != link.depth:
            problems.append(f"{link.name}: the testbench holds {link.credits} credits after the relink")
    expect(not problems, f"{side} partner reset while idle: " + "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def idle_memory_partner_reset(dut):
    """Design review row 70. *Serchio-HNF interface specification*, Links (link drops): an idle memory
    partner resets, the node makes no record, relinks mem_rsp_in and mem_dat_in and works on."""
    await idle_partner_reset(dut, "memory")


@cocotb.test()
async def idle_mesh_partner_reset(dut):
    """Design review row 70. *Serchio-HNF interface specification*, Links (link drops): an idle mesh
    partner resets, the node makes no record, relinks req, rsp_in and dat_in and works on."""
    await idle_partner_reset(dut, "mesh")


# Directed falls with two reads lost at memory nodes 2 and 5
async def two_lost_reads(dut):
    env = await start(dut, dmt=False, regions=REGIONS)
    memory = MemoryPartner(env)
    mesh = MeshPartner(env)
    memory.holding = True
    txns = [env.requesters[3].read("ReadShared", line_on_node(2, 1)),
            env.requesters[4].read("ReadShared", line_on_node(5, 2))]

    # Both memory nodes have answered, and their data is held back
    for _ in range(500):
        if sorted(item[3] for item in memory.held) == [2, 2, 5, 5]:
            break
        await RisingEdge(env.clock)
    expect(sorted(request.node for request in memory.open.values()) == [2, 5],
           f"memory holds {[(r.node, r.kind) for r in memory.open.values()]}, expected reads at nodes 2 and 5")
    expect(sorted(item[3] for item in memory.held) == [2, 2, 5, 5],
           f"memory holds {len(memory.held)} answers, expected the two beats of each read")
    expect(all(request.kind == "read" for request in memory.open.values()), "the reads went by direct transfer")
    probe = Probe(env)
    await env.wait_cycles(8)
    return env, memory, mesh, probe, txns


async def flit_past_link(env, link, word):
    """One flit on an inbound channel, driven past the link model with flit-pending a cycle
    ahead. The model writes its outputs only when they change, so it leaves these alone."""
    def pend(cycle):
        link.flitpend.value = 1

    def send(cycle):
        link.flitv.value = 1
        link.flit.value = word

    def stop(cycle):
        link.flitv.value = 0
        link.flitpend.value = 0

    for action in (pend, send, stop):
        await at_next_cycle(env, action)


async def clear_record(env):
    regs = env.regs
    await env.apb.write(regs.SHN_ERR_STATUS(ERRK_LINK), regs.SHN_ERR_STATUS_VALID | regs.SHN_ERR_STATUS_OVERFLOW)
    await env.apb.write(regs.SHN_IRQ_STATUS, 1 << ERRK_LINK)
    await env.wait_cycles(2)


async def fall_and_rise(env, partners, links=None, down=DOWN_CYCLES, forget=()):
    def fall(cycle):
        for partner in partners:
            partner.lower(cycle, links)
        for partner in forget:
            partner.forget(cycle)

    fall_cycle, _ = await at_next_cycle(env, fall)
    await env.wait_cycles(down)

    def rise(cycle):
        for partner in partners:
            partner.lift(cycle, links)

    up_cycle, _ = await at_next_cycle(env, rise)
    await env.wait_cycles(2 * CREDIT_CYCLES)
    return fall_cycle, up_cycle


@cocotb.test()
async def later_falls_overflow_and_count(dut):
    """Design review row 74. *Serchio-HNF interface specification*, Errors (link drops): reads lost at
    memory nodes 2 and 5 give info 0x38 and address 0x24, a fall of snp_out alone then sets OVERFLOW
    with a count of 2, and after VALID is cleared the next reports fill the record again."""
    env, memory, mesh, probe, _ = await two_lost_reads(dut)
    problems = []

    fall_cycle, _ = await fall_and_rise(env, [memory], forget=[memory])
    problems += [f"memory fall: {p}" for p in irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)]
    problems += [f"memory fall: {p}" for p in record_is(await read_record(env), 0x38, 0x24, 1, False)]

    # The mesh lowers snp_out alone while VALID is set
    fall_cycle, up_cycle = await fall_and_rise(env, [mesh], [env.snp_out])
    problems += [f"snp_out fall: {p}" for p in record_is(await read_record(env), 0x38, 0x24, 2, True)]
    problems += [f"snp_out fall: {p}" for p in inbound_relinked(probe, INBOUND_MESH, fall_cycle, up_cycle, True)]

    # With VALID cleared, the same fall fills the record, and so does the next memory fall
    await clear_record(env)
    fall_cycle, _ = await fall_and_rise(env, [mesh], [env.snp_out])
    problems += [f"second snp_out fall: {p}" for p in irq_deadline(probe, fall_cycle, MESH_REPORT_CYCLES)]
    problems += [f"second snp_out fall: {p}" for p in record_is(await read_record(env), 0x82, 0, 3, False)]
    await clear_record(env)
    fall_cycle, _ = await fall_and_rise(env, [memory], forget=[memory])
    problems += [f"second memory fall: {p}" for p in irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)]
    problems += [f"second memory fall: {p}" for p in record_is(await read_record(env), 0x38, 0x24, 4, False)]

    answer = await settle_and_deny(env, cycles=200)
    if answer != "deny":
        problems.append(f"the node answered {answer} to a stop request with two lost reads")
    await node_reset(env)
    problems += [f"after the node reset: {p}" for p in no_record(await read_record(env))]
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def both_sides_fall_in_one_cycle(dut):
    """Design review row 73. *Serchio-HNF interface specification*, Errors (link drops): with reads lost
    at nodes 2 and 5, both partners fall in one cycle, the memory side's report fills the record and
    the mesh side's report sets OVERFLOW."""
    env, memory, mesh, probe, _ = await two_lost_reads(dut)

    fall_cycle, up_cycle = await fall_and_rise(env, [memory, mesh], forget=[memory])
    problems = irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)
    problems += record_is(await read_record(env), 0x38, 0x24, 2, True)
    problems += inbound_relinked(probe, INBOUND_MEMORY + INBOUND_MESH, fall_cycle, up_cycle, exact=True)
    await node_reset(env)
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def staggered_memory_fall(dut):
    """Design review row 72. *Serchio-HNF interface specification*, Links and Errors (link drops): the
    memory partner lowers mem_req two cycles before mem_dat_out, so only the first cycle is a fall and
    the record names mem_req alone."""
    env, memory, mesh, probe, _ = await two_lost_reads(dut)

    def first(cycle):
        memory.lower(cycle, [env.mem_req])
        memory.forget(cycle)

    def second(cycle):
        memory.lower(cycle, [env.mem_dat_out])

    fall_cycle, _ = await at_next_cycle(env, first)
    await env.wait_cycles(1)
    await at_next_cycle(env, second)

    # A Comp sent past the link model while the node's link-up is low is dropped with code 5. It
    # comes after the link-drop report is due, so that its own report cannot stand in for it.
    await env.wait_cycles(MEMORY_REPORT_CYCLES + 3)
    comp = RSP.pack(tgt_id=env.node_id, src_id=0, txn_id=0x7F, opcode=RSP_OP["Comp"])
    await flit_past_link(env, env.mem_rsp_link, comp)
    await env.wait_cycles(DOWN_CYCLES - MEMORY_REPORT_CYCLES - 8)
    up_cycle, _ = await at_next_cycle(env, memory.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)
    problems = irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)
    problems += record_is(await read_record(env), MEM_REQ | READ, 0x24, 1, False)
    problems += inbound_relinked(probe, INBOUND_MEMORY, fall_cycle, up_cycle, exact=True)
    regs = env.regs
    status = await env.apb.read(regs.SHN_ERR_STATUS(regs.SHN_ERR_PROTOCOL))
    info = await env.apb.read(regs.SHN_ERR_INFO(regs.SHN_ERR_PROTOCOL))
    if not status & regs.SHN_ERR_STATUS_VALID or info & 0xF != regs.SHN_PERR_LINK_OVERFLOW:
        problems.append(f"protocol record status {status:#x} info {info:#x} after a Comp sent while "
                        f"mem_rsp_in_lnkup_o was low, expected code 5")
    await node_reset(env)
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def partners_reset_while_stopped(dut):
    """Design review row 70. *Serchio-HNF interface specification*, Links (link drops), Errors (link
    drops) and Power (Q-channel): both partners reset while the node is stopped, with no record, and
    the node relinks their channels before it runs again."""
    env = await start(dut, regions=REGIONS)
    memory = MemoryPartner(env)
    mesh = MeshPartner(env)
    await fresh_reads(env, count=8)
    await env.drain()
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"the idle node answered {answer} to a stop request")
    probe = Probe(env)
    await env.wait_cycles(4)
    fall_cycle, up_cycle = await fall_and_rise(env, [memory, mesh])
    problems = inbound_relinked(probe, INBOUND_MEMORY + INBOUND_MESH, fall_cycle, up_cycle, exact=True)
    running = [cycle for cycle in range(fall_cycle, up_cycle + CREDIT_CYCLES) if probe.value(cycle, "qacceptn_o") != 0]
    if running:
        problems.append(f"qacceptn_o high in cycles {running[:4]} while the node should stay stopped")
    if probe.first("irq_err_o", 1, fall_cycle, max(probe.cycles)) is not None:
        problems.append("irq_err_o rose after a fall while the node was stopped")
    problems += no_record(await read_record(env))
    await env.qch.exit()
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def answers_in_buffer_are_used_first(dut):
    """Design review row 70. *Serchio-HNF interface specification*, Links and Errors (link drops): memory
    node 2's CompData has arrived when the memory side falls, so its read completes and the record
    counts node 5 alone."""
    env, memory, _, probe, txns = await two_lost_reads(dut)

    # The partner resets in the cycle in which its last beat for node 2 leaves, so that the beat is
    # still in the node's receive buffer when the side is counted
    fell = []

    def fall(cycle):
        memory.lower(cycle)
        memory.forget(cycle)
        fell.append(cycle)

    def fall_with_last_beat(callback):
        def taken(cycle):
            if callback:
                callback(cycle)
            if not fell:
                env.at(cycle, fall)
        return taken

    memory.held = [(send, word, fall_with_last_beat(callback), node)
                   if node == 2 and send == memory._dat_send and unpack("DAT", word)["data_id"] == 1
                   else (send, word, callback, node)
                   for send, word, callback, node in memory.held]
    memory.release(node=2)
    for _ in range(200):
        if fell:
            break
        await RisingEdge(env.clock)
    expect(fell, "node 2's last CompData beat was never sent")
    fall_cycle = fell[0]
    await env.wait_cycles(3)
    up_cycle, _ = await at_next_cycle(env, memory.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)

    # The report is due 5 cycles after the node takes the last buffered flit, which is before the
    # buffers' link-ups rise again
    rise = max(probe.first(name, 1, up_cycle, max(probe.cycles)) or 0 for name in INBOUND_MEMORY)
    problems = irq_deadline(probe, fall_cycle, max(MEMORY_REPORT_CYCLES, rise + 4 - fall_cycle))
    problems += record_is(await read_record(env), MEMORY_CHANNELS | READ, 1 << 5, 1, False)
    problems += inbound_relinked(probe, INBOUND_MEMORY, fall_cycle, up_cycle, exact=False)
    await env.wait_done([txns[0]], limit=2_000)
    if txns[1].done.is_set():
        problems.append(f"{txns[1]} completed, its memory node had reset")
    answer = await settle_and_deny(env, cycles=200)
    if answer != "deny":
        problems.append(f"the node answered {answer} to a stop request with a lost read")
    await node_reset(env)
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def lost_write_beats_are_dropped(dut):
    """Design review row 72. *Serchio-HNF interface specification*, Links and Errors (link drops): the
    memory side falls in the cycle after the request of a CleanInvalid's write leaves, the record
    names the write, and none of its beats leaves after the relink."""
    env = await start(dut, regions=REGIONS)
    memory = MemoryPartner(env)
    node = 3
    addr = line_on_node(node, next(FRESH_LINES))
    await put_in_slc(env, addr, dirty=True)
    await env.drain()
    probe = Probe(env)
    await env.wait_cycles(4)
    memory.holding = True
    falls = []

    def fall(cycle):
        memory.lower(cycle)
        memory.forget(cycle)
        falls.append(cycle)

    def on_request(number, flit, cycle):
        # Timers due now run later in the same step, so the fall is the cycle after the request
        if flit.opname().startswith("Write") and not falls:
            env.at(cycle, fall)

    memory.on_request.append(on_request)
    txn = env.requesters[32].request("CleanInvalid", addr)
    for _ in range(2_000):
        if falls:
            break
        await RisingEdge(env.clock)
    expect(falls, f"{txn} made no memory write")
    fall_cycle = falls[0]
    await env.wait_cycles(DOWN_CYCLES)
    up_cycle, _ = await at_next_cycle(env, memory.lift)
    await env.wait_cycles(200)
    env.log.info(f"memory side fell in cycle {fall_cycle}; write beats in cycles {memory.beats_at_fall} "
                 f"while it was down")

    problems = irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)
    problems += record_is(await read_record(env), MEMORY_CHANNELS | WRITE, 1 << node, 1, False)
    problems += inbound_relinked(probe, INBOUND_MEMORY, fall_cycle, up_cycle, exact=True)
    if memory.late_beats:
        problems.append(f"beats of the lost write left after the relink: {memory.late_beats[:2]}")
    if txn.done.is_set():
        problems.append(f"{txn} completed, its write was lost")
    answer = await settle_and_deny(env, cycles=200)
    if answer != "deny":
        problems.append(f"the node answered {answer} to a stop request with a lost write")
    await node_reset(env)
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def request_waiting_for_credit_is_not_lost(dut):
    """Design review row 76. *Serchio-HNF interface specification*, Links (link drops): a read that
    waits for a credit of memory node 6 at the fall is not counted, and it goes out on the new
    link's credits and completes, while the reads lost at nodes 2 and 5 are counted."""
    env = await start(dut, dmt=False, regions=REGIONS)
    memory = MemoryPartner(env)

    # Node 6 keeps back the credits of eight answered reads, so the next read to it waits
    env.mem_req.held.add(6)
    answered = [env.requesters[8 + index].read("ReadShared", line_on_node(6, next(FRESH_LINES)))
                for index in range(8)]
    await env.wait_done(answered, limit=5_000)
    expect(env.mem_req.outstanding[6] == 0, f"the node holds {env.mem_req.outstanding[6]} credits of node 6")
    memory.holding = True
    lost = [env.requesters[3].read("ReadShared", line_on_node(2, next(FRESH_LINES))),
            env.requesters[4].read("ReadShared", line_on_node(5, next(FRESH_LINES)))]
    waiting = env.requesters[5].read("ReadShared", line_on_node(6, next(FRESH_LINES)))
    for _ in range(500):
        if sorted(item[3] for item in memory.held) == [2, 2, 5, 5]:
            break
        await RisingEdge(env.clock)
    expect(sorted(item[3] for item in memory.held) == [2, 2, 5, 5],
           f"memory holds {len(memory.held)} answers, expected the two beats of the reads at nodes 2 and 5")
    probe = Probe(env)
    await env.wait_cycles(8)

    fall_cycle, up_cycle = await fall_and_rise(env, [memory], forget=[memory])
    problems = irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)
    problems += record_is(await read_record(env), MEMORY_CHANNELS | READ, 0x24, 1, False)
    problems += inbound_relinked(probe, INBOUND_MEMORY, fall_cycle, up_cycle, exact=True)
    await env.wait_done([waiting], limit=3_000)
    if any(txn.done.is_set() for txn in lost):
        problems.append(f"a lost read completed: {[txn for txn in lost if txn.done.is_set()]}")
    await node_reset(env)
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def mesh_flits_without_their_credits(dut):
    """Design review row 74. *Serchio-HNF interface specification*, Links and Errors (link drops): a
    read has retired but the mesh keeps the dat_out credits of its CompData, so a fall of the mesh
    side makes a record of flits alone (info 0x07). Once the relinked side has the credits of a
    second read back by the cycle before the next fall, that fall leaves no trace."""
    env = await start(dut, dmt=False, regions=REGIONS)
    mesh = MeshPartner(env)
    probe = Probe(env)
    problems = []

    # Flits alone
    env.dat_out.held.add(0)
    txn = env.requesters[6].read("ReadShared", line_on_node(1, next(FRESH_LINES)))
    await env.wait_done([txn], limit=2_000)
    await env.wait_cycles(2 * RETIRE_CYCLES)
    expect(env.dat_out.outstanding[0] < env.dat_out.depth, "the node holds every dat_out credit, so its "
           "CompData did not go out on dat_out")
    fall_cycle, up_cycle = await fall_and_rise(env, [mesh])
    problems += irq_deadline(probe, fall_cycle, MESH_REPORT_CYCLES)
    problems += record_is(await read_record(env), MESH_CHANNELS, 0, 1, False)
    problems += inbound_relinked(probe, INBOUND_MESH, fall_cycle, up_cycle, exact=True)
    await clear_record(env)
    await env.apb.write(env.regs.SHN_ERR_COUNT(ERRK_LINK), 0)

    # The last credit comes back in the cycle before the fall
    env.dat_out.held.add(0)
    txn = env.requesters[7].read("ReadShared", line_on_node(1, next(FRESH_LINES)))
    await env.wait_done([txn], limit=2_000)
    await env.wait_cycles(2 * RETIRE_CYCLES)
    owed = env.dat_out.depth - env.dat_out.outstanding[0]
    expect(owed == len(env.dat_out.to_return[0]) > 0, f"the mesh owes {owed} dat_out credits")
    returned = []

    def release(cycle):
        env.dat_out.held.discard(0)

    def fall(cycle):
        returned.append(env.dat_out.outstanding[0] == env.dat_out.depth and not env.dat_out.to_return[0])
        mesh.lower(cycle)

    start_cycle = env.cycle + 2
    env.at(start_cycle, release)
    env.at(start_cycle + owed, fall)
    while not returned:
        await RisingEdge(env.clock)
    expect(returned[0], "the mesh had not returned every dat_out credit by the cycle before the fall")
    await env.wait_cycles(DOWN_CYCLES)
    await at_next_cycle(env, mesh.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)
    problems += [f"fall with every credit back: {p}" for p in no_record(await read_record(env), cleared=True)]
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def no_flit_in_the_cycle_of_the_fall(dut):
    """Design review row 79. *Serchio-HNF interface specification*, Ports (outbound channel signals)
    and Links (link drops): the mesh side falls in the cycle in which a Comp would leave on rsp_out
    after its credit, and the node must not send it while rsp_out_lnkup_i is low."""
    env = await start(dut, regions=REGIONS)
    mesh = MeshPartner(env)
    rsp_out = env.rsp_out
    requester = env.requesters[32]

    # Eight Comps spend every rsp_out credit, and a ninth waits for one
    rsp_out.held.add(0)
    first = [requester.request("CleanShared", line_on_node(index % 8, next(FRESH_LINES))) for index in range(9)]
    for _ in range(2_000):
        if sum(txn.done.is_set() for txn in first) == 8:
            break
        await RisingEdge(env.clock)
    await env.wait_cycles(20)
    expect(sum(txn.done.is_set() for txn in first) == 8 and rsp_out.outstanding[0] == 0,
           f"{sum(txn.done.is_set() for txn in first)} Comps came back with rsp_out credits held, expected 8")

    # One credit, and the cycle in which the waiting Comp leaves after it
    async def one_credit():
        credit_cycle = env.cycle + 1
        env.at(credit_cycle, lambda cycle: rsp_out.held.discard(0))
        env.at(credit_cycle + 1, lambda cycle: rsp_out.held.add(0))
        return credit_cycle

    credit_cycle = await one_credit()
    await env.wait_done(first, limit=200)
    latency = first[-1].done_cycle - 1 - credit_cycle
    env.log.info(f"a Comp waiting for rsp_out left {latency} cycles after the credit came")

    # The same again, with the mesh side falling in the cycle of the flit
    waiting = requester.request("CleanShared", line_on_node(3, next(FRESH_LINES)))
    await env.wait_cycles(40)
    expect(not waiting.done.is_set(), f"{waiting} completed with no rsp_out credit")
    probe = Probe(env)
    await env.wait_cycles(4)

    def fall(cycle):
        mesh.lower(cycle)
        mesh.forget(cycle)

    credit_cycle = await one_credit()
    fall_cycle = credit_cycle + latency
    env.at(fall_cycle, fall)
    await env.wait_cycles(latency + DOWN_CYCLES)
    up_cycle, _ = await at_next_cycle(env, mesh.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)
    problems = irq_deadline(probe, fall_cycle, MESH_REPORT_CYCLES)
    problems += record_is(await read_record(env), MESH_CHANNELS | TRACKER, 0, 1, False)
    problems += inbound_relinked(probe, INBOUND_MESH, fall_cycle, up_cycle, exact=True)
    await node_reset(env)
    mesh.restore()
    expect(not problems, "; ".join(problems))
    await clean_run(env)


@cocotb.test()
async def no_memory_request_in_the_cycle_of_the_fall(dut):
    """Design review row 71. *Serchio-HNF interface specification*, Links (link drops): the memory
    side falls in the cycle in which a read would leave on mem_req after its credit. The read was
    picked two cycles before, so it is dropped before the port and counted at node 6."""
    env = await start(dut, dmt=False, regions=REGIONS)
    memory = MemoryPartner(env)
    mem_req = env.mem_req
    seen = []
    memory.on_request.append(lambda node, flit, cycle: seen.append((node, cycle)))

    # Node 6 keeps back the credits of eight answered reads, so the next read to it waits
    mem_req.held.add(6)
    answered = [env.requesters[8 + index].read("ReadShared", line_on_node(6, next(FRESH_LINES)))
                for index in range(8)]
    await env.wait_done(answered, limit=5_000)
    waiting = env.requesters[5].read("ReadShared", line_on_node(6, next(FRESH_LINES)))
    await env.wait_cycles(40)
    expect(mem_req.outstanding[6] == 0 and len(seen) == 8, f"{len(seen)} reads reached memory and the node "
           f"holds {mem_req.outstanding[6]} credits of node 6, expected 8 and none")

    async def one_credit():
        credit_cycle = env.cycle + 1
        env.at(credit_cycle, lambda cycle: mem_req.held.discard(6))
        env.at(credit_cycle + 1, lambda cycle: mem_req.held.add(6))
        return credit_cycle

    credit_cycle = await one_credit()
    await env.wait_done([waiting], limit=2_000)
    latency = seen[-1][1] - 1 - credit_cycle
    env.log.info(f"a read waiting for a credit of node 6 left {latency} cycles after the credit came")

    # The same again, with the memory side falling in the cycle of the flit
    waiting = env.requesters[6].read("ReadShared", line_on_node(6, next(FRESH_LINES)))
    await env.wait_cycles(40)
    probe = Probe(env)
    await env.wait_cycles(4)

    def fall(cycle):
        memory.lower(cycle)
        memory.forget(cycle)

    credit_cycle = await one_credit()
    fall_cycle = credit_cycle + latency
    env.at(fall_cycle, fall)
    await env.wait_cycles(latency + DOWN_CYCLES)
    up_cycle, _ = await at_next_cycle(env, memory.lift)
    await env.wait_cycles(2 * CREDIT_CYCLES)
    problems = irq_deadline(probe, fall_cycle, MEMORY_REPORT_CYCLES)
    problems += record_is(await read_record(env), MEMORY_CHANNELS | READ, 1 << 6, 1, False)
    problems += inbound_relinked(probe, INBOUND_MEMORY, fall_cycle, up_cycle, exact=True)
    await env.wait_cycles(200)
    if waiting.done.is_set() or len(seen) != 9:
        problems.append(f"the read picked before the fall went out after it ({len(seen)} reads reached memory)")
    await node_reset(env)
    expect(not problems, "; ".join(problems))
    await clean_run(env)
