"""SLC data array: fills, hits, swaps, way rotation, per-RAM waiting, SECDED correction and poisoning, and the patrol scrubber."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import secded
from shn_pkg import load

PKG = load()
P = PKG.params
CMD = PKG.structs["shn_da_cmd_t"]
DONE = PKG.structs["shn_da_done_t"]
DAT = PKG.structs["shn_dat_flit_t"]
LB_WR = PKG.structs["shn_lb_wr_t"]
LB_RD = PKG.structs["shn_lb_rd_t"]
LB_DATA = PKG.structs["shn_lb_data_t"]
REC = PKG.structs["shn_err_rec_t"]

NODE_ID = 0x33
SETS = P["SLC_SETS"]
WAYS = P["SLC_WAYS"]
WORDS = P["WORDS_PER_BEAT"]
READ_OUT, READ_LB, WRITE_LB, SWAP_LB = (P["DA_READ_OUT"], P["DA_READ_LB"], P["DA_WRITE_LB"],
                                        P["DA_SWAP_LB"])
ERR_OK, ERR_EXOK, ERR_DERR = P["ERR_OK"], P["ERR_EXOK"], P["ERR_DERR"]
SET_W = P["SLC_SET_W"]
WAY_W = P["WAY_W"]
LINE_W = P["LINE_W"]
N_WBQ = P["N_WBQ"]
MASK64 = (1 << 64) - 1
GROUP = 4


def ram_index(set_idx, way):
    """Way w of set s is stored in RAM (w + s) mod 4 of its way group."""
    return (way // GROUP) * GROUP + (way % GROUP + set_idx) % GROUP


def slc_set(line):
    """SLC set of a line: the XOR of its set-wide chunks, as the specification's set hash gives it."""
    index = 0
    for bit in range(LINE_W):
        if (line >> bit) & 1:
            index ^= 1 << (bit % SET_W)
    return index


def random_beat(poison_prob=0.0):
    data = random.getrandbits(256)
    poison = sum(1 << w for w in range(WORDS) if random.random() < poison_prob)
    return data, poison


def cmd_ready(dut, op):
    """The ready of the queue that takes a command of this operation."""
    if op == READ_OUT:
        return int(dut.cmd_out_ready_o.value)
    if op == WRITE_LB:
        return int(dut.cmd_write_ready_o.value)
    return int(dut.cmd_read_ready_o.value)


class Bench:
    def __init__(self, dut, ready_prob=1.0):
        self.dut = dut
        self.ready_prob = ready_prob
        self.lb = {idx: [random_beat(), random_beat()] for idx in range(32)}
        self.model = {}
        self.queue = []
        self.holding = None
        self.rd_pending = None
        self.flits = []
        self.dones = []
        self.ce = []
        self.ue = []
        self.evt_ce = 0
        self.evt_ue = 0
        self.lb_writes = []
        self.scrub_asks = []
        self.scrub_ways = {}
        self.scrub_res_due = None
        self.scrub_active_cycles = 0
        self.scrub_interval = None
        self.scrub_idle = 0
        self.scrub_busy = False
        self.cycle = 0
        self.accepted = []
        self.taken = {}
        self.dat_valid_cycles = []
        self.flit_cycles = []
        self.lb_reads = []
        self.dat_open = lambda cycle: True
        self.lb_open = lambda cycle: True

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.scrub_due_i.value = 0
        dut.node_id_i.value = NODE_ID
        dut.grp_pwr_i.value = 0
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.wbq_alloc_valid_i.value = 0
        dut.wbq_alloc_idx_i.value = 0
        dut.wbq_alloc_line_i.value = 0
        dut.dat_ready_i.value = 0
        dut.lb_wr_ready_i.value = 0
        dut.lb_rd_ready_i.value = 0
        dut.lb_rd_data_i.value = 0
        dut.scrub_ready_i.value = 0
        dut.scrub_res_valid_i.value = 0
        dut.scrub_res_ways_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    # RAM model access
    def ram(self, set_idx, way):
        return self.dut.g_ram[ram_index(set_idx, way)].u_ram.mem

    def row_index(self, set_idx, beat):
        return (set_idx << 1) | beat

    def read_row(self, way, set_idx, beat):
        return int(self.ram(set_idx, way)[self.row_index(set_idx, beat)].value)

    def write_row(self, way, set_idx, beat, value):
        self.ram(set_idx, way)[self.row_index(set_idx, beat)].value = value

    def stored_word(self, way, set_idx, beat, word):
        return (self.read_row(way, set_idx, beat) >> (73 * word)) & ((1 << 73) - 1)

    def flip(self, way, set_idx, beat, word, bits):
        """Flip stored bits; returns the flipped word, as the write lands at the end of the step."""
        row = self.read_row(way, set_idx, beat)
        for bit in bits:
            row ^= 1 << (73 * word + bit)
        self.write_row(way, set_idx, beat, row)
        return (row >> (73 * word)) & ((1 << 73) - 1)

    def preload(self, count):
        """Lines written straight into the way RAMs, so that reads never find unknown rows."""
        lines = set()
        while len(lines) < count:
            lines.add((random.randrange(SETS), random.randrange(WAYS)))
        for set_idx, way in lines:
            beats = [random_beat(), random_beat()]
            for beat in range(2):
                self.write_row(way, set_idx, beat, self.expected_row(*beats[beat]))
            self.model[(set_idx, way)] = beats
        return sorted(lines)

    def expected_row(self, data, poison):
        row = 0
        for w in range(WORDS):
            row |= secded.word((data >> (64 * w)) & MASK64, (poison >> w) & 1) << (73 * w)
        return row

    def cmd(self, trk, op, set_idx, way, lb=0, line=None, resp=1, resp_err=ERR_OK, line_leaves=0,
            victim=0, wbq_idx=0):
        fields = dict(trk=trk, op=op, set=set_idx, way=way, lb=lb, line_leaves=line_leaves,
                      victim=victim, wbq_idx=wbq_idx,
                      line=random.getrandbits(P["LINE_W"]) if line is None else line,
                      tgt_id=random.randrange(64), txn_id=random.getrandbits(8),
                      qos=random.randrange(16), resp=resp, resp_err=resp_err)
        self.queue.append(fields)
        return fields

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if self.holding is None and self.queue:
                self.holding = self.queue.pop(0)
            dut.cmd_valid_i.value = int(self.holding is not None)
            dut.cmd_i.value = CMD.pack(self.holding) if self.holding else 0
            dut.dat_ready_i.value = int(self.dat_open(self.cycle) and random.random() < self.ready_prob)
            dut.lb_wr_ready_i.value = int(random.random() < self.ready_prob)
            dut.lb_rd_ready_i.value = int(self.lb_open(self.cycle) and random.random() < self.ready_prob)
            if self.rd_pending is not None:
                data, poison = self.rd_pending
                dut.lb_rd_data_i.value = LB_DATA.pack(be=(1 << 32) - 1, data=data, poison=poison)
            else:
                dut.lb_rd_data_i.value = random.getrandbits(LB_DATA.width) & ~((1 << 32) - 1 << 260)
            dut.scrub_ready_i.value = int(random.random() < 0.7)
            res_now = self.scrub_res_due is not None and self.scrub_res_due[0] == self.cycle
            dut.scrub_res_valid_i.value = int(res_now)
            dut.scrub_res_ways_i.value = self.scrub_res_due[1] if res_now else 0
            if res_now:
                self.scrub_res_due = None
            # The interval timer sits outside this unit: due after the given idle cycles
            if self.scrub_interval is None or self.scrub_busy:
                self.scrub_idle = 0
            else:
                self.scrub_idle += 1
            dut.scrub_due_i.value = int(self.scrub_interval is not None
                                        and self.scrub_idle > self.scrub_interval)

            await ReadOnly()
            if self.holding is not None and cmd_ready(dut, self.holding["op"]):
                self.accepted.append(self.cycle)
                self.taken[id(self.holding)] = self.cycle
                self.holding = None
            if int(dut.dat_valid_o.value):
                self.dat_valid_cycles.append(self.cycle)
            if int(dut.dat_valid_o.value) and int(dut.dat_ready_i.value):
                self.flits.append(DAT.unpack(dut.dat_flit_o.value))
                self.flit_cycles.append(self.cycle)
            if int(dut.lb_wr_valid_o.value) and int(dut.lb_wr_ready_i.value):
                wr = LB_WR.unpack(dut.lb_wr_o.value)
                assert wr["merge"] == 0 and wr["be"] == (1 << 32) - 1
                self.lb[wr["lb"]][wr["beat"]] = (wr["data"], wr["poison"])
                self.lb_writes.append(wr)
                dut._log.debug("lb write lb %d beat %d", wr["lb"], wr["beat"])
            self.rd_pending = None
            if int(dut.lb_rd_valid_o.value) and int(dut.lb_rd_ready_i.value):
                rd = LB_RD.unpack(dut.lb_rd_o.value)
                self.rd_pending = self.lb[rd["lb"]][rd["beat"]]
                self.lb_reads.append((self.cycle, rd["lb"], rd["beat"]))
                dut._log.debug("lb read lb %d beat %d", rd["lb"], rd["beat"])
            if int(dut.done_valid_o.value):
                self.dones.append(DONE.unpack(dut.done_o.value))
                dut._log.debug("done %s", self.dones[-1])
            if int(dut.ce_valid_o.value):
                self.ce.append(REC.unpack(dut.ce_rec_o.value))
            if int(dut.ue_valid_o.value):
                self.ue.append(REC.unpack(dut.ue_rec_o.value))
            self.evt_ce += int(dut.evt_ce_o.value)
            self.evt_ue += int(dut.evt_ue_o.value)
            self.scrub_active_cycles += int(dut.scrub_active_o.value)
            self.scrub_busy = bool(int(dut.scrub_busy_o.value))
            if int(dut.scrub_active_o.value):
                assert self.scrub_busy
            if int(dut.scrub_valid_o.value) and int(dut.scrub_ready_i.value):
                set_idx = int(dut.scrub_set_o.value)
                self.scrub_asks.append(set_idx)
                self.scrub_res_due = (self.cycle + 3, self.scrub_ways.get(set_idx, 0))

    async def alloc_wbq(self, idx, line):
        """One write-back queue allocation, as the pipeline announces it."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.wbq_alloc_valid_i.value = 1
        dut.wbq_alloc_idx_i.value = idx
        dut.wbq_alloc_line_i.value = line
        await FallingEdge(dut.clk_i)
        dut.wbq_alloc_valid_i.value = 0
        dut.wbq_alloc_idx_i.value = random.randrange(N_WBQ)
        dut.wbq_alloc_line_i.value = random.getrandbits(LINE_W)

    async def wait_dones(self, count, limit=2000):
        for _ in range(limit):
            if len(self.dones) >= count:
                return
            await FallingEdge(self.dut.clk_i)
        raise AssertionError(f"{len(self.dones)} of {count} dones after {limit} cycles")

    async def run_one(self, **kwargs):
        before = len(self.dones)
        fields = self.cmd(**kwargs)
        await self.wait_dones(before + 1)
        done = self.dones[-1]
        assert done["trk"] == fields["trk"] and done["op"] == fields["op"], (done, fields)
        return fields, done

    async def fill(self, set_idx, way, lb, trk=1):
        await self.run_one(trk=trk, op=WRITE_LB, set_idx=set_idx, way=way, lb=lb)
        self.model[(set_idx, way)] = list(self.lb[lb])

    async def idle(self):
        for _ in range(200):
            await FallingEdge(self.dut.clk_i)
            if not int(self.dut.busy_o.value):
                return
        raise AssertionError("unit still busy")

    def check_flits(self, fields, flits, line_data, new_ue=(0, 0)):
        assert len(flits) == 2, flits
        for beat, flit in enumerate(flits):
            data, poison = line_data[beat]
            assert flit["data_id"] == beat
            assert flit["opcode"] == P["DAT_COMP_DATA"]
            assert flit["tgt_id"] == fields["tgt_id"] and flit["txn_id"] == fields["txn_id"]
            assert flit["qos"] == fields["qos"] and flit["resp"] == fields["resp"]
            assert flit["src_id"] == NODE_ID and flit["home_nid"] == NODE_ID
            assert flit["dbid"] == fields["trk"] and flit["be"] == (1 << 32) - 1
            assert flit["poison"] == poison, (beat, flit["poison"], poison)
            # DERR marks only a beat whose double-bit error is found by this read; a word that was
            # already poisoned carries its poison bit with the command's resp_err
            assert flit["resp_err"] == (ERR_DERR if new_ue[beat] else fields["resp_err"])
            for w in range(WORDS):
                if not (poison >> w) & 1:
                    got = (flit["data"] >> (64 * w)) & MASK64
                    assert got == (data >> (64 * w)) & MASK64, (beat, w, hex(got))


@cocotb.test()
async def test_fill_then_hit(dut):
    """A filled line comes back as two CompData beats with the command's header."""
    bench = Bench(dut)
    await bench.start()
    for trial in range(6):
        set_idx, way, lb = random.randrange(SETS), random.randrange(WAYS), random.randrange(32)
        if trial == 5:
            bench.lb[lb][1] = random_beat(poison_prob=0.5)
        await bench.fill(set_idx, way, lb)
        for beat in range(2):
            assert bench.read_row(way, set_idx, beat) == bench.expected_row(*bench.lb[lb][beat])
        start = len(bench.flits)
        fields, done = await bench.run_one(trk=trial + 5, op=READ_OUT, set_idx=set_idx, way=way,
                                           resp_err=random.choice([ERR_OK, ERR_EXOK]))
        bench.check_flits(fields, bench.flits[start:], bench.model[(set_idx, way)])
        assert done["poison"] == int(any(p for _, p in bench.model[(set_idx, way)]))
    assert not bench.ce and not bench.ue
    await bench.idle()


