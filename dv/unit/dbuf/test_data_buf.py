"""Line buffers and responses: allocation, port arbitration, merges, inbound paths, RSP and DAT out."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from shn_pkg import load

PKG = load()
P = PKG.params
LB_WR = PKG.structs["shn_lb_wr_t"]
LB_RD = PKG.structs["shn_lb_rd_t"]
LB_DATA = PKG.structs["shn_lb_data_t"]
RSP = PKG.structs["shn_rsp_flit_t"]
DAT = PKG.structs["shn_dat_flit_t"]
RSP_CMD = PKG.structs["shn_rsp_cmd_t"]
EV = PKG.structs["shn_trk_ev_t"]

NODE_ID = 0x21
N_LB = P["N_LB"]
N_TRK = P["N_TRK"]
LB_W = P["LB_W"]
ALL_BE = (1 << 32) - 1
WORDS = 4


def pack_array(struct, values):
    word = 0
    for index, value in enumerate(values):
        word |= struct.pack(value) << (index * struct.width)
    return word


def byte_mask(be):
    mask = 0
    for i in range(32):
        if (be >> i) & 1:
            mask |= 0xFF << (8 * i)
    return mask


class BeatModel:
    """Byte-valid state, data and poison of one beat of one buffer.

    The byte-valid state changes when a write is accepted; the row itself changes one cycle
    later for a whole-beat write and two cycles later for a merging one, and a read sees the
    row as it was when the read was accepted.
    """

    def __init__(self):
        self.valid_now = 0
        self.valid = 0
        self.data = 0
        self.poison = 0
        self.history = []
        self.pending = []

    def write(self, cycle, be, data, poison, merge, fill=False):
        self.history.append((hex(be), merge, hex(self.valid_now)))
        # The data-array port fills around valid bytes of a buffer marked for it
        if fill:
            merge = 1
        mask = be & ~self.valid_now if merge else be
        keep = self.valid_now & ~mask
        self.valid_now |= be
        if mask == 0:
            return
        # Only a write that keeps valid bytes reads the row first
        visible = cycle + 1 if keep == 0 else cycle + 2
        self.pending.append((visible, mask, keep, self.valid_now, data, poison))

    def settle(self, cycle):
        for entry in [e for e in self.pending if e[0] <= cycle]:
            self.pending.remove(entry)
            _, mask, keep, valid, data, poison = entry
            new_poison = 0
            for w in range(WORDS):
                word_new = (mask >> (8 * w)) & 0xFF
                word_keep = (keep >> (8 * w)) & 0xFF
                bit = (word_new and (poison >> w) & 1) or (word_keep and (self.poison >> w) & 1)
                new_poison |= int(bool(bit)) << w
            bytes_mask = byte_mask(mask)
            self.data = (self.data & ~bytes_mask) | (data & bytes_mask)
            self.poison = new_poison
            self.valid = valid

    def snapshot(self):
        return (self.valid, self.data, self.poison)

    @staticmethod
    def check(snap, got, tag):
        valid, data, poison = snap
        unknown = got.get("unknown", {"be": 0, "data": 0, "poison": 0})
        assert unknown["be"] == 0, tag
        assert got["be"] == valid, (tag, hex(got["be"]), hex(valid))
        mask = byte_mask(valid)
        assert unknown["data"] & mask == 0, (tag, "unknown bytes where valid")
        assert got["data"] & mask == data & mask, (tag, "data")
        for w in range(WORDS):
            if (valid >> (8 * w)) & 0xFF:
                assert not (unknown["poison"] >> w) & 1, (tag, "unknown poison", w)
                assert (got["poison"] >> w) & 1 == (poison >> w) & 1, (tag, "poison", w)


class Bench:
    def __init__(self, dut, ready_prob=1.0):
        self.dut = dut
        self.ready_prob = ready_prob
        self.cycle = 0
        self.lb = {}
        self.allocated = set()
        self.trk_lb = [random.randrange(N_LB) for _ in range(N_TRK)]
        self.alloc_req = False
        self.alloc_pair = False
        self.pool_free = set(range(N_LB))
        self.grants = []
        self.pair_grants = []
        self.free_next = []
        self.wr_q = [[] for _ in range(3)]
        self.rd_q = [[] for _ in range(3)]
        self.rd_expect = [None] * 3
        self.rd_done = [0] * 3
        self.rsp_in = []
        self.dat_in = []
        self.rsp_cmds = []
        self.ing = []
        self.da = []
        self.rsp_out = []
        self.dat_out = []
        self.events = [[], [], []]
        self.snp_rsp = []
        self.snp_dat = []
        self.proto_err = 0
        self.proto_codes = []
        self.dat_in_stalls = 0
        # Tracker expectations as the POC queue and the snoop engine show them
        self.busy = (1 << N_TRK) - 1
        self.wdata = (1 << N_TRK) - 1
        self.snp_ok = 1
        self.snoop = (1 << N_TRK) - 1
        self.staged = []
        self.wd_seen = {}
        self.pair_done = None
        self.wr_apply = []
        self.fill_lbs = 0
        # Handshakes seen under both snoop verdicts in the cycles a snoop beat leaves the stage
        self.probe_verdict = False
        self.verdict_probes = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.node_id_i.value = NODE_ID
        dut.lb_pwr_i.value = 0
        for name in ("alloc_req_i", "alloc_pair_i", "free_valid_i", "free_idx_i", "wr_valid_i", "wr_i",
                     "rd_valid_i", "rd_i", "rsp_in_valid_i", "rsp_in_flit_i", "dat_in_valid_i",
                     "dat_in_flit_i", "rsp_cmd_valid_i", "rsp_cmd_i", "ing_rsp_valid_i",
                     "ing_rsp_flit_i", "da_dat_valid_i", "da_dat_flit_i", "rsp_out_ready_i",
                     "dat_out_ready_i"):
            getattr(dut, name).value = 0
        self.drive_trk_lb()
        dut.lb_fill_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    def drive_trk_lb(self):
        word = 0
        for trk, lb in enumerate(self.trk_lb):
            word |= lb << (trk * LB_W)
        self.dut.trk_lb_i.value = word
        self.dut.trk_wdata_lb_i.value = word

    async def allocate(self, count):
        got = []
        for _ in range(count):
            self.alloc_req = True
            start = len(self.grants)
            for _ in range(5):
                await FallingEdge(self.dut.clk_i)
                if len(self.grants) > start:
                    break
            self.alloc_req = False
            assert len(self.grants) > start, "no grant"
            got.append(self.grants[-1])
        await FallingEdge(self.dut.clk_i)
        return got

    def apply_write(self, wr, port=None):
        self.lb.setdefault((wr["lb"], wr["beat"]), BeatModel()).write(
            self.cycle, wr["be"], wr["data"], wr["poison"], wr["merge"],
            fill=port == 0 and (self.fill_lbs >> wr["lb"]) & 1)

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.alloc_req_i.value = int(self.alloc_req)
            dut.alloc_pair_i.value = int(self.alloc_pair)
            frees = self.free_next[:2]
            self.free_next = self.free_next[2:]
            dut.free_valid_i.value = sum(1 << i for i in range(len(frees)))
            dut.free_idx_i.value = sum(lb << (LB_W * i) for i, lb in enumerate(frees))
            for lb in frees:
                self.allocated.discard(lb)
            heads = [q[0] if q else None for q in self.wr_q]
            dut.wr_valid_i.value = sum(1 << i for i, h in enumerate(heads) if h is not None)
            dut.wr_i.value = pack_array(LB_WR, [h or {} for h in heads])
            rheads = [q[0] if q else None for q in self.rd_q]
            dut.rd_valid_i.value = sum(1 << i for i, h in enumerate(rheads) if h is not None)
            dut.rd_i.value = pack_array(LB_RD, [h or {} for h in rheads])
            dut.rsp_in_valid_i.value = int(bool(self.rsp_in))
            dut.rsp_in_flit_i.value = RSP.pack(self.rsp_in[0]) if self.rsp_in else 0
            dut.dat_in_valid_i.value = int(bool(self.dat_in))
            dut.dat_in_flit_i.value = DAT.pack(self.dat_in[0]) if self.dat_in else 0
            dut.rsp_cmd_valid_i.value = int(bool(self.rsp_cmds))
            dut.rsp_cmd_i.value = RSP_CMD.pack(self.rsp_cmds[0]) if self.rsp_cmds else 0
            dut.ing_rsp_valid_i.value = int(bool(self.ing))
            dut.ing_rsp_flit_i.value = RSP.pack(self.ing[0]) if self.ing else 0
            dut.da_dat_valid_i.value = int(bool(self.da))
            dut.da_dat_flit_i.value = DAT.pack(self.da[0]) if self.da else 0
            dut.rsp_out_ready_i.value = int(random.random() < self.ready_prob)
            dut.dat_out_ready_i.value = int(random.random() < self.ready_prob)
            dut.trk_busy_i.value = self.busy
            dut.trk_wdata_i.value = self.wdata
            dut.snp_dat_ok_i.value = self.snp_ok
            dut.trk_snoop_i.value = self.snoop
            if self.probe_verdict:
                await self.probe_handshakes()

            await ReadOnly()
            # Read data of last cycle's accepted reads
            # Ports that read nothing may show unknown values in a four-state simulator
            rd_data = dut.rd_data_o.value
            for port in range(3):
                if self.rd_expect[port] is not None:
                    low = port * LB_DATA.width
                    bits = str(rd_data[low + LB_DATA.width - 1:low])
                    unknown = int(bits.translate(str.maketrans("01xXzZuUwW-", "00111111111")), 2)
                    got = LB_DATA.unpack(int(bits.translate(str.maketrans("xXzZuUwW-", "000000000")), 2))
                    got["unknown"] = LB_DATA.unpack(unknown)
                    tag, snap = self.rd_expect[port]
                    BeatModel.check(snap, got, (port,) + tag)
                    self.rd_done[port] += 1
                    self.rd_expect[port] = None
            for model in self.lb.values():
                model.settle(self.cycle)
            # The readies count the buffers free in this cycle; a free counts from the next
            pair = int(dut.alloc_pair_i.value)
            assert int(dut.alloc_ready_o.value) == (len(self.pool_free) >= 1)
            assert int(dut.alloc_pair_ready_o.value) == (len(self.pool_free) >= 2)
            ready = int(dut.alloc_pair_ready_o.value if pair else dut.alloc_ready_o.value)
            if int(dut.alloc_req_i.value) and ready:
                lb = int(dut.alloc_idx_o.value)
                taken = [lb]
                assert lb not in self.allocated, lb
                assert lb == min(self.pool_free), lb
                if pair:
                    other = int(dut.alloc_pair_idx_o.value)
                    assert other == max(self.pool_free) and other != lb, (lb, other)
                    taken.append(other)
                    self.pair_grants.append((lb, other))
                for index in taken:
                    self.allocated.add(index)
                    self.pool_free.discard(index)
                    self.lb[(index, 0)] = BeatModel()
                    self.lb[(index, 1)] = BeatModel()
                self.grants.append(lb)
            else:
                assert not self.alloc_req or len(self.pool_free) < (2 if pair else 1)
            self.pool_free |= set(frees)
            wr_ready = int(dut.wr_ready_o.value)
            for port in range(3):
                if heads[port] is not None and (wr_ready >> port) & 1:
                    self.wr_apply.append((port, heads[port]))
                    self.wr_q[port].pop(0)
            rd_ready = int(dut.rd_ready_o.value)
            for port in range(3):
                if rheads[port] is not None and (rd_ready >> port) & 1:
                    key = (rheads[port]["lb"], rheads[port]["beat"])
                    self.rd_expect[port] = (key, self.lb[key].snapshot())
                    self.rd_q[port].pop(0)
            if self.rsp_in:
                assert int(dut.rsp_in_ready_o.value)
                self.rsp_in.pop(0)
            # A DAT flit is judged and written as it leaves the stage register, a cycle or more
            # after it was taken
            pair_done = None
            if int(dut.dq_go.value):
                pair_done = self.leave_stage(self.staged.pop(0))
            self.pair_done = pair_done
            if self.dat_in:
                if int(dut.dat_in_ready_o.value):
                    self.staged.append(self.dat_in.pop(0))
                else:
                    self.dat_in_stalls += 1
            if self.rsp_cmds and int(dut.rsp_cmd_ready_o.value):
                self.rsp_cmds.pop(0)
            if self.ing and int(dut.ing_rsp_ready_o.value):
                self.ing.pop(0)
            if self.da and int(dut.da_dat_ready_o.value):
                self.da.pop(0)
            if int(dut.rsp_out_valid_o.value) and int(dut.rsp_out_ready_i.value):
                self.rsp_out.append((self.cycle, RSP.unpack(dut.rsp_out_flit_o.value)))
            if int(dut.dat_out_valid_o.value) and int(dut.dat_out_ready_i.value):
                self.dat_out.append((self.cycle, DAT.unpack(dut.dat_out_flit_o.value)))
            ev_valid = int(dut.ev_valid_o.value)
            ev_word = int(dut.ev_o.value)
            for port in range(3):
                if (ev_valid >> port) & 1:
                    self.events[port].append((self.cycle, EV.unpack(ev_word >> (port * EV.width))))
            if int(dut.snp_rsp_valid_o.value):
                self.snp_rsp.append(RSP.unpack(dut.snp_rsp_flit_o.value))
            if int(dut.snp_dat_valid_o.value):
                self.snp_dat.append(DAT.unpack(dut.snp_dat_flit_o.value))
            errors = int(dut.proto_err_o.value)
            idle = int(dut.proto_idle_o.value)
            for port in range(2):
                if (errors >> port) & 1:
                    self.proto_err += 1
                    self.proto_codes.append(("rsp", "dat")[port] + (" 3" if (idle >> port) & 1 else " 2"))
            for port, wr in self.wr_apply:
                self.apply_write(wr, port)
            self.wr_apply = []

    async def probe_handshakes(self):
        dut = self.dut
        await Timer(1, unit="ps")
        if not int(dut.dq_go.value) or not int(dut.snp_dat_valid_o.value):
            return
        seen = []
        for verdict in (0, 1):
            dut.snp_dat_ok_i.value = verdict
            await Timer(1, unit="ps")
            seen.append(tuple(int(getattr(dut, name).value)
                              for name in ("rd_ready_o", "wr_ready_o", "dat_in_ready_o")))
        dut.snp_dat_ok_i.value = self.snp_ok
        await Timer(1, unit="ps")
        self.verdict_probes.append(seen)

    def leave_stage(self, flit):
        """Apply a staged DAT flit as the tracker expectations allow; returns the tracker whose
        write-data pair it completes."""
        trk = flit["txn_id"]
        live = trk < N_TRK and (self.busy >> trk) & 1
        wdata = flit["opcode"] in (P["DAT_COPY_BACK_WR"], P["DAT_NON_COPY_BACK_WR"])
        cancel = flit["opcode"] == P["DAT_WRITE_DATA_CANCEL"]
        snoop = flit["opcode"] in (P["DAT_SNP_RESP_DATA"], P["DAT_SNP_RESP_DATA_FWDED"])
        seen = self.wd_seen.setdefault(trk, set())
        wd_ok = live and (wdata or cancel) and (self.wdata >> trk) & 1 \
            and flit["data_id"] not in seen and self.pair_done != trk
        written = (wd_ok and wdata and not (flit["opcode"] == P["DAT_COPY_BACK_WR"]
                                            and flit["resp"] & 3 == 0)) \
            or (live and snoop and self.snp_ok)
        # Copy-back data in state I is not written
        if written:
            self.wr_apply.append((None, dict(lb=self.trk_lb[trk], beat=flit["data_id"], be=flit["be"],
                                             data=flit["data"], poison=flit["poison"],
                                             merge=int(snoop))))
        if wd_ok:
            seen.add(flit["data_id"])
            if len(seen) == 2:
                seen.clear()
                return trk
        return None

    async def drain(self, limit=3000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if (not any(self.wr_q) and not any(self.rd_q) and not self.rsp_in and not self.dat_in
                    and not self.staged
                    and not self.rsp_cmds and not self.ing and not self.da
                    and all(e is None for e in self.rd_expect) and not int(self.dut.busy_o.value)):
                return
        raise AssertionError("did not drain")


@cocotb.test()
async def test_alloc_free(dut):
    """Grants come in the cycle of the request, lowest free first, until none is free."""
    bench = Bench(dut)
    await bench.start()
    got = await bench.allocate(N_LB)
    assert got == list(range(N_LB))
    bench.alloc_req = True
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    assert len(bench.grants) == N_LB
    bench.alloc_req = False
    bench.free_next = [7, 19]
    await ClockCycles(dut.clk_i, 2)
    got = await bench.allocate(2)
    assert got == [7, 19]
    await bench.drain()


@cocotb.test()
async def test_pair_alloc(dut):
    """A pair takes the lowest and the highest free buffer, and only while two are free in its
    own cycle. The bench checks both readies against its count of free buffers every cycle, in
    which a buffer freed in a cycle counts from the next one."""
    bench = Bench(dut)
    await bench.start()
    await bench.allocate(N_LB - 2)

    async def pairs(count, cycles=6):
        bench.alloc_req = bench.alloc_pair = True
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            if len(bench.pair_grants) == count:
                break
        bench.alloc_req = bench.alloc_pair = False
        return bench.pair_grants

    # The last two go as one pair
    assert await pairs(1) == [(N_LB - 2, N_LB - 1)]

    # With one buffer free a pair waits, also through the cycle that frees a second one
    bench.free_next = [5]
    await ClockCycles(dut.clk_i, 2)
    bench.alloc_req = bench.alloc_pair = True
    await ClockCycles(dut.clk_i, 4)
    assert len(bench.pair_grants) == 1, "a pair was granted with one buffer free"
    bench.free_next = [9]
    assert (await pairs(2))[1] == (5, 9)

    # Two freed in the cycle of the request
    bench.free_next = [3, 20]
    assert (await pairs(3))[2] == (3, 20)
    await bench.drain()


@cocotb.test()
async def test_ports_and_merges(dut):
    """Random full, partial and merging writes from three ports against reads from three ports."""
    bench = Bench(dut)
    await bench.start()
    lbs = await bench.allocate(8)
    # Reads follow their own writes so each port sees a settled buffer
    for _ in range(400):
        port = random.randrange(3)
        lb = random.choice(lbs)
        beat = random.randrange(2)
        kind = random.random()
        be = ALL_BE if kind < 0.4 else random.getrandbits(32)
        merge = int(kind > 0.7)
        bench.wr_q[port].append(dict(lb=lb, beat=beat, merge=merge, be=be,
                                     data=random.getrandbits(256), poison=random.getrandbits(4)))
        if random.random() < 0.5:
            await bench.drain()
            bench.rd_q[random.randrange(3)].append(dict(lb=lb, beat=beat))
        if random.random() < 0.3:
            await FallingEdge(dut.clk_i)
    await bench.drain()
    for port in range(3):
        for lb in lbs:
            for beat in range(2):
                bench.rd_q[port].append(dict(lb=lb, beat=beat))
    await bench.drain()
    assert sum(bench.rd_done) > 100
    # A buffer allocated again shows no byte valid until it is written
    bench.free_next = list(lbs)
    await ClockCycles(dut.clk_i, 6)
    again = await bench.allocate(8)
    assert sorted(again) == sorted(lbs)
    before = sum(bench.rd_done)
    for lb in again:
        for beat in range(2):
            bench.rd_q[lb % 3].append(dict(lb=lb, beat=beat))
    await bench.drain()
    assert sum(bench.rd_done) == before + 16


@cocotb.test()
async def test_concurrent_traffic(dut):
    """Writes and reads on every port at once to distinct buffers, with inbound data beside them."""
    bench = Bench(dut)
    await bench.start()
    lbs = await bench.allocate(24)
    for trk in range(N_TRK):
        bench.trk_lb[trk] = lbs[16 + trk % 8]
    bench.drive_trk_lb()
    for round_index in range(40):
        for port in range(3):
            lb = lbs[port * 5 + round_index % 5]
            for beat in range(2):
                bench.wr_q[port].append(dict(lb=lb, beat=beat, merge=0,
                                             be=ALL_BE if random.random() < 0.7 else random.getrandbits(32),
                                             data=random.getrandbits(256), poison=random.getrandbits(4)))
        for trk in random.sample(range(8), 2):
            for beat in random.sample([0, 1], 2):
                bench.dat_in.append(dict(opcode=P["DAT_COPY_BACK_WR"], txn_id=trk, data_id=beat,
                                         be=ALL_BE, data=random.getrandbits(256), poison=0,
                                         resp=2))
        await bench.drain()
        for port in range(3):
            for beat in range(2):
                bench.rd_q[port].append(dict(lb=lbs[((port + 1) % 3) * 5 + round_index % 5], beat=beat))
        await bench.drain()
    assert sum(bench.rd_done) == 40 * 6


@cocotb.test()
async def test_inbound(dut):
    """CompAck, snoop responses, write data, cancels, snoop data and unknown flits."""
    bench = Bench(dut)
    await bench.start()
    lbs = await bench.allocate(N_TRK // 2)
    bench.trk_lb = [lbs[t % len(lbs)] for t in range(N_TRK)]
    bench.drive_trk_lb()
    bench.rsp_in += [dict(opcode=P["RSP_COMP_ACK"], txn_id=5),
                     dict(opcode=P["RSP_SNP_RESP"], txn_id=9, src_id=3, resp=1),
                     dict(opcode=P["RSP_COMP"], txn_id=1),
                     dict(opcode=P["RSP_SNP_RESP_FWDED"], txn_id=10, src_id=4, resp=2),
                     dict(opcode=P["RSP_COMP_ACK"], txn_id=70)]
    line = [random.getrandbits(256), random.getrandbits(256)]
    bench.dat_in += [dict(opcode=P["DAT_COPY_BACK_WR"], txn_id=12, data_id=1, be=ALL_BE,
                          data=line[1], poison=0, resp=3),
                     dict(opcode=P["DAT_COMP_DATA"], txn_id=12, data_id=0),
                     dict(opcode=P["DAT_COPY_BACK_WR"], txn_id=12, data_id=0, be=0x0000FFFF,
                          data=line[0], poison=0b0001, resp=3),
                     dict(opcode=P["DAT_WRITE_DATA_CANCEL"], txn_id=13, data_id=1),
                     dict(opcode=P["DAT_WRITE_DATA_CANCEL"], txn_id=13, data_id=0),
                     dict(opcode=P["DAT_SNP_RESP_DATA"], txn_id=14, data_id=0, be=ALL_BE,
                          data=random.getrandbits(256), poison=0, resp=1),
                     dict(opcode=P["DAT_SNP_RESP_DATA"], txn_id=14, data_id=1, be=ALL_BE,
                          data=random.getrandbits(256), poison=0b0010, resp=1),
                     dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=15, data_id=0, be=ALL_BE,
                          data=random.getrandbits(256), poison=0),
                     # Write data for a transaction ID that names no tracker is dropped whole
                     dict(opcode=P["DAT_COPY_BACK_WR"], txn_id=N_TRK + 12, data_id=0, be=ALL_BE,
                          data=random.getrandbits(256), poison=0, resp=3),
                     dict(opcode=P["DAT_COPY_BACK_WR"], txn_id=N_TRK + 12, data_id=1, be=ALL_BE,
                          data=random.getrandbits(256), poison=0, resp=3)]
    await bench.drain()
    ev0 = [e for _, e in bench.events[0]]
    assert [(e["trk"], e["ev"]) for e in ev0] == [(5, P["EV_COMP_ACK"])], ev0
    ev1 = [e for _, e in bench.events[1]]
    assert [(e["trk"], e["ev"]) for e in ev1] == [(12, P["EV_WDATA"]), (13, P["EV_WDATA_CANCEL"])]
    assert ev1[0]["resp"] == 3 and ev1[0]["poison"] == 1
    assert [f["txn_id"] for f in bench.snp_rsp] == [9, 10]
    assert [(f["txn_id"], f["data_id"]) for f in bench.snp_dat] == [(14, 0), (14, 1)]
    assert bench.proto_err == 5, bench.proto_err
    for trk, beat in ((12, 0), (12, 1), (14, 0), (14, 1)):
        bench.rd_q[0].append(dict(lb=bench.trk_lb[trk], beat=beat))
    await bench.drain()
    assert bench.rd_done[0] == 4
    # The second write-data beat of tracker 15 completes its pair
    bench.dat_in.append(dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=15, data_id=1, be=ALL_BE,
                             data=0, poison=0, resp=0))
    await bench.drain()
    assert [(e["trk"], e["ev"]) for _, e in bench.events[1]][-1] == (15, P["EV_WDATA"])


@cocotb.test()
async def test_rsp_out(dut):
    """Ingress responses and tracker responses share RSP out; each tracker response is reported once."""
    bench = Bench(dut, ready_prob=0.5)
    await bench.start()
    expect_cmd = {}
    expect_ing = []
    kinds = {P["RC_COMP"]: P["RSP_COMP"], P["RC_COMP_DBID"]: P["RSP_COMP_DBID"],
             P["RC_DBID"]: P["RSP_DBID"]}
    trks = random.sample(range(N_TRK), 40)
    for trk in trks:
        kind = random.choice(list(kinds))
        cmd = dict(trk=trk, kind=kind, tgt_id=random.randrange(64), txn_id=random.getrandbits(8),
                   qos=random.randrange(16), resp=random.randrange(8), resp_err=random.randrange(4),
                   lb=random.randrange(N_LB))
        bench.rsp_cmds.append(cmd)
        expect_cmd[trk] = cmd
    for _ in range(30):
        flit = dict(opcode=random.choice([P["RSP_RETRY_ACK"], P["RSP_PCRD_GRANT"]]),
                    tgt_id=random.randrange(64), src_id=NODE_ID, txn_id=random.getrandbits(8),
                    pcrd_type=random.randrange(2), qos=random.randrange(16))
        bench.ing.append(flit)
        expect_ing.append(flit)
    await bench.drain()
    got_ing = [f for _, f in bench.rsp_out if f["opcode"] in (P["RSP_RETRY_ACK"], P["RSP_PCRD_GRANT"])]
    assert len(got_ing) == len(expect_ing)
    for got, exp in zip(got_ing, expect_ing):
        assert all(got[k] == v for k, v in exp.items()), (got, exp)
    got_cmd = [f for _, f in bench.rsp_out if f["opcode"] not in (P["RSP_RETRY_ACK"], P["RSP_PCRD_GRANT"])]
    assert [f["dbid"] for f in got_cmd] == trks
    for flit in got_cmd:
        cmd = expect_cmd[flit["dbid"]]
        assert flit["opcode"] == kinds[cmd["kind"]]
        assert flit["src_id"] == NODE_ID and flit["tgt_id"] == cmd["tgt_id"]
        assert flit["txn_id"] == cmd["txn_id"] and flit["qos"] == cmd["qos"]
        assert flit["resp"] == cmd["resp"] and flit["resp_err"] == cmd["resp_err"]
    sent = [e["trk"] for _, e in bench.events[2]]
    assert sent == trks, sent
    assert all(e["ev"] == P["EV_RSP_SENT"] for _, e in bench.events[2])
    # Each report comes after its flit left
    left = {f["dbid"]: cycle for cycle, f in bench.rsp_out if f["opcode"] not in (P["RSP_RETRY_ACK"], P["RSP_PCRD_GRANT"])}
    for cycle, ev in bench.events[2]:
        assert cycle > left[ev["trk"]]


@cocotb.test()
async def test_dat_out(dut):
    """Data-array beats and line-buffer CompData share DAT out, each line's beats together.

    Each row carries its own read error. A poisoned beat without one goes out with the header's
    resp_err, and the header's DERR is only a summary of the line, so a clean beat goes out OK."""
    bench = Bench(dut, ready_prob=0.6)
    await bench.start()
    lbs = await bench.allocate(8)
    contents = {}
    for lb in lbs:
        beats = []
        for beat in range(2):
            data, poison = random.getrandbits(256), random.choice([0, 0, 0, 0b0100])
            err = random.choice([P["ERR_OK"], P["ERR_OK"], P["ERR_DERR"], P["ERR_NDERR"]])
            bench.wr_q[0].append(dict(lb=lb, beat=beat, merge=0, be=ALL_BE, data=data,
                                      poison=poison, err=err))
            beats.append((data, poison, err))
        contents[lb] = beats
    await bench.drain()
    expect = {}
    sequence = []
    for index in range(60):
        trk = index % N_TRK
        kind = random.random()
        if kind < 0.5:
            data = [random.getrandbits(256), random.getrandbits(256)]
            for beat in range(2):
                bench.da.append(dict(opcode=P["DAT_COMP_DATA"], dbid=trk, txn_id=index,
                                     data_id=beat, data=data[beat], be=ALL_BE, src_id=NODE_ID))
            expect[index] = ("da", data, [0, 0], P["ERR_OK"])
        elif kind < 0.85:
            lb = random.choice(lbs)
            header = random.choice([P["ERR_OK"], P["ERR_EXOK"], P["ERR_DERR"]])
            bench.rsp_cmds.append(dict(trk=trk, kind=P["RC_COMP_DATA_LB"], tgt_id=9, txn_id=index,
                                       qos=3, resp=1, resp_err=header, lb=lb))
            data, poison, errs = [], [], []
            for row_data, row_poison, row_err in contents[lb]:
                data.append(0 if row_err == P["ERR_NDERR"] else row_data)
                poison.append(row_poison)
                if row_err != P["ERR_OK"]:
                    errs.append(row_err)
                else:
                    errs.append(P["ERR_OK"] if header == P["ERR_DERR"] else header)
            expect[index] = ("lb", data, poison, errs)
            sequence.append(trk)
        else:
            bench.rsp_cmds.append(dict(trk=trk, kind=P["RC_COMP_DATA_ERR"], tgt_id=9, txn_id=index,
                                       qos=3, resp=0, resp_err=P["ERR_NDERR"], lb=0))
            expect[index] = ("err", [0, 0], [0, 0], [P["ERR_NDERR"]] * 2)
            sequence.append(trk)
    await bench.drain()
    flits = [f for _, f in bench.dat_out]
    assert len(flits) == 2 * len(expect)
    for first, second in zip(flits[0::2], flits[1::2]):
        assert first["txn_id"] == second["txn_id"], "beats of two lines interleaved"
        assert (first["data_id"], second["data_id"]) == (0, 1)
        source, data, poison, err = expect[first["txn_id"]]
        for beat, flit in enumerate((first, second)):
            assert flit["data"] == data[beat], (source, beat)
            if source != "da":
                assert flit["poison"] == poison[beat]
                assert flit["resp_err"] == err[beat], (source, beat, flit["resp_err"], err[beat])
                assert flit["src_id"] == NODE_ID and flit["home_nid"] == NODE_ID
                assert flit["be"] == ALL_BE and flit["opcode"] == P["DAT_COMP_DATA"]
                assert flit["tgt_id"] == 9 and flit["qos"] == 3
    sent = [e["trk"] for _, e in bench.events[2]]
    assert sent == sequence, (sent, sequence)


