"""POC queue: read flows end to end, same-line chains, replays and protocol errors."""

import cocotb

from poc_env import EV, P, PocEnv, Request, resp

ST_I, ST_SC, ST_UC, ST_UD = 0, 1, 2, 3
LINE = 0x12_3456_789A


def hit_plan(request, word):
    return dict(slc_set=0x155, slc_way=7, slc_lock=1, sf_set=0x2AA, sf_way=3, sf_lock=1,
                slc_hit=1, dsrc=P["DSRC_SLC"], grant=resp(ST_SC))


def dmt_plan(request, word):
    return dict(sf_set=0x101, sf_way=9, sf_lock=1, dsrc=P["DSRC_MEM_DMT"], grant=resp(ST_UC))


def node_plan(request, word):
    return dict(sf_set=0x101, sf_way=2, sf_lock=1, dsrc=P["DSRC_MEM_NODE"], grant=resp(ST_UC))


def only(items, what):
    assert len(items) == 1, f"expected one {what}, saw {len(items)}: {items}"
    return items[0]


def check_read_done(env, request, source):
    """One CompData, from the named source, and retirement only after the CompAck."""
    assert [how for _, how in request.data_sent] == [source], request.data_sent
    ack_cycle = request.data_sent[0][0] + 3
    assert request.retired_at is not None, f"tracker {request.trk} never retired"
    assert request.retired_at > ack_cycle, (
        f"tracker {request.trk} retired at {request.retired_at}, CompAck at {ack_cycle}")


@cocotb.test()
async def read_shared_slc_hit(dut):
    """ReadShared hit: first pass, DA_READ_OUT of the hit way with the CompData header, CompAck."""
    env = PocEnv(dut, hit_plan)
    await env.start()
    request = env.add(Request(trk=11, line=LINE, src_id=4, txn_id=0x5C, qos=9))
    await env.run_until_idle()

    _, info = only(env.events_of("pass", 11), "pass")
    word = info["word"]
    assert info["kind"] == P["PASS_FIRST"]
    assert word["line"] == LINE and word["src_id"] == 4 and word["cls"] == P["CLS_READ"]
    assert word["opcode"] == P["REQ_READ_SHARED"] and word["has_lb"] == 0

    _, info = only(env.events_of("da", 11), "data-array command")
    cmd = info["cmd"]
    assert cmd["op"] == P["DA_READ_OUT"]
    assert (cmd["set"], cmd["way"]) == (0x155, 7)
    assert (cmd["tgt_id"], cmd["txn_id"], cmd["qos"]) == (4, 0x5C, 9)
    assert cmd["resp"] == resp(ST_SC) and cmd["resp_err"] == P["ERR_OK"]

    assert not env.events_of("mem") and not env.events_of("snp") and not env.events_of("rsp")
    assert not env.events_of("lb_alloc"), "a hit needs no line buffer"
    lock = env.locks_seen[11]
    assert (lock["slc_set"], lock["slc_way"], lock["sf_set"], lock["sf_way"]) == (0x155, 7, 0x2AA, 3)
    check_read_done(env, request, "slc")
    env.check_clean()


@cocotb.test()
async def read_shared_miss_dmt(dut):
    """ReadShared miss with DMT: MEM_READ_DMT carrying the requester's ID and txn_id, CompAck."""
    env = PocEnv(dut, dmt_plan)
    await env.start()
    request = env.add(Request(trk=0, line=LINE + 1, src_id=17, txn_id=0x80, qos=2, part_id=5))
    await env.run_until_idle()

    _, info = only(env.events_of("mem", 0), "memory command")
    cmd = info["cmd"]
    assert cmd["kind"] == P["MEM_READ_DMT"]
    assert cmd["line"] == LINE + 1
    assert (cmd["return_nid"], cmd["return_txn_id"], cmd["qos"], cmd["part_id"]) == (17, 0x80, 2, 5)
    assert cmd["exclusive_ok"] == 0 and cmd["grant"] == resp(ST_UC)
    assert not env.events_of("da") and not env.events_of("rsp") and not env.events_of("lb_alloc")
    lock = env.locks_seen[0]
    assert lock["slc_valid"] == 0 and (lock["sf_set"], lock["sf_way"]) == (0x101, 9)
    check_read_done(env, request, "dmt")
    env.check_clean()


