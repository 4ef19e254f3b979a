"""Power controller: clock enables, Q-channel accept and deny, RAM power states, way-group sequences."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from shn_pkg import load

PKG = load()
P = PKG.params
CFG = PKG.structs["shn_cfg_t"]
LOCK = PKG.structs["shn_trk_lock_t"]

N_UNIT = P["N_UNIT"]
N_TRK = P["N_TRK"]
N_WAYGRP = P["N_WAYGRP"]
N_RAM_GRP = P["N_RAM_GRP"]
SLC_SETS = P["SLC_SETS"]
PWR_ON, PWR_RETAIN, PWR_OFF = P["PWR_ON"], P["PWR_RETAIN"], P["PWR_OFF"]
ALL_TRK = (1 << N_TRK) - 1
IDLE_LIMIT = 32


class Bench:
    """Drives the inputs from plain attributes each cycle and keeps a log of the outputs."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.cg_hold = 4
        self.waygrp_off_req = 0
        self.pwr_up_delay = 20
        self.busy = 0
        self.wake = 0
        self.early = 0
        self.apb = 0
        self.last_apb = 0
        self.pulses = []
        self.held_busy = 0
        self.held_wake = 0
        self.last_need = (1 << N_UNIT) - 1
        self.last_flush_active = 0
        self.init_done = 1
        self.trk_free = ALL_TRK
        self.locks = {}
        self.rx_empty = 0x1F
        self.tx_idle = 0x1F
        self.wbq_empty = 1
        self.wbq_grp_pending = 0
        self.da_grp_pending = 0
        self.scrub_active = 0
        self.scrub_en = 0
        self.scrub_interval = 0
        self.scrub_step_len = 0
        self.scrub_left = 0
        self.scrub_steps = []
        self.now_due = 0
        self.qreqn = 1
        self.qreqn_by_hand = False
        self.flush_ready_prob = 1.0
        self.flush_latency = 3
        self.blocked = {}
        self.flush_results = []
        self.flush_log = []
        self.last_active = [None] * N_UNIT
        self.errors = []
        self.log = []
        self.running = True

    def cfg(self):
        return CFG.pack(cg_hold=self.cg_hold, waygrp_off_req=self.waygrp_off_req,
                        pwr_up_delay=self.pwr_up_delay, scrub_en=self.scrub_en,
                        scrub_interval=self.scrub_interval)

    def lock_word(self):
        word = 0
        for trk, way in self.locks.items():
            word |= LOCK.pack(slc_valid=1, slc_set=trk, slc_way=way) << (LOCK.width * trk)
        return word

    async def reset(self, start_clock=True):
        dut = self.dut
        dut.rst_ni.value = 0
        # Reset is low before the first clock edge, so no assertion sees the random start state
        if start_clock:
            await Timer(1, unit="ns")
            cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.drive()
        dut.flush_done_valid_i.value = 0
        dut.flush_done_whole_i.value = 0
        dut.flush_ready_i.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    def drive(self):
        dut = self.dut
        dut.cfg_i.value = self.cfg()
        # Busy and wake set by a test take effect a cycle later, announced by the early wake-up in
        # between, as the units and link buffers of the node announce them
        busy = self.held_busy
        wake = self.held_wake
        early = self.early | self.busy | self.wake
        self.held_busy = self.busy
        self.held_wake = self.wake
        # A scrub step keeps the data array busy, and it is in flight after its first cycle
        scrubbing = self.scrub_left > 0
        if scrubbing:
            busy |= 1 << P["U_DATA"]
        for due, unit, kind in list(self.pulses):
            if due == self.cycle + 1:
                early |= 1 << unit
            if due == self.cycle:
                if kind == "busy":
                    busy |= 1 << unit
                else:
                    wake |= 1 << unit
        self.now_busy = busy
        self.now_wake = wake
        self.now_early = early
        dut.unit_busy_i.value = busy
        dut.unit_wake_i.value = wake
        dut.unit_early_i.value = early
        dut.apb_sel_i.value = self.apb
        self.driven_apb = self.apb
        dut.init_done_i.value = self.init_done
        dut.trk_free_i.value = self.trk_free
        dut.trk_lock_i.value = self.lock_word()
        dut.rx_empty_i.value = self.rx_empty
        dut.tx_idle_i.value = self.tx_idle
        dut.wbq_empty_i.value = self.wbq_empty
        dut.wbq_grp_pending_i.value = self.wbq_grp_pending
        dut.da_grp_pending_i.value = self.da_grp_pending
        dut.scrub_busy_i.value = int(scrubbing)
        dut.scrub_active_i.value = self.scrub_active | int(scrubbing and self.scrub_left < self.scrub_step_len)
        if not self.qreqn_by_hand:
            dut.qreqn_i.value = self.qreqn

    def now_active(self):
        return self.now_busy | self.now_wake | (self.now_due << P["U_DATA"])

    def own(self, unit):
        """Busy or woken now, or within cg_hold cycles of that."""
        if self.now_active() >> unit & 1:
            return 1
        last = self.last_active[unit]
        return int(last is not None and self.cycle - last <= self.cg_hold)

    def expected_enable(self, unit, flush_active):
        """Open in the cycle reset ends, then what the unit needed one cycle earlier."""
        if self.cycle <= 1:
            return 1
        # The start of a flush walk wakes the pipeline a cycle ahead of its first pass
        walk_start = flush_active and not self.last_flush_active
        return (self.last_need >> unit & 1) | int(walk_start and unit == P["U_PIPE"])

    async def loop(self):
        dut = self.dut
        # The first cycle is the one in which the reset ends
        first = True
        while True:
            if not first:
                await FallingEdge(dut.clk_i)
            first = False
            if not self.running:
                break
            self.cycle += 1
            self.drive()

            # Pipeline's flush client: takes passes, answers in order a few cycles later
            ready = int(random.random() < self.flush_ready_prob)
            dut.flush_ready_i.value = ready
            result = None
            if self.flush_results and self.flush_results[0][0] <= self.cycle:
                result = self.flush_results.pop(0)
            dut.flush_done_valid_i.value = int(result is not None)
            dut.flush_done_whole_i.value = int(result[2]) if result else 0

            await ReadOnly()
            stopped = not int(dut.qacceptn_o.value)
            enables = int(dut.cg_en_o.value)
            self.now_due = int(dut.scrub_due_o.value)
            # The scrubber takes a due step at the next edge, on a running data-array clock
            if self.scrub_left:
                self.scrub_left -= 1
            elif self.now_due and enables >> P["U_DATA"] & 1:
                self.scrub_left = self.scrub_step_len
                self.scrub_steps.append(self.cycle + 1)
            flush_active = int(dut.flush_active_o.value)
            # The timer's own one-cycle warning; the scrub tests check the step timing it gives
            due_early = int(dut.scrub_due_early.value)
            need = 0
            for unit in range(N_UNIT):
                # While stopped only an APB transfer runs the configuration and partition units
                if stopped and self.cycle > 1:
                    expect = self.last_apb if unit in (P["U_CFG"], P["U_PART"]) else 0
                else:
                    expect = self.expected_enable(unit, flush_active)
                if (enables >> unit & 1) != expect:
                    self.errors.append(f"cycle {self.cycle}: cg_en_o[{unit}] = {enables >> unit & 1}, "
                                       f"expected {expect}")
                if self.now_active() >> unit & 1:
                    self.last_active[unit] = self.cycle
                need |= (self.own(unit) | (self.now_early >> unit & 1)) << unit
            need |= due_early << P["U_DATA"]
            self.last_need = need
            self.last_apb = self.driven_apb
            self.last_flush_active = flush_active
            if int(dut.flush_valid_o.value) and ready:
                set_index = int(dut.flush_set_o.value)
                group = int(dut.flush_grp_o.value)
                tries = self.blocked.get(set_index, 0)
                whole = tries == 0
                if tries:
                    self.blocked[set_index] = tries - 1
                self.flush_results.append((self.cycle + self.flush_latency, set_index, whole, group))
                self.flush_log.append((self.cycle, group, set_index, whole))
            self.log.append(self.outputs())

    def outputs(self):
        dut = self.dut
        return dict(
            cycle=self.cycle,
            qacceptn=int(dut.qacceptn_o.value),
            qdeny=int(dut.qdeny_o.value),
            qactive=int(dut.qactive_o.value),
            ram=[(int(dut.ram_pwr_o.value) >> (2 * r)) & 3 for r in range(N_RAM_GRP)],
            closed=int(dut.grp_closed_o.value),
            off=int(dut.grp_off_o.value),
            status=int(dut.status_o.value),
            flush_active=int(dut.flush_active_o.value),
            enables=int(dut.cg_en_o.value),
            due=int(dut.scrub_due_o.value),
        )

    async def sample(self):
        """The outputs in this cycle, read after every input of the cycle has settled."""
        await ReadOnly()
        return self.outputs()

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    def finish(self):
        self.running = False
        assert not self.errors, "\n".join(self.errors[:20])


