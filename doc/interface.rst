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
Fields marked reserved must be written as zero and read as zero.

Reset and initialization
------------------------

The block has one clock domain, so a reset always resets the whole block. When ``rst_n`` is asserted,
every key, result, command and completion in flight is discarded, every counter and register returns
to its reset value, and all routing state is forgotten. The table memories are not reset directly.
After ``rst_n`` is released, an init engine writes an all-zero codeword into every word of every
table, which is the empty entry of every table, and the update engine initializes its allocators.

- ``s_key_axis_tready`` and ``s_cmd_axis_tready`` stay low from reset until init is done. Keys and
  commands offered earlier wait.
- The CSR port is usable from the first cycle after ``rst_n`` is released. An access presented in
  that cycle is held by the master as usual and is accepted within four cycles, because the internal
  reset is released through a two-stage synchronizer and the ready signals come from flops. CSR
  accesses do not wait for init. ``STATUS.INIT_DONE`` reads 1 once init is done, and
  ``INIT_PROGRESS`` counts the table words cleared so far and ends at the depth of the deepest table
(131,072 in the full-size build). Init takes one cycle per word of the deepest table plus a few cycles (the full-size
  build needs about 131,100 cycles).
- ``m_result_axis_tvalid`` and ``m_cpl_axis_tvalid`` are low during reset and init.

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
     - A rule matched (0 until the ACL is built)
   * - 67
     - ``acl_count``
     - The matched rule counts (0 until the ACL is built)
   * - 71:68
     - ``qos``
     - QoS class (0 until the ACL is built)
   * - 85:72
     - ``rule_id``
     - Matched rule (0 until the ACL is built)
   * - 119:88
     - ``flow_hash``
     - CRC-32 flow hash of the key
   * - 127:120
     - ``match_len``
     - Length of the matched prefix (0 for the /0 route and when nothing matched)
   * - 23, 87:86
     - reserved
     -

The result of a key is decided as follows.

1. ``route_enable`` clear in the key's profile gives ``BYPASS`` with source none and zero next-hop
   fields.
2. An uncorrectable memory error on a table read in the key's path gives ``LOOKUP_ERROR`` with
   source none and zero next-hop fields, as the table of reads below lists. A key never leaves with
   a wrong next hop.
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
8 host slots of its two buckets, every long-prefix entry when it is an IPv6 key, the result word when
the trie decides its route, and the group, member slot and next-hop words of its route. A key with no
route, a bypassed key and a key that already met an uncorrectable error read no next-hop memory.
Error counts follow from these reads, and the long-prefix entries count as the Long-prefix table
section says.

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
has zero next-hop fields. A route whose index or member slot lies beyond its table is a host
programming error, and its result is not specified.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

The latency L is 53 clocks for every key and family (``CONFIG.LATENCY``). A key accepted in cycle t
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
     - Not built yet, completes with UNSUPPORTED
   * - 0x21
     - ACL_RULE
     - 5
     - Not built yet, completes with UNSUPPORTED
   * - 0x22
     - ACL_ROOT
     - 2
     - Not built yet, completes with UNSUPPORTED
   * - 0x23
     - ACL_SWITCH
     - 1
     - Not built yet, completes with UNSUPPORTED
   * - 0x30
     - COUNTER_READ
     - 1
     - Not built yet, completes with UNSUPPORTED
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
     - Not built yet, completes with UNSUPPORTED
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

Command checks
~~~~~~~~~~~~~~

Each opcode has the fixed beat count of the table. A command whose ``beats`` field differs from it,
whose ``tlast`` does not arrive on exactly that beat, or whose opcode is unknown completes with
BAD_COMMAND. The block then discards beats up to and including the next ``tlast`` and takes the beat
after it as a new header. Other BAD_COMMAND cases:

- ROUTE_*: an IPv4 length above 32, an IPv6 length above 128, or a route result of kind 2 or 3
  (ROUTE_ADD and ROUTE_MOD).
- NH_WRITE, ECMP_GROUP, ECMP_MEMBER: an index at or above the table's depth, or a ``slot_count``
  above 4,096.
