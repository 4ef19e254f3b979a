"""Far-atomic operations on one 32-byte beat, written from the interface specification."""

STORE, LOAD, SWAP, COMPARE = 0x18, 0x19, 0x1A, 0x1B
ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN = range(8)
BEAT_BYTES = 32


def signed(value, nbytes):
    bits = 8 * nbytes
    return value - (1 << bits) if value >> (bits - 1) else value


def apply(opcode, aop, size, offset, mem, opnd):
    """New beat and the byte mask written, or the old beat and 0 for an illegal request.

    mem and opnd are 32-byte little-endian beats as integers; offset is the byte offset in the beat.
    """
    mem_bytes = bytearray(mem.to_bytes(BEAT_BYTES, "little"))
    opnd_bytes = opnd.to_bytes(BEAT_BYTES, "little")
    if opcode == COMPARE:
        if not 1 <= size <= 5:
            return mem, 0
        half = (1 << size) // 2
        if offset % half:
            return mem, 0
        if mem_bytes[offset:offset + half] != opnd_bytes[offset:offset + half]:
            return mem, 0
        swap_at = offset ^ half
        mem_bytes[offset:offset + half] = opnd_bytes[swap_at:swap_at + half]
        return int.from_bytes(mem_bytes, "little"), ((1 << half) - 1) << offset
    nbytes = 1 << size
    if size > 3 or offset % nbytes or (opcode != SWAP and aop > UMIN):
        return mem, 0
    m = int.from_bytes(mem_bytes[offset:offset + nbytes], "little")
    d = int.from_bytes(opnd_bytes[offset:offset + nbytes], "little")
    modulus = 1 << (8 * nbytes)
    if opcode == SWAP:
        result = d
    elif aop == ADD:
        result = (m + d) % modulus
    elif aop == CLR:
        result = m & ~d & (modulus - 1)
    elif aop == EOR:
        result = m ^ d
    elif aop == SET:
        result = m | d
    elif aop == SMAX:
        result = d if signed(d, nbytes) > signed(m, nbytes) else m
    elif aop == SMIN:
        result = d if signed(d, nbytes) < signed(m, nbytes) else m
    elif aop == UMAX:
        result = max(m, d)
    else:
        result = min(m, d)
    mem_bytes[offset:offset + nbytes] = result.to_bytes(nbytes, "little")
    return int.from_bytes(mem_bytes, "little"), ((1 << nbytes) - 1) << offset


def is_legal(opcode, aop, size, offset):
    if opcode == COMPARE:
        return 1 <= size <= 5 and offset % ((1 << size) // 2) == 0
    return size <= 3 and offset % (1 << size) == 0 and (opcode == SWAP or aop <= UMIN)


def words(byte_mask):
    """The 64-bit words of a beat that a byte mask touches, as a 4-bit mask."""
    return sum(1 << w for w in range(4) if (byte_mask >> (8 * w)) & 0xFF)


def poison(opcode, size, offset, mem_poison, opnd_poison):
    """Poison of the new beat: the old poison bits, and every word that holds an operand byte whose
    write data word is poisoned (for AtomicCompare the whole window of compare and swap data),
    whether or not the compare matched."""
    if opcode == COMPARE:
        half = (1 << size) // 2
        window = ((1 << (2 * half)) - 1) << (offset & ~half)
    else:
        window = ((1 << (1 << size)) - 1) << offset
    return mem_poison | (opnd_poison & words(window))
