"""SECDED (72,64) with the poison bit as a 65th data bit, written from the code's definition."""

DATA_BITS = 65
HAM_BITS = 7
WORD_BITS = 73

# Codeword positions 1..72; the check bits sit at powers of two
POSITIONS = [p for p in range(3, 73) if p & (p - 1)]
assert len(POSITIONS) == DATA_BITS


def parity(value):
    return bin(value).count("1") & 1


def encode(data, poison):
    """Check byte of one 64-bit word and its poison bit."""
    value = (poison << 64) | data
    ham = 0
    for index, position in enumerate(POSITIONS):
        if (value >> index) & 1:
            ham ^= position
    overall = parity(value) ^ parity(ham)
    return (overall << HAM_BITS) | ham


def word(data, poison):
    """Stored word: check bits, poison, data."""
    return (encode(data, poison) << 65) | (poison << 64) | data


def syndrome(stored):
    data = stored & ((1 << 64) - 1)
    poison = (stored >> 64) & 1
    check = stored >> 65
    value = (poison << 64) | data
    ham = check & ((1 << HAM_BITS) - 1)
    for index, position in enumerate(POSITIONS):
        if (value >> index) & 1:
            ham ^= position
    overall = parity(stored)
    return (overall << HAM_BITS) | ham


def decode(stored):
    """(data, poison, kind) with kind 'ok', 'ce' or 'ue'."""
    syn = syndrome(stored)
    overall = syn >> HAM_BITS
    ham = syn & ((1 << HAM_BITS) - 1)
    value = stored & ((1 << 65) - 1)
    if syn == 0:
        return value & ((1 << 64) - 1), value >> 64, "ok"
    if not overall:
        return value & ((1 << 64) - 1), value >> 64, "ue"
    if ham in POSITIONS:
        value ^= 1 << POSITIONS.index(ham)
        return value & ((1 << 64) - 1), value >> 64, "ce"
    if ham == 0 or not ham & (ham - 1):
        return value & ((1 << 64) - 1), value >> 64, "ce"
    return value & ((1 << 64) - 1), value >> 64, "ue"
