Uaru-LPM architecture
=====================

Uaru-LPM is one clock domain with one fixed-latency lookup pipeline that never stalls. Every table sits
in single-port SRAM with SECDED. The update path reaches the tables only in maintenance bubbles, which
are pipeline slots that carry no key. Route updates are made in hardware by copy-on-write and a single
committing word write, and a freed block goes back to its allocator only after every key that could
still read it has passed the last table read.

The port-level behaviour is specified in the interface specification. This note describes how the
block meets it.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Key intake
     - ``uaru_key_intake``
     - Key port, profile and VRF select, CRC-32 flow hash, key numbering, bubble insertion, credits
   * - Route lookup
     - ``uaru_route_lookup`` and the trie level modules
     - Root table, trie levels 2 to 11, route result memory, route source select
   * - Next hop
     - ``uaru_nexthop``
     - ECMP group read, member slot select, member read, next-hop read, result format
   * - Result output
     - ``uaru_result_out``
     - Result FIFO and the result port
   * - Route update engine
     - ``uaru_route_engine``, ``uaru_route_dispatch``, ``uaru_route_control``, ``uaru_route_plan``,
       ``uaru_route_walk``, ``uaru_route_copy``, ``uaru_route_host``, ``uaru_route_lp``,
       ``uaru_buddy_alloc``, ``uaru_reclaim_queue``
     - Command checks and dispatch by prefix length, trie insert, delete and modify by
       copy-on-write, host table updates with cuckoo moves, long-prefix updates, allocators,
       reclamation
   * - Memory fabric
     - ``uaru_fabric``, ``uaru_ecc_ram`` and the SRAM wrappers
     - Ordered maintenance access, init engine, SECDED, error log
   * - Host interface
     - ``uaru_host_if``
     - Command parser and sequencer, table writer, completions, CSRs, interrupt

::

        s_key_axis                                                      m_result_axis
            |                                                                 ^
            v                                                                 |
     +-------------+   +----------------------------+   +-----------+   +------------+
     | key intake  |-->| route lookup               |-->| next hop  |-->| result out |
     | stages 0-4  |   | root, levels 2-11, results |   | ECMP, NH  |   | FIFO       |
     +-------------+   | stages 4-42                |   | 40-50     |   +------------+
            ^          +----------------------------+   +-----------+
            | pending         ^ ordered accesses in bubbles ^
     +-------------+   +-------------------------------------------+
     | host if     |-->| memory fabric: arbiter, init, error log   |
     | cmd, cpl,   |   +-------------------------------------------+
     | CSR, irq    |           ^
     +-------------+   +----------------------+
            |--------->| route update engine  |
                       | allocators, reclaim  |
                       +----------------------+

Pipeline
--------

Stage n is the cycle n clocks after a key's acceptance. Each record travels with a slot descriptor
(``slot_t``) that says whether it holds a key or a bubble, and carries the bubble sequence number and
the key number.

.. list-table::
   :header-rows: 1

   * - Stages
     - Work
   * - 0 to 4
     - Accept, profile, VRF, CRC-32 over the 5-tuple
   * - 4 to 37
     - Root address, then trie levels 1 to 11 from stage 5, three cycles each (read, syndrome,
       correct with bitmap, popcount and the next address)
   * - 38 to 42
     - Best match resolve and result address, result memory read and correct, source select
   * - 42 to 45
     - Route and ACL merge with the group address (42), ECMP group read and correct, multiply (45)
   * - 46 to 49
     - Member slot add with the member address (46), member read and correct
   * - 49 to 52
     - Next-hop address from the corrected member word (49), next-hop read and correct, result
       format (52)
   * - 53 to 56
     - Result FIFO, ``tvalid`` at L = 56


A memory's address is presented in its access stage. Its stored word and syndrome are registered one
cycle later, and the correction is applied in front of the user's logic, so corrected data is
available at the start of the second cycle after the access. IPv4 keys pass levels 7 to 11 without a read, as does any key whose trie path has ended.

Credits
~~~~~~~

The intake counts keys accepted and not yet handed over on the result port. It asserts ``tready`` for
the next cycle only while that count, after this cycle, is at most L. A key accepted under that rule
has at most L results ahead of it, all accepted earlier, so with no stall during its flight they have
all left by the time its own result reaches the FIFO, and it leaves exactly L cycles after acceptance.
The FIFO has 64 entries, above the L + 1 that can be outstanding. ``tready`` is a register, so there
is no combinational path from ``m_result_axis_tready`` to ``s_key_axis_tready``.

A result is written into the FIFO RAM at stage 53, and its read may be issued in the same cycle. The
RAM returns data two cycles after the read, and a read of the word written in the same cycle returns
undefined data, so the written result is carried beside such a read in two registers and used in
place of the RAM data. The data lands in one of four head registers, and ``tvalid`` rises at stage 56
when the FIFO was empty. A read is issued only while the head registers can take its data even if
the port stalls, so ``m_result_axis_tready`` has no path to the RAM pins. Four head registers are
needed to keep one result leaving per clock with two reads in flight.

