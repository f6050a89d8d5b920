Uaru-LPM interface specification
================================

Uaru-LPM takes one lookup key per clock on a 512-bit AXI4-Stream port and returns one result per key,
in key order, on a 128-bit AXI4-Stream port. A control CPU changes the tables with commands on a
128-bit AXI4-Stream port and receives one completion per command on another. Registers sit on an
AXI4-Lite port. Everything runs on one clock.

This note is the reference for verification. Every field, rule and number that a testbench needs is
given here once. The package ``uaru_pkg`` and the C header ``sw/include/uaru_regs.h`` carry the same
values.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The one clock
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously inside the block
   * - ``s_key_axis_tvalid/tready/tdata/tlast``
     - in
     - 512
     - Keys, one key per beat. ``tlast`` is ignored
   * - ``m_result_axis_tvalid/tready/tdata/tlast``
     - out
     - 128
     - Results in key order. ``tlast`` is always 1
   * - ``s_cmd_axis_tvalid/tready/tdata/tlast``
     - in
     - 128
     - Commands, ``tlast`` on the last beat of each command
   * - ``m_cpl_axis_tvalid/tready/tdata/tlast``
     - out
     - 128
     - Completions in command order, ``tlast`` on the last beat of each completion
   * - ``s_csr_axil_*``
     - in
     - 32
     - AXI4-Lite registers, 12-bit byte address, 32-bit data, ``awprot`` and ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

All AXI4-Stream ports follow the usual rules. A source holds ``tvalid`` and its data until ``tready``.
Reserved fields of keys, results, command headers and registers must be written as zero, and the
block returns them as zero. The words of the ACL commands and of MEM_WRITE are table words, and they
are stored as given, reserved bits included (see ACL commands and Raw access).

Reset and initialization
------------------------

The block has one clock domain, so a reset always resets the whole block. When ``rst_n`` is asserted,
every key, result, command and completion in flight is discarded, every counter and register returns
to its reset value, and all routing state is forgotten. The table memories are not reset directly.
After ``rst_n`` is released, an init engine writes an all-zero codeword into every word of every
table, which is the empty entry of every table, and the update engine initializes its allocators.

- While ``rst_n`` is low, every ready and valid output of the five ports is low, and so is ``irq``.
  A CSR write in flight when ``rst_n`` is asserted leaves its register at the reset value.
- ``s_key_axis_tready`` and ``s_cmd_axis_tready`` stay low from reset until init is done. Keys and
  commands offered earlier wait.
- The CSR port is usable from the first cycle after ``rst_n`` is released. An access presented in
  that cycle is held by the master as usual and is accepted within four cycles, because the internal
  reset is released through a two-stage synchronizer and the ready signals come from flops. CSR
  accesses do not wait for init. ``STATUS.INIT_DONE`` reads 1 once init is done, and
  ``INIT_PROGRESS`` counts the table words cleared so far and ends at the depth of the deepest table
  (131,072 in the full-size build, 2,048 in the small build). Init takes one cycle per word of the
  deepest table plus a few cycles (the full-size build needs about 131,100 cycles).
- ``INIT_DONE`` is set no later than the first cycle in which either ``tready`` is high, so a
  ``STATUS`` read whose AR handshake falls in or after that cycle returns ``INIT_DONE`` set. The
  first key accepted after reset is key 0. It sees the cleared tables as changed by the commands
  whose commit point is 0, and the profiles as CSR writes left them (see Requests that meet).
- The scrubber makes no read before init is done, even when ``SCRUB_CONTROL.ENABLE`` is set
  during init.
- ``m_result_axis_tvalid`` and ``m_cpl_axis_tvalid`` stay low during init.

Keys
----

A key beat has the following fields. IPv4 addresses sit in bits 31:0 of their 128-bit fields, and the
upper bits are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``tag``
     - Returned unchanged in the result
   * - 21:16
     - ``ingress_class``
     - Selects one of 64 profiles
   * - 22
     - ``family``
     - 0 IPv4, 1 IPv6
   * - 31:24
     - ``vrf``
     - VRF, unless the profile overrides it
   * - 47:32
     - ``pkt_len``
     - Packet length in bytes (for the counters)
   * - 175:48
     - ``src_addr``
     - Source address
   * - 303:176
     - ``dst_addr``
     - Destination address, the lookup address
   * - 311:304
     - ``proto``
     - IP protocol
   * - 327:312
     - ``src_port``
     - Source port
   * - 343:328
     - ``dst_port``
     - Destination port
   * - 349:344
     - ``dscp``
     - DSCP
   * - 357:350
     - ``tcp_flags``
     - TCP flags
   * - 511:358, 23
     - reserved
     -

The profile of the key's ingress class decides what happens to it (see ``PROFILE`` below). With
``route_enable`` clear, the key makes no route lookup and its result has status ``BYPASS``. With
``vrf_override`` set, the profile's VRF replaces the key's.

Flow hash
~~~~~~~~~

The flow hash is zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value and final XOR
0xFFFFFFFF) over the 5-tuple bytes in this order, each field most significant byte first:

- IPv4 (13 bytes): source address (4), destination address (4), protocol (1), source port (2),
  destination port (2).
- IPv6 (37 bytes): source address (16), destination address (16), protocol (1), source port (2),
  destination port (2).

The result carries the hash, so ``zlib.crc32`` of those bytes must equal ``flow_hash``.

Results
-------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``tag``
     - The key's tag
   * - 19:16
     - ``status``
     - 0 FORWARD, 1 NO_ROUTE, 2 DENY, 3 LOOKUP_ERROR, 4 BYPASS
   * - 22:20
     - ``source``
     - Route that decided: 0 none, 1 default (/0), 2 trie, 3 long prefix, 4 host, 5 ACL redirect
   * - 39:24
     - ``next_hop``
     - Next-hop index
   * - 47:40
     - ``egress_port``
     - From the next-hop entry
   * - 63:48
     - ``rewrite_idx``
     - From the next-hop entry
   * - 64
     - ``drop``
     - From the next-hop entry
   * - 65
     - ``punt``
     - From the next-hop entry
   * - 66
     - ``acl_hit``
     - A rule of the key's ACL matched
   * - 67
     - ``acl_count``
     - The count bit of the matched rule
   * - 71:68
     - ``qos``
     - QoS class of the key's ACL action
   * - 85:72
     - ``rule_id``
     - Rule id of the matched rule
   * - 119:88
     - ``flow_hash``
     - CRC-32 flow hash of the key
   * - 127:120
     - ``match_len``
     - Length of the matched prefix (0 for the /0 route and when nothing matched)
   * - 23, 87:86
     - reserved
     -

The result of a key is decided as follows. A key whose profile applies an ACL is decided by the
merge in the ACL section, which runs ahead of these steps.

1. ``route_enable`` clear in the key's profile gives ``BYPASS`` with source none and zero next-hop
   fields.
2. An uncorrectable memory error on a table read in the key's path gives ``LOOKUP_ERROR`` with
   source none and zero next-hop fields, as the table of reads below lists, and so does a pointer
   beyond its table (see Pointers beyond a table). A key never leaves with a wrong next hop.
3. Otherwise the longest prefix of the key's VRF and family that covers ``dst_addr`` is the route.
   Precedence is host table, then long-prefix table, then the trie, then the /0 route, and among trie
   routes the longest wins. No route gives ``NO_ROUTE`` with source none and zero next-hop fields.
4. A route to a next hop gives ``FORWARD`` with ``next_hop`` equal to the route's index and the
   next-hop entry's fields.
5. A route to an ECMP group reads the group. A group whose ``slot_count`` is 0 gives ``NO_ROUTE``
   with the route's source. Otherwise the member slot is
   ``slot_base + ((flow_hash[15:0] * slot_count) >> 16)`` and the member slot's next-hop index is
   the next hop, giving ``FORWARD``.

A key reads only the words its lookup needs: its root word, the trie node words along its path, the
result word when a trie route matched, the group, member slot and next-hop words of its route or of
its ACL redirect target, and the ACL words of its walk and leaf. A key with no route and no redirect,
a bypassed key without a redirect, a denied key and a key that already met an uncorrectable error
read no next-hop memory. Error counts follow from these reads.

These reads give ``LOOKUP_ERROR`` when they are uncorrectable:

.. list-table::
   :header-rows: 1

   * - Read
     - Gives LOOKUP_ERROR
   * - Root word, trie node word
     - Always
   * - Host slot of either bucket
     - Always, also when another slot holds the key's host route
   * - Long-prefix entry (any entry, any VRF)
     - Only to an IPv6 key without a host-table hit
   * - Route result word
     - Only when read, that is when the trie decides the route (no host or long-prefix hit and no
       error above)
   * - ECMP group, member slot, next hop
     - Always

A corrected read never changes a result.

``flow_hash`` and ``tag`` are valid in every result. ``match_len`` is valid with ``FORWARD`` and with
``NO_ROUTE`` from an empty group, and is 0 with every other status. ``NO_ROUTE`` from an empty group
has zero next-hop fields.

Pointers beyond a table
~~~~~~~~~~~~~~~~~~~~~~~

A table word that names a word of another table is checked against that table's depth before the
key uses it, so a pointer is never taken modulo the depth. The commands refuse such words (see
Command checks and ACL commands), so they can only be placed with MEM_WRITE. A route result is
valid when its kind is 0 and its index is below the next-hop depth (65,536, or 1,024 in the small
build), or its kind is 1 and its index is below the group depth (4,096, or 128 in the small
build).

