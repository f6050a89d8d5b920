"""Random and directed allocation sequences against the buddy model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from buddy_model import NUM_ORDER, BuddyModel

ALLOC_LIMIT = 8  # cycles from acceptance to response, with margin over the design's 6
READY_LIMIT = 64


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


async def alloc(dut, model, order, reserve):
    """One allocation, checked against the model. Returns the address or None."""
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
    order = model.give_back(addr)
    dut.engine_alloc_free_addr.value = addr
    dut.engine_alloc_free_order.value = order
    await transfer(dut, dut.engine_alloc_free_valid, dut.alloc_engine_free_ready)


async def settle_and_count(dut, model):
    for _ in range(READY_LIMIT):
        if int(dut.alloc_engine_free_ready.value):
            break
        await FallingEdge(dut.clk)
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
