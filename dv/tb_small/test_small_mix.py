"""Every request kind at random on the reduced arrays, with the snoop filter and the SLC overflowing."""

import collections
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from hnf_accept import set_off_req, wait_group_state
from hnf_common import expect, finish, start
from hnf_model import ERR_DERR, ERR_NDERR, ERRK_MEM_ERR, ERRK_UNMAPPED
from hnf_power import N_GROUPS, power_up_group
from test_random_mix import ALL_WEIGHTS, REGIONS, MixSource, error_counts, node_reset

# A request, a flit queued toward the node or a memory write waiting for its data that is older than
# this fails the run
HANG_CYCLES = 10_000
WATCH_STEP = 32
# After the last request the traffic must drain (64 quiet cycles) within this many cycles, and the
# Q-channel must then accept
DRAIN_CYCLES = 30_000
# The last free entry of the write-back queue is kept for back-invalidation data, so other writes
# find it full at 15
WRITE_BACK_QUEUE = 16

HOT_SF_SETS = 2
HOT_SLC_SETS = 2
HOT_LINES = 128
OPEN_LIMIT = 40
# More cluster reads than in the full-size mix, so that the clusters hold more lines than the hot
# SF sets can track
WEIGHTS = dict(ALL_WEIGHTS, ReadShared=40, ReadClean=12, ReadUnique=12)
HOT_SHARE = 0.9
# Memory answers writes this late for a while after the power-down request, so that the flush and
# the victims fill the write-back queue
SLOW_WRITE_CYCLES = 600
SLOW_WRITE_REQUESTS = 300


class SmallMixSource(MixSource):
    """The full-size mix, with most lines packed into two SF sets and two SLC sets (128 lines over 32
    ways of each). Most SF allocations then take a victim, and copy-backs into the full SLC sets
    evict."""

    def __init__(self, env, **options):
        super().__init__(env, **options)
        rng = self.rng
        geo = env.model.geo
        self.sf_sets = rng.sample(range(geo.sf_sets), HOT_SF_SETS)

        # The two hashes share address bits, so not every pair of an SF set and an SLC set has
        # lines in common. We take the SLC sets from lines of the chosen SF sets.
        def sf_line():
            return geo.sf_line(rng.choice(self.sf_sets), rng.getrandbits(17))

        self.slc_sets = []
        while len(self.slc_sets) < HOT_SLC_SETS:
            slc_set = geo.slc_set(sf_line())
            if slc_set not in self.slc_sets:
                self.slc_sets.append(slc_set)
        hot = set()
        for _ in range(HOT_LINES * 1000):
            line = sf_line()
            if geo.slc_set(line) in self.slc_sets:
                hot.add(line)
            if len(hot) == HOT_LINES:
                break
        expect(len(hot) == HOT_LINES, f"SF sets {self.sf_sets} and SLC sets {self.slc_sets} share too few lines")
        self.hot = [line << 6 for line in sorted(hot)]
        self.spread = [rng.getrandbits(30) << 6 for _ in range(24)]
        self.spread += [(0x80_0000_0000 >> 6 | rng.getrandbits(20)) << 6 for _ in range(8)]

    def line(self):
        rng = self.rng
        if self.unmapped and rng.random() < self.unmapped:
            return rng.choice(self.holes)
        return rng.choice(self.hot) if rng.random() < HOT_SHARE else rng.choice(self.spread)


class HangWatch:
    """Fails the run when anything the testbench started waits past HANG_CYCLES: a request without
    its completion, a snoop answer, write data or CompAck that the node never takes, or a memory
    write whose data never comes."""

    def __init__(self, env):
        self.env = env
        self.heads = {}
        self.memory_writes = {}
        self.oldest = 0
        self.failure = None

    def _age(self, since, what):
        age = self.env.cycle - since
        self.oldest = max(self.oldest, age)
        if age > HANG_CYCLES:
            env = self.env
            queued = ", ".join(f"{link.name} {len(link.queue)}" for link in env.inbound if link.queue) or "none"
            self.failure = (f"cycle {env.cycle}: {what} has waited {age} cycles, over {HANG_CYCLES}; flits queued "
                            f"toward the node: {queued}; {env.outstanding_summary()}")

    def check(self):
        env = self.env
        for agent in env.requesters.values():
            for txn in agent.outstanding.values():
                self._age(txn.issue_cycle, f"{txn} (retries {txn.retries})")
        for link in env.inbound:
            if not link.queue:
                self.heads.pop(link.name, None)
                continue
            head = id(link.queue[0])
            if self.heads.get(link.name, (None,))[0] != head:
                self.heads[link.name] = (head, env.cycle)
            self._age(self.heads[link.name][1], f"the flit at the head of {link.name}")
        seen = set()
        for node in env.memory:
            for txn_id in node.writes:
                key = (node.number, txn_id)
                seen.add(key)
                self._age(self.memory_writes.setdefault(key, env.cycle),
                          f"memory write {txn_id:#x} at node {node.number}")
        self.memory_writes = {key: cycle for key, cycle in self.memory_writes.items() if key in seen}

    async def run(self):
        while self.failure is None:
            await ClockCycles(self.env.clock, WATCH_STEP)
            if not self.env.in_reset:
                self.check()

    def expect_alive(self):
        expect(self.failure is None, self.failure or "")


