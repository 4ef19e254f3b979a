"""Requester, cluster, memory, APB and Q-channel agents of the top-level testbench."""

import collections

from cocotb.triggers import Event, RisingEdge

from hnf_flits import (BE_ALL, COPY_BACK_OPS, DAT, DAT_OP, P, PCRD_COPY_BACK, PCRD_GENERAL, REQ, REQ_OP, RSP,
                       RSP_OP, SNP_NAME, ST_I, ST_SC, ST_UC, ST_UD, beat_data, beat_poison, resp, resp_state)
from hnf_model import merge_poison


class AgentError(AssertionError):
    pass


class Transaction:
    def __init__(self, agent, opcode, addr, txn_id, qos=0, excl=0, instr=0, part_id=0):
        self.agent = agent
        self.src = agent.nid
        self.opcode = opcode
        self.addr = addr
        self.line = addr >> 6
        self.txn_id = txn_id
        self.qos = qos
        self.excl = excl
        self.instr = instr
        self.part_id = part_id
        self.allow_retry = 1
        self.pcrd_type = PCRD_COPY_BACK if opcode in COPY_BACK_OPS else PCRD_GENERAL
        self.retries = 0
        self.issue_cycle = None
        self.sent_cycle = None
        self.first_sent_cycle = None
        self.first_beat_cycle = None
        self.beats = {}
        self.data_origin = None
        self.dbid = None
        self.home_nid = None
        self.resp = None
        self.done = Event()
        self.done_cycle = None
        self.plan = None
        self.accepted = None
        self.write_data = None
        self.write_be = 0
        self.write_poison = 0
        self.cancel = False
        self.stash_nid = None
        self.comp = None
        self.dbid_resp = None
        self.held_ack = None
        self.size = 6
        self.atomic_op = 0

    @property
    def data(self):
        return beat_data_join(self.beats)

    def __repr__(self):
        return f"{self.opcode}(src={self.src},txn={self.txn_id},addr={self.addr:#x})"


def beat_data_join(beats):
    data = 0
    for beat, flit in beats.items():
        data |= flit["data"] << (beat * P["DATA_W"])
    return data