@cocotb.test()
async def test_dat_out_atomic_read_errors(dut):
    """CompData of an atomic whose old-line read failed, from the buffer memory filled, with the
    tracker's DERR. Each beat carries its own error: zero data on an NDERR beat, the memory data
    with OK on a beat without one. A buffer that memory never filled (an unmapped address) goes
    out as zero data with NDERR on both beats."""
    bench = Bench(dut, ready_prob=0.7)
    await bench.start()
    ok, derr, nderr = P["ERR_OK"], P["ERR_DERR"], P["ERR_NDERR"]
    cases = [(ok, nderr), (nderr, ok), (derr, nderr), (nderr, derr), (nderr, nderr), (derr, ok), None]
    lbs = await bench.allocate(len(cases))
    expect = {}
    for index, (lb, errs) in enumerate(zip(lbs, cases)):
        if errs is None:
            expect[index] = ([0, 0], [0, 0], [nderr, nderr])
        else:
            data, poison = [], []
            for beat, err in enumerate(errs):
                beat_data, beat_poison = random.getrandbits(256), random.choice([0, 0b0010])
                bench.wr_q[0].append(dict(lb=lb, beat=beat, merge=0, be=ALL_BE, data=beat_data,
                                          poison=beat_poison, err=err))
                data.append(0 if err == nderr else beat_data)
                poison.append(beat_poison)
            expect[index] = (data, poison, list(errs))
    await bench.drain()
    for index, lb in enumerate(lbs):
        bench.rsp_cmds.append(dict(trk=index, kind=P["RC_COMP_DATA_LB"], tgt_id=9, txn_id=index,
                                   qos=3, resp=0, resp_err=derr, lb=lb))
    await bench.drain()
    flits = [f for _, f in bench.dat_out]
    assert len(flits) == 2 * len(cases)
    for flit in flits:
        data, poison, errs = expect[flit["txn_id"]]
        beat = flit["data_id"]
        case = (cases[flit["txn_id"]], beat)
        assert flit["resp_err"] == errs[beat], (case, flit["resp_err"])
        assert flit["data"] == data[beat], case
        assert flit["poison"] == poison[beat], case


