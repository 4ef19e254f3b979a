"""Memory interface: address map, DMT and node reads, per-node credits, write-back queue, errors."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from shn_pkg import load

PKG = load()
P = PKG.params
CFG = PKG.structs["shn_cfg_t"]
REGION = PKG.structs["shn_mem_region_t"]
CMD = PKG.structs["shn_mem_cmd_t"]
DONE = PKG.structs["shn_mem_done_t"]
ALLOC = PKG.structs["shn_wbq_alloc_t"]
REQ = PKG.structs["shn_req_flit_t"]
RSP = PKG.structs["shn_rsp_flit_t"]
DAT = PKG.structs["shn_dat_flit_t"]
LB_WR = PKG.structs["shn_lb_wr_t"]
LB_RD = PKG.structs["shn_lb_rd_t"]
LB_DATA = PKG.structs["shn_lb_data_t"]
ERR_REC = PKG.structs["shn_err_rec_t"]
RESP = PKG.structs["shn_resp_t"]

NODE_ID = 0x2C
N_TRK = P["N_TRK"]
N_WBQ = P["N_WBQ"]
N_MEM = P["N_MEM"]
LINE_W = P["LINE_W"]
READ_DMT, READ_NODE, WRITE = P["MEM_READ_DMT"], P["MEM_READ_NODE"], P["MEM_WRITE"]
WRITE_PTL = P["MEM_WRITE_PTL"]
WRITES = (WRITE, WRITE_PTL)
ERR_OK, ERR_DERR, ERR_NDERR = P["ERR_OK"], P["ERR_DERR"], P["ERR_NDERR"]
FULL_BE = (1 << 32) - 1


class Region:
    def __init__(self, base_addr, limit_addr, first_node, count, granule):
        self.base = base_addr >> 12
        self.limit = limit_addr >> 12
        self.first_node = first_node
        self.count = count
        self.granule = granule

    def word(self):
        return REGION.pack(valid=1, base=self.base, limit=self.limit, first_node=self.first_node,
                           node_cnt_log2=self.count.bit_length() - 1,
                           granule_log2=self.granule.bit_length() - 1 - 8)


def memory_node(regions, line):
    """The node of a line, or None when no region holds it: first matching region, node interleave."""
    addr = line << 6
    for region in regions:
        if region is not None and region.base <= (addr >> 12) <= region.limit:
            return (region.first_node + (addr // region.granule) % region.count) % N_MEM
    return None


def cfg_word(regions):
    mem_map = 0
    for index, region in enumerate(regions):
        if region is not None:
            mem_map |= region.word() << (REGION.width * index)
    return CFG.pack(cg_hold=4, mem_map=mem_map)


def line_data(line, beat):
    return random.Random(line * 2 + beat).getrandbits(256)


DEFAULT_MAP = [
    Region(0x0000_0000_0000, 0x0000_3FFF_FFFF, 0, 4, 256),      # 1 GiB over nodes 0..3, 256 B
    Region(0x0000_4000_0000, 0x0000_7FFF_FFFF, 4, 2, 4096),     # 1 GiB over nodes 4..5, 4 KiB
    Region(0x0001_0000_0000, 0x0001_0000_FFFF, 6, 1, 1024),     # 64 KiB on node 6
    Region(0x0002_0000_0000, 0x0003_FFFF_FFFF, 7, 8, 2048),     # 8 GiB over every node from 7
    None,
    None,
    Region(0x0000_0000_0000, 0xFFFF_FFFF_FFFF, 0, 1, 256),      # never wins over region 0 (invalid)
    None,
]
DEFAULT_MAP[6] = None


def random_line(regions, unmapped_prob=0.0):
    if random.random() < unmapped_prob:
        return (0x0000_8000_0000 + random.randrange(1 << 30)) >> 6   # between regions 1 and 2
    choices = [r for r in regions if r is not None]
    region = random.choice(choices)
    page = random.randint(region.base, region.limit)
    return ((page << 12) | random.randrange(4096)) >> 6


class Read:
    def __init__(self, trk, kind, line, lb=0, return_nid=0, return_txn_id=0, qos=0, part=0, excl=0,
                 data_err=ERR_OK, grant=0, wait_comp=0, beat_order=None):
        self.trk = trk
        self.wait_comp = wait_comp
        self.grant = grant
        self.kind = kind
        self.line = line
        self.lb = lb
        self.return_nid = return_nid
        self.return_txn_id = return_txn_id
        self.qos = qos
        self.part = part
        self.excl = excl
        # Per beat: an error code for beat 1 alone, or a pair for beats 0 and 1
        self.beat_err = data_err if isinstance(data_err, tuple) else (ERR_OK, data_err)
        # The done carries NDERR when both beats were NDERR, else DERR when either beat had an
        # error. Each beat's own error goes to the line buffer.
        if self.beat_err == (ERR_NDERR, ERR_NDERR):
            self.data_err = ERR_NDERR
        elif self.beat_err != (ERR_OK, ERR_OK):
            self.data_err = ERR_DERR
        else:
            self.data_err = ERR_OK
        # Order in which memory sends the beats, random when not given
        self.beat_order = beat_order
        self.sent_cycle = None
        self.accept_cycle = None
        self.wbq_idx = 0
        self.beats_written = set()

    def word(self):
        return CMD.pack(trk=self.trk, kind=self.kind, line=self.line, lb=self.lb, wbq_idx=self.wbq_idx,
                        return_nid=self.return_nid, return_txn_id=self.return_txn_id, qos=self.qos,
                        part_id=self.part, exclusive_ok=self.excl, grant=RESP.pack(state=self.grant),
                        wait_comp=self.wait_comp)


def data_group(line):
    """The way group (one-hot) that the pipeline names for an entry's data, or none when the data
    is not in the SLC; drawn from the line so that every group and none occur."""
    return (0, 1, 2, 4, 8)[line % 5]


class Entry:
    """A write-back queue entry as the pipeline and the POC see it."""

    def __init__(self, index, line, lb, part):
        self.index = index
        self.line = line
        self.lb = lb
        self.part = part
        self.ready = False
        self.data = None
        self.beats = {}
        self.comp_sent = False
        self.comp_err = ERR_OK
        self.sent = False
        self.ptl = False
        self.released = None


class Bench:
    def __init__(self, dut, regions=DEFAULT_MAP, lb_wr_ready=1.0, lb_rd_ready=1.0, wdat_ready=1.0,
                 mem_delay=(5, 30), credits=4, comp_err=None, early_comp=False):
        self.dut = dut
        self.regions = regions
        self.lb_wr_ready = lb_wr_ready
        self.lb_rd_ready = lb_rd_ready
        self.wdat_ready = wdat_ready
        self.mem_delay = mem_delay
        self.credits = [credits] * N_MEM
        self.max_credits = [credits] * N_MEM
        self.comp_err = comp_err or {}
        self.early_comp = early_comp
        self.cycle = 0
        self.cmd_queue = []
        self.alloc_queue = []
        self.search_queue = []
        self.outstanding = {}
        self.entries = {}
        self.lb = {}
        self.dat_queue = []
        self.rsp_queue = []
        self.credit_returns = []
        self.takes = []
        self.lb_read_pending = None
        self.bw_over = 0
        self.done = []
        self.accepted = []
        self.sent = []
        self.unmapped = []
        self.mem_err = []
        self.releases = []
        self.search_results = []
        self.errors = []
        self.evt = {"read": 0, "write": 0, "dmt": 0, "bw": 0}
        self.max_in_flight = [0] * N_MEM
        self.running = True

    async def reset(self, start_clock=True):
        dut = self.dut
        dut.rst_ni.value = 0
        # Reset is low before the first clock edge, so no assertion sees the random start state
        if start_clock:
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.cfg_i.value = cfg_word(self.regions)
        dut.node_id_i.value = NODE_ID
        for name in ("cmd_valid_i", "cmd_i", "wbq_search_line_i", "wbq_alloc_valid_i", "wbq_alloc_i",
                     "wbq_alloc_grp_i",
                     "crd_avail_i", "wdat_ready_i", "rsp_valid_i", "rsp_flit_i",
                     "dat_valid_i", "dat_flit_i", "lb_wr_ready_i", "lb_rd_ready_i", "lb_rd_data_i",
                     "bw_over_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    # Memory node side: a pick spends its credit, and its flit follows in pick order
    def on_take(self, take):
        nodes = [n for n in range(N_MEM) if take >> n & 1]
        if len(nodes) != 1:
            self.error(f"credit take {take:#x} is not one node")
            return
        node = nodes[0]
        if self.credits[node] == 0:
            self.error(f"pick for node {node} without a credit")
            return
        self.credits[node] -= 1
        in_flight = self.max_credits[node] - self.credits[node]
        self.max_in_flight[node] = max(self.max_in_flight[node], in_flight)
        self.takes.append((self.cycle, node))

    def on_request(self, word):
        flit = REQ.unpack(word)
        node = flit["tgt_id"]
        if not self.takes:
            self.error(f"request to node {node} with no credit taken for it")
            return
        take_cycle, take_node = self.takes.pop(0)
        if take_node != node or self.cycle - take_cycle != 2:
            self.error(f"request to node {node} follows a take for node {take_node} at cycle {take_cycle}")
        delay = random.randint(*self.mem_delay)
        self.credit_returns.append((self.cycle + delay, node))
        common = dict(src_id=NODE_ID, size=6, allow_retry=0, pcrd_type=0, instr=0, stash_valid=0,
                      stash_nid=0, atomic_op=0, exp_comp_ack=0)
        if flit["txn_id"] & 0x40:
            index = flit["txn_id"] & 0x3F
            entry = self.entries.get(index)
            if entry is None or not entry.ready or entry.sent:
                self.error(f"write request for queue entry {index} that is not ready")
                return
            entry.sent = True
            # A memory node that completes on the request alone answers before the data is in
            if self.early_comp:
                comp = RSP.pack(tgt_id=NODE_ID, src_id=node, txn_id=0x40 | index, opcode=P["RSP_COMP"])
                self.rsp_queue.append((self.cycle + 1, comp))
                entry.comp_sent = True
            opcode = P["REQ_WRITE_NO_SNP_PTL"] if entry.ptl else P["REQ_WRITE_NO_SNP_FULL"]
            expect = dict(common, opcode=opcode, addr=entry.line << 6,
                          tgt_id=memory_node(self.regions, entry.line), part_id=entry.part,
                          qos=entry.qos, excl=0)
            self.check_fields("write request", flit, expect)
            self.sent.append((self.cycle, "write", index))
            return
        read = self.outstanding.get(flit["txn_id"])
        if read is None or read.kind in WRITES or read.sent_cycle is not None:
            self.error(f"read request for tracker {flit['txn_id']} with no read waiting")
            return
        read.sent_cycle = self.cycle
        dmt = read.kind == READ_DMT
        # A DMT read asks memory for the granted state; a read to the node is always ReadNoSnp
        dmt_opcode = {0: P["REQ_READ_NO_SNP"], 1: P["REQ_READ_CLEAN"], 2: P["REQ_READ_UNIQUE"]}[read.grant]
        expect = dict(common, opcode=dmt_opcode if dmt else P["REQ_READ_NO_SNP"], addr=read.line << 6,
                      tgt_id=memory_node(self.regions, read.line), txn_id=read.trk,
                      return_nid=read.return_nid if dmt else NODE_ID,
                      return_txn_id=read.return_txn_id if dmt else read.trk,
                      qos=read.qos, part_id=read.part, excl=read.excl if dmt else 0)
        self.check_fields(f"read request of tracker {read.trk}", flit, expect)
        self.sent.append((self.cycle, "read", read.trk))
        if random.random() < 0.3:
            receipt = RSP.pack(tgt_id=NODE_ID, src_id=node, txn_id=read.trk, opcode=P["RSP_READ_RECEIPT"])
            self.rsp_queue.append((self.cycle + 2, receipt))
        if not dmt:
            beats = read.beat_order or ([0, 1] if random.random() < 0.7 else [1, 0])
            for order, beat in enumerate(beats):
                err = read.beat_err[beat]
                word = DAT.pack(tgt_id=NODE_ID, src_id=node, txn_id=read.trk, opcode=P["DAT_COMP_DATA"],
                                resp_err=err, data_id=beat, be=FULL_BE, data=line_data(read.line, beat),
                                poison=0b0010 if err else 0)
                self.dat_queue.append((self.cycle + delay - 2 + order, word))

    def check_fields(self, what, flit, expect):
        for name, value in expect.items():
            if flit[name] != value:
                self.error(f"{what}: {name} = {flit[name]:#x}, expected {value:#x}")

    def on_wdat(self, word):
        flit = DAT.unpack(word)
        index = flit["txn_id"] & 0x3F
        entry = self.entries.get(index)
        if not (flit["txn_id"] & 0x40) or entry is None or not entry.sent:
            self.error(f"write data for txn {flit['txn_id']:#x} with no write sent")
            return
        self.check_fields(f"write data of entry {index}", flit, dict(
            tgt_id=memory_node(self.regions, entry.line), src_id=NODE_ID, opcode=P["DAT_NON_COPY_BACK_WR"],
            qos=entry.qos))
        beat = flit["data_id"]
        if beat in entry.beats:
            self.error(f"entry {index}: beat {beat} sent twice")
        entry.beats[beat] = (flit["be"], flit["data"], flit["poison"])
        if len(entry.beats) == 2:
            for b in (0, 1):
                # A full write carries every byte, a partial one the buffer's byte enables
                be, data, poison = entry.data[b]
                expect = (be if entry.ptl else FULL_BE, data, poison)
                if entry.beats[b] != expect:
                    self.error(f"entry {index}: beat {b} differs from line buffer {entry.lb}")
        if len(entry.beats) == 2 and not self.early_comp:
            err = self.comp_err.get(entry.line, ERR_OK)
            comp = RSP.pack(tgt_id=NODE_ID, src_id=flit["tgt_id"], txn_id=0x40 | index, opcode=P["RSP_COMP"],
                            resp_err=err)
            entry.comp_err = err
            self.rsp_queue.append((self.cycle + random.randint(2, 12), comp))
            entry.comp_sent = True

    # POC side
    def check_done(self, word):
        done = DONE.unpack(word)
        read = self.outstanding.pop(done["trk"], None)
        if read is None:
            self.error(f"done for tracker {done['trk']} with no command")
            return
        mapped = memory_node(self.regions, read.line) is not None if read.kind not in WRITES else read.mapped
        if read.kind in WRITES and read.wait_comp:
            # Done only once memory has answered Comp and the entry has retired
            entry = read.entry
            if entry.released is None:
                self.error(f"tracker {read.trk}: write done before its entry retired")
            expect_err = entry.comp_err if mapped else ERR_NDERR
        elif read.kind in WRITES:
            # A victim's entry holds another line than the command, and its unmapped error is a
            # record only
            victim = read.line != read.entry.line
            expect_err = ERR_OK if mapped or victim else ERR_NDERR
        elif not mapped:
            expect_err = ERR_NDERR
            if read.sent_cycle is not None:
                self.error(f"tracker {read.trk}: unmapped read was sent")
        elif read.kind == READ_DMT:
            expect_err = ERR_OK
            if read.sent_cycle is None:
                self.error(f"tracker {read.trk}: DMT read done before it was sent")
        else:
            expect_err = read.data_err
            if read.beats_written != {0, 1}:
                self.error(f"tracker {read.trk}: node read done with beats {read.beats_written} in the buffer")
        if done["kind"] != read.kind or done["err"] != expect_err:
            self.error(f"tracker {read.trk}: done {done}, expected kind {read.kind} err {expect_err}")
        self.done.append((self.cycle, done))

    def on_lb_write(self, word):
        wr = LB_WR.unpack(word)
        owners = [r for r in self.outstanding.values() if r.kind == READ_NODE and r.lb == wr["lb"]
                  and r.sent_cycle is not None]
        if len(owners) != 1:
            self.error(f"line buffer write to {wr['lb']} with no node read outstanding")
            return
        read = owners[0]
        beat = wr["beat"]
        if beat in read.beats_written:
            self.error(f"tracker {read.trk}: beat {beat} written twice")
        read.beats_written.add(beat)
        self.check_fields(f"line buffer write of tracker {read.trk}", wr, dict(
            merge=0, be=FULL_BE, data=line_data(read.line, beat), poison=0b0010 if read.beat_err[beat] else 0,
            err=read.beat_err[beat]))
        self.lb[(wr["lb"], beat)] = (wr["be"], wr["data"], wr["poison"])

    def on_release(self, lb):
        matches = [e for e in self.entries.values() if e.lb == lb and e.ready and (e.comp_sent or not e.mapped)]
        if len(matches) != 1:
            self.error(f"line buffer {lb} freed with no retired write-back entry")
            return
        entry = matches[0]
        if entry.mapped and len(entry.beats) != 2:
            self.error(f"entry {entry.index} freed before its data left")
        entry.released = self.cycle
        del self.entries[entry.index]
        self.releases.append((self.cycle, entry.index, entry.line))

    def pop_due(self, queue):
        for index, (due, item) in enumerate(queue):
            if due <= self.cycle:
                return index, item
        return None, None

    async def loop(self):
        dut = self.dut
        cmd = None
        dat_hold = None
        rsp_hold = None
        # The first cycle is the one in which the reset ends
        first = True
        while True:
            if not first:
                await FallingEdge(dut.clk_i)
            first = False
            if not self.running:
                break
            self.cycle += 1

            for due, node in list(self.credit_returns):
                if due <= self.cycle:
                    self.credit_returns.remove((due, node))
                    self.credits[node] += 1
            avail = sum(1 << n for n in range(N_MEM) if self.credits[n] > 0)
            dut.crd_avail_i.value = avail
            dut.bw_over_i.value = self.bw_over

            # Commands, held until taken
            if cmd is None and self.cmd_queue and self.cmd_queue[0].trk not in self.outstanding:
                cmd = self.cmd_queue.pop(0)
            dut.cmd_valid_i.value = int(cmd is not None)
            dut.cmd_i.value = cmd.word() if cmd else 0

            # Allocation, only when the queue shows a free entry (a function of its state alone)
            alloc = None
            if self.alloc_queue and not int(dut.wbq_full_o.value):
                alloc = self.alloc_queue.pop(0)
                index = int(dut.wbq_alloc_idx_o.value)
                if index in self.entries:
                    self.error(f"allocation index {index} is in use")
            dut.wbq_alloc_valid_i.value = int(alloc is not None)
            dut.wbq_alloc_i.value = ALLOC.pack(line=alloc[0], lb=alloc[1], part_id=alloc[2]) if alloc else 0
            dut.wbq_alloc_grp_i.value = data_group(alloc[0]) if alloc else 0

            # Search mostly for lines in the queue, whatever state their entries are in
            if self.search_queue:
                search = self.search_queue.pop(0)
            elif alloc is not None and random.random() < 0.3:
                search = alloc[0]
            elif self.entries and random.random() < 0.6:
                search = random.choice(list(self.entries.values())).line
            else:
                search = random_line(self.regions)
            dut.wbq_search_line_i.value = search

            # Inbound memory flits, held until taken
            if dat_hold is None:
                position, item = self.pop_due(self.dat_queue)
                if item is not None:
                    dat_hold = self.dat_queue.pop(position)[1]
            dut.dat_valid_i.value = int(dat_hold is not None)
            dut.dat_flit_i.value = dat_hold or 0
            if rsp_hold is None:
                position, item = self.pop_due(self.rsp_queue)
                if item is not None:
                    rsp_hold = self.rsp_queue.pop(position)[1]
            dut.rsp_valid_i.value = int(rsp_hold is not None)
            dut.rsp_flit_i.value = rsp_hold or 0

            # Line buffer ports
            dut.lb_wr_ready_i.value = int(random.random() < self.lb_wr_ready)
            dut.lb_rd_ready_i.value = int(random.random() < self.lb_rd_ready)
            dut.wdat_ready_i.value = int(random.random() < self.wdat_ready)
            if self.lb_read_pending is not None:
                be, data, poison = self.lb.get(self.lb_read_pending, (0, 0, 0))
                dut.lb_rd_data_i.value = LB_DATA.pack(be=be, data=data, poison=poison)
            else:
                dut.lb_rd_data_i.value = random.getrandbits(LB_DATA.width)
            self.lb_read_pending = None

            await ReadOnly()
            model_hit = any(e.line == search for e in self.entries.values())
            model_hit = model_hit or (alloc is not None and alloc[0] == search)
            if int(dut.wbq_search_hit_o.value) != int(model_hit):
                self.error(f"search of {search:#x}: hit {int(dut.wbq_search_hit_o.value)}, expected {int(model_hit)}")
            self.search_results.append(model_hit)
            # The queue sees a command two cycles after taking it, so the entry stays held that long
            pending = 0
            for e in self.entries.values():
                if not e.ready or e.ready_cycle >= self.cycle - 2:
                    pending |= data_group(e.line)
            if int(dut.wbq_grp_pending_o.value) != pending:
                self.error(f"wbq_grp_pending_o = {int(dut.wbq_grp_pending_o.value):#x}, expected {pending:#x}")
            if int(dut.wbq_empty_o.value) != int(not self.entries):
                self.error(f"wbq_empty_o = {int(dut.wbq_empty_o.value)} with {len(self.entries)} entries")
            if int(dut.wbq_nearly_full_o.value) != int(len(self.entries) >= N_WBQ - 1):
                self.error(f"wbq_nearly_full_o = {int(dut.wbq_nearly_full_o.value)} with "
                           f"{len(self.entries)} entries")

            if alloc is not None:
                entry = Entry(index, *alloc)
                entry.mapped = memory_node(self.regions, alloc[0]) is not None
                self.entries[index] = entry
            if cmd is not None and int(dut.cmd_ready_o.value):
                if cmd.kind in WRITES:
                    entry = self.entries[cmd.wbq_idx]
                    cmd.entry = entry
                    entry.ready = True
                    entry.ready_cycle = self.cycle
                    entry.ptl = cmd.kind == WRITE_PTL
                    entry.qos = cmd.qos
                    entry.lb = cmd.lb
                    entry.data = {b: self.lb.get((cmd.lb, b)) for b in (0, 1)}
                    cmd.mapped = entry.mapped
                cmd.accept_cycle = self.cycle
                self.outstanding[cmd.trk] = cmd
                self.accepted.append(cmd)
                cmd = None
            if int(dut.crd_take_o.value):
                self.on_take(int(dut.crd_take_o.value))
            if int(dut.req_valid_o.value):
                flit = int(dut.req_flit_o.value)
                self.on_request(flit)
                part = REQ.unpack(flit)["part_id"]
                if not int(dut.bw_evt_valid_o.value) or int(dut.bw_evt_part_o.value) != part:
                    self.error("request without its bandwidth event")
            self.evt["read"] += int(dut.evt_read_o.value)
            self.evt["write"] += int(dut.evt_write_o.value)
            self.evt["dmt"] += int(dut.evt_dmt_o.value)
            self.evt["bw"] += int(dut.bw_evt_valid_o.value)
            if int(dut.wdat_valid_o.value) and int(dut.wdat_ready_i.value):
                self.on_wdat(int(dut.wdat_flit_o.value))
            if int(dut.lb_wr_valid_o.value) and int(dut.lb_wr_ready_i.value):
                self.on_lb_write(int(dut.lb_wr_o.value))
            if int(dut.lb_rd_valid_o.value) and int(dut.lb_rd_ready_i.value):
                rd = LB_RD.unpack(int(dut.lb_rd_o.value))
                self.lb_read_pending = (rd["lb"], rd["beat"])
            if dat_hold is not None and int(dut.dat_ready_o.value):
                dat_hold = None
            if rsp_hold is not None and int(dut.rsp_ready_o.value):
                rsp_hold = None
            if int(dut.done_valid_o.value):
                self.check_done(int(dut.done_o.value))
            if int(dut.lb_free_valid_o.value) != int(dut.wbq_release_o.value):
                self.error("lb_free_valid_o and wbq_release_o differ")
            if int(dut.lb_free_valid_o.value):
                self.on_release(int(dut.lb_free_idx_o.value))
            if int(dut.unmapped_valid_o.value):
                self.unmapped.append(ERR_REC.unpack(int(dut.unmapped_rec_o.value)))
            if int(dut.mem_err_valid_o.value):
                self.mem_err.append(ERR_REC.unpack(int(dut.mem_err_rec_o.value)))

    async def drain(self, limit=20000):
        for _ in range(limit):
            if not (self.cmd_queue or self.outstanding or self.alloc_queue or self.dat_queue
                    or self.rsp_queue or self.entries):
                break
            await FallingEdge(self.dut.clk_i)
        await ClockCycles(self.dut.clk_i, 4)
        await ReadOnly()
        assert not self.outstanding, f"commands never done: {sorted(self.outstanding)}"
        assert not self.entries, f"write-back entries never freed: {sorted(self.entries)}"
        assert int(self.dut.busy_o.value) == 0, "busy_o high with nothing outstanding"

    def finish(self):
        self.running = False
        assert not self.errors, "\n".join(self.errors[:20])
        reads = sum(1 for _, kind, _ in self.sent if kind == "read")
        writes = sum(1 for _, kind, _ in self.sent if kind == "write")
        assert self.evt["read"] == reads and self.evt["write"] == writes, f"events {self.evt}"
        assert self.evt["bw"] == reads + writes


def preload(bench, lb):
    for beat in (0, 1):
        bench.lb[(lb, beat)] = (random.getrandbits(32), random.getrandbits(256), random.randrange(16))


@cocotb.test()
async def map_and_reads(dut):
    """DMT and node reads over every region shape, with unmapped addresses mixed in."""
    random.seed(11)
    bench = Bench(dut, lb_wr_ready=0.7)
    await bench.reset()
    for number in range(300):
        kind = random.choice((READ_DMT, READ_DMT, READ_NODE))
        # A node read owns its line buffer, so node reads use trackers 0 to 31 and buffer = tracker
        trk = random.randrange(32) if kind == READ_NODE else random.randrange(32, N_TRK)
        line = random_line(bench.regions, unmapped_prob=0.1)
        bench.cmd_queue.append(Read(trk, kind, line, lb=trk % 32, return_nid=random.randrange(64),
                                    return_txn_id=random.randrange(256), qos=random.randrange(16),
                                    part=random.randrange(64), excl=random.randrange(2),
                                    grant=random.randrange(3)))
    await bench.drain()
    bench.finish()
    unmapped = [c for c in bench.done if c[1]["err"] == ERR_NDERR]
    assert len(bench.unmapped) == len(unmapped) > 0
    assert bench.evt["dmt"] == sum(1 for _, d in bench.done if d["kind"] == READ_DMT and d["err"] == ERR_OK)


@cocotb.test()
async def map_boundaries(dut):
    """First and last lines of each region, one past the limit, and the interleave granules."""
    random.seed(12)
    bench = Bench(dut)
    await bench.reset()
    lines = []
    for region in bench.regions:
        if region is None:
            continue
        first = (region.base << 12) >> 6
        last = (((region.limit + 1) << 12) >> 6) - 1
        lines += [first, last, last + 1, first + region.granule // 64, first + 3 * region.granule // 64 - 1]
    expected_unmapped = []
    for number, line in enumerate(lines):
        bench.cmd_queue.append(Read(number % N_TRK, READ_DMT, line))
        if memory_node(bench.regions, line) is None:
            expected_unmapped.append(line << 6)
    await bench.drain()
    bench.finish()
    assert [rec["addr"] for rec in bench.unmapped] == expected_unmapped


@cocotb.test()
async def per_node_credits(dut):
    """Node 2 has no credit for a while: its reads wait, the others pass, nothing exceeds a credit."""
    random.seed(13)
    regions = [Region(0, 0xFFFF_FFFF, 0, 8, 256)] + [None] * 7
    bench = Bench(dut, regions=regions, credits=2, mem_delay=(20, 40))
    bench.credits[2] = 0
    bench.max_credits[2] = 0
    await bench.reset()
    for trk in range(40):
        node = 2 if trk < 10 else random.randrange(N_MEM)
        line = ((random.randrange(1 << 20) << 11) | (node << 8)) >> 6
        bench.cmd_queue.append(Read(trk, random.choice((READ_DMT, READ_NODE)), line, lb=trk % 32))
    await ClockCycles(dut.clk_i, 200)
    node2 = [r for r in bench.outstanding.values() if memory_node(regions, r.line) == 2]
    assert len(node2) >= 10 and all(r.sent_cycle is None for r in node2), "reads to node 2 went without credit"
    others = sum(1 for _, kind, _ in bench.sent if kind == "read")
    assert others >= 25, f"only {others} reads to other nodes went while node 2 had no credit"
    bench.max_credits[2] = 1
    bench.credits[2] = 1
    await bench.drain()
    bench.finish()
    assert bench.max_in_flight[2] == 1
    assert max(bench.max_in_flight) <= 2


@cocotb.test()
async def write_back_queue(dut):
    """Allocation to full, search, write requests with both beats from the buffer, Comp and release."""
    random.seed(14)
    bench = Bench(dut, lb_rd_ready=0.6, wdat_ready=0.5)
    await bench.reset()
    lines = [random_line(bench.regions) for _ in range(N_WBQ)]
    for number, line in enumerate(lines):
        preload(bench, number)
        bench.alloc_queue.append((line, number, random.randrange(64)))
    await ClockCycles(dut.clk_i, N_WBQ + 3)
    await ReadOnly()
    assert int(dut.wbq_full_o.value) == 1, "queue not full after sixteen allocations"
    groups = 0
    for line in lines:
        groups |= data_group(line)
    assert int(dut.wbq_grp_pending_o.value) == groups, "held entries not reported against their groups"
    await FallingEdge(dut.clk_i)
    bench.search_queue = lines + [line ^ 1 for line in lines]
    await ClockCycles(dut.clk_i, 2 * N_WBQ + 2)
    for index, entry in sorted(bench.entries.items()):
        bench.cmd_queue.append(Read(40 + index % 20, WRITE, entry.line, lb=entry.lb, qos=index))
        bench.cmd_queue[-1].wbq_idx = index
    await bench.drain()
    bench.finish()
    assert len(bench.releases) == N_WBQ
    assert len(bench.done) == N_WBQ


@cocotb.test()
async def comp_before_data(dut):
    """A Comp that overtakes the write data frees the entry only after both beats have left."""
    random.seed(18)
    bench = Bench(dut, wdat_ready=0.2, lb_rd_ready=0.5, early_comp=True)
    await bench.reset()
    for number in range(8):
        preload(bench, number)
        bench.alloc_queue.append((random_line(bench.regions), number, number))
    await ClockCycles(dut.clk_i, 12)
    for index, entry in sorted(bench.entries.items()):
        cmd = Read(index, WRITE, entry.line, lb=entry.lb)
        cmd.wbq_idx = index
        bench.cmd_queue.append(cmd)
    await bench.drain()
    bench.finish()
    assert len(bench.releases) == 8


@cocotb.test()
async def bandwidth_yield(dut):
    """Reads of an over-limit partition wait while another partition's reads are ready to go."""
    random.seed(15)
    regions = [Region(0, 0xFFFF_FFFF, 0, 1, 256)] + [None] * 7
    bench = Bench(dut, regions=regions, credits=1, mem_delay=(3, 3))
    await bench.reset()
    bench.bw_over = 1 << 5
    for trk in range(20):
        part = 5 if trk < 10 else 9
        bench.cmd_queue.append(Read(trk, READ_DMT, random_line(regions), part=part))
    await bench.drain()
    bench.finish()
    # No over-limit read went while an in-limit one was waiting in its slot
    under = [r for r in bench.accepted if r.part == 9]
    over_sends = [(cycle, trk) for cycle, kind, trk in bench.sent if trk < 10]
    for cycle, trk in over_sends:
        waiting = [r.trk for r in under if r.accept_cycle < cycle < r.sent_cycle]
        assert not waiting, f"over-limit tracker {trk} sent at {cycle} while {waiting} waited"
    late_over = [cycle for cycle, _ in over_sends if cycle > min(r.accept_cycle for r in under)]
    assert late_over, "the over-limit partition never yielded and then resumed"