@cocotb.test()
async def exclusive_read_carries_exok(dut):
    """Exclusive ReadClean: EXOK from the pass goes into the CompData header and the DMT command."""

    def plan(request, word):
        source = P["DSRC_SLC"] if request.trk == 1 else P["DSRC_MEM_DMT"]
        return dict(slc_set=3, slc_way=1, slc_lock=1, dsrc=source, grant=resp(ST_SC),
                    resp_err=P["ERR_EXOK"])

    env = PocEnv(dut, plan)
    await env.start()
    first = env.add(Request(trk=1, line=LINE, opcode=P["REQ_READ_CLEAN"], excl=1))
    second = env.add(Request(trk=2, line=LINE + 64, opcode=P["REQ_READ_CLEAN"], excl=1))
    await env.run_until_idle()
    _, info = only(env.events_of("pass", 1), "pass")
    assert info["word"]["excl"] == 1
    _, info = only(env.events_of("da", 1), "data-array command")
    assert info["cmd"]["resp_err"] == P["ERR_EXOK"]
    _, info = only(env.events_of("mem", 2), "memory command")
    assert info["cmd"]["exclusive_ok"] == 1
    check_read_done(env, first, "slc")
    check_read_done(env, second, "dmt")
    env.check_clean()


@cocotb.test()
async def read_miss_to_node(dut):
    """DMT off: line buffer, MEM_READ_NODE into it, CompData from it, CompAck, buffer freed."""
    env = PocEnv(dut, node_plan)
    await env.start()
    request = env.add(Request(trk=40, line=LINE + 2, src_id=33, txn_id=7))
    await env.run_until_idle()

    lb_cycle, lb = only(env.events_of("lb_alloc"), "line-buffer allocation")
    mem_cycle, info = only(env.events_of("mem", 40), "memory command")
    assert info["cmd"]["kind"] == P["MEM_READ_NODE"] and info["cmd"]["lb"] == lb["lb"]
    assert mem_cycle >= lb_cycle
    rsp_cycle, info = only(env.events_of("rsp", 40), "response command")
    cmd = info["cmd"]
    assert cmd["kind"] == P["RC_COMP_DATA_LB"] and cmd["lb"] == lb["lb"]
    assert (cmd["tgt_id"], cmd["txn_id"], cmd["resp"]) == (33, 7, resp(ST_UC))
    assert rsp_cycle > mem_cycle + 6, "CompData left before the memory data was in the buffer"
    free_cycle, info = only(env.events_of("lb_free"), "line-buffer free")
    assert info["lb"] == lb["lb"] and free_cycle > rsp_cycle + 2
    check_read_done(env, request, "lb")
    env.check_clean()


@cocotb.test()
async def read_unmapped_dmt(dut):
    """Unmapped address by DMT: mem done NDERR, RC_COMP_DATA_ERR with NDERR, CompAck still taken."""
    env = PocEnv(dut, dmt_plan, mem_err=lambda request, cmd: P["ERR_NDERR"])
    await env.start()
    request = env.add(Request(trk=5, line=LINE + 3))
    await env.run_until_idle()
    _, info = only(env.events_of("rsp", 5), "response command")
    assert info["cmd"]["kind"] == P["RC_COMP_DATA_ERR"]
    assert info["cmd"]["resp_err"] == P["ERR_NDERR"]
    assert not env.events_of("lb_alloc")
    check_read_done(env, request, "err")
    env.check_clean()


@cocotb.test()
async def read_unmapped_node(dut):
    """Unmapped address through the node: RC_COMP_DATA_ERR with NDERR, the buffer still freed."""
    env = PocEnv(dut, node_plan, mem_err=lambda request, cmd: P["ERR_NDERR"])
    await env.start()
    request = env.add(Request(trk=6, line=LINE + 4))
    await env.run_until_idle()
    _, info = only(env.events_of("rsp", 6), "response command")
    assert info["cmd"]["kind"] == P["RC_COMP_DATA_ERR"]
    assert info["cmd"]["resp_err"] == P["ERR_NDERR"]
    only(env.events_of("lb_free"), "line-buffer free")
    check_read_done(env, request, "err")
    env.check_clean()


@cocotb.test()
async def read_memory_error_node(dut):
    """Memory returned an error into the line buffer: CompData from the buffer with DERR."""
    env = PocEnv(dut, node_plan, mem_err=lambda request, cmd: P["ERR_DERR"])
    await env.start()
    request = env.add(Request(trk=7, line=LINE + 5))
    await env.run_until_idle()
    _, info = only(env.events_of("rsp", 7), "response command")
    assert info["cmd"]["kind"] == P["RC_COMP_DATA_LB"]
    assert info["cmd"]["resp_err"] == P["ERR_DERR"]
    check_read_done(env, request, "lb")
    env.check_clean()


def owner_plan(fwd, fallback, complete=None):
    """A unique owner in cluster 6; the completing pass, if any, returns `complete`."""

    def plan(request, word):
        if word["kind"] == P["PASS_COMPLETE"]:
            return complete
        op = P["SNP_SHARED_FWD"] if fwd else P["SNP_SHARED"]
        return dict(sf_set=0x44, sf_way=5, sf_lock=1, snp_valid=1, snp_op=op, snp_targets=1 << 6,
                    snp_fwd=int(fwd), dsrc=P["DSRC_SNOOP"], dsrc_fallback=fallback,
                    slc_set=0x20, slc_way=4, grant=resp(ST_SC))

    return plan