async def q_handshake(bench, limit=50):
    """Lower qreqn, wait for accept or deny, raise it, wait for the return to run. Returns the answer."""
    bench.qreqn = 0
    answer = None
    for _ in range(limit):
        await bench.cycles(1)
        state = await bench.sample()
        if not state["qacceptn"]:
            answer = "accept"
            break
        if state["qdeny"]:
            answer = "deny"
            break
    assert answer, "no answer to the Q-channel request"
    stopped_view = dict(state)
    await bench.cycles(3)
    bench.qreqn = 1
    for _ in range(limit):
        await bench.cycles(1)
        state = await bench.sample()
        if state["qacceptn"] and not state["qdeny"]:
            return answer, stopped_view
    raise AssertionError("Q-channel never returned to run")


@cocotb.test()
async def assertions_wait_for_reset(dut):
    """Run first: before the first reset the checks are off, even against inputs that break them; after it they are on."""
    random.seed(32)
    dut.rst_ni.value = 1
    dut.cfg_i.value = 0
    dut.unit_busy_i.value = 0
    dut.unit_wake_i.value = 0
    dut.unit_early_i.value = 0
    dut.apb_sel_i.value = 0
    dut.init_done_i.value = 1
    dut.trk_free_i.value = ALL_TRK
    dut.trk_lock_i.value = 0
    dut.rx_empty_i.value = 0x1F
    dut.tx_idle_i.value = 0x1F
    dut.wbq_empty_i.value = 1
    dut.wbq_grp_pending_i.value = 0
    dut.da_grp_pending_i.value = 0
    dut.scrub_busy_i.value = 0
    dut.scrub_active_i.value = 0
    dut.qreqn_i.value = 1
    dut.flush_ready_i.value = 0
    dut.flush_done_whole_i.value = 1
    # A flush result with no pass outstanding breaks a_flush_result_unasked in every cycle
    dut.flush_done_valid_i.value = 1
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    await ClockCycles(dut.clk_i, 10)
    await ReadOnly()
    assert int(dut.a_flush_result_unasked_armed.value) == 0
    await FallingEdge(dut.clk_i)
    dut.flush_done_valid_i.value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 5)
    await ReadOnly()
    assert int(dut.a_flush_result_unasked_armed.value) == 1
    assert int(dut.g_cg_inv[P["U_POC"]].a_cg_idle_32_armed.value) == 1