@cocotb.test()
async def errors(dut):
    """DERR read data, an error Comp, an unmapped write-back, unexpected memory flits."""
    random.seed(16)
    bench = Bench(dut)
    await bench.reset()
    good = random_line(bench.regions)
    bench.cmd_queue.append(Read(3, READ_NODE, good, lb=7, data_err=ERR_DERR))
    bench.cmd_queue.append(Read(4, READ_NODE, random_line(bench.regions), lb=8, data_err=(ERR_NDERR, ERR_DERR)))
    bad_write = random_line(bench.regions)
    bench.comp_err[bad_write] = ERR_DERR
    preload(bench, 9)
    preload(bench, 10)
    unmapped_line = 0x0000_9000_0000 >> 6
    bench.alloc_queue += [(bad_write, 9, 1), (unmapped_line, 10, 2)]
    await ClockCycles(dut.clk_i, 4)
    for index, line, lb, trk in ((0, bad_write, 9, 20), (1, unmapped_line, 10, 21)):
        cmd = Read(trk, WRITE, line, lb=lb)
        cmd.wbq_idx = index
        bench.cmd_queue.append(cmd)
    await bench.drain()
    # Flits nobody asked for
    bench.dat_queue.append((bench.cycle + 1, DAT.pack(txn_id=5, opcode=P["DAT_COMP_DATA"])))
    bench.rsp_queue.append((bench.cycle + 1, RSP.pack(txn_id=0x43, opcode=P["RSP_COMP"])))
    bench.rsp_queue.append((bench.cycle + 1, RSP.pack(txn_id=0x10, opcode=P["RSP_DBID"])))
    await bench.drain()
    bench.finish()
    causes = sorted(rec["info"] >> 6 for rec in bench.mem_err)
    assert causes == [0, 0, 1, 2, 2, 3], f"error records {bench.mem_err}"
    read_err = [rec for rec in bench.mem_err if rec["info"] == 3][0]
    assert read_err["addr"] == good << 6 and read_err["info"] & 0x3F == 3
    assert [rec["addr"] for rec in bench.unmapped] == [unmapped_line << 6]