class Requester:
    """A cluster (with a cache) or an I/O requester (without one) on the mesh."""

    def __init__(self, env, nid, cache=True):
        self.env = env
        self.nid = nid
        self.cache = cache
        self.lines = {}
        # Poison bits of held lines, which go back with copy-back and snoop data
        self.poison = {}
        self.outstanding = {}
        self.retried = collections.deque()
        self.next_txn = 0
        self.snoop_delay = (0, 3)
        self.stash_accept = 1.0
        self.hold_acks = False
        self.held = []
        # With hold_data set, write data waits for release_data, which keeps the write's tracker live
        self.hold_data = False
        self.held_data = []
        self.hold_snoops = False
        self.held_snoops = []
        self.stash_pending = {}
        self.stash_beats = {}
        self.log = env.log

    def reset(self):
        self.lines.clear()
        self.poison.clear()
        self.outstanding.clear()
        self.retried.clear()

    def state(self, line):
        return self.lines.get(line, (ST_I, None))[0]

    def _txn_id(self):
        for _ in range(256):
            txn_id = self.next_txn
            self.next_txn = (self.next_txn + 1) % 256
            if txn_id not in self.outstanding:
                return txn_id
        raise AgentError(f"requester {self.nid} has 256 transactions outstanding")

    def read(self, opcode, addr, qos=0, excl=0, instr=0, part_id=0):
        txn = Transaction(self, opcode, addr, self._txn_id(), qos, excl, instr, part_id)
        self.outstanding[txn.txn_id] = txn
        txn.issue_cycle = self.env.cycle
        self._send_request(txn)
        return txn

    def request(self, opcode, addr, qos=0, excl=0, data=None, be=(1 << 64) - 1, stash_nid=None, part_id=0,
                cancel=False, poison=0, size=6, atomic_op=0):
        """A copy-back, write, atomic, dataless request or Evict; data is the line written by writes.

        be is also the byte enables of WriteBackPtl data. cancel sends WriteDataCancel for a partial write."""
        txn = Transaction(self, opcode, addr, self._txn_id(), qos, excl, 0, part_id)
        txn.write_data = data
        txn.write_be = be
        txn.cancel = cancel
        txn.write_poison = poison
        txn.stash_nid = stash_nid
        txn.size = size
        txn.atomic_op = atomic_op
        self.outstanding[txn.txn_id] = txn
        txn.issue_cycle = self.env.cycle
        if opcode == "Evict":
            self.lines.pop(txn.line, None)
        self._send_request(txn)
        return txn

    def release_acks(self):
        """Send every CompAck that the test held back."""
        for txn in [t for t in self.held if t.held_ack is not None]:
            word, acked = txn.held_ack
            txn.held_ack = None
            self.env.rsp_link.send(word, acked)
        self.held = []

    def release_data(self):
        """Send the write data that the test held back, oldest first."""
        held, self.held_data = self.held_data, []
        for send in held:
            send()

    def _finish(self, txn, cycle):
        self.outstanding.pop(txn.txn_id, None)
        txn.done_cycle = cycle
        txn.done.set()

    def _send_data(self, txn, dbid, opcode, state, data, be, cycle, poison=0):
        if self.hold_data:
            self.held_data.append(lambda: self._send_beats(txn, dbid, opcode, state, data, be, poison))
            return
        self._send_beats(txn, dbid, opcode, state, data, be, poison)

    def _send_beats(self, txn, dbid, opcode, state, data, be, poison):
        for beat in range(2):
            word = DAT.pack(qos=txn.qos, tgt_id=self.env.node_id, src_id=self.nid, txn_id=dbid,
                            opcode=DAT_OP[opcode], resp=resp(state), data_id=beat,
                            be=(be >> (32 * beat)) & BE_ALL, data=beat_data(data, beat),
                            poison=beat_poison(poison, beat))
            callback = None
            if beat == 1:
                def callback(sent_cycle, txn=txn):
                    self.env.scoreboard.write_data_sent(txn, sent_cycle)
                    if txn.opcode.startswith("Atomic"):
                        return
                    if not txn.opcode.startswith("Write") or txn.opcode in ("WriteBackFull", "WriteBackPtl",
                                                                             "WriteCleanFull", "WriteEvictFull"):
                        self._finish(txn, sent_cycle)
            self.env.dat_link.send(word, callback)

    def _on_write_response(self, txn, flit, cycle):
        name = flit.opname()
        if name == "CompDBIDResp" and txn.opcode in COPY_BACK_OPS and txn.opcode != "Evict":
            txn.dbid = flit["dbid"]
            self.env.scoreboard.response(txn, flit, cycle)
            state, data = self.lines.get(txn.line, (ST_I, 0))
            txn.sent_state = state
            txn.write_data = data
            txn.write_poison = self.poison.get(txn.line, 0) if state != ST_I else 0
            if txn.opcode == "WriteCleanFull":
                if state == ST_UD:
                    self.lines[txn.line] = (ST_UC, data)
            else:
                self.lines.pop(txn.line, None)
                self.poison.pop(txn.line, None)
            enables = txn.write_be if txn.opcode == "WriteBackPtl" else (1 << 64) - 1
            self._send_data(txn, flit["dbid"], "CopyBackWrData", state, data or 0, enables, cycle, txn.write_poison)
        elif name == "DBIDResp" and txn.write_data is not None:
            txn.dbid = flit["dbid"]
            self.env.scoreboard.response(txn, flit, cycle)
            if txn.cancel:
                self._send_data(txn, flit["dbid"], "WriteDataCancel", ST_I, 0, 0, cycle)
            else:
                self._send_data(txn, flit["dbid"], "NonCopyBackWrData", ST_I, txn.write_data, txn.write_be, cycle,
                                txn.write_poison)
        elif name == "Comp":
            self.env.scoreboard.response(txn, flit, cycle)
            txn.comp = flit
            state, _ = resp_state(flit["resp"])
            if txn.opcode in ("CleanUnique", "MakeUnique"):
                current = self.lines.get(txn.line)
                if state in (ST_UC, ST_UD) and txn.opcode == "MakeUnique":
                    self.lines[txn.line] = (ST_UD, txn.write_data or 0)
                    self.poison.pop(txn.line, None)
                elif state in (ST_UC, ST_UD) and current is not None:
                    self.lines[txn.line] = (ST_UC, current[1])
                ack = RSP.pack(qos=txn.qos, tgt_id=flit["src_id"], src_id=self.nid, txn_id=flit["dbid"],
                               opcode=RSP_OP["CompAck"])
                self.env.rsp_link.send(ack, lambda c, txn=txn: (self.env.scoreboard.comp_ack(txn, c),
                                                               self._finish(txn, c)))
            else:
                self._finish(txn, cycle)
        else:
            raise AgentError(f"{cycle}: requester {self.nid} got {flit} for {txn}")

    def _send_request(self, txn):
        expect_ack = 1 if (txn.opcode.startswith("Read") or txn.opcode in ("CleanUnique", "MakeUnique")
                           or txn.opcode in ("AtomicLoad", "AtomicSwap", "AtomicCompare")) else 0
        word = REQ.pack(qos=txn.qos, tgt_id=self.env.node_id, src_id=self.nid, txn_id=txn.txn_id,
                        opcode=REQ_OP[txn.opcode], size=txn.size, addr=txn.addr, allow_retry=txn.allow_retry,
                        atomic_op=txn.atomic_op,
                        pcrd_type=txn.pcrd_type, excl=txn.excl, instr=txn.instr, part_id=txn.part_id,
                        exp_comp_ack=expect_ack, stash_valid=1 if txn.stash_nid is not None else 0,
                        stash_nid=txn.stash_nid or 0)

        def sent(cycle):
            txn.sent_cycle = cycle
            if txn.first_sent_cycle is None:
                txn.first_sent_cycle = cycle
            self.env.scoreboard.request_sent(txn, cycle)

        self.env.req_link.send(word, sent)

    # Messages from the node
    def on_rsp(self, flit, cycle):
        name = flit.opname()
        if name == "RetryAck":
            txn = self.outstanding.get(flit["txn_id"])
            if txn is None or txn.allow_retry == 0 or txn.sent_cycle is None:
                raise AgentError(f"{cycle}: requester {self.nid} got {flit} for no retriable request")
            txn.retries += 1
            self.env.scoreboard.retry(txn, flit, cycle)
            txn.retry_type = flit["pcrd_type"]
            self.retried.append(txn)
        elif name == "PCrdGrant":
            self.env.scoreboard.credit_grant(self, flit, cycle)
            waiting = [t for t in self.retried if t.retry_type == flit["pcrd_type"]]
            if not waiting:
                raise AgentError(f"{cycle}: requester {self.nid} got {flit} with no retried request of that type")
            same_class = [t for t in waiting if t.qos == flit["qos"]]
            txn = (same_class or waiting)[0]
            self.retried.remove(txn)
            txn.allow_retry = 0
            txn.pcrd_type = flit["pcrd_type"]
            self._send_request(txn)
        elif name in ("Comp", "CompDBIDResp", "DBIDResp") and flit["txn_id"] in self.outstanding:
            self._on_write_response(self.outstanding[flit["txn_id"]], flit, cycle)
        else:
            raise AgentError(f"{cycle}: requester {self.nid} got unexpected {flit}")

    def on_dat(self, flit, cycle, origin="node"):
        if flit.opname() != "CompData":
            raise AgentError(f"{cycle}: requester {self.nid} got unexpected {flit}")
        # Stash data has txn_id = dbid = the node's tracker, which may equal the txn_id of one of our
        # own reads, so a read's CompData (dbid = its own tracker) must not be taken for it
        trk = flit["txn_id"]
        if origin == "node" and trk in self.stash_pending and (flit["dbid"] == trk or trk not in self.outstanding):
            self._stash_data(flit, cycle)
            return
        txn = self.outstanding.get(flit["txn_id"])
        if txn is None:
            raise AgentError(f"{cycle}: requester {self.nid} got {flit} from {origin} for no request")
        beat = flit["data_id"]
        if beat in txn.beats:
            raise AgentError(f"{cycle}: requester {self.nid} got beat {beat} twice for {txn}")
        if txn.beats and txn.data_origin != origin:
            raise AgentError(f"{cycle}: {txn} got beats from {txn.data_origin} and {origin}")
        if txn.first_beat_cycle is None:
            txn.first_beat_cycle = cycle
        txn.beats[beat] = flit
        txn.data_origin = origin
        if len(txn.beats) < 2:
            self.env.scoreboard.data_started(txn, cycle)
            return
        first = txn.beats[0]
        for key in ("resp", "dbid", "home_nid", "src_id"):
            if txn.beats[1][key] != first[key]:
                raise AgentError(f"{cycle}: {txn} beats disagree on {key}: {first} {txn.beats[1]}")
        txn.dbid = first["dbid"]
        txn.home_nid = first["home_nid"]
        txn.resp = first["resp"]
        state, _ = resp_state(txn.resp)
        if self.cache and state != ST_I:
            self.lines[txn.line] = (state, txn.data)
            self.poison[txn.line] = sum(flit["poison"] << (P["WORDS_PER_BEAT"] * beat) for beat, flit in txn.beats.items())
        self.env.scoreboard.comp_data(txn, cycle)
        ack = RSP.pack(qos=txn.qos, tgt_id=txn.home_nid, src_id=self.nid, txn_id=txn.dbid,
                       opcode=RSP_OP["CompAck"])

        def acked(sent_cycle):
            del self.outstanding[txn.txn_id]
            txn.done_cycle = sent_cycle
            self.env.scoreboard.comp_ack(txn, sent_cycle)
            txn.done.set()

        if self.hold_acks:
            txn.held_ack = (ack, acked)
            self.held.append(txn)
            txn.data_done = True
            return
        self.env.rsp_link.send(ack, acked)

    def _stash_data(self, flit, cycle):
        """An accepted stash: the line arrives as UD with txn_id = dbid = the node's tracker."""
        trk = flit["txn_id"]
        beats = self.stash_beats.setdefault(trk, {})
        beats[flit["data_id"]] = flit
        if len(beats) < 2:
            return
        line = self.stash_pending.pop(trk)
        del self.stash_beats[trk]
        state, _ = resp_state(beats[0]["resp"])
        if state != ST_UD or flit["dbid"] != trk:
            raise AgentError(f"{cycle}: stash data {flit} for cluster {self.nid} is not UD with dbid = txn_id")
        self.lines[line] = (ST_UD, beat_data_join(beats))
        self.poison[line] = sum(flit["poison"] << (P["WORDS_PER_BEAT"] * beat) for beat, flit in beats.items())
        self.env.scoreboard.stash_data(self, line, beats, cycle)
        ack = RSP.pack(qos=flit["qos"], tgt_id=flit["home_nid"], src_id=self.nid, txn_id=trk,
                       opcode=RSP_OP["CompAck"])
        self.env.rsp_link.send(ack)

    # Snoops
    def on_snp(self, flit, cycle):
        if not self.cache:
            raise AgentError(f"{cycle}: I/O requester {self.nid} got {flit}")
        if self.hold_snoops:
            self.held_snoops.append(flit)
            return
        delay = self.env.rng.randint(*self.snoop_delay)
        self.env.at(cycle + delay, lambda c: self._answer_snoop(flit, c))

    def release_snoops(self):
        """Answer the snoops that the test held back, in the order they came."""
        held, self.held_snoops = self.held_snoops, []
        for flit in held:
            self._answer_snoop(flit, self.env.cycle)

    def _answer_snoop(self, flit, cycle):
        line = flit["addr"]
        op = SNP_NAME.get(flit["opcode"])
        state, data = self.lines.get(line, (ST_I, None))
        home = flit["src_id"]
        trk = flit["txn_id"]
        final = state
        send_data = False
        pass_dirty = 0
        forward = False
        if op in ("SnpShared", "SnpClean", "SnpSharedFwd"):
            if state in (ST_UC, ST_UD):
                final = ST_SC
                pass_dirty = 1 if state == ST_UD else 0
                forward = op == "SnpSharedFwd"
                send_data = not forward or state == ST_UD
        elif op == "SnpUniqueFwd":
            if state in (ST_UC, ST_UD):
                forward = True
            final = ST_I
        elif op in ("SnpUnique", "SnpCleanInvalid"):
            if state != ST_I:
                final = ST_I
                pass_dirty = 1 if state == ST_UD else 0
                send_data = state == ST_UD or (op == "SnpUnique" and state == ST_UC)
        elif op == "SnpMakeInvalid":
            final = ST_I
        elif op == "SnpCleanShared":
            if state == ST_UD:
                final = ST_UC
                pass_dirty = 1
                send_data = True
        elif op == "SnpOnce":
            send_data = state in (ST_UC, ST_UD)
        elif op == "SnpStash":
            busy = any(t.line == line for t in self.outstanding.values())
            if state == ST_I and not busy and self.env.rng.random() < self.stash_accept:
                final = ST_UD
                self.stash_pending[trk] = line
        else:
            raise AgentError(f"{cycle}: cluster {self.nid} got unsupported {flit}")

        if forward:
            fwd_state = ST_SC if op == "SnpSharedFwd" else state
            self.env.forward_comp_data(self, flit, data, fwd_state, cycle)
        poison = self.poison.get(line, 0) if state != ST_I else 0
        if op == "SnpStash":
            pass
        elif final == ST_I:
            self.lines.pop(line, None)
            self.poison.pop(line, None)
        else:
            self.lines[line] = (final, data)

        fwd_state = (ST_SC if op == "SnpSharedFwd" else state) if forward else 0
        self.env.scoreboard.snoop_answer(self, flit, state, final, pass_dirty, data if send_data else None,
                                         forward, cycle, poison if send_data else 0)
        if send_data:
            opcode = DAT_OP["SnpRespDataFwded" if forward else "SnpRespData"]
            for beat in range(2):
                word = DAT.pack(qos=flit["qos"], tgt_id=home, src_id=self.nid, txn_id=trk, home_nid=home,
                                opcode=opcode, resp=resp(final, pass_dirty), fwd_state=fwd_state, dbid=0,
                                data_id=beat, be=BE_ALL, data=beat_data(data, beat),
                                poison=beat_poison(poison, beat))
                self.env.dat_link.send(word)
        else:
            opcode = RSP_OP["SnpRespFwded" if forward else "SnpResp"]
            word = RSP.pack(qos=flit["qos"], tgt_id=home, src_id=self.nid, txn_id=trk, opcode=opcode,
                            resp=resp(final, 0), fwd_state=fwd_state)
            self.env.rsp_link.send(word)

    # Local cache actions the protocol allows without the node
    def drop_clean(self, line):
        state, _ = self.lines.get(line, (ST_I, None))
        if state in (ST_SC, ST_UC):
            del self.lines[line]
            self.poison.pop(line, None)
            return True
        return False

    def store(self, line, data):
        """Write the whole line, which also clears its poison."""
        state, _ = self.lines.get(line, (ST_I, None))
        if state in (ST_UC, ST_UD):
            self.lines[line] = (ST_UD, data)
            self.poison.pop(line, None)
            return True
        return False


