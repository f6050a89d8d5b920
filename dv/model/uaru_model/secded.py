"""Extended Hamming SECDED code of the table words."""

from functools import lru_cache


def hamming_bits(width):
    """r, the smallest number with 2**r >= width + r + 1."""
    r = 1
    while (1 << r) < width + r + 1:
        r += 1
    return r


def check_bits(width):
    """Stored check bits of a width-bit word (r + 1)."""
    return hamming_bits(width) + 1


@lru_cache(maxsize=None)
def _positions(width):
    positions = []
    position = 1
    while len(positions) < width:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return tuple(positions)


def encode(data, width):
    """Check field of data: c_i in bit i for i < r, overall parity c_r in bit r."""
    r = hamming_bits(width)
    hamming = 0
    for index, position in enumerate(_positions(width)):
        if (data >> index) & 1:
            hamming ^= position
    overall = bin(data & ((1 << width) - 1)).count("1") + bin(hamming).count("1")
    return hamming | ((overall & 1) << r)


def decode(data, check, width):
    """Check a stored word.

    Returns (corrected data, syndrome, corrected flag, uncorrectable flag). Syndrome bits
    r-1:0 are the recomputed Hamming bits XOR the stored ones, and bit r is the parity of
    every stored bit.
    """
    r = hamming_bits(width)
    data &= (1 << width) - 1
    check &= (1 << (r + 1)) - 1
    parity = (bin(data).count("1") + bin(check).count("1")) & 1
    syndrome = ((encode(data, width) ^ check) & ((1 << r) - 1)) | (parity << r)
    if syndrome == 0:
        return data, 0, 0, 0
    if not parity:
        return data, syndrome, 0, 1
    position = syndrome & ((1 << r) - 1)
    if position == 0 or not (position & (position - 1)):
        return data, syndrome, 1, 0
    positions = _positions(width)
    if position > positions[-1]:
        return data, syndrome, 0, 1
    return data ^ (1 << positions.index(position)), syndrome, 1, 0