@cocotb.test()
async def test_hit_latency(dut):
    """An idle array returns the first beat three cycles after the command is taken."""
    bench = Bench(dut)
    await bench.start()
    await bench.fill(7, 3, 2)
    await bench.idle()
    bench.dat_valid_cycles = []
    bench.cmd(trk=9, op=READ_OUT, set_idx=7, way=3)
    await bench.wait_dones(2)
    latency = bench.dat_valid_cycles[0] - bench.accepted[-1]
    dut._log.info("command taken to first beat valid: %d cycles", latency)
    assert latency <= 3, latency


@cocotb.test()
async def test_swap_and_read_lb(dut):
    """A swap puts the victim in the line buffer and the buffer in the way; a read copies a way."""
    bench = Bench(dut, ready_prob=0.6)
    await bench.start()
    await bench.fill(100 % SETS, 5, 3)
    old_victim = list(bench.model[(100 % SETS, 5)])
    new_line = [random_beat(), random_beat()]
    bench.lb[4] = list(new_line)
    await bench.run_one(trk=2, op=SWAP_LB, set_idx=100 % SETS, way=5, lb=4)
    assert bench.lb[4] == old_victim
    for beat in range(2):
        assert bench.read_row(5, 100 % SETS, beat) == bench.expected_row(*new_line[beat])
    bench.model[(100 % SETS, 5)] = new_line
    await bench.run_one(trk=3, op=READ_LB, set_idx=100 % SETS, way=5, lb=9)
    assert bench.lb[9] == new_line
    await bench.idle()


@cocotb.test()
async def test_random_mix(dut):
    """Overlapping commands of every kind on distinct lines and buffers, with back-pressure."""
    bench = Bench(dut, ready_prob=0.7)
    await bench.start()
    lines = [(random.randrange(SETS), way) for way in range(WAYS) for _ in range(2)]
    for index, (set_idx, way) in enumerate(lines):
        bench.lb[index % 32] = [random_beat(0.05), random_beat(0.05)]
        await bench.fill(set_idx, way, index % 32, trk=index)
    inflight = {}
    busy_lines = set()
    busy_lbs = set()
    expect_out = {}
    seen_dones = len(bench.dones)
    issued = 0
    total = 300
    # Cycle watchdog: the mix finishes in a few thousand cycles
    deadline = bench.cycle + 50_000
    while issued < total or inflight:
        assert bench.cycle < deadline, f"watchdog: {len(inflight)} commands open at cycle {bench.cycle}"
        while len(bench.dones) > seen_dones:
            done = bench.dones[seen_dones]
            seen_dones += 1
            trk = done["trk"]
            fields, effect = inflight.pop(trk)
            assert done["op"] == fields["op"]
            key = (fields["set"], fields["way"])
            if fields["op"] == READ_OUT:
                flits = [f for f in bench.flits if f["dbid"] == trk]
                bench.flits = [f for f in bench.flits if f["dbid"] != trk]
                try:
                    bench.check_flits(fields, flits, expect_out.pop(trk))
                except AssertionError:
                    dut._log.error("READ_OUT trk %d set %d way %d cycle %d", trk, key[0], key[1],
                                   bench.cycle)
                    for beat in range(2):
                        dut._log.error("beat %d got %x", beat, flits[beat]["data"])
                        dut._log.error("beat %d exp %x", beat, bench.model[key][beat][0])
                        dut._log.error("beat %d ram %x", beat, bench.read_row(key[1], key[0], beat))
                        dut._log.error("beat %d enc %x", beat, bench.expected_row(*bench.model[key][beat]))
                    for lb, beats in bench.lb.items():
                        for beat in range(2):
                            if beats[beat][0] == flits[0]["data"]:
                                dut._log.error("got data is lb %d beat %d", lb, beat)
                    raise
            elif fields["op"] == WRITE_LB:
                bench.model[key] = effect
            elif fields["op"] == READ_LB:
                assert bench.lb[fields["lb"]] == effect, trk
            else:
                victim, new = effect
                assert bench.lb[fields["lb"]] == victim, trk
                bench.model[key] = new
            busy_lines.discard(key)
            if fields["op"] != READ_OUT:
                busy_lbs.discard(fields["lb"])
        if issued < total and len(inflight) < 12 and random.random() < 0.8:
            free_trks = [t for t in range(64) if t not in inflight]
            key = random.choice(lines)
            op = random.choice([READ_OUT, READ_OUT, READ_OUT, READ_LB, WRITE_LB, SWAP_LB])
            lb = random.choice([b for b in range(32) if b not in busy_lbs])
            if key not in busy_lines:
                trk = random.choice(free_trks)
                fields = bench.cmd(trk=trk, op=op, set_idx=key[0], way=key[1], lb=lb)
                if op == READ_OUT:
                    expect_out[trk] = list(bench.model[key])
                    effect = None
                elif op == READ_LB:
                    effect = list(bench.model[key])
                elif op == WRITE_LB:
                    bench.lb[lb] = [random_beat(0.05), random_beat(0.05)]
                    effect = list(bench.lb[lb])
                else:
                    bench.lb[lb] = [random_beat(0.05), random_beat(0.05)]
                    effect = (list(bench.model[key]), list(bench.lb[lb]))
                inflight[trk] = (fields, effect)
                dut._log.debug("issue trk %d op %d set %d way %d lb %d", trk, op, *key, lb)
                busy_lines.add(key)
                if op != READ_OUT:
                    busy_lbs.add(lb)
                issued += 1
        await FallingEdge(dut.clk_i)
    for (set_idx, way), line_data in bench.model.items():
        for beat in range(2):
            assert bench.read_row(way, set_idx, beat) == bench.expected_row(*line_data[beat])
    assert not bench.ce and not bench.ue
    await bench.idle()