@cocotb.test()
async def unmapped_victim_write(dut):
    """Trackers of a mapped line write back an unmapped and a mapped victim, and another tracker
    writes its own unmapped line. Only that own write is done with NDERR, and both unmapped writes
    make a record."""
    random.seed(23)
    bench = Bench(dut)
    await bench.reset()
    own = random_line(bench.regions)
    victim_line = 0x0000_9000_0040 >> 6
    own_unmapped = 0x0000_9000_1000 >> 6
    mapped_victim = random_line(bench.regions)
    for lb in (11, 12, 13):
        preload(bench, lb)
    bench.alloc_queue += [(victim_line, 11, 3), (own_unmapped, 12, 4), (mapped_victim, 13, 5)]
    await ClockCycles(dut.clk_i, 5)
    commands = ((0, own, 11, 25), (1, own_unmapped, 12, 26), (2, own, 13, 27))
    for index, line, lb, trk in commands:
        cmd = Read(trk, random.choice(WRITES), line, lb=lb)
        cmd.wbq_idx = index
        bench.cmd_queue.append(cmd)
    await bench.drain()
    bench.finish()
    errs = {d["trk"]: d["err"] for _, d in bench.done}
    assert errs == {25: ERR_OK, 26: ERR_NDERR, 27: ERR_OK}, f"write dones {errs}"
    records = sorted((rec["addr"], rec["info"] & 0x3F) for rec in bench.unmapped)
    assert records == [(victim_line << 6, 25), (own_unmapped << 6, 26)], f"unmapped records {bench.unmapped}"


