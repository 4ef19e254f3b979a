"""POC queue: memory errors on an atomic's old line and on the writes of a CMO."""

import cocotb

from poc_env import N_TRK, P, PocEnv, Request, resp

ST_I = 0
LINE = 0x0A_5A5A_1234
ERR_OK, ERR_DERR, ERR_NDERR = P["ERR_OK"], P["ERR_DERR"], P["ERR_NDERR"]
ERR_NAME = {ERR_OK: "OK", ERR_DERR: "DERR", ERR_NDERR: "NDERR"}
ERR = {name: code for code, name in ERR_NAME.items()}


def only(items, what):
    assert len(items) == 1, f"expected one {what}, saw {len(items)}: {items}"
    return items[0]


async def run_without_alu(env, limit=2000):
    """Run until every tracker is free again, failing if any tracker asks the ALU."""
    for _ in range(limit):
        await env.step()
        assert not int(env.dut.atom_cmd_valid_o.value), f"cycle {env.cycle_no}: ALU command"
        idle = (not env.alloc_queue and not env.pipe and not env.snp_done and not env.mem_done
                and not env.da_done and not any(env.events)
                and all(r.retired_at is not None for r in env.requests.values()))
        if idle and int(env.dut.trk_free_o.value) == (1 << N_TRK) - 1:
            for _ in range(12):
                await env.step()
            return
    raise AssertionError(f"not idle after {limit} cycles")


def atomic_miss_plan(request, word):
    """An SLC miss with no holder: the old line comes from memory, and nothing asks for a
    completing pass, which a failed atomic must not take."""
    assert word["kind"] != P["PASS_COMPLETE"], "completing pass after a failed old-line read"
    return dict(sf_set=0x1C, sf_way=4, sf_lock=1, dsrc=P["DSRC_MEM_NODE"], grant=resp(ST_I))


async def atomic_with_read_error(dut, opcode, err):
    """One atomic whose memory read of the old line is done with `err`."""
    env = PocEnv(dut, atomic_miss_plan, mem_err=lambda request, cmd: err)
    await env.start()
    # A legal size, so that the tracker takes the operand's buffer beside the old line's
    size = 3 if opcode == P["REQ_ATOMIC_COMPARE"] else 0
    request = env.add(Request(trk=11, line=LINE, opcode=opcode, src_id=17, size=size))
    await run_without_alu(env)
    assert [i["kind"] for _, i in env.events_of("pass", 11)] == [P["PASS_FIRST"]]
    read_cycle, read = only(env.events_of("mem", 11), "memory command")
    assert read["cmd"]["kind"] == P["MEM_READ_NODE"], "the failed atomic wrote memory"
    assert not env.events_of("da", 11), "the failed atomic used the data array"
    responses = [(c, i["cmd"]) for c, i in env.events_of("rsp", 11)]
    assert len(responses) == 2, responses
    (dbid_cycle, dbid), (last_cycle, last) = responses
    # DBIDResp follows the deciding pass and does not wait for the old line, which memory
    # answers 6 cycles after the read
    assert dbid["kind"] == P["RC_DBID"] and dbid_cycle < read_cycle + 6, (dbid_cycle, read_cycle)
    assert dbid["lb"] != read["cmd"]["lb"], "the operand would land on the old line"
    assert request.retired_at is not None, "tracker never retired"
    env.check_clean()
    return read["cmd"], last


@cocotb.test()
@cocotb.parametrize(opcode=["LOAD", "SWAP", "COMPARE"], err=["DERR", "NDERR"])
async def atomic_old_line_read_error_answers_per_beat(dut, opcode, err):
    """An atomic whose old-line read has an error on some beat is not performed and writes
    nothing. CompData goes out from the buffer that memory filled, with DERR marking that each
    beat carries its own error, so a beat without one goes out with the memory data and OK."""
    read, last = await atomic_with_read_error(dut, P["REQ_ATOMIC_" + opcode], ERR[err])
    assert last["kind"] == P["RC_COMP_DATA_LB"], last
    assert last["lb"] == read["lb"], "CompData not from the old line's buffer"
    assert last["resp_err"] == ERR_DERR, ERR_NAME.get(last["resp_err"])


