"""Table loader and random table and key generators for the top-level tests.

The loader programs next hops, ECMP groups and member slots, and routes through real
commands on the command port, so the model follows every change through the scoreboard.
"""

from dataclasses import dataclass, field

from acl_tree import key_for_rule
from uaru_model import (
    Key,
    ecmp_group,
    ecmp_member,
    host_buckets,
    next_hop_entry,
    nh_write,
    prefix_from_top,
    route_add,
)
from uaru_model.consts import ADDR_BITS, FAMILY_IPV4, FAMILY_IPV6, KIND_ECMP, KIND_NEXT_HOP, ST_OK


@dataclass
class Route:
    """One route. prefix is the full-width value with zeros below the length."""

    vrf: int
    family: int
    length: int
    prefix: int
    kind: int = KIND_NEXT_HOP
    index: int = 0

    def add(self, tag=0):
        return route_add(self.vrf, self.family, self.length, self.prefix, self.kind, self.index, tag)

    def ident(self):
        return (self.vrf, self.family, self.length, self.prefix)


@dataclass
class TablePlan:
    """Next hops, groups and routes to load. groups maps a group index to its member list
    (next-hop indexes, repeated for weight), laid out from slot_base."""

    next_hops: dict = field(default_factory=dict)
    groups: dict = field(default_factory=dict)
    slot_bases: dict = field(default_factory=dict)
    routes: list = field(default_factory=list)


# RANDOM TABLES
IPV4_AGGREGATES = [(10 << 24, 8), ((172 << 24) | (16 << 16), 12), ((192 << 24) | (168 << 16), 16), (100 << 24 | 64 << 16, 10)]
IPV6_AGGREGATES = [(0x2001_0DB8 << 96, 32), (0x2A00_1450 << 96, 29), (0xFD00 << 112, 8)]


def ipv4_length(rng):
    draw = rng.random()
    if draw < 0.55:
        return 24
    if draw < 0.65:
        return 23
    if draw < 0.85:
        return rng.randint(20, 22)
    if draw < 0.97:
        return rng.randint(8, 19)
    return rng.randint(25, 31)


def ipv6_length(rng):
    draw = rng.random()
    if draw < 0.45:
        return 48
    if draw < 0.60:
        return 32
    if draw < 0.80:
        return rng.choice([36, 40, 44])
    if draw < 0.90:
        return rng.randint(29, 31)
    return rng.choice([56, 64, rng.randint(1, 64)])


def random_prefix(rng, family, length):
    """A prefix of the given length, mostly under one of the aggregates."""
    width = ADDR_BITS[family]
    aggregates = IPV4_AGGREGATES if family == FAMILY_IPV4 else IPV6_AGGREGATES
    value = rng.getrandbits(width)
    if rng.random() < 0.9:
        base, base_length = rng.choice(aggregates)
        if base_length <= length:
            low = width - base_length
            value = base | (value & ((1 << low) - 1))
    keep = width - length
    return (value >> keep) << keep if length else 0


def random_next_hop(rng):
    return next_hop_entry(
        egress_port=rng.getrandbits(8),
        rewrite_idx=rng.getrandbits(16),
        drop=int(rng.random() < 0.05),
        punt=int(rng.random() < 0.05),
    )


def random_plan(rng, prefixes, vrfs, next_hops=512, groups=100, ipv6=True, ipv6_share=0.3, empty_groups=2):
    """A table of about prefixes routes spread over vrfs, with a /0 route in every other
    VRF, next hops 1 to next_hops and groups 0 to groups - 1 (empty_groups of them with
    no members)."""
    plan = TablePlan()
    for index in range(1, next_hops + 1):
        plan.next_hops[index] = random_next_hop(rng)
    slot = 0
    for group in range(groups):
        if group < empty_groups:
            members = []
        else:
            distinct = rng.choice([1, 2, 3, 4, 8, rng.randint(2, 64)])
            members = []
            for _ in range(distinct):
                members += [rng.randint(1, next_hops)] * rng.choice([1, 1, 2, 3])
            members = members[:64]
        plan.groups[group] = members
        plan.slot_bases[group] = slot
        slot += len(members)

    seen = set()
    for position, vrf in enumerate(vrfs):
        if position % 2 == 0:
            for family in (FAMILY_IPV4, FAMILY_IPV6) if ipv6 else (FAMILY_IPV4,):
                plan.routes.append(_route(rng, vrf, family, 0, 0, next_hops, groups))
                seen.add((vrf, family, 0, 0))
    while len(plan.routes) < prefixes:
        vrf = vrfs[0] if rng.random() < 0.5 else rng.choice(vrfs)
        family = FAMILY_IPV6 if ipv6 and rng.random() < ipv6_share else FAMILY_IPV4
        length = ipv4_length(rng) if family == FAMILY_IPV4 else ipv6_length(rng)
        prefix = random_prefix(rng, family, length)
        ident = (vrf, family, length, prefix)
        if ident in seen:
            continue
        seen.add(ident)
        plan.routes.append(_route(rng, vrf, family, length, prefix, next_hops, groups))
    return plan