@cocotb.test()
async def read_errors_per_beat(dut):
    """Node reads with every pair of beat errors, beats in both orders. Each beat's error goes to
    the line buffer with it, and the done carries NDERR only when both beats were NDERR."""
    random.seed(18)
    bench = Bench(dut)
    await bench.reset()
    codes = (ERR_OK, ERR_DERR, ERR_NDERR)
    trk = 0
    for first in codes:
        for second in codes:
            for order in ([0, 1], [1, 0]):
                bench.cmd_queue.append(Read(trk, READ_NODE, random_line(bench.regions), lb=trk,
                                            data_err=(first, second), beat_order=order))
                trk += 1
    await bench.drain()
    bench.finish()
    records = [rec for rec in bench.mem_err if rec["info"] >> 6 == 0]
    assert len(records) == 2 * 8, f"{len(records)} read-data error records, expected 16"


@cocotb.test()
async def random_traffic(dut):
    """Reads, write-backs and searches together, with backpressure on every port."""
    random.seed(17)
    bench = Bench(dut, lb_wr_ready=0.6, lb_rd_ready=0.6, wdat_ready=0.6, credits=3)
    await bench.reset()
    for step in range(600):
        used = {e.lb for e in bench.entries.values()} | {a[1] for a in bench.alloc_queue}
        free = [lb for lb in range(16, 32) if lb not in used]
        if random.random() < 0.3 and free:
            lb = random.choice(free)
            preload(bench, lb)
            bench.alloc_queue.append((random_line(bench.regions), lb, random.randrange(64)))
        else:
            kind = random.choice((READ_DMT, READ_NODE))
            # Node reads own buffers 0 to 15, write-backs 16 to 31, writes use trackers 48 and up
            trk = random.randrange(16) if kind == READ_NODE else random.randrange(16, 48)
            bench.cmd_queue.append(Read(trk, kind, random_line(bench.regions, 0.05), lb=trk % 32,
                                        part=random.randrange(64)))
        if random.random() < 0.1:
            bench.bw_over = random.getrandbits(64)
        await FallingEdge(dut.clk_i)
        # Entries get their write command a little after allocation, as the POC would send it
        for index, entry in list(bench.entries.items()):
            if not entry.ready and not getattr(entry, "queued", False) and random.random() < 0.3:
                entry.queued = True
                cmd = Read(N_TRK - 1 - index, WRITE, entry.line, lb=entry.lb, qos=random.randrange(16))
                cmd.wbq_idx = index
                bench.cmd_queue.append(cmd)
    while bench.alloc_queue:
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    for index, entry in list(bench.entries.items()):
        if not getattr(entry, "queued", False):
            entry.queued = True
            cmd = Read(N_TRK - 1 - index, WRITE, entry.line, lb=entry.lb)
            cmd.wbq_idx = index
            bench.cmd_queue.append(cmd)
    await bench.drain(limit=60000)
    bench.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic empties the queue and clears every output; the first cycle after it works."""
    random.seed(19)
    bench = Bench(dut, wdat_ready=0.5)
    await bench.reset()
    for number in range(6):
        preload(bench, 16 + number)
        bench.alloc_queue.append((random_line(bench.regions), 16 + number, number))
    for trk in range(20):
        bench.cmd_queue.append(Read(trk, random.choice((READ_DMT, READ_NODE)), random_line(bench.regions), lb=trk))
    await ClockCycles(dut.clk_i, 8)
    for index in list(bench.entries)[:3]:
        cmd = Read(40 + index, WRITE, bench.entries[index].line, lb=bench.entries[index].lb)
        cmd.wbq_idx = index
        bench.cmd_queue.append(cmd)
    await ClockCycles(dut.clk_i, 20)
    assert bench.outstanding and bench.entries and bench.sent, "nothing in flight when the reset came"
    bench.running = False
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for name in ("cmd_valid_i", "wbq_alloc_valid_i", "rsp_valid_i", "dat_valid_i"):
        getattr(dut, name).value = 0
    await ReadOnly()
    for name in ("req_valid_o", "wdat_valid_o", "done_valid_o", "lb_wr_valid_o", "lb_rd_valid_o",
                 "lb_free_valid_o", "wbq_release_o", "mem_err_valid_o", "unmapped_valid_o", "busy_o",
                 "wbq_full_o", "wbq_grp_pending_o", "bw_evt_valid_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    assert int(dut.wbq_empty_o.value) == 1 and int(dut.cmd_ready_o.value) == 1
    await RisingEdge(dut.clk_i)

    bench = Bench(dut)
    line = random_line(bench.regions)
    bench.cmd_queue.append(Read(9, READ_NODE, line, lb=9))
    preload(bench, 30)
    bench.alloc_queue.append((random_line(bench.regions), 30, 4))
    await bench.reset(start_clock=False)
    await ClockCycles(dut.clk_i, 4)
    assert bench.accepted[0].accept_cycle == 1, "command of the first cycle after reset not taken"
    assert 0 in bench.entries, "allocation of the first cycle after reset did not get entry 0"
    cmd = Read(10, WRITE, bench.entries[0].line, lb=30)
    cmd.wbq_idx = 0
    bench.cmd_queue.append(cmd)
    await bench.drain()
    bench.finish()
    assert len(bench.done) == 2 and len(bench.releases) == 1


@cocotb.test()
async def partial_writes(dut):
    """Full and partial writes mixed: WriteNoSnpPtl with the buffer's byte enables, full writes every byte."""
    random.seed(20)
    bench = Bench(dut, lb_rd_ready=0.7, wdat_ready=0.7)
    await bench.reset()
    for number in range(N_WBQ):
        preload(bench, number)
        bench.alloc_queue.append((random_line(bench.regions), number, random.randrange(64)))
    await ClockCycles(dut.clk_i, N_WBQ + 4)
    kinds = {}
    for index, entry in sorted(bench.entries.items()):
        kinds[index] = WRITE_PTL if index % 2 else WRITE
        cmd = Read(40 + index, kinds[index], entry.line, lb=entry.lb, qos=index)
        cmd.wbq_idx = index
        bench.cmd_queue.append(cmd)
    await bench.drain()
    bench.finish()
    assert len(bench.releases) == N_WBQ
    assert sorted(kind for _, kind, _ in bench.sent) == ["write"] * N_WBQ
    # Every buffer held random byte enables, so a partial write that went out full would show here
    assert all(bench.lb[(lb, 0)][0] != FULL_BE for lb in range(N_WBQ))