class MemoryNode:
    """One memory node: reads by direct transfer or to the node, and writes, after a set latency."""

    def __init__(self, env, number, store):
        self.env = env
        self.number = number
        self.store = store
        self.latency = (20, 20)
        self.write_latency = None
        self.write_error_rate = 0.0
        self.write_error_codes = (3,)
        self.write_errors = 0
        # write_answers[line] lists resp_err for the next writes of that line, in the order they arrive
        self.write_answers = {}
        self.read_errors = {}
        self.writes = {}
        self.reads = 0
        self.write_count = 0
        # With hold set, read data and write Comps that fall due wait in held until release
        self.hold = False
        self.held = []

    def reset(self):
        self.writes.clear()
        self.held.clear()

    def _answer(self, line, action):
        """Run an answer that has fallen due, or keep it while the node is held."""
        def due(cycle):
            if self.hold:
                self.held.append((line, action))
            else:
                action(cycle)
        return due

    def held_reads(self):
        return sum(1 for _, action in self.held if getattr(action, "read", False))

    def release(self, lines=None):
        """Send the held answers of the given lines, or all of them, in the order they fell due."""
        keep = []
        for line, action in self.held:
            if lines is None or line in lines:
                self.env.at(self.env.cycle + 1, action)
            else:
                keep.append((line, action))
        self.held = keep

    def on_req(self, flit, cycle):
        name = flit.opname()
        env = self.env
        if flit["tgt_id"] != self.number:
            raise AgentError(f"{cycle}: memory node {self.number} got {flit} for node {flit['tgt_id']}")
        env.scoreboard.memory_request(self, flit, cycle)
        delay = env.rng.randint(*self.latency)
        if name.startswith("Read"):
            self.reads += 1

            def read_data(now):
                self._read_data(flit, now)
            read_data.read = True
            env.at(cycle + delay, self._answer(flit["addr"] >> 6, read_data))
        elif name.startswith("Write"):
            entry = self.writes.setdefault(flit["txn_id"], {"req": None, "beats": {}})
            if entry["req"] is not None:
                raise AgentError(f"{cycle}: memory node {self.number} got a second write with txn {flit['txn_id']}")
            entry["req"] = flit
            self._write_maybe_done(flit["txn_id"], cycle)
        else:
            raise AgentError(f"{cycle}: memory node {self.number} got unexpected {flit}")

    def on_dat(self, flit, cycle):
        entry = self.writes.setdefault(flit["txn_id"], {"req": None, "beats": {}})
        if flit["data_id"] in entry["beats"]:
            raise AgentError(f"{cycle}: memory node {self.number} got write beat {flit['data_id']} twice")
        entry["beats"][flit["data_id"]] = flit
        self._write_maybe_done(flit["txn_id"], cycle)

    def _write_maybe_done(self, txn_id, cycle):
        entry = self.writes[txn_id]
        if entry["req"] is None or len(entry["beats"]) < 2:
            return
        del self.writes[txn_id]
        request = entry["req"]
        line = request["addr"] >> 6
        old, old_poison = self.store.read(line)
        data = 0
        poison = 0
        for beat, flit in entry["beats"].items():
            word = beat_data(old, beat)
            for byte in range(P["BE_W"]):
                if (flit["be"] >> byte) & 1:
                    word = (word & ~(0xFF << (8 * byte))) | (flit["data"] & (0xFF << (8 * byte)))
            data |= word << (beat * P["DATA_W"])

            # Poison merges per word as for a write into the SLC
            flags = merge_poison(beat_poison(old_poison, beat), flit["poison"], flit["be"])
            poison |= (flags & ((1 << P["WORDS_PER_BEAT"]) - 1)) << (beat * P["WORDS_PER_BEAT"])
        enables = 0
        for beat, flit in entry["beats"].items():
            enables |= flit["be"] << (beat * P["BE_W"])
        self.store.write(line, data, poison)
        self.write_count += 1
        self.env.scoreboard.memory_write(self, request, data, poison, cycle, enables=enables)
        delay = self.env.rng.randint(*self.latency)
        resp_err = 0
        if self.write_answers.get(line):
            resp_err = self.write_answers[line].pop(0)
        elif self.write_error_rate and self.env.rng.random() < self.write_error_rate:
            # One code takes no draw, so that seeds with NDERR alone keep their traffic
            codes = self.write_error_codes
            resp_err = codes[0] if len(codes) == 1 else self.env.rng.choice(codes)
        word = RSP.pack(qos=request["qos"], tgt_id=request["src_id"], src_id=self.number,
                        txn_id=request["txn_id"], opcode=RSP_OP["Comp"], resp_err=resp_err)
        delay = self.write_latency if self.write_latency is not None else delay

        def taken(cycle):
            self.env.scoreboard.memory_write_done(line, resp_err)
            if resp_err:
                self.write_errors += 1

        def complete(now):
            self.env.mem_rsp_link.send(word, taken)

        self.env.at(cycle + delay, self._answer(line, complete))

    def _read_data(self, flit, cycle):
        """CompData to return_nid: the requester by direct transfer, or the node."""
        line = flit["addr"] >> 6
        data, poison = self.store.read(line)
        env = self.env
        name = flit.opname()
        grant = {"ReadNoSnp": ST_I, "ReadClean": ST_SC, "ReadUnique": ST_UC}.get(name)
        if grant is None:
            raise AgentError(f"{cycle}: memory node {self.number} cannot serve {flit}")
        direct = flit["return_nid"] != flit["src_id"]
        resp_err = 1 if (direct and flit["excl"]) else 0
        # read_errors[line] gives resp_err for each beat of that line's reads
        errors = self.read_errors.get(line, (resp_err, resp_err))
        for beat in range(2):
            word = DAT.pack(qos=flit["qos"], tgt_id=flit["return_nid"], src_id=self.number,
                            txn_id=flit["return_txn_id"], home_nid=flit["src_id"], opcode=DAT_OP["CompData"],
                            resp=resp(grant if direct else ST_I), resp_err=errors[beat], dbid=flit["txn_id"],
                            data_id=beat, be=BE_ALL, data=beat_data(data, beat), poison=beat_poison(poison, beat))
            if direct:
                env.route_direct(word, f"memory {self.number}", cycle + beat)
            else:
                env.mem_dat_link.send(word)


