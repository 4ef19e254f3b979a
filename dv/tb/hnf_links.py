"""Credited link models for the node's channels, with flit-pending and random withheld credits."""

import collections
import random

from hnf_flits import unpack


def value_of(signal):
    """The signal as an integer, or None if any bit is not 0 or 1.

    We read the simulator's bit string directly, because building a LogicArray makes one object per
    bit, and for the 345-bit DAT flits that took most of the testbench's time."""
    handle = getattr(signal, "_handle", None)
    if handle is None:
        value = signal.value
        return int(value) if value.is_resolvable else None
    text = handle.get_signal_val_binstr()
    if text.strip("01"):
        return None
    return int(text, 2)


def reader(signal):
    """A function of no arguments that reads the signal as value_of does, with the handle looked up once."""
    handle = getattr(signal, "_handle", None)
    if handle is None:
        return lambda: value_of(signal)
    read = handle.get_signal_val_binstr

    def value():
        try:
            return int(read(), 2)
        except ValueError:
            return None

    return value


def generate_block(parent, name, index):
    """Block index of the generate loop name below parent.

    Where the simulator can read a loop's genvar, it shows the loop as a plain scope that can't be
    indexed, so we then look the block up by its full name."""
    loop = getattr(parent, name)
    try:
        return loop[index]
    except TypeError:
        return parent._id(f"{name}[{index}]", extended=False)


class Inbound:
    """The testbench sends to the node; the node returns credits."""

    def __init__(self, dut, prefix, channel, depth, rng, on_sent=None):
        self.name = prefix
        self.channel = channel
        self.depth = depth
        self.rng = rng
        self.on_sent = on_sent
        self.lnkup = getattr(dut, f"{prefix}_lnkup_o")
        self.lcrdv = getattr(dut, f"{prefix}_lcrdv_o")
        self.flitpend = getattr(dut, f"{prefix}_flitpend_i")
        self.flitv = getattr(dut, f"{prefix}_flitv_i")
        self.flit = getattr(dut, f"{prefix}_flit_i")
        self.read_lnkup = reader(self.lnkup)
        self.read_lcrdv = reader(self.lcrdv)
        self.queue = collections.deque()
        self.credits = 0
        self.up = False
        self.pend_q = 0
        self.valid_q = 0
        self.gap = 0.0
        self.hold = False
        self.blocked = False
        self.trace = None
        self.first_credit_cycle = None
        self.sent = 0
        self.errors = []
        self.flitpend.value = 0
        self.flitv.value = 0
        self.flit.value = 0

    def reset(self):
        self.queue.clear()
        self.credits = 0
        self.up = False
        self.first_credit_cycle = None

    def send(self, word, callback=None):
        self.queue.append((word, callback))

    def sample(self, cycle):
        up = self.read_lnkup() == 1
        credit = self.read_lcrdv()
        if credit is None and up:
            self.errors.append(f"{cycle}: {self.name}_lcrdv_o unknown while the link is up")
        if not up:
            if self.up:
                self.credits = 0
            self.up = False
            if credit == 1:
                self.errors.append(f"{cycle}: {self.name} credit returned while the link is down")
            return
        self.up = True
        if credit == 1:
            if self.first_credit_cycle is None:
                self.first_credit_cycle = cycle
            self.credits += 1
            if self.credits > self.depth:
                self.errors.append(f"{cycle}: {self.name} holds {self.credits} credits, more than the "
                                   f"receive buffer's {self.depth}")

    def drive(self, cycle):
        """Choose the next cycle's flit; the flit-pending input has been high for a cycle before it."""
        valid = 0
        pending = 1 if (self.queue or self.hold) else 0
        if (self.queue and self.pend_q and self.up and self.credits > 0 and not self.blocked
                and not (self.gap and self.rng.random() < self.gap)):
            word, callback = self.queue.popleft()
            self.credits -= 1
            self.flit.value = word
            valid = 1
            self.sent += 1
            if self.trace:
                self.trace.write(f"{cycle + 1:8d} {self.name:12s} in  {unpack(self.channel, word)}\n")
            if callback:
                callback(cycle + 1)
            if self.on_sent:
                self.on_sent(word, cycle + 1)
        if valid != self.valid_q:
            self.flitv.value = valid
        if pending != self.pend_q:
            self.flitpend.value = pending
        self.valid_q = valid
        self.pend_q = pending

    def idle(self):
        return not self.queue