@cocotb.test()
async def clock_enables(dut):
    """Enables follow busy and wake, hold for cg_hold cycles, and every one is low within 32 idle cycles."""
    random.seed(21)
    bench = Bench(dut)
    await bench.reset()
    for hold in (0, 1, 4, 15):
        bench.cg_hold = hold
        await bench.cycles(2)
        for _ in range(200):
            for unit in range(N_UNIT):
                if random.random() < 0.05:
                    bench.pulses.append((bench.cycle + 2, unit, random.choice(("busy", "wake"))))
            await bench.cycles(1)
        # A long busy stretch on one unit, then silence everywhere
        bench.busy = 1 << P["U_POC"]
        await bench.cycles(10)
        bench.busy = 0
        bench.pulses = []
        quiet_from = bench.cycle + 1
        await bench.cycles(IDLE_LIMIT + 2)
        state = await bench.sample()
        lows = {}
        for state in bench.log:
            if state["cycle"] >= quiet_from:
                for unit in range(N_UNIT):
                    if unit not in lows and not (state["enables"] >> unit & 1):
                        lows[unit] = state["cycle"] - quiet_from
        assert len(lows) == N_UNIT and max(lows.values()) < IDLE_LIMIT, f"hold {hold}: enables low after {lows}"
        assert state["enables"] == 0
    bench.finish()