def check_snoop(env, trk, request, op):
    lb_cycle, lb = only(env.events_of("lb_alloc"), "line-buffer allocation")
    snp_cycle, info = only(env.events_of("snp", trk), "snoop command")
    cmd = info["cmd"]
    assert snp_cycle >= lb_cycle and cmd["lb"] == lb["lb"]
    assert cmd["op"] == op and cmd["targets"] == 1 << 6 and cmd["line"] == request.line
    assert cmd["qos"] == request.qos
    if op == P["SNP_SHARED_FWD"]:
        assert (cmd["fwd_nid"], cmd["fwd_txn_id"]) == (request.src_id, request.txn_id)
    return lb["lb"], snp_cycle


@cocotb.test()
async def dct_owner_clean(dut):
    """DCT: lb, SnpSharedFwd to the owner only, SnpRespFwded; the node sends no data, buffer freed."""
    env = PocEnv(dut, owner_plan(True, P["DSRC_SLC"]), snoop_reply=lambda r, c: dict(fwded=1))
    await env.start()
    request = env.add(Request(trk=12, line=LINE, src_id=2, txn_id=0x33))
    await env.run_until_idle()
    lb, _ = check_snoop(env, 12, request, P["SNP_SHARED_FWD"])
    assert not env.events_of("da") and not env.events_of("mem") and not env.events_of("rsp")
    _, info = only(env.events_of("lb_free"), "line-buffer free")
    assert info["lb"] == lb
    only(env.events_of("pass", 12), "pass")
    check_read_done(env, request, "dct")
    env.check_clean()


@cocotb.test()
async def dct_owner_dirty_swap(dut):
    """DCT with SnpRespDataFwded pass_dirty: completing pass, DA_SWAP_LB, then MEM_WRITE of the victim."""
    complete = dict(slc_set=0x31, slc_way=12, slc_lock=1, fill=1, evict_dirty=1, wbq_idx=5)
    env = PocEnv(dut, owner_plan(True, P["DSRC_SLC"], complete),
                 snoop_reply=lambda r, c: dict(fwded=1, data_rcvd=1, data_dirty=1))
    await env.start()
    request = env.add(Request(trk=13, line=LINE))
    await env.run_until_idle()
    lb, snp_cycle = check_snoop(env, 13, request, P["SNP_SHARED_FWD"])
    passes = env.events_of("pass", 13)
    assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_COMPLETE"]]
    word = passes[1][1]["word"]
    assert (word["has_lb"], word["lb"], word["data_in_lb"], word["data_dirty"]) == (1, lb, 1, 1)
    da_cycle, info = only(env.events_of("da", 13), "data-array command")
    assert info["cmd"]["op"] == P["DA_SWAP_LB"] and info["cmd"]["lb"] == lb
    assert (info["cmd"]["set"], info["cmd"]["way"]) == (0x31, 12)
    mem_cycle, info = only(env.events_of("mem", 13), "memory command")
    assert info["cmd"]["kind"] == P["MEM_WRITE"] and info["cmd"]["wbq_idx"] == 5
    assert info["cmd"]["lb"] == lb and mem_cycle > da_cycle + 1
    assert not env.events_of("lb_free"), "the write-back queue frees the buffer, not the tracker"
    check_read_done(env, request, "dct")
    env.check_clean()


@cocotb.test()
async def dct_owner_gone_fallback(dut):
    """DCT, owner answers SnpResp I without forwarding: data from the fallback (SLC, then DMT)."""
    for trk, fallback, source in ((14, P["DSRC_SLC"], "slc"), (15, P["DSRC_MEM_DMT"], "dmt")):
        env = PocEnv(dut, owner_plan(True, fallback), snoop_reply=lambda r, c: dict())
        if trk == 14:
            await env.start()
        request = env.add(Request(trk=trk, line=LINE + trk))
        await env.run_until_idle()
        _, snp_cycle = check_snoop(env, trk, request, P["SNP_SHARED_FWD"])
        if source == "slc":
            _, info = only(env.events_of("da", trk), "data-array command")
            assert info["cmd"]["op"] == P["DA_READ_OUT"]
            assert (info["cmd"]["set"], info["cmd"]["way"]) == (0x20, 4)
        else:
            _, info = only(env.events_of("mem", trk), "memory command")
            assert info["cmd"]["kind"] == P["MEM_READ_DMT"]
        assert request.data_sent[0][0] > snp_cycle
        only(env.events_of("lb_free"), "line-buffer free")
        check_read_done(env, request, source)
        env.check_clean()


