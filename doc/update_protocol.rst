Update visibility protocol
==========================

Route updates reach the tables only through maintenance bubbles. The command
executor posts every access, reads included, into one ordered queue in the
fabric arbiter. A memory performs the queue head when the slot at its access
stage is a bubble whose sequence number is no older than ``min_seq``, and the
arbiter then pops the head and sets ``min_seq`` to that bubble's number. Every
command access is therefore performed in posting order, each in a bubble no
older than the one before it, and a key sees a prefix of the access sequence at
every memory.

A command becomes visible with one commit write. Blocks that the commit
detaches go to the reclaim queue tagged with the commit bubble's sequence
number, and they return to their buddy allocator only after that bubble has
passed the retire stage. Any key that could still reach such a block was
accepted before the commit bubble, so it has left every table stage by then.

This note records the rules that the RTL follows, the two Murphi models that
check them, and the behaviour of the allocator and the reclaim queue.

Rules
-----

The rules below are binding on the arbiter, the command executors, the reclaim
queue and the allocators.

1. There is one ordered queue for all requesters and memories. At most one
   access is performed every two cycles: a memory registers its done, the
   arbiter pops the head on that registered done, and the memory does not
   perform in the cycle after an access.
2. A command may post its commit as soon as its fill writes are posted. The
   queue order alone keeps every fill ahead of the commit at every key, so the
   executor does not wait for the fills to be performed.
3. ``min_seq`` only moves forward. In every cycle with no performed access the
   arbiter sets ``min_seq`` to the retired sequence number, but only when
   ``seq_ge(retired, min_seq)``. This is safe with a head waiting too, because
   every bubble still at a memory stage is newer than the retired one. A backward move lets an older bubble, still
   short of a later-stage memory, perform the next command's access there.
   For example, a route delete commits at the root (stage 4) in bubble B, and
   the next command's next-hop write (stage 47) is then performed by a bubble
   ahead of B. A key between the two sees the new next hop with the old route.
4. The executor pushes a detached block only after the perf report of its
   commit has arrived, and it tags the block with that report's sequence
   number. A block pushed earlier, with a guessed number, is released while
   keys ahead of the commit can still read it.
5. The reclaim queue releases its head only once
   ``seq_ge(fabric_retired_seq, entry seq)`` holds, and it releases in push
   order. Pushes come in commit order, so no entry behind the head can be due
   first.
6. Sequence numbers are 16 bits wide and compared modulo 2**16. Every number
   that is held (``min_seq``, the retired number, reclaim entries) must stay
   within 2**15 bubbles of the newest bubble. The commit bubble of a waiting
   entry is already in a pipeline that never stalls, so it retires within
   ``StageRetire`` cycles, and a due head is refused by its allocator only
   while the executor returns the blocks of an aborted insert. The reclaim
   checker asserts both waits: at most 1,024 cycles for the commit bubble to
   retire and at most 256 cycles of refusal.
7. Performed-access reports and read responses have no backpressure. Every
   requester takes them in the cycle they appear.
8. The blocks of an aborted insert go straight back through the allocator's
   free port, whose valid is held until ready. The executor finishes the
   command only after its last free was taken, so a following allocation
   always sees them.
9. A waiting reclaim entry does not need to request bubbles, for the reason
   given in rule 6. Counting a non-empty reclaim queue as pending maintenance
   is safe, but it costs forced bubbles for about ``StageRetire`` cycles after
   each command that detached a block.

Models
------

Two models are kept in ``model/``. Both are checked with rumur and compiled
with ``cc -O2 -mcx16``. Fields that a state does not use are undefined, which
keeps the state count small.

Slot pipeline model
~~~~~~~~~~~~~~~~~~~

``uaru_slot_pipeline.m`` runs the lookup pipeline cycle by cycle with two trie
levels. Every cycle the parent level and the child level are accessed by the
slots at their stages, the ordered queue head is performed if a bubble with
``seq_ge(seq, min_seq)`` is at its memory's stage, the retire stage updates the
retired number, the reclaim queue releases a due head, the executor takes one
step, and the intake shifts in a key or a bubble.

The memories decide one stage ahead of the access from a copy of the head
that trails the queue, so a new head is not seen at once. The model waits
``PopDelay`` cycles after an access and ``PostDelay`` cycles after a post into
an empty queue before a bubble may perform the head, 2 each, which lets
eligible bubbles pass unused as they do in the RTL (4 and 3 cycles there,
with stages further apart).

