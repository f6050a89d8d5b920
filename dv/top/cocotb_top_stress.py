"""Long mixed run on the small build: keys, every table command, CSR traffic and planted
single-bit errors all at once, checked by the model and the scoreboard."""

import os

import cocotb

from acl_tree import AclBuildError, AclSpace, AclTreeBuilder, random_rules, rebuilt_rules
from builder import (
    KeyMaker,
    MixedKeyMaker,
    Route,
    TableLoader,
    add_exact_routes,
    colliding_host_addresses,
    host_route,
    ipv4_length,
    ipv6_length,
    load_acl,
    long_prefix_route,
    random_next_hop,
    random_plan,
    random_prefix,
)
from env import UaruEnv, ready_bursts, ready_random, stimulus_random
from review_support import (
    child_address,
    errlog_entry,
    hold_pattern,
    internal_bit,
    key_to,
    node_fields,
    single_bit_syndrome,
    stride_value,
)
from uaru_model import (
    acl_switch,
    host_buckets,
    counter_read,
    ecmp_group,
    ecmp_member,
    malformed,
    mem_inject,
    mem_read,
    mem_write,
    nh_write,
    profile_word,
    route_del,
    route_mod,
    route_raw,
    secded,
    sync,
)
from uaru_model.acl import AclAction
from uaru_model.model import route_kind_of_length
from uaru_model.consts import (
    ADDR_BITS,
    ALL_UNITS,
    CSR_BUBBLES,
    CSR_CONTROL,
    CSR_ECC_CORRECTED,
    CSR_ECC_UNCORRECTABLE,
    CSR_ERRLOG_ENTRY0,
    CSR_ERRLOG_ENTRY1,
    CSR_ERRLOG_POP,
    CSR_ERRLOG_STATUS,
    CSR_HOST_ROUTES,
    CSR_IRQ_ENABLE,
    CSR_IRQ_STATUS,
    CSR_LONG_PREFIX_ROUTES,
    CSR_MOVE_LIMIT,
    CSR_SCRUB_CONTROL,
    CSR_SCRUB_INTERVAL,
    CSR_SCRUB_PASSES,
    CSR_SCRUB_TIMER,
    CSR_STATUS,
    FAMILY_IPV4,
    FAMILY_IPV6,
    KIND_ECMP,
    KIND_NEXT_HOP,
    LATENCY,
    MEM_ACL_L2,
    MEM_ACL_LANE0,
    MEM_ACL_ROOT,
    MEM_ECMP_GROUP,
    MEM_ECMP_MEMBER,
    MEM_HOST_SLOT0,
    MEM_LP_ARRAY,
    MEM_LP_GOLDEN,
    MEM_NEXT_HOP,
    MEM_NH_COUNTER,
    MEM_ROUTE_RESULT,
    MEM_RULE_COUNTER,
    MEM_TRIE_ROOT,
    OP_ACL_NODE,
    OP_ACL_ROOT,
    OP_ACL_RULE,
    OP_ACL_SWITCH,
    OP_COUNTER_READ,
    OP_ECMP_GROUP,
    OP_ECMP_MEMBER,
    OP_MEM_INJECT,
    OP_MEM_WRITE,
    OP_NH_WRITE,
    OP_ROUTE_ADD,
    OP_ROUTE_DEL,
    OP_ROUTE_MOD,
    RES_BYPASS,
    RES_DENY,
    RES_FORWARD,
    RES_NO_ROUTE,
    SIZES,
    ST_BAD_COMMAND,
    ST_OK,
    ST_TABLE_FULL,
    mem_data_bits,
)

# The run is repeated on other seeds and lengths with these two variables
SEED = 1
STEPS = 1600
HANG_SEED = 9101
REPAIR_SEED = 17
INSERT_SEED = 102
INSERT_STEPS = 3000
STALL_LIMIT = 40_000  # cycles, above the longest service time of any command

VRFS = [0, 3, 17, 200]
COLLIDING_VRF = 9
NEXT_HOPS = 64
GROUPS = 16
RULE_COUNTERS = SIZES["small"]["rule_counters"]
CSR_BUCKET_BUDGET = 0x01C
FINAL_CLASS = 63  # never rewritten, so it keeps the reset profile
IRQ_CORRECTED, IRQ_UNCORRECTABLE, IRQ_BAD_COMMAND = 1, 2, 8
TRIE_MEMS = tuple(range(MEM_TRIE_ROOT + 1, MEM_ROUTE_RESULT + 1))  # levels 2 to 11 and results
LONG_PREFIX_MEMS = (MEM_LP_GOLDEN, MEM_LP_ARRAY)
WORD_OPCODES = (OP_NH_WRITE, OP_ECMP_GROUP, OP_ECMP_MEMBER, OP_MEM_WRITE, OP_ACL_NODE, OP_ACL_RULE, OP_ACL_ROOT)


def stress_profiles():
    """The profiles a class may be switched between while keys flow."""
    return [
        profile_word(acl4_enable=1, acl4_table=1, acl6_enable=1, acl6_table=2, port_class=0x5A),
        profile_word(vrf=17, vrf_override=1),
        profile_word(route_enable=0, acl4_enable=1, acl4_table=1, acl6_enable=1, acl6_table=2),
        profile_word(),
        profile_word(vrf=0, vrf_override=1, acl4_enable=1, acl4_table=1, port_class=0x0F),
        profile_word(acl4_enable=1, acl4_table=3, acl6_enable=1, acl6_table=2),
        profile_word(acl6_enable=1, acl6_table=1),
    ]


