"""SECDED reference written from the code definition: extended Hamming, check bit i at
codeword position 2**i, data bits in the other positions in order, overall parity last."""


def hamming_bits(width):
    r = 1
    while 2**r < width + r + 1:
        r += 1
    return r


def data_positions(width):
    positions = []
    position = 0
    while len(positions) < width:
        position += 1
        if bin(position).count("1") != 1:
            positions.append(position)
    return positions


def codeword(data, width):
    """Codeword as a dict position -> bit, position 0 holding the overall parity."""
    r = hamming_bits(width)
    positions = data_positions(width)
    bits = {position: (data >> index) & 1 for index, position in enumerate(positions)}
    for i in range(r):
        bits[1 << i] = 0
        for position in positions:
            if position & (1 << i):
                bits[1 << i] ^= bits[position]
    bits[0] = sum(bits.values()) & 1
    return bits


def encode(data, width):
    """Stored check field: bit i is c_i, bit r the overall parity."""
    r = hamming_bits(width)
    bits = codeword(data, width)
    check = sum(bits[1 << i] << i for i in range(r))
    return check | (bits[0] << r)


def flip(data, check, width, position):
    """Flip one codeword position of a (data, check) pair."""
    r = hamming_bits(width)
    if position == 0:
        return data, check ^ (1 << r)
    if bin(position).count("1") == 1:
        return data, check ^ position
    return data ^ (1 << data_positions(width).index(position)), check


def code_length(width):
    return width + hamming_bits(width) + 1


def decode(data, check, width):
    """(corrected data, syndrome, corrected, uncorrectable) of a stored (data, check) pair."""
    r = hamming_bits(width)
    hamming = (encode(data, width) ^ check) & ((1 << r) - 1)
    parity = (bin(data).count("1") + bin(check).count("1")) & 1
    syndrome = hamming | (parity << r)
    if syndrome == 0:
        return data, 0, 0, 0
    if not parity:
        return data, syndrome, 0, 1
    if hamming > code_length(width) - 1:
        return data, syndrome, 0, 1
    if hamming == 0 or bin(hamming).count("1") == 1:
        return data, syndrome, 1, 0
    index = data_positions(width).index(hamming)
    return data ^ (1 << index), syndrome, 1, 0
