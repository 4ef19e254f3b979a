"""Request ingress: a back-invalidation and a flush tracker of one line in consecutive cycles."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from ingress_env import N_TRK, P, IngressEnv, S

ALLOC = S["shn_trk_alloc_t"]
REQ = S["shn_req_flit_t"]
LINE_W = P["LINE_W"]
LINE = 0x2345
OTHER_LINE = 0x2346
SLC_VICTIM = 0x3FF0


class Pipe:
    """The pipeline's side of the port: one pass in P3 a cycle, searching its victim lines and
    maybe asking for a tracker. Trackers show busy from the cycle after they are allocated."""

    def __init__(self, dut):
        self.dut = dut
        self.busy = 0
        self.cycle_no = 0
        self.allocs = []

    async def start(self):
        await IngressEnv(self.dut).start()
        await ClockCycles(self.dut.clk_i, 2)

    async def cycle(self, kind=None, line=0, ask=True):
        """A pass in P3: "bi" evicts SF victim line, "flush" hands the dirty SLC line to a
        flush tracker, None searches nothing. Returns bi_avail_o."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.trk_free_i.value = ~self.busy & ((1 << N_TRK) - 1)
        vcam_valid = 0
        lines = [SLC_VICTIM, 0]
        alloc = 0
        if kind == "bi":
            vcam_valid = 0b11
            lines[1] = line
            alloc = ALLOC.pack(kind=P["TRK_BACK_INV"], cls=P["CLS_BACK_INV"],
                               req=REQ.pack(qos=15, addr=line << 6), bi_presence=0x3)
        elif kind == "flush":
            vcam_valid = 0b01
            lines[0] = line
            alloc = ALLOC.pack(kind=P["TRK_FLUSH"], cls=P["CLS_FLUSH"],
                               req=REQ.pack(qos=15, addr=line << 6))
        dut.vcam_valid_i.value = vcam_valid
        dut.vcam_line_i.value = (lines[1] << LINE_W) | lines[0]
        dut.bi_req_valid_i.value = int(kind is not None and ask)
        dut.bi_req_i.value = alloc
        await ReadOnly()

        if int(dut.alloc_valid_o.value):
            trk = int(dut.alloc_trk_o.value)
            fields = ALLOC.unpack(dut.alloc_o.value)
            assert not (self.busy >> trk) & 1, f"cycle {self.cycle_no}: busy tracker {trk} allocated"
            self.busy |= 1 << trk
            self.allocs.append((self.cycle_no, fields["kind"], REQ.unpack(fields["req"])["addr"] >> 6))
        avail = int(dut.bi_avail_o.value)
        self.cycle_no += 1
        return avail

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.cycle()


async def second_tracker_of_line(dut, first, second):
    pipe = Pipe(dut)
    await pipe.start()

    assert await pipe.cycle(first, LINE) == 1
    # The first tracker is at the allocation port now and enters the hazard CAM only at the
    # next edge, so the second pass's search cannot see it and the ingress must refuse
    refused = await pipe.cycle(second, LINE)
    assert refused == 0, f"{second} tracker of line {LINE:#x} offered while the {first} " \
        "tracker of that line is being allocated"
    await pipe.idle(3)
    kinds = {"bi": P["TRK_BACK_INV"], "flush": P["TRK_FLUSH"]}
    assert [(kind, line) for _, kind, line in pipe.allocs] == [(kinds[first], LINE)], pipe.allocs

    # A cycle later the first tracker is busy and the search finds it, so the ingress asks no more
    assert await pipe.cycle(first, LINE) == 1
    await pipe.cycle()
    assert await pipe.cycle(second, LINE) == 1


@cocotb.test()
async def flush_refused_beside_back_invalidation_of_its_line(dut):
    """A flush pass right behind the pass that evicts the same line from the snoop filter finds no
    busy tracker of the line and gets no flush tracker, so the walk comes back to the set."""
    await second_tracker_of_line(dut, "bi", "flush")


@cocotb.test()
async def back_invalidation_refused_beside_flush_of_its_line(dut):
    """The mirror case: the evicting pass right behind a flush pass of its SF victim line is
    refused a back-invalidation tracker, so it replays."""
    await second_tracker_of_line(dut, "flush", "bi")


@cocotb.test()
async def other_lines_not_held(dut):
    """A back-invalidation or flush tracker of another line is offered in the allocation cycle of
    the first and reaches the port the next cycle, so only the clashing line waits."""
    pipe = Pipe(dut)
    await pipe.start()
    sequence = [("bi", LINE), ("flush", OTHER_LINE), ("bi", LINE + 2), ("flush", LINE + 3)]
    for kind, line in sequence:
        assert await pipe.cycle(kind, line) == 1, f"{kind} of {line:#x} refused"
    await pipe.idle(2)
    assert [(cycle, line) for cycle, _, line in pipe.allocs] == \
        [(1 + index, line) for index, (_, line) in enumerate(sequence)], pipe.allocs