@cocotb.test()
async def snoop_no_dct_clean_data(dut):
    """SnpShared, SnpRespData clean: CompData from the line buffer, then the buffer is freed."""
    env = PocEnv(dut, owner_plan(False, P["DSRC_MEM_DMT"]),
                 snoop_reply=lambda r, c: dict(data_rcvd=1))
    await env.start()
    request = env.add(Request(trk=16, line=LINE, src_id=40, txn_id=0x99))
    await env.run_until_idle()
    lb, snp_cycle = check_snoop(env, 16, request, P["SNP_SHARED"])
    rsp_cycle, info = only(env.events_of("rsp", 16), "response command")
    cmd = info["cmd"]
    assert cmd["kind"] == P["RC_COMP_DATA_LB"] and cmd["lb"] == lb and rsp_cycle > snp_cycle
    assert (cmd["tgt_id"], cmd["txn_id"], cmd["resp"]) == (40, 0x99, resp(ST_SC))
    free_cycle, _ = only(env.events_of("lb_free"), "line-buffer free")
    assert free_cycle > rsp_cycle
    assert len(env.events_of("pass", 16)) == 1
    check_read_done(env, request, "lb")
    env.check_clean()


@cocotb.test()
async def snoop_no_dct_dirty_data(dut):
    """SnpShared, SnpRespData pass_dirty: CompData from the buffer first, then the completing pass fills."""
    complete = dict(slc_set=0x77, slc_way=2, slc_lock=1, fill=1)
    env = PocEnv(dut, owner_plan(False, P["DSRC_MEM_DMT"], complete),
                 snoop_reply=lambda r, c: dict(data_rcvd=1, data_dirty=1))
    await env.start()
    request = env.add(Request(trk=17, line=LINE))
    await env.run_until_idle()
    lb, _ = check_snoop(env, 17, request, P["SNP_SHARED"])
    rsp_cycle, _ = only(env.events_of("rsp", 17), "response command")
    passes = env.events_of("pass", 17)
    assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_COMPLETE"]]
    assert passes[1][0] > rsp_cycle + 2, "the fill must not overtake the CompData read of the buffer"
    assert passes[1][1]["word"]["data_dirty"] == 1
    da_cycle, info = only(env.events_of("da", 17), "data-array command")
    assert info["cmd"]["op"] == P["DA_WRITE_LB"] and info["cmd"]["lb"] == lb
    free_cycle, _ = only(env.events_of("lb_free"), "line-buffer free")
    assert free_cycle > da_cycle + 2
    assert not env.events_of("mem")
    check_read_done(env, request, "lb")
    env.check_clean()


@cocotb.test()
async def snoop_no_dct_no_data(dut):
    """SnpShared answered SnpResp I: fallback DMT, buffer freed."""
    env = PocEnv(dut, owner_plan(False, P["DSRC_MEM_DMT"]), snoop_reply=lambda r, c: dict())
    await env.start()
    request = env.add(Request(trk=18, line=LINE))
    await env.run_until_idle()
    check_snoop(env, 18, request, P["SNP_SHARED"])
    _, info = only(env.events_of("mem", 18), "memory command")
    assert info["cmd"]["kind"] == P["MEM_READ_DMT"]
    only(env.events_of("lb_free"), "line-buffer free")
    check_read_done(env, request, "dmt")
    env.check_clean()


@cocotb.test()
async def instruction_fill_with_dirty_victim(dut):
    """Instruction fill: memory to the buffer, CompData from it, then swap into the SLC and write back."""

    def plan(request, word):
        return dict(slc_set=0x10, slc_way=15, slc_lock=1, sf_set=1, sf_way=1, sf_lock=1,
                    dsrc=P["DSRC_MEM_NODE"], grant=resp(ST_SC), fill=1, evict_dirty=1, wbq_idx=3)

    env = PocEnv(dut, plan)
    await env.start()
    request = env.add(Request(trk=19, line=LINE, instr=1))
    await env.run_until_idle()
    _, lb = only(env.events_of("lb_alloc"), "line-buffer allocation")
    rsp_cycle, info = only(env.events_of("rsp", 19), "response command")
    assert info["cmd"]["kind"] == P["RC_COMP_DATA_LB"]
    da_cycle, info = only(env.events_of("da", 19), "data-array command")
    assert info["cmd"]["op"] == P["DA_SWAP_LB"] and da_cycle > rsp_cycle + 1
    assert (info["cmd"]["set"], info["cmd"]["way"], info["cmd"]["lb"]) == (0x10, 15, lb["lb"])
    mem = env.events_of("mem", 19)
    assert [i["cmd"]["kind"] for _, i in mem] == [P["MEM_READ_NODE"], P["MEM_WRITE"]]
    assert mem[1][1]["cmd"]["wbq_idx"] == 3 and mem[1][0] > da_cycle + 1
    assert not env.events_of("lb_free")
    check_read_done(env, request, "lb")
    env.check_clean()