@cocotb.test()
async def write_completion(dut):
    """A write whose tracker waits for Comp is done only after memory answered, with its error."""
    random.seed(21)
    bench = Bench(dut, mem_delay=(10, 30))
    await bench.reset()
    lines = [random_line(bench.regions) for _ in range(10)]
    unmapped_line = 0x0000_9000_0000 >> 6
    lines.append(unmapped_line)
    bench.comp_err[lines[3]] = ERR_DERR
    bench.comp_err[lines[4]] = ERR_NDERR
    for number, line in enumerate(lines):
        preload(bench, number)
        bench.alloc_queue.append((line, number, number))
    await ClockCycles(dut.clk_i, len(lines) + 4)
    waiting = []
    for index, entry in sorted(bench.entries.items()):
        cmd = Read(20 + index, random.choice(WRITES), entry.line, lb=entry.lb, wait_comp=int(index != 5))
        cmd.wbq_idx = index
        bench.cmd_queue.append(cmd)
        waiting.append(cmd)
    await bench.drain()
    bench.finish()
    done = {d["trk"]: (cycle, d) for cycle, d in bench.done}
    assert len(done) == len(lines)
    for cmd in waiting:
        cycle, record = done[cmd.trk]
        if cmd.wait_comp:
            assert cycle > cmd.entry.released, f"tracker {cmd.trk} done at {cycle}, entry retired at {cmd.entry.released}"
    errs = {cmd.entry.line: done[cmd.trk][1]["err"] for cmd in waiting}
    assert errs[lines[3]] == ERR_DERR and errs[lines[4]] == ERR_NDERR and errs[unmapped_line] == ERR_NDERR
    # The write that did not wait was done before memory could answer it
    plain = [cmd for cmd in waiting if not cmd.wait_comp][0]
    assert done[plain.trk][0] < plain.entry.released