@cocotb.test()
async def q_accept(dut):
    """A quiet node accepts; while stopped every clock is off and every RAM retains; exit restores ON."""
    random.seed(22)
    bench = Bench(dut)
    await bench.reset()
    await bench.cycles(IDLE_LIMIT)
    state = await bench.sample()
    assert state["ram"] == [PWR_ON] * N_RAM_GRP, "RAMs not ON after reset"
    answer, stopped = await q_handshake(bench)
    assert answer == "accept"
    assert stopped["ram"] == [PWR_RETAIN] * N_RAM_GRP and stopped["enables"] == 0
    assert state["ram"] == [PWR_ON] * N_RAM_GRP

    # A flit kept while stopped raises active at the next edge, and its wake opens no clock until
    # exit. The flit-pending inputs join active at the top, not here.
    bench.qreqn = 0
    await bench.cycles(5)
    bench.rx_empty = 0x1F & ~0b00100
    bench.wake = 1 << P["U_DBUF"]
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qacceptn"] == 0 and state["qactive"] == 1
    assert state["enables"] == 0
    await bench.cycles(1)
    bench.qreqn = 1
    await bench.cycles(4)
    state = await bench.sample()
    assert state["qacceptn"] == 1 and state["enables"] >> P["U_DBUF"] & 1
    bench.rx_empty = 0x1F
    bench.wake = 0
    await bench.cycles(IDLE_LIMIT)

    # APB while stopped: the configuration and partition clocks run for the transfer alone, and
    # the node stays stopped and inactive
    bench.qreqn = 0
    await bench.cycles(5)
    state = await bench.sample()
    assert state["qacceptn"] == 0
    await bench.cycles(1)
    bench.apb = 1
    bench.wake = 1 << P["U_CFG"]
    await bench.cycles(1)
    bench.wake = 0
    bench.busy = 1 << P["U_CFG"]
    await bench.cycles(1)
    state = await bench.sample()
    apb_units = (1 << P["U_CFG"]) | (1 << P["U_PART"])
    assert state["qacceptn"] == 0 and state["qactive"] == 0
    assert state["enables"] == apb_units, f"enables {state['enables']:#x} during APB while stopped"
    bench.apb = 0
    await bench.cycles(2)
    state = await bench.sample()
    assert state["qacceptn"] == 0 and state["enables"] == 0, "clocks still open after the APB transfer"
    bench.busy = 0
    bench.qreqn = 1
    await bench.cycles(IDLE_LIMIT)
    bench.finish()


@cocotb.test()
async def q_deny(dut):
    """Each reason to stay awake makes the node deny, including credits owed and a non-empty write-back queue."""
    random.seed(23)
    bench = Bench(dut)
    await bench.reset()
    await bench.cycles(IDLE_LIMIT)
    reasons = {
        "tracker busy": ("trk_free", ALL_TRK & ~(1 << 37)),
        "receive buffer holds a flit": ("rx_empty", 0b11101),
        "credits owed on a channel": ("tx_idle", 0b10111),
        "write-back queue not empty": ("wbq_empty", 0),
        "scrub step in flight": ("scrub_active", 1),
        "unit busy": ("busy", 1 << P["U_MEM"]),
        "unit woken": ("wake", 1 << P["U_CFG"]),
    }
    for reason, (name, value) in reasons.items():
        quiet = getattr(bench, name)
        setattr(bench, name, value)
        answer, view = await q_handshake(bench)
        assert answer == "deny", f"{reason}: node answered {answer}"
        assert view["qacceptn"] == 1
        setattr(bench, name, quiet)
        await bench.cycles(IDLE_LIMIT)
        answer, _ = await q_handshake(bench)
        assert answer == "accept", f"after {reason} cleared the node answered {answer}"
    # During initialization a request waits for its answer
    bench.init_done = 0
    bench.qreqn = 0
    for _ in range(20):
        await bench.cycles(1)
        state = await bench.sample()
        assert state["qacceptn"] == 1 and state["qdeny"] == 0 and state["qactive"] == 0
    await bench.cycles(1)
    bench.init_done = 1
    await bench.cycles(2)
    state = await bench.sample()
    assert state["qacceptn"] == 0, "no answer once initialization was done"
    bench.qreqn = 1
    await bench.cycles(5)
    state = await bench.sample()
    assert state["qacceptn"] == 1

    # A kept flit raises active only once initialization is done
    bench.init_done = 0
    bench.rx_empty = 0x1F & ~0b00001
    for _ in range(5):
        await bench.cycles(1)
        state = await bench.sample()
        assert state["qactive"] == 0, "qactive_o high during initialization"
    bench.init_done = 1
    await bench.cycles(2)
    state = await bench.sample()
    assert state["qactive"] == 1, "qactive_o low for a kept flit after initialization"
    bench.rx_empty = 0x1F
    await bench.cycles(4)
    state = await bench.sample()
    assert state["qactive"] == 0, "qactive_o high with no flit kept and no tracker busy"

    # Active follows the kept flits and busy trackers at the next clock edge
    bench.trk_free = ALL_TRK & ~1
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qactive"] == 0, "qactive_o rose before a clock edge"
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qactive"] == 1
    bench.trk_free = ALL_TRK
    bench.rx_empty = 0x0F
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qactive"] == 1
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qactive"] == 1
    bench.rx_empty = 0x1F
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qactive"] == 1, "qactive_o fell before a clock edge"
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qactive"] == 0
    bench.finish()