@cocotb.test()
async def test_back_to_back_beats(dut):
    """With DAT out always ready, a data-array stream keeps DAT out busy every cycle."""
    bench = Bench(dut, ready_prob=1.0)
    await bench.start()
    for index in range(50):
        for beat in range(2):
            bench.da.append(dict(opcode=P["DAT_COMP_DATA"], dbid=1, txn_id=index, data_id=beat,
                                 data=random.getrandbits(256), be=ALL_BE))
    await bench.drain()
    cycles = [c for c, _ in bench.dat_out]
    assert len(cycles) == 100
    assert cycles[-1] - cycles[0] == 99, "gaps in a back-to-back stream"


@cocotb.test()
async def test_write_bandwidth(dut):
    """About one write a cycle from four sources and half a read a cycle keep up with the banks."""
    bench = Bench(dut)
    await bench.start()
    lbs = await bench.allocate(24)
    for trk in range(N_TRK):
        bench.trk_lb[trk] = lbs[16 + trk % 8]
    bench.drive_trk_lb()
    cycles = 2000
    max_backlog = 0
    for cycle in range(cycles):
        for port in range(3):
            if random.random() < 0.22:
                bench.wr_q[port].append(dict(lb=lbs[port * 5 + random.randrange(5)],
                                             beat=random.randrange(2), merge=0, be=ALL_BE,
                                             data=random.getrandbits(256), poison=0))
            if random.random() < 0.15:
                bench.rd_q[port].append(dict(lb=lbs[random.randrange(15)], beat=random.randrange(2)))
        if random.random() < 0.22:
            bench.dat_in.append(dict(opcode=P["DAT_SNP_RESP_DATA"], txn_id=random.randrange(8),
                                     data_id=random.randrange(2), be=ALL_BE,
                                     data=random.getrandbits(256), poison=0, resp=1))
        await FallingEdge(dut.clk_i)
        backlog = sum(len(q) for q in bench.wr_q) + len(bench.dat_in)
        max_backlog = max(max_backlog, backlog)
    await bench.drain()
    dut._log.info("largest write backlog %d, inbound stalls %d", max_backlog, bench.dat_in_stalls)
    assert max_backlog < 16, max_backlog
    assert bench.dat_in_stalls == 0