.. list-table::
   :header-rows: 1

   * - Pointer
     - Out of range when
     - Gives LOOKUP_ERROR
   * - Child of a trie root or node word: ``child_base`` plus the ``ext_bitmap`` bits set below
       the key's chunk
     - At or above the depth of the next level's bank
     - Always, when the node word was read clean, its ``ext_bitmap`` bit of the key's chunk is set
       and the level is not the family's last (6 for IPv4, 11 for IPv6)
   * - Result word of a trie match: ``result_base`` + rank / 4
     - At or above the route result depth
     - Only when the trie decides the route, as for the result word read
   * - Route result of a host slot, a long-prefix entry, a trie result lane, a root's /0 route or
       an ACL redirect target
     - Not valid (kind 2 or 3, or the index at or above its table's depth)
     - When the merge uses it, that is when it decides the route of a key with ``route_enable``
       set that is neither denied nor redirected, or it is the target of the key's redirect
   * - ECMP group: ``slot_base`` + ``slot_count``
     - Above the member slot depth (65,536, or 2,048 in the small build), with ``slot_count``
       nonzero
     - When the group is read
   * - Member slot: next-hop index
     - At or above the next-hop depth
     - When the member slot is read
   * - ACL internal node (root or levels 2 to 8), its child block
     - See Tree walk
     - When the walk reads the node
   * - ACL leaf: ``row``
     - At or above the row count (2,048, or 128 in the small build)
     - When the walk reads the leaf
   * - ACL rule that wins the leaf, with ``count`` set: ``rule_id``
     - At or above the rule counter depth (16,384, or 256 in the small build)
     - When the rule wins

The key's result is LOOKUP_ERROR with zero fields apart from ``status``, ``tag`` and
``flow_hash``, as for an uncorrectable read at the same place, and it is not counted. No word is
read through the pointer for the key, with one exception: the result word address of a trie match
is formed in the cycle of its read, so that word is read and discarded. An out-of-range pointer
raises no error event. It is not counted in ``ECC_UNCORRECTABLE``, takes no error log entry and
sets no ``IRQ_STATUS`` bit, and neither does an error in a word that it would have aliased. A
group word with ``slot_count`` above 4,096 is used as stored in the member slot formula.

In the full-size build a next-hop index, a member slot next-hop index, a leaf row and a rule id
cannot exceed their tables, because each field is exactly as wide as its table's address.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

The latency L is 56 clocks for every key and family (``CONFIG.LATENCY``). A key accepted in cycle t
has its result's ``tvalid`` asserted in cycle t + L, provided the result port did not stall
(``tvalid`` high and ``tready`` low) in any cycle from t to t + L - 1. After a stall the latency
returns to L for every key accepted after the stall ends.

- With no maintenance pending, ``s_key_axis_tready`` stays high, so one key is accepted per clock
  while results are drained.
- While a command executes, one cycle in eight is a maintenance bubble, in which ``tready`` is low.
  At least 7 keys are accepted in every 8 clocks.
- ``s_key_axis_tready`` depends only on internal state, never combinationally on an input.
- Keys accepted but not yet handed over on the result port never exceed L + 1. When the result port
  stalls, ``s_key_axis_tready`` falls once that limit is reached, so no result is ever dropped.

Table accesses are placed by pipeline stage. A key accepted in cycle t is at stage n in cycle t + n.
A maintenance bubble takes the place of a key in one intake cycle, with ``s_key_axis_tready`` low,
and moves down the pipeline in key order, so its stage n is n cycles after that intake cycle. Every
table memory has a fixed access stage, given with its table. A maintenance access performed by a
bubble therefore falls between the key accepted before the bubble and the key accepted after it, and
that key order sets the commit points (see Ordering and visibility).

Commands
--------

A command is one to five 128-bit beats. The first beat is the header.

.. list-table::
   :header-rows: 1

   * - Bits of beat 0
     - Field
     - Description
   * - 7:0
     - ``opcode``
     - See the opcode table
   * - 11:8
     - ``beats``
     - Number of beats in the command, header included
   * - 15:12
     - reserved
     -
   * - 31:16
     - ``tag``
     - Returned in the completion
   * - 127:32
     - payload
     - Payload bits 95:0

The payload P is the header's bits 127:32 followed by the later beats, so beat n (n >= 1) carries
P[96 + 128n - 1 : 96 + 128(n - 1)].

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Beats
     - Payload
   * - 0x01
     - ROUTE_ADD
     - 2
     - P[7:0] prefix length, P[8] family, P[23:16] VRF, P[41:24] route result, P[223:96] prefix
   * - 0x02
     - ROUTE_DEL
     - 2
     - As ROUTE_ADD, route result ignored
   * - 0x03
     - ROUTE_MOD
     - 2
     - As ROUTE_ADD, the new route result
   * - 0x10
     - NH_WRITE
     - 1
     - P[15:0] next-hop index, P[47:16] next-hop entry
   * - 0x11
     - ECMP_GROUP
     - 1
     - P[15:0] group index (below 4,096), P[47:16] group entry
   * - 0x12
     - ECMP_MEMBER
     - 1
     - P[15:0] member slot, P[31:16] next-hop index
   * - 0x20
     - ACL_NODE
     - 2
     - P[3:0] level (2 to 9), P[19:8] word address, P[127:64] node word
   * - 0x21
     - ACL_RULE
     - 5
     - P[2:0] lane, P[18:8] row, P[24] family, P[607:96] lane word
   * - 0x22
     - ACL_ROOT
     - 2
     - P[5:0] table, P[8] version, P[186:96] root word
   * - 0x23
     - ACL_SWITCH
     - 1
     - P[5:0] table
   * - 0x30
     - COUNTER_READ
     - 1
     - P[5:0] memory id (42 rule counters, 43 next-hop counters), P[31:8] counter index, P[32] clear
   * - 0x40
     - MEM_READ
     - 1
     - P[5:0] memory id, P[31:8] word address
   * - 0x41
     - MEM_WRITE
     - 5
     - P[5:0] memory id, P[31:8] word address, P[47:32] check bits, P[48] encode, P[607:96] data
   * - 0x42
     - MEM_INJECT
     - 1
     - P[5:0] memory id, P[31:8] word address, P[41:32] bit_a, P[47] two_bits, P[57:48] bit_b
   * - 0x50
     - SYNC
     - 1
     - None

Unused payload bits are reserved.

A route result (18 bits) is a kind in bits 17:16 (0 next hop, 1 ECMP group, 2 and 3 invalid) and an
index in bits 15:0. A prefix is 128 bits, and an IPv4 prefix sits in bits 31:0 with the upper bits
ignored. Prefix bits beyond the prefix length are ignored.

The next-hop entry is ``egress_port`` in bits 7:0, ``rewrite_idx`` in 23:8, ``drop`` in 24 and
``punt`` in 25, with bits 31:26 reserved. The ECMP group entry is ``slot_base`` in bits 15:0 and
``slot_count`` (0 to 4,096) in 28:16, with bits 31:29 reserved. A group's members are the next-hop
indexes in member slots ``slot_base`` to ``slot_base + slot_count - 1``. Weights are expressed by
repeating a member in several slots, so a rebalance rewrites only the slots whose member changes.

Software must write the reserved bits of both entries as zero, but the block does not check them.
NH_WRITE and ECMP_GROUP store the whole 32-bit entry as given, reserved bits included, so MEM_READ
returns them under check bits computed over all 32 bits. Keys ignore them.

Command checks
~~~~~~~~~~~~~~

Commands are framed by ``tlast`` alone. A command runs from its header to the first beat with
``tlast``, which can be the header itself, and the beat after it is taken as the next header. Each
opcode has the fixed beat count of the table. A command whose ``beats`` field differs from it, whose
``tlast`` does not arrive on exactly that beat, or whose opcode is unknown completes with BAD_COMMAND
once its ``tlast`` has arrived. Other BAD_COMMAND cases:

- ROUTE_*: an IPv4 length above 32, an IPv6 length above 128, or a route result that is not valid
  (ROUTE_ADD and ROUTE_MOD). A valid route result is defined in Pointers beyond a table.
- NH_WRITE, ECMP_GROUP, ECMP_MEMBER: an index at or above the table's depth.
- ECMP_GROUP: a ``slot_count`` above 4,096, or ``slot_base + slot_count`` above the member slot
  depth.
- ECMP_MEMBER: a next-hop index at or above the next-hop depth.
- ACL_NODE, ACL_ROOT, ACL_RULE: see ACL commands.
- COUNTER_READ: see Counters.
- MEM_READ, MEM_WRITE: a memory id that names no built memory, or an address at or above its depth.
- MEM_INJECT: see Scrubber and error injection.

A command that is both malformed and unsupported completes with BAD_COMMAND. Reserved header and
payload bits are ignored.

Command semantics
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Effect and status
   * - ROUTE_ADD
     - Adds the prefix with its route result to the VRF and family. EXISTS if the prefix is present
       (the table is unchanged). OUT_OF_MEMORY if a trie bank or the result memory has no block for
       it, and TABLE_FULL if the host table search or the long-prefix table finds no room (the
       table is unchanged in both cases). Whether a trie insert finds its blocks depends on the
       fragmentation of the allocators, which is not specified.
   * - ROUTE_DEL
     - Removes the prefix. NOT_FOUND if it is absent. A delete never completes with OUT_OF_MEMORY
       or TABLE_FULL.
   * - ROUTE_MOD
     - Replaces the route result of a present prefix. NOT_FOUND if it is absent. A modify never
       completes with OUT_OF_MEMORY or TABLE_FULL.
   * - NH_WRITE, ECMP_GROUP, ECMP_MEMBER
     - Writes one table entry.
   * - MEM_READ
     - Returns the stored codeword of one word with its syndrome. Changes nothing.
   * - MEM_WRITE
     - Writes one word. With ``encode`` set, the check bits are computed from the data. With
       ``encode`` clear, the data and check bits are stored as given, so a test can plant a single or
       double bit error. Allocator state is not changed.
   * - SYNC
     - Changes nothing. Its commit point is the number of keys accepted before the bubble that
       performed its barrier, so every key numbered at or above it sees every earlier command.

The /0 route of a VRF and family is a route like any other (length 0) and is added, deleted and
modified with the same commands. The prefix length decides the table: IPv4 /0 to /31 and IPv6 /0
to /64 go to the trie, IPv4 /32 and IPv6 /128 to the host table, and IPv6 /65 to /127 to the
long-prefix table. Each table has its own update rules, given in its section.

An uncorrectable error on any read that a route command makes aborts it before its commit with status
ECC_ERROR and the table unchanged. The block never writes data that failed its check back under a
fresh codeword.

Completions
-----------

.. list-table::
   :header-rows: 1

   * - Bits of beat 0
     - Field
     - Description
   * - 7:0
     - ``opcode``
     - The command's opcode (the received byte, also for BAD_COMMAND)
   * - 11:8
     - ``beats``
     - Beats in the completion (5 for a MEM_READ and 2 for a COUNTER_READ that complete OK,
       otherwise 1)
   * - 31:16
     - ``tag``
     - The command's tag
   * - 39:32
     - ``status``
     - 0 OK, 1 EXISTS, 2 NOT_FOUND, 3 OUT_OF_MEMORY, 4 TABLE_FULL, 5 BAD_COMMAND, 6 ECC_ERROR,
       7 UNSUPPORTED (no command of this release returns it)
   * - 95:64
     - ``commit_point``
     - See ordering
   * - 127:96
     - ``data``
     - MEM_READ: bits 15:0 stored check bits, 27:16 syndrome, 28 corrected, 29 uncorrectable.
       ACL_SWITCH that completes OK: bit 0 is the table's new active version. Otherwise 0
   * - 15:12, 63:40
     - reserved
     -

MEM_READ adds beats 1 to 4 with the stored data bits 511:0 (beat 1 holds bits 127:0), zero above
the memory's width. COUNTER_READ that completes OK adds beat 1 with the counter word (see Counters). MEM_READ completes OK also when the word is uncorrectable, and the data field's
flags report the error. A completion whose header was unreadable (BAD_COMMAND) echoes the first beat's
opcode and tag fields.

Ordering and visibility
-----------------------

Commands execute one at a time in arrival order, and their completions leave in the same order. A
command starts only when the previous one has finished and a place for its completion is reserved,
so a stalled completion port holds ``s_cmd_axis_tready`` low and no completion is ever lost. A
command has finished when ``STATUS.CMD_BUSY`` clears, which can be before its completion leaves.

The block holds one whole command ahead of the running one. ``s_cmd_axis_tready`` is low in the
cycle after each last beat and stays low until that command starts. It does not depend otherwise on
the running command, so while a command executes, every beat of exactly one more command is
accepted.

Completions wait in a queue of four ahead of a one-beat port register, and a completion leaves the
queue when its last beat enters the port register.

- A command starts only when fewer than four completions are in the queue.
- A MEM_READ or COUNTER_READ also waits until no earlier MEM_READ or COUNTER_READ completion is in
  the queue, because the read data has one buffer.
- With the completion port stalled from an idle block, five commands with one-beat completions
  execute (one completion in the port register and four in the queue), a sixth is accepted whole,
  and ``s_cmd_axis_tready`` then stays low until the port moves.

Keys are numbered from 0 after reset in acceptance order, modulo 2^32. Each command that changes a
table has a commit point, reported in its completion: keys numbered at or above the commit point see
the command's effect and every earlier command's, and keys below it see neither the command nor any
later one. A key never sees part of a command. For a command that changes nothing the commit point
is the number of keys accepted before its last table access, or 0 if it made none.

A commit point can be lower than the number of keys accepted when the command arrived, because a
bubble already in the pipeline can perform its write. It is never lower than the number of keys
accepted L cycles before the command's last beat was accepted.

A completion is sent only after every key numbered below the commit point has passed every table read.
Memory that a ROUTE_DEL or ROUTE_ADD detached is reused only after that. When the completion of a
command arrives, every result of a key numbered below its commit point has already been decided,
though it may still wait in the result queue.

The blocks that a trie route command detached are returned to their allocators one at a time once
every key numbered below its commit point has passed every table read, which is also when its
completion may leave. Until the last one is back, the block goes on forcing maintenance bubbles
although ``STATUS.CMD_BUSY`` is clear, so ``BUBBLES`` keeps rising and ``ALLOC_FREE`` has
not reached its final value. No status bit shows this. If no other command starts and no other
maintenance is pending, the last forced bubble and the last change of ``ALLOC_FREE`` come no later
than 128 clocks after the rise of the completion's ``tvalid``.

Update time
~~~~~~~~~~~

The service time of a command is counted from the acceptance of its last beat, or from the rise of
the previous completion's ``tvalid`` if that is later, to the rise of its own completion's
``tvalid``. With keys offered at full rate, route commands average at most 1,600 clocks of service
time each, about 250,000 updates per second at 400 MHz, and so do all the commands of a mixed update
stream taken together.

A single command has a bounded service time. With keys offered at full rate and the completion port
ready, a ROUTE_ADD of a host route takes at most 64 x B + 48 x M + 400 clocks, where B is the larger
of ``BUCKET_BUDGET`` and 2 and M is ``MOVE_LIMIT``, as the command uses them. That is 4,880
clocks at the reset values, and at the largest values (255 and 15) it is 17,440 clocks, the
longest any command can take. Every other command takes at most 3,000 clocks. A scrub access that
waits when the command starts adds at most 64 clocks, and each long-prefix repair access performed
during the command adds at most 8.
The bounds are derived from one forced bubble in eight, 4 slot reads per bucket and one read and
one write per move. ``make test`` checks every command of its rule case ``command_time_bound``
against them at the small build.

Requests that meet
~~~~~~~~~~~~~~~~~~

- A key and a command that touch the same table word: the key sees the word wholly before or wholly
  after the command, as its number and the commit point say.
- Two commands that touch the same word (for example two ROUTE_MOD of routes sharing a result word):
  they take effect in command order, and the later one reads the earlier one's data.
- A MEM_WRITE to a word that a route command also writes: command order decides. The outcome of a
  MEM_WRITE into a table that an engine manages is given below.
- A CSR write of a profile while keys flow: a key uses either the old or the new profile. Keys
  accepted in or after the cycle in which the write takes effect (see Registers) use the new one,
  and earlier keys the old one. So keys accepted before the first of the write's AW and W
  handshakes use the old profile, and keys accepted after its B response use the new one.
- Several memory errors in one cycle: all are counted, each error log takes at most one of them,
  and the rest set its overflow flag (see Error log).

The other places where requests meet are given with their units:

- ACL_SWITCH and ACL words against keys in flight (see ACL and ACL commands).
- COUNTER_READ, MEM_READ, MEM_WRITE and MEM_INJECT of a counter against increments of the same
  counter (see Counters and Raw access).
- A host route that moves between its buckets against keys that look it up (see Host table
  updates).
- A long-prefix repair against a route command, MEM_WRITE or MEM_INJECT of the same entry (see
  Errors and repair).
- A scrub write-back against any other write to the same word, and MEM_INJECT against the scrubber
  and a long-prefix repair (see Write-back and the drop rule, and MEM_INJECT).
- Commands against a running command and a stalled completion port (see the start of this
  section).
- A CSR write against a read of the same register, an interrupt event against a W1C write of its
  bit, error log events against ERRLOG_POP and ERRLOG_CLEAR, and an ERRLOG_ENTRY0 read against a
  pop (see Registers and Error log).
- A write of MOVE_LIMIT or BUCKET_BUDGET against a running or waiting command (see Registers).
- A scrub access against changes of the scrub registers (see Scrubber and error injection).
- Reset against everything in flight, and the first accesses after reset (see Reset and
  initialization).

MEM_WRITE into managed tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

MEM_WRITE stores one word and changes no other state. Keys numbered at or above its commit point
see the word, and a pointer in it is checked as Pointers beyond a table says. It is meant for
repair and tests, and it does not keep the books of the engine that owns the table.

.. list-table::
   :header-rows: 1

   * - Memory
     - What keys see
     - What later commands do
     - State left unchanged
   * - Trie roots, trie levels 2 to 11, route results (ids 0 to 11)
     - The word as written
     - Route commands read trie and result words as stored and trust them. A word in a block that
       the allocator holds free is not reached by keys, because the insert that is given the
       block writes every word that its node points to before its commit. A word in a block in use is followed by every route command of that VRF
       and family whose walk or copy reads it, which can copy it into new blocks or free blocks
       that were never allocated. From then on the trie and the allocators are not consistent, and
       the outcome of later route commands of that VRF and family is not specified. The host must
       restore the word before it sends such a command.
     - Allocators, reclamation queue, ``ALLOC_FREE``
   * - Host table slots (ids 15 to 22)
     - A valid slot is found by every key whose own two buckets include it and whose family, VRF
       and address it holds, exactly like a route that an insert placed there
     - Route commands read it like any slot. ROUTE_ADD of its route completes EXISTS, ROUTE_DEL
       clears it and ROUTE_MOD rewrites it, when it lies in one of the route's two buckets. An
       insert treats a valid slot as taken and may move it, by the buckets of its own family, VRF
       and address, like any other route.
     - ``HOST_ROUTES`` and ``CUCKOO_MOVES`` (a later ROUTE_DEL of a planted route still decrements
       ``HOST_ROUTES``)
   * - Long-prefix compare array (id 24)
     - The entry as written, from the commit point on
     - Commands read the golden copy only, and only of entries in use. An entry written at an
       index not in use is unknown to them: ROUTE_DEL and ROUTE_MOD of its route complete
       NOT_FOUND, and the ROUTE_ADD that takes that index as the lowest unused one overwrites both
       copies. At an index in use, commands act on the route of the golden copy, and their write
       replaces the planted entry. A repair of the entry after an error reloads the golden copy.
     - Free-entry bitmap, ``LONG_PREFIX_ROUTES``, the golden copy
   * - Long-prefix golden copy (id 23)
     - Nothing, until a repair of the entry reloads the array from it
     - At an index in use, commands see the planted route: ROUTE_ADD of it completes EXISTS, and
       ROUTE_DEL and ROUTE_MOD act on it and write both copies. At an index not in use it is
       ignored, and the ROUTE_ADD that takes the index overwrites it.
     - Free-entry bitmap, ``LONG_PREFIX_ROUTES``, the compare array
   * - ACL roots, cut levels 2 to 9, rule lanes (ids 25 to 41)
     - The word as the ACL command would store it, without the command's format checks
     - ACL commands are unaffected. The host owns these tables, and no engine keeps state about
       their words.
     - Active version bits
   * - Next hops, ECMP groups, member slots (ids 12 to 14)
     - The word as NH_WRITE, ECMP_GROUP or ECMP_MEMBER would store it, without their checks
     - Unaffected
     - None
   * - Rule and next-hop counters (ids 42 and 43)
     - Counting goes on from the written value (see Raw access)
     - COUNTER_READ returns the written value plus later counts
     - None

Memories and SECDED
-------------------

Every table word carries SECDED check bits over the whole word. For a word of W data bits, r is the
smallest number with 2^r >= W + r + 1, and the word has r + 1 check bits. Number the codeword
positions 1 to W + r. The positions that are powers of two hold the Hamming check bits c0 to c(r-1)
(c_i at position 2^i), and the data bits d0 to d(W-1) fill the other positions in increasing order.
c_i is the XOR of the data bits whose position has bit i set. c_r is the XOR of all data bits and of
c0 to c(r-1). The stored check field holds c_i in bit i. Syndrome bits r-1:0 are the recomputed c0 to c(r-1)
XOR the stored ones, and syndrome bit r is the XOR of every stored bit (data, c0 to c(r-1) and c_r).

- A zero syndrome is a clean word.
- Syndrome bit r set is a single-bit error at the codeword position given by bits r-1:0, which is
  corrected. Position 0 means the error is in c_r. A position above W + r is uncorrectable.
- Syndrome bit r clear with nonzero bits r-1:0 is an uncorrectable (double-bit) error.

Zero data has zero check bits, so an all-zero codeword is a valid empty word.

.. list-table::
   :header-rows: 1

   * - Id
     - Memory
     - Words (full size)
     - Words (small build)
     - Data bits
     - Word format
   * - 0
     - Trie roots
     - 512
     - 512
     - 243
     - ``trie_root_t``, address {family, VRF}
   * - 1 to 10
     - Trie levels 2 to 11
     - 16K, 32K, 64K, 16K, 32K, 32K, 32K, 8K, 8K, 4K
     - 256, 256, 512, 256, 256, 256, 256, 256, 256, 256
     - 224
     - ``trie_node_t``
   * - 11
     - Route results
     - 128K
     - 512
     - 72
     - four route results, entry 0 in bits 17:0
   * - 12
     - Next hops
     - 64K
     - 1K
     - 32
     - next-hop entry
   * - 13
     - ECMP groups
     - 4K
     - 128
     - 32
     - group entry
   * - 14
     - ECMP member slots
     - 64K
     - 2K
     - 16
     - next-hop index
   * - 15 to 22
     - Host table slots (way w, slot s at id 15 + 4w + s)
     - 12K
     - 64
     - 156
     - ``host_slot_t``, address bucket
   * - 23
     - Long-prefix golden copy
     - 128
     - 16
     - 163
     - ``lp_entry_t``
   * - 24
     - Long-prefix compare array (flops)
     - 128
     - 16
     - 163
     - ``lp_entry_t``
   * - 25
     - ACL roots, address {table, version}
     - 128
     - 128
     - 91
     - ``acl_root_t``
   * - 26 to 33
     - ACL cut levels 2 to 9
     - 4K
     - 256
     - 64
     - ``acl_internal_t`` or ``acl_leaf_t``
   * - 34 to 41
     - ACL rule lanes 0 to 7, address row
     - 2K
     - 128
     - 512
     - two ``acl_rule4_t`` or one ``acl_rule6_t``
   * - 42
     - Rule counters (1R1W)
     - 16K
     - 256
     - 128
     - ``counter_word_t``
   * - 43
     - Next-hop counters (1R1W)
     - 64K
     - 1K
     - 128
     - ``counter_word_t``

Id 44 names the ACL version bits for ACL_SWITCH and holds no words, so MEM_READ, MEM_WRITE and
MEM_INJECT of it complete BAD_COMMAND. The trie word formats are given in the architecture note. A test may read them with MEM_READ but should compare
lookups against a model of the route set, not against the words.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x55415255
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x008
     - CONTROL
     - WO
     -
     - [0] ERRLOG_CLEAR: writing 1 empties both error logs and clears their overflow flags
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] CMD_BUSY (a command executes), [2] CPL_STALLED (``m_cpl_axis_tvalid``
       high and ``m_cpl_axis_tready`` low in the cycle of the read's AR handshake)
   * - 0x010
     - INIT_PROGRESS
     - RO
     - 0
     - Table words cleared so far
   * - 0x014
     - CONFIG
     - RO
     - 0x00004038, small build 0x00014038
     - [7:0] LATENCY, [15:8] result FIFO depth (64), [16] small test build
   * - 0x018
     - MOVE_LIMIT
     - RW
     - 8
     - [3:0] cuckoo move limit of a host-table insert, taken when the command starts
   * - 0x01C
     - BUCKET_BUDGET
     - RW
     - 64
     - [7:0] bucket reads allowed to one host-table insert, its own two buckets included, taken
       when the command starts
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - [0] ECC corrected, [1] ECC uncorrectable, [2] error log overflow, [3] BAD_COMMAND completed
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS
   * - 0x030, 0x034
     - KEYS_LO, KEYS_HI
     - RO
     - 0
     - Keys accepted on ``s_key_axis``, 64 bits
   * - 0x038, 0x03C
     - RESULTS_LO, RESULTS_HI
     - RO
     - 0
     - Results handed over on ``m_result_axis``, 64 bits
   * - 0x040
     - BUBBLES
     - RO
     - 0
     - Cycles in which the intake forces a maintenance bubble, also when the outstanding limit
       holds ``s_key_axis_tready`` low in that cycle. Idle cycles are not counted
   * - 0x044
     - COMMANDS
     - RO
     - 0
     - Last beats of commands accepted on ``s_cmd_axis``
   * - 0x048
     - COMPLETIONS
     - RO
     - 0
     - Last beats of completions handed over on ``m_cpl_axis``
   * - 0x050
     - ECC_CORRECTED
     - RO
     - 0
     - Corrected error events, saturating. A long-prefix compare counts one per key.
   * - 0x054
     - ECC_UNCORRECTABLE
     - RO
     - 0
     - Uncorrectable error events, saturating. A long-prefix compare counts one per key.
   * - 0x060
     - ERRLOG_STATUS
     - RO
     - 0
     - [7:0] uncorrectable log entries, [15:8] corrected log entries, [16] uncorrectable overflow,
       [17] corrected overflow
   * - 0x064
     - ERRLOG_ENTRY0
     - RO
     - 0
     - Bits 31:0 of the entry shown. A read takes a snapshot of the entry (see Error log).
   * - 0x068
     - ERRLOG_ENTRY1
     - RO
     - 0
     - Bits 63:32 of the snapshot entry, or of the entry shown while no snapshot is held
   * - 0x06C
     - ERRLOG_POP
     - WO
     -
     - A write with ``wstrb[0]`` set removes the snapshot entry, or the entry shown while no
       snapshot is held
   * - 0x070
     - SCRUB_CONTROL
     - RW
     - 0
     - [0] ENABLE: the scrubber walks the memories while set
   * - 0x074
     - SCRUB_INTERVAL
     - RW
     - 64
     - [15:0] fewest cycles from one scrub read to the next
   * - 0x078
     - SCRUB_TIMER
     - RW
     - 0
     - [15:0] cycles a scrub access may wait before it takes a key slot (0 never)
   * - 0x07C
     - SCRUB_POSITION
     - RO
     - 0
     - [29:24] memory id and [23:0] address of the word being scrubbed or next to be read
   * - 0x080 + 4i
     - ALLOC_FREE[i]
     - RO
     - depth - 127
     - Free words of allocator i (0 to 9 trie levels 2 to 11, 10 route results), delete reserve
       excluded
   * - 0x0B0
     - HOST_ROUTES
     - RO
     - 0
     - Routes held in the host table
   * - 0x0B4
     - LONG_PREFIX_ROUTES
     - RO
     - 0
     - Long-prefix entries in use
   * - 0x0B8, 0x0BC
     - ACL_VERSION_LO, ACL_VERSION_HI
     - RO
     - 0
     - Active version bit of ACL tables 0 to 31 and 32 to 63
   * - 0x0C0
     - SCRUB_PASSES
     - RO
     - 0
     - Completed scrub passes
   * - 0x0C4
     - CUCKOO_MOVES
     - RO
     - 0
     - Host-table entries moved by inserts since reset
   * - 0x100 + 4c
     - PROFILE[c]
     - RW
     - 0x00000200
     - Profile of ingress class c, see below

Counters wrap unless marked saturating. IRQ_STATUS bit 3 is set when the last beat of a BAD_COMMAND
completion is handed over. A bubble takes its key slot in a cycle in which ``s_key_axis_tready`` is
low.

A write of 1 to an IRQ_STATUS bit clears it. An event that sets the bit in the cycle in which the
write takes effect wins, so the bit stays set. ``irq`` changes in the same cycle as IRQ_STATUS, and
one cycle after a write to IRQ_ENABLE takes effect.

Each allocator holds back a delete reserve of one block of every size from 1 to 64 words, 127 words
in all, so that a delete always finds its one new block. ALLOC_FREE counts the words that are
neither in use nor in the reserve, and reads the bank depth less 127 from reset until the first
command takes a block. A delete that finds no free block of the size it needs takes one from the
reserve and leaves ALLOC_FREE unchanged. The reserve is then refilled from the blocks returned
later, so those blocks raise ALLOC_FREE by less than their size.

Commands change these registers as follows. A read whose AR handshake falls in or after the cycle
in which the command's completion ``tvalid`` rises returns the new value, except for blocks that
ALLOC_FREE gets back after the completion.

.. list-table::
   :header-rows: 1

   * - Register
     - Change
   * - HOST_ROUTES
     - After the commit write of a host route command is performed
   * - LONG_PREFIX_ROUTES
     - When a long-prefix command issues its compare array write (its commit), which can be
       before any key sees the change
   * - CUCKOO_MOVES
     - By one for each move write as it is issued, before it is performed and before the commit, so
       it rises while the insert runs and keeps the moves of an insert that a reset cuts
   * - ACL_VERSION_LO, ACL_VERSION_HI
     - In the cycle in which ACL_SWITCH is performed, which is its commit
   * - ALLOC_FREE
     - Falls when a command takes a block, before its commit. A command that completes
       OUT_OF_MEMORY or ECC_ERROR returns its blocks before its completion ``tvalid`` rises.
       Detached blocks come back when the completion may leave (see Ordering and visibility)

KEYS, RESULTS, BUBBLES, COMMANDS and COMPLETIONS count events in the cycle of their transfer or key
slot. A read of one of them returns exactly the events of the cycles before the cycle of its AR
handshake, and no event of that cycle or a later one. A read of KEYS_LO or RESULTS_LO latches the
high half of the same 64-bit value, and KEYS_HI and RESULTS_HI return the half latched by the last
read of their low half.

A read returns its data two cycles after its AR handshake. With the handshake in cycle a,
``s_csr_axil_rvalid`` is high from cycle a + 2 until the R transfer. ``s_csr_axil_arready`` is low
from cycle a + 1 through the cycle of that transfer, so one read is in flight at a time. The read
returns the register as it stands at the end of cycle a.

A write takes effect at the end of the cycle before ``s_csr_axil_bvalid`` rises. That is the cycle
after the later of its AW and W handshakes, or the cycle after the previous write's B transfer if
that is later. A read of the same register whose AR handshake falls in that cycle or later returns
the written value, and an earlier read returns the old value. ERRLOG_POP and ERRLOG_CLEAR act one
cycle later, at the end of the cycle in which ``s_csr_axil_bvalid`` rises. A write and its side
effects are therefore complete when its B response is handed over.

MOVE_LIMIT and BUCKET_BUDGET read back a write at once, but a command uses the values that stood
when it started for the whole command. A command starts in the cycle at whose end
``STATUS.CMD_BUSY`` becomes set, so a STATUS read whose AR handshake falls in that cycle is the
first to see the bit set. A write that takes effect before that cycle applies to the command. A
write that takes effect in that cycle or while the command executes applies from the next command
on, even when that command was accepted before the write.

An access to an unmapped offset returns SLVERR. Address bits 1:0 are ignored. A write to a read-only
register is ignored and returns OKAY. A read of CONTROL or ERRLOG_POP returns 0 with OKAY and has no
effect. Byte strobes are honoured. Only the bytes whose strobe is set are written, so a write to
IRQ_STATUS, CONTROL or ERRLOG_POP with ``wstrb[0]`` clear changes nothing. A write to ERRLOG_POP
with ``wstrb[0]`` set pops whatever its data.

.. list-table:: PROFILE fields
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - ``vrf``
     - VRF used when ``vrf_override`` is set
   * - 8
     - ``vrf_override``
     - Use the profile's VRF instead of the key's
   * - 9
     - ``route_enable``
     - Route lookup on (reset value 1)
   * - 10, 16:11
     - ``acl4_enable``, ``acl4_table``
     - ACL for IPv4 keys
   * - 17, 23:18
     - ``acl6_enable``, ``acl6_table``
     - ACL for IPv6 keys
   * - 31:24
     - ``port_class``
     - Port class for ACL rules

Error log
~~~~~~~~~

Every corrected or uncorrectable error on a table read, by a key or by a command, is counted and
logged. Keys compared with the long-prefix array are the exception. Each raises at most one event,
for the lowest broken entry, so these errors count keys rather than entries (see Long-prefix table,
Errors and repair).

An error reaches its log and is counted in ECC_CORRECTED or ECC_UNCORRECTABLE in the same cycle,
and it sets its IRQ_STATUS bit one cycle later. The pop and clear rules below refer to that first
cycle. A read whose AR handshake falls in it already finds the error in the log and the counter,
and a read of IRQ_STATUS finds its bit from the next cycle on.

There are two logs of 16 entries, one for uncorrectable and one for corrected errors, so a
stream of corrected errors never hides an uncorrectable one. A new entry has a repeat count of 1.
An error with the same memory and address as the newest entry of its log only increments that
entry's repeat count, also when the log is full. Any other error that finds its log full is counted
and sets the log's overflow flag.

The entry shown is the uncorrectable log's head if that log holds any entry, else the corrected
log's head, and it is 0 while both logs are empty. ERRLOG_ENTRY0 returns bits 31:0 of the entry
shown. A repeat that merges into an entry changes only its repeat count, which is in bits 63:49.

Software reads an entry with ERRLOG_ENTRY0, then ERRLOG_ENTRY1, and then writes ERRLOG_POP. Each
read of ERRLOG_ENTRY0 takes a snapshot of bits 63:32 of the entry it returns and of the log that
holds it, or notes that both logs were empty. While the snapshot is held:

- ERRLOG_ENTRY1 returns the snapshot's bits 63:32, also after an uncorrectable error has become
  the entry shown, so the two halves always belong to one entry.
- ERRLOG_POP removes the head of the snapshot's log, which is the entry that ERRLOG_ENTRY0
  returned, and leaves the other log unchanged. An entry logged after the read is therefore never
  popped unread.
- A snapshot taken while both logs were empty gives 0 in ERRLOG_ENTRY1, and a pop removes nothing.

A pop or a clear ends the snapshot when it acts, and the next read of ERRLOG_ENTRY0 takes a new
one. Without a snapshot (after reset, a pop or a clear), ERRLOG_ENTRY1 returns bits 63:32 of the
entry shown and ERRLOG_POP removes the entry shown when the pop acts. A pop with both logs empty
changes nothing. The read timing of Registers orders a read against a pop or clear. A read of
ERRLOG_ENTRY0 whose AR handshake falls before the cycle in which the pop or clear acts takes its
snapshot first, and the pop or clear then ends it (a pop removes the entry that the read
returned). A read whose handshake falls in that cycle or later sees the logs after it.

The snapshot keeps the repeat count that its ERRLOG_ENTRY0 read saw. Repeats that merge into the
entry after that read are counted in ECC_CORRECTED or ECC_UNCORRECTABLE and set their IRQ_STATUS
bit, but they are not shown, and the pop removes them with the entry.

Each log takes at most one error per cycle. When several errors of one type reach the log in one
cycle, all are counted and one is logged or merged. The others are not logged, and they set the
overflow flag and IRQ_STATUS bit 2 even when the log has room. The logged error is the one of the
first memory in this order: ids 0 to 11, then 13 and 14 (ECMP groups and member slots), then 12
(next hops), then 15 to 43.

A pop or a clear that acts in the cycle in which an error reaches the log is applied first:

- A full log that is popped takes the error as a new entry, and nothing is dropped.
- A log holding one entry that is popped takes a repeat of that entry as a new entry with a repeat
  count of 1.
- A clear keeps the error as the first entry of the emptied log. Errors of that cycle that are not
  logged set the overflow flag again.

.. list-table:: Error log entry
   :header-rows: 1

   * - Bits
     - Field
   * - 5:0
     - Memory id
   * - 29:6
     - Word address
   * - 45:30
     - Syndrome
   * - 46
     - Uncorrectable
   * - 48:47
     - Source: 0 key lookup, 1 command access, 2 scrubber
   * - 63:49
     - Repeat count, saturating

IRQ_STATUS bit 0 and 1 are set by every counted error of that type, and bit 2 by every error that
a log does not take.

Host table
----------

The host table holds IPv4 /32 and IPv6 /128 routes in 2 ways of ``HostBuckets`` buckets (12,288
in the full-size build, 64 in the small build) with 4 slots each. Slot s of way w is memory
``MEM_HOST_SLOT0 + 4w + s``, addressed by the bucket. A slot is ``host_slot_t``: bit 155 valid,
154 family, 153:146 VRF, 145:128 route result, 127:0 address (IPv4 in bits 31:0, upper bits zero).

The bucket of way w is ``(h_w * HostBuckets) >> 32``. h_0 is zlib's CRC-32 and h_1 is CRC-32C
(reflected polynomial 0x82F63B78, initial value and final XOR 0xFFFFFFFF) over 18 bytes: the family
(one byte, 0 or 1), the VRF (one byte) and the 16 address bytes, most significant first, with an
IPv4 address in the last 4 bytes after 12 zero bytes. A key looks up both buckets of its VRF,
family and destination address, and a hit in any of the 8 slots is its host route.

Every key with route lookup enabled reads the 8 slots at stage 10, whatever its family. A slot
matches when it is valid and its family, VRF and address equal the key's (an IPv4 key's address
bits 127:32 are ignored). If more than one slot matches, which happens for a moment while a route
is moved between its buckets, the lowest memory id wins. A host hit gives source 4 (host) and
``match_len`` 32 for IPv4 or 128 for IPv6. An uncorrectable slot in either bucket gives
``LOOKUP_ERROR``, even when another slot holds the route, because the broken slot may hold it too.
Each slot read with an error raises one event on its own memory id, with the bucket as address.

