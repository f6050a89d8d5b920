import random

from uaru_model.route_tables import (
    OP_ROUTE_ADD, OP_ROUTE_DEL, ST_OK, ST_TABLE_FULL, HostTable, crc32c,
)


def test_crc32c_check_value():
    assert crc32c(b"123456789") == 0xE3069283


def test_full_size_fill():
    """65,536 random host routes fit the full-size table with the default limits (DR-06)."""
    table = HostTable(12288)
    rng = random.Random(7)
    added = moves = 0
    while added < 65536:
        family = 0 if rng.random() < 0.6 else 1
        addr = rng.getrandbits(32) if family == 0 else rng.getrandbits(128)
        status, _, made, _ = table.command(OP_ROUTE_ADD, family, rng.randrange(256), addr, 1, 8, 64)
        assert status != ST_TABLE_FULL, f"TABLE_FULL after {added} routes"
        added += status == ST_OK
        moves += made
    assert len(table.routes()) == 65536 and moves


def test_moves_keep_routes_findable():
    """Every prefix of the write sequence of a small-table fill keeps every other route
    findable, and the commit is the last write."""
    table = HostTable(64)
    rng = random.Random(3)
    status = ST_OK
    while status != ST_TABLE_FULL:
        key = (0, 0, rng.getrandbits(32))
        before = table.copy()
        status, writes, _, _ = table.command(OP_ROUTE_ADD, *key, 5, 8, 64)
        if status != ST_OK:
            continue
        assert [commit for *_, commit in writes] == [False] * (len(writes) - 1) + [True]
        replay = before.copy()
        for way, bucket, slot, entry, _ in writes[:-1]:
            replay.slots[way][bucket][slot] = entry
            for route, places in before.routes().items():
                assert replay.lookup(*route) == {places[0][3]}
    routes = list(table.routes())
    for route in routes:
        assert table.command(OP_ROUTE_DEL, *route, 0, 8, 64)[0] == ST_OK
    assert not table.routes()