A command is finished once its commit is posted, so the next command may post
behind it before the commit is performed. A detached block waits in the
executor until the perf report of its commit gives the sequence number, and it
is pushed in that cycle. An insert or a delete waits until the previous
detached block has been pushed.

.. list-table:: Size of the slot pipeline model
   :header-rows: 1

   * - Item
     - Value
   * - Stages
     - 0 to 6, parent level accessed at 1, child level at 5, retire at 6
   * - Intake
     - a key or a bubble every cycle, a forced bubble at phase 2 of 3 while
       maintenance is pending, at most 2 keys in flight
   * - Child bank
     - 3 blocks of one word
   * - Ordered queue, reclaim queue
     - 2 entries and 1 entry
   * - Sequence numbers
     - modulo 32, held relative to the newest bubble
   * - Commands
     - insert that copies the child block and commits at the parent, delete
       that detaches the child block, and a table write that rewrites the
       child word in place without a walk, each chosen freely whenever the
       executor is idle

The child level sits PopDelay + 2 stages past the parent, the least distance at which a key fits
between a bubble that performs a parent access and an older bubble that performs the next head at
the child. With the child one stage closer, as in an earlier version of the model, no such key
exists, so a memory that ignores ``min_seq`` and an idle ``min_seq`` that moves backwards both
passed unnoticed. Only differences of sequence numbers matter, so after every cycle the model
rotates every held number to put the newest bubble at 0. That merges states that differ only by a
rotation and leaves out no behaviour. With 7 stages, ``min_seq`` can fall 8 bubbles behind the
newest one while a head waits, so the numbers wrap at 32.

The checks are:

- Ownership. No key holds a pointer to a block that is free or being refilled,
  no fill is written into a block that a key can reach, and the parent always
  points to a live block.
- Data. Each key's result equals the reference table after exactly the commits
  performed ahead of it, which is also the rule of the commit point.
- Order. The reference table is updated in perform order, so a fill performed
  after its commit, or a table write performed ahead of an earlier command's
  commit at a key, fails the data check.
- Wrap. ``min_seq``, the retired number, a waiting detached block and every
  reclaim entry stay within half the sequence range of the newest bubble.
- Deadlock. From every reachable state the executor can return to idle with
  both queues empty and no detached block waiting (a rumur liveness
  property).

Message model
~~~~~~~~~~~~~

``uaru_update_messages.m`` has no stages. A bubble performs the queue head as
it enters a three-place pipeline, and a key records the blocks that the table
reaches as it enters and may use them until it retires. The executor, the
allocator and the reclaim queue exchange single-place messages: walk read,
perf report, allocation request and response, two fill writes, commit, push,
and free from either the executor or the reclaim queue on one port. An insert
needs two blocks, so a failed second allocation aborts the insert and returns
the first block. A message that arrives in a state that does not expect it is
an error. The bank has 3 blocks, the reclaim queue 1 entry and the ordered
queue 2, with sequence numbers modulo 8.

The checks are ownership (no key and no table pointer reaches a free or fresh
block, the allocator hands out only unreachable blocks, no block is freed
twice), unexpected messages, an idle executor owning no block, and a liveness
property that every block comes back. The agents in this model may wait
without bound, which the hardware does not. Paths on which a held sequence
number would fall half the range behind are therefore dropped by an
``assume``, and the slot model checks that bound itself.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Blocks of more than one word, the buddy split and merge, and the delete
  reserve. The allocator proofs and unit tests cover them.
- More than two levels, the route result memory, the next-hop tables and
  their stages. The stages of the RTL are further apart, which gives a
  misordered access more room than the model does.
- Read response delay. The executor sees a response in the cycle of the
  access, which is earlier than the RTL and lets it act sooner.
- The RTL numbers. The model forces a bubble every third cycle instead of
  every eighth, its stages are closer together, and its sequence numbers
  wrap at 32 instead of 2**16, so that the state space stays within the
  five-minute limit. Two keys at most are in flight, the child bank has
  three one-word blocks, and the ordered and reclaim queues hold two entries
  and one.
- MEM_BARRIER, the scrubber and the other requesters, and completions.
- The default route in the parent word. It is carried but no command in the
  model changes it.

Results
~~~~~~~

Both models were run by ``time make model``, which checks each with two
threads, on a shared 8-core machine with a load average near 35. The whole
target, compiles included, took 81 s of wall time and 58 s of CPU time. The
liveness pass takes most of each model's time. Before the rotation of the
sequence numbers the slot model had 3,007,481 states, and its liveness pass
had not finished after 7 minutes.