- MEM_READ, MEM_WRITE: a memory id that names no built memory, or an address at or above its depth.

ROUTE_* commands for IPv4 /32 and IPv6 /65 to /128 complete with UNSUPPORTED, because the host table
and the long-prefix table are not built yet. A command that is both malformed and unsupported
completes with BAD_COMMAND. Reserved header and payload bits are ignored.

Command semantics
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Effect and status
   * - ROUTE_ADD
     - Adds the prefix with its route result to the VRF and family. EXISTS if the prefix is present
       (the table is unchanged). OUT_OF_MEMORY if a trie bank or the result memory has no block for
       it (the table is unchanged).
   * - ROUTE_DEL
     - Removes the prefix. NOT_FOUND if it is absent.
   * - ROUTE_MOD
     - Replaces the route result of a present prefix. NOT_FOUND if it is absent.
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
modified with the same commands.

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
     - Beats in the completion (5 for a MEM_READ that completes OK, otherwise 1)
   * - 31:16
     - ``tag``
     - The command's tag
   * - 39:32
     - ``status``
     - 0 OK, 1 EXISTS, 2 NOT_FOUND, 3 OUT_OF_MEMORY, 4 TABLE_FULL, 5 BAD_COMMAND, 6 ECC_ERROR,
       7 UNSUPPORTED
   * - 95:64
     - ``commit_point``
     - See ordering
   * - 127:96
     - ``data``
     - MEM_READ: bits 15:0 stored check bits, 27:16 syndrome, 28 corrected, 29 uncorrectable.
       Otherwise 0
   * - 15:12, 63:40
     - reserved
     -

MEM_READ adds beats 1 to 4 with the stored data bits 511:0 (beat 1 holds bits 127:0), zero above
the memory's width. MEM_READ completes OK also when the word is uncorrectable, and the data field's
flags report the error. A completion whose header was unreadable (BAD_COMMAND) echoes the first beat's
opcode and tag fields.

Ordering and visibility
-----------------------

Commands execute one at a time in arrival order, and their completions leave in the same order. A
command starts only when a place for its completion is reserved, so a stalled completion port holds
``s_cmd_axis_tready`` low and no completion is ever lost.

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

Requests that meet
~~~~~~~~~~~~~~~~~~

- A key and a command that touch the same table word: the key sees the word wholly before or wholly
  after the command, as its number and the commit point say.
- Two commands that touch the same word (for example two ROUTE_MOD of routes sharing a result word):
  they take effect in command order, and the later one reads the earlier one's data.
- A MEM_WRITE to a word that a route command also writes: command order decides. MEM_WRITE changes no
  allocator state, so it can corrupt a table that the route engine manages. It is meant for repair
  and tests.
- A CSR write of a profile while keys flow: a key uses either the old or the new profile, and keys
  accepted after the write's response see the new one.
- Several memory errors in one cycle: all are counted, and each error log takes one entry per cycle
  (see the error log).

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
     - Data bits
     - Word format
   * - 0
     - Trie roots
     - 512
     - 243
     - ``trie_root_t``, address {family, VRF}
   * - 1 to 10
     - Trie levels 2 to 11
     - 16K, 32K, 64K, 16K, 32K, 32K, 32K, 8K, 8K, 4K
     - 224
     - ``trie_node_t``
   * - 11
     - Route results
     - 128K
     - 72
     - four route results, entry 0 in bits 17:0
   * - 12
     - Next hops
     - 64K
     - 32
     - next-hop entry
   * - 13
     - ECMP groups
     - 4K
     - 32
     - group entry
   * - 14
     - ECMP member slots
     - 64K
     - 16
     - next-hop index
   * - 15 to 22
     - Host table slots (way w, slot s at id 15 + 4w + s)
     - 12K
     - 156
     - ``host_slot_t``, address bucket
   * - 23
     - Long-prefix golden copy
     - 128
     - 163
     - ``lp_entry_t``
   * - 24
     - Long-prefix compare array (flops)
     - 128
     - 163
     - ``lp_entry_t``