def _route(rng, vrf, family, length, prefix, next_hops, groups):
    if groups and rng.random() < 0.3:
        return Route(vrf, family, length, prefix, KIND_ECMP, rng.randrange(groups))
    return Route(vrf, family, length, prefix, KIND_NEXT_HOP, rng.randint(1, next_hops))


# KEYS
class KeyMaker:
    """Random keys aimed at a route set.

    Most keys fall inside a route (and so often inside a longer one nested in it), the
    rest are random addresses. classes lists the ingress classes to draw from. Tags count
    up from 0. Some IPv4 keys carry junk in address bits 127:32, which the block ignores.
    """

    def __init__(self, rng, routes, vrfs, classes=(0,), ipv6=True, hit_share=0.85, junk_share=0.1):
        self.rng = rng
        self.routes = list(routes)
        self.vrfs = list(vrfs)
        self.classes = list(classes)
        self.ipv6 = ipv6
        self.hit_share = hit_share
        self.junk_share = junk_share
        self.hot = []
        self.hot_share = 0.0
        self.tag = 0
        if not ipv6:
            self.routes = [route for route in self.routes if route.family == FAMILY_IPV4]

    def aim_at(self, routes, share):
        """Send share of the keys into routes (for example the ones being changed)."""
        self.hot = list(routes)
        self.hot_share = share

    def __call__(self):
        rng = self.rng
        if self.hot and rng.random() < self.hot_share:
            route = rng.choice(self.hot)
        elif self.routes and rng.random() < self.hit_share:
            route = rng.choice(self.routes)
        else:
            route = None
        if route is not None:
            family = route.family
            if not self.ipv6 and family == FAMILY_IPV6:
                family = FAMILY_IPV4
                route = None
        else:
            family = FAMILY_IPV6 if self.ipv6 and rng.random() < 0.3 else FAMILY_IPV4
        width = ADDR_BITS[family]
        if route is not None:
            low = width - route.length
            address = route.prefix | (rng.getrandbits(low) if low else 0)
            vrf = route.vrf
        else:
            address = rng.getrandbits(width)
            vrf = rng.choice(self.vrfs)
        if family == FAMILY_IPV4 and rng.random() < self.junk_share:
            address |= rng.getrandbits(96) << 32
        key = Key(
            tag=self.tag & 0xFFFF,
            ingress_class=rng.choice(self.classes),
            family=family,
            vrf=vrf,
            pkt_len=rng.randint(64, 9000),
            src_addr=rng.getrandbits(width),
            dst_addr=address,
            proto=rng.choice([6, 17, 1, 47, rng.getrandbits(8)]),
            src_port=rng.getrandbits(16),
            dst_port=rng.choice([80, 443, 53, rng.getrandbits(16)]),
            dscp=rng.getrandbits(6),
            tcp_flags=rng.getrandbits(8),
        )
        self.tag += 1
        return key


# LOADER
class TableLoader:
    """Programs a TablePlan through commands and checks that each completes OK."""

    def __init__(self, env, batch=64):
        self.env = env
        self.batch = batch
        self.tag = 0x8000

    def _tagged(self, command):
        command.tag = self.tag & 0xFFFF
        self.tag += 1
        return command

    async def run(self, commands, require_ok=True):
        """Send commands in batches and wait for all completions. Returns the records.
        With require_ok, a status other than OK fails the test."""
        records = []
        for start in range(0, len(commands), self.batch):
            chunk = [self._tagged(command) for command in commands[start : start + self.batch]]
            records += await self.env.run_commands(chunk)
        if require_ok:
            failed = [record for record in records if record.completion.status != ST_OK]
            if failed:
                record = failed[0]
                raise AssertionError(
                    f"{len(failed)} load commands failed, first {record.command} gave {record.completion.status_name}"
                )
        return records

    async def next_hops(self, entries):
        return await self.run([nh_write(index, entry) for index, entry in sorted(entries.items())])

    async def groups(self, groups, slot_bases):
        commands = []
        for group, members in sorted(groups.items()):
            base = slot_bases[group]
            for offset, member in enumerate(members):
                commands.append(ecmp_member(base + offset, member))
            commands.append(ecmp_group(group, base, len(members)))
        return await self.run(commands)

    async def routes(self, routes, require_ok=True):
        return await self.run([route.add() for route in routes], require_ok)

    async def load(self, plan):
        """Next hops, then groups and members, then routes."""
        await self.next_hops(plan.next_hops)
        await self.groups(plan.groups, plan.slot_bases)
        await self.routes(plan.routes)


