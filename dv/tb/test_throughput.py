"""Throughput of 20,000 random requests at an 80% SLC hit ratio, with no mesh backpressure."""

# This module runs on the simulator of make test like every other. Neither dv/run/run.py nor the
# Makefile chooses a simulator per suite or module, so a faster one is not an option here yet.

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from hnf_accept import FlitLog, RequestLog, made_by
from hnf_common import expect, finish, start
from hnf_flits import PKG, REQ, REQ_OP, P
from hnf_links import value_of
from test_acceptance import BUDGET_MIX, HIT_TARGET, RATE_TARGET, MixSource, fill_slc, spread_lines

PASS_BUDGET = 0.95
PASS_EVENTS = ("PIPE_PASS", "PIPE_REPLAY", "PIPE_COMPLETE")
# The limiter probe samples this many cycles, from the request of this number on
PROBE_START = 4000
PROBE_WINDOW = 6000
SEND_LIMIT = 20_000
ALLOC = PKG.structs["shn_trk_alloc_t"]
DA_CMD = PKG.structs["shn_da_cmd_t"]
DA_OPS = {code: name for name, code in PKG.enums["shn_da_op_e"].items()}
OPCODE_NAMES = {code: name for name, code in REQ_OP.items()}
N_TRK = P["N_TRK"]


def field_of(struct, name):
    """A reader of one field of a packed word, cheaper than unpacking every field each cycle."""
    field = struct.fields[name]
    mask = (1 << field.width) - 1
    return lambda word: (word >> field.lsb) & mask


def signal(top, path):
    """A signal of the node by its dotted path below the top."""
    for name in path.split("."):
        top = getattr(top, name)
    return top


DA_OP_OF = field_of(DA_CMD, "op")
DA_TRK_OF = field_of(DA_CMD, "trk")
DA_DONE = PKG.structs["shn_da_done_t"]
PASS_TRK_OF = field_of(PKG.structs["shn_pass_req_t"], "trk")
SNP_TRK_OF = field_of(PKG.structs["shn_snp_cmd_t"], "trk")
DONE_TRK_OF = field_of(DA_DONE, "trk")

# Handshakes inside the node whose stalls we count: (label, valid, ready or grant)
STALLS = (
    ("REQ buffer to ingress", "req_valid", "req_ready"),
    ("tracker pass requests", "pass_valid", "pass_ready"),
    ("data-array commands", "da_cmd_valid", "u_poc.da_cmd_ready"),
    ("line-buffer allocations", "lb_alloc_req", "lb_alloc_ready"),
    ("memory commands", "mem_cmd_valid", "mem_cmd_ready"),
    ("snoop commands", "snp_cmd_valid", "snp_cmd_ready"),
    ("response commands", "rsp_cmd_valid", "rsp_cmd_ready"),
    ("SLC hit data to DAT out", "da_dat_valid", "da_dat_ready"),
)
# Port strobes whose busy fraction we report
STROBES = (
    ("DAT out", "dat_out_flitv_o"),
    ("DAT in", "dat_in_flitv_i"),
    ("RSP out", "rsp_out_flitv_o"),
    ("memory REQ out", "mem_req_flitv_o"),
)