@cocotb.test()
async def way_group_down_and_up(dut):
    """Close, wait for locks, flush with replays of sets not flushed whole, drain, OFF, then wake after the delay."""
    random.seed(24)
    bench = Bench(dut)
    bench.flush_ready_prob = 0.7
    await bench.reset()
    group = 2
    # A hit holds way 9 (group 2) and a fill holds way 3 (group 0)
    bench.locks = {5: 9, 6: 3}
    bench.trk_free = ALL_TRK & ~((1 << 5) | (1 << 6))
    bench.blocked = {17: 1, 600: 2, 1999: 1}
    bench.waygrp_off_req = 1 << group
    await bench.cycles(1)
    state = await bench.sample()
    assert state["closed"] == 1 << group and state["status"] == 1 << group, "group not closed at once"
    await bench.cycles(39)
    state = await bench.sample()
    assert state["closed"] >> group & 1, "group not closed to allocation"
    assert not bench.flush_log, "flush started while a tracker held a way of the group"
    assert state["ram"][group] == PWR_ON
    answer, _ = await q_handshake(bench)
    assert answer == "deny", "Q-channel accepted during a power-down"

    await bench.cycles(1)
    bench.locks = {6: 3}
    bench.trk_free = ALL_TRK & ~(1 << 6)
    bench.wbq_grp_pending = 1 << group
    bench.da_grp_pending = 1 << group
    for _ in range(20 * SLC_SETS):
        await bench.cycles(1)
        state = await bench.sample()
        if bench.flush_log and not state["flush_active"]:
            break
    assert not state["flush_active"], "flush walk never finished"
    assert all(g == group for _, g, _, _ in bench.flush_log)
    flushed = {s for _, _, s, _ in bench.flush_log}
    assert flushed == set(range(SLC_SETS)), "some sets were never flushed"
    # Every set's last result was whole, and the failed ones were walked again
    last_whole = {}
    for _, _, set_index, whole in bench.flush_log:
        last_whole[set_index] = whole
    assert all(last_whole.values())
    again = [s for _, _, s, _ in bench.flush_log[SLC_SETS:]]
    assert {17, 600, 1999} <= set(again) and len(again) <= 3 * (1999 - 17 + 1)

    # Still drained by the write-back queue and the data array
    await bench.cycles(30)
    state = await bench.sample()
    assert state["off"] == 0 and state["ram"][group] == PWR_ON
    await bench.cycles(1)
    bench.wbq_grp_pending = 0
    await bench.cycles(10)
    state = await bench.sample()
    assert state["off"] == 0, "group went OFF with data-array work pending"
    await bench.cycles(1)
    bench.da_grp_pending = 0
    await bench.cycles(4)
    state = await bench.sample()
    assert state["off"] == 1 << group and state["ram"][group] == PWR_OFF and state["status"] == 0
    assert state["ram"][:N_WAYGRP] == [PWR_OFF if g == group else PWR_ON for g in range(N_WAYGRP)]

    # Stopped with a group OFF: that group stays OFF, the others retain
    bench.locks = {}
    bench.trk_free = ALL_TRK
    await bench.cycles(IDLE_LIMIT)
    answer, view = await q_handshake(bench)
    assert answer == "accept"
    assert view["ram"] == [PWR_OFF if g == group else PWR_RETAIN for g in range(N_RAM_GRP)]

    # Power up: the RAMs go ON at once, and the group opens after the programmed delay
    await bench.cycles(2)
    bench.waygrp_off_req = 0
    dropped = bench.cycle
    powered = None
    for _ in range(bench.pwr_up_delay + 10):
        await bench.cycles(1)
        state = await bench.sample()
        if powered is None and state["ram"][group] == PWR_ON:
            powered = state["cycle"]
            assert state["off"] >> group & 1 and state["closed"] >> group & 1 and state["status"] >> group & 1
        if not state["off"]:
            break
    open_at = state["cycle"]
    assert powered is not None and powered - dropped <= 3, "RAMs not ON at the start of the power-up"
    assert bench.pwr_up_delay <= open_at - powered <= bench.pwr_up_delay + 2, \
        f"group open {open_at - powered} cycles after power-up began, delay {bench.pwr_up_delay}"
    assert state["closed"] == 0 and state["status"] == 0 and state["ram"][group] == PWR_ON
    bench.finish()


@cocotb.test()
async def way_group_abort(dut):
    """Software takes the request back during the flush: the walk stops and the group reopens."""
    random.seed(25)
    bench = Bench(dut)
    await bench.reset()
    bench.waygrp_off_req = 0b0001
    await bench.cycles(200)
    assert bench.outputs()["flush_active"]
    bench.waygrp_off_req = 0
    await bench.cycles(20)
    state = await bench.sample()
    assert not state["flush_active"] and state["closed"] == 0 and state["off"] == 0
    issued = len(bench.flush_log)
    assert 150 < issued < 250
    await bench.cycles(20)
    assert len(bench.flush_log) == issued, "flush passes after the walk stopped"
    bench.finish()


