"""Every request kind at random on fixed seeds, with backpressure, errors and a reset in mid-traffic."""

import cocotb
from cocotb.triggers import RisingEdge

import hnf_common
from hnf_common import ST_I, ST_SC, ST_UC, ST_UD, expect, finish, start
from hnf_atomics import operand_enables
from hnf_model import ERR_DERR, ERR_NDERR, ERRK_MEM_ERR, ERRK_UNMAPPED, Region

# Relative weights of the requests; the local actions of the clusters (a store, a silent drop) come on top
WEIGHTS = {
    "ReadShared": 14, "ReadClean": 5, "ReadOnce": 5, "ReadNoSnp": 3, "ReadUnique": 7,
    "CleanUnique": 6, "MakeUnique": 4, "Evict": 4,
    "WriteBackFull": 9, "WriteBackPtl": 3, "WriteCleanFull": 4, "WriteEvictFull": 5,
    "WriteUniqueFull": 6, "WriteUniquePtl": 6, "WriteNoSnpFull": 3, "WriteNoSnpPtl": 3,
    "CleanShared": 3, "CleanInvalid": 3, "MakeInvalid": 2,
}
# Every request kind, for the seeds that cover them all
ALL_WEIGHTS = dict(WEIGHTS, AtomicStore=2, AtomicLoad=2, AtomicSwap=1, AtomicCompare=1, WriteUniqueFullStash=2,
                   WriteUniquePtlStash=1)
ATOMICS = ("AtomicStore", "AtomicLoad", "AtomicSwap", "AtomicCompare")
IO = range(32, 36)
HELD_STATES = {"CleanUnique": (ST_SC,), "Evict": (ST_SC, ST_UC), "WriteBackFull": (ST_UC, ST_UD),
               "WriteBackPtl": (ST_UD,), "WriteCleanFull": (ST_UD,), "WriteEvictFull": (ST_UC,)}
# Lines at and above this address match no region
UNMAPPED_BASE = 0x40_0000_0000
REGIONS = [Region(0, UNMAPPED_BASE - 0x1000, first_node=0, node_cnt_log2=3, granule_log2=0),
           Region(0x80_0000_0000, (1 << 48) - 0x1000, first_node=4, node_cnt_log2=2, granule_log2=2)]