class Planted:
    """One word hit by MEM_INJECT. rewritten is set by a later command that writes the whole
    word, which allows a new inject, and maybe_rewritten by one that may overwrite it unread."""

    def __init__(self, mem, addr):
        self.mem = mem
        self.addr = addr
        self.syndromes = set()
        self.bits = []
        self.rewritten = False
        self.maybe_rewritten = False
        self.logged = 0

    @property
    def exempt(self):
        return self.rewritten or self.maybe_rewritten or self.mem in TRIE_MEMS


class Stress:
    def __init__(self, env, seed, steps, array_injects=True):
        self.env = env
        self.seed = seed
        self.steps = steps
        self.array_injects = array_injects
        self.rng = stimulus_random(seed)
        self.key_rng = stimulus_random(seed * 8 + 1)
        self.port_rng = stimulus_random(seed * 8 + 2)
        self.csr_rng = stimulus_random(seed * 8 + 3)
        self.log = env.log
        self.running = True
        self.tag = 0x1000
        self.records = []
        self.planted = {}
        self.injects = 0
        self.entries = []
        self.overflow_seen = False
        self.counter_reads = 0
        self.irq_checks = 0
        self.profile_writes = 0
        self.csr_counter_checks = 0
        self.rebuilds = 0
        self.acl_pending = None

    # SETUP
    async def load(self):
        env, rng = self.env, self.rng
        buckets = SIZES["small"]["host_buckets"]
        self.plan = random_plan(rng, 90, VRFS, next_hops=NEXT_HOPS, groups=GROUPS)
        add_exact_routes(rng, self.plan, VRFS, 14, 8, 6, NEXT_HOPS, GROUPS)
        loader = TableLoader(env)
        await loader.load(self.plan)

        # Two way-0 and two way-1 buckets for 20 routes, so inserts need moves and find the table full
        ways0 = set(rng.sample(range(buckets), 2))
        ways1 = set(rng.sample(range(buckets), 2))
        addresses = colliding_host_addresses(rng, COLLIDING_VRF, buckets, ways0, ways1, 20)
        self.colliding = [
            Route(COLLIDING_VRF, FAMILY_IPV4, 32, address, KIND_NEXT_HOP, rng.randint(1, NEXT_HOPS)) for address in addresses
        ]

        # ACL tables 1 (IPv4) and 2 (IPv6) in version 0
        self.space = AclSpace("small")
        self.builder = AclTreeBuilder(self.space, rng)
        hops, groups = range(1, NEXT_HOPS + 1), range(GROUPS)
        rules4 = random_rules(rng, FAMILY_IPV4, 20, 1, hops, groups, RULE_COUNTERS)
        rules6 = random_rules(rng, FAMILY_IPV6, 12, 101, hops, groups, RULE_COUNTERS)
        self.trees = {
            FAMILY_IPV4: self.builder.build(1, 0, FAMILY_IPV4, rules4, AclAction(qos=1, count=1)),
            FAMILY_IPV6: self.builder.build(2, 0, FAMILY_IPV6, rules6, AclAction(qos=2)),
        }
        for tree in self.trees.values():
            await load_acl(loader, tree)
        self.rule_ids = {rule.rule_id for rule in rules4 + rules6}

        self.profiles = stress_profiles()
        for ingress_class in range(5):
            await env.set_profile(ingress_class, self.profiles[ingress_class])
        assert await env.csr_write(CSR_IRQ_ENABLE, 0xF) == 0
        assert await env.csr_write(CSR_SCRUB_INTERVAL, rng.randint(0, 12)) == 0
        assert await env.csr_write(CSR_SCRUB_TIMER, rng.choice([0, 0, 16, 40])) == 0
        assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == 0

        routes = self.plan.routes + self.colliding
        self.route_keys = KeyMaker(self.key_rng, routes, VRFS + [COLLIDING_VRF], classes=[0, 0, 1, 2, 3, 4])
        self.keys = MixedKeyMaker(
            self.key_rng,
            self.route_keys,
            {FAMILY_IPV4: (list(rules4), [0, 2, 4]), FAMILY_IPV6: (list(rules6), [0, 2])},
            acl_share=0.3,
            vrfs=VRFS,
        )
        self.hot = []

    # COMMANDS
    def send(self, command):
        command.tag = self.tag & 0xFFFF
        self.tag += 1
        self.note_writes(command)
        record = self.env.send_command(command)
        self.records.append(record)
        return record

    def note_writes(self, command):
        """Marks planted words that this command may overwrite without reading them."""
        info = command.info
        touched = None
        if command.opcode in WORD_OPCODES and self.env.model.decide(command)[0] != ST_OK:
            return
        if command.opcode == OP_NH_WRITE:
            touched = (MEM_NEXT_HOP, info["index"])
        elif command.opcode == OP_ECMP_GROUP:
            touched = (MEM_ECMP_GROUP, info["index"])
        elif command.opcode == OP_ECMP_MEMBER:
            touched = (MEM_ECMP_MEMBER, info["slot"])
        elif command.opcode == OP_MEM_WRITE:
            touched = (info["mem"], info["addr"])
        elif command.opcode == OP_ACL_NODE:
            touched = (MEM_ACL_L2 + info["level"] - 2, info["addr"])
        elif command.opcode == OP_ACL_RULE:
            touched = (MEM_ACL_LANE0 + info["lane"], info["row"])
        elif command.opcode == OP_ACL_ROOT:
            touched = (MEM_ACL_ROOT, 2 * info["table"] + info["version"])
        elif command.opcode in (OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD):
            # A long-prefix add writes the lowest free entry of both copies unread
            if route_kind_of_length(info["family"], info["length"]) == "long_prefix":
                for word in self.planted.values():
                    if word.mem in LONG_PREFIX_MEMS:
                        word.maybe_rewritten = True
        if touched in self.planted:
            self.planted[touched].rewritten = True

    async def window(self, limit):
        """Waits for room among the outstanding commands. Every command has a bounded service
        time, so a stream that completes nothing for STALL_LIMIT cycles has hung."""
        env = self.env
        done, since = len(env.sb.completed), env.cycle
        while len(env.sb.commands) >= limit:
            await env.clocks(4)
            if len(env.sb.completed) != done:
                done, since = len(env.sb.completed), env.cycle
            elif env.cycle - since > STALL_LIMIT:
                record = env.sb.commands[0]
                status = await env.csr_read(CSR_STATUS)
                bubbles = await env.csr_read(CSR_BUBBLES)
                await env.clocks(64)
                bubbles = (await env.csr_read(CSR_BUBBLES)) - bubbles
                raise AssertionError(
                    f"no completion for {STALL_LIMIT} cycles: {record.command} accepted in cycle "
                    f"{record.last_beat_cycle}, STATUS {status:#x}, {bubbles} bubbles in 64 cycles, "
                    f"{env.sb.keys_accepted} keys accepted"
                )

    async def command_agent(self):
        rng = self.rng
        kinds = [
            ("trie_add", 10),
            ("trie_del", 6),
            ("trie_mod", 5),
            ("host_add", 7),
            ("host_del", 4),
            ("host_mod", 3),
            ("long_add", 5),
            ("long_del", 3),
            ("long_mod", 2),
            ("next_hop", 5),
            ("member", 4),
            ("group", 2),
            ("acl_rebuild", 1),
            ("counter", 5),
            ("mem_read", 2),
            ("mem_write", 2),
            ("sync", 2),
            ("refused", 4),
            ("inject", 6),
            ("trie_inject", 2),
        ]
        names = [name for name, _ in kinds]
        weights = [weight for _, weight in kinds]
        limit = 4
        for step in range(self.steps):
            if step % 40 == 0:
                limit = rng.choice([1, 2, 4, 6, 8, 12])
            self.check_acl_switch()
            await self.window(limit)
            await getattr(self, "cmd_" + rng.choices(names, weights)[0])()
        await self.tail()
        await self.window(1)
        self.check_acl_switch()

    async def tail(self):
        """Commands that end the stream whatever the seed: routes that miss by VRF or length,
        an add of a present route, then every colliding host route and 17 long-prefix routes,
        more than the shared buckets and the long-prefix table hold."""
        rng = self.rng
        commands = [
            route_del(COLLIDING_VRF, FAMILY_IPV4, 30, rng.getrandbits(30) << 2),
            route_mod(COLLIDING_VRF, FAMILY_IPV4, 32, rng.getrandbits(32), KIND_NEXT_HOP, 1),
            route_del(COLLIDING_VRF, FAMILY_IPV6, 100, rng.getrandbits(100) << 28),
        ]
        present = self.env.model.routes()
        if present:
            vrf, family, length, top, _ = rng.choice(present)
            commands.append(Route(vrf, family, length, top << (ADDR_BITS[family] - length) if length else 0).add())
        commands += [route.add() for route in self.colliding]
        for _ in range(SIZES["small"]["long_prefix"] + 1):
            commands.append(long_prefix_route(rng, rng.choice(VRFS), NEXT_HOPS, GROUPS).add())
        for command in commands:
            await self.window(4)
            self.send(command)

    def live_routes(self, kind):
        kinds = (kind, "default") if kind == "trie" else (kind,)
        return [route for route in self.env.model.routes() if route_kind_of_length(route[1], route[2]) in kinds]

    def aim(self, route):
        self.hot = (self.hot + [route])[-40:]
        self.route_keys.aim_at(self.hot, 0.35)

    def new_route(self, route):
        self.route_keys.routes.append(route)
        self.aim(route)
        self.send(route.add())

    def route_result(self):
        if self.rng.random() < 0.3:
            return KIND_ECMP, self.rng.randrange(GROUPS)
        return KIND_NEXT_HOP, self.rng.randint(1, NEXT_HOPS)

    def change_live(self, kind, modify):
        live = self.live_routes(kind)
        if not live:
            return
        vrf, family, length, top, _ = self.rng.choice(live)
        prefix = top << (ADDR_BITS[family] - length) if length else 0
        self.aim(Route(vrf, family, length, prefix))
        if modify:
            self.send(route_mod(vrf, family, length, prefix, *self.route_result()))
        else:
            self.send(route_del(vrf, family, length, prefix))

    async def cmd_trie_add(self):
        rng = self.rng
        family = FAMILY_IPV6 if rng.random() < 0.35 else FAMILY_IPV4
        vrf = rng.choice(VRFS)
        if rng.random() < 0.08:
            length = 0
        else:
            length = ipv4_length(rng) if family == FAMILY_IPV4 else ipv6_length(rng)
        kind, index = self.route_result()
        self.new_route(Route(vrf, family, length, random_prefix(rng, family, length), kind, index))

    async def cmd_trie_del(self):
        self.change_live("trie", False)

    async def cmd_trie_mod(self):
        self.change_live("trie", True)

    async def cmd_host_add(self):
        rng = self.rng
        if rng.random() < 0.5:
            route = rng.choice(self.colliding)
            route = Route(route.vrf, route.family, route.length, route.prefix, KIND_NEXT_HOP, rng.randint(1, NEXT_HOPS))
        else:
            route = host_route(rng, rng.choice(VRFS), rng.choice([FAMILY_IPV4, FAMILY_IPV6]), NEXT_HOPS, GROUPS)
        self.new_route(route)

    async def cmd_host_del(self):
        self.change_live("host", False)

    async def cmd_host_mod(self):
        self.change_live("host", True)

    async def cmd_long_add(self):
        self.new_route(long_prefix_route(self.rng, self.rng.choice(VRFS), NEXT_HOPS, GROUPS))

    async def cmd_long_del(self):
        self.change_live("long_prefix", False)

    async def cmd_long_mod(self):
        self.change_live("long_prefix", True)

    async def cmd_next_hop(self):
        self.send(nh_write(self.rng.randint(1, NEXT_HOPS), random_next_hop(self.rng)))

    def group_slots(self, group):
        return self.plan.slot_bases[group], len(self.plan.groups[group])

    async def cmd_member(self):
        group = self.rng.randrange(GROUPS)
        base, count = self.group_slots(group)
        if count:
            self.send(ecmp_member(base + self.rng.randrange(count), self.rng.randint(1, NEXT_HOPS)))

    async def cmd_group(self):
        group = self.rng.randrange(GROUPS)
        base, count = self.group_slots(group)
        self.send(ecmp_group(group, base, self.rng.randint(0, count) if count else 0))

    async def cmd_counter(self):
        rng = self.rng
        if rng.random() < 0.5:
            self.send(counter_read(MEM_NH_COUNTER, rng.randint(0, NEXT_HOPS), clear=rng.random() < 0.4))
        else:
            index = rng.choice(sorted(self.rule_ids)) % RULE_COUNTERS
            self.send(counter_read(MEM_RULE_COUNTER, index, clear=rng.random() < 0.4))
        self.counter_reads += 1

    async def cmd_mem_read(self):
        rng = self.rng
        mem = rng.choice([MEM_NEXT_HOP, MEM_ECMP_GROUP, MEM_ECMP_MEMBER, MEM_ACL_ROOT])
        addr = {
            MEM_NEXT_HOP: rng.randint(1, NEXT_HOPS),
            MEM_ECMP_GROUP: rng.randrange(GROUPS),
            MEM_ECMP_MEMBER: rng.randrange(max(1, sum(len(members) for members in self.plan.groups.values()))),
            MEM_ACL_ROOT: rng.choice([2, 3, 4, 5]),
        }[mem]
        self.send(mem_read(mem, addr))

    async def cmd_mem_write(self):
        rng = self.rng
        if rng.random() < 0.5:
            entry = random_next_hop(rng)
            self.send(mem_write(MEM_NEXT_HOP, rng.randint(1, NEXT_HOPS), entry))
        else:
            group = rng.randrange(GROUPS)
            base, count = self.group_slots(group)
            if count:
                self.send(mem_write(MEM_ECMP_MEMBER, base + rng.randrange(count), rng.randint(1, NEXT_HOPS)))

    async def cmd_sync(self):
        self.send(sync())

    async def cmd_refused(self):
        rng = self.rng
        depth_nh = SIZES["small"]["next_hop"]
        choices = [
            lambda: malformed(nh_write(rng.randint(1, NEXT_HOPS), 0), beats=2),
            lambda: malformed(Route(0, FAMILY_IPV4, 24, 10 << 24).add(), frame_beats=1),
            lambda: malformed(sync(), frame_beats=2),
            lambda: malformed(sync(), opcode=rng.choice([0x00, 0x13, 0x24, 0x31, 0x43, 0x51, 0xFF])),
            lambda: route_raw(OP_ROUTE_ADD, 0, FAMILY_IPV4, 33, 0, 1),
            lambda: route_raw(OP_ROUTE_ADD, 0, FAMILY_IPV6, 129, 0, 1),
            lambda: route_raw(OP_ROUTE_MOD, 0, FAMILY_IPV4, 8, 10 << 24, (rng.choice([2, 3]) << 16) | 1),
            lambda: route_raw(OP_ROUTE_ADD, 0, FAMILY_IPV4, 8, 11 << 24, depth_nh),
            lambda: nh_write(depth_nh + rng.randrange(16), 0),
            lambda: ecmp_group(GROUPS + SIZES["small"]["ecmp_group"], 0, 1),
            lambda: ecmp_group(1, 0, 4097),
            lambda: ecmp_member(SIZES["small"]["ecmp_member"], 1),
            lambda: ecmp_member(0, depth_nh),
            lambda: counter_read(MEM_RULE_COUNTER, RULE_COUNTERS),
            lambda: counter_read(MEM_ACL_LANE0, 0),
            lambda: mem_read(MEM_NEXT_HOP, depth_nh),
            lambda: mem_inject(MEM_NEXT_HOP, 1, 32 + secded.check_bits(32)),
            lambda: mem_inject(MEM_ECMP_MEMBER, 0, 3, 3),
        ]
        self.send(rng.choice(choices)())

    # ACL VERSION SWITCH
    async def cmd_acl_rebuild(self):
        if self.acl_pending is not None:
            return
        rng = self.rng
        family = rng.choice([FAMILY_IPV4, FAMILY_IPV6])
        old = self.trees[family]
        version = self.env.model.acl_active_version(old.table) ^ 1
        rules = rebuilt_rules(
            rng, list(old.rules), keep_share=0.8, change_share=0.4, added=rng.randint(1, 5),
            next_hops=range(1, NEXT_HOPS + 1), groups=range(GROUPS), counters=RULE_COUNTERS,
        )
        default = AclAction(qos=rng.getrandbits(4), count=rng.randint(0, 1))
        try:
            tree = self.builder.build(old.table, version, family, rules, default)
        except AclBuildError as error:
            self.log.info("stress: ACL rebuild of table %d skipped: %s", old.table, error)
            return
        for command in tree.commands():
            await self.window(12)
            self.send(command)
        self.acl_pending = (family, tree, self.send(acl_switch(old.table)))
        self.rule_ids |= {rule.rule_id for rule in rules}
        self.rebuilds += 1

    def check_acl_switch(self):
        """Once the switch has completed, the old tree's words go back to the space."""
        if self.acl_pending is None or not self.acl_pending[2].done.is_set():
            return
        family, tree, _ = self.acl_pending
        self.space.release(self.trees[family])
        self.trees[family] = tree
        classes = [0, 2, 4] if family == FAMILY_IPV4 else [0, 2]
        self.keys.acl_sets[family] = (list(tree.rules), classes)
        self.acl_pending = None

    # PLANTED ERRORS
    def plant(self, mem, addr):
        """MEM_INJECT of one random codeword bit, unless the word may still hold an earlier one."""
        where = (mem, addr)
        word = self.planted.get(where)
        if word is not None and not word.rewritten:
            return False
        if word is None:
            word = self.planted[where] = Planted(mem, addr)
        word.rewritten = False
        width = mem_data_bits(mem)
        bit = self.rng.randrange(width + secded.check_bits(width))
        word.syndromes.add(single_bit_syndrome(mem, bit))
        word.bits.append((bit, self.env.cycle))
        self.send(mem_inject(mem, addr, bit))
        self.injects += 1
        return True

    async def cmd_inject(self):
        rng = self.rng
        model = self.env.model
        draw = rng.randrange(10)
        if draw == 0:
            self.plant(MEM_NEXT_HOP, rng.randint(1, NEXT_HOPS))
        elif draw == 1:
            group = rng.randrange(GROUPS)
            base, count = self.group_slots(group)
            if rng.random() < 0.4 or not count:
                self.plant(MEM_ECMP_GROUP, group)
            else:
                self.plant(MEM_ECMP_MEMBER, base + rng.randrange(count))
        elif draw == 2:
            hosts = self.live_routes("host")
            if hosts:
                vrf, family, length, top, _ = rng.choice(hosts)
                way = rng.randrange(2)
                bucket = host_buckets(vrf, family, top, SIZES["small"]["host_buckets"])[way]
                self.plant(MEM_HOST_SLOT0 + 4 * way + rng.randrange(4), bucket)
        elif draw == 3:
            used = sorted(model.head.lp_used)
            if used and self.array_injects:
                self.plant(rng.choice(LONG_PREFIX_MEMS), rng.choice(used))
            elif used:
                self.plant(MEM_LP_GOLDEN, rng.choice(used))
        elif draw == 4:
            live = self.live_routes("trie")
            if live:
                vrf, family = rng.choice(live)[:2]
                self.plant(MEM_TRIE_ROOT, (family << 8) | vrf)
        elif draw == 5:
            tree = self.trees[rng.choice([FAMILY_IPV4, FAMILY_IPV6])]
            self.plant(MEM_ACL_ROOT, 2 * tree.table + rng.randint(0, 1))
        elif draw == 6:
            tree = self.trees[rng.choice([FAMILY_IPV4, FAMILY_IPV6])]
            if tree.nodes:
                level, addr = rng.choice(sorted(tree.nodes))
                self.plant(MEM_ACL_L2 + level - 2, addr)
        elif draw == 7:
            tree = self.trees[rng.choice([FAMILY_IPV4, FAMILY_IPV6])]
            lanes = sorted(tree.lane_words())
            if lanes:
                row, lane = rng.choice(lanes)
                self.plant(MEM_ACL_LANE0 + lane, row)
        elif draw == 8:
            self.plant(MEM_NH_COUNTER, rng.randint(1, NEXT_HOPS))
        else:
            self.plant(MEM_RULE_COUNTER, rng.choice(sorted(self.rule_ids)) % RULE_COUNTERS)

    async def read_corrected(self, mem, addr):
        completion = await self.env.command(mem_read(mem, addr, tag=0x0F00 | (self.tag & 0xFF)), limit=STALL_LIMIT)
        if completion.status != ST_OK:
            return None
        check = completion.mem_read_fields()[0]
        return secded.decode(completion.extra, check, mem_data_bits(mem))[0]

    async def cmd_trie_inject(self):
        """A word on the trie path of a live route, found by MEM_READ of the root and nodes.
        Commands already queued may move the node before the inject lands, which only moves
        the error to a word that the route no longer uses."""
        rng = self.rng
        live = [route for route in self.live_routes("trie") if route[2] > 0]
        if not live:
            return
        vrf, family, length, top, _ = rng.choice(live)
        prefix = top << (ADDR_BITS[family] - length)
        levels = (length + 5) // 6
        data = await self.read_corrected(MEM_TRIE_ROOT, (family << 8) | vrf)
        path = []
        for level in range(1, levels):
            if data is None:
                return
            child = child_address(node_fields(data), stride_value(family, prefix, level))
            if child is None:
                return
            data = await self.read_corrected(level, child)
            path.append((level, child))
        if data is not None and rng.random() < 0.4:
            fields = node_fields(data)
            relative = length - 6 * (levels - 1)
            index = internal_bit(relative, stride_value(family, prefix, levels) >> (6 - relative))
            if (fields["int_bitmap"] >> index) & 1:
                rank = bin(fields["int_bitmap"] & ((1 << index) - 1)).count("1")
                addr = fields["result_base"] + rank // 4
                if addr < SIZES["small"]["result"]:
                    path = [(MEM_ROUTE_RESULT, addr)]
        if path:
            self.plant(*rng.choice(path))

    # KEYS AND PORTS
    async def key_agent(self):
        env, rng = self.env, self.key_rng
        while self.running:
            if rng.random() < 0.5:
                end = env.cycle + rng.randint(300, 3000)
                while self.running and env.cycle < end:
                    if env.keys_queued() < 48:
                        env.send_keys(self.keys() for _ in range(48))
                    await env.clocks(16)
            else:
                env.send_keys(self.keys() for _ in range(rng.randint(1, 150)))
                await env.wait_until(lambda: not env.keys_queued(), 100_000, "a key burst", step=8)
                await env.clocks(rng.randint(1, 400))

    async def port_agent(self):
        env, rng = self.env, self.port_rng
        while self.running:
            draw = rng.random()
            if draw < 0.2:
                env.set_result_backpressure(None)
            elif draw < 0.45:
                env.set_result_backpressure(ready_random(rng, rng.choice([0.3, 0.6, 0.9])))
            elif draw < 0.7:
                env.set_result_backpressure(ready_bursts(rng, ready_fraction=0.5))
            else:
                env.set_result_backpressure(hold_pattern(rng, 100, 900, 50, 600))
            draw = rng.random()
            if draw < 0.3:
                env.set_completion_backpressure(None)
            elif draw < 0.6:
                env.set_completion_backpressure(ready_random(rng, 0.5))
            else:
                env.set_completion_backpressure(hold_pattern(rng, 50, 700, 20, 300))
            await env.clocks(rng.randint(1_000, 6_000))
        env.set_result_backpressure(None)
        env.set_completion_backpressure(None)

    # REGISTERS
    async def csr_agent(self):
        env, rng = self.env, self.csr_rng
        await self.irq_clear()
        while self.running:
            draw = rng.random()
            if draw < 0.2:
                await self.check_port_counters()
            elif draw < 0.4:
                ingress_class = rng.randrange(5)
                await env.set_profile(ingress_class, rng.choice(self.profiles))
                self.profile_writes += 1
            elif draw < 0.6:
                await self.check_irq()
            elif draw < 0.85:
                await self.pop_errors(rng.randint(2, 8))
            elif draw < 0.93:
                register = rng.choice([CSR_MOVE_LIMIT, CSR_BUCKET_BUDGET, CSR_SCRUB_INTERVAL, CSR_SCRUB_TIMER])
                value = {
                    CSR_MOVE_LIMIT: rng.randint(1, 15),
                    CSR_BUCKET_BUDGET: rng.randint(8, 255),
                    CSR_SCRUB_INTERVAL: rng.randint(0, 20),
                    CSR_SCRUB_TIMER: rng.choice([0, 12, 32]),
                }[register]
                assert await env.csr_write(register, value) == 0
            else:
                status = await env.csr_read(CSR_STATUS)
                assert status & 1, f"STATUS {status:#x} with INIT_DONE clear"
                uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE)
                assert uncorrectable == 0, f"ECC_UNCORRECTABLE {uncorrectable} with single-bit errors only"
            await env.clocks(rng.randint(20, 600))

    async def check_port_counters(self):
        read, counted = await self.env.read_counters()
        for name, got, want in zip(("KEYS", "RESULTS", "COMMANDS", "COMPLETIONS"), read, counted):
            if got != want:
                self.env.sb.error(f"{name} reads {got}, the testbench counted {want}")
        self.csr_counter_checks += 1

    async def irq_clear(self):
        env = self.env
        self.clear_start = env.cycle
        assert await env.csr_write(CSR_IRQ_STATUS, 0xF) == 0
        self.clear_done = env.cycle
        self.corrected_after_clear = await env.csr_read(CSR_ECC_CORRECTED)

    async def check_irq(self):
        """IRQ_STATUS since the last W1C: bit 1 never, bit 0 once ECC_CORRECTED has grown,
        bit 3 for a BAD_COMMAND completion handed over after the W1C and never without one."""
        env = self.env
        corrected = await env.csr_read(CSR_ECC_CORRECTED)
        value, edge = await env.csr_read_edge(CSR_IRQ_STATUS)
        bad = [
            record.completion_cycle
            for record in self.records
            if record.done.is_set() and record.completion.status == ST_BAD_COMMAND
        ]
        assert not value & IRQ_UNCORRECTABLE, f"IRQ_STATUS {value:#x}: uncorrectable bit with single-bit errors only"
        if corrected > self.corrected_after_clear:
            assert value & IRQ_CORRECTED, (
                f"IRQ_STATUS {value:#x} after ECC_CORRECTED rose from {self.corrected_after_clear} to {corrected}"
            )
        if any(self.clear_done < cycle < edge for cycle in bad):
            assert value & IRQ_BAD_COMMAND, f"IRQ_STATUS {value:#x} after a BAD_COMMAND completion"
        if not any(self.clear_start - 1 <= cycle <= edge + 1 for cycle in bad):
            assert not value & IRQ_BAD_COMMAND, f"IRQ_STATUS {value:#x} with no BAD_COMMAND completion since the W1C"
        self.irq_checks += 1
        if self.csr_rng.random() < 0.7:
            await self.irq_clear()

    async def pop_errors(self, count):
        """Reads and pops up to count entries and checks each against the planted words."""
        env = self.env
        for _ in range(count):
            status = await env.csr_read(CSR_ERRLOG_STATUS)
            if status & 0xFF or (status >> 16) & 1:
                entry = errlog_entry(await env.csr_read(CSR_ERRLOG_ENTRY0), await env.csr_read(CSR_ERRLOG_ENTRY1))
                word = self.planted.get((entry["mem"], entry["addr"]))
                raise AssertionError(
                    f"ERRLOG_STATUS {status:#x} shows an uncorrectable error, head entry {entry}, "
                    f"injects of that word (bit, cycle): {word.bits if word else None}"
                )
            assert (status >> 8) & 0xFF <= 16, f"ERRLOG_STATUS {status:#x} holds more than 16 corrected entries"
            if (status >> 17) & 1:
                self.overflow_seen = True
            if not (status >> 8) & 0xFF:
                return
            low = await env.csr_read(CSR_ERRLOG_ENTRY0)
            high = await env.csr_read(CSR_ERRLOG_ENTRY1)
            assert await env.csr_write(CSR_ERRLOG_POP, 1) == 0
            entry = errlog_entry(low, high)
            if entry["repeat"] == 0:
                assert low == 0 and high == 0, f"error log entry {low:#x} {high:#x} with repeat count 0"
                return
            self.check_entry(entry)

    def check_entry(self, entry):
        where = (entry["mem"], entry["addr"])
        word = self.planted.get(where)
        text = f"error log entry {entry}"
        assert word is not None, f"{text} names a word that no MEM_INJECT planted"
        assert not entry["uncorrectable"], f"{text} is uncorrectable"
        assert entry["syndrome"] in word.syndromes, f"{text}: syndrome not among {sorted(word.syndromes)} of the planted bits"
        assert entry["source"] in (0, 1, 2), f"{text}: source 3"
        if entry["mem"] == MEM_LP_GOLDEN:
            assert entry["source"] != 0, f"{text}: a key read the long-prefix golden copy"
        word.logged += entry["repeat"]
        self.entries.append(entry)

    # END OF RUN
    async def finish(self):
        env, model = self.env, self.env.model

        # Final counters, read with clear and then once more without
        reads = [counter_read(MEM_NH_COUNTER, index, clear=True) for index in range(NEXT_HOPS + 1)]
        rule_counters = sorted({rule % RULE_COUNTERS for rule in self.rule_ids})
        reads += [counter_read(MEM_RULE_COUNTER, index, clear=True) for index in rule_counters]
        reads += [counter_read(MEM_NH_COUNTER, 1), counter_read(MEM_RULE_COUNTER, min(self.rule_ids))]
        for command in reads:
            await self.window(4)
            self.send(command)
        self.counter_reads += len(reads)
        await self.window(1)

        # IPv6 keys compare every long-prefix entry, which starts the repair of a broken one
        rng = self.key_rng
        env.send_keys(
            key_to(0xE000 + n, rng.choice(VRFS), FAMILY_IPV6, rng.getrandbits(128), rng, FINAL_CLASS) for n in range(300)
        )
        await env.drain()
        await env.clocks(200)
        await self.pop_errors(40)

        # With nothing else running, two scrub passes find every word still holding an error,
        # each exactly once, and write it back clean
        assert await env.csr_write(CSR_SCRUB_INTERVAL, 0) == 0
        assert await env.csr_write(CSR_SCRUB_TIMER, 0) == 0
        assert await env.csr_write(CSR_SCRUB_CONTROL, 1) == 0
        assert await env.csr_write(CSR_CONTROL, 1) == 0
        before = await env.csr_read(CSR_ECC_CORRECTED)
        passes = await env.csr_read(CSR_SCRUB_PASSES)
        first_entry = len(self.entries)
        start = env.cycle
        while await env.csr_read(CSR_SCRUB_PASSES) < passes + 2:
            assert env.cycle - start < 400_000, "two scrub passes not done in 400,000 cycles"
            await self.pop_errors(16)
            await env.clocks(256)
        assert await env.csr_write(CSR_SCRUB_CONTROL, 0) == 0
        await env.clocks(100)
        await self.pop_errors(40)
        status = await env.csr_read(CSR_ERRLOG_STATUS)
        assert status == 0, f"ERRLOG_STATUS {status:#x} after the scrub passes"
        scrubbed = self.entries[first_entry:]
        grown = await env.csr_read(CSR_ECC_CORRECTED) - before
        words = [(entry["mem"], entry["addr"]) for entry in scrubbed]
        assert all(entry["source"] == 2 and entry["repeat"] == 1 for entry in scrubbed), f"scrub pass entries {scrubbed}"
        assert len(set(words)) == len(words), f"a word was logged twice by two scrub passes: {sorted(words)}"
        assert grown == len(scrubbed), f"ECC_CORRECTED grew by {grown} over the scrub passes, {len(scrubbed)} entries"
        self.scrubbed = len(scrubbed)

        # Every planted word must read back clean
        dirty = []
        for (mem, addr), word in sorted(self.planted.items()):
            completion = await env.command(mem_read(mem, addr, tag=0x0E00))
            if completion.status != ST_OK or completion.mem_read_fields()[1]:
                dirty.append((mem, addr, completion.status_name, completion.mem_read_fields()[1]))
        status = await env.csr_read(CSR_ERRLOG_STATUS)
        assert status == 0, f"ERRLOG_STATUS {status:#x} after MEM_READ of the planted words"
        assert not dirty, f"planted words still holding an error after two scrub passes: {dirty}"

        # Counters and registers
        corrected = await env.csr_read(CSR_ECC_CORRECTED)
        uncorrectable = await env.csr_read(CSR_ECC_UNCORRECTABLE)
        shown = sum(entry["repeat"] for entry in self.entries)
        assert uncorrectable == 0, f"ECC_UNCORRECTABLE {uncorrectable}"
        assert corrected >= shown, f"ECC_CORRECTED {corrected}, the popped entries show {shown} errors"
        host_routes = await env.csr_read(CSR_HOST_ROUTES)
        long_routes = await env.csr_read(CSR_LONG_PREFIX_ROUTES)
        held = model.head.route_counts.get("host", 0)
        assert host_routes == held, f"HOST_ROUTES {host_routes}, the model holds {held} host routes"
        assert long_routes == len(model.head.lp_used), f"LONG_PREFIX_ROUTES {long_routes}, model {len(model.head.lp_used)}"
        irq_status = await env.csr_read(CSR_IRQ_STATUS)
        irq_enable = await env.csr_read(CSR_IRQ_ENABLE)
        await env.clocks(2)
        irq = int(env.dut.irq.value)
        assert irq == int(bool(irq_status & irq_enable)), f"irq {irq} with IRQ_STATUS {irq_status:#x}"
        assert not irq_status & IRQ_UNCORRECTABLE
        await self.check_port_counters()

        # Every planted word that no command may have overwritten unread was logged
        missed = sorted(where for where, word in self.planted.items() if not word.exempt and not word.logged)
        return dict(corrected=corrected, shown=shown, missed=missed)