Ids 25 to 43 are reserved for the ACL and the counters, which are not built yet. The trie word
formats are given in the architecture note. A test may read them with MEM_READ but should compare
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
     - RW
     - 0
     - [0] ERRLOG_CLEAR: writing 1 empties both error logs and clears their overflow flags (reads 0)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] CMD_BUSY (a command executes), [2] CPL_STALLED (a completion waits on the port)
   * - 0x010
     - INIT_PROGRESS
     - RO
     - 0
     - Table words cleared so far
   * - 0x014
     - CONFIG
     - RO
     -
     - [7:0] LATENCY, [15:8] result FIFO depth, [16] small test build
   * - 0x018
     - MOVE_LIMIT
     - RW
     - 8
     - [3:0] cuckoo move limit (for the host table, not built yet)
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
     - Keys accepted, 64 bits. Reading KEYS_LO latches KEYS_HI
   * - 0x038, 0x03C
     - RESULTS_LO, RESULTS_HI
     - RO
     - 0
     - Results sent, 64 bits. Reading RESULTS_LO latches RESULTS_HI
   * - 0x040
     - BUBBLES
     - RO
     - 0
     - Maintenance bubbles that took a key slot
   * - 0x044
     - COMMANDS
     - RO
     - 0
     - Commands received
   * - 0x048
     - COMPLETIONS
     - RO
     - 0
     - Completions sent
   * - 0x050
     - ECC_CORRECTED
     - RO
     - 0
     - Corrected errors seen, saturating
   * - 0x054
     - ECC_UNCORRECTABLE
     - RO
     - 0
     - Uncorrectable errors seen, saturating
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
     - Head entry bits 31:0
   * - 0x068
     - ERRLOG_ENTRY1
     - RO
     - 0
     - Head entry bits 63:32
   * - 0x06C
     - ERRLOG_POP
     - WO
     -
     - Any write removes the head entry
   * - 0x080 + 4i
     - ALLOC_FREE[i]
     - RO
     -
     - Free words of allocator i (0 to 9 trie levels 2 to 11, 10 route results), delete reserve
       excluded
   * - 0x100 + 4c
     - PROFILE[c]
     - RW
     - 0x00000200
     - Profile of ingress class c, see below

Counters wrap unless marked saturating. COMMANDS counts every command at its ``tlast``, malformed
ones included. COMPLETIONS and IRQ_STATUS bit 3 count when a completion's last beat leaves. KEYS_HI
and RESULTS_HI read the value latched by the last read of the low half. An access to an unmapped offset returns SLVERR. A write to a
read-only register is ignored and returns OKAY. Byte strobes are honoured.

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
     - ACL for IPv4 keys (the ACL is not built yet)
   * - 17, 23:18
     - ``acl6_enable``, ``acl6_table``
     - ACL for IPv6 keys (the ACL is not built yet)
   * - 31:24
     - ``port_class``
     - Port class for ACL rules

Error log
~~~~~~~~~

Every corrected or uncorrectable error on a table read, by a key or by a command, is counted and
logged. There are two logs of 16 entries, one for uncorrectable and one for corrected errors, so a
stream of corrected errors never hides an uncorrectable one. A new entry has a repeat count of 1. An error with the same memory and
address as the newest entry of its log only increments that entry's repeat count. An error that
finds its log full is counted and sets the log's overflow flag. The head entry shown in ERRLOG_ENTRY0
and ERRLOG_ENTRY1 is the uncorrectable log's head if it holds any entry, else the corrected log's.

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

IRQ_STATUS bit 0 and 1 are set by every logged or counted error of that type, and bit 2 by an
overflow.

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

Each IPv6 key compared while one or more entries hold an error raises one event on error port 9
(memory id 24, source key lookup), for the lowest entry with an error, with the entry as address
and the entry's syndrome. Entries whose repair gave up (below) are left out of this choice. The
event is counted and logged like any other.

The first such event starts a repair of that entry at once: an ordered read of its golden word,
then an ordered write of the array entry with the golden data and fresh check bits. The unit
requests maintenance bubbles until both are posted, so the repair gets a bubble even at full key
rate. One entry is repaired at a time, and errors seen during a repair are logged only.