@cocotb.test()
async def test_ecc_single_bit(dut):
    """A flipped data, poison or check bit is corrected on the way out, recorded and written back."""
    bench = Bench(dut, ready_prob=0.8)
    await bench.start()
    set_idx, way = 77 % SETS, 12
    await bench.fill(set_idx, way, 6)
    for trial, bit in enumerate([0, 37, 63, 64, 65, 72]):
        beat, word = random.randrange(2), random.randrange(WORDS)
        syn = secded.syndrome(bench.flip(way, set_idx, beat, word, [bit]))
        start = len(bench.flits)
        fields, done = await bench.run_one(trk=20 + trial, op=READ_OUT, set_idx=set_idx, way=way)
        bench.check_flits(fields, bench.flits[start:], bench.model[(set_idx, way)])
        await bench.idle()
        assert len(bench.ce) == trial + 1 and not bench.ue
        rec = bench.ce[-1]
        assert rec["addr"] == (fields["line"] << 6) | (beat << 5) | (word << 3), hex(rec["addr"])
        assert rec["info"] == syn
        assert bench.read_row(way, set_idx, beat) == bench.expected_row(
            *bench.model[(set_idx, way)][beat]), "not written back"
    assert bench.evt_ce == len(bench.ce) and bench.evt_ue == 0


@cocotb.test()
async def test_ecc_double_bit(dut):
    """A double-bit error poisons the word in the flit and in the array and is recorded."""
    bench = Bench(dut, ready_prob=0.8)
    await bench.start()
    set_idx, way = 5, 9
    await bench.fill(set_idx, way, 1)
    beat, word = 1, 2
    flipped = bench.flip(way, set_idx, beat, word, [3, 40])
    syn = secded.syndrome(flipped)
    raw = flipped & MASK64
    start = len(bench.flits)
    fields, done = await bench.run_one(trk=4, op=READ_OUT, set_idx=set_idx, way=way)
    expect = [list(b) for b in bench.model[(set_idx, way)]]
    expect[beat][1] |= 1 << word
    bench.check_flits(fields, bench.flits[start:], expect, new_ue=tuple(int(b == beat) for b in range(2)))
    assert done["poison"] == 1
    await bench.idle()
    assert len(bench.ue) == 1 and not bench.ce
    assert bench.ue[0]["addr"] == (fields["line"] << 6) | (beat << 5) | (word << 3)
    assert bench.ue[0]["info"] == syn
    assert bench.evt_ue == 1
    stored = bench.stored_word(way, set_idx, beat, word)
    data, poison, kind = secded.decode(stored)
    assert kind == "ok" and poison == 1 and data == raw, (kind, poison)
    # The poisoned word reads back poisoned with no new record
    start = len(bench.flits)
    fields, done = await bench.run_one(trk=5, op=READ_OUT, set_idx=set_idx, way=way)
    bench.check_flits(fields, bench.flits[start:], expect)
    await bench.idle()
    assert len(bench.ue) == 1 and not bench.ce


@cocotb.test()
async def test_ecc_into_line_buffer(dut):
    """A read into a line buffer corrects single-bit errors and poisons double-bit ones."""
    bench = Bench(dut, ready_prob=0.8)
    await bench.start()
    set_idx, way = 33 % SETS, 0
    await bench.fill(set_idx, way, 2)
    bench.flip(way, set_idx, 0, 1, [10])
    bench.flip(way, set_idx, 1, 3, [11, 12])
    await bench.run_one(trk=8, op=READ_LB, set_idx=set_idx, way=way, lb=20)
    expect = [list(b) for b in bench.model[(set_idx, way)]]
    assert bench.lb[20][0] == tuple(expect[0])
    assert bench.lb[20][1][1] == expect[1][1] | (1 << 3)
    mask = ~(MASK64 << 192) & ((1 << 256) - 1)
    assert bench.lb[20][1][0] & mask == expect[1][0] & mask
    await bench.idle()
    assert len(bench.ce) == 1 and len(bench.ue) == 1


@cocotb.test()
async def test_scrubber(dut):
    """The patrol scrubber corrects the ways it is given in each set and leaves the others."""
    bench = Bench(dut, ready_prob=0.8)
    await bench.start()
    fills = {0: [1, 6, 15], 1: [4], 2: []}
    for set_idx, ways in fills.items():
        for way in ways:
            await bench.fill(set_idx, way, way)
    bench.scrub_interval = 10
    bench.scrub_ways = {0: (1 << 1) | (1 << 15), 1: 1 << 4}
    # Way 6 of set 0 is left out, as if a tracker held it
    bench.flip(1, 0, 0, 0, [5])
    bench.flip(15, 0, 1, 2, [70])
    bench.flip(6, 0, 0, 0, [5])
    bench.flip(4, 1, 1, 3, [8, 9])
    for _ in range(600):
        await FallingEdge(dut.clk_i)
        if len(bench.scrub_asks) >= 4:
            break
    await bench.idle()
    assert bench.scrub_asks[:4] == [0, 1, 2, 3], bench.scrub_asks
    assert bench.read_row(1, 0, 0) == bench.expected_row(*bench.model[(0, 1)][0])
    assert bench.read_row(15, 0, 1) == bench.expected_row(*bench.model[(0, 15)][1])
    assert bench.read_row(6, 0, 0) != bench.expected_row(*bench.model[(0, 6)][0])
    _, poison, kind = secded.decode(bench.stored_word(4, 1, 1, 3))
    assert kind == "ok" and poison == 1
    assert len(bench.ce) == 2 and len(bench.ue) == 1, (bench.ce, bench.ue)
    ce_addrs = sorted(rec["addr"] for rec in bench.ce)
    expect = sorted([(((0 << WAY_W) | 1) << 6) | (0 << 5) | (0 << 3),
                     (((0 << WAY_W) | 15) << 6) | (1 << 5) | (2 << 3)])
    assert ce_addrs == expect, ([hex(a) for a in ce_addrs], [hex(a) for a in expect])
    assert bench.ue[0]["addr"] == (((1 << WAY_W) | 4) << 6) | (1 << 5) | (3 << 3)
    assert bench.scrub_active_cycles > 0
    assert not int(dut.scrub_active_o.value)


@cocotb.test()
async def test_scrubber_waits_for_due(dut):
    """Without a due step from the interval timer the scrubber never asks the pipeline."""
    bench = Bench(dut)
    await bench.start()
    await bench.fill(0, 1, 1)
    bench.scrub_ways = {0: 1 << 1}
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert not int(dut.scrub_busy_o.value) and not int(dut.scrub_valid_o.value)
    bench.scrub_interval = 3
    for _ in range(50):
        await FallingEdge(dut.clk_i)
        if bench.scrub_asks:
            break
    assert bench.scrub_asks == [0]


@cocotb.test()
async def test_throughput_mix(dut):
    """Hits at 0.36 and fills or swaps at 0.225 commands a cycle wait only on a busy DAT output."""
    bench = Bench(dut, ready_prob=1.0)
    await bench.start()
    lines = bench.preload(256)
    cycles = 3000
    hit_stalls = 0
    fill_stalls = 0
    offered = 0
    for cycle in range(cycles):
        if random.random() < 0.36:
            set_idx, way = random.choice(lines)
            bench.cmd(trk=random.randrange(64), op=READ_OUT, set_idx=set_idx, way=way)
            offered += 1
        if random.random() < 0.225:
            # About one fill in four evicts a dirty victim
            op = SWAP_LB if random.random() < 0.25 else WRITE_LB
            set_idx, way = random.choice(lines)
            bench.cmd(trk=random.randrange(64), op=op, set_idx=set_idx, way=way,
                      lb=random.randrange(32))
            offered += 1
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.cmd_valid_i.value) and not cmd_ready(dut, bench.holding["op"]):
            # A hit may wait while DAT out moves a beat every cycle, its physical limit
            if bench.holding["op"] != READ_OUT:
                fill_stalls += 1
            elif not int(dut.dat_valid_o.value):
                hit_stalls += 1
    await bench.wait_dones(offered, limit=5000)
    dut._log.info("offered %d commands in %d cycles; stalls: %d hit with DAT out idle, %d fill",
                  offered, cycles, hit_stalls, fill_stalls)
    assert hit_stalls < cycles * 0.01 and fill_stalls < cycles * 0.01, (hit_stalls, fill_stalls)
    assert not bench.queue
    assert len(bench.flits) == 2 * sum(1 for d in bench.dones if d["op"] == READ_OUT)