class Counts:
    """Stimulus measures: memory writes open at once (the write-back queue's fill), snoops that met
    a request of the snooped cluster to the same line, and the cycle in which each way group first
    showed OFF on sram_pwr_o."""

    def __init__(self, env):
        self.env = env
        self.open_writes = 0
        self.most_open_writes = 0
        self.raced_snoops = 0
        self.went_off = {}
        scoreboard = env.scoreboard
        memory_request = scoreboard.memory_request
        write_done = scoreboard.memory_write_done
        snoop_sent = scoreboard.snoop_sent
        group_went_off = scoreboard.group_went_off

        def on_memory_request(node, flit, cycle):
            if flit.opname().startswith("Write"):
                self.open_writes += 1
                self.most_open_writes = max(self.most_open_writes, self.open_writes)
            memory_request(node, flit, cycle)

        def on_write_done(*args, **kwargs):
            self.open_writes -= 1
            write_done(*args, **kwargs)

        def on_snoop(flit, cycle):
            agent = env.requesters.get(flit["tgt_id"])
            if agent is not None and any(txn.line == flit["addr"] for txn in agent.outstanding.values()):
                self.raced_snoops += 1
            snoop_sent(flit, cycle)

        def on_group_off(group):
            self.went_off.setdefault(group, env.cycle)
            group_went_off(group)

        scoreboard.memory_request = on_memory_request
        scoreboard.memory_write_done = on_write_done
        scoreboard.snoop_sent = on_snoop
        scoreboard.group_went_off = on_group_off

    def node_reset(self):
        self.open_writes = 0


def open_requests(env):
    return sum(len(agent.outstanding) for agent in env.requesters.values())


async def settle(env, watch):
    await env.drain(limit=DRAIN_CYCLES)
    watch.expect_alive()


async def power_up(env, group, watch):
    """Clear OFF_REQ of a group that went OFF, with the node idle. The model cannot tell the cycle
    in which PWR_UP_DELAY ends, so we keep fills away until WAYGRP_STATUS shows the group open."""
    await settle(env, watch)
    await set_off_req(env, env.scoreboard.off_req & ~(1 << group))
    cycles = await wait_group_state(env, group, off=0, limit=5_000)
    power_up_group(env.model, group)
    return cycles