Maintenance accesses to the slot banks are performed at stage 10 like any other table memory.

Host table updates
~~~~~~~~~~~~~~~~~~

A route command of the host table reads the 4 slots of the route's way-0 bucket and then of its
way-1 bucket, one ordered read per slot. A slot matches when it is valid and holds the command's
family, VRF and address.

.. list-table::
   :header-rows: 1

   * - Command
     - Outcome
   * - ROUTE_ADD
     - EXISTS if a slot matches. Otherwise the first invalid slot, in the order way 0 slots 0 to
       3 and then way 1 slots 0 to 3, takes the route with one write. If all 8 slots are valid,
       the search below runs and completes OK or TABLE_FULL.
   * - ROUTE_DEL
     - Writes the matching slot to zero. NOT_FOUND if no slot matches.
   * - ROUTE_MOD
     - Rewrites the matching slot with the new route result. NOT_FOUND if no slot matches.

The search is breadth-first over buckets. Node 0 is the route's way-0 bucket and node 1 its way-1
bucket, both at depth 0, and later nodes are numbered in the order they are made. Nodes are read
in number order, 4 slot reads each. When a node of way w and depth d is read with all 4 slots
valid and d is below MOVE_LIMIT, it makes one child for each slot s from 0 to 3: the bucket of
way 1 - w that the route in slot s hashes to (from that route's own family, VRF and address), at
depth d + 1. A child is not made if its bucket equals the bucket of the node's parent, or the
child bucket of a lower slot of the same node. The first node of depth 1 or more that is read
with an invalid slot ends the search, and its lowest invalid slot is the free slot. Before each
node after node 1 is read, the search completes TABLE_FULL if BUCKET_BUDGET buckets have already
been read (the route's own two buckets count) or every node made has been read. A TABLE_FULL
search writes nothing. The search uses the MOVE_LIMIT and BUCKET_BUDGET values that stood when
the command started (see Registers), so a write during an insert does not change its outcome.

When the search ends at a node of depth d, the insert makes exactly d moves and then one commit
write. The first move takes the route in the parent's slot that made the node, reads it again
and writes it unchanged into the free slot. Each later move does the same one level up, into the
slot that the previous move emptied, and the new route is written last into the slot of the key's
own bucket that the last move emptied. That last write is the commit. Every write is a whole
slot, and a route that moves stays findable by every key throughout (see the update protocol
note).

An uncorrectable read aborts the command with ECC_ERROR. Whether the command's slot reads after the
uncorrectable one are made, and their errors counted and logged, is free. An abort in the key's
buckets or in the search writes nothing. An abort on the read of a route to be moved, after one or
more moves, clears the old slot of the last moved route with an ordered write before the completion.
The table then holds every route it held before the command exactly once, and the routes already
moved sit in their new slots.

HOST_ROUTES counts the routes added less the routes deleted by commands, and CUCKOO_MOVES counts
every move write since reset, including the move before an abort. Both wrap.

Long-prefix table
-----------------

The long-prefix table holds up to ``LongPrefixEntries`` IPv6 routes of length 65 to 127 (128 in
the full-size build, 16 in the small build). An entry is ``lp_entry_t``: bit 162 valid, 161:154
VRF, 153:146 length, 145:128 route result, 127:0 prefix with the bits beyond the length zero.
Every IPv6 key is compared with every entry, and the longest matching entry of the key's VRF wins.

The entries are kept in flops (``MEM_LP_ARRAY``), because every entry is needed in every cycle,
and a golden copy of each is kept in SECDED SRAM (``MEM_LP_GOLDEN``). This is the one table that
is not held in SECDED SRAM alone. Each entry of the array carries its own SECDED check bits over
the 163 data bits, encoded like every other table word.

Lookup
~~~~~~

Every IPv6 key with route lookup enabled is compared at stage 6. An entry matches when it is
valid, its VRF equals the key's, its length is 65 to 127, and ``(dst_addr & mask) == prefix``,
where mask has the top ``length`` bits set. An entry with any other length never matches. The
longest match wins, and among equal lengths the lowest entry. A long-prefix hit gives source 3 and
``match_len`` equal to the entry's length, and it ranks below a host hit and above the trie.

Every entry is checked and corrected before the compare, so a single-bit error changes no result.
An uncorrectable entry, whatever its VRF, gives ``LOOKUP_ERROR`` to every IPv6 key without a host
hit that is compared while the entry is broken. A key with a host hit keeps its host route.

Errors and repair
~~~~~~~~~~~~~~~~~

Each IPv6 key with route lookup enabled that is compared while one or more entries hold an error
raises exactly one error event on memory id 24 (``MEM_LP_ARRAY``) with source key lookup. The event
names the lowest entry with an error, with the entry as address and the entry's syndrome, and it is
corrected or uncorrectable as that entry's error is, even when a higher entry is uncorrectable and
the key gets ``LOOKUP_ERROR``. Entries whose repair gave up (below) are left out of this choice. A
key with a host hit raises the event too. The event is counted and logged like any other, so the
error counters count keys, not entries. For example, one uncorrectable entry met by 100 keys adds
100 to ``ECC_UNCORRECTABLE``, and one key that meets two broken entries adds 1 in all.

The first such event starts a repair of that entry at once: an ordered read of its golden word,
then an ordered write of the array entry with the golden data and fresh check bits. The unit
requests maintenance bubbles until both are posted, so the repair gets a bubble even at full key
rate. One entry is repaired at a time, and errors seen during a repair are logged only. The repair
uses requester 5 of the maintenance queue, and its accesses carry no commit and are not reported to
the host.

With no command executing and the scrubber disabled, the bubble that performs the repair write
enters the pipeline at most 26 cycles after the key that started the repair. With the scrubber
enabled the bound is 130 cycles, because the scrubber can post one access ahead of the repair's
read and one ahead of its write, and a counter access waits for its bubble to reach the counters'
access stage.

The requesters of commands (0 to 4) rank above the repair, so while a command executes, a repair
access is posted only in a cycle in which no command access is offered, and never between the read
and the write of a MEM_INJECT. A command can hold each of the two repair accesses back until it has
posted its last access, so beside commands no fixed figure applies. Once ``STATUS.CMD_BUSY`` stays
clear, the bound with the scrubber enabled applies again, counted from the later of the key's
acceptance and the cycle in which the bit cleared.

A route command that changes an entry marks it from its golden write until its array write, which
is its commit (see Long-prefix table updates). The mark is set when the command's golden write of
the entry is performed and cleared when the command's array write of the entry is performed, both
at stage 6. Reset clears every mark. No other access sets or clears a mark, MEM_WRITE and
MEM_INJECT of either copy included.

A repair write changes the entry only if all of the following hold when it is performed:

- the entry holds an error (corrected or uncorrectable),
- the entry is not marked,
- neither copy of the entry was written since the repair's golden read was performed. Writes by a
  command, by MEM_WRITE or MEM_INJECT and by a scrubber write-back all count.

Otherwise the repair write is performed without changing the entry and the repair ends. A later key
that meets the error starts a new repair, which reads the golden word again.

If the golden word is uncorrectable, its read is logged on memory id 23 (``MEM_LP_GOLDEN``) as a
command access (source 1), nothing is written, and the entry is neither reported nor repaired again
until the array entry or its golden word is written, or the block is reset. Its uncorrectable state
keeps giving ``LOOKUP_ERROR``.

Keys see these writes as follows:

- A repair write that changes the entry is seen by the keys numbered at or above its bubble's key
  number. A key numbered below it sees the broken entry.
- A route command's new entry is seen by exactly the keys numbered at or above the command's
  commit point. A repair write performed while the entry is marked changes nothing, so no repair
  shows the new entry early. A repair whose golden read came before the command's golden write
  changes nothing after that write, so no repair brings the old entry back after the commit.
- If the entry holds an error when the command's golden write is performed, it keeps that error
  until the command's array write. Every key numbered at or above the golden write's bubble and
  below the commit point sees the broken entry, so an uncorrectable entry gives ``LOOKUP_ERROR`` to
  each of those IPv6 keys without a host hit, and the command's array write removes the error.

Maintenance
~~~~~~~~~~~

Maintenance accesses to both copies are performed at stage 6 when a bubble passes, like every
table memory. MEM_READ of the array returns the stored entry and its check bits, with the
syndrome, and a read that meets an error raises an event with source command access. MEM_WRITE
of the array with ``encode`` clear stores the given check bits, so a test can plant an error in an
entry. The update engine writes the golden copy and then the array, and the array write is the
visible one.

Long-prefix table updates
~~~~~~~~~~~~~~~~~~~~~~~~~

The block keeps a bitmap of the entries in use, cleared by reset. A route is its VRF, length and
prefix with the bits beyond the length cleared, so two commands whose prefixes differ only beyond
the length name the same route. A command first reads the golden copy of every entry in use, in
index order, with ordered reads, and stops at the first entry that holds the route. Reads already
posted past that entry are ignored, an uncorrectable one included. How many are posted is free, so
their errors may or may not be counted and logged.

.. list-table::
   :header-rows: 1

   * - Command
     - Outcome
   * - ROUTE_ADD
     - EXISTS if an entry holds the route. Otherwise TABLE_FULL if every entry is in use, else the
       lowest unused entry takes the route.
   * - ROUTE_DEL
     - Writes zero to the entry that holds the route. NOT_FOUND if none does.
   * - ROUTE_MOD
     - Rewrites the entry with the new route result. NOT_FOUND if none holds the route.

Every change writes the golden copy first and then the compare array entry at the same index with
the same data. The compare array write is the commit. An uncorrectable golden copy read aborts the
command with ECC_ERROR and nothing written. LONG_PREFIX_ROUTES counts the entries in use.

ACL
---

A profile enables an ACL per family and names one of 64 tables for it. Each table has two root
words, at address ``{table, version}`` of ``MEM_ACL_ROOT``, and an active version bit. A key
samples the active version of its table at stage 1. ``ACL_SWITCH`` flips the bit as an ordered
access performed at stage 1, so keys numbered below its commit point use the old root and every
later key the new one.

The walk starts at the root and reads one node per level from ``MEM_ACL_L2`` to ``MEM_ACL_L9``.
A node is empty, internal or a leaf. An internal node names up to three cuts of the key fields and
a child base, and its child is at ``child_base + {cut0, cut1, cut2}`` in the next level. A leaf
names a rule row and a mask of up to 8 of the row's 16 slots. IPv4 slot s is half s % 2 of lane
s / 2 (half 0 in bits 255:0), and IPv6 slot s is lane s. The word formats are given in Word formats
below.

A rule matches when it is valid and every field matches: the top ``len`` bits of the source and
destination prefixes (length 0 matches every address, and a length above the address width, 33 to
63 for IPv4 or 129 to 255 for IPv6, compares every bit), the source and destination ports within
``lo`` to ``hi`` inclusive, and ``(key & mask) == (value & mask)`` for protocol, DSCP, TCP flags
and port class. The key's family selects the rule format of the lane words. Among the matching
rules of the leaf the lowest priority value (``rank``) wins, then the lowest rule id, then the lowest slot. With no
match, or at an empty node, the root's default action applies with ``acl_hit`` clear.

A key reads the lanes that hold a slot of its leaf (IPv4 lane l for slot 2l or 2l + 1, IPv6
lane l for slot l) at the leaf's row, and no other. IPv6 mask bits 8 to 15 are ignored. A key whose
ACL does not apply, whose walk met an error, or whose walk ended at an empty node reads no lane. An
uncorrectable word in a lane the key reads is an error of the key's ACL path, and a word in a lane
it does not read has no effect on it and raises no error event.

The merge decides a key's result from its route and its ACL action. The first row whose condition
holds gives the result. "Rule fields" are ``acl_hit`` set, ``rule_id`` and ``acl_count`` (the
rule's count bit) when a rule matched, and zero otherwise.

.. list-table::
   :header-rows: 1

   * - Condition
     - ``status``
     - ``source``
     - Next-hop fields and ``match_len``
     - ``qos`` and rule fields
   * - An uncorrectable read or a pointer beyond its table in the ACL path, a valid root of the
       other family, or an uncorrectable read or a trie child or result word beyond its table in the
       route path with ``route_enable`` set
     - LOOKUP_ERROR
     - none
     - zero
     - zero
   * - The action has ``deny``
     - DENY
     - none
     - zero
     - from the action and the rule
   * - The action has ``redirect``
     - as Results steps 4 and 5 for the target
     - ACL redirect
     - from the target, ``match_len`` 0
     - from the action and the rule
   * - ``route_enable`` clear
     - BYPASS
     - none
     - zero
     - from the action and the rule
   * - Otherwise
     - as Results steps 3 to 5
     - from the route
     - from the route
     - from the action and the rule

"The action" is the matched rule's action, or the root's default action without a match. It takes
part only when the key's profile enables the ACL for the key's family and the root is valid. A key
without an applied ACL has zero ``qos`` and rule fields and follows the Results steps. A redirect
applies also when ``route_enable`` is clear or the key has no route. A redirect target that is not a
valid route result gives LOOKUP_ERROR, as does an out-of-range group or member slot, or an
uncorrectable group, member slot or next-hop read, made for a redirect, and every LOOKUP_ERROR result has zero fields apart from ``status``, ``tag`` and
``flow_hash``. A denied key reads no group, member slot or next-hop word.

Word formats
~~~~~~~~~~~~

The ACL words are the packed structs ``acl_action_t``, ``acl_root_t``, ``acl_internal_t``,
``acl_leaf_t``, ``acl_rule4_t`` and ``acl_rule6_t`` of the package. The formats are the same in both
builds. Bits that no table lists are reserved, and keys ignore them.

.. list-table:: Action (``acl_action_t``, 25 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 24
     - ``deny``
     - Deny the key
   * - 23
     - ``redirect``
     - Send the key to ``target``
   * - 22
     - ``count``
     - Count the keys that the rule matches (see Counters)
   * - 21:18
     - ``qos``
     - QoS class
   * - 17:0
     - ``target``
     - Redirect target, a route result

.. list-table:: Root word (``acl_root_t``, 91 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 90
     - ``valid``
     - An invalid root applies no ACL
   * - 89
     - ``family``
     - 0 IPv4, 1 IPv6
   * - 88:64
     - ``default_action``
     - Action without a matching rule
   * - 63:0
     - ``node``
     - The tree's first node, a node word as below

Bits 1:0 of every node word hold its kind: 0 empty, 1 internal and 2 leaf (kind 3 is covered in
Tree walk). Bits 63:2 of an empty node are ignored.

.. list-table:: Internal node (``acl_internal_t``, 64 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 55:44
     - ``child_base``
     - First word of the child block in the next level's bank
   * - 43:30
     - ``cut2``
     - Cut 2, the low bits of the child index
   * - 29:16
     - ``cut1``
     - Cut 1
   * - 15:2
     - ``cut0``
     - Cut 0, the high bits of the child index
   * - 1:0
     - ``kind``
     - 1

.. list-table:: Cut (``acl_cut_t``, 14 bits within the node word)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 13:11
     - ``field``
     - Key field, by the codes below
   * - 10:4
     - ``offset``
     - Lowest field bit taken
   * - 3:0
     - ``width``
     - Bits taken, 0 for no cut

.. list-table:: Cut field codes
   :header-rows: 1

   * - Code
     - Field
     - Width
   * - 0
     - source address
     - 128
   * - 1
     - destination address
     - 128
   * - 2
     - source port
     - 16
   * - 3
     - destination port
     - 16
   * - 4
     - protocol
     - 8
   * - 5
     - DSCP
     - 6
   * - 6
     - TCP flags
     - 8
   * - 7
     - port class (from the profile)
     - 8

.. list-table:: Leaf (``acl_leaf_t``, 64 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 28:13
     - ``slot_mask``
     - Bit s selects slot s of the row
   * - 12:2
     - ``row``
     - Rule row in every lane bank
   * - 1:0
     - ``kind``
     - 2

An IPv4 rule (``acl_rule4_t``) fills half a lane word and an IPv6 rule (``acl_rule6_t``) a whole
one. Both hold the same fields, and only the prefixes and their lengths differ in width.

.. list-table:: Rules (``acl_rule4_t``, 256 bits, and ``acl_rule6_t``, 512 bits)
   :header-rows: 1

   * - IPv4 bits
     - IPv6 bits
     - Field
     - Description
   * - 255
     - 451
     - ``valid``
     - An invalid rule never matches
   * - 254:230
     - 450:426
     - ``action``
     - The rule's action
   * - 229:216
     - 425:412
     - ``rule_id``
     - Rule id, also the rule counter index
   * - 215:200
     - 411:396
     - ``rank``
     - Priority, the lowest wins
   * - 199:192
     - 395:388
     - ``port_class_mask``
     -
   * - 191:184
     - 387:380
     - ``port_class``
     -
   * - 183:176
     - 379:372
     - ``tcp_flags_mask``
     -
   * - 175:168
     - 371:364
     - ``tcp_flags``
     -
   * - 167:162
     - 363:358
     - ``dscp_mask``
     -
   * - 161:156
     - 357:352
     - ``dscp``
     -
   * - 155:148
     - 351:344
     - ``proto_mask``
     -
   * - 147:140
     - 343:336
     - ``proto``
     -
   * - 139:124
     - 335:320
     - ``dst_port_hi``
     - Highest destination port matched
   * - 123:108
     - 319:304
     - ``dst_port_lo``
     - Lowest destination port matched
   * - 107:92
     - 303:288
     - ``src_port_hi``
     - Highest source port matched
   * - 91:76
     - 287:272
     - ``src_port_lo``
     - Lowest source port matched
   * - 75:70
     - 271:264
     - ``dst_len``
     - Destination prefix length
   * - 69:64
     - 263:256
     - ``src_len``
     - Source prefix length
   * - 63:32
     - 255:128
     - ``dst_prefix``
     - Destination prefix
   * - 31:0
     - 127:0
     - ``src_prefix``
     - Source prefix

Tree walk
~~~~~~~~~

The root bank ``MEM_ACL_ROOT`` (id 25) holds 128 words of 91 bits, one per table and version. The
node banks ``MEM_ACL_L2`` to ``MEM_ACL_L9`` (ids 26 to 33) hold 64-bit words, 4,096 per bank in the
full-size build and 256 in the small build. The key's ACL fields are taken at the intake:

- the enable and table of the key's family from its profile, and the profile's ``port_class``,
- the active version of that table, sampled at stage 1,
- the key's addresses, ports, protocol, DSCP and TCP flags. For an IPv4 key, address bits 127:32
  read as zero, because the key's upper bits are ignored.

A cut takes bits ``[offset + width - 1 : offset]`` of its field, with the field's least significant
bit at offset 0. Bits above the field's width read as zero, and a cut of width 0 adds no bits. The
child index is the concatenation of the three cuts with cut 0 on top, that is
``(cut0 << (width1 + width2)) | (cut1 << width2) | cut2``, and the child word is at
``child_base + index`` in the next level's bank.

A key reads no ACL word when its profile does not enable the ACL for its family. Otherwise it reads
its root word at ``{table, version}`` in stage 5, and then one node word per level, the level k
word in stage 5 + 3(k - 1), for as long as the word it has just read is a valid internal node. The
walk ends as follows.

.. list-table::
   :header-rows: 1

   * - Word read
     - Walk
     - ACL outcome
   * - Root with an uncorrectable error
     - ends
     - LOOKUP_ERROR
   * - Root with ``valid`` clear
     - ends
     - no ACL, zero ACL fields
   * - Valid root of the other family
     - ends
     - LOOKUP_ERROR
   * - Node with an uncorrectable error
     - ends
     - LOOKUP_ERROR
   * - Internal node (root or levels 2 to 8) whose cut widths add up to more than 8, or whose
       child block ends beyond the next bank (``child_base + 2^(width0 + width1 + width2)`` above
       the bank depth)
     - ends
     - LOOKUP_ERROR
   * - Other internal node (root or levels 2 to 8)
     - reads the child in the next level
     -
   * - Leaf whose row is at or above the row count
     - ends
     - LOOKUP_ERROR
   * - Other leaf
     - ends
     - the leaf's rules, else the root's default action
   * - Empty node, a node of kind 3, or an internal node in level 9
     - ends
     - the root's default action

A single-bit error in a word read is corrected, and the walk uses the corrected word. Each word
read is counted and logged as the error log says. The commands refuse kind 3, internal nodes in
level 9, child blocks beyond the next bank and rows beyond the row count, so such words can only be
placed with MEM_WRITE. The two LOOKUP_ERROR rows for them raise no error event, and the walk reads
no word through them (see Pointers beyond a table).

``ACL_VERSION_LO`` (0x0B8) and ``ACL_VERSION_HI`` (0x0BC) read the active version bits of tables 0
to 31 and 32 to 63. They reset to 0.

ACL commands
~~~~~~~~~~~~

Each ACL command writes one word, or flips one version bit, as an ordered access marked as the
command's commit. The node, root and rule words are stored as given, reserved bits included, with
their check bits computed by the block. The block checks the formats only. It does not check that a
word is reachable or that a tree is consistent.

.. list-table::
   :header-rows: 1

   * - Command
     - Memory and address
     - Completion
   * - ACL_NODE
     - ``MEM_ACL_L2`` + level - 2, the given word address
     - OK, data 0
   * - ACL_ROOT
     - ``MEM_ACL_ROOT``, address ``table * 2 + version``
     - OK, data 0
   * - ACL_RULE
     - ``MEM_ACL_LANE0`` + lane, address ``row``
     - OK, data 0
   * - ACL_SWITCH
     - the table's version bit, flipped at stage 1
     - OK, data bit 0 is the new active version

Keys numbered at or above the commit point see the written word, or after ACL_SWITCH use the new
root. Keys below it see the old one. To replace a table atomically, the host writes the new tree
into free node words and rule slots and its root into the inactive version, and then sends
ACL_SWITCH. The old tree's words may be reused once the switch's completion has arrived.

A command that fails a check completes with BAD_COMMAND and writes nothing. Reserved bits are not
checked. The checks are:

- ACL_NODE: a level outside 2 to 9, a word address at or above the bank depth, or a bad node word.
- ACL_ROOT with ``valid`` set: a bad node word (the root's family is known), or a default action
  with ``redirect`` set and a target that is not a valid route result (see Pointers beyond a
  table). A root with ``valid`` clear is written unchecked.
- ACL_RULE: a row at or above the row count (2,048, or 128 in the small build). With family IPv4,
  each of the two rules (``acl_rule4_t``, bits 255:0 and 511:256) whose ``valid`` is set is checked
  for a source or destination length above 32, for an action with ``redirect`` set and a target
  that is not a valid route result, and for an action with ``count`` set and a ``rule_id`` at or
  above the rule counter depth (16,384, or 256 in the small build). With family IPv6, the rule in
  bits 451:0 is checked the same way if valid, with lengths above 128 refused. A rule with
  ``valid`` clear is not checked.
- ACL_SWITCH: none. Every table number from 0 to 63 exists.

A node word is bad when:

- its kind is 3,
- it is internal and sent with ACL_NODE for level 9,
- it is internal and a cut of nonzero width has ``offset + width`` above its field's width (see
  Word formats). The field and offset of a cut of width 0 are not checked,
- it is internal and its three cut widths add up to more than 8,
- it is internal and its child block ends beyond the next bank, that is
  ``child_base + 2^(width0 + width1 + width2)`` is above the bank depth,
- it is a leaf whose row is at or above the row count, or whose slot mask has more than 8 bits
  set, or it is the leaf of a valid IPv6 root and any of mask bits 15:8 is set. A leaf in a node
  bank cannot know its family, so only its bit count is checked.

Counters
--------

Each rule id and each next hop has a 64-bit packet counter and a 64-bit byte counter, kept
together in one 128-bit word (``counter_word_t``, packets in bits 63:0 and bytes in bits 127:64).
The words live in two SECDED memories with 9 check bits each.

.. list-table::
   :header-rows: 1

   * - Id
     - Memory
     - Words (full size)
     - Words (small build)
     - Index
   * - 42
     - Rule counters (``MEM_RULE_COUNTER``)
     - 16,384
     - 256
     - ``rule_id``
   * - 43
     - Next-hop counters (``MEM_NH_COUNTER``)
     - 65,536
     - 1,024
     - ``next_hop``

Every key's result is counted at stage 53, in key order:

- A result with status FORWARD adds one packet and the key's ``pkt_len`` to the counter of its
  ``next_hop``.
- A result with ``acl_hit`` and ``acl_count`` set adds one packet and ``pkt_len`` to the counter of
  its ``rule_id``, whatever its status.
- The index is always below the memory's depth. A winning rule with ``count`` set and a
  ``rule_id`` beyond the rule counters gives LOOKUP_ERROR instead, and a FORWARD next hop is
  below the next-hop depth, which equals the next-hop counter depth in both builds.
- Packets and bytes wrap modulo 2^64, each on its own.

The same counter can be hit by every key in every clock, and every hit is counted once. Counting
never holds the result port and never changes L.

We read a counter with ``COUNTER_READ`` (payload in the opcode table). It is performed in a
maintenance bubble at stage 53, and its commit point is the number of keys accepted before that
bubble. The value returned counts every key numbered below the commit point since the previous read
with ``clear`` of the same counter (or since reset) and no other key. With ``clear`` set the counter
restarts from zero, so the next read counts exactly the keys from this commit point on. A read with
``clear`` is ordered like a write.

.. list-table:: COUNTER_READ outcome
   :header-rows: 1

   * - Case
     - Status
     - Beats
     - Beat 1
   * - Memory id other than 42 or 43, or index at or above the memory's depth
     - BAD_COMMAND
     - 1
     -
   * - Word readable, with or without a corrected error
     - OK
     - 2
     - The counter word, packets in bits 63:0 and bytes in bits 127:64
   * - Word uncorrectable
     - ECC_ERROR
     - 1
     -

The completion's ``data`` field is 0 for COUNTER_READ.

Errors and the poisoned word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A counter word is read, changed and written back by every increment. A corrected error is logged
and the corrected value is used, so the next increment or scrub writes the word back clean.
COUNTER_READ without ``clear`` writes nothing back.

An uncorrectable word is never written back under a fresh codeword. An increment or a scrub read
of it writes the poisoned codeword instead: data 0 and check bits 0x003 (c0 and c1 set). Its
syndrome is 0x003, a nonzero position with the overall parity clear, which is uncorrectable.

- Increments of a poisoned word leave it poisoned, and each one logs an uncorrectable error.
- COUNTER_READ of it completes with ECC_ERROR. With ``clear`` set the word becomes zero.
- MEM_WRITE of the word also repairs it.

Errors on counter reads are logged with the counter index as the address. The source is key
lookup for increments, scrubber for the scrubber's reads and command access for the others.

Raw access
~~~~~~~~~~

MEM_READ, MEM_WRITE and MEM_INJECT reach both counter memories and are performed in the same
read-modify-write sequence as the increments, so each one sits exactly between the keys ahead of its
bubble and the keys behind it, and no increment is lost.

- MEM_READ returns the stored codeword with every key below its commit point counted.
- MEM_WRITE stores a word, encoded or raw. Later keys count from the written value.
- MEM_INJECT XORs its bit pattern into the stored codeword.
- The scrubber's read writes the corrected word back, or the poisoned codeword if it was
  uncorrectable.

Scrubber and error injection
----------------------------

The scrubber reads every word of every SECDED memory in turn and writes a corrected word back. It
walks the memory ids in increasing order, skipping ids with no depth, and every address of each from
0 up. After the last word of the highest id it starts again at address 0 of the lowest id and
increments ``SCRUB_PASSES``. ``SCRUB_POSITION`` shows the word being scrubbed, or the next one
between words. A reset returns the walk to its start.

While ``SCRUB_CONTROL.ENABLE`` is set, the scrubber makes one maintenance read of the corrected word
(not a raw read) and waits for it to be performed before it goes on. Reads start at least
``SCRUB_INTERVAL`` cycles apart, and a value of 0 or 1 allows one read per word as fast as the
reads complete. A new value does not affect an access already posted. The next read starts no
sooner than the new value's cycles after the previous read started, and when the value is raised
after the old interval has run out, the difference is counted from the write. Clearing ENABLE stops
the walk after the access in progress, and setting it again resumes at ``SCRUB_POSITION``.

- A clean word is only read.
- A word with a corrected error is written back with its corrected data and freshly encoded check
  bits, as an ordered write to the same word.
- An uncorrectable word is left alone. The read logs it like any other read.
- Counter words are scrubbed by the same read, which the statistics unit turns into a zero increment
  with a write-back. The long-prefix compare array is only read. A scrub read of it logs its error
  but starts no repair, because only keys start repairs (see Long-prefix table, Errors and repair).
  The scrubber writes neither back.

An error found by a scrub read is counted and logged like any other, with source 2 (scrubber).

Bubbles and key slots
~~~~~~~~~~~~~~~~~~~~~

A scrub access is posted only while no command executes (``STATUS.CMD_BUSY`` clear), no other
maintenance access waits, and no other requester posts in the same cycle. It is then performed by the
first maintenance bubble that reaches its memory. Every intake cycle without a key is such a bubble,
so the scrubber costs no key slot. While keys are offered in every cycle and no command runs, the
scrubber makes no progress.

A command that arrives while a scrub access waits is delayed by at most that one access, because
the command's own bubbles perform it first.

With ``SCRUB_TIMER`` = T nonzero, a scrub access that has waited T cycles since it was posted
requests one forced bubble. The bubble enters the pipeline at the next forced-bubble slot, from
T + 2 to T + 10 cycles after the post, and takes a key slot like a command bubble (it is counted in
``BUBBLES``). That bubble performs the access, so each scrub access costs at most one key slot and
waits at most T + 10 cycles plus the access stage of its memory (at most 53).

The timer is compared in every cycle with the time the access has waited, so a new value applies
at once to an access that waits. The access requests its bubble in the first cycle in which it has
waited at least the new value, unless it has requested one already, and a value of 0 stops a
request that has not been made.

Pass time
~~~~~~~~~

The time a word takes is counted between changes of ``SCRUB_POSITION``. With no keys offered, every
clean word of memory id m takes the larger of ``SCRUB_INTERVAL`` and R(m) cycles, with R given in
the table below. A word that is written back takes a second access as long as its read, so it takes
the larger of ``SCRUB_INTERVAL`` and 2 x R(m) cycles. A counter word takes no second access, because
its write-back is part of the read. The first two words of each memory are the exception. Together
they take from 2 cycles less to 16 cycles more than two words of that memory. The largest case is
the rule counters with ``SCRUB_INTERVAL`` at or below 4, whose first two words take 24 cycles.

A pass covers every word of every memory with depth, 746,368 words in the full-size build and 12,064
in the small build. The pass figures below are for words without errors. With ``SCRUB_INTERVAL`` at
or below 4 the full-size pass takes 565,888 x 6 + 98,560 x 5 + 81,920 x 4 = 4,215,808 cycles for the
words and at most 704 more for the first words of the 44 memories, about 4.22 million cycles (10.5
ms at 400 MHz). At 10 it takes about 7.46 million cycles (18.7 ms), and at the reset value of 64
about 47.8 million cycles (0.12 s).

With keys offered in every cycle and ``SCRUB_TIMER`` = 0 a pass never completes. With a timer T each
word takes one key slot and T + 6 cycles plus the access stage of its memory, rounded up to a
multiple of 8 because its bubble waits for a forced-bubble slot. A word that is written back takes
two key slots and twice that time. We measured this at T = 16 only, and the table gives those
figures. Counter words take at most the figure of stage 53, which is 80 cycles at T = 16, and their
time varies from word to word with the keys (from 26 to 56 cycles in our measurement). With every
counter word at 80 cycles a full-size pass at T = 16 takes about 41.2 million cycles (0.10 s).

.. list-table::
   :header-rows: 1

   * - Ids
     - Memories
     - R (cycles)
     - Cycles per word, keys in every cycle, T = 16
   * - 0, 1
     - Trie roots, trie level 2
     - 6
     - 32
   * - 2 to 4
     - Trie levels 3 to 5
     - 6
     - 40
   * - 5 to 7
     - Trie levels 6 to 8
     - 6
     - 48
   * - 8, 9
     - Trie levels 9 and 10
     - 6
     - 56
   * - 10, 11
     - Trie level 11, route results
     - 6
     - 64
   * - 12 to 14
     - Next hops, ECMP groups, ECMP member slots
     - 6
     - 72
   * - 15 to 24
     - Host table slots, long-prefix golden copy and compare array
     - 5
     - 32
   * - 25, 26
     - ACL roots, ACL cut level 2
     - 6
     - 32
   * - 27 to 29
     - ACL cut levels 3 to 5
     - 6
     - 40
   * - 30 to 32
     - ACL cut levels 6 to 8
     - 6
     - 48
   * - 33 to 41
     - ACL cut level 9, ACL rule lanes
     - 6
     - 56
   * - 42, 43
     - Rule and next-hop counters
     - 4
     - 80 at most

``make test`` measures these figures in the small build at ``SCRUB_INTERVAL`` 0, 1, 4, 5 and 10 over
a whole pass and its wrap, at 64 over ids 0 and 1, and with keys at T = 16 over ten words of every
memory from its third word on. In the small build a pass took 69,302 cycles at 4 or below and
120,646 cycles at 10.

Write-back and the drop rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write-back of a corrected word is posted only if no other requester posted any access since the
scrub read was posted. Otherwise it is dropped, and the next pass finds the word again. A write-back
that finds a command executing waits for the command to end and is dropped if the command posted
anything. It is also dropped when ENABLE is clear. So a write-back never overwrites a word that a
command or another unit wrote after the scrub read it.

MEM_INJECT
~~~~~~~~~~

``MEM_INJECT`` flips bit ``bit_a`` of the stored codeword, and bit ``bit_b`` as well when
``two_bits`` is set. Bit i below the memory's data width W is data bit i, and bit i from W on is
stored check bit i - W, so the valid indexes are 0 to W + r (with r + 1 check bits as in Memories
and SECDED). ``bit_b`` is ignored without ``two_bits``.

- A table memory gets a raw read of the stored codeword and then a raw write of the codeword with
  the bits flipped, both ordered. The write is the command's visible write, so its commit point
  divides the keys that see the old word from those that see the flipped one. The read is logged if
  the stored word already holds an error.
- A counter memory gets one access with ``flip`` set, which the statistics unit applies in its
  read-modify-write pipeline, so no increment between a read and a write is lost. The access logs
  no error, even when the word already holds one.

No other access can come between the inject's read and its write. From the post of the read until
the post of the write, the maintenance queue accepts only the inject's accesses, so no other
requester can post in between, a long-prefix repair and the scrubber included. Accesses posted
earlier are performed before the read, because the queue keeps posting order, and a scrub
write-back whose read came before the inject's read is either posted before the inject's read or
dropped. An inject therefore never undoes a newer write, and it never needs to be retried.

The completion has status OK, data 0 and one beat. BAD_COMMAND, with nothing changed, is returned for
a memory id with no depth, an address at or above the memory's depth, a ``bit_a`` above W + r, or
with ``two_bits`` set a ``bit_b`` above W + r or equal to ``bit_a``.