@cocotb.test()
async def two_groups(dut):
    """Two groups asked down together are flushed one after the other and both go OFF."""
    random.seed(26)
    bench = Bench(dut)
    await bench.reset()
    bench.waygrp_off_req = 0b1010
    for _ in range(6 * SLC_SETS):
        await bench.cycles(1)
        state = await bench.sample()
        if state["off"] == 0b1010:
            break
    assert state["off"] == 0b1010
    groups = [g for _, g, _, _ in bench.flush_log]
    assert groups == [1] * SLC_SETS + [3] * SLC_SETS
    bench.finish()


@cocotb.test()
async def reset_in_flush(dut):
    """A reset during a flush walk and a denied request returns everything to run with every group ON."""
    random.seed(27)
    bench = Bench(dut)
    await bench.reset()
    bench.waygrp_off_req = 0b0100
    bench.busy = 1 << P["U_PIPE"]
    await bench.cycles(100)
    bench.qreqn = 0
    await bench.cycles(4)
    state = await bench.sample()
    assert state["flush_active"] and state["qdeny"], "no flush walk and denied request when the reset came"
    await RisingEdge(dut.clk_i)
    bench.running = False
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.cfg_i.value = 0
    dut.qreqn_i.value = 1
    dut.unit_busy_i.value = 0
    await ReadOnly()
    assert int(dut.qacceptn_o.value) == 1 and int(dut.qdeny_o.value) == 0
    assert int(dut.flush_valid_o.value) == 0 and int(dut.flush_active_o.value) == 0
    assert int(dut.grp_closed_o.value) == 0 and int(dut.grp_off_o.value) == 0 and int(dut.status_o.value) == 0
    assert [(int(dut.ram_pwr_o.value) >> (2 * r)) & 3 for r in range(N_RAM_GRP)] == [PWR_ON] * N_RAM_GRP
    await RisingEdge(dut.clk_i)

    # A request in the first cycle after reset is answered once the synchronizer passes it on
    bench = Bench(dut)
    bench.qreqn = 0
    await bench.reset(start_clock=False)
    state = await bench.sample()
    assert state["qacceptn"] == 1 and state["qdeny"] == 0
    for _ in range(4):
        await bench.cycles(1)
        state = await bench.sample()
        if not state["qacceptn"]:
            break
    assert state["qacceptn"] == 0, "request of the first cycle after reset not accepted"
    await bench.cycles(2)
    bench.qreqn = 1
    await bench.cycles(5)
    state = await bench.sample()
    assert state["qacceptn"] == 1 and not bench.flush_log
    bench.finish()


@cocotb.test()
async def way_group_abort_while_waiting(dut):
    """Taking the request back while the group waits for locks, for the walker, or for the drain reopens it."""
    random.seed(28)
    bench = Bench(dut)
    await bench.reset()

    # Waiting for a tracker's lock in group 0
    bench.locks = {9: 1}
    bench.trk_free = ALL_TRK & ~(1 << 9)
    bench.waygrp_off_req = 0b0001
    await bench.cycles(20)
    state = await bench.sample()
    assert state["closed"] == 0b0001 and state["status"] == 0b0001 and not bench.flush_log
    await bench.cycles(1)
    bench.waygrp_off_req = 0
    await bench.cycles(3)
    state = await bench.sample()
    assert state["closed"] == 0 and state["status"] == 0 and not bench.flush_log
    await bench.cycles(1)
    bench.locks = {}
    bench.trk_free = ALL_TRK

    # Group 3 waits for the walker, busy with group 1, and is taken back; group 1 still goes OFF
    bench.waygrp_off_req = 0b1010
    await bench.cycles(50)
    state = await bench.sample()
    assert state["flush_active"] and state["closed"] == 0b1010
    await bench.cycles(1)
    bench.waygrp_off_req = 0b0010
    await bench.cycles(3)
    state = await bench.sample()
    assert state["closed"] == 0b0010, f"group 3 still closed: {state['closed']:#x}"
    bench.wbq_grp_pending = 0b0010
    for _ in range(4 * SLC_SETS):
        await bench.cycles(1)
        state = await bench.sample()
        if not state["flush_active"]:
            break
    assert {g for _, g, _, _ in bench.flush_log} == {1}

    # Group 1 is drained by the write-back queue when the request goes away
    await bench.cycles(10)
    state = await bench.sample()
    assert state["off"] == 0 and state["closed"] == 0b0010
    await bench.cycles(1)
    bench.waygrp_off_req = 0
    await bench.cycles(3)
    state = await bench.sample()
    assert state["closed"] == 0 and state["off"] == 0 and state["status"] == 0
    assert state["ram"][:N_WAYGRP] == [PWR_ON] * N_WAYGRP
    bench.finish()