Maintenance bubbles and ordered accesses
----------------------------------------

Every slot that carries no key is a bubble. The intake emits one in every cycle in which it accepts no
key, and while any command or reclamation is pending it forces one at phase 7 of a modulo-8 phase
counter, which is the one way maintenance costs a key slot. Bubbles carry an incrementing 16-bit
sequence number and the number of keys accepted before them.

The scrubber has two inputs at the intake. A waiting scrub access needs no action there, because
every cycle without a key is a bubble already. A scrub force is held until the next phase 7 and
then takes that slot like a command bubble, and the intake counts it as a bubble that took a key
slot. A force that arrives while a forced bubble is already due is served by that bubble.

Executors post requests to one queue in the fabric (``uaru_maint_arbiter``), which keeps them in
posting order. It takes at most one request per cycle, at fixed priority in this order: the host
table writer (REQ_HOST), the route engine (REQ_ROUTE), the ACL executor (REQ_ACL), the COUNTER_READ
executor (REQ_STATS), the MEM_INJECT executor (REQ_INJECT), the long-prefix repair (REQ_REPAIR) and
the scrubber (REQ_SCRUB). From the post of a MEM_INJECT raw read until the post of its raw write it
takes only REQ_INJECT, so no other requester can post between them. The queue's head and
``min_seq``, the sequence number of the bubble that performed the previous access, go to every unit.
A memory performs the head when it names that memory and the slot in the memory's access stage is a
bubble no older than ``min_seq``. The memory reports the access from a register in the next cycle,
in which the fabric removes the head and ``min_seq`` takes the performing bubble's number. The
fabric treats its own barriers the same way.