.. list-table:: Model runs
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - Slot pipeline
     - 343,142
     - 2,058,852
     - 54 s
     - no error, liveness holds
   * - Messages
     - 270,520
     - 1,138,360
     - 10 s
     - no error, liveness holds

Each model has fault switches, all off in the committed files. Every switch
was turned on once in a copy of the current model to see that a check fails.

.. list-table:: Fault runs
   :header-rows: 1

   * - Model and switch
     - Outcome
   * - Slot, reclaim ignores the retired number
     - a key holds a freed block
   * - Slot, insert posts the commit ahead of the fill
     - a fill is written into a block that keys reach
   * - Slot, memories ignore ``min_seq``
     - a key sees a table state that never existed
   * - Slot, idle ``min_seq`` follows the retired number backwards
     - a key sees a table state that never existed
   * - Slot, a waiting reclaim entry requests no bubble
     - no error in 364,836 states, which is rule 9
   * - Messages, reclaim releases without the grace period
     - a key holds a freed block
   * - Messages, blocks pushed before the commit is reported
     - unexpected commit report
   * - Messages, an aborted insert keeps its block
     - an idle executor owns a block

The backward ``min_seq`` counterexample is the case of rule 3 at model size.
An insert commits at the parent in bubble B and empties the queue, ``min_seq``
falls back to the retired number, and a table write to the new child block,
posted at once, is performed by a bubble ahead of B. A key between the two
bubbles is behind the table write but ahead of the insert it depends on, so
its result belongs to no table state.

Tests that follow from these rules, for the top-level test plan, are the cases of
``test_spec_protocol`` in ``dv/top/test_top_spec_protocol.py`` on the small build:

- A route delete followed at once by a next-hop write to the next hop of the
  deleted route, under full traffic and with no other command queued, with
  the commit-point check (rule 3, the backward ``min_seq`` counterexample):
  ``test_spec_protocol[delete_then_nh_write]``. An insert followed at once
  by a next-hop write is ``test_review[dr02_add_then_nh_write]``.
- An insert that aborts on its second allocation while the reclaim queue holds
  due blocks of the same bank, then an insert that needs the aborted block
  (rule 8): ``test_spec_protocol[aborted_insert_reclaim]``. An insert that
  runs out of memory retries once the reclaim queue has emptied, so at an
  OUT_OF_MEMORY abort the queue is empty. The test therefore reaches the
  abort on the second allocation a few clocks after a delete's block came
  back to the same allocator, and not with a due block still waiting. An
  insert that aborts with ECC_ERROR does not wait, and
  ``test_spec_protocol[ecc_abort_reclaim]`` has the delete's block come back
  through the reclaim queue while such an insert holds a block of the same
  allocator.
- More than 2**16 bubbles with no command, then a delete whose block must come
  back (rule 6): ``test_spec_protocol[bubble_wrap_delete]``.

Host table moves
----------------

A host table insert that finds both of its buckets full makes a chain of moves ending in a free
slot. Take the path found by the search, with buckets B0 (the key's own) to Bd (the one with the
free slot F), and routes r1 to rd, where ri sits in B(i-1) and has Bi as its other bucket. The
engine writes rd into F, then r(d-1) into the slot of Bd-1 that rd left, and so on, and last the
new route into the slot of B0 that r1 left. The writes are ordered, so every key sees a prefix of
this sequence, and we argue that every prefix keeps every route findable.

- Before write k, every route is in one of its own buckets. Write k copies ri into a slot of its
  other bucket, so after it ri is in both of its buckets, and each is a valid place for it.
- Write k + 1 overwrites the old slot of ri with r(i-1). That slot held ri, whose copy from write
  k is already in place and ordered ahead of it, so no key sees ri missing.
- The slot that write 1 fills was free, so no route loses its place there.
- The last write replaces the old slot of r1, whose copy is already written, with the new route.
  It is the commit: keys from its commit point on find the new route, and earlier keys do not.

A key can see a moved route twice between two writes. Both copies carry the same route result, so
the lookup returns the same result. The search never passes through one bucket twice on the chosen
path, so no write overwrites a slot that a later write of the same chain still needs. A repeated
bucket would give a shorter path to the same free bucket, which the breadth-first order reads
first, and a node is never made for the bucket of its parent or twice from one node.