@cocotb.test()
@cocotb.parametrize(err=["DERR", "NDERR"])
async def atomic_store_read_error_in_comp(dut, err):
    """AtomicStore whose old-line read has an error: Comp carries the error of beat 0 if it has
    one, else that of beat 1, which is the error the read's done carries. Nothing is written and
    both line buffers come back."""
    _, last = await atomic_with_read_error(dut, P["REQ_ATOMIC_STORE"], ERR[err])
    assert last["kind"] == P["RC_COMP"], last
    assert last["resp_err"] == ERR[err], ERR_NAME.get(last["resp_err"])


def clean_shared_plan(request, word):
    """CleanShared of a dirty SLC line with a unique holder: the SLC line goes to memory first,
    and the holder's dirty data goes in the completing pass."""
    if word["kind"] == P["PASS_COMPLETE"]:
        return dict(slc_set=0x31, slc_way=2, slc_lock=1, mem_write=1, wbq_idx=8)
    return dict(slc_set=0x31, slc_way=2, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                mem_write=1, wbq_idx=7, sf_set=0x1C, sf_way=4, sf_lock=1, snp_valid=1,
                snp_op=P["SNP_CLEAN_SHARED"], snp_targets=1 << 6)


@cocotb.test()
@cocotb.parametrize(first=["OK", "DERR", "NDERR"], second=["OK", "DERR", "NDERR"])
async def clean_shared_two_write_errors(dut, first, second):
    """Memory answers the two writes of a CleanShared with `first` and `second`. Comp carries
    DERR if either write got DERR, else NDERR if either got NDERR, and follows both writes."""
    errors = (ERR[first], ERR[second])
    want = ERR_DERR if ERR_DERR in errors else ERR_NDERR if ERR_NDERR in errors else ERR_OK
    answers = list(errors)
    env = PocEnv(dut, clean_shared_plan,
                 snoop_reply=lambda request, cmd: dict(data_rcvd=1, data_dirty=1),
                 write_err=lambda request, cmd: answers.pop(0))
    await env.start()
    request = env.add(Request(trk=5, line=LINE, opcode=P["REQ_CLEAN_SHARED"], src_id=40))
    await env.run_until_idle()
    writes = [(c, i["cmd"]) for c, i in env.events_of("mem", 5)]
    assert [w["kind"] for _, w in writes] == [P["MEM_WRITE"]] * 2, writes
    assert all(w["wait_comp"] for _, w in writes), "a write does not wait for memory's Comp"
    assert not answers, "the memory stand-in answered fewer writes than expected"
    snoop_cycle, _ = only(env.events_of("snp", 5), "snoop command")
    assert writes[0][0] < snoop_cycle < writes[1][0]
    rsp_cycle, rsp = only(env.events_of("rsp", 5), "response command")
    assert rsp["cmd"]["kind"] == P["RC_COMP"]
    assert rsp["cmd"]["resp_err"] == want, (ERR_NAME.get(rsp["cmd"]["resp_err"]), ERR_NAME[want])
    assert rsp_cycle > writes[1][0] + 10, "Comp before memory answered the second write"
    assert request.retired_at is not None
    env.check_clean()


@cocotb.test()
@cocotb.parametrize(err=["DERR", "NDERR"])
async def clean_invalid_write_error(dut, err):
    """CleanInvalid dropping a dirty SLC line: Comp carries memory's DERR or NDERR for the write."""

    def plan(request, word):
        return dict(slc_set=0x31, slc_way=2, slc_lock=1, slc_hit=1, slc_dirty=1, slc_to_lb=1,
                    mem_write=1, wbq_idx=7)

    env = PocEnv(dut, plan, write_err=lambda request, cmd: ERR[err])
    await env.start()
    request = env.add(Request(trk=6, line=LINE, opcode=P["REQ_CLEAN_INVALID"], src_id=40))
    await env.run_until_idle()
    _, rsp = only(env.events_of("rsp", 6), "response command")
    assert rsp["cmd"]["kind"] == P["RC_COMP"]
    assert rsp["cmd"]["resp_err"] == ERR[err], ERR_NAME.get(rsp["cmd"]["resp_err"])
    assert request.retired_at is not None
    env.check_clean()