@cocotb.test()
async def one_request_a_cycle(dut):
    """With credits at every node, reads that arrive one a cycle leave one a cycle, with no gap."""
    random.seed(22)
    regions = [Region(0, 0xFFFF_FFFF, 0, 8, 256)] + [None] * 7
    bench = Bench(dut, regions=regions, credits=8, mem_delay=(200, 200))
    await bench.reset()
    for trk in range(N_TRK):
        line = ((random.randrange(1 << 20) << 11) | ((trk % N_MEM) << 8)) >> 6
        bench.cmd_queue.append(Read(trk, READ_DMT, line, part=random.randrange(64)))
    await bench.drain()
    bench.finish()
    cycles = [cycle for cycle, kind, _ in bench.sent]
    assert len(cycles) == N_TRK
    assert cycles == list(range(cycles[0], cycles[0] + N_TRK)), f"gaps in the send cycles {cycles}"


def round_robin_order(waiting, over, last):
    """Send order of reads that all wait on one node: in-limit slots first, each class from the
    slot above the last winner and round again from slot 0, the pointer shared by both classes."""
    order = []
    waiting = set(waiting)
    while waiting:
        under = sorted(t for t in waiting if t not in over)
        pool = under or sorted(waiting)
        above = [t for t in pool if t > last]
        last = (above or pool)[0]
        order.append(last)
        waiting.remove(last)
    return order, last