Each move reads its route again rather than using the copy read by the search. The table cannot
change in between, because commands run one at a time, but the read gives the move its own ECC
check. If that read is uncorrectable after k moves, r(k) sits in both of its buckets. The engine
then writes zero into its old slot, which is the slot the next move would have filled, and
completes with ECC_ERROR. Every route is then once in the table, and a later delete of r(k) leaves
no copy behind (DR-17).

Long-prefix writes and the duplicate probe
------------------------------------------

The long-prefix engine finds duplicates by reading the golden copy of every entry in use, one
ordered read per entry, and keeps no shadow of the keys. A shadow of {VRF, length, prefix} would
cost 144 flops and a 144-bit comparator per entry, beside the compare array that already has both.
The reads cost about one bubble each, 8 clocks with the executor requesting a bubble at every
phase 7, so a command against a full 128-entry table takes about 1,100 clocks. The cuckoo unit
bench measured 118 clocks for an insert against 16 entries in use, with a few extra bubbles. Long-prefix routes are a small part of the mixed workload of
the test plan, and the average stays far inside the 1,600-clock budget.

Every long-prefix change writes the golden copy first and the compare array entry, the commit,
last. The other order would let a repair reload between the two writes bring back the old entry
after the commit, for good. A repair write that meets the entry between the two writes is voided,
so the repair never shows the change before its commit point either.


Each trie bank from level 2 and the route result memory has one
``uaru_buddy_alloc``. It hands out aligned blocks of 2**order words (order 0
to 6) and keeps one delete reserve of every order.

The bank is cut into super-blocks of 64 words. A private RAM holds one map
word per super-block, with a bit per table word that is set while the word is
handed out or held as a reserve. Seven summary bitmaps in flops hold, per
order, which super-blocks contain a free block of that order whose buddy is
not free, and a register per order says whether any super-block does. An
allocation picks the smallest such order at or above the request, the lowest
super-block through a two-level priority encoder, and the lowest such block
in the map word, and it takes the first 2**order words of that block. A free
clears the block's bits, which merges buddies by itself.

The pick is spread over one stage per step so that none chains a wide select
with another: the order, the group of 64 super-blocks, the super-block, the
map read, the free blocks of the row, and the lowest block with its mask and
offset. The lowest block is isolated by a prefix OR rather than an add, and
the mask is built from the one-hot start bit. ``MaxOrder`` (6 in the design)
sets the super-block size, and the proofs build the allocator smaller with
it.

A missing reserve is refilled by the allocator itself as soon as the pool has
a block of that order or larger. The refill runs like an allocation of that
order, splitting a larger block when needed, and marks the block in the map.
Refills go ahead of allocation requests, lowest order first, and frees go
ahead of refills.

.. list-table:: Allocator ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``alloc_engine_ready``
     - out
     - the map is initialized, ``Depth``/64 cycles after reset
   * - ``engine_alloc_req_valid``, ``alloc_engine_req_ready``
     - in, out
     - allocation request, held until ready, one at a time
   * - ``engine_alloc_req_order``, ``engine_alloc_req_reserve``
     - in
     - block order 0 to 6, and whether the reserve may be taken
   * - ``alloc_engine_rsp_valid``, ``alloc_engine_rsp_ok``,
       ``alloc_engine_rsp_addr``
     - out
     - one-cycle response, ok low for out of memory, address aligned to the
       block size
   * - ``engine_alloc_free_valid``, ``alloc_engine_free_ready``
     - in, out
     - a block comes back, held until ready
   * - ``engine_alloc_free_addr``, ``engine_alloc_free_order``
     - in
     - the block, exactly as it was handed out
   * - ``alloc_csr_free_words``
     - out
     - clear map words, which leaves the reserves out

The rules for verification are:

- An allocation with ``reserve`` low fails exactly when no aligned free block
  of the requested order or larger exists outside the reserves.
- With ``reserve`` high, the pool is used first. Only when it has no block of
  that order is the order's reserve handed out, and only then can the request
  fail for lack of a reserve.
- A freed block refills the reserve of its own order if that reserve is gone,
  and otherwise returns to the pool.
- While a reserve is missing and the pool holds a block of its order or
  larger, ``alloc_engine_req_ready`` is low. The reserve is back within 10
  cycles per missing order, counted from the last accepted free, so within
  70 cycles.
- After reset the order-6 reserve is words 0 to 63, the reserves of orders 5
  down to 0 sit at words 64, 96, 112, 120, 124 and 126, and word 127 is free.
  ``Depth`` must therefore be a power of two of at least 128.