@cocotb.test()
async def scrub_timer(dut):
    """Steps come every interval of idle cycles, the timer stands still while stopped, and clocks drop between steps."""
    random.seed(29)
    bench = Bench(dut)
    await bench.reset()
    await bench.cycles(IDLE_LIMIT)
    bench.scrub_step_len = 12
    bench.scrub_interval = 60
    bench.scrub_en = 1
    await bench.cycles(400)
    steps = list(bench.scrub_steps)
    assert len(steps) >= 4, steps
    # A step ends scrub_step_len cycles after it starts; the next is due interval idle cycles later
    gaps = [b - a for a, b in zip(steps, steps[1:])]
    assert all(gap == bench.scrub_step_len + bench.scrub_interval + 1 for gap in gaps), gaps
    # Every enable is low for most of each gap
    data = P["U_DATA"]
    for first, second in zip(steps, steps[1:]):
        low = [state for state in bench.log
               if first + IDLE_LIMIT + bench.scrub_step_len <= state["cycle"] < second - 1]
        assert low and all(state["enables"] == 0 for state in low), (first, second)
        assert all(not state["enables"] >> data & 1 for state in low)

    # Interval 0 acts as 1
    bench.scrub_interval = 0
    await bench.cycles(100)
    gaps = [b - a for a, b in zip(bench.scrub_steps[-4:], bench.scrub_steps[-3:])]
    assert gaps and all(gap == bench.scrub_step_len + 2 for gap in gaps), gaps

    # Between steps a request is accepted; the timer then stands still until the node runs again
    bench.scrub_interval = 200
    await bench.cycles(bench.scrub_step_len + 2)
    count = len(bench.scrub_steps)
    bench.qreqn = 0
    for _ in range(10):
        await bench.cycles(1)
        state = await bench.sample()
        if not state["qacceptn"]:
            break
    assert not state["qacceptn"], "request between scrub steps not accepted"
    stopped_at = state["cycle"]
    await bench.cycles(500)
    state = await bench.sample()
    assert len(bench.scrub_steps) == count and not state["due"] and state["enables"] == 0
    bench.qreqn = 1
    await bench.cycles(300)
    assert len(bench.scrub_steps) == count + 1
    # The idle count before the stop and after it add up to the interval
    last_end = bench.scrub_steps[count - 1] + bench.scrub_step_len
    before = stopped_at - last_end
    after = bench.scrub_steps[count] - (stopped_at + 500)
    assert bench.scrub_interval - 5 <= before + after <= bench.scrub_interval + 10, (before, after)
    bench.finish()


@cocotb.test()
async def scrub_and_q_channel(dut):
    """A step in flight makes the node deny; a due step waits while a request is answered."""
    random.seed(30)
    bench = Bench(dut)
    await bench.reset()
    await bench.cycles(IDLE_LIMIT)
    bench.scrub_step_len = 40
    bench.scrub_interval = 30
    bench.scrub_en = 1
    for _ in range(200):
        await bench.cycles(1)
        if bench.scrub_left > 2:
            break
    answer, _ = await q_handshake(bench)
    assert answer == "deny", "request during a scrub step was accepted"

    # Hold the timer's step off with the scrubber never taking it, then ask: the due step
    # must not open the data-array clock, and the node accepts
    bench.scrub_step_len = 0
    for _ in range(300):
        await bench.cycles(1)
        state = await bench.sample()
        if state["due"]:
            break
    assert state["due"]
    bench.qreqn = 0
    await bench.cycles(3)
    state = await bench.sample()
    assert not state["due"], "due step offered while a request waits"
    await bench.cycles(1)
    state = await bench.sample()
    assert not state["qacceptn"] and not state["qdeny"]
    bench.qreqn = 1
    await bench.cycles(5)
    state = await bench.sample()
    assert state["due"] and state["enables"] >> P["U_DATA"] & 1
    bench.finish()