class MixSource:
    def __init__(self, env, unmapped=0.0, poison=0.0, cancel=0.2, weights=WEIGHTS, exclusive=0.0):
        self.env = env
        self.rng = env.rng
        self.names = list(weights)
        self.weights = [weights[name] for name in self.names]
        self.unmapped = unmapped
        self.poison = poison
        self.cancel = cancel
        self.exclusive = exclusive
        self.counts = {name: 0 for name in weights}
        geo = env.model.geo
        rng = self.rng
        # Two SLC sets with more lines than ways, so that copy-backs evict, and lines spread elsewhere
        self.pool = []
        for _ in range(2):
            slc_set = rng.randrange(geo.slc_sets)
            self.pool += [geo.slc_line(slc_set, 0x100 + rng.getrandbits(12)) << 6 for _ in range(24)]
        self.pool += [rng.getrandbits(30) << 6 for _ in range(48)]
        self.pool += [(0x80_0000_0000 >> 6 | rng.getrandbits(20)) << 6 for _ in range(8)]
        self.holes = [(UNMAPPED_BASE >> 6 | rng.getrandbits(20)) << 6 for _ in range(4)]

    def line(self):
        if self.unmapped and self.rng.random() < self.unmapped:
            return self.rng.choice(self.holes)
        return self.rng.choice(self.pool)

    def issue(self):
        """One request, or a local action of a cluster; returns the request or None."""
        rng = self.rng
        env = self.env
        cluster = env.requesters[rng.randrange(32)]
        addr = self.line()
        line = addr >> 6
        if any(txn.line == line for txn in cluster.outstanding.values()):
            return None
        state = cluster.state(line)
        roll = rng.random()
        if roll < 0.05:
            cluster.store(line, rng.getrandbits(512))
            return None
        if roll < 0.08:
            cluster.drop_clean(line)
            return None
        name = rng.choices(self.names, self.weights)[0]

        # Copy-backs, Evict and CleanUnique go to a line that some cluster holds in a state that allows them
        if name in HELD_STATES:
            held = [(agent, line) for agent in env.requesters.values() if agent.cache
                    for line, (held_state, _) in sorted(agent.lines.items()) if held_state in HELD_STATES[name]
                    and not any(txn.line == line for txn in agent.outstanding.values())]
            if held:
                cluster, line = rng.choice(held)
                addr = line << 6
                state = cluster.state(line)
        txn = self._issue(name, cluster, state, addr)
        if txn is not None:
            self.counts[name] += 1
        return txn

    def _issue(self, name, cluster, state, addr):
        rng = self.rng
        env = self.env
        io = env.requesters[rng.choice(IO)]
        io_free = not any(txn.line == addr >> 6 for txn in io.outstanding.values())
        offset = rng.randrange(64)
        qos = rng.randrange(16)
        if name in ("ReadShared", "ReadClean", "ReadUnique"):
            excl = 1 if name != "ReadUnique" and self.exclusive and rng.random() < self.exclusive else 0
            return cluster.read(name, addr | offset, qos=qos, excl=excl) if state == ST_I else None
        if name in ("ReadOnce", "ReadNoSnp"):
            return io.read(name, addr | offset, qos=qos) if io_free else None
        wanted = dict(HELD_STATES, MakeUnique=(ST_I, ST_SC))
        if name in wanted:
            if state not in wanted[name]:
                return None
            data = rng.getrandbits(512) if name == "MakeUnique" else None
            enables = rng.getrandbits(64) | 1 if name == "WriteBackPtl" else (1 << 64) - 1
            return cluster.request(name, addr, qos=qos, data=data, be=enables)
        if not io_free:
            return None
        if name in ATOMICS:
            return self._atomic(io, name, addr, qos)
        if name.startswith("Write"):
            partial = name.endswith("Ptl")
            enables = rng.getrandbits(64) | 1 if partial else (1 << 64) - 1
            cancel = partial and rng.random() < self.cancel
            poison = rng.getrandbits(8) if not partial and rng.random() < self.poison else 0
            stash = rng.randrange(32) if name.endswith("Stash") else None
            return io.request(name, addr, qos=qos, data=rng.getrandbits(512), be=enables, cancel=cancel,
                              poison=poison, stash_nid=stash)
        return io.request(name, addr, qos=qos)

    def _atomic(self, io, name, addr, qos):
        rng = self.rng
        size = rng.randrange(1, 6) if name == "AtomicCompare" else rng.randrange(4)
        step = 1 << (size - 1 if name == "AtomicCompare" else size)
        addr |= rng.randrange(0, 64, step)
        operation = rng.randrange(8) if name in ("AtomicStore", "AtomicLoad") else 0
        enables = operand_enables(name, size, addr)
        data = 0
        for byte in range(64):
            if (enables >> byte) & 1:
                data |= rng.getrandbits(8) << (8 * byte)
        return io.request(name, addr, qos=qos, data=data, be=enables, size=size, atomic_op=operation)


async def error_counts(env):
    regs = env.regs
    return {kind: await env.apb.read(regs.SHN_ERR_COUNT(kind)) for kind in (ERRK_UNMAPPED, ERRK_MEM_ERR)}