- A repair write is performed without changing the entry if the entry holds no error any more
  when its bubble arrives, because it was rewritten in the meantime.
- If the golden word is uncorrectable, its read is logged as a command access (source 1) on port
  8, nothing is written, and the entry is neither reported nor repaired again until the array
  entry or its golden word is written, or the block is reset. Its uncorrectable state keeps giving
  ``LOOKUP_ERROR``.
- The repair uses requester 5 of the maintenance queue. Its accesses carry no commit and are not
  reported to the host. A key numbered below the repair write's bubble sees the broken entry, and
  every later key sees the golden data. If a command has already rewritten the golden word and its
  array write is still waiting, the golden data is the command's new entry, which keys then see
  ahead of the command's commit point (architecture note, section Host and long-prefix tables).

Maintenance
~~~~~~~~~~~

Maintenance accesses to both copies are performed at stage 6 when a bubble passes, like every
table memory. MEM_READ of the array returns the stored entry and its check bits, with the
syndrome, and a read that meets an error raises an event with source command access. MEM_WRITE
of the array with ``encode`` clear stores the given check bits, so a test can plant an error in an
entry. The update engine writes the golden copy and then the array, and the array write is the
visible one.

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
s / 2 (half 0 in bits 255:0), and IPv6 slot s is lane s. The formats are ``acl_root_t``,
``acl_internal_t``, ``acl_leaf_t``, ``acl_rule4_t``, ``acl_rule6_t`` and ``acl_action_t`` of the
package.

A rule matches when it is valid and every field matches: the top ``len`` bits of the source and
destination prefixes (length 0 matches every address), the source and destination ports within
``lo`` to ``hi`` inclusive, and ``(key & mask) == (value & mask)`` for protocol, DSCP, TCP flags
and port class. Among the matching rules of the leaf the lowest priority value wins, then the
lowest rule id, then the lowest slot. With no match, or at an empty node, the root's default action
applies with ``acl_hit`` clear.

The ACL decides a key's result together with the route:

1. An uncorrectable read anywhere in the key's route or ACL path, or a valid root of the other
   family, gives LOOKUP_ERROR with every other field except ``tag`` and ``flow_hash`` zero.
2. An action with ``deny`` gives DENY with source none and zero next-hop fields.
3. An action with ``redirect`` replaces the route by its target with source ACL redirect and
   ``match_len`` 0, also when ``route_enable`` is clear.
4. Otherwise the route decides as for a key without ACL.

With an ACL applied, ``qos`` is the action's QoS class in every status but LOOKUP_ERROR. ``acl_hit``,
``rule_id`` and ``acl_count`` (the rule's count bit) are set only by a matching rule. A key whose
profile does not enable the ACL for its family, or whose root is not valid, has zero ACL fields.

Counters
--------

Each rule id and each next hop has a 64-bit packet counter and a 64-bit byte counter
(``counter_word_t``, packets in bits 63:0). A result with status FORWARD adds one packet and the
key's ``pkt_len`` to its next hop's counter. A result with ``acl_hit`` and ``acl_count`` set adds
the same to its rule's counter. Counters wrap modulo 2^64.

``COUNTER_READ`` reads one counter in a maintenance bubble at stage 50. Its value counts every key
numbered below its commit point and no other. With ``clear`` set the counter restarts from zero
for the keys at or above the commit point.

Scrubber and error injection
----------------------------

The scrubber reads every word of every SECDED memory in turn and writes a corrected word back.
It uses idle intake cycles only, unless ``SCRUB_TIMER`` is set. ``MEM_INJECT`` flips one or two
bits of a stored codeword for tests and bring-up.

Behaviour of the units not built yet
------------------------------------

These outcomes are fixed now, so that the units built later and their tests follow them.

- ACL per family. PROFILE holds an ACL enable and table for each family. A key whose selected ACL root
  names the other family gets LOOKUP_ERROR.
- Host table. If a ROUTE_ADD aborts with ECC_ERROR after one or more cuckoo moves, the old slot of the
  last moved entry is cleared with an ordered write before the completion, so no route is left in two
  slots and a later ROUTE_DEL removes it fully.
