"""The top-level testbench: links, agents, reset, configuration and the cycle loop."""

import heapq
import linecache
import os
import random
from collections import namedtuple

import cocotb
from cocotb.clock import Clock
from cocotb.task import current_task
from cocotb.triggers import RisingEdge

from hnf_agents import AgentError, Apb, MemoryNode, MemoryStore, QChannel, Requester
from hnf_arrays import Geometry
from hnf_flits import DAT, P, Registers, SNP_NAME, ST_SC, ST_UC, beat_data, resp, unpack
from hnf_links import Inbound, Outbound, reader, value_of
from hnf_model import Config, Region, memory_init, reset_regions
from hnf_power import N_GROUPS
from hnf_protocol import ProtocolModel
from hnf_scoreboard import Scoreboard

NODE_ID = 0x40
N_IO = 4
CLOCK_PS = 2500

TRACKER_OUTPUTS = ("alloc_valid_o", "alloc_trk_o", "alloc_kind_o", "alloc_src_o", "alloc_txn_id_o", "alloc_addr_o",
                   "pass_valid_o", "pass_trk_o", "pass_kind_o", "retire_o")
FLUSH_OUTPUTS = ("flush_valid_o", "flush_set_o", "flush_grp_o", "flush_clean_valid_o", "flush_clean_way_o",
                 "flush_dirty_valid_o", "flush_dirty_way_o")
GROUP_OUTPUTS = ("grp_close_o", "grp_close_due_o", "grp_open_o", "grp_open_due_o")

# A flush pass taken: the way whose clean line it dropped and the dirty way it handed to a flush
# tracker, each None where the pass did not
FlushPass = namedtuple("FlushPass", "slc_set group clean_way dirty_way")


class WatchdogError(AssertionError):
    pass