async def mix(dut, seed, requests, dmt=True, dct=True, withhold=0.0, gap=0.0, unmapped=0.0, poison=0.0,
              memory_errors=0.0, reset_at=None, check_every=0, weights=WEIGHTS, exclusive=0.0,
              error_codes=(ERR_NDERR,)):
    env = await start(dut, watchdog=1_500_000, dmt=dmt, dct=dct, regions=REGIONS)
    env.rng.seed(seed)
    env.memory_errors_before = 0
    env.set_backpressure(withhold=withhold, gap=gap)
    for node in env.memory:
        node.latency = (10, 80)
        node.write_error_rate = memory_errors
        node.write_error_codes = error_codes
    source = MixSource(env, unmapped=unmapped, poison=poison, weights=weights, exclusive=exclusive)
    issued = 0
    cap = 40
    last_progress = env.cycle
    while issued < requests:
        if sum(len(agent.outstanding) for agent in env.requesters.values()) >= cap:
            await RisingEdge(env.clock)
            expect(env.cycle - last_progress < 20_000,
                   f"no request finished for 20,000 cycles; {env.outstanding_summary()}")
            continue
        last_progress = env.cycle
        if source.issue() is not None:
            issued += 1
            if reset_at is not None and issued == reset_at:
                await node_reset(env, dmt, dct)
            if check_every and issued % check_every == 0:
                await env.drain(limit=100_000)
                mismatches = hnf_common.compare_arrays(env)
                expect(not mismatches, f"after {issued} requests: " + "; ".join(mismatches[:3]))
        await env.wait_cycles(env.rng.randrange(0, 3))

    await finish(env, limit=200_000)
    counts = await error_counts(env)
    memory_errors_seen = sum(node.write_errors for node in env.memory) - env.memory_errors_before
    unmapped_model = env.model.records.get(ERRK_UNMAPPED, {}).get("count", 0)
    env.log.info(f"seed {seed}: {issued} requests ({', '.join(f'{k} {v}' for k, v in source.counts.items())}), "
                 f"{env.scoreboard.checked_responses} responses checked, {counts[ERRK_UNMAPPED]} unmapped and "
                 f"{counts[ERRK_MEM_ERR]} memory-error reports")
    expect(counts[ERRK_UNMAPPED] == unmapped_model, f"ERR_COUNT of unmapped addresses is "
           f"{counts[ERRK_UNMAPPED]}, the model reported {unmapped_model}")
    expect(counts[ERRK_MEM_ERR] == memory_errors_seen, f"ERR_COUNT of memory errors is {counts[ERRK_MEM_ERR]}, "
           f"the memory nodes answered {memory_errors_seen} writes with an error")
    expect(all(count for count in source.counts.values()), f"a request kind was never sent: {source.counts}")


async def node_reset(env, dmt, dct):
    """Reset the node under traffic. Memory keeps what reached it, and which in-flight writes did is a
    matter of timing, so the model takes memory as the memory nodes hold it."""
    await env.reset(cycles=5)
    await env.wait_link_up()
    await env.configure(dmt=dmt, dct=dct, regions=REGIONS)
    env.model.memory = dict(env.store.lines)
    env.memory_errors_before = sum(node.write_errors for node in env.memory)


@cocotb.test()
async def seed_11_backpressure(dut):
    await mix(dut, 11, 1200, withhold=0.3, gap=0.2, check_every=150)


@cocotb.test()
async def seed_12_no_dmt_no_dct_errors(dut):
    await mix(dut, 12, 1200, dmt=False, dct=False, withhold=0.2, gap=0.1, unmapped=0.03, poison=0.1,
              memory_errors=0.05)


@cocotb.test()
async def seed_13_reset_in_mid_traffic(dut):
    await mix(dut, 13, 1200, withhold=0.2, gap=0.2, unmapped=0.02, poison=0.05, memory_errors=0.03,
              reset_at=500)


# Every request kind, with backpressure on every channel, memory write errors of both kinds, unmapped
# lines, poison, exclusive reads and a node reset in mid-traffic
def every_kind(seed, dmt, dct, withhold, gap, reset_at):
    async def run(dut):
        await mix(dut, seed, 1500, dmt=dmt, dct=dct, withhold=withhold, gap=gap, unmapped=0.02, poison=0.05,
                  memory_errors=0.04, reset_at=reset_at, weights=ALL_WEIGHTS, exclusive=0.1,
                  error_codes=(ERR_DERR, ERR_NDERR))

    run.__doc__ = (f"Seed {seed}: every request kind, DMT {'on' if dmt else 'off'}, DCT {'on' if dct else 'off'}, "
                   f"credits withheld {withhold}, reset after {reset_at} requests")
    return run


for _seed, _dmt, _dct, _withhold, _gap, _reset_at in (
        (21, True, True, 0.3, 0.2, 700), (22, False, False, 0.2, 0.1, 400), (23, True, False, 0.5, 0.3, 900),
        (24, False, True, 0.3, 0.2, 600), (25, True, True, 0.7, 0.5, 300), (26, False, False, 0.4, 0.2, 1100)):
    _name = f"seed_{_seed}_every_kind_reset"
    globals()[_name] = cocotb.test(name=_name)(every_kind(_seed, _dmt, _dct, _withhold, _gap, _reset_at))