@cocotb.test()
async def back_invalidation(dut):
    """Back-invalidation: no first pass; lb, SnpCleanInvalid to the presence vector; dirty data
    takes a completing pass and a MEM_WRITE; clean answers free the buffer."""
    presence = 0x8000_0A01

    def plan(request, word):
        assert word["kind"] == P["PASS_COMPLETE"], "a back-invalidation asks only to complete"
        assert word["cls"] == P["CLS_BACK_INV"]
        return dict(mem_write=1, wbq_idx=9)

    def reply(request, cmd):
        return dict(data_rcvd=1, data_dirty=1) if request.trk == 61 else dict()

    env = PocEnv(dut, plan, snoop_reply=reply)
    await env.start()
    dirty = env.add(Request(trk=61, line=LINE, kind=P["TRK_BACK_INV"], presence=presence, qos=15))
    clean = env.add(Request(trk=8, line=LINE + 1, kind=P["TRK_BACK_INV"], presence=0x4, qos=15))
    await env.run_until_idle()
    for request in (dirty, clean):
        _, info = only(env.events_of("snp", request.trk), "snoop command")
        assert info["cmd"]["op"] == P["SNP_CLEAN_INVALID"]
        assert info["cmd"]["targets"] == request.presence and info["cmd"]["qos"] == 15
        assert request.data_sent == [] and request.retired_at is not None
    passes = env.events_of("pass", 61)
    assert [i["kind"] for _, i in passes] == [P["PASS_COMPLETE"]]
    assert passes[0][1]["word"]["data_dirty"] == 1 and passes[0][1]["word"]["data_in_lb"] == 1
    _, info = only(env.events_of("mem", 61), "memory command")
    assert info["cmd"]["kind"] == P["MEM_WRITE"] and info["cmd"]["wbq_idx"] == 9
    assert not env.events_of("pass", 8) and not env.events_of("mem", 8)
    assert len(env.events_of("lb_free")) == 1
    env.check_clean()


@cocotb.test()
async def copy_back_flows(dut):
    """The line buffer comes before the deciding pass. WriteBackFull with UD data: CompDBIDResp,
    then the data goes into the way the pass kept, with no second pass. WriteCleanFull whose data
    comes in state I: the dirty victim of the allocated way still goes to memory, and a completing
    pass undoes the allocation. Evict: Comp. None expects CompAck."""

    def plan(request, word):
        if word["kind"] == P["PASS_COMPLETE"]:
            return dict()
        if request.trk == 60:
            return dict(slc_set=0x66, slc_way=6, slc_lock=1, slc_hit=1, fill=1,
                        sf_set=0x12, sf_way=2, sf_lock=1)
        if request.trk == 61:
            return dict(slc_set=0x44, slc_way=3, slc_lock=1, fill=1, evict_dirty=1, wbq_idx=5)
        return dict(sf_set=0x12, sf_way=2, sf_lock=1)

    env = PocEnv(dut, plan)
    await env.start()
    dirty = env.add(Request(trk=60, line=LINE, opcode=P["REQ_WRITE_BACK_FULL"], txn_id=0x70))
    lost = env.add(Request(trk=61, line=LINE + 1, opcode=P["REQ_WRITE_CLEAN_FULL"]))
    lost.wdata_resp = resp(ST_I)
    evict = env.add(Request(trk=62, line=LINE + 2, opcode=P["REQ_EVICT"]))
    await env.run_until_idle()

    for request in (dirty, lost):
        lb_cycle, _ = env.events_of("lb_alloc")[[60, 61].index(request.trk)]
        rsp_cycle, info = only(env.events_of("rsp", request.trk), "response command")
        cmd = info["cmd"]
        assert cmd["kind"] == P["RC_COMP_DBID"] and cmd["resp_err"] == P["ERR_OK"]
        assert (cmd["tgt_id"], cmd["txn_id"]) == (request.src_id, request.txn_id)
        passes = env.events_of("pass", request.trk)
        assert passes[0][1]["word"]["has_lb"] == 1, "deciding pass without a line buffer"
        assert passes[0][0] > lb_cycle
    assert [i["kind"] for _, i in env.events_of("pass", 60)] == [P["PASS_FIRST"]]
    _, info = only(env.events_of("da", 60), "data-array command")
    assert info["cmd"]["op"] == P["DA_WRITE_LB"] and (info["cmd"]["set"], info["cmd"]["way"]) == (0x66, 6)
    assert not env.events_of("mem", 60)

    passes = env.events_of("pass", 61)
    assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_COMPLETE"]]
    word = passes[1][1]["word"]
    assert (word["data_in_lb"], word["prior_hit"], word["prior_dirty"]) == (0, 0, 0)
    da_cycle, info = only(env.events_of("da", 61), "data-array command")
    assert info["cmd"]["op"] == P["DA_READ_LB"] and (info["cmd"]["set"], info["cmd"]["way"]) == (0x44, 3)
    mem_cycle, info = only(env.events_of("mem", 61), "memory command")
    assert info["cmd"]["kind"] == P["MEM_WRITE"] and info["cmd"]["wbq_idx"] == 5
    assert mem_cycle > da_cycle, "victim written before it was read out"

    _, info = only(env.events_of("rsp", 62), "response command")
    assert info["cmd"]["kind"] == P["RC_COMP"]
    assert not env.events_of("lb_alloc", 62)
    for request in (dirty, lost, evict):
        assert request.retired_at is not None
    env.check_clean()


