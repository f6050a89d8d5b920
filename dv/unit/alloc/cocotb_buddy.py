"""Random and directed allocation sequences against the buddy model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from buddy_model import NUM_ORDER, BuddyModel

ALLOC_LIMIT = 10  # cycles from acceptance to response, with margin over the design's 8
READY_LIMIT = 96
REFILL_CYCLES = 10  # one refill, idle to idle



async def transfer(dut, valid, ready):
    """Hold valid from a falling edge until a rising edge with ready, then drop it."""
    valid.value = 1
    for _ in range(READY_LIMIT):
        await Timer(100, unit="ps")
        if int(ready.value):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            valid.value = 0
            return
        await FallingEdge(dut.clk)
    raise AssertionError("request never accepted")


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.engine_alloc_req_valid.value = 0
    dut.engine_alloc_req_order.value = 0
    dut.engine_alloc_req_reserve.value = 0
    dut.engine_alloc_free_valid.value = 0
    dut.engine_alloc_free_addr.value = 0
    dut.engine_alloc_free_order.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    depth = int(dut.Depth.value)
    for _ in range(depth // 64 + 4):
        await RisingEdge(dut.clk)
        if int(dut.alloc_engine_ready.value):
            break
    assert int(dut.alloc_engine_ready.value), "allocator not ready after Depth/64 cycles"
    await FallingEdge(dut.clk)
    return BuddyModel(depth)


async def sync_reserves(dut, model):
    """Wait until the allocator has been idle for two cycles, then take over the reserves it
    refilled. Every reserve the pool could refill must have been refilled by then. Returns
    the cycles waited."""
    idle = 0
    waited = 0
    while idle < 2:
        assert waited < READY_LIMIT + REFILL_CYCLES * NUM_ORDER, "allocator never settled"
        idle = idle + 1 if int(dut.alloc_engine_free_ready.value) else 0
        await FallingEdge(dut.clk)
        waited += 1
    valid = int(dut.reserve_valid_q.value)
    for order in range(NUM_ORDER):
        if model.reserves[order] is None and (valid >> order) & 1:
            model.refill(order, int(dut.reserve_addr_q[order].value))
    assert not model.refillable(), f"reserves {model.refillable()} not refilled"
    for order in range(NUM_ORDER):
        assert ((valid >> order) & 1) == (model.reserves[order] is not None), order
        if model.reserves[order] is not None:
            assert int(dut.reserve_addr_q[order].value) == model.reserves[order], order
    return waited


async def alloc(dut, model, order, reserve):
    """One allocation, checked against the model. Returns the address or None."""
    await sync_reserves(dut, model)
    source = model.expect_alloc(order, reserve)
    dut.engine_alloc_req_order.value = order
    dut.engine_alloc_req_reserve.value = int(reserve)
    await transfer(dut, dut.engine_alloc_req_valid, dut.alloc_engine_req_ready)
    for _ in range(ALLOC_LIMIT):
        if int(dut.alloc_engine_rsp_valid.value):
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError("no allocation response within the bound")
    ok = int(dut.alloc_engine_rsp_ok.value)
    if source == "fail":
        assert not ok, f"order {order} reserve {reserve}: expected out of memory"
        return None
    assert ok, f"order {order} reserve {reserve}: out of memory with a {source} block left"
    addr = int(dut.alloc_engine_rsp_addr.value)
    model.take(addr, order, source)
    return addr


async def free(dut, model, addr):
    await sync_reserves(dut, model)
    order = model.give_back(addr)
    dut.engine_alloc_free_addr.value = addr
    dut.engine_alloc_free_order.value = order
    await transfer(dut, dut.engine_alloc_free_valid, dut.alloc_engine_free_ready)


async def settle_and_count(dut, model):
    await sync_reserves(dut, model)
    assert int(dut.alloc_csr_free_words.value) == model.free_words(), (
        f"free words {int(dut.alloc_csr_free_words.value)}, model {model.free_words()}")


@cocotb.test()
async def initial_state(dut):
    """After reset the whole bank is free except the reserves, and the reserves are exact."""
    model = await start(dut)
    await settle_and_count(dut, model)
    depth = model.depth
    assert model.free_words() == depth - 127
    blocks = []
    while True:
        addr = await alloc(dut, model, 6, False)
        if addr is None:
            break
        blocks.append(addr)
    assert len(blocks) == (depth - 128) // 64
    assert await alloc(dut, model, 0, False) is not None  # word 127
    assert await alloc(dut, model, 0, False) is None
    for order in range(NUM_ORDER):
        assert await alloc(dut, model, order, True) is not None
        assert await alloc(dut, model, order, True) is None
    await settle_and_count(dut, model)
    assert model.free_words() == 0


async def random_run(dut, seed, steps, reserve_rate, free_rate):
    rng = random.Random(seed)
    model = await start(dut)
    failures = 0
    for step in range(steps):
        if model.owned and rng.random() < free_rate:
            await free(dut, model, rng.choice(list(model.owned)))
        else:
            order = rng.choices(range(NUM_ORDER), weights=[8, 6, 5, 4, 3, 2, 2])[0]
            if await alloc(dut, model, order, rng.random() < reserve_rate) is None:
                failures += 1
        if rng.random() < 0.3:
            await ClockCycles(dut.clk, rng.randint(1, 4))
            await FallingEdge(dut.clk)
        if step % 16 == 0:
            await settle_and_count(dut, model)
    for addr in list(model.owned):
        await free(dut, model, addr)
    await settle_and_count(dut, model)
    assert all(model.reserves[order] is not None for order in range(NUM_ORDER))
    assert model.free_words() == model.depth - 127
    return failures


@cocotb.test()
async def random_fill_and_drain(dut):
    """Alloc-heavy random mix that reaches exhaustion, then frees everything."""
    failures = await random_run(dut, 1, 1500, 0.2, 0.35)
    assert failures > 0, "the run never reached out of memory"


@cocotb.test()
async def random_balanced(dut):
    """Balanced random mix with frequent reserve requests."""
    await random_run(dut, 2, 1500, 0.5, 0.5)


@cocotb.test()
async def free_and_alloc_together(dut):
    """A free offered with an allocation goes first, and both complete."""
    model = await start(dut)
    first = await alloc(dut, model, 0, False)
    await sync_reserves(dut, model)
    order = model.give_back(first)
    source = model.expect_alloc(0, False)
    dut.engine_alloc_free_valid.value = 1
    dut.engine_alloc_free_addr.value = first
    dut.engine_alloc_free_order.value = order
    dut.engine_alloc_req_valid.value = 1
    dut.engine_alloc_req_order.value = 0
    dut.engine_alloc_req_reserve.value = 0
    await Timer(100, unit="ps")
    assert int(dut.alloc_engine_free_ready.value) == 1
    assert int(dut.alloc_engine_req_ready.value) == 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.engine_alloc_free_valid.value = 0
    await transfer(dut, dut.engine_alloc_req_valid, dut.alloc_engine_req_ready)
    for _ in range(ALLOC_LIMIT):
        if int(dut.alloc_engine_rsp_valid.value):
            break
        await FallingEdge(dut.clk)
    assert int(dut.alloc_engine_rsp_ok.value)
    model.take(int(dut.alloc_engine_rsp_addr.value), 0, source)
    await settle_and_count(dut, model)


@cocotb.test()
async def reserve_refill(dut):
    """A delete takes a reserve at exhaustion, and the next freed block of that order refills it."""
    model = await start(dut)
    while await alloc(dut, model, 0, False) is not None:
        pass
    taken = await alloc(dut, model, 0, True)
    assert taken is not None
    assert await alloc(dut, model, 0, True) is None
    victim = next(addr for addr, order in model.owned.items() if order == 0 and addr != taken)
    await free(dut, model, victim)
    await settle_and_count(dut, model)
    assert model.reserves[0] == victim
    assert await alloc(dut, model, 0, False) is None
    assert await alloc(dut, model, 0, True) == victim


DELETE_BOUND = REFILL_CYCLES * NUM_ORDER + ALLOC_LIMIT  # cycles from request to response


def record_refills(dut, model):
    """Take over the reserves the allocator refilled, each checked for legality."""
    valid = int(dut.reserve_valid_q.value)
    for order in range(NUM_ORDER):
        if model.reserves[order] is None and (valid >> order) & 1:
            model.refill(order, int(dut.reserve_addr_q[order].value))


async def timed_alloc(dut, model, order, reserve):
    """An allocation offered right after the previous operation, without waiting for the
    allocator to settle. Checked against the model. Returns the address (or None) and the
    cycles from the request to the response."""
    dut.engine_alloc_req_order.value = order
    dut.engine_alloc_req_reserve.value = int(reserve)
    dut.engine_alloc_req_valid.value = 1
    cycles = 0
    while True:
        await Timer(100, unit="ps")
        accepted = int(dut.alloc_engine_req_ready.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        cycles += 1
        if accepted:
            break
        assert cycles < DELETE_BOUND, "request not accepted within the bound"
    dut.engine_alloc_req_valid.value = 0
    while not int(dut.alloc_engine_rsp_valid.value):
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles <= DELETE_BOUND, "no response within the bound"
    # refills go ahead of the request, so the model takes them first
    record_refills(dut, model)
    source = model.expect_alloc(order, reserve)
    if not int(dut.alloc_engine_rsp_ok.value):
        assert source == "fail", f"order {order}: out of memory with a {source} block left"
        return None, cycles
    addr = int(dut.alloc_engine_rsp_addr.value)
    model.take(addr, order, source)
    return addr, cycles


@cocotb.test()
async def deletes_at_exhaustion(dut):
    """Fill the bank to out of memory, then run deletes. Each takes one block of some order
    and frees an owned block of that order or larger, which the engine hands back after
    its grace period. Every delete gets its block within the bound, also when the freed
    block is larger than the one taken."""
    rng = random.Random(11)
    model = await start(dut)
    # blocks of mixed sizes, then every word left
    misses = 0
    while misses < 8:
        if await alloc(dut, model, rng.choice(range(5)), False) is None:
            misses += 1
    while await alloc(dut, model, 0, False) is not None:
        pass
    await settle_and_count(dut, model)
    assert model.free_words() == 0
    worst = 0
    larger = 0
    refills_before = model.split_refills
    for step in range(60):
        # most deletes meet a full bank again, as inserts keep taking what is freed
        if step and rng.random() < 0.7:
            while await alloc(dut, model, 0, False) is not None:
                pass
        largest = max(model.owned.values())
        order = rng.choice(range(largest + 1))
        addr, cycles = await timed_alloc(dut, model, order, True)
        assert addr is not None, f"delete {step}: order {order} out of memory"
        worst = max(worst, cycles)
        candidates = [owned for owned, size in model.owned.items()
                      if size >= order and owned != addr]
        bigger = [owned for owned in candidates if model.owned[owned] > order]
        victim = rng.choice(bigger if bigger and rng.random() < 0.6 else candidates)
        larger += model.owned[victim] > order
        await ClockCycles(dut.clk, rng.randint(0, 3))
        await FallingEdge(dut.clk)
        await free(dut, model, victim)
        await FallingEdge(dut.clk)
    splits = model.split_refills - refills_before
    dut._log.info("60 deletes at exhaustion, %d freed a larger block, %d refills split a "
                  "larger block, worst %d cycles", larger, splits, worst)
    if model.depth > 128:
        assert larger > 10 and splits > 5
    assert worst <= DELETE_BOUND