@cocotb.test()
async def test_streaming_hits(dut):
    """Back-to-back hits keep the DAT output valid at least 85% of the cycles."""
    bench = Bench(dut, ready_prob=1.0)
    await bench.start()
    lines = bench.preload(128)
    await FallingEdge(dut.clk_i)
    for index in range(400):
        set_idx, way = random.choice(lines)
        bench.cmd(trk=index % 64, op=READ_OUT, set_idx=set_idx, way=way)
    await FallingEdge(dut.clk_i)
    first = bench.cycle
    await bench.wait_dones(400, limit=5000)
    busy = len(bench.dat_valid_cycles)
    span = bench.dat_valid_cycles[-1] - bench.dat_valid_cycles[0] + 1
    dut._log.info("%d beats over %d cycles", busy, span)
    assert busy == 800 and busy >= 0.85 * span, (busy, span, first)


@cocotb.test()
async def test_power_groups(dut):
    """A powered-down group is never touched, the scrubber skips it, and pending follows the work."""
    bench = Bench(dut, ready_prob=0.5)
    await bench.start()
    await bench.fill(40, 13, 1)
    # Group 3 (ways 12..15) retains, then turns off; the others keep working
    dut.grp_pwr_i.value = P["PWR_OFF"] << 6
    pending_seen = set()
    for trial in range(20):
        way = random.randrange(12)
        set_idx = random.randrange(SETS)
        await bench.fill(set_idx, way, trial % 32, trk=trial)
        bench.cmd(trk=trial, op=READ_OUT, set_idx=set_idx, way=way)
        for _ in range(60):
            await FallingEdge(dut.clk_i)
            pending = int(dut.grp_pending_o.value)
            pending_seen.add(pending)
            assert not (pending >> 3) & 1
            if len(bench.dones) >= 2 * (trial + 1) + 1:
                break
        await bench.idle()
        assert int(dut.grp_pending_o.value) == 0
    assert any(p for p in pending_seen)
    for set_idx in range(4):
        await bench.fill(set_idx, 2, set_idx)
    bench.scrub_ways = {s: (1 << 13) | (1 << 2) for s in range(4)}
    bench.scrub_interval = 5
    for _ in range(400):
        await FallingEdge(dut.clk_i)
        if len(bench.scrub_asks) >= 4:
            break
    await bench.idle()
    assert len(bench.scrub_asks) >= 4
    assert not bench.ce and not bench.ue


@cocotb.test()
async def test_errors_in_both_pipelines(dut):
    """Corrected errors found by the hit pipeline and the line-buffer pipeline together are both kept."""
    bench = Bench(dut, ready_prob=1.0)
    await bench.start()
    for trial in range(8):
        await bench.fill(trial, 1, 3)
        await bench.fill(trial, 2, 4)
        await bench.idle()
        flipped_out = bench.flip(1, trial, 1, 0, [random.randrange(72)])
        flipped_lb = bench.flip(2, trial, 0, 3, [random.randrange(72)])
        before = len(bench.ce)
        lb_cmd = bench.cmd(trk=1, op=READ_LB, set_idx=trial, way=2, lb=9)
        out_cmd = bench.cmd(trk=2, op=READ_OUT, set_idx=trial, way=1)
        await bench.wait_dones(len(bench.dones) + 2)
        await bench.idle()
        got = sorted((rec["addr"], rec["info"]) for rec in bench.ce[before:])
        expect = sorted([((out_cmd["line"] << 6) | (1 << 5), secded.syndrome(flipped_out)),
                         ((lb_cmd["line"] << 6) | (3 << 3), secded.syndrome(flipped_lb))])
        assert got == expect, (trial, got, expect)
    assert bench.evt_ce == len(bench.ce) == 16