@cocotb.test()
async def test_old_line_merges_under_write(dut):
    """A data-array write to a buffer marked for filling only fills bytes not yet valid, also in a
    whole beat; snoop data fills around write data that landed first; an unmarked buffer is
    overwritten whole, as a victim swap needs."""
    bench = Bench(dut)
    await bench.start()
    marked, snooped, plain = await bench.allocate(3)
    bench.trk_lb[0], bench.trk_lb[1], bench.trk_lb[2] = marked, snooped, plain
    bench.drive_trk_lb()
    bench.fill_lbs = 1 << marked
    dut.lb_fill_i.value = bench.fill_lbs
    write = [random.getrandbits(256), random.getrandbits(256)]
    old = [random.getrandbits(256), random.getrandbits(256)]
    low = 0x0000FFFF
    for trk in (0, 1, 2):
        bench.dat_in += [dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=trk, data_id=0, be=low,
                              data=write[0], poison=0),
                         dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=trk, data_id=1, be=ALL_BE,
                              data=write[1], poison=0)]
    await bench.drain()
    for lb in (marked, plain):
        for beat in range(2):
            bench.wr_q[0].append(dict(lb=lb, beat=beat, merge=0, be=ALL_BE, data=old[beat], poison=0))
    for beat in range(2):
        bench.dat_in.append(dict(opcode=P["DAT_SNP_RESP_DATA"], txn_id=1, data_id=beat, be=ALL_BE,
                                 data=old[beat], poison=0, resp=1))
    await bench.drain()
    await ClockCycles(dut.clk_i, 4)
    for key in bench.lb:
        bench.lb[key].settle(bench.cycle)
    mask = byte_mask(low)
    merged = [(write[0] & mask) | (old[0] & ~mask & ((1 << 256) - 1)), write[1]]
    for lb, expected in ((marked, merged), (snooped, merged), (plain, old)):
        for beat in range(2):
            assert bench.lb[(lb, beat)].data == expected[beat], (lb, beat)
            bench.rd_q[1].append(dict(lb=lb, beat=beat))
    await bench.drain()
    assert bench.rd_done[1] == 6