@cocotb.test()
async def q_request_at_any_phase(dut):
    """A request or release at any point of the clock period is answered two or three edges later."""
    random.seed(31)
    bench = Bench(dut)
    await bench.reset()
    await bench.cycles(IDLE_LIMIT)
    bench.qreqn_by_hand = True

    async def change_and_wait(value, offset, done):
        await RisingEdge(dut.clk_i)
        await Timer(offset, unit="ps")
        dut.qreqn_i.value = value
        edges = 0
        while True:
            await RisingEdge(dut.clk_i)
            edges += 1
            await ReadOnly()
            if done():
                return edges
            assert edges < 8, f"no answer {edges} edges after qreqn_i = {value} at +{offset} ps"

    for offset in (1, 2, 2500, 4999, 5000, 5001, 7500, 9999):
        stopped = await change_and_wait(0, offset, lambda: not int(dut.qacceptn_o.value))
        # The request is answered at the edge after the synchronizer shows it
        assert stopped in (2, 3), (offset, stopped)
        assert int(dut.cg_en_o.value) == 0
        await bench.cycles(3)
        running = await change_and_wait(1, offset, lambda: int(dut.qacceptn_o.value) == 1)
        assert running in (2, 3), (offset, running)
        await bench.cycles(3)

    # Denied at any phase too, with a busy unit
    bench.busy = 1 << P["U_SNOOP"]
    for offset in (1, 5000, 9999):
        denied = await change_and_wait(0, offset, lambda: int(dut.qdeny_o.value) == 1)
        assert denied in (2, 3) and int(dut.qacceptn_o.value) == 1, (offset, denied)
        released = await change_and_wait(1, offset, lambda: int(dut.qdeny_o.value) == 0)
        assert released in (2, 3), (offset, released)
        await bench.cycles(2)
    bench.busy = 0
    bench.qreqn_by_hand = False
    await bench.cycles(IDLE_LIMIT)
    bench.finish()



@cocotb.test()
async def q_active_for_kept_flit(dut):
    """A flit kept in a receive buffer of a stopped node raises qactive_o until the node takes it."""
    random.seed(33)
    bench = Bench(dut)
    await bench.reset()
    await bench.cycles(IDLE_LIMIT)
    answer, _ = await q_handshake(bench)
    assert answer == "accept"
    bench.qreqn = 0
    for _ in range(6):
        await bench.cycles(1)
        state = await bench.sample()
    assert not state["qacceptn"] and not state["qactive"]
    # The sender pushed a request flit without flit-pending
    bench.rx_empty = 0b11110
    await bench.cycles(1)
    state = await bench.sample()
    assert not state["qacceptn"] and not state["qactive"]
    await bench.cycles(1)
    state = await bench.sample()
    assert not state["qacceptn"] and state["qactive"]
    bench.qreqn = 1
    await bench.cycles(5)
    state = await bench.sample()
    assert state["qacceptn"] and state["qactive"]
    bench.rx_empty = 0x1F
    await bench.cycles(1)
    state = await bench.sample()
    assert state["qactive"]
    await bench.cycles(1)
    state = await bench.sample()
    assert not state["qactive"]
    bench.finish()


@cocotb.test()
async def q_release_in_first_answer_cycle(dut):
    """The controller raises qreqn_i in the first cycle that shows the accept or the deny, and lowers
    it again in the first cycle of run. Both handshakes complete and no assertion fires."""
    random.seed(32)
    bench = Bench(dut)
    await bench.reset()
    await bench.cycles(IDLE_LIMIT)
    bench.qreqn_by_hand = True

    async def change_when(value, done):
        """Wait for the first edge after which done() holds, then set qreqn_i within that cycle."""
        for _ in range(10):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if done():
                await Timer(1, unit="ns")
                dut.qreqn_i.value = value
                return
        raise AssertionError(f"no answer within 10 cycles before qreqn_i = {value}")

    for busy in (0, 1 << P["U_SNOOP"]):
        bench.busy = busy
        await bench.cycles(2)
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        dut.qreqn_i.value = 0
        if busy:
            await change_when(1, lambda: int(dut.qdeny_o.value) == 1)
            await change_when(0, lambda: int(dut.qdeny_o.value) == 0)
            await change_when(1, lambda: int(dut.qdeny_o.value) == 1)
            await change_when(1, lambda: int(dut.qdeny_o.value) == 0)
        else:
            await change_when(1, lambda: int(dut.qacceptn_o.value) == 0)
            await change_when(0, lambda: int(dut.qacceptn_o.value) == 1)
            await change_when(1, lambda: int(dut.qacceptn_o.value) == 0)
            await change_when(1, lambda: int(dut.qacceptn_o.value) == 1)
        await bench.cycles(4)
        state = await bench.sample()
        assert state["qacceptn"] == 1 and state["qdeny"] == 0, state
    bench.busy = 0
    bench.qreqn_by_hand = False
    bench.qreqn = 1
    await bench.cycles(IDLE_LIMIT)
