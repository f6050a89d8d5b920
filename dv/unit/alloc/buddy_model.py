"""Reference model of one bank allocator: free words, delete reserves and handed-out blocks."""

NUM_ORDER = 7
SUPER_WORDS = 64


def initial_reserves():
    """Order 6 fills words 0-63, orders 5 to 0 fill words 64-126."""
    reserves = {6: 0}
    for order in range(6):
        reserves[order] = 2 * SUPER_WORDS - (2 << order)
    return reserves


class BuddyModel:
    def __init__(self, depth):
        self.depth = depth
        self.reserves = initial_reserves()
        self.free = [True] * depth
        for order, base in self.reserves.items():
            for word in range(base, base + (1 << order)):
                self.free[word] = False
        self.owned = {}
        self.split_refills = 0  # refills that split a larger free block

    def free_words(self):
        return sum(self.free)

    def pool_has(self, order):
        size = 1 << order
        return any(all(self.free[base:base + size]) for base in range(0, self.depth, size))

    def expect_alloc(self, order, reserve):
        """'pool', 'reserve' or 'fail': where the next block of this order must come from."""
        if self.pool_has(order):
            return "pool"
        if reserve and self.reserves.get(order) is not None:
            return "reserve"
        return "fail"

    def take(self, addr, order, source):
        """Record a block handed out, after checking that it may be."""
        size = 1 << order
        assert addr % size == 0, f"block {addr:#x} of order {order} is not aligned"
        assert addr + size <= self.depth, f"block {addr:#x} of order {order} is outside the bank"
        if source == "pool":
            assert all(self.free[addr:addr + size]), f"block {addr:#x}/{order} was not free"
            for word in range(addr, addr + size):
                self.free[word] = False
        else:
            assert addr == self.reserves[order], f"reserve of order {order} was expected"
            self.reserves[order] = None
        self.owned[addr] = order

    def give_back(self, addr):
        """A block returns: it refills its order's reserve if that is gone."""
        order = self.owned.pop(addr)
        if self.reserves[order] is None:
            self.reserves[order] = addr
        else:
            for word in range(addr, addr + (1 << order)):
                self.free[word] = True
        return order

    def refillable(self):
        """Orders whose reserve is gone while the pool holds a block that large or larger."""
        return [order for order in range(NUM_ORDER)
                if self.reserves[order] is None and self.pool_has(order)]

    def free_block_order(self, addr, order):
        """Order of the largest aligned free block that holds the block at addr."""
        best = order
        for larger in range(order + 1, NUM_ORDER):
            size = 1 << larger
            base = addr - addr % size
            if base + size <= self.depth and all(self.free[base:base + size]):
                best = larger
        return best

    def refill(self, order, addr):
        """The allocator took a block of the pool for a missing reserve."""
        size = 1 << order
        assert self.reserves[order] is None, f"order {order} reserve was not missing"
        assert addr % size == 0, f"reserve {addr:#x} of order {order} is not aligned"
        assert all(self.free[addr:addr + size]), f"reserve {addr:#x}/{order} was not free"
        self.split_refills += self.free_block_order(addr, order) > order
        for word in range(addr, addr + size):
            self.free[word] = False
        self.reserves[order] = addr