class Limiters:
    """Per-cycle counts of what holds requests back, read at the ports and at the node's unit
    handshakes, and the tracker lifetime of each opcode from allocation to free. Reading the node
    every cycle costs simulation time, so only a window of the run is sampled, and lifetimes count
    the trackers allocated and freed inside it."""

    def __init__(self, env, window):
        self.env = env
        self.window = window
        top = env.dut.u_dut
        self.top = top
        self.stalls = [(label, signal(top, valid), signal(top, ready)) for label, valid, ready in STALLS]
        self.strobes = [(label, getattr(env.dut, name)) for label, name in STROBES]
        self.trk_free = top.trk_free
        self.alloc_valid = top.alloc_valid
        self.alloc_trk = top.alloc_trk
        self.alloc = top.alloc
        self.wbq_full = top.wbq_full
        self.da_valid = top.da_cmd_valid
        self.da_ready = top.u_poc.da_cmd_ready
        self.da_cmd = top.da_cmd
        data = top.u_data
        self.hit_slots = data.u_hit.slot_valid_q
        self.da_queues = (("fill queue", data.u_lb.wr_q_count), ("line-read queue", data.u_lb.lb_q_count))
        self.hit_start = data.u_hit.start
        self.hit_second = data.u_hit.cont_q
        self.hit_room = data.u_hit.can_start
        self.hit_ram = data.u_hit.pick_ram
        self.slot_rams = data.u_hit.slot_ram_q
        self.taken_ws = data.taken_ws
        self.ws_next = data.ws_next
        self.taken_cont = data.taken_cont
        self.taken_fix = data.taken_fix
        self.taken_lb = data.taken_lb
        self.hit_counts = collections.Counter()
        self.hit_rams = collections.Counter()
        self.hit_queue_sum = 0
        self.da_issued = collections.Counter()
        self.da_stalled = collections.Counter()
        self.da_queue_sum = collections.Counter()
        self.cycles = 0
        self.stall_counts = collections.Counter()
        self.valid_counts = collections.Counter()
        self.strobe_counts = collections.Counter()
        self.busy_sum = 0
        self.busy_hist = collections.Counter()
        self.credit_stall = 0
        self.cap_stall = 0
        self.wbq_full_cycles = 0
        self.outstanding_sum = 0
        self.issue_cycles = 0
        self.started = {}
        self.lifetimes = collections.defaultdict(list)
        # Data-array steps of a tracker: (operation, cycle taken, cycle done), the first of each kind
        self.da_done = top.da_done_valid
        self.da_done_word = top.da_done
        self.da_steps = {}
        self.da_phases = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
        self.pass_valid = top.pass_valid
        self.pass_ready = top.pass_ready
        self.pass_req = top.pass_req
        self.snp_valid = top.snp_cmd_valid
        self.snp_ready = top.snp_cmd_ready
        self.snp_cmd = top.snp_cmd
        self.first_pass = {}
        self.snooped = set()
        # Why a waiting pass was not taken
        pipe = top.u_pipe
        self.pass_holds = (("same-set interlock", pipe.p0_interlock, 1), ("tag bank refused the read", pipe.tag_rd_ready, 0),
                           ("SF bank refused the lookup", top.sf_lk_ready, 0))
        self.pass_held = collections.Counter()
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self._sample())

    def stop(self):
        self.running = False

    @property
    def active(self):
        return self.running and self.cycles < self.window

    async def _sample(self):
        previous_free = (1 << N_TRK) - 1
        link = self.env.req_link
        while self.active:
            await RisingEdge(self.env.clock)
            await ReadOnly()
            self.cycles += 1
            for label, valid, ready in self.stalls:
                if value_of(valid) == 1:
                    self.valid_counts[label] += 1
                    if value_of(ready) != 1:
                        self.stall_counts[label] += 1
            for label, strobe in self.strobes:
                if value_of(strobe) == 1:
                    self.strobe_counts[label] += 1
            if value_of(self.da_valid) == 1:
                op = DA_OPS.get(DA_OP_OF(value_of(self.da_cmd)), "?")
                if value_of(self.da_ready) == 1:
                    self.da_issued[op] += 1
                    trk = DA_TRK_OF(value_of(self.da_cmd))
                    if trk in self.started and trk not in self.da_steps:
                        self.da_steps[trk] = [op, self.cycles, None]
                else:
                    self.da_stalled[op] += 1
            # The hit path with waiting hits: a hit started, the second beat of the last one, no
            # room for two beats, or the RAM of every waiting hit taken (by what, for the lowest slot)
            slots = value_of(self.hit_slots) or 0
            if value_of(self.hit_start) == 1:
                self.hit_rams[value_of(self.hit_ram)] += 1
            if slots:
                self.hit_queue_sum += bin(slots).count("1")
                if value_of(self.hit_start) == 1:
                    self.hit_counts["hit started"] += 1
                elif value_of(self.hit_second) == 1:
                    self.hit_counts["second beat of the last hit"] += 1
                elif value_of(self.hit_room) != 1:
                    self.hit_counts["no room for two beats"] += 1
                else:
                    slot = (slots & -slots).bit_length() - 1
                    ram = (value_of(self.slot_rams) >> (4 * slot)) & 0xF
                    if (value_of(self.taken_ws) >> ram) & 1 or (value_of(self.ws_next) >> ram) & 1:
                        self.hit_counts["RAM taken by a fill write"] += 1
                    elif (value_of(self.taken_cont) >> ram) & 1:
                        self.hit_counts["RAM taken by a second beat"] += 1
                    elif (value_of(self.taken_fix) >> ram) & 1:
                        self.hit_counts["RAM taken by an ECC fix-up"] += 1
                    elif (value_of(self.taken_lb) >> ram) & 1:
                        self.hit_counts["RAM taken by a buffer-path read"] += 1
                    else:
                        self.hit_counts["RAM taken, other"] += 1
            for name, count in self.da_queues:
                self.da_queue_sum[name] += value_of(count) or 0
            if value_of(self.wbq_full) == 1:
                self.wbq_full_cycles += 1
            if link.queue and link.credits == 0:
                self.credit_stall += 1

            if value_of(self.pass_valid) == 1 and value_of(self.pass_ready) != 1:
                for reason, signal, level in self.pass_holds:
                    if value_of(signal) == level:
                        self.pass_held[reason] += 1
                        break
                else:
                    self.pass_held["slot given to a flush or scrub pass"] += 1
            if value_of(self.pass_valid) == 1 and value_of(self.pass_ready) == 1:
                trk = PASS_TRK_OF(value_of(self.pass_req))
                if trk in self.started and trk not in self.first_pass:
                    self.first_pass[trk] = self.cycles
            if value_of(self.snp_valid) == 1 and value_of(self.snp_ready) == 1:
                trk = SNP_TRK_OF(value_of(self.snp_cmd))
                if trk in self.started and trk not in self.da_steps:
                    self.snooped.add(trk)
            if value_of(self.da_done) == 1:
                step = self.da_steps.get(DONE_TRK_OF(value_of(self.da_done_word)))
                if step is not None and step[2] is None:
                    step[2] = self.cycles

            # A tracker allocated in this cycle shows busy in the next one
            free = value_of(self.trk_free) or 0
            freed = free & ~previous_free
            previous_free = free
            busy = N_TRK - bin(free).count("1")
            self.busy_sum += busy
            self.busy_hist[min(busy // 8, 7)] += 1
            now = self.cycles
            while freed:
                trk = (freed & -freed).bit_length() - 1
                freed &= freed - 1
                if trk in self.started:
                    began, name = self.started.pop(trk)
                    self.lifetimes[name].append(now - began)
                    step = self.da_steps.pop(trk, None)
                    passed = self.first_pass.get(trk)
                    if step is not None and step[2] is not None and passed is not None:
                        snooped = " after a snoop" if trk in self.snooped else ""
                        phases = self.da_phases[(name, step[0] + snooped)]
                        phases[0] += 1
                        phases[1] += passed - began
                        phases[2] += step[1] - passed
                        phases[3] += step[2] - step[1]
                        phases[4] += now - step[2]
                self.da_steps.pop(trk, None)
                self.first_pass.pop(trk, None)
                self.snooped.discard(trk)
            if value_of(self.alloc_valid) == 1:
                fields = ALLOC.unpack(value_of(self.alloc))
                if fields["kind"] == P["TRK_REQ"] and fields["cls"] != P["CLS_ILLEGAL"]:
                    opcode = REQ.unpack(fields["req"])["opcode"]
                    self.started[value_of(self.alloc_trk)] = (now, OPCODE_NAMES.get(opcode, str(opcode)))
                else:
                    self.started[value_of(self.alloc_trk)] = (now, "back-invalidation or flush")

    def report(self, label, log):
        cycles = max(1, self.cycles)
        log.info(f"{label}: limiters over {cycles} cycles from request {PROBE_START} on: trackers busy {self.busy_sum / cycles:.1f} on average "
                 f"of {N_TRK}, cycles by busy trackers (0-7, 8-15, ... 56-64) "
                 f"{[self.busy_hist[band] for band in range(8)]}")
        issuing = max(1, self.issue_cycles)
        log.info(f"{label}: REQ flit waiting for a link credit in {self.credit_stall} cycles, write-back queue "
                 f"full in {self.wbq_full_cycles}; while issuing ({issuing} cycles) the testbench was at its "
                 f"outstanding cap in {self.cap_stall} and had {self.outstanding_sum / issuing:.1f} requests "
                 f"outstanding on average")
        for name, _, _ in STALLS:
            log.info(f"{label}: {name}: valid {self.valid_counts[name]} cycles, not ready or granted "
                     f"{self.stall_counts[name]} ({self.stall_counts[name] / cycles:.3f} of cycles)")
        log.info(f"{label}: tracker passes held, by cycle and first reason: {dict(self.pass_held)}")
        log.info(f"{label}: data-array commands taken by operation {dict(self.da_issued)}, held at the port "
                 f"{dict(self.da_stalled)}; mean queue depth " + ", ".join(
                     f"{name} {total / cycles:.2f}" for name, total in self.da_queue_sum.items()))
        log.info(f"{label}: hit path with waiting hits, by cycle: {dict(self.hit_counts)}; mean waiting hits "
                 f"{self.hit_queue_sum / cycles:.2f}; hits started by RAM "
                 f"{[self.hit_rams[ram] for ram in range(P['SLC_WAYS'])]}")
        log.info(f"{label}: busy fraction " + ", ".join(
            f"{name} {self.strobe_counts[name] / cycles:.3f}" for name, _ in STROBES))
        occupancy = 0.0
        for name in sorted(self.lifetimes, key=lambda n: -sum(self.lifetimes[n])):
            times = self.lifetimes[name]
            share = sum(times) / cycles
            occupancy += share
            log.info(f"{label}: tracker lifetime {name}: {len(times)} allocations, mean {sum(times) / len(times):.1f} "
                     f"cycles, {share:.1f} trackers busy on average")
        for (name, op), (count, waiting, before, inside, after) in sorted(self.da_phases.items(),
                                                                           key=lambda item: -item[1][0]):
            if count >= 20:
                log.info(f"{label}: tracker phases {name} with {op} first: {count} trackers, mean "
                         f"{waiting / count:.1f} cycles to the first pass granted, {before / count:.1f} more to the "
                         f"data-array command, {inside / count:.1f} in the data array, {after / count:.1f} from its "
                         f"done to free")
        log.info(f"{label}: {occupancy:.1f} trackers busy on average from these lifetimes, which leave out trackers "
                 f"that crossed an end of the window")


async def pass_counts(env):
    return {name: await env.apb.read(env.regs.SHN_EVT_CNT(counter)) for counter, name in enumerate(PASS_EVENTS)}


async def rate(env, mix, requests, label, check_passes, probe=False, module="test_throughput.py", warm=1024,
               latency=(100, 100), cap=56, source=MixSource, hits="read", target=RATE_TARGET, figures=None):
    """Issue the mix as fast as the node takes it; returns the problems found, with the figures logged
    and, where a dict is given, stored in figures. hits="all" takes the hit ratio over every deciding
    pass instead of over reads. The per-cycle limiter probe costs simulation time, so only the mix
    run takes it."""
    for node in env.memory:
        node.latency = latency
    hot = spread_lines(env, warm, 2)
    await fill_slc(env, hot)
    for counter, name in enumerate(PASS_EVENTS):
        await env.apb.write(env.regs.SHN_EVT_SEL(counter), env.regs[f"SHN_EVT_{name}"])
        await env.apb.write(env.regs.SHN_EVT_CNT(counter), 0)
    source = source(env, mix, hot)
    log = RequestLog(env)
    dat_out = FlitLog(env.dat_out)
    events = dict(env.model.events)
    limiters = Limiters(env, window=PROBE_WINDOW)
    issued = 0
    while issued < requests:
        if probe and issued >= PROBE_START and not limiters.running:
            limiters.start()
        outstanding = sum(len(agent.outstanding) for agent in env.requesters.values())
        while outstanding < cap and issued < requests and len(env.req_link.queue) < 6:
            if source.issue() is not None:
                issued += 1
                outstanding += 1
        if limiters.active:
            limiters.outstanding_sum += outstanding
            limiters.issue_cycles += 1
            if outstanding >= cap:
                limiters.cap_stall += 1
        await RisingEdge(env.clock)
    issued_at = env.cycle
    while len(log.sent) < requests + log.retried:
        expect(env.cycle - issued_at <= SEND_LIMIT, f"{label}: {len(log.sent)} of {requests} requests and "
               f"{log.retried} retries entered the node {SEND_LIMIT} cycles after the last was queued")
        await RisingEdge(env.clock)
    limiters.stop()

    # Taken before the counters are read, because a RetryAck that comes in meanwhile is not yet
    # matched by its request sent again
    first, last = log.sent[0], log.sent[-1]
    window = last - first + 1
    accepted = len(log.sent) - log.retried
    retries = log.retried
    request_rate = accepted / window
    passes = await pass_counts(env)
    hit_event, miss_event = ("SLC_READ_HIT", "SLC_READ_MISS") if hits == "read" else ("SLC_HIT", "SLC_MISS")
    hit_count = env.model.events[hit_event] - events.get(hit_event, 0)
    miss_count = env.model.events[miss_event] - events.get(miss_event, 0)
    hit_ratio = hit_count / max(1, hit_count + miss_count)
    beats, busy = dat_out.busy_fraction(first, last)
    if figures is not None:
        figures.update(rate=request_rate, hit_ratio=hit_ratio, retries=retries, window=window,
                       dat_out_busy=busy, dat_out_beats=beats)
    # The counters ran from before the first request to just after the last one entered the node
    pass_rate = passes["PIPE_PASS"] / window
    deciding = passes["PIPE_PASS"] - passes["PIPE_REPLAY"] - passes["PIPE_COMPLETE"]
    env.log.info(f"{label}: mix run {source.described()}")
    env.log.info(f"{label}: {accepted} requests accepted in {window} cycles = {request_rate:.3f} a cycle "
                 f"({retries} retries), SLC {'read ' if hits == 'read' else ''}hit ratio {hit_ratio:.3f}, "
                 f"DAT-out busy {busy:.3f} of cycles, target {target:.3f} a cycle; {made_by(module + '::' + label)}")
    env.log.info(f"{label}: pipeline passes {passes['PIPE_PASS']} = {pass_rate:.3f} a cycle "
                 f"({passes['PIPE_PASS'] / accepted:.3f} a request): {deciding} deciding or other, "
                 f"{passes['PIPE_COMPLETE']} completing, {passes['PIPE_REPLAY']} replays; budget {PASS_BUDGET} "
                 f"a cycle at {RATE_TARGET} requests a cycle")
    if probe:
        limiters.report(label, env.log)
    expect(abs(hit_ratio - HIT_TARGET) <= 0.05, f"the stimulus missed the 80% hit ratio ({hit_ratio:.3f}), so the "
           f"figure is not at the requirement's conditions")
    problems = []
    if request_rate < target:
        problems.append(f"{request_rate:.3f} requests accepted a cycle, target {target:.3f}")
    if check_passes:
        expect(passes["PIPE_PASS"] >= accepted, f"{passes['PIPE_PASS']} passes counted for {accepted} requests, "
               f"so the pass counter does not count every deciding pass")
        if pass_rate * RATE_TARGET / max(request_rate, 1e-9) > PASS_BUDGET:
            problems.append(f"{passes['PIPE_PASS'] / accepted:.3f} passes a request, which is "
                            f"{passes['PIPE_PASS'] / accepted * RATE_TARGET:.3f} a cycle at {RATE_TARGET} requests "
                            f"a cycle, budget {PASS_BUDGET}")
    try:
        await finish(env, limit=200_000)
    except AssertionError as error:
        problems.append(f"end-of-test check: {error}")
    return problems


@cocotb.test()
async def random_mix_rate(dut):
    """The budgets' mix of reads, copy-backs, upgrades and I/O writes."""
    env = await start(dut, watchdog=2_000_000)
    problems = await rate(env, BUDGET_MIX, 20_000, "random_mix_rate", check_passes=True, probe=True)
    expect(not problems, "; ".join(problems))