class HnfEnv:
    def __init__(self, dut, seed=None, watchdog=200_000, depth=8):
        self.dut = dut
        self.clock = dut.clk_i
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1")) if seed is None else seed
        self.rng = random.Random(self.seed)
        self.log = dut._log
        self.cycle = 0
        self.watchdog = watchdog
        self.timers = []
        self.timer_seq = 0
        self.node_id = NODE_ID
        self.regs = Registers()
        self.in_reset = True
        self.config = Config(node_id=NODE_ID)
        self.model = ProtocolModel(self.config, Geometry(P["SLC_SETS"], P["SF_SETS"]), seed=self.seed)
        self.store = MemoryStore(lambda line: memory_init(line, self.seed))
        self.requesters = {}
        for nid in range(32):
            self.requesters[nid] = Requester(self, nid, cache=True)
        for nid in range(32, 32 + N_IO):
            self.requesters[nid] = Requester(self, nid, cache=False)
        self.memory = [MemoryNode(self, number, self.store) for number in range(P["N_MEM"])]
        self.scoreboard = Scoreboard(self)

        rng = self.rng
        self.req_link = Inbound(dut, "req", "REQ", P["REQ_RX_DEPTH"], rng)
        self.rsp_link = Inbound(dut, "rsp_in", "RSP", P["RSP_RX_DEPTH"], rng)
        self.dat_link = Inbound(dut, "dat_in", "DAT", P["DAT_RX_DEPTH"], rng)
        self.mem_rsp_link = Inbound(dut, "mem_rsp_in", "RSP", P["MEM_RSP_RX_DEPTH"], rng)
        self.mem_dat_link = Inbound(dut, "mem_dat_in", "DAT", P["MEM_DAT_RX_DEPTH"], rng)
        self.inbound = [self.req_link, self.rsp_link, self.dat_link, self.mem_rsp_link, self.mem_dat_link]
        self.rsp_out = Outbound(dut, "rsp_out", "RSP", depth, rng, self._on_rsp_out)
        self.snp_out = Outbound(dut, "snp_out", "SNP", depth, rng, self._on_snp_out)
        self.dat_out = Outbound(dut, "dat_out", "DAT", depth, rng, self._on_dat_out)
        self.mem_req = Outbound(dut, "mem_req", "REQ", depth, rng, self._on_mem_req, pools=P["N_MEM"])
        self.mem_req.pool_of = lambda flit: flit["tgt_id"] if flit["tgt_id"] < P["N_MEM"] else None
        self.mem_dat_out = Outbound(dut, "mem_dat_out", "DAT", depth, rng, self._on_mem_dat_out,
                                    has_credits=False)
        self.outbound = [self.rsp_out, self.snp_out, self.dat_out, self.mem_req, self.mem_dat_out]
        # TB_TRACE=1 writes every flit at the ports and every tracker event, with its cycle, to
        # flits.log in the run folder
        self.trace = None
        if os.environ.get("TB_TRACE") == "1":
            trace = open("flits.log", "a", buffering=1)
            trace.write(f"--- {self.seed}\n")
            for link in self.inbound + self.outbound:
                link.trace = trace
            self.trace = trace
        self.mem_write_node = {}
        self.groups_off = 0
        self.flush_pass_listeners = [self.scoreboard.flush_pass]
        self.monitor = self._find_monitor()
        self.monitor_readers = {name: reader(handle) for name, handle in (self.monitor or {}).items()}
        self.read_sram_pwr = reader(dut.sram_pwr_o)
        self.scoreboard.exact = self.monitor is not None
        if self.monitor is not None:
            self.model.defer_arrays = self.scoreboard._queue_step
        else:
            self.log.warning("no pass monitor in this build: passes are ordered by what the ports show")
        self.apb = Apb(dut, self.clock)
        self.qch = QChannel(dut, self.clock)
        dut.test_en_i.value = int(os.environ.get("TB_TEST_EN", "0"))
        dut.node_id_i.value = NODE_ID
        dut.rst_ni.value = 0
        self.loop = None
        self.test_task = None

    def _find_monitor(self):
        """The pass monitor's outputs, or None where the build has none (the gate-level runs)."""
        try:
            monitor = self.dut.u_pass_monitor
            return {name: getattr(monitor, name) for name in TRACKER_OUTPUTS + FLUSH_OUTPUTS + GROUP_OUTPUTS}
        except AttributeError:
            return None

    def _sample_monitor(self):
        """Tracker events of this cycle: way groups closing or opening, the pass result, then retirements
        and allocation, so that a back-invalidation made by the pass can take the tracker allocated with
        it. A flush pass never shares its cycle with a pass result, and goes ahead of the flush tracker
        it allocates."""
        values = {name: read() for name, read in self.monitor_readers.items()}
        if any(value is None for value in values.values()):
            unknown = sorted(name for name, value in values.items() if value is None)
            raise AssertionError(f"cycle {self.cycle}: pass monitor outputs {unknown} are unknown")
        scoreboard = self.scoreboard
        if self.trace is not None and (values["pass_valid_o"] or values["retire_o"] or values["alloc_valid_o"]):
            self.trace.write(f"{self.cycle} TRK " + " ".join(f"{name[:-2]}={values[name]:#x}" for name in TRACKER_OUTPUTS
                                                             if values[name] or name.endswith("valid_o")) + "\n")
        # A group's closing or opening governs the pass result of its own cycle
        if any(values[name] for name in GROUP_OUTPUTS):
            if self.trace is not None:
                self.trace.write(f"{self.cycle} GROUPS " + " ".join(f"{name[4:-2]}={values[name]:#x}"
                                                                    for name in GROUP_OUTPUTS) + "\n")
            scoreboard.group_events(*(values[name] for name in GROUP_OUTPUTS))
        if values["pass_valid_o"]:
            scoreboard.pass_taken(values["pass_trk_o"], values["pass_kind_o"])
        if values["flush_valid_o"]:
            flush = FlushPass(values["flush_set_o"], values["flush_grp_o"],
                              values["flush_clean_way_o"] if values["flush_clean_valid_o"] else None,
                              values["flush_dirty_way_o"] if values["flush_dirty_valid_o"] else None)
            if self.trace is not None:
                self.trace.write(f"{self.cycle} FLUSH_PASS set {flush.slc_set:#x} group {flush.group} clean way "
                                 f"{flush.clean_way} dirty way {flush.dirty_way}\n")
            for listener in self.flush_pass_listeners:
                listener(flush)
        retire = values["retire_o"]
        trk = 0
        while retire:
            if retire & 1:
                scoreboard.tracker_retired(trk)
            retire >>= 1
            trk += 1
        if values["alloc_valid_o"]:
            scoreboard.tracker_allocated(values["alloc_trk_o"], values["alloc_kind_o"], values["alloc_src_o"],
                                         values["alloc_txn_id_o"], values["alloc_addr_o"])
        scoreboard.monitor_cycle_done()

    def _sample_group_power(self):
        """A data-way group whose sram_pwr_o turns OFF has ended its power-down."""
        value = self.read_sram_pwr()
        if value is None:
            return
        for group in range(N_GROUPS):
            off = (value >> (2 * group)) & 3 == P["PWR_OFF"]
            if off and not self.groups_off >> group & 1:
                self.scoreboard.group_went_off(group)
            self.groups_off = (self.groups_off & ~(1 << group)) | (int(off) << group)

    # Time
    def at(self, cycle, action):
        heapq.heappush(self.timers, (cycle, self.timer_seq, action))
        self.timer_seq += 1

    async def start(self):
        self.test_task = current_task()
        self.clock_driver = Clock(self.clock, CLOCK_PS, unit="ps")
        self.clock_driver.start()
        self.loop = cocotb.start_soon(self._run())

    def waiting_at(self):
        """Where the test is waiting: its innermost awaits, with their source lines."""
        coroutine = getattr(self.test_task, "_coro", None)
        frames = []
        while getattr(coroutine, "cr_frame", None) is not None:
            frames.append(coroutine.cr_frame)
            coroutine = coroutine.cr_await
        if not frames:
            return "an unknown wait"
        places = []
        for frame in frames[-3:]:
            code = frame.f_code
            text = linecache.getline(code.co_filename, frame.f_lineno).strip()
            places.append(f"{os.path.basename(code.co_filename)}:{frame.f_lineno} {code.co_name} ({text})")
        return " in ".join(reversed(places))

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            self.step()

    def step(self):
        """One clock edge: take what the node sent, act on it, and drive the next cycle's inputs."""
        self.cycle += 1
        if self.cycle > self.watchdog:
            raise WatchdogError(f"watchdog: {self.watchdog} cycles passed, waiting at {self.waiting_at()}; "
                                f"{self.outstanding_summary()}")
        if self.in_reset:
            return
        for link in self.outbound:
            link.sample(self.cycle)
        if self.monitor is not None:
            self._sample_monitor()
        self._sample_group_power()
        for link in self.inbound:
            link.sample(self.cycle)
        while self.timers and self.timers[0][0] <= self.cycle:
            _, _, action = heapq.heappop(self.timers)
            action(self.cycle)
        for link in self.inbound:
            link.drive(self.cycle)
        for link in self.outbound:
            link.drive(self.cycle)
        errors = [e for link in self.inbound + self.outbound for e in link.errors]
        if errors:
            raise AssertionError("link rule broken: " + "; ".join(errors[:5]))

    async def reset(self, cycles=8):
        """Assert the node reset; the testbench's receivers drop link-up with it."""
        self.in_reset = True
        self.dut.rst_ni.value = 0
        for link in self.inbound:
            link.reset()
            link.flitv.value = 0
            link.flitpend.value = 0
            link.valid_q = 0
            link.pend_q = 0
        for link in self.outbound:
            link.enabled = False
            link.set_up(False)
            link.lnkup.value = 0
            link.up_q = False
            if link.lcrdv is not None:
                link.lcrdv.value = 0
                link.lcrdv_q = 0
        self.timers.clear()
        for agent in self.requesters.values():
            agent.reset()
        for node in self.memory:
            node.reset()
        self.scoreboard.reset()
        self.model.reset_arrays()
        self.config.dmt_en = True
        self.config.dct_en = True
        self.config.instr_alloc_en = False
        self.config.regions = reset_regions()
        for _ in range(cycles):
            await RisingEdge(self.clock)
        self.dut.rst_ni.value = 1
        self.in_reset = False
        for link in self.outbound:
            link.enabled = True

    async def wait_link_up(self, limit=20_000):
        start = self.cycle
        while not all(link.up and link.credits > 0 for link in self.inbound):
            if self.cycle - start > limit:
                down = [link.name for link in self.inbound if not link.up]
                raise WatchdogError(f"inbound links {down} not up {limit} cycles after reset")
            await RisingEdge(self.clock)
        return self.cycle - start

    async def configure(self, dmt=True, dct=True, instr_alloc=False, regions=None):
        regs = self.regs
        if regions is None:
            regions = [Region(0, (1 << 48) - 4096, first_node=0, node_cnt_log2=3, granule_log2=0)]
        self.config.dmt_en = dmt
        self.config.dct_en = dct
        self.config.instr_alloc_en = instr_alloc
        self.config.regions = regions
        for index in range(8):
            if index < len(regions):
                region = regions[index]
                await self.apb.write(regs.SHN_MMAP_BASE_LO(index), region.base & 0xFFFFF000)
                await self.apb.write(regs.SHN_MMAP_BASE_HI(index), region.base >> 32)
                await self.apb.write(regs.SHN_MMAP_LIMIT_LO(index), region.limit & 0xFFFFF000)
                await self.apb.write(regs.SHN_MMAP_LIMIT_HI(index), region.limit >> 32)
                ctrl = (regs.SHN_MMAP_CTRL_VALID | region.first_node << regs.SHN_MMAP_CTRL_FIRST_NODE_SHIFT
                        | region.node_cnt_log2 << regs.SHN_MMAP_CTRL_NODE_CNT_SHIFT
                        | region.granule_log2 << regs.SHN_MMAP_CTRL_GRANULE_SHIFT)
                await self.apb.write(regs.SHN_MMAP_CTRL(index), ctrl)
            else:
                await self.apb.write(regs.SHN_MMAP_CTRL(index), 0)
        ctrl = await self.apb.read(regs.SHN_CTRL)
        ctrl &= ~(regs.SHN_CTRL_DMT_EN | regs.SHN_CTRL_DCT_EN | regs.SHN_CTRL_INSTR_ALLOC_EN)
        ctrl |= (regs.SHN_CTRL_DMT_EN if dmt else 0) | (regs.SHN_CTRL_DCT_EN if dct else 0)
        ctrl |= regs.SHN_CTRL_INSTR_ALLOC_EN if instr_alloc else 0
        await self.apb.write(regs.SHN_CTRL, ctrl)

    async def bring_up(self, **config):
        await self.start()
        await self.reset()
        await self.wait_link_up()
        await self.configure(**config)

    # Routing of the node's outputs
    def _on_rsp_out(self, flit, cycle):
        agent = self.requesters.get(flit["tgt_id"])
        if agent is None:
            raise AgentError(f"{cycle}: RSP out {flit} to unknown node {flit['tgt_id']}")
        agent.on_rsp(flit, cycle)

    def _on_snp_out(self, flit, cycle):
        agent = self.requesters.get(flit["tgt_id"])
        if agent is None or not agent.cache:
            raise AgentError(f"{cycle}: SNP out {flit} to node {flit['tgt_id']}, which has no cache")
        self.scoreboard.snoop_sent(flit, cycle)
        agent.on_snp(flit, cycle)

    def _on_dat_out(self, flit, cycle):
        agent = self.requesters.get(flit["tgt_id"])
        if agent is None:
            raise AgentError(f"{cycle}: DAT out {flit} to unknown node {flit['tgt_id']}")
        agent.on_dat(flit, cycle, "node")

    def _on_mem_req(self, flit, cycle):
        number = flit["tgt_id"]
        if number >= len(self.memory):
            raise AgentError(f"{cycle}: memory REQ {flit} to no memory node")
        if flit.opname().startswith("Write"):
            self.mem_write_node[flit["txn_id"]] = number
        self.memory[number].on_req(flit, cycle)

    def _on_mem_dat_out(self, flit, cycle):
        number = self.mem_write_node.get(flit["txn_id"], flit["tgt_id"])
        if number >= len(self.memory):
            raise AgentError(f"{cycle}: memory DAT {flit} to no memory node")
        self.memory[number].on_dat(flit, cycle)

    def route_direct(self, word, origin, cycle):
        """Direct transfers go straight to the requester, never through the node."""
        def deliver(now):
            flit = unpack("DAT", word)
            agent = self.requesters.get(flit["tgt_id"])
            if agent is None:
                raise AgentError(f"{now}: {origin} sent {flit} to unknown node")
            agent.on_dat(flit, now, origin)
        self.at(cycle + 1, deliver)

    def forward_comp_data(self, owner, snoop, data, state, cycle):
        for beat in range(2):
            word = DAT.pack(qos=snoop["qos"], tgt_id=snoop["fwd_nid"], src_id=owner.nid,
                            txn_id=snoop["fwd_txn_id"], home_nid=snoop["src_id"], opcode=1, resp=resp(state),
                            dbid=snoop["txn_id"], data_id=beat, be=(1 << 32) - 1, data=beat_data(data, beat))
            self.route_direct(word, f"cluster {owner.nid}", cycle + beat)

    def outstanding_summary(self, count=6):
        """The oldest open requests and what the node has shown of each, for hang reports."""
        open_txns = sorted((t for a in self.requesters.values() for t in a.outstanding.values()),
                           key=lambda t: t.issue_cycle or 0)
        if not open_txns:
            return "no request is open"
        parts = []
        for txn in open_txns[:count]:
            plan = self.scoreboard.plans.get(txn)
            seen = "nothing seen" if plan is None else (
                f"snooped {sorted(plan.snooped)} answered {sorted(plan.outcomes)} data {len(txn.beats)} beats")
            parts.append(f"{txn} sent at {txn.sent_cycle} retries {txn.retries}: {seen}")
        return f"{len(open_txns)} requests open, oldest: " + "; ".join(parts)

    # Traffic control
    def set_backpressure(self, withhold=0.0, gap=0.0):
        for link in self.outbound:
            link.withhold = withhold
        for link in self.inbound:
            link.gap = gap

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clock)

    async def wait_done(self, transactions, limit=20_000):
        start = self.cycle
        for txn in transactions:
            while not txn.done.is_set():
                if self.cycle - start > limit:
                    raise WatchdogError(f"{txn} not finished {limit} cycles after the wait began")
                await RisingEdge(self.clock)

    async def drain(self, limit=20_000):
        """Wait until nothing is queued, outstanding or scheduled, then a little longer."""
        start = self.cycle
        quiet = 0
        while quiet < 64:
            busy = (self.timers or any(not link.idle() for link in self.inbound)
                    or any(agent.outstanding for agent in self.requesters.values())
                    or any(node.writes or node.held for node in self.memory))
            quiet = 0 if busy else quiet + 1
            if self.cycle - start > limit:
                raise WatchdogError(f"traffic not drained {limit} cycles after the wait began; "
                                    f"{self.outstanding_summary()}")
            await RisingEdge(self.clock)
        self.scoreboard.retire_back_invs()