@cocotb.test()
async def completing_pass_asked_by_the_pipeline(dut):
    """With complete_pass set, the tracker asks for a completing pass after its snoops, also when
    the owner sent no data (then with data_in_lb clear) and after a forwarded clean answer."""

    def plan(request, word):
        if word["kind"] == P["PASS_COMPLETE"]:
            return dict()
        fwd = request.trk == 21
        return dict(snp_valid=1, snp_op=P["SNP_SHARED_FWD" if fwd else "SNP_SHARED"],
                    snp_targets=1 << 6, snp_fwd=int(fwd), dsrc=P["DSRC_SNOOP"],
                    dsrc_fallback=P["DSRC_MEM_DMT"], grant=resp(ST_SC), complete_pass=1)

    def reply(request, cmd):
        return dict(fwded=1) if request.trk == 21 else dict()

    env = PocEnv(dut, plan, snoop_reply=reply)
    await env.start()
    none = env.add(Request(trk=20, line=LINE))
    fwd = env.add(Request(trk=21, line=LINE + 1))
    await env.run_until_idle()
    for request, source in ((none, "dmt"), (fwd, "dct")):
        passes = env.events_of("pass", request.trk)
        assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_COMPLETE"]]
        assert passes[1][1]["word"]["data_in_lb"] == 0 and passes[1][1]["word"]["data_dirty"] == 0
        check_read_done(env, request, source)
    assert len(env.events_of("lb_free")) == 2
    env.check_clean()


@cocotb.test()
async def error_data_source(dut):
    """DSRC_ERROR: two beats of error data with NDERR straight from the tracker, then CompAck."""
    env = PocEnv(dut, lambda r, w: dict(dsrc=P["DSRC_ERROR"], grant=resp(ST_SC)))
    await env.start()
    request = env.add(Request(trk=22, line=LINE))
    await env.run_until_idle()
    _, info = only(env.events_of("rsp", 22), "response command")
    assert info["cmd"]["kind"] == P["RC_COMP_DATA_ERR"] and info["cmd"]["resp_err"] == P["ERR_NDERR"]
    assert not env.events_of("mem") and not env.events_of("lb_alloc")
    check_read_done(env, request, "err")
    env.check_clean()


@cocotb.test()
async def hit_stream_throughput(dut):
    """A request a cycle, all SLC hits on distinct lines: passes and data-array commands keep up
    with the allocations, one a cycle."""
    env = PocEnv(dut, hit_plan)
    env.alloc_rate = 1.0
    await env.start()
    count = 600
    for index in range(count):
        env.add(Request(trk=None, line=LINE + 64 * index, txn_id=index & 0xFF))
    await env.run_until_idle(limit=3000)
    allocs = [c for c, _ in env.events_of("alloc")]
    passes = [c for c, _ in env.events_of("pass")]
    reads = [c for c, _ in env.events_of("da")]
    span = allocs[-1] - allocs[0] + 1
    assert len(allocs) == count and span <= count * 1.05, f"{count} allocations took {span} cycles"
    assert len(passes) == count and passes[-1] - passes[0] + 1 <= count * 1.05
    assert len(reads) == count and reads[-1] - reads[0] + 1 <= count * 1.05
    cocotb.log.info(f"{count} hits: allocations over {span} cycles, passes over "
                    f"{passes[-1] - passes[0] + 1}, data-array reads over {reads[-1] - reads[0] + 1}")
    env.check_clean()