async def stress(dut, seed, steps, array_injects=True):
    env = UaruEnv(
        dut,
        size="small",
        seed=seed,
        max_cycles=20_000_000,
        max_errors=int(os.environ.get("UARU_MAX_ERRORS", "25")),
        allow_out_of_memory=True,
        allow_table_full=True,
        units=ALL_UNITS,
    )
    await env.start()
    assert env.latency == LATENCY, f"CONFIG.LATENCY {env.latency}"
    env.sb.keep_records = False
    run = Stress(env, seed, steps, array_injects)
    await run.load()
    env.log.info("stress: seed %d, %d steps, %d routes loaded", seed, steps, len(run.plan.routes))

    first_key = env.sb.keys_accepted
    start_cycle = env.cycle
    agents = [cocotb.start_soon(agent()) for agent in (run.key_agent, run.port_agent, run.csr_agent)]
    await run.command_agent()
    run.running = False
    for agent in agents:
        await agent
    await env.drain(limit=200_000)
    cycles = env.cycle - start_cycle
    outcome = await run.finish()
    env.finish()

    statuses = {}
    opcodes = set()
    full = set()
    for record in run.records:
        statuses[record.completion.status_name] = statuses.get(record.completion.status_name, 0) + 1
        opcodes.add(record.command.opcode)
        if record.completion.status == ST_TABLE_FULL:
            full.add(route_kind_of_length(record.command.info["family"], record.command.info["length"]))
    results = env.sb.result_counts
    env.log.info(
        "stress: seed %d, %d keys and %d commands in %d cycles, statuses %s, %d injects into %d words, "
        "%d ACL rebuilds, %d profile writes, %d IRQ checks, %d counter register checks, %d counter reads checked",
        seed, env.sb.keys_accepted - first_key, len(run.records), cycles, statuses, run.injects, len(run.planted),
        run.rebuilds, run.profile_writes, run.irq_checks, run.csr_counter_checks, env.model.counter_reads_checked,
    )
    env.log.info(
        "stress: ECC_CORRECTED %d, %d shown in %d log entries, %d by the last scrub passes, corrected overflow %s, %s",
        outcome["corrected"], outcome["shown"], len(run.entries), run.scrubbed, run.overflow_seen, env.sb.summary(),
    )

    # The run reached its cases
    checked = env.model.counter_reads_checked
    assert checked == run.counter_reads, f"{run.counter_reads} counter reads sent, {checked} checked"
    assert full == {"host", "long_prefix"}, f"TABLE_FULL seen only for {sorted(full)}"
    for name in ("OK", "EXISTS", "NOT_FOUND", "BAD_COMMAND"):
        assert statuses.get(name), f"no command completed {name}"
    for code in (RES_FORWARD, RES_NO_ROUTE, RES_DENY, RES_BYPASS):
        assert results.get(code), f"no result of status {code}"
    wanted = {OP_ROUTE_ADD, OP_ROUTE_DEL, OP_ROUTE_MOD, OP_NH_WRITE, OP_ECMP_GROUP, OP_ECMP_MEMBER, OP_ACL_NODE,
              OP_ACL_RULE, OP_ACL_ROOT, OP_ACL_SWITCH, OP_COUNTER_READ, OP_MEM_INJECT, OP_MEM_WRITE}
    assert wanted <= opcodes, f"opcodes never sent: {sorted(wanted - opcodes)}"
    assert run.rebuilds and run.profile_writes and run.irq_checks and run.csr_counter_checks
    assert env.sb.latency_stalled > 0, "the result port never stalled"
    assert run.entries, "no planted error was logged"
    if outcome["missed"]:
        if run.overflow_seen:
            env.log.warning(
                "stress: %d planted words without a log entry, not checked because the corrected log overflowed: %s",
                len(outcome["missed"]), outcome["missed"],
            )
        else:
            raise AssertionError(f"planted words never logged: {outcome['missed']}")


@cocotb.test()
async def stress_mixed(dut):
    """Keys, commands, registers and planted errors at once."""
    seed = int(os.environ.get("UARU_STRESS_SEED", SEED))
    steps = int(os.environ.get("UARU_STRESS_STEPS", STEPS))
    await stress(dut, seed, steps)


@cocotb.test()
async def stress_counter_read_hang(dut):
    """The seed on which a COUNTER_READ never completes."""
    await stress(dut, HANG_SEED, STEPS)


@cocotb.test()
async def stress_inject_beside_repair(dut):
    """The seed on which a long-prefix repair writes between a MEM_INJECT's read and write."""
    await stress(dut, REPAIR_SEED, STEPS)


@cocotb.test()
async def stress_host_insert_hang(dut):
    """The seed on which a host ROUTE_ADD never completes. Errors in the long-prefix compare
    array are left out, so the repair fault above cannot stop the run first."""
    await stress(dut, INSERT_SEED, INSERT_STEPS, array_injects=False)