@cocotb.test()
async def test_stray_flits(dut):
    """Flits for no live tracker are dropped with code 3, and flits that a live tracker does not
    expect with code 2, each on its own, before they touch a line buffer."""
    bench = Bench(dut)
    await bench.start()
    lbs = await bench.allocate(8)
    bench.trk_lb = [lbs[t % 8] for t in range(N_TRK)]
    bench.drive_trk_lb()
    # Tracker 1 expects write data, trackers 2 and 3 snoop data only, tracker 9 is idle
    bench.busy = 0b1110
    bench.wdata = 0b010
    line = [random.getrandbits(256), random.getrandbits(256)]
    for beat in range(2):
        bench.wr_q[0].append(dict(lb=lbs[2], beat=beat, merge=0, be=ALL_BE, data=line[beat], poison=0))
    await bench.drain()
    bench.rsp_in += [dict(opcode=P["RSP_COMP_ACK"], txn_id=9),
                     dict(opcode=P["RSP_SNP_RESP"], txn_id=9, src_id=3, resp=0),
                     dict(opcode=P["RSP_SNP_RESP"], txn_id=100, src_id=3, resp=0),
                     dict(opcode=P["RSP_COMP_ACK"], txn_id=1),
                     dict(opcode=P["RSP_COMP"], txn_id=1)]
    await bench.drain()
    assert bench.proto_codes == ["rsp 3", "rsp 3", "rsp 3", "rsp 2"], bench.proto_codes
    assert [e["trk"] for _, e in bench.events[0]] == [1]
    assert bench.snp_rsp == []
    bench.proto_codes = []
    # Write data for the idle tracker, for no tracker and for the one that waits for snoop data
    for trk in (9, 64, 2):
        for beat in range(2):
            bench.dat_in.append(dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=trk, data_id=beat,
                                     be=ALL_BE, data=0, poison=0))
    # A repeated beat, and a third beat right behind a complete pair
    bench.dat_in += [dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=1, data_id=0, be=ALL_BE,
                          data=0, poison=0),
                     dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=1, data_id=0, be=ALL_BE,
                          data=0, poison=0),
                     dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=1, data_id=1, be=ALL_BE,
                          data=0, poison=0),
                     dict(opcode=P["DAT_NON_COPY_BACK_WR"], txn_id=1, data_id=1, be=ALL_BE,
                          data=0, poison=0)]
    await bench.drain()
    assert bench.proto_codes == ["dat 3"] * 4 + ["dat 2"] * 4, bench.proto_codes
    assert [e["trk"] for _, e in bench.events[1]] == [1]
    assert bench.snp_dat == []
    # Snoop data that the snoop engine refuses is not written, and the engine reports it. Tracker
    # 3's buffer is empty, where a merging write would show.
    bench.proto_codes = []
    bench.snp_ok = 0
    for beat in range(2):
        bench.dat_in.append(dict(opcode=P["DAT_SNP_RESP_DATA"], txn_id=3, data_id=beat, be=ALL_BE,
                                 data=0, poison=0, resp=1))
    await bench.drain()
    assert bench.proto_codes == [] and len(bench.snp_dat) == 2
    await ClockCycles(dut.clk_i, 4)
    for key in bench.lb:
        bench.lb[key].settle(bench.cycle)
    for beat in range(2):
        assert bench.lb[(lbs[2], beat)].data == line[beat], beat
        bench.rd_q[1].append(dict(lb=lbs[2], beat=beat))
        # The read check compares the byte-valid state, which is empty here
        bench.rd_q[2].append(dict(lb=lbs[3], beat=beat))
    await bench.drain()
    assert bench.rd_done[1] == 2 and bench.rd_done[2] == 2