def way_in_ram(set_idx, ram):
    """The way of set_idx that RAM ram holds."""
    return (ram // GROUP) * GROUP + (ram % GROUP - set_idx) % GROUP


async def preload_line(bench, set_idx, way, lb=31):
    """A line filled through the array, because a row written behind the RAM model's back after a
    power-down of its group reads as lost."""
    bench.lb[lb] = [random_beat(), random_beat()]
    await bench.fill(set_idx, way, lb, trk=60)


def hit_order(flits):
    """Transaction order on DAT out, checking that the two beats of a line leave together and in order."""
    order = []
    for index in range(0, len(flits), 2):
        first, second = flits[index], flits[index + 1]
        assert first["dbid"] == second["dbid"], "beats of two lines interleaved"
        assert (first["data_id"], second["data_id"]) == (0, 1), "beats out of order"
        order.append(first["dbid"])
    return order


@cocotb.test()
async def test_way_rotation(dut):
    """Way w of set s lands in RAM (w + s) mod 4 of its group and in no other RAM of the group."""
    bench = Bench(dut)
    await bench.start()
    for set_idx in range(4):
        for way in range(WAYS):
            lb = (set_idx * WAYS + way) % 32
            bench.lb[lb] = [random_beat(), random_beat()]
            await bench.fill(set_idx, way, lb, trk=way)
            group = way // GROUP
            expected_ram = group * GROUP + (way % GROUP + set_idx) % GROUP
            rows = [bench.expected_row(*bench.lb[lb][beat]) for beat in range(2)]
            for ram in range(group * GROUP, group * GROUP + GROUP):
                stored = [dut.g_ram[ram].u_ram.mem[2 * set_idx + beat].value for beat in range(2)]
                found = [value.is_resolvable and int(value) == row for value, row in zip(stored, rows)]
                assert all(found) if ram == expected_ram else not any(found), (set_idx, way, ram)
    # Every line of the four sets reads back from its own RAM
    for set_idx in range(4):
        for way in range(WAYS):
            start = len(bench.flits)
            fields, _ = await bench.run_one(trk=9, op=READ_OUT, set_idx=set_idx, way=way)
            bench.check_flits(fields, bench.flits[start:], bench.model[(set_idx, way)])
    await bench.idle()


@cocotb.test()
async def test_hit_passes_busy_ram(dut):
    """A hit to an idle RAM overtakes a hit that waits for a RAM busy with fills; hits to one RAM keep their order."""
    bench = Bench(dut)
    await bench.start()
    busy_ram, idle_ram = 0, 1
    first_wait = (20, way_in_ram(20, busy_ram))
    second_wait = (24, way_in_ram(24, busy_ram))
    passing = (21, way_in_ram(21, idle_ram))
    for line in (first_wait, second_wait, passing):
        await preload_line(bench, *line)
    await bench.idle()
    fills = [(set_idx, way_in_ram(set_idx, busy_ram)) for set_idx in range(40, 46)]
    for index, (set_idx, way) in enumerate(fills):
        bench.lb[index] = [random_beat(), random_beat()]
        bench.cmd(trk=30 + index, op=WRITE_LB, set_idx=set_idx, way=way, lb=index)
        bench.model[(set_idx, way)] = list(bench.lb[index])
    hits = {}
    for trk, line in ((1, first_wait), (2, passing), (3, second_wait)):
        hits[trk] = bench.cmd(trk=trk, op=READ_OUT, set_idx=line[0], way=line[1])
    start = len(bench.flits)
    await bench.wait_dones(len(bench.dones) + len(fills) + len(hits))
    flits = bench.flits[start:]
    assert hit_order(flits) == [2, 1, 3], hit_order(flits)
    for trk, fields in hits.items():
        bench.check_flits(fields, [f for f in flits if f["dbid"] == trk],
                          bench.model[(fields["set"], fields["way"])])
    for set_idx, way in fills:
        for beat in range(2):
            assert bench.read_row(way, set_idx, beat) == bench.expected_row(*bench.model[(set_idx, way)][beat])
    await bench.idle()


@cocotb.test()
async def test_two_paths_back_to_back(dut):
    """Hits to two idle RAMs in consecutive cycles, beside a line read, lose no beat."""
    bench = Bench(dut)
    await bench.start()
    for trial in range(24):
        set_idx = random.randrange(SETS)
        first_ram, second_ram, read_ram = random.sample(range(WAYS), 3)
        lines = [(set_idx, way_in_ram(set_idx, ram)) for ram in (first_ram, second_ram, read_ram)]
        for line in lines:
            await preload_line(bench, *line)
        await bench.idle()
        before = len(bench.dones)
        accepted = len(bench.accepted)
        start = len(bench.flits)
        first = bench.cmd(trk=1, op=READ_OUT, set_idx=lines[0][0], way=lines[0][1])
        second = bench.cmd(trk=2, op=READ_OUT, set_idx=lines[1][0], way=lines[1][1])
        lb = random.randrange(32)
        if trial % 2:
            bench.cmd(trk=3, op=READ_LB, set_idx=lines[2][0], way=lines[2][1], lb=lb)
        await bench.wait_dones(before + 2 + trial % 2)
        taken = bench.accepted[accepted:accepted + 2]
        assert taken[1] == taken[0] + 1, taken
        flits = bench.flits[start:]
        assert hit_order(flits) == [1, 2], hit_order(flits)
        bench.check_flits(first, flits[:2], bench.model[lines[0]])
        bench.check_flits(second, flits[2:], bench.model[lines[1]])
        if trial % 2:
            assert bench.lb[lb] == bench.model[lines[2]]
    await bench.idle()
    assert not bench.ce and not bench.ue


@cocotb.test()
async def test_leaving_line_not_written_back(dut):
    """A double-bit error in a drop or victim read poisons only the copy that leaves; the refilled way is clean."""
    bench = Bench(dut, ready_prob=0.8)
    await bench.start()
    beat, word = 0, 1
    # Drop read, then a fill of the same way
    set_idx, way = 300 % SETS, 6
    await preload_line(bench, set_idx, way)
    await bench.idle()
    flipped = bench.flip(way, set_idx, beat, word, [5, 50])
    await bench.run_one(trk=4, op=READ_LB, set_idx=set_idx, way=way, lb=11, line_leaves=1)
    assert (bench.lb[11][beat][1] >> word) & 1, "the outgoing copy is not poisoned"
    await bench.idle()
    assert bench.stored_word(way, set_idx, beat, word) == flipped, "a leaving line was written back"
    assert len(bench.ue) == 1
    bench.lb[12] = [random_beat(), random_beat()]
    await bench.fill(set_idx, way, 12, trk=5)
    start = len(bench.flits)
    fields, done = await bench.run_one(trk=6, op=READ_OUT, set_idx=set_idx, way=way)
    bench.check_flits(fields, bench.flits[start:], bench.model[(set_idx, way)])
    assert all(flit["poison"] == 0 for flit in bench.flits[start:]) and done["poison"] == 0
    # Swap: the victim leaves poisoned, the new line stays clean
    set_idx, way = 301 % SETS, 6
    await preload_line(bench, set_idx, way)
    await bench.idle()
    bench.flip(way, set_idx, beat, word, [7, 60])
    new_line = [random_beat(), random_beat()]
    bench.lb[13] = list(new_line)
    await bench.run_one(trk=7, op=SWAP_LB, set_idx=set_idx, way=way, lb=13)
    assert (bench.lb[13][beat][1] >> word) & 1, "the victim is not poisoned"
    await bench.idle()
    for index in range(2):
        assert bench.read_row(way, set_idx, index) == bench.expected_row(*new_line[index])
    bench.model[(set_idx, way)] = new_line
    start = len(bench.flits)
    fields, done = await bench.run_one(trk=8, op=READ_OUT, set_idx=set_idx, way=way)
    bench.check_flits(fields, bench.flits[start:], new_line)
    assert done["poison"] == 0
    # A merge read leaves its line in place, so its poisoned word is written back
    set_idx, way = 302 % SETS, 6
    await preload_line(bench, set_idx, way)
    await bench.idle()
    raw = bench.flip(way, set_idx, beat, word, [9, 33]) & MASK64
    await bench.run_one(trk=9, op=READ_LB, set_idx=set_idx, way=way, lb=14)
    await bench.idle()
    data, poison, kind = secded.decode(bench.stored_word(way, set_idx, beat, word))
    assert kind == "ok" and poison == 1 and data == raw, (kind, poison)
    assert len(bench.ue) == 3


@cocotb.test()
async def test_victim_record_address(dut):
    """A victim read (a swap, or a dirty victim read out for memory) records the victim's own word
    address, taken from the line its write-back queue entry was allocated for."""
    bench = Bench(dut, ready_prob=0.8)
    await bench.start()
    queue = {}
    for idx in range(N_WBQ):
        queue[idx] = random.getrandbits(LINE_W)
        await bench.alloc_wbq(idx, queue[idx])
    used = set()
    for trial in range(12):
        # Every third trial reuses an entry for a new line first
        idx = random.randrange(N_WBQ)
        if trial % 3 == 2:
            queue[idx] = random.getrandbits(LINE_W)
            await bench.alloc_wbq(idx, queue[idx])
        victim = queue[idx]
        set_idx = slc_set(victim)
        way = random.choice([w for w in range(WAYS) if (set_idx, w) not in used])
        used.add((set_idx, way))
        own = random.getrandbits(LINE_W)
        await preload_line(bench, set_idx, way)
        await bench.idle()
        beat, word = random.randrange(2), random.randrange(WORDS)
        double = trial % 2 == 0
        bits = random.sample(range(73), 2 if double else 1)
        syn = secded.syndrome(bench.flip(way, set_idx, beat, word, bits))
        ce_before, ue_before = len(bench.ce), len(bench.ue)
        lb = random.randrange(32)
        if trial % 4 < 2:
            bench.lb[lb] = [random_beat(), random_beat()]
            await bench.run_one(trk=trial, op=SWAP_LB, set_idx=set_idx, way=way, lb=lb, line=own,
                                victim=1, wbq_idx=idx)
        else:
            await bench.run_one(trk=trial, op=READ_LB, set_idx=set_idx, way=way, lb=lb, line=own,
                                line_leaves=1, victim=1, wbq_idx=idx)
        await bench.idle()
        records = bench.ue[ue_before:] if double else bench.ce[ce_before:]
        assert len(records) == 1 and len(bench.ue) + len(bench.ce) == ue_before + ce_before + 1, trial
        expect = (victim << 6) | (beat << 5) | (word << 3)
        assert records[0]["addr"] == expect, (trial, hex(records[0]["addr"]), hex(expect),
                                              hex(own << 6))
        assert records[0]["info"] == syn
    # The same read without the victim flag records the command's line
    idx = random.randrange(N_WBQ)
    set_idx = slc_set(queue[idx])
    way = random.choice([w for w in range(WAYS) if (set_idx, w) not in used])
    await preload_line(bench, set_idx, way)
    await bench.idle()
    bench.flip(way, set_idx, 1, 0, [17])
    fields, _ = await bench.run_one(trk=40, op=READ_LB, set_idx=set_idx, way=way, lb=3, wbq_idx=idx)
    await bench.idle()
    assert bench.ce[-1]["addr"] == (fields["line"] << 6) | (1 << 5)


# A hit that has been the oldest waiting hit of its RAM for this many cycles closes the RAM to new
# fill writes and buffer-path reads (Ordering, data-array RAMs)
HIT_WAIT_LIMIT = 32
# From the limit to the first beat: the hold's register (1), a fill started in the cycle before
# the hold (two line-buffer reads, the registered read data and two RAM writes, 4 more), and the
# hit's own start to first beat (3), plus the cycle in which the hit entered its slot (1)
HIT_DRAIN = 9


async def hit_wait_run(dut, other_hits):
    bench = Bench(dut)
    await bench.start()
    ram = 5
    hit_line = (3, way_in_ram(3, ram))
    await preload_line(bench, *hit_line)
    stream_sets = [s for s in range(8, SETS) if s != hit_line[0]][:24]
    for index, set_idx in enumerate(stream_sets):
        await preload_line(bench, set_idx, way_in_ram(set_idx, ram), lb=index)
    # Lines of other RAMs, whose hits keep DAT out busy beside the stream
    other_lines = [(set_idx, way_in_ram(set_idx, other)) for set_idx in (40, 41) for other in (6, 7, 9)]
    for line in other_lines:
        await preload_line(bench, *line)
    await bench.idle()

    # Fills and line reads alternate on one RAM, and the hit joins once both queues are busy
    def stream(count, first):
        for index in range(first, first + count):
            set_idx = stream_sets[index % len(stream_sets)]
            way = way_in_ram(set_idx, ram)
            if index % 2:
                bench.cmd(trk=10 + index % 40, op=READ_LB, set_idx=set_idx, way=way, lb=index % 16)
            else:
                bench.cmd(trk=10 + index % 40, op=WRITE_LB, set_idx=set_idx, way=way,
                          lb=16 + index % 16)
            if other_hits:
                line = other_lines[index % len(other_lines)]
                bench.cmd(trk=50 + index % 10, op=READ_OUT, set_idx=line[0], way=line[1])

    dones = len(bench.dones)
    start = len(bench.flits)
    beats = len(bench.dat_valid_cycles)
    stream(24, 0)
    hit = bench.cmd(trk=1, op=READ_OUT, set_idx=hit_line[0], way=hit_line[1])
    stream(120, 24)
    for _ in range(4000):
        if any(f["dbid"] == 1 for f in bench.flits[start:]):
            break
        await FallingEdge(dut.clk_i)
    hit_beats = [cycle for cycle, flit in zip(bench.dat_valid_cycles[beats:], bench.flits[start:])
                 if flit["dbid"] == 1]
    assert hit_beats, "the hit never left"
    wait = hit_beats[0] - bench.taken[id(hit)]
    left = len(bench.queue)
    dut._log.info("hit taken to first beat: %d cycles, %d stream commands still to send", wait, left)
    assert wait <= HIT_WAIT_LIMIT + HIT_DRAIN, wait
    assert left > 0, "the stream ended before the hit left, so it proves nothing"
    await bench.wait_dones(dones + 1 + 144 * (2 if other_hits else 1), limit=6000)
    flits = [f for f in bench.flits[start:] if f["dbid"] == 1]
    bench.check_flits(hit, flits, bench.model[hit_line])
    await bench.idle()


@cocotb.test()
async def test_hit_wait_bounded(dut):
    """A hit to a RAM kept busy by a steady stream of fills and line reads still starts within its bound."""
    await hit_wait_run(dut, other_hits=False)


@cocotb.test()
async def test_hit_wait_bounded_beside_hits(dut):
    """The same, with hits to other RAMs keeping DAT out busy, which must not take the held hit's room."""
    await hit_wait_run(dut, other_hits=True)


@cocotb.test()
async def test_full_read_queue_swap_then_read(dut):
    """With the line-read queue and its input register full, a swap and a line read queued back to back both complete."""
    bench = Bench(dut)
    await bench.start()
    lines = [(set_idx, set_idx % WAYS) for set_idx in range(60, 76)]
    for index, line in enumerate(lines):
        await preload_line(bench, *line, lb=index)
    await bench.idle()
    # Line buffers that take no writes stall the main engine, and the queue fills behind it
    bench.ready_prob = 0.0
    dones = len(bench.dones)
    for index, (set_idx, way) in enumerate(lines[:13]):
        bench.cmd(trk=index, op=READ_LB, set_idx=set_idx, way=way, lb=index)
    swap_line = lines[13]
    bench.lb[20] = [random_beat(), random_beat()]
    new_line = list(bench.lb[20])
    old_line = list(bench.model[swap_line])
    bench.cmd(trk=20, op=SWAP_LB, set_idx=swap_line[0], way=swap_line[1], lb=20)
    bench.cmd(trk=21, op=READ_LB, set_idx=lines[14][0], way=lines[14][1], lb=21)
    for _ in range(80):
        await FallingEdge(dut.clk_i)
    assert bench.queue, "the queue never filled"
    bench.ready_prob = 1.0
    await bench.wait_dones(dones + 15)
    for index in range(13):
        assert bench.lb[index] == bench.model[lines[index]], index
    assert bench.lb[20] == old_line
    assert bench.lb[21] == bench.model[lines[14]]
    for beat in range(2):
        assert bench.read_row(swap_line[1], swap_line[0], beat) == bench.expected_row(*new_line[beat])
    await bench.idle()


# DAT out is withheld for this many cycles after the hit is taken, so that its wait passes 64 cycles
# while the hit path has no room for its line, and ends at a different point of a 64-cycle count
WITHHELD_CYCLES = (70, 100, 133)
# From the first cycle with room to the hit's start: a fill started in the cycle before writes its
# second beat 4 cycles later (two line-buffer reads, the registered read data, two RAM writes), and
# the hit starts in that cycle. Its first beat follows 3 cycles after its start.
ROOM_TO_START = 3
ROOM_TO_FIRST_BEAT = ROOM_TO_START + 3


async def watch_rams(bench, rams, accesses):
    """Every access of the given RAM wrappers, as (cycle, write, row) per RAM."""
    dut = bench.dut
    ports = {ram: dut.g_ram[ram].u_ram for ram in rams}
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        for ram, port in ports.items():
            if int(port.req_i.value):
                accesses[ram].append((bench.cycle, int(port.we_i.value), int(port.addr_i.value)))


def read_starts(accesses, set_idx):
    """Cycles in which reads of beat 0 of the set started; the RAM inputs come from registers, so
    a read reaches the RAM one cycle after it starts."""
    return [cycle - 1 for cycle, write, row in accesses if not write and row == 2 * set_idx]


class HoldBench:
    """One RAM kept busy by a stream of fills and line reads, a line of it to hit, lines of other RAMs,
    and the cycles from a free DAT out to room for a line in the hit path."""

    RAM = 5
    PROBE_RAM = 10
    OTHER_RAMS = (6, 7, 9, 11, 12)

    def __init__(self, dut):
        self.dut = dut
        self.bench = Bench(dut)
        self.hit_line = (3, way_in_ram(3, self.RAM))
        self.stream_sets = [s for s in range(8, SETS) if s != self.hit_line[0]][:24]
        self.filler_lines = [(40, way_in_ram(40, other)) for other in (6, 7, 9)]
        self.probe_line = (41, way_in_ram(41, self.PROBE_RAM))
        self.other_lines = [(set_idx, way_in_ram(set_idx, other))
                            for set_idx in (42, 43) for other in self.OTHER_RAMS]
        rams = [self.RAM, self.PROBE_RAM, *self.OTHER_RAMS]
        self.accesses = {ram: [] for ram in rams}
        self.room_delay = None

    async def start(self):
        bench = self.bench
        await bench.start()
        await preload_line(bench, *self.hit_line)
        for index, set_idx in enumerate(self.stream_sets):
            await preload_line(bench, set_idx, way_in_ram(set_idx, self.RAM), lb=index)
        for line in self.filler_lines + [self.probe_line] + self.other_lines:
            await preload_line(bench, *line)
        await bench.idle()
        cocotb.start_soon(watch_rams(bench, list(self.accesses), self.accesses))

        # The hit path's room is not seen at the ports. We time it once with a hit to an idle RAM
        # behind the same full output buffer, which starts in the first cycle with room.
        self.fill_output_buffer()
        dones = len(bench.dones)
        probe = bench.cmd(trk=2, op=READ_OUT, set_idx=self.probe_line[0], way=self.probe_line[1])
        while id(probe) not in bench.taken:
            await FallingEdge(self.dut.clk_i)
        for _ in range(20):
            await FallingEdge(self.dut.clk_i)
        free = bench.cycle + 2
        bench.dat_open = lambda cycle: cycle >= free
        await bench.wait_dones(dones + 4)
        probe_starts = read_starts(self.accesses[self.PROBE_RAM], self.probe_line[0])
        assert len(probe_starts) == 1 and probe_starts[0] >= free, (probe_starts, free)
        self.room_delay = probe_starts[0] - free
        self.dut._log.info("room for a line %d cycles after DAT out is free", self.room_delay)
        await bench.idle()

    def fill_output_buffer(self):
        """Three lines of other RAMs fill the six beats of the hit path's output buffer."""
        self.bench.dat_open = lambda cycle: False
        for index, line in enumerate(self.filler_lines):
            self.bench.cmd(trk=50 + index, op=READ_OUT, set_idx=line[0], way=line[1])

    def stream(self, count, first):
        for index in range(first, first + count):
            set_idx = self.stream_sets[index % len(self.stream_sets)]
            way = way_in_ram(set_idx, self.RAM)
            if index % 2:
                self.bench.cmd(trk=10 + index % 40, op=READ_LB, set_idx=set_idx, way=way, lb=index % 16)
            else:
                self.bench.cmd(trk=10 + index % 40, op=WRITE_LB, set_idx=set_idx, way=way,
                               lb=16 + index % 16)

    def stream_starts(self, lb_reads):
        """Fills start at their first line-buffer read, as their writes follow without waiting, and
        line reads at their first RAM read."""
        fills = [cycle for cycle, lb, beat in self.bench.lb_reads[lb_reads:] if lb >= 16 and beat == 0]
        reads = sorted(c for s in self.stream_sets for c in read_starts(self.accesses[self.RAM], s))
        return fills, reads

    def hit_start(self):
        starts = read_starts(self.accesses[self.RAM], self.hit_line[0])
        assert len(starts) == 1, starts
        return starts[0]


@cocotb.test()
async def test_hit_wait_after_dat_backpressure(dut):
    """A hit that waits over 64 cycles behind fills and line reads while DAT out is withheld closes its
    RAM as soon as the hit path has room again, and starts within the bound."""
    setup = HoldBench(dut)
    await setup.start()
    bench = setup.bench
    findings = []
    for withheld in WITHHELD_CYCLES:
        dones = len(bench.dones)
        start = len(bench.flits)
        lb_reads = len(bench.lb_reads)
        del setup.accesses[setup.RAM][:]
        setup.fill_output_buffer()
        setup.stream(24, 0)
        hit = bench.cmd(trk=1, op=READ_OUT, set_idx=setup.hit_line[0], way=setup.hit_line[1])
        setup.stream(160, 24)
        while id(hit) not in bench.taken:
            await FallingEdge(dut.clk_i)
        free = bench.taken[id(hit)] + withheld
        bench.dat_open = lambda cycle, free=free: cycle >= free
        for _ in range(withheld + 200):
            if any(f["dbid"] == 1 for f in bench.flits[start:]):
                break
            await FallingEdge(dut.clk_i)
        left = len(bench.queue)
        await bench.wait_dones(dones + 3 + 1 + 184, limit=6000)
        await bench.idle()

        fill_starts, line_starts = setup.stream_starts(lb_reads)
        hit_start = setup.hit_start()
        hit_beats = [cycle for cycle, flit in zip(bench.flit_cycles[start:], bench.flits[start:])
                     if flit["dbid"] == 1]
        assert len(hit_beats) == 2, (withheld, hit_beats)

        # The rule holds again from the first cycle with room, as the hit has waited over 32
        room = free + setup.room_delay
        late_fills = [cycle for cycle in fill_starts if room <= cycle < hit_start]
        late_reads = [cycle for cycle in line_starts if room <= cycle < hit_start]
        before = [cycle for cycle in fill_starts + line_starts if free - 32 <= cycle < free]
        dut._log.info("withheld %d cycles: room from cycle %d, fills started %s and line reads %s "
                      "before the hit started in %d, first beat %d, %d stream commands still to send",
                      withheld, room, late_fills, late_reads, hit_start, hit_beats[0], left)

        # The stream must still be running, or the hit waited for nothing but DAT out
        assert len(before) >= 8, f"withheld {withheld}: {len(before)} stream starts before DAT out was free"
        assert left > 0, f"withheld {withheld}: the stream ended before the hit left"
        if late_fills or late_reads:
            findings.append(f"withheld {withheld}: room from cycle {room}, fills started in {late_fills} "
                            f"and line reads in {late_reads}, hit started in {hit_start}")
        if hit_beats[0] - room > ROOM_TO_FIRST_BEAT:
            findings.append(f"withheld {withheld}: first beat {hit_beats[0] - room} cycles after room "
                            f"came back, against {ROOM_TO_FIRST_BEAT}")
        bench.check_flits(hit, [f for f in bench.flits[start:] if f["dbid"] == 1],
                          bench.model[setup.hit_line])
    assert not findings, findings


# DAT out lets two beats go once in this many cycles, so the hit path has room for one line at a time
DAT_PERIOD = 24


@cocotb.test()
async def test_hit_wait_paced_dat_out(dut):
    """With DAT out freeing room for one line at a time and hits to other RAMs waiting, a hit held
    behind fills and line reads takes the first room after its 32nd cycle of waiting."""
    setup = HoldBench(dut)
    await setup.start()
    bench = setup.bench
    dones = len(bench.dones)
    start = len(bench.flits)
    lb_reads = len(bench.lb_reads)
    setup.fill_output_buffer()
    setup.stream(24, 0)
    hit = bench.cmd(trk=1, op=READ_OUT, set_idx=setup.hit_line[0], way=setup.hit_line[1])
    others = 0
    for index in range(24, 324, 10):
        for _ in range(3 if index == 24 else 1):
            line = setup.other_lines[others % len(setup.other_lines)]
            bench.cmd(trk=53 + others % 10, op=READ_OUT, set_idx=line[0], way=line[1])
            others += 1
        setup.stream(10, index)
    while id(hit) not in bench.taken:
        await FallingEdge(dut.clk_i)

    # Windows of two cycles from 40 cycles after the hit is taken, well past its 32nd of waiting
    first_window = bench.taken[id(hit)] + 40
    bench.dat_open = lambda cycle: cycle >= first_window and (cycle - first_window) % DAT_PERIOD < 2
    # Until the hit starts or the stream runs out
    for _ in range(3000):
        if read_starts(setup.accesses[setup.RAM], setup.hit_line[0]) or not bench.queue:
            break
        await FallingEdge(dut.clk_i)
    left = len(bench.queue)
    bench.dat_open = lambda cycle: True
    await bench.wait_dones(dones + 3 + 1 + others + 324, limit=6000)
    await bench.idle()

    hit_start = setup.hit_start()
    room = first_window + setup.room_delay
    other_starts = sorted(c for s, w in setup.other_lines
                          for c in read_starts(setup.accesses[ram_index(s, w)], s))
    fill_starts, line_starts = setup.stream_starts(lb_reads)
    late_others = [cycle for cycle in other_starts if room <= cycle < hit_start]
    late_stream = [cycle for cycle in fill_starts + line_starts if room <= cycle < hit_start]
    before = [cycle for cycle in fill_starts + line_starts if room - 32 <= cycle < room]
    dut._log.info("room from cycle %d, hit starts %d, other hits started in %s, %d fills or line reads "
                  "started in between, %d stream commands still to send",
                  room, hit_start, late_others, len(late_stream), left)
    bench.check_flits(hit, [f for f in bench.flits[start:] if f["dbid"] == 1],
                      bench.model[setup.hit_line])
    assert len(before) >= 8, f"{len(before)} stream starts in the 32 cycles before room came back"
    assert hit_start - room <= ROOM_TO_START and not late_others, (
        f"room from cycle {room}, hit started in {hit_start}, other hits started in {late_others}")


# A hit waits from the cycle after the data array takes it, and once a hit of its RAM has started in
# cycle s, from cycle s + 2. The RAM closes in the second cycle after the 32nd cycle of waiting
# (Ordering, data-array RAMs).
CLOSE_AFTER_TAKEN = HIT_WAIT_LIMIT + 2
CLOSE_AFTER_START = HIT_WAIT_LIMIT + 3
# A fill taken in the cycle before the RAM closes writes its second beat four cycles later (two
# line-buffer reads, the registered read data, two RAM writes), so the hit starts at most four
# cycles after the close
CLOSE_TO_START = 4


def fill_takes(bench, first_read, lbs):
    """Cycles in which the fill engine took a fill from the given line buffers, the cycle before its
    first line-buffer read."""
    return [cycle - 1 for cycle, lb, beat in bench.lb_reads[first_read:] if beat == 0 and lb in lbs]


def dense_until(takes, first, last):
    """Whether fills were taken in every second cycle from first up to last, so that the stream had a
    fill ready in each cycle in which the RAM was open."""
    seen = [cycle for cycle in takes if first <= cycle <= last]
    return bool(seen) and seen[0] <= first + 1 and seen[-1] >= last - 1 and all(
        later - earlier <= 2 for earlier, later in zip(seen, seen[1:]))


async def wait_read(bench, accesses, ram, set_idx, limit=400):
    for _ in range(limit):
        starts = read_starts(accesses[ram], set_idx)
        if starts:
            return starts[0]
        await FallingEdge(bench.dut.clk_i)
    raise AssertionError(f"no read of set {set_idx} on RAM {ram} after {limit} cycles")


@cocotb.test()
async def test_hit_wait_hold_first_cycle(dut):
    """A RAM that streams fills closes in the 34th cycle after a hit is taken, and in the 35th after a
    start for the hit that waited behind it."""
    bench = Bench(dut)
    await bench.start()
    ram = 5
    lines = [(set_idx, way_in_ram(set_idx, ram)) for set_idx in (3, 4, 5)]
    for line in lines:
        await preload_line(bench, *line)
    stream_sets = list(range(8, 40))
    await bench.idle()
    accesses = {ram: []}
    cocotb.start_soon(watch_rams(bench, [ram], accesses))
    fill_lbs = range(16, 32)

    def fills(first, count):
        for index in range(first, first + count):
            set_idx = stream_sets[index % len(stream_sets)]
            bench.cmd(trk=10 + index % 40, op=WRITE_LB, set_idx=set_idx, way=way_in_ram(set_idx, ram),
                      lb=16 + index % 16)

    # Hit A joins a stream of fills, B and C join while A waits. A line-buffer stall of one cycle
    # in the second round moves the fills by a cycle, so that one of the two rounds has a fill ready
    # in the last open cycle before each close.
    open_before = {"taken": [], "start": []}
    for shifted in (False, True):
        del accesses[ram][:]
        first_read = len(bench.lb_reads)
        start = len(bench.flits)
        dones = len(bench.dones)
        fills(0, 12)
        hit_a = bench.cmd(trk=1, op=READ_OUT, set_idx=lines[0][0], way=lines[0][1])
        fills(12, 18)
        hit_b = bench.cmd(trk=2, op=READ_OUT, set_idx=lines[1][0], way=lines[1][1])
        hit_c = bench.cmd(trk=3, op=READ_OUT, set_idx=lines[2][0], way=lines[2][1])
        fills(30, 90)
        while id(hit_a) not in bench.taken:
            await FallingEdge(dut.clk_i)
        taken = bench.taken[id(hit_a)]
        if shifted:
            bench.lb_open = lambda cycle, taken=taken: cycle != taken + 10
        start_b = await wait_read(bench, accesses, ram, lines[1][0])
        if shifted:
            bench.lb_open = lambda cycle, start_b=start_b: cycle != start_b + 10
        start_c = await wait_read(bench, accesses, ram, lines[2][0])
        bench.lb_open = lambda cycle: True
        await bench.wait_dones(dones + 3 + 120, limit=3000)
        await bench.idle()
        start_a = read_starts(accesses[ram], lines[0][0])[0]
        takes = fill_takes(bench, first_read, fill_lbs)
        close_a = taken + CLOSE_AFTER_TAKEN
        close_c = start_b + CLOSE_AFTER_START
        dut._log.info("round %d: A taken %d, closed %d, started %d; B started %d; C taken %d, closed %d, "
                      "started %d; fills taken %s", shifted, taken, close_a, start_a, start_b,
                      bench.taken[id(hit_c)], close_c, start_c,
                      [cycle for cycle in takes if close_a - 4 <= cycle <= close_c + 4])

        # B and C wait behind A, and C behind B's start
        assert start_a < start_b < start_c, (start_a, start_b, start_c)
        assert bench.taken[id(hit_c)] < start_b
        assert dense_until(takes, taken + 12, close_a - 1), "the fills left the RAM open before A's close"
        assert dense_until(takes, start_b + 12, close_c - 1), "the fills left the RAM open before C's close"
        late_a = [cycle for cycle in takes if close_a <= cycle <= start_a]
        late_c = [cycle for cycle in takes if close_c <= cycle <= start_c]
        assert not late_a, f"fills taken in {late_a}, after A's RAM closed in {close_a}"
        assert not late_c, f"fills taken in {late_c}, after C's RAM closed in {close_c}"
        assert start_a - close_a <= CLOSE_TO_START and start_c - close_c <= CLOSE_TO_START
        open_before["taken"].append(close_a - 1 in takes)
        open_before["start"].append(close_c - 1 in takes)
        for fields, line in zip((hit_a, hit_b, hit_c), lines):
            bench.check_flits(fields, [f for f in bench.flits[start:] if f["dbid"] == fields["trk"]],
                              bench.model[line])
    # The RAM is still open in the cycle before each close
    assert any(open_before["taken"]), "no fill in the cycle before the close counted from arrival"
    assert any(open_before["start"]), "no fill in the cycle before the close counted from a start"


# DAT out lets two beats go in each window, so the full output buffer has room for one line
WINDOW_GAP = 14


@cocotb.test()
async def test_hit_wait_two_held_rams(dut):
    """With several RAMs held and room for one line at a time, hits of held RAMs start oldest first, and
    an older hit of a RAM that is no longer held waits behind them."""
    bench = Bench(dut)
    await bench.start()
    fillers = [(50, way_in_ram(50, ram)) for ram in (10, 11, 12)]
    lines = {"first": (51, way_in_ram(51, 9)), "second": (52, way_in_ram(52, 9)),
             "low": (51, way_in_ram(51, 3)), "high": (51, way_in_ram(51, 7))}
    for line in fillers + list(lines.values()):
        await preload_line(bench, *line)
    await bench.idle()
    accesses = {ram: [] for ram in (3, 7, 9)}
    cocotb.start_soon(watch_rams(bench, list(accesses), accesses))

    # Two hits of RAM 9, then one of RAM 3 and one of RAM 7 in either order, all behind three lines
    # that fill the output buffer while DAT out is withheld
    for arrival in (("first", "second", "low", "high"), ("first", "second", "high", "low")):
        for ram in accesses:
            del accesses[ram][:]
        start = len(bench.flits)
        dones = len(bench.dones)
        bench.dat_open = lambda cycle: False
        for index, line in enumerate(fillers):
            bench.cmd(trk=50 + index, op=READ_OUT, set_idx=line[0], way=line[1])
        for _ in range(10):
            await FallingEdge(dut.clk_i)
        hits = {name: bench.cmd(trk=1 + index, op=READ_OUT, set_idx=lines[name][0], way=lines[name][1])
                for index, name in enumerate(arrival)}
        while not all(id(fields) in bench.taken for fields in hits.values()):
            await FallingEdge(dut.clk_i)
        taken = {name: bench.taken[id(fields)] for name, fields in hits.items()}
        assert sorted(taken, key=taken.get) == list(arrival), taken

        # Room for one line in each window, well past every hit's 32nd cycle of waiting. RAM 9's
        # count starts again with the first hit, so the second hit is not held in the next two.
        first_window = taken["first"] + 50
        windows = [first_window + WINDOW_GAP * index for index in range(4)]
        bench.dat_open = lambda cycle, windows=windows: (
            any(window <= cycle < window + 2 for window in windows) or cycle >= windows[-1] + WINDOW_GAP)
        await bench.wait_dones(dones + 3 + 4, limit=600)
        await bench.idle()
        starts = {}
        for name, (set_idx, way) in lines.items():
            found = read_starts(accesses[ram_index(set_idx, way)], set_idx)
            assert len(found) == 1, (name, found)
            starts[name] = found[0]
        before_window = [cycle for cycle in bench.flit_cycles[start:] if cycle < first_window]
        dut._log.info("taken %s, windows %s, starts %s", taken, windows, starts)
        assert not before_window, f"beats left DAT out before the first window: {before_window}"
        assert all(starts[name] >= first_window for name in starts), starts

        # One start in each window: the oldest hit of a held RAM, and the second hit of RAM 9 last
        expected = ["first", arrival[2], arrival[3], "second"]
        order = sorted(starts, key=starts.get)
        assert order == expected, f"hits started in the order {order}, expected {expected}"
        for index, name in enumerate(expected):
            end = windows[index + 1] if index + 1 < len(windows) else windows[-1] + WINDOW_GAP
            assert windows[index] <= starts[name] < end, (name, starts[name], windows)
        for name, fields in hits.items():
            bench.check_flits(fields, [f for f in bench.flits[start:] if f["dbid"] == fields["trk"]],
                              bench.model[lines[name]])
        bench.dat_open = lambda cycle: True


@cocotb.test()
async def test_hit_wait_fixup_queue_full(dut):
    """A RAM whose hit is due is not held while the hit path's fix-up queue, counting the beats in
    flight, has no room for a line, even with room in the output buffer, and is held once it has."""
    setup = HoldBench(dut)
    await setup.start()
    bench = setup.bench
    fix_rams = (6, 7)
    fix_lines = [(44, way_in_ram(44, ram)) for ram in fix_rams]
    for line in fix_lines:
        await preload_line(bench, *line)
    await bench.idle()
    fix_accesses = {ram: [] for ram in fix_rams}
    cocotb.start_soon(watch_rams(bench, fix_rams, fix_accesses))

    # Two hits to idle RAMs are taken in the cycles before the due hit's RAM closes, with a
    # single-bit error in every beat or with none. Their beats leave DAT out at once in both rounds,
    # so only the fix-up queue differs.
    beats_out = {}
    for errors in (True, False):
        for accesses in list(setup.accesses.values()) + list(fix_accesses.values()):
            del accesses[:]
        start = len(bench.flits)
        lb_reads = len(bench.lb_reads)
        dones = len(bench.dones)
        ce = len(bench.ce)
        setup.stream(24, 0)
        hit = bench.cmd(trk=1, op=READ_OUT, set_idx=setup.hit_line[0], way=setup.hit_line[1])
        setup.stream(8, 24)
        while id(hit) not in bench.taken:
            await FallingEdge(dut.clk_i)
        taken = bench.taken[id(hit)]
        close = taken + CLOSE_AFTER_TAKEN
        while bench.cycle < close - 4:
            await FallingEdge(dut.clk_i)
        assert not bench.queue and bench.holding is None, "the stream still blocks the command port"
        if errors:
            for set_idx, way in fix_lines:
                for beat in range(2):
                    bench.flip(way, set_idx, beat, 1, [5])
        fixed = [bench.cmd(trk=40 + index, op=READ_OUT, set_idx=set_idx, way=way)
                 for index, (set_idx, way) in enumerate(fix_lines)]
        setup.stream(40, 32)
        await bench.wait_dones(dones + 1 + 2 + 72, limit=3000)
        await bench.idle()

        hit_start = setup.hit_start()
        fill_starts = [cycle - 1 for cycle, lb, beat in bench.lb_reads[lb_reads:] if lb >= 16 and beat == 0]
        _, line_starts = setup.stream_starts(lb_reads)
        fix_writes = sorted(cycle - 1 for ram in fix_rams for cycle, write, _ in fix_accesses[ram] if write)
        late_fills = [cycle for cycle in fill_starts if close <= cycle <= hit_start]
        late_reads = [cycle for cycle in line_starts if close <= cycle <= hit_start]
        beats_out[errors] = [cycle - taken for cycle, flit in zip(bench.flit_cycles[start:], bench.flits[start:])
                             if flit["dbid"] in (40, 41)]
        dut._log.info("errors %s: hit taken %d, closes %d, starts %d; fix-up hits taken %s; fix-ups "
                      "written %s; fills taken %s and line reads started %s from the close",
                      errors, taken, close, hit_start, [bench.taken[id(f)] for f in fixed], fix_writes,
                      late_fills, late_reads)
        assert all(bench.taken[id(f)] < close for f in fixed)
        assert not late_fills, f"fills taken in {late_fills}, after the RAM closed in {close}"
        if errors:
            # Four corrected beats go back to their rows through the fix-up queue
            assert len(bench.ce) - ce == 4 and len(fix_writes) == 4, (len(bench.ce) - ce, fix_writes)
            for set_idx, way in fix_lines:
                for beat in range(2):
                    assert bench.read_row(way, set_idx, beat) == bench.expected_row(
                        *bench.model[(set_idx, way)][beat])
            # The buffer path may start a line read only while the fix-ups and the beats in flight
            # leave no room, and the RAM is held from the first cycle that has room
            assert late_reads, "no line read started while the fix-up queue had no room"
            assert all(cycle < fix_writes[-1] for cycle in late_reads), (late_reads, fix_writes)
            assert hit_start - fix_writes[-1] <= CLOSE_TO_START, (hit_start, fix_writes)
        else:
            assert not late_reads, f"line reads started in {late_reads}, after the RAM closed in {close}"
            assert hit_start - close <= CLOSE_TO_START, (hit_start, close)
        bench.check_flits(hit, [f for f in bench.flits[start:] if f["dbid"] == 1], bench.model[setup.hit_line])
        for fields, line in zip(fixed, fix_lines):
            bench.check_flits(fields, [f for f in bench.flits[start:] if f["dbid"] == fields["trk"]],
                              bench.model[line])
    assert beats_out[True] == beats_out[False], beats_out