def route_from_top(vrf, family, length, top, kind=KIND_NEXT_HOP, index=0):
    return Route(vrf, family, length, prefix_from_top(family, length, top), kind, index)


# HOST AND LONG-PREFIX ROUTES
def host_route(rng, vrf, family, next_hops, groups=0):
    """A /32 or /128 route under one of the aggregates."""
    length = ADDR_BITS[family]
    return _route(rng, vrf, family, length, random_prefix(rng, family, length), next_hops, groups)


def long_prefix_route(rng, vrf, next_hops, groups=0):
    """An IPv6 route of length 65 to 127."""
    length = rng.randint(65, 127)
    return _route(rng, vrf, FAMILY_IPV6, length, random_prefix(rng, FAMILY_IPV6, length), next_hops, groups)


def add_exact_routes(rng, plan, vrfs, hosts4, hosts6, long_prefixes, next_hops, groups):
    """Add host and long-prefix routes to a plan, some nested under its trie routes."""
    seen = {route.ident() for route in plan.routes}
    trie = [route for route in plan.routes if 0 < route.length]

    def unique(make):
        while True:
            route = make()
            if route.ident() not in seen:
                seen.add(route.ident())
                return route

    def under(route, length):
        # A longer prefix inside an existing route, so the longer route must win.
        width = ADDR_BITS[route.family]
        low = width - route.length
        prefix = route.prefix | (rng.getrandbits(low) if low else 0)
        prefix = (prefix >> (width - length)) << (width - length)
        return _route(rng, route.vrf, route.family, length, prefix, next_hops, groups)

    for family, count in ((FAMILY_IPV4, hosts4), (FAMILY_IPV6, hosts6)):
        nested = [route for route in trie if route.family == family]
        for _ in range(count):
            if nested and rng.random() < 0.5:
                plan.routes.append(unique(lambda: under(rng.choice(nested), ADDR_BITS[family])))
            else:
                plan.routes.append(unique(lambda: host_route(rng, rng.choice(vrfs), family, next_hops, groups)))
    nested6 = [route for route in trie if route.family == FAMILY_IPV6]
    for _ in range(long_prefixes):
        if nested6 and rng.random() < 0.5:
            plan.routes.append(unique(lambda: under(rng.choice(nested6), rng.randint(65, 127))))
        else:
            plan.routes.append(unique(lambda: long_prefix_route(rng, rng.choice(vrfs), next_hops, groups)))
    return plan


def colliding_host_addresses(rng, vrf, buckets, ways0, ways1, count, limit=2_000_000):
    """IPv4 /32 addresses of vrf whose way-0 bucket is in ways0 and way-1 bucket in ways1,
    so that they compete for the 4 * (len(ways0) + len(ways1)) slots of those buckets."""
    found = []
    for _ in range(limit):
        address = (10 << 24) | rng.getrandbits(24)
        way0, way1 = host_buckets(vrf, FAMILY_IPV4, address, buckets)
        if way0 in ways0 and way1 in ways1 and address not in found:
            found.append(address)
            if len(found) == count:
                return found
    raise AssertionError(f"only {len(found)} colliding host addresses found")


# KEYS FOR ROUTES AND ACL RULES
class MixedKeyMaker:
    """Keys from a route KeyMaker and keys inside ACL rules, in the given share.

    acl_sets maps a family to (rules, classes): keys aimed at a rule take one of the classes.
    """

    def __init__(self, rng, route_maker, acl_sets, acl_share, vrfs):
        self.rng = rng
        self.route_maker = route_maker
        self.acl_sets = acl_sets
        self.acl_share = acl_share
        self.vrfs = list(vrfs)
        self.hot_rules = []
        self.hot_share = 0.0

    def aim_at_rules(self, rules, share, classes):
        self.hot_rules = [(rule, classes) for rule in rules]
        self.hot_share = share

    def __call__(self):
        rng = self.rng
        key = self.route_maker()
        if self.hot_rules and rng.random() < self.hot_share:
            rule, classes = rng.choice(self.hot_rules)
        elif self.acl_sets and rng.random() < self.acl_share:
            rules, classes = self.acl_sets[rng.choice(sorted(self.acl_sets))]
            rule = rng.choice(rules)
        else:
            return key
        return key_for_rule(rng, rule, tag=key.tag, vrf=rng.choice(self.vrfs), ingress_class=rng.choice(classes))


# ACL TABLES
async def load_acl(loader, tree):
    """Write a tree's rule lanes and nodes, then its root."""
    return await loader.run(tree.commands())