class Outbound:
    """The node sends to the testbench; the testbench returns credits, late when backpressured."""

    def __init__(self, dut, prefix, channel, depth, rng, handler, pools=1, has_credits=True):
        self.name = prefix
        self.channel = channel
        self.depth = depth
        self.rng = rng
        self.handler = handler
        self.pools = pools
        self.has_credits = has_credits
        self.lnkup = getattr(dut, f"{prefix}_lnkup_i")
        self.txact = getattr(dut, f"{prefix}_txact_o")
        self.enabled = False
        self.lcrdv = getattr(dut, f"{prefix}_lcrdv_i") if has_credits else None
        self.flitpend = getattr(dut, f"{prefix}_flitpend_o")
        self.flitv = getattr(dut, f"{prefix}_flitv_o")
        self.flit = getattr(dut, f"{prefix}_flit_o")
        self.read_txact = reader(self.txact)
        self.read_flitv = reader(self.flitv)
        self.read_flitpend = reader(self.flitpend)
        self.read_flit = reader(self.flit)
        self.up = False
        self.up_q = None
        self.outstanding = [0] * pools
        self.to_return = [collections.deque() for _ in range(pools)]
        self.initial = [0] * pools
        self.withhold = 0.0
        self.held = set()  # pools whose credits the testbench keeps back
        self.pool_of = None
        self.pend_q = 0
        self.received = 0
        self.errors = []
        self.last_cycle = None
        self.lcrdv_q = None
        self.check_pending = True
        self.trace = None
        self.lnkup.value = 0
        if self.lcrdv is not None:
            self.lcrdv.value = 0

    def set_up(self, up):
        self.up = up
        if not up:
            self.outstanding = [0] * self.pools
            self.initial = [0] * self.pools
            for queue in self.to_return:
                queue.clear()
        else:
            self.initial = [self.depth] * self.pools

    def sample(self, cycle):
        # The receiver follows the node's sender-active: link-up drops with it, and rises again
        # with a full set of credits only once the node is out of reset
        active = self.read_txact() == 1
        if self.up and not active:
            self.set_up(False)
        elif not self.up and active and self.enabled:
            self.set_up(True)
        valid = self.read_flitv()
        if valid is None:
            self.errors.append(f"{cycle}: {self.name}_flitv_o unknown")
            return
        # Flit-pending matters only beside a flit, and each read through the simulator costs time
        pending = self.read_flitpend() if valid else 0
        if valid:
            word = self.read_flit()
            if word is None:
                self.errors.append(f"{cycle}: {self.name}_flit_o has unknown bits while valid")
                return
            flit = unpack(self.channel, word)
            if not self.up:
                self.errors.append(f"{cycle}: {self.name} sent {flit} while the link is down")
            if not pending and self.check_pending:
                self.errors.append(f"{cycle}: {self.name} sent {flit} with flit-pending low")
            pool = self.pool_of(flit) if self.pool_of else 0
            if self.has_credits:
                if pool is None or not 0 <= pool < self.pools:
                    self.errors.append(f"{cycle}: {self.name} sent {flit} to no credited receiver")
                elif self.outstanding[pool] <= 0:
                    self.errors.append(f"{cycle}: {self.name} sent {flit} without a credit (pool {pool})")
                else:
                    self.outstanding[pool] -= 1
                    delay = 0
                    if self.withhold and self.rng.random() < self.withhold:
                        delay = self.rng.randint(1, 40)
                    self.to_return[pool].append(cycle + delay)
            self.received += 1
            if self.trace:
                self.trace.write(f"{cycle:8d} {self.name:12s} out {flit}\n")
            self.handler(flit, cycle)
        self.pend_q = pending or 0

    def drive(self, cycle):
        if self.up != self.up_q:
            self.lnkup.value = 1 if self.up else 0
            self.up_q = self.up
        if not self.has_credits:
            return
        bits = 0
        if self.up:
            for pool in range(self.pools):
                if self.initial[pool] > 0:
                    self.initial[pool] -= 1
                    self.outstanding[pool] += 1
                    bits |= 1 << pool
                elif pool not in self.held and self.to_return[pool] and min(self.to_return[pool]) <= cycle:
                    self.to_return[pool].remove(min(self.to_return[pool]))
                    self.outstanding[pool] += 1
                    bits |= 1 << pool
        if bits != self.lcrdv_q:
            self.lcrdv.value = bits
            self.lcrdv_q = bits
