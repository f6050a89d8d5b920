"""Packed struct layouts of uaru_pkg, most significant field first, as declared."""


class Layout:
    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), (name, value)
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


SLOT = Layout(("valid", 1), ("key", 1), ("seq", 16), ("key_num", 32))
MAINT_REQ = Layout(("requester", 3), ("mem", 6), ("addr", 24), ("write", 1), ("raw", 1),
                   ("commit", 1), ("clear", 1), ("flip", 1), ("wcheck", 16), ("wdata", 512))
MAINT_HEAD = Layout(("valid", 1), ("min_seq", 16), ("req", MAINT_REQ.width))
MAINT_DONE = Layout(("valid", 1), ("seq", 16), ("key_num", 32))
MAINT_RSP = Layout(("valid", 1), ("requester", 3), ("mem", 6), ("addr", 24), ("err_corr", 1),
                   ("err_uncorr", 1), ("syndrome", 16), ("rcheck", 16), ("rdata", 512))
MAINT_PERF = Layout(("valid", 1), ("requester", 3), ("write", 1), ("commit", 1), ("seq", 16),
                    ("key_num", 32))
ECC_EVENT = Layout(("valid", 1), ("uncorr", 1), ("source", 2), ("mem", 6), ("addr", 24),
                   ("syndrome", 16))
INIT_BUS = Layout(("active", 1), ("addr", 24))

REQ_HOST, REQ_ROUTE, REQ_ACL, REQ_STATS, REQ_INJECT, REQ_REPAIR, REQ_SCRUB = range(7)
ECC_SRC_LOOKUP, ECC_SRC_MAINT, ECC_SRC_SCRUB = range(3)
MEM_BARRIER = 63


def seq_ge(a, b):
    return ((a - b) & 0xFFFF) < 0x8000