@cocotb.test()
async def partial_write_hit_merges_old_line(dut):
    """WriteUniquePtl hitting the SLC: the line buffer comes first, DBIDResp goes with the deciding
    pass, the SLC line is read in under the write data with the buffer marked for merging, the
    merged line goes back into the way once the data is in, and Comp follows that write. With a
    snoop out, the SLC line is read only after the answer, and not at all when it brings dirty
    data. One pass each."""

    def plan(request, word):
        fields = dict(slc_set=0x31, slc_way=9, slc_lock=1, slc_hit=1, fill=1)
        if request.trk != 5:
            fields.update(snp_valid=1, snp_op=P["SNP_CLEAN_INVALID"], snp_targets=1 << 4)
        return fields

    def reply(request, cmd):
        return dict(data_rcvd=1, data_dirty=1) if request.trk == 7 else dict()

    env = PocEnv(dut, plan, snoop_reply=reply)
    await env.start()
    merges = []
    requests = [env.add(Request(trk=trk, line=LINE + trk, opcode=P["REQ_WRITE_UNIQUE_PTL"], src_id=40))
                for trk in (5, 6, 7)]
    for _ in range(400):
        await env.step()
        merges.append(int(dut.lb_fill_o.value))
    await env.run_until_idle()
    for request in requests:
        trk = request.trk
        assert [i["kind"] for _, i in env.events_of("pass", trk)] == [P["PASS_FIRST"]]
        pass_cycle = env.events_of("pass", trk)[0][0]
        rsps = [(c, i["cmd"]["kind"]) for c, i in env.events_of("rsp", trk)]
        assert [kind for _, kind in rsps] == [P["RC_DBID"], P["RC_COMP"]]
        assert rsps[0][0] < pass_cycle + 10, "DBIDResp held back"
        ops = [(c, i["cmd"]["op"], i["cmd"]["lb"]) for c, i in env.events_of("da", trk)]
        writes = [c for c, op, _ in ops if op == P["DA_WRITE_LB"]]
        reads = [(c, lb) for c, op, lb in ops if op == P["DA_READ_LB"]]
        assert len(writes) == 1 and rsps[1][0] > writes[0], "Comp before the write was placed"
        if trk == 7:
            assert not reads, "SLC line read although the snoop brought dirty data"
        else:
            cycle, lb = only(reads, "SLC line read")
            assert cycle < writes[0]
            assert any((m >> lb) & 1 for m in merges), "buffer not marked for merging"
        if trk == 6:
            snp_cycle, _ = only(env.events_of("snp", trk), "snoop")
            assert reads[0][0] > snp_cycle + 3, "SLC line read before the snoop answer"
        assert not env.events_of("mem", trk)
        assert request.retired_at is not None
    env.check_clean()


@cocotb.test()
async def clean_invalid_comp_after_memory(dut):
    """CleanInvalid dropping a dirty SLC line with no holder: the line is copied into the buffer
    and written to memory with wait_comp set, and Comp follows the done of that write, which comes
    only after memory has completed it."""

    def plan(request, word):
        return dict(slc_set=0x31, slc_way=2, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                    mem_write=1, wbq_idx=7)

    env = PocEnv(dut, plan)
    await env.start()
    request = env.add(Request(trk=6, line=LINE, opcode=P["REQ_CLEAN_INVALID"], src_id=40))
    await env.run_until_idle()
    assert [i["kind"] for _, i in env.events_of("pass", 6)] == [P["PASS_FIRST"]]
    _, info = only(env.events_of("da", 6), "data-array command")
    assert info["cmd"]["op"] == P["DA_READ_LB"]
    _, info = only(env.events_of("mem", 6), "memory command")
    assert info["cmd"]["kind"] == P["MEM_WRITE"] and info["cmd"]["wbq_idx"] == 7
    assert info["cmd"]["wait_comp"] == 1
    release_cycle, _ = only([e for e in env.events_of("wbq_release") if e[1]["lb"] == info["cmd"]["lb"]],
                            "write-back release")
    rsp_cycle, rsp = only(env.events_of("rsp", 6), "response command")
    assert rsp["cmd"]["kind"] == P["RC_COMP"] and rsp["cmd"]["resp_err"] == P["ERR_OK"]
    assert rsp_cycle > release_cycle, "Comp before memory completed the write"
    assert request.retired_at is not None
    env.check_clean()


@cocotb.test()
async def flush_tracker_writes_back_quietly(dut):
    """A flush tracker takes a line buffer, then one pass of class CLS_FLUSH, copies the dropped
    line into the buffer, hands it to the write-back queue and retires with no response."""

    def plan(request, word):
        return dict(slc_set=0x12, slc_way=13, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                    mem_write=1, wbq_idx=4)

    env = PocEnv(dut, plan)
    await env.start()
    request = env.add(Request(trk=62, line=LINE, kind=P["TRK_FLUSH"]))
    await env.run_until_idle()
    passes = env.events_of("pass", 62)
    assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"]]
    assert passes[0][1]["word"]["cls"] == P["CLS_FLUSH"] and passes[0][1]["word"]["has_lb"] == 1
    da_cycle, info = only(env.events_of("da", 62), "data-array command")
    assert info["cmd"]["op"] == P["DA_READ_LB"] and (info["cmd"]["set"], info["cmd"]["way"]) == (0x12, 13)
    mem_cycle, info = only(env.events_of("mem", 62), "memory command")
    assert info["cmd"]["kind"] == P["MEM_WRITE"] and info["cmd"]["wbq_idx"] == 4 and mem_cycle > da_cycle
    assert not env.events_of("rsp", 62) and not env.events_of("snp", 62)
    assert request.retired_at is not None and request.retired_at < mem_cycle + 10
    env.check_clean()