class MemoryStore:
    def __init__(self, init):
        self.init = init
        self.lines = {}

    def read(self, line):
        return self.lines.get(line, (self.init(line), 0))

    def write(self, line, data, poison=0):
        self.lines[line] = (data, poison)


class Apb:
    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.busy = False
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0

    async def _access(self, write, addr, data=0, strobe=0xF, limit=64):
        if self.busy:
            raise AgentError("two APB accesses at once")
        self.busy = True
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = 1 if write else 0
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data if write else 0
        dut.pstrb_i.value = strobe if write else 0
        await RisingEdge(self.clock)
        dut.penable_i.value = 1
        for _ in range(limit):
            await RisingEdge(self.clock)
            if dut.pready_o.value.is_resolvable and int(dut.pready_o.value):
                break
        else:
            self.busy = False
            raise AgentError(f"APB access to {addr:#x} got no pready in {limit} cycles")
        rdata = dut.prdata_o.value
        error = dut.pslverr_o.value
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        self.busy = False
        if not error.is_resolvable:
            raise AgentError(f"APB pslverr unknown at {addr:#x}")
        if not write and not rdata.is_resolvable:
            raise AgentError(f"APB read of {addr:#x} returned unknown bits {rdata}")
        return (int(rdata) if not write else None), int(error)

    async def write(self, addr, data, strobe=0xF, expect_error=False):
        _, error = await self._access(True, addr, data, strobe)
        if error != expect_error:
            raise AgentError(f"APB write {addr:#x} = {data:#x}: pslverr {error}, expected {int(expect_error)}")

    async def read(self, addr, expect_error=False):
        data, error = await self._access(False, addr)
        if error != expect_error:
            raise AgentError(f"APB read {addr:#x}: pslverr {error}, expected {int(expect_error)}")
        return data


class QChannel:
    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        dut.qreqn_i.value = 1

    async def request_stop(self, limit=200):
        """Ask for quiescence; returns 'accept' or 'deny'."""
        dut = self.dut
        dut.qreqn_i.value = 0
        for _ in range(limit):
            await RisingEdge(self.clock)
            accept = dut.qacceptn_o.value
            deny = dut.qdeny_o.value
            if accept.is_resolvable and int(accept) == 0:
                return "accept"
            if deny.is_resolvable and int(deny) == 1:
                return "deny"
        raise AgentError(f"Q-channel gave neither accept nor deny in {limit} cycles")

    async def exit(self, limit=200):
        dut = self.dut
        dut.qreqn_i.value = 1
        for _ in range(limit):
            await RisingEdge(self.clock)
            if int(dut.qacceptn_o.value) == 1 and int(dut.qdeny_o.value) == 0:
                return
        raise AgentError(f"Q-channel did not return to run in {limit} cycles")