def draw_plan(rng, requests):
    """Options and the request counts at which each event happens, from the seed."""
    plan = {
        "dmt": rng.random() < 0.6,
        "dct": rng.random() < 0.6,
        "withhold": rng.choice((0.2, 0.3, 0.5)),
        "gap": rng.choice((0.1, 0.2, 0.3)),
        "slow_memory": (10, rng.choice((120, 200, 300))),
        "down_group": rng.randrange(N_GROUPS),
        "down_at": rng.randrange(requests // 10, requests * 3 // 10),
        "withdraw_at": rng.randrange(requests * 3 // 10, requests * 5 // 10),
        "withdraw_after": rng.randrange(8, 120),
        "reset_at": rng.randrange(requests * 5 // 10, requests * 8 // 10),
    }
    plan["withdraw_group"] = rng.choice([group for group in range(N_GROUPS) if group != plan["down_group"]])
    # The powered-down group comes back before the reset on some seeds; on the others the reset
    # meets it OFF or still flushing
    plan["up_at"] = plan["reset_at"] - 100 if rng.random() < 0.5 else None
    return plan


async def small_mix(dut, requests):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    plan = draw_plan(random.Random(seed), requests)
    env = await start(dut, watchdog=2_000_000, dmt=plan["dmt"], dct=plan["dct"], regions=REGIONS)
    rng = env.rng
    env.memory_errors_before = 0
    env.set_backpressure(withhold=plan["withhold"], gap=plan["gap"])
    for node in env.memory:
        node.latency = plan["slow_memory"]
        node.write_error_rate = 0.04
        node.write_error_codes = (ERR_DERR, ERR_NDERR)
    source = SmallMixSource(env, unmapped=0.02, poison=0.05, weights=WEIGHTS, exclusive=0.1)
    watch = HangWatch(env)
    counts = Counts(env)
    cocotb.start_soon(watch.run())
    env.log.info(f"seed {seed}: {plan}; SF sets {source.sf_sets}, SLC sets {source.slc_sets}")

    # The model's event counts restart at the reset, so we add them up around it
    events = collections.Counter()
    group = plan["down_group"]
    down_requested = None
    went_off = None
    power_up_cycles = None
    withdrawn_while = None
    issued = 0
    last_progress = env.cycle
    while issued < requests:
        watch.expect_alive()
        if open_requests(env) >= OPEN_LIMIT:
            await RisingEdge(env.clock)
            expect(env.cycle - last_progress < HANG_CYCLES,
                   f"no request finished for {HANG_CYCLES} cycles; {env.outstanding_summary()}")
            continue
        last_progress = env.cycle
        if source.issue() is None:
            await env.wait_cycles(rng.randrange(0, 3))
            continue
        issued += 1

        # Power-down under traffic
        if issued == plan["down_at"]:
            env.log.info(f"cycle {env.cycle}: OFF_REQ for group {group}")
            down_requested = env.cycle
            await set_off_req(env, env.scoreboard.off_req | 1 << group)
            for node in env.memory:
                node.write_latency = SLOW_WRITE_CYCLES
        if issued == plan["down_at"] + SLOW_WRITE_REQUESTS:
            for node in env.memory:
                node.write_latency = None

        # Another group's power-down, withdrawn while its flush waits or runs
        if issued == plan["withdraw_at"]:
            other = 1 << plan["withdraw_group"]
            await set_off_req(env, env.scoreboard.off_req | other)
            await env.wait_cycles(plan["withdraw_after"])
            withdrawn_while = "OFF" if env.groups_off & other else "closing"
            down_state = "OFF" if env.groups_off >> group & 1 else "not OFF"
            env.log.info(f"cycle {env.cycle}: OFF_REQ for group {plan['withdraw_group']} withdrawn while "
                         f"{withdrawn_while}, with group {group} {down_state}")
            if withdrawn_while == "OFF":
                # The group flushed faster than we withdrew: power it up as above
                await power_up(env, plan["withdraw_group"], watch)
            else:
                await set_off_req(env, env.scoreboard.off_req & ~other)

        if plan["up_at"] is not None and issued == plan["up_at"] and env.scoreboard.off_req >> group & 1:
            await settle(env, watch)
            went_off = await wait_group_state(env, group, off=1, limit=60_000)
            power_up_cycles = await power_up(env, group, watch)
            env.log.info(f"cycle {env.cycle}: group {group} open again")

        if issued == plan["reset_at"]:
            env.log.info(f"cycle {env.cycle}: node reset")
            counts.node_reset()
            events.update(env.model.events)
            await node_reset(env, plan["dmt"], plan["dct"])
        await env.wait_cycles(rng.randrange(0, 3))

    # End: drain, exact contents, and a quiet node must accept a stop request
    await finish(env, limit=DRAIN_CYCLES)
    watch.check()
    watch.expect_alive()
    answer = await env.qch.request_stop()
    expect(answer == "accept", f"the drained node answered the Q-channel with {answer}")
    await env.qch.exit()

    errors = await error_counts(env)
    memory_errors_seen = sum(node.write_errors for node in env.memory) - env.memory_errors_before
    unmapped_model = env.model.records.get(ERRK_UNMAPPED, {}).get("count", 0)
    events.update(env.model.events)
    if group in counts.went_off:
        flushed = f"OFF {counts.went_off[group] - down_requested} cycles after OFF_REQ"
    else:
        flushed = "not OFF before the reset"
    env.log.info(f"seed {seed}: {issued} requests ({', '.join(f'{k} {v}' for k, v in source.counts.items())}), "
                 f"{env.scoreboard.checked_responses} responses checked; SF allocations {events['SF_ALLOC']}, "
                 f"back-invalidations {events['SF_BACK_INV']}, SLC evictions {events['SLC_EVICT']}; "
                 f"{counts.raced_snoops} snoops met a request of their cluster; up to {counts.most_open_writes} "
                 f"memory writes open; group {group} {flushed}, "
                 f"OFF {went_off} cycles after the drain before its power-up and open {power_up_cycles} cycles "
                 f"after OFF_REQ cleared; group {plan['withdraw_group']} withdrawn while "
                 f"{withdrawn_while}; oldest wait {watch.oldest} cycles")
    expect(errors[ERRK_UNMAPPED] == unmapped_model, f"ERR_COUNT of unmapped addresses is "
           f"{errors[ERRK_UNMAPPED]}, the model reported {unmapped_model}")
    expect(errors[ERRK_MEM_ERR] == memory_errors_seen, f"ERR_COUNT of memory errors is {errors[ERRK_MEM_ERR]}, "
           f"the memory nodes answered {memory_errors_seen} writes with an error")
    expect(all(source.counts.values()), f"a request kind was never sent: {source.counts}")

    # The stimulus reached what it was built for
    expect(events["SF_BACK_INV"] * 2 > events["SF_ALLOC"], f"only {events['SF_BACK_INV']} of "
           f"{events['SF_ALLOC']} SF allocations evicted, so the snoop filter did not overflow")
    expect(counts.most_open_writes <= WRITE_BACK_QUEUE, f"{counts.most_open_writes} memory writes were open at "
           f"once, more than the {WRITE_BACK_QUEUE} entries of the write-back queue")
    expect(counts.most_open_writes >= WRITE_BACK_QUEUE - 1, f"at most {counts.most_open_writes} memory writes "
           f"were open at once, so the write-back queue never filled")
    expect(counts.raced_snoops > 0, "no snoop met a request of its cluster to the same line")


@cocotb.test()
async def small_mix_at_seed(dut):
    """Every request kind at the simulator's seed, with a power-down, a withdrawn power-down and a reset."""
    await small_mix(dut, 3000)