@cocotb.test()
async def clean_unique_dirty_slc_line(dut):
    """CleanUnique with no other holder and a dirty SLC line: Comp UC at once, then a completing
    pass with a line buffer that drops the line through memory, and CompAck is awaited."""

    def plan(request, word):
        if word["kind"] == P["PASS_COMPLETE"]:
            return dict(slc_set=0x40, slc_way=1, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                        mem_write=1, wbq_idx=2)
        return dict(slc_set=0x40, slc_way=1, slc_lock=1, slc_hit=1, slc_dirty=1,
                    grant=resp(ST_UC), complete_pass=1)

    env = PocEnv(dut, plan)
    await env.start()
    request = env.add(Request(trk=9, line=LINE, opcode=P["REQ_CLEAN_UNIQUE"]))
    # The stand-ins acknowledge data only, so the requester's CompAck is sent here
    while not env.events_of("rsp", 9):
        await env.step()
    for _ in range(20):
        await env.step()
    assert request.retired_at is None, "retired before CompAck"
    env.inject(env.cycle_no + 1, "ev0", EV.pack(trk=9, ev=P["EV_COMP_ACK"]))
    await env.run_until_idle()
    passes = env.events_of("pass", 9)
    assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_COMPLETE"]]
    assert passes[0][1]["word"]["has_lb"] == 0 and passes[1][1]["word"]["has_lb"] == 1
    _, info = only(env.events_of("rsp", 9), "response command")
    assert info["cmd"]["kind"] == P["RC_COMP"] and info["cmd"]["resp"] == resp(ST_UC)
    _, info = only(env.events_of("da", 9), "data-array command")
    assert info["cmd"]["op"] == P["DA_READ_LB"]
    _, info = only(env.events_of("mem", 9), "memory command")
    assert info["cmd"]["kind"] == P["MEM_WRITE"] and info["cmd"]["wbq_idx"] == 2
    assert request.retired_at is not None
    env.check_clean()



@cocotb.test()
async def instruction_fill_memory_error(dut):
    """Instruction fill whose memory data carries DERR or NDERR: the requester gets the data or the
    error, nothing is written into the SLC, a completing pass undoes the allocation, and the dirty
    victim still goes to memory."""

    def plan(request, word):
        if word["kind"] == P["PASS_COMPLETE"]:
            return dict(slc_set=0x10, slc_way=15, slc_lock=1, slc_hit=1)
        return dict(slc_set=0x10, slc_way=15, slc_lock=1, sf_set=1, sf_way=1, sf_lock=1,
                    dsrc=P["DSRC_MEM_NODE"], grant=resp(ST_SC), fill=1, evict_dirty=1, wbq_idx=3)

    for trk, err, kind in ((23, P["ERR_DERR"], P["RC_COMP_DATA_LB"]),
                           (24, P["ERR_NDERR"], P["RC_COMP_DATA_ERR"])):
        env = PocEnv(dut, plan, mem_err=lambda request, cmd, err=err: err)
        if trk == 23:
            await env.start()
        request = env.add(Request(trk=trk, line=LINE + trk, instr=1))
        await env.run_until_idle()
        _, info = only(env.events_of("rsp", trk), "response command")
        assert info["cmd"]["kind"] == kind and info["cmd"]["resp_err"] == err
        passes = env.events_of("pass", trk)
        assert [i["kind"] for _, i in passes] == [P["PASS_FIRST"], P["PASS_COMPLETE"]]
        word = passes[1][1]["word"]
        assert (word["data_in_lb"], word["prior_hit"]) == (0, 0)
        ops = [i["cmd"]["op"] for _, i in env.events_of("da", trk)]
        assert ops == [P["DA_READ_LB"]], "the fill data reached the SLC"
        mem = env.events_of("mem", trk)
        assert [i["cmd"]["kind"] for _, i in mem] == [P["MEM_READ_NODE"], P["MEM_WRITE"]]
        assert mem[1][1]["cmd"]["wbq_idx"] == 3
        check_read_done(env, request, "lb" if trk == 23 else "err")
        env.check_clean()