- The response comes 8 cycles after the accepting edge (2 for a failure).
  A free takes 5 cycles, or 1 when it refills a reserve. The ports are closed
  for at most 8 cycles in a row after initialization.
- A free offered in the same cycle as an allocation goes first, and
  ``alloc_engine_req_ready`` is low in that cycle.

A delete at exhaustion therefore always gets its block. The one it needs is
in the pool or is its order's reserve, and the block that the previous delete
freed is of that order or larger, so once it is back from the reclaim queue
the reserve is refilled before the next request is taken. A delete whose
allocation fails because that block is still in its grace period retries once
the reclaim queue is empty, as every failed allocation does, and then waits at
most 70 cycles for the refill and 8 for the response.

Reclaim queue
-------------

``uaru_reclaim_queue`` is a FIFO of bank, address, order and commit sequence
number. Its head is offered to the allocators in the first cycle in which
``seq_ge(fabric_reclaim_retired_seq, head seq)`` holds, and push ready is low
only while all ``Depth`` entries are full.

Proofs and tests
----------------

Both units carry bound checkers whose assertions are one-expression clocked
properties, so the same text runs in Verilator and in SymbiYosys. The formal
runs assume the engine-side rules that simulation asserts (requests held until
ready, orders up to 6, only owned blocks freed, pushes in commit order). The
commit order of pushes is checked only against a push still in the queue,
because sequence numbers wrap and an empty queue has nothing to order against.

- Allocator checker: no word is handed out twice, responses are aligned,
  handed-out words, reserves and clear map words tile the bank, the summary
  bitmaps match the map, the free-word count matches, failures and reserve
  use follow the rules above, no request is taken while a reserve could be
  refilled, and the latency bounds hold. Banks up to 4,096 words keep a
  shadow ownership map of the whole bank and a copy of every map write.
  Larger banks in simulation follow one fixed word.
- Refill. An idle allocator with no free offered and a refillable reserve
  starts a refill in the next cycle, the refill's pick always finds a block,
  and its reserve is valid after its map write. A counter per order checks
  the 70-cycle bound itself in simulation and in the bounded run.
- Induction invariants. For the shadowed banks the checker also asserts that
  the tiling, the summaries and the count hold in every cycle, with the block
  being freed counted until its map write, that the map RAM equals the shadow
  (formal runs only, through a flat view of the flop array), that the
  registers of each pick step match the map row, and that the init state
  holds the reset values. They run in simulation as well.
- Reclaim checker: the release rule both ways, push ready and not empty, the
  two waits of rule 6 (simulation only, because the formal runs leave the
  engine and the fabric free), and one pushed entry at a time followed to the
  output, which catches a lost, duplicated or reordered entry.

.. list-table:: Formal runs
   :header-rows: 1

   * - Run
     - Size
     - Engine
     - Result
   * - Reclaim queue
     - ``Depth`` 4
     - abc pdr, unbounded
     - proved, 145 s
   * - Allocator, prove
     - ``Depth`` 64, ``MaxOrder`` 3 (8 super-blocks of 8 words, orders 0 to 3)
     - smtbmc with bitwuzla, k-induction at depth 4
     - proved, 115 s to 211 s
   * - Allocator, bounded
     - ``Depth`` 16, ``MaxOrder`` 2
     - smtbmc with bitwuzla, 30 cycles
     - no failure, 207 s

The unbounded run proves every assertion of the checker except the refill
counter, which it replaces by the three refill steps. Together with the fixed
run of states from the pick back to idle, those steps give the bound: each
refill restores one missing reserve in 10 cycles, none goes missing while one
is refillable, and only a free can come between them. The bounded run
includes the counter and reaches reset, the map initialization and about
three operations. With ``abc pdr`` and the checks stated only in idle, the
same proof stayed undecided for 25 minutes at 32 words and for 10 minutes at
8 and 16 words, which is why the invariants above were written.

Each formal run was also made on a copy with a planted fault (a
release without the retired check, a dropped push, a repeated release, a wrong
summary reset value) and failed as it should. A copy of the allocator whose
freed blocks never refill a reserve failed the unit tests and the tiling
assertion. These fault runs were made on the earlier allocator and were not
repeated.

The unit tests in ``dv/unit/alloc`` run random allocation and free sequences
at ``Depth`` 128 and 256 against a Python model of the pool and the reserves
(out of memory exactly when the model has no block, reserve behaviour, the
free-word count, everything returned at the end), and random pushes,
allocator backpressure and retire progress against the reclaim queue,
including the sequence-number wrap and a full queue.