@cocotb.test()
async def test_snoop_verdict_off_arbitration(dut):
    """The snoop engine's verdict arrives late in the cycle, so it must not decide any grant.
    Snoop data merging around write data that landed first takes its bank for the read of the
    merge whether the engine accepts it or not, and a refused beat still writes nothing."""
    bench = Bench(dut)
    await bench.start()
    lbs = await bench.allocate(4)
    bench.trk_lb[0], bench.trk_lb[1] = lbs[0], lbs[1]
    bench.drive_trk_lb()
    line = [random.getrandbits(256), random.getrandbits(256)]
    for lb in lbs[:2]:
        for beat in range(2):
            bench.wr_q[0].append(dict(lb=lb, beat=beat, merge=0, be=0x0000FFFF, data=line[beat],
                                      poison=0))
    await bench.drain()
    bench.probe_verdict = True
    # Reads of another buffer in the same banks compete with the merge's read
    for trk, verdict in ((0, 1), (1, 0)):
        bench.snp_ok = verdict
        for beat in range(2):
            bench.dat_in.append(dict(opcode=P["DAT_SNP_RESP_DATA"], txn_id=trk, data_id=beat,
                                     be=ALL_BE, data=random.getrandbits(256), poison=0, resp=1))
            for _ in range(3):
                bench.rd_q[1].append(dict(lb=lbs[2], beat=beat))
        await bench.drain()
    bench.probe_verdict = False
    assert len(bench.verdict_probes) == 4, bench.verdict_probes
    for refused, accepted in bench.verdict_probes:
        assert refused == accepted, ("handshakes follow the verdict", refused, accepted)
    # The accepted beats filled the upper bytes, the refused ones left the buffer as it was
    for key in bench.lb:
        bench.lb[key].settle(bench.cycle)
    assert bench.lb[(lbs[0], 0)].valid == ALL_BE and bench.lb[(lbs[1], 0)].valid == 0x0000FFFF
    for lb in lbs[:2]:
        for beat in range(2):
            bench.rd_q[2].append(dict(lb=lb, beat=beat))
    await bench.drain()
    assert bench.rd_done[2] == 4