@cocotb.test()
async def round_robin_on_one_node(dut):
    """Every slot waits on node 0, which has one credit. Reads leave one per credit in slot order
    from the last winner on, wrapping round, and over-limit slots only once no in-limit one waits."""
    random.seed(23)
    regions = [Region(0, 0xFFFF_FFFF, 0, 1, 256)] + [None] * 7
    bench = Bench(dut, regions=regions, credits=1, mem_delay=(3, 3))
    bench.credits[0] = 0
    await bench.reset()
    last = N_TRK - 1
    rounds = [(range(20), set()), (range(40), set()), (range(N_TRK), set(range(0, N_TRK, 2)))]
    for trackers, over in rounds:
        bench.bw_over = 1 << 1 if over else 0
        first = len(bench.sent)
        for trk in trackers:
            bench.cmd_queue.append(Read(trk, READ_DMT, random_line(regions), part=1 if trk in over else 0))
        # Hold the credit back until every read waits in its slot
        await ClockCycles(dut.clk_i, len(trackers) + 8)
        assert all(r.sent_cycle is None for r in bench.outstanding.values())
        bench.credits[0] = 1
        await bench.drain()
        expected, last = round_robin_order(trackers, over, last)
        sent = [trk for _, kind, trk in bench.sent[first:] if kind == "read"]
        assert sent == expected, f"send order {sent}, expected {expected}"
        bench.credits[0] = 0
        await ClockCycles(dut.clk_i, 8)
    bench.finish()
