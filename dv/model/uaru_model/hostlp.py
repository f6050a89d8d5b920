"""Host table and long-prefix table as the interface specification defines them."""

import zlib

from . import secded

HOST_SLOT_BITS = 156
LONG_PREFIX_BITS = 163
HOST_WAYS = 2
HOST_SLOTS = 4
MEM_HOST_SLOT0 = 15
MEM_LP_GOLDEN = 23
MEM_LP_ARRAY = 24
SIZES = {
    "full": {"host_buckets": 12288, "long_prefix": 128},
    "small": {"host_buckets": 64, "long_prefix": 16},
}

_CRC32C_TABLE = []
for _byte in range(256):
    _crc = _byte
    for _ in range(8):
        _crc = (_crc >> 1) ^ 0x82F63B78 if _crc & 1 else _crc >> 1
    _CRC32C_TABLE.append(_crc)


def crc32c(data):
    """CRC-32C (Castagnoli), reflected, initial value and final XOR 0xFFFFFFFF."""
    crc = 0xFFFFFFFF
    for byte in data:
        crc = _CRC32C_TABLE[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


def host_message(family, vrf, addr):
    """The 18 hashed bytes: family, VRF, then the address most significant byte first."""
    if family == 0:
        addr &= 0xFFFFFFFF
    return bytes([family & 1, vrf & 0xFF]) + (addr & ((1 << 128) - 1)).to_bytes(16, "big")


def host_buckets(family, vrf, addr, buckets):
    """(bucket of way 0, bucket of way 1)."""
    message = host_message(family, vrf, addr)
    h0 = zlib.crc32(message)
    h1 = crc32c(message)
    return (h0 * buckets) >> 32, (h1 * buckets) >> 32


def host_slot_mem(way, slot):
    return MEM_HOST_SLOT0 + HOST_SLOTS * way + slot


def host_slot(family, vrf, addr, result, valid=1):
    """host_slot_t: valid 155, family 154, VRF 153:146, route result 145:128, address 127:0."""
    if family == 0:
        addr &= 0xFFFFFFFF
    return (valid << 155) | ((family & 1) << 154) | ((vrf & 0xFF) << 146) | ((result & 0x3FFFF) << 128) | addr


def unpack_host_slot(word):
    return {
        "valid": (word >> 155) & 1,
        "family": (word >> 154) & 1,
        "vrf": (word >> 146) & 0xFF,
        "result": (word >> 128) & 0x3FFFF,
        "addr": word & ((1 << 128) - 1),
    }


def lp_entry(vrf, length, prefix, result, valid=1):
    """lp_entry_t: valid 162, VRF 161:154, length 153:146, route result 145:128, prefix 127:0
    with the bits beyond the length cleared."""
    prefix &= ((1 << 128) - 1) ^ ((1 << (128 - length)) - 1)
    return (valid << 162) | ((vrf & 0xFF) << 154) | ((length & 0xFF) << 146) | ((result & 0x3FFFF) << 128) | prefix


def unpack_lp_entry(word):
    return {
        "valid": (word >> 162) & 1,
        "vrf": (word >> 154) & 0xFF,
        "length": (word >> 146) & 0xFF,
        "result": (word >> 128) & 0x3FFFF,
        "prefix": word & ((1 << 128) - 1),
    }


def host_lookup(read_word, family, vrf, addr, buckets):
    """(error, hit, route result) of the host table.

    read_word(mem, addr) returns the stored (data, check). Any uncorrectable slot of the
    two buckets is an error; otherwise the lowest matching slot (way 0 slot 0 first) wins.
    """
    if family == 0:
        addr &= 0xFFFFFFFF
    error = False
    hit = None
    for way, bucket in enumerate(host_buckets(family, vrf, addr, buckets)):
        for slot in range(HOST_SLOTS):
            data, check = read_word(host_slot_mem(way, slot), bucket)
            value, _, _, bad = secded.decode(data, check, HOST_SLOT_BITS)
            if bad:
                error = True
                continue
            entry = unpack_host_slot(value)
            if hit is None and entry["valid"] and (entry["family"], entry["vrf"], entry["addr"]) == (family, vrf, addr):
                hit = entry["result"]
    if error:
        return True, False, 0
    return False, hit is not None, hit or 0


def lp_match(value, vrf, addr):
    """Whether a decoded entry matches an IPv6 address of the VRF."""
    entry = unpack_lp_entry(value)
    length = entry["length"]
    if not entry["valid"] or entry["vrf"] != vrf or not 65 <= length <= 127:
        return False
    mask = ((1 << 128) - 1) ^ ((1 << (128 - length)) - 1)
    return (addr & mask) == entry["prefix"]


def lp_lookup(read_word, vrf, addr, entries):
    """(error, hit, length, route result, [(index, uncorrectable, syndrome) of every entry with
    an error]) of the long-prefix compare for an IPv6 key. The longest match wins, and the
    lowest index among equal lengths."""
    error = False
    errors = []
    best = None
    for index in range(entries):
        data, check = read_word(MEM_LP_ARRAY, index)
        value, syndrome, corrected, bad = secded.decode(data, check, LONG_PREFIX_BITS)
        if bad or corrected:
            errors.append((index, bad, syndrome))
        if bad:
            error = True
            continue
        if lp_match(value, vrf, addr):
            entry = unpack_lp_entry(value)
            if best is None or entry["length"] > best[0]:
                best = (entry["length"], entry["result"])
    if best is None:
        return error, False, 0, 0, errors
    return error, True, best[0], best[1], errors