The perform decision is taken one cycle ahead of the access, from the slot one stage before the
access stage (``slot_sm1`` of ``uaru_ecc_ram``), and registered. The enable, write enable, address
select and check bits of the array are therefore flops in the access cycle, and the write data and
address come straight from the head register. This keeps the ``min_seq`` compare and the head
decode out of the cycle that drives the macro pins. With the compare in the access cycle, the enables
of a trie bank's 193 macro tiles missed the clock by 6.1 ns in synthesis. For the same
reason each memory registers the init bus, so a clear lands one cycle after the init engine names
the word, and the lookup read enable goes to the array ungated, since a lookup never meets a
maintenance access or init (the memory's checker asserts both).

Each unit (route lookup, next hop) keeps its own copy of the head in ``uaru_head_copy``, one cycle
behind the fabric, and its memories decide from that copy. No net leaves the fabric and fans out
across the chip in the decision cycle. The next head reaches the copies three cycles after an access
(the done register, the fabric's head register and the copy), so a memory holds off decisions in the
three cycles from its access on and cannot perform the old head twice. Accesses are therefore at
least four cycles apart. The ``HeadDelay``
parameter of ``uaru_ecc_ram`` gives the copy's delay, and a unit without a copy sets it to 0.

The visibility rules below hold because the access is performed while the bubble is
in the memory's access stage, with keys ahead of it already read and keys behind it not yet.

- Every command access, reads included, is performed in posting order, each in a bubble no older than
  the previous one. A key therefore sees a prefix of the write sequence at every memory, never a commit
  before its fills and never a later command's write before an earlier one's.
- A read posted after a write to the same word returns the written data, even across commands.
- A command's last write is its commit. The commit point is the key number carried by the bubble that
  performed it. Keys behind that bubble see the command at every memory, and keys ahead of it see none
  of it.
- The fabric tracks the newest bubble that has passed the last table stage (stage 50). A completion
  leaves, and a detached block is reclaimed, only after the command's last bubble has passed it.
  While the queue is idle, ``min_seq`` follows that retired number, so 16-bit wrap never makes a new
  bubble look older.
- SYNC posts a barrier that the fabric performs with the first bubble at stage 1.

Commands run one at a time. The next command may post while the previous one waits for its bubble to
retire, because the queue keeps their accesses in order.

Read responses return on one bus, the OR of the response registers of all memories, so two
responses must never fall in one cycle, or neither requester would recognise its own. A counter bank
answers six cycles after its done, and every other memory at least three cycles after it first sees
a head. After the done of a counter read, the arbiter therefore hides from the memories, for three
cycles, a head that is a read of any other memory. Writes, and reads of a counter bank, are not
held, so consecutive counter scrub words keep their pace.

Tables
------

.. list-table::
   :header-rows: 1

   * - Memory
     - Words (full size)
     - Data bits
     - Access stage
   * - Trie level 1 (roots)
     - 512 (256 VRFs x 2 families)
     - 243
     - 5
   * - Trie levels 2 to 11
     - 16K, 32K, 64K, 16K, 32K, 32K, 32K, 8K, 8K, 4K
     - 224
     - 8, 11, ... 35
   * - Route results
     - 128K
     - 72 (four results)
     - 39
   * - ECMP groups
     - 4K
     - 32
     - 41
   * - ECMP member slots
     - 64K
     - 16
     - 45
   * - Next hops
     - 64K
     - 32
     - 47

Each word carries SECDED check bits over the whole word. A RAM wrapper maps arrays over 4,096 bits onto
tiles of the ASAP7 fakeram macros in synthesis and keeps smaller arrays as flops.

Trie format
-----------

The trie is a tree bitmap of stride 6. A node at level k stands for a 6(k-1)-bit path and holds the
prefixes of lengths 6k-5 to 6k below it, so level 4 holds /19 to /24 and the dominant /24 sits with its
siblings in one node.

.. list-table:: Node word (``trie_node_t``, 224 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - reserved
     -
   * - 126:1
     - ``int_bitmap``
     - Prefixes held by the node. Bit (2^r - 2) + v stands for relative length r (1 to 6) and the top
       r bits v of the node's 6-bit chunk
   * - 190:127
     - ``ext_bitmap``
     - Children, one bit per 6-bit chunk value
   * - 206:191
     - ``child_base``
     - First word of the child block in the next level's bank
   * - 223:207
     - ``result_base``
     - First word of the result block in the route result memory

The root word (``trie_root_t``, 243 bits) is a node word with the /0 route on top: bits 241:224 hold
the default route result and bit 242 marks it valid. The root of a VRF and family is at address
{family, VRF}.

- Level k uses address bits 127 - 6(k-1) down to 122 - 6(k-1) of the 128-bit trie address. An IPv4
  address is placed in the top 32 bits.
- Children are stored contiguously in chunk order. A child's word is at ``child_base`` plus the
  number of ``ext_bitmap`` bits set below its chunk.
- Results are stored contiguously in ``int_bitmap`` order, four 18-bit results per word. The result
  of bitmap index i has rank equal to the number of ``int_bitmap`` bits set below i, and sits in word
  ``result_base`` + rank / 4, lane rank mod 4.
- Each level finds its longest internal match and carries the best match so far. The result memory is
  read once, after level 11.
- IPv4 /1 to /31 use levels 1 to 6, and IPv6 /1 to /64 use levels 1 to 11. IPv4 /32 and IPv6 /128
  belong to the host table, and IPv6 /65 to /127 to the long-prefix table.

Route lookup pipeline
---------------------

Every bank of the route lookup takes its address from pin registers in its wrapper, so the address
and read enable of an access are formed in the stage before it and loaded at the end of that stage.
A level hands its walk record (``trie_walk_t``) to the next level in that stage with the child word
address already added, and the next bank loads it without further logic.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 4
     - Root address {family, VRF} from the intake record
   * - 5, 8, ... 35
     - Access of the root and of levels 2 to 11 (level k at 5 + 3(k-1)), and the resolve of the
       previous level's match into a result entry
   * - 6, 9, ... 36
     - Stored word and syndrome registered in the memory wrapper
   * - 7, 10, ... 37
     - Correction, internal match, popcounts and the next level's child address
   * - 38
     - Resolve of level 11's match and the result word address
   * - 39
     - Result memory access, host and long-prefix match records taken
   * - 41
     - Result word corrected, route source select
   * - 42
     - Route record handed to the next-hop unit

The bitmap stage is the longest path of a level: the correction after the read register, the
popcount of the external bitmap below the key's chunk, and the add of that count to ``child_base``.
The add is a carry select. The upper ten bits of the base and the same bits plus one are ready from
the corrected word, so only a six-bit add and one select follow the popcount (the count is at most
63). The match of a level is turned into a result entry (base times four plus the two ranks) in the
next level's access stage, off this path. The root bank decides its maintenance access from its own
copy of the intake slot, delayed from stage 1 to stage 4 beside the key record, and every other bank
from the slot of the record handed to it. The unit's memories share one registered copy of the head.

The result memory is read for every key whose best match is a trie match. The host and long-prefix
records reach the unit at stage 39, after the result address has been loaded, so a key that the host
or long-prefix table decides may read a result word it does not use. Its error report is dropped at
stage 41, before it leaves the unit, so the error log and the lookup error flag see only the result
words that a route is taken from.

Route updates
-------------

The route engine runs one route command at a time and reaches the tables only through the ordered
queue. Allocator state is private to the engine, so allocation costs no slot.

- A walk reads the root and the node at each level along the prefix, and records every node word and
  its address.
- An insert into an existing node allocates a result block one entry larger, fills it with the new
  entry in rank order, and rewrites the node word in place (the commit).
- An insert whose path ends early builds the missing nodes bottom up in fresh blocks, copies the
  parent's child block one word larger with the new child in chunk order, and rewrites the parent's
  word (the commit).
- A delete copies the result block one entry smaller. A node left with no prefix and no child is
  removed from its parent's child block, and this cascades upward. The commit is the highest rewritten
  word, and every detached block goes to the reclaim queue.
- A modify rewrites the one result word in place. The /0 route is a single root-word write.
- Every block an insert needs is allocated before the first write. If an allocation fails, the blocks
  already taken go straight back, nothing is written, and the command completes with OUT_OF_MEMORY.
- An uncorrectable read on any command path aborts the command before its commit with ECC_ERROR.

The dispatch checks a route command and passes it to one of three engines by family and length. The
trie engine (control, plan, walk and copy) takes IPv4 /0 to /31 and IPv6 /0 to /64. The host table
engine takes IPv4 /32 and IPv6 /128. It reads the 8 slots of the route's two buckets, and when they
are full it runs a breadth-first search over alternate buckets, keeping its nodes in a 256-word
two-port RAM and hashing every entry it reads with its own copy of ``uaru_host_hash``. The moves are
then made from the far end back, each entry read again before it is written. The long-prefix engine
takes IPv6 /65 to /127, keeps a bitmap of the entries in use, probes the golden copy for a duplicate
and writes the golden copy before the compare array entry. The rules are in the interface
specification and the move order argument in the update protocol note.

Allocation and reclamation
--------------------------

Each trie bank from level 2 and the route result memory has a buddy allocator with blocks of 1 to 64
words. Its state sits in its own flops and memories, never in the table bank, and every allocation or
free finishes in a bounded number of cycles without a search loop over a RAM. A freed block enters the
reclaim queue tagged with the sequence number of the committing bubble, and it returns to the
allocator only after that bubble has passed stage 53 (``StageRetire``). A full reclaim queue holds the
engine off and never drops a block.

A released block waits at the head of the reclaim queue only while the engine returns the blocks of
an aborted command (at most 11) or while one allocation is in progress, which is under 64 cycles and
is asserted, so sequence numbers in the queue never drift far enough apart to wrap. An insert or
delete that finds no free block retries once after the reclaim queue has emptied, so OUT_OF_MEMORY
means that memory is short with no block still waiting for its grace period.

Each allocator keeps a delete reserve of one free block of every order. Inserts never take it, so a
delete always finds the one new block it needs, even in a full bank. A missing reserve is refilled
from the pool as soon as the pool holds a block of that order or larger, by splitting a larger block
when needed, and the allocator takes no request until it has done so. The block that a delete frees
is of the order it took or larger, so once that block is back from the reclaim queue the reserve is
whole again. ALLOC_FREE leaves the reserve out.

Bank sizes
----------

The banks are sized from the prefix-length mix of the router, an IPv4 table of 256K routes and an IPv6
table of 64K routes over 256 VRFs, with VRF tables other than the global one clustered under a few
aggregates.

- IPv4: about 55% /24, 10% /23, 20% /20 to /22 and 15% shorter.
- IPv6: about 45% /48, 15% /32, 20% /36 to /44, 10% /29 to /31, and the rest /56 and /64.

A bank at level k holds one word per level-k node, that is per distinct 6(k-1)-bit path that leads to
a route of length above 6(k-1). We estimate that count per level from the mix and double it, because a
child block is rounded up to a power of two and a copy-on-write needs a second block while the first
waits for its grace period.

.. list-table::
   :header-rows: 1

   * - Level
     - Lengths
     - Routes that need nodes there
     - Nodes (estimate)
     - Words needed
     - Bank
   * - 2
     - /7 to /12
     - every route longer than /6, per VRF and family
     - 7K (512 roots with about 14 populated /6 paths)
     - 14K
     - 16K
   * - 3
     - /13 to /18
     - every route longer than /12
     - 15K (4K /12 paths in the global IPv4 table, 40 in each other VRF, 1K IPv6)
     - 30K
     - 32K
   * - 4
     - /19 to /24
     - IPv4 /19 to /24 (about 80% of IPv4), IPv6 past /18
     - 29K (about 6 /24s and 2 /20 to /23 per populated /18)
     - 58K
     - 64K
   * - 5
     - /25 to /30
     - IPv4 /25 to /31 (rare), IPv6 /29 and longer
     - 7K
     - 14K
     - 16K
   * - 6
     - /31 to /36
     - IPv6 /32 (15%), /36, and everything longer
     - 14K
     - 28K
     - 32K
   * - 7
     - /37 to /42
     - IPv6 /37 and longer (about 70% of IPv6)
     - 15K
     - 30K
     - 32K
   * - 8
     - /43 to /48
     - IPv6 /43 to /48 (about 50% of IPv6) and longer
     - 15K (about 2 /48s per /42 path)
     - 30K
     - 32K
   * - 9
     - /49 to /54
     - IPv6 /56 and /64 (5%)
     - 3K
     - 6K
     - 8K
   * - 10
     - /55 to /60
     - IPv6 /56 and /64
     - 3K
     - 6K
     - 8K
   * - 11
     - /61 to /66
     - IPv6 /64
     - 1.6K
     - 3.2K
     - 4K

The route result memory holds 320K results at four per word, which is 80K words. Rounding each node's
result block up to a power of two costs about half again on average, so it has 128K words. A table
that does not fit its bank completes the insert with OUT_OF_MEMORY and leaves the table unchanged.

All depths are parameters of the package, so tests can build small (``UARU_SIZE_SMALL``), but the
shipped build has the sizes above.

ACL walk
--------

The walker is nine copies of one level module, one per bank. Each level takes three cycles like a
trie level. The bank is read in the first (its access stage), the stored word and its syndrome are
registered in the second, and the corrected word is decoded in the third. That third cycle is also
the address stage of the next level, so it computes the child address, and the next bank's wrapper
registers it into the macro pins.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 4
     - Root address ``{table, version}`` and read enable from the intake's record
   * - 5 + 3(k - 1)
     - Access stage of level k (the root is level 1)
   * - 6 + 3(k - 1)
     - Stored word and syndrome of level k
   * - 7 + 3(k - 1)
     - Corrected word of level k, node decode, address and read enable of level k + 1
   * - 32
     - Walk record register, the address stage of the lane banks

- The root word decides whether the ACL applies, gives the default action and the family check, and
  its node is decoded like any other.
- The child address is the longest path of the walker. The decode cycle holds the correction, for
  each of the three cuts an 8:1 field select, a 128:1 window select and the width mask, then the
  join of the cuts (two shifts of up to 8 bits) and the 12-bit add of the child base, in front of the
  bank's address mux and pin registers. Before the pin registers moved into the wrappers the join and
  the add sat in the next level's access cycle, but with the address registered one stage earlier
  there is no cycle left for them without a fourth clock per level.
- The record carries a read flag. A leaf, an empty node, an error or the last bank clear it, and
  later levels pass the record on without a read, so a key reads only the words of its own path.
- The 64 active-version bits are flops in the intake. ACL_SWITCH is performed there like a memory
  access at stage 1, by the first eligible bubble, and keys read their table's bit in the same
  stage. A key ahead of the bubble reads the old bit and every key behind it the new one.
- The ACL executor checks a command in one cycle after it starts, posts one ordered write with the
  commit mark (or the switch access), and reports done after the fabric's performed-access report.
  A command that fails a check posts nothing.

Statistics counters
-------------------

The statistics unit (``uaru_stats``) holds the rule and next-hop counter memories, one
``uaru_counter_bank`` each. A bank is a 1R1W SECDED memory (``uaru_ecc_ram_2p`` on
``uaru_sram_2p``, 128 data and 9 check bits) with a read-modify-write pipeline that takes one
operation per clock at stage 53 (``StageCounter``): the key's increment, or the maintenance access
that a bubble performs there. The result port never waits for it.

Every bank registers the row multiplexer of its wrapper (``RowMuxRegister``), so read data arrives
three cycles after the read. The full-size next-hop bank spans 512 tile rows of the 128x64 register
file and needs the register to meet the clock. We give it to the smaller banks as well, where for a
bank of one row group it is a plain read register, so every build runs the same pipeline and the
small build of the tests checks the one that is taped out.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 53
     - Perform decision, read of the key's index or of the head's address into the wrapper's pin
       registers
   * - 54
     - Array access, done register
   * - 55
     - Row-mux register
   * - 56
     - Syndrome of the stored word, compare of the index with the six older writers in flight
   * - 57
     - Base word from the array or from the newest older writer of the same index, correction,
       low 32-bit halves of the packet and byte adds
   * - 58
     - High halves with the carries, response word, error event
   * - 59
     - Result to the RAM wrapper, which encodes it and registers the pins
   * - 60
     - Array write, maintenance response

A read sees only writes presented to the wrapper before it, and a write presented at stage 59 lands
at the end of stage 60, so an access at stage 53 does not see the six writers ahead of it. Their
results are kept until stage 63 (low halves) and 64 (high halves), and the base is taken from the
newest of them that has the same index. The same counter can therefore be hit in every cycle. The
forwarding mux feeds the correction and the 32-bit add in the same stage, which is the longest path
of the unit.

Every writer carries its result as a value, an error pattern of the data bits, an error pattern of
the check bits and the syndrome of the patterns. The stored codeword is the encoded value XOR the
patterns. A clean increment has zero patterns, the poisoned word has check pattern 0x003, a read of
the array yields a check pattern recovered from the syndrome, and a raw write or a flip XORs its own
pattern and syndrome in. Because the code is linear, a younger access can decode a forwarded word
from the syndrome alone and never waits for an encoder, and a flip of a word that is still in
flight sees the word that the older access is about to write.

The COUNTER_READ executor (``uaru_counter_exec``) posts one read, with or without clear, on
REQ_STATS and completes with the corrected word of the response.

ACL leaf matcher and merge
--------------------------

The leaf matcher takes the walker's record at stage 32 and hands its result to the next-hop unit at
stage 42, where it meets the route result. It has eight lane banks of ``AclRows`` words of 512 bits.
A key reads a lane only when the lane holds a slot of its leaf, so a key whose ACL does not apply,
whose walk failed or whose walk ended at an empty node reads nothing, and an error in a lane outside
the leaf cannot touch it. The record is the address stage of the lane banks, whose wrappers register
the row and the read enables, so the lanes are read at stage 33.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 32
     - Lane read enables from the slot mask and the key's family, row address
   * - 33
     - Access stage of the lane banks
   * - 35
     - Corrected lane words. Prefix XOR under the length mask, ORed into 8-bit groups. Port range
       compares. Masked protocol, DSCP, TCP flag and port-class compares
   * - 36
     - Group reduce and the AND of all field results of each slot
   * - 37 to 40
     - Priority select, one level of a 16-input tree per stage
   * - 41
     - Hit, action, rule id and error
   * - 42
     - Leaf result register, merge in the next-hop unit

Each lane compares its word as two IPv4 rules and as one IPv6 rule. The IPv6 rule shares the port
and field comparators of the first IPv4 slot, and the key's family selects. Tree input 2l carries
lane l's IPv6 rule or its first IPv4 rule, so the input order is slot order in both families. Each
tree node compares rank and rule id (30 bits) and keeps its lower input on a tie, which gives the
lowest slot. An uncorrectable lane word may produce a false match, so an error clears the hit.

The merge sits in the next-hop unit's stage 42, and the merged group index goes straight to the
group bank's pin registers in that stage. An error from either path wins, then deny, then
redirect. A denied key leaves with the group, member and next-hop reads disabled. A redirect
replaces the route result before the group read, so it adds no stage. The QoS class, the rule
fields and the packet length travel with the key to stage 53, where the packet length is handed to
the statistics unit beside the result.

The member slot is the group's slot base plus the product of the hash's low 16 bits and the slot
count, shifted right by 16. The multiply takes stage 45, after the group word's correction, and the
add takes stage 46 in front of the member bank's pin registers. The corrected member word is the
next-hop address in stage 49.

Memory errors
-------------

Every table word is SECDED-protected over the whole word. A lookup read corrects one bit and flags
two. A key that sees an uncorrectable error anywhere in its path leaves with LOOKUP_ERROR and no next
hop. Every error is counted and logged with its memory id, address and syndrome, in one of two logs
(uncorrectable and corrected) so that a hot corrected word cannot hide an uncorrectable one. A command
that reads an uncorrectable word aborts before its commit and never writes the failed data back under
a fresh codeword.

Pointer range checks
--------------------

A pointer taken from a table word is compared with the depth of the table it names before it can
reach that table's pins, so a word planted with MEM_WRITE never aliases a word in range. A pointer
beyond its table sets the key's error flag, which the merge already turns into LOOKUP_ERROR, and
the read is not made. Each compare sits in the stage that forms the address, beside the address
logic and not behind it.

.. list-table::
   :header-rows: 1

   * - Pointer
     - Module
     - Stage
     - How
   * - Trie child word
     - ``uaru_trie_level``
     - bitmap stage of the parent (7, 10, ... 34)
     - Both upper-part compares come from the corrected base, and the low carry of the child add
       selects one, as in the carry-select add itself
   * - Trie result word
     - ``uaru_route_result``
     - 38, used at 41
     - The entry is one bit wider than the largest entry, so a base near the top cannot wrap. The
       compare is kept off the read enable, and a word read at the truncated address is discarded
       with its error event
   * - Route result (next hop or group index)
     - ``uaru_nexthop``
     - 42
     - Beside the existing kind check, on the merged target
   * - Group member slots
     - ``uaru_nexthop``
     - 45
     - ``slot_base + slot_count`` against the member depth, beside the slot multiply
   * - Member next-hop index
     - ``uaru_nexthop``
     - 49
     - Beside the member word's error check
   * - ACL child block
     - ``uaru_acl_walk_level``
     - node stage of the parent
     - Cut widths and ``child_base`` of the node word alone, beside the child index
   * - ACL leaf row
     - ``uaru_acl_walk_level``
     - node stage of the leaf
     - Compare of the leaf's row field
   * - Counted rule id
     - ``uaru_acl_leaf``
     - 41
     - Compare of the winner's rule id, which clears the hit

The commands refuse the same pointers (``uaru_route_dispatch``, ``uaru_table_writer`` and
``uaru_acl_cmd_check``). In the full-size build the next-hop index, member next-hop index, leaf row
and rule id fields are exactly as wide as their tables, so those compares are constant and
synthesis removes them. Two pointers need no check in either build. The next hop of a FORWARD
result indexes the next-hop counters, whose depth equals the next-hop table's, and the ACL root and
trie root addresses are formed from fields whose ranges fill their banks.

Scrubber and error injection
----------------------------

The scrubber (``uaru_scrub``) and the MEM_INJECT executor (``uaru_mem_inject``) are two more
requesters on the maintenance queue, REQ_SCRUB at the lowest priority and REQ_INJECT. The scrubber
keeps its position as a memory id and an address, and constant tables indexed by memory id give the
last address and the next walked id, so the walk needs no search.

We post a scrub access only when the sequencer is idle, the queue is empty and no other requester
offers in that cycle. The offer is then granted at once, so a scrub access is never queued behind
another one, and a later command can only queue behind it. The scrubber holds one access at a time
and waits for its performed report, and for the read response except on counter memories, whose
read the statistics unit answers in its own pipeline. A response is matched on memory and address,
so a late response for an earlier word is ignored.

A waiting scrub access must not make the intake insert phase-7 bubbles, or it would take key slots
(DR-07). The arbiter therefore counts the scrub accesses in its head and queue, and
``fabric_intake_queue_busy`` is set only while the queue holds something else. The scrubber drives
``scrub_intake_request`` while its access waits and pulses ``scrub_intake_force`` once per access
when ``SCRUB_TIMER`` runs out. The intake already sends every idle cycle as a bubble, so it uses
only the force, which it treats like a phase-7 bubble in the next cycle.

The write-back of a corrected word is dropped if any other requester posted after the scrub read,
which the scrubber sees on the ready vector of the arbiter. A MEM_INJECT does not rest on this rule.
Its raw read and raw write are kept together by the arbiter, which takes only REQ_INJECT between
their posts (see Maintenance bubbles and ordered accesses). The one-command rule and the scrubber's
hold-off alone would keep commands and the scrubber out of that window, but not a long-prefix
repair, which keys start. Bound checkers on the arbiter assert the orders of write-backs and injects
and the inject window, and the checker on the scrubber asserts that every offer is taken in its own
cycle.

The scrubber walks the memory ids that ``built_mem_mask`` of the package marks, and the top level
ORs the offers of every other requester into ``req_scrub_other_valid``.

The error log takes one event port per memory, 44 in all. It picks the lowest valid port of each type
and counts the events in two registered steps, first within groups of eight ports and then across the
six groups, so no stage selects among all 44. An event reaches its log and the counters in the same
cycle, two cycles after the memory reports it. The log's interrupt pulses leave it from flops, so
IRQ_STATUS takes the event one cycle after the log and the counters.

Host and long-prefix tables
---------------------------

Both tables run beside the trie from stage 4 and hand a match record (``table_match_t``: error,
hit, length, route result) to the route result stage at 39. Source select there takes the host
hit, then the long-prefix hit, then the trie's best match or the /0 route. The route result word is
read only when the trie decides, so a host or long-prefix hit never reads it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Host table (``uaru_host_table``)
     - Long-prefix table (``uaru_long_prefix``)
   * - 4 to 7
     - ``uaru_host_hash``: CRC-32 and CRC-32C as XOR trees in two halves, combine, multiply-shift
     - Key delayed to stage 7
   * - 5
     -
     - Golden copy and array decide their maintenance access, array write registered
   * - 6
     -
     - Maintenance access of both copies, every entry checked and corrected, key takes its copy
   * - 7
     -
     - Masked compare of every entry, first two select levels, lowest entry with an error
   * - 8
     -
     - Error event and repair start
   * - 8 to 10 (8 small)
     -
     - Select tree, two levels per stage, the last one alone
   * - 9
     - Both buckets to the pin registers of the 8 slot banks, maintenance decided
     -
   * - 10 to 12
     - 8 slot banks read and corrected
     -
   * - 13
     - 8 slot compares registered, lowest matching bank selected
     -
   * - to 39
     - ``uaru_match_delay``
     - ``uaru_match_delay``

The long-prefix array (``uaru_long_prefix_array``) is 128 entries of 163 data bits and 9 check bits
in flops. Each entry has its own decoder. At stage 6 the corrected data, the syndrome and the error
flags of every entry are registered for the key, and the compare at stage 7 and the select after it
work only on that copy. The copy doubles the flop count to about 44,000 at full size, and it keeps
the correction, the compare and the select in separate cycles.

Array writes follow the SRAM wrappers. The access is decided at stage 5 from the slot before the
access stage, and the write index, data and check bits are registered, so the write lands at the end
of stage 6 while the bubble is there. Keys ahead of the bubble have taken their copy already, and keys
behind it take the new entry, so a write is never torn across a key's stages. A maintenance read
takes the stored word at stage 6 into a register of its own, checks it in the next cycle with one
more decoder and corrects it after the response register, like a macro read.

Lengths are 65 to 127, so the upper 64 address bits are a plain compare and the length mask only
covers the lower half.

Repair (``uaru_long_prefix_repair``) is a small requester of its own (``REQ_REPAIR``). It reads the
golden word and writes the array with the corrected golden data through the ordered queue, and it
keeps ``repair_intake_pending`` up until both are posted, which the top level ORs into the intake's
maintenance request. A repair write is dropped at the array if the entry no longer holds an error
when the access is decided, so it cannot overwrite a newer write. An entry whose golden word is
uncorrectable is blocked from reports and repairs until either copy is written, so one bad pair does
not request bubbles forever.

The repair must also keep out of a route command's way, because the command writes the golden copy
first and the array entry, its commit, last. We keep two more things in the repair unit:

- A mark per entry (128 flops), set by a route golden write and cleared by a route array write of
  that entry. Both are seen as performed accesses at stage 6, so the vector is written at one index
  per cycle.
- A void flop for the entry being repaired. It takes the entry's mark when the golden response
  returns and is set by any later write of either copy of the entry.

The array drops a repair write while the void flop is set. Accesses are at least three cycles
apart and the golden response comes two cycles after its read, so every write seen after the
response was performed after the read, and the flop is settled a cycle before the repair write is
decided. The mark is read through a registered 128-to-1 select, which adds no path across the
entries in the cycle of the decision.

The orderings of a repair (golden read R, array write W) against a command (golden write G, array
write A) then come out as follows:

.. list-table::
   :header-rows: 1

   * - Order
     - Repair write
     - Keys below A
   * - R W G A
     - writes the old golden word
     - old entry after W
   * - R G W A
     - void, G came after R
     - broken entry
   * - G R W A
     - void, the entry is marked
     - broken entry
   * - R G A W, G R A W
     - void, A came after R (and the entry holds no error)
     - broken entry
   * - G A R W
     - writes the new golden word if the entry broke again
     - not affected

A voided repair ends, and the next key that meets the error starts a new one, so an entry marked
for a short while costs a few repair reads but never a stuck error. Without the void flop the order
R G A W with a second error planted after A would write the old entry back after the commit.

Host interface
--------------

``uaru_host_if`` holds the command parser, the sequencer, the table writer, the completion stream and
the CSR block. We keep the logic between a port and its first or last register to a handshake's few
gates, so the ports keep the neighbour's 20 percent of the clock.

- The parser stores each beat as it arrives and checks the length from the held header and the held
  beat count of the last beat. The opcode decode therefore never sits on ``s_cmd_axis_tdata``.
- The completion stream drives ``m_cpl_axis`` from an output register of one beat. A beat moves in
  when the register is empty or its beat leaves in the same cycle, so the port still takes one beat
  per clock. The queue entry is released when its last beat moves into the register, and
  COMPLETIONS and IRQ_STATUS bit 3 take the port transfer of that beat.
- A completion's retirement flag resets to 1 and stays 1 while its entry is free, so the wait
  sequence, which has no reset, is compared only after a push has written it.
- The CSR block holds the read address for one cycle after the AR handshake and evaluates the read
  multiplexer from that register. The R register takes the value at the end of that cycle.

The event counters of the CSR block count a pulse that is high in the cycle after its event. The key
intake, the parser and the completion stream drive their pulses from flops, and the CSR block
registers the result handshake itself. A counter therefore holds in cycle t + 1 every event before
cycle t. A read whose AR handshake is in cycle t samples it in cycle t + 1 from the held address,
and a read of KEYS_LO or RESULTS_LO latches the high half in that same cycle. A second register on
the intake's pulses would move KEYS and BUBBLES one cycle behind that rule.

Rules settled in the plan review
--------------------------------

These rules were settled while the plan was reviewed, before the ACL, the counters and the
scrubber were built, and those units follow them.

- ACL per family. A profile has an ACL enable and a table number for each family, so a dual-stack
  ingress class has an IPv4 and an IPv6 ACL. A key whose selected table root names the other family
  completes with LOOKUP_ERROR, which the host can avoid by programming the profile consistently.
- Counters. A counter read or clear is one operation in the statistics pipeline, placed in a bubble,
  so no increment is lost, and an uncorrectable counter word is written back poisoned.
