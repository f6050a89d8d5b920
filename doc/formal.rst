Formal proofs
=============

We prove five parts of the block with SymbiYosys, because simulation reaches their worst cases
rarely: the ordered maintenance queue, which decides when every table access is made, the result
path, which decides when every result leaves, the buddy allocator, the reclaim queue and the
counter forwarding of the statistics unit. Each proof runs the shipped RTL inside a small harness in
``formal/``, or with the unit's own checker for the allocator and the reclaim queue. The harness
models only what surrounds the unit. Every property in the tables below except the ``tready`` miter
is also written as concurrent SVA in a bound checker that Verilator runs in the unit and top-level
tests. The invariants that only help the induction have
no such copy.

Maintenance ordering
--------------------

The harness ``formal/arbiter/uaru_maint_order_formal.sv`` holds the real ``uaru_maint_arbiter`` and
three real ``uaru_ecc_ram`` instances (MEM_TRIE_L1, MEM_ROUTE_RESULT and MEM_NEXT_HOP, 2 words of
8 bits each). The rest of the pipeline is abstract:

- Slots enter stage 1 every cycle as a key, a bubble or an empty slot, chosen freely. They are
  numbered the way the key intake numbers them, with the full 16-bit ``seq``.
- The slots move down a delay line to the retire stage, which is stage 8 here. The retire tap
  feeds ``output_fabric_slot_retire``.
- Each memory takes its access stage during reset, anywhere from 3 to 6, and no two memories share
  one. A memory reports its access one cycle after it makes it (``ram_fabric_done`` is a
  register), so its stage is at least two before the retire stage, as it is in the design.
- The memories take the slot one stage before their access stage (``slot_sm1``) and the head
  through one ``uaru_head_copy``, as the memories of a unit do. The lowest stage is 3 because a
  memory at stage 2 would decide at stage 1 from a copy one cycle behind, so the first bubble
  behind a new head could pass it. No memory of the design is below stage 4.
- Two requesters (REQ_HOST and REQ_ROUTE) post at random and hold an offer until it is taken.
  Each request names one of the three memories or MEM_BARRIER. Its requester and a 3-bit running
  count in the address bits make a tag, so the harness knows every outstanding access.

The harness has no counter bank and no inject requester, so the arbiter's hold of a read after a
counter read and its inject window are never active in the proof. Both are checked in simulation
only (the arbiter's bound checker and its unit bench). The count of waiting accesses takes the
arbiter's head register, which stays set while the hold hides the head from the memories.

The harness keeps a reference queue of the tags in posting order and the bubble that performed the
previous access. That bubble is forgotten once it passes the retire stage, because every bubble
still in flight is then newer, and a bubble number 2\ :sup:`15` or more behind would otherwise
compare as newer.

.. list-table:: Ordering properties
   :header-rows: 1

   * - Property
     - Formal name
     - Checker name
     - Result
   * - Each access is performed by a bubble no older than the one that performed the previous
       access
     - ``a_seq_order``
     - ``a_seq_order``
     - Proved
   * - The performing bubble is no older than ``min_seq``
     - ``a_seq_min``
     - ``a_seq_min``
     - Proved
   * - Accesses are performed in posting order, each once
     - ``a_post_order``
     - ``a_post_order``
     - Proved
   * - No access is lost: posted minus performed equals the queue count plus the head
     - ``a_none_lost``
     - ``a_none_lost``
     - Proved
   * - A barrier at the head is performed by the next bubble at stage 1 and popped in the next
       cycle
     - ``a_live_stage1``
     - ``a_live_barrier``
     - Proved
   * - The first bubble that enters stage 1 while the head waits performs it at the head's own
       access stage at the latest
     - ``a_live_later``
     - ``a_live_bound`` (at the deepest access stage, 53)
     - Proved
   * - No bubble in flight that the ordering rule allows to perform the head is older than
       ``min_seq``
     - ``a_min_seq_window``
     - ``a_min_seq_window``
     - Proved

The progress property is stated as a bound rather than as an eventuality. If the head is not
performed by then, the bubble that should have performed it has passed its memory, which the
proof rules out. With a bubble at least every K cycles, every access is therefore made within K
plus its memory's access stage cycles of reaching the head and popped one cycle later, and the
queue holds at most five.

The simulation checker cannot see where a unit testbench places its memories (the fabric unit test
draws them at random between stages 2 and 47), so its progress bound is the deepest access stage
of any memory in the package rather than the head's own stage. The checker also asserts that the
retire tap is the stage-1 slot delayed by 52 cycles, which the harness has by construction.

The proof is by k-induction (``smtbmc`` with Bitwuzla, depth 4) and holds in every reachable
state, including every position of the 16-bit wrap. The properties are immediate assertions, so
that each is checked in the cycle it describes. The harness asserts, and proves, these invariants
so that induction closes at that depth:

- Bubble numbers run down the stages without gaps, and ``fabric_req_retired_seq`` is one below the
  number carried at the retire stage.
- While the previous performing bubble is in flight, ``min_seq`` equals its number. Afterwards
  ``min_seq`` equals the retired number or trails it by one.
- The head and the queue entries (read through the queue's pointers) match the reference queue in
  order, and the queue count never exceeds 4.
- The first bubble that entered behind a waiting head is in flight and no older than ``min_seq``.
- A memory's registered done belongs to the head, names the bubble one stage past the memory, and
  is all zero when not valid, since the done buses are collected by OR. The same holds for the
  arbiter's registered barrier done at stage 2.

The memory's own decision register, its hold-off after an access and the head copy needed no
further invariant at depth 4, because they reach back at most three cycles.

A cover run (depth 24) reaches a full queue, a barrier, an access performed by the same bubble as
the previous one, an access at each memory at a stage above 2, and a head that waits until the
bubble behind it is one stage short of its memory.

Result path
-----------

The harness ``formal/output/uaru_result_path_formal.sv`` joins the real ``uaru_key_intake`` and
``uaru_result_out``. Stages 1 to 53 of the other units are a delay line that writes every key
into the result FIFO at stage 53, as ``uaru_nexthop`` does. Key and result fields are tied off.
The key port, the result port's ``tready``, the init done pulse and the maintenance pending input
are free.

Each stage of the delay line, continued to stage 56 (L), carries the key's 8-bit number and a
clean flag, which is cleared by any cycle in which the result port stalls (``tvalid`` high and
``tready`` low). A free input picks one key to watch. Its stage carries a mark, and the mark is the
only result bit written into the FIFO. Because the watched key can be any key, a proof about it
holds for every key, and the FIFO RAM only has to be followed one bit wide.

.. list-table:: Result path properties
   :header-rows: 1

   * - Property
     - Formal name
     - Checker name
     - Result
   * - The result FIFO is never written while full
     - ``a_no_overflow``
     - ``a_no_overflow`` in the result output checker
     - Proved
   * - Keys accepted and not yet handed over never exceed L + 1
     - ``a_outstanding``
     - ``a_outstanding``
     - Proved
   * - The intake's credit count equals keys accepted minus results handed over
     - ``a_credit_count``
     - ``a_credit_count``
     - Proved
   * - Results leave in key order, each once (the watched result leaves exactly when its number
       comes up)
     - ``a_order``
     - ``a_order``
     - Proved
   * - A key accepted in cycle t with no stall from t to t + L - 1 is next to leave, with
       ``tvalid`` asserted, in cycle t + L
     - ``a_latency``
     - ``a_latency``
     - Proved
   * - ``s_key_axis_tready`` does not depend on any input in the same cycle
     - ``a_ready_no_input_path``
     - None, because a combinational path has no form in a cycle trace
     - Proved

A result cannot reach the head before stage 56, because it is written at stage 53, its read data
comes two cycles later through the pin registers of the RAM wrapper, and the head register takes
it one cycle after that. The latency property therefore means exactly L. The simulation checker
``uaru_result_path_sva`` is bound to ``uaru_top`` and checks the same properties from the key port
to the result port, with the key tags that the testbench sends. It keeps a queue of outstanding
tags for the order check and a 56-stage delay line for the latency check.

The latency proof rests on one invariant per stage. For a clean key at stage s, let A be the number
of results ahead of it that have not left, and let the gap be the number of idle head cycles that
the FIFO's read pipeline still owes (0 to 2, from the head count and the two read stages, which
are the array access cycle and the read data cycle, and 0 while the RAM holds a result). Then the
key leaves within its slack: A is below the head count and at most L - s, or A plus the gap is at
most L - s. The other invariants are:

- Key numbers run down the stages without gaps, and the keys older than stage 53 are exactly the
  head entries (up to 4), the reads in the two read stages and the RAM entries.
- The credit count is keys accepted minus results handed over, and ``tready`` implies a credit
  count of at most L and init done.
- While the RAM holds a result, the head registers and the two read stages hold at least three.
- A forwarded write is only carried beside a read, and the read pin registers of the RAM hold the
  read of the first read stage, one address below the read pointer. The write pin registers hold
  the last write, one address below the write pointer.
- The watched key's mark sits in exactly the head register, read stage or RAM word that its
  number says. A RAM word written in the previous cycle is still in the write pin registers and is
  read from there.
- A result is in the RAM or the first read stage at stage 54 and no further than the second read
  stage at stage 55.

The job has two proof tasks. ``order`` proves every property and invariant except the latency
ones. ``latency`` proves the slack invariants, the stage 54 and 55 invariants and ``a_latency``,
and takes the invariants that ``order`` proves as assumptions. That is sound, because ``order``
assumes nothing of them, and it keeps each run within the time limit.

The ``tready`` property is a miter in ``formal/output/uaru_intake_ready_formal.sv``. Two copies of
the intake see the same inputs until a free probe cycle, from which copy B sees other inputs.
Their ``tready`` must agree in the probe cycle.

Cover runs (depth 64) reach a clean key leaving at L at step 59, and a full credit count (L + 1
outstanding) and the watched result leaving at step 60. A key that returns to latency L after a
stall needs more than 110 cycles from reset, and a cover run that deep did not finish in 15
minutes on the earlier RTL, so no cover trace shows that case. The unbounded proof covers it, and
the top-level checker sees it in the backpressure tests.

Runs
----

Every task runs from the folder of its job in ``formal/`` with a work folder under
``build/formal``. ``make formal`` runs the tasks two at a time, longest first, and fails if any of
them ends in anything but a pass, which includes a failed, undecided or timed-out proof. Each job
sets its own time limit, 900 s for the result path and the allocator and 300 s for the others. A
task whose name ends in a number is bounded at that depth, and every other prove task is unbounded.

The times below are from one ``time make formal`` run on a commit that was not recorded, before the
release RTL, on a shared 8-core machine whose load average stayed between 32 and 38, so every task
got well under a core. They give the wall time and, in parentheses, the CPU time. The whole target
took 11 min 15 s of wall time and 8 min 10 s of CPU time, which on two idle cores is about 4 to 5
minutes.

.. list-table::
   :header-rows: 1

   * - Job and task
     - Engine
     - Depth
     - Result
     - Time
   * - ``uaru_result_path.sby order``
     - smtbmc Bitwuzla, k-induction
     - 2
     - Proved, unbounded
     - 261 s (118 s)
   * - ``uaru_result_path.sby latency``
     - smtbmc Bitwuzla, k-induction
     - 2
     - Proved, unbounded
     - 143 s (61 s)
   * - ``uaru_result_path.sby cover``
     - smtbmc Bitwuzla
     - 64
     - All 3 covers reached by step 60
     - 144 s (43 s)
   * - ``uaru_buddy_alloc.sby prove``
     - smtbmc Bitwuzla, k-induction
     - 4
     - Proved, unbounded, at 64 words
     - 127 s (63 s)
   * - ``uaru_buddy_alloc.sby bmc30``
     - smtbmc Bitwuzla
     - 30
     - No failure in 30 cycles, at 16 words
     - 221 s (70 s)
   * - ``uaru_reclaim_queue.sby prove``
     - abc pdr
     - None
     - Proved, unbounded, at 4 entries
     - 136 s (32 s)
   * - ``uaru_counter_forward.sby prove``
     - smtbmc Bitwuzla, k-induction
     - 15
     - Proved, unbounded, at 2 words
     - 92 s (40 s)
   * - ``uaru_counter_forward.sby cover``
     - smtbmc Bitwuzla
     - 24
     - Both covers reached at step 12
     - 36 s (11 s)
   * - ``uaru_maint_order.sby prove``
     - smtbmc Bitwuzla, k-induction
     - 4
     - Proved, unbounded
     - 142 s (29 s)
   * - ``uaru_maint_order.sby cover``
     - smtbmc Yices
     - 24
     - All 7 covers reached by step 9
     - 18 s (7 s)
   * - ``uaru_intake_ready.sby prove``
     - smtbmc Yices, k-induction
     - 2
     - Proved, unbounded
     - 6 s (1 s)
   * - ``uaru_intake_ready.sby cover``
     - smtbmc Yices
     - 12
     - Cover reached at step 3
     - 4 s (1 s)

The depth of a prove task is the induction depth, and every proof holds for traces of any length.
The cover depths only bound how far the cover runs look.

On the release RTL every task passed in the clean-clone ``.ci/run`` of commit 167e607 on eight
cores and in the two-core ``.ci/run`` of commit cc058d5, where ``make formal`` took 116 s alone on
the machine. The reclaim queue checker, whose push-order assumption ``reclaim_queue.prove`` uses,
changed after commit cc058d5, and that task has not been run since.

The bound checkers are in ``rtl/sva.f``, so every top-level test runs them. The ordering checker
also runs in the fabric unit tests, the result path checker in the intake and output unit test, and
the counter checker in the statistics unit test (flop and macro builds). In the two-core
``.ci/run`` of commit cc058d5 all of these tests passed with every assertion on.

We checked that the proofs can fail by running them on planted copies of the RTL, never on the
shipped files. A BMC run from reset finds each of these. The runs were made on the RTL before the
memory wrappers registered their pins (L = 53, a result FIFO with three head registers and one
read stage) and have not been repeated on the current RTL, so the steps are those of the earlier
RTL:

.. list-table::
   :header-rows: 1

   * - Planted fault
     - First failing assertion
     - Step
   * - ``min_seq`` follows the retired bubble even while the previous performing bubble is in
       flight
     - ``a_seq_order``
     - 7
   * - The head register takes the queue output and the posted request the wrong way round
     - ``a_post_order``
     - 4
   * - The memory wrapper ignores ``min_seq``
     - ``a_seq_min`` and ``a_seq_order``
     - 6
   * - The memory wrapper no longer masks the cycle after its access
     - ``a_post_order``
     - 5
   * - The intake allows L + 1 keys outstanding before it drops ``tready``
     - ``h_ready_credit``
     - 56
   * - The result output reads the RAM with three head entries taken
     - ``h_head_bound``
     - 57
   * - ``tready`` follows ``output_intake_release`` combinationally
     - ``a_ready_no_input_path``
     - 2

For the four ordering faults the invariants were removed from the BMC run, so that a property
of the tables above fails first. In simulation, the top-level smoke test built with the intake
fault and without the intake's own checker stops on ``a_outstanding`` of
``uaru_result_path_sva``.

Limits
------

- The ordering harness has three memories, two requesters and a retire stage of 8, not 53. The
  arbiter has no parameter for the pipeline depth and sees only the stage-1 and retire taps, so
  the depth changes how many bubbles are in flight, not the interleavings. Each property relates
  one access to the bubble that performs it, the previous performing bubble and ``min_seq``, and
  the retire stage enters only as the point after which ``min_seq`` may follow the retired number.
  That rule needs only that fewer than 2\ :sup:`15` bubbles are in flight, which holds at 8 as at
  53. The same proof passed by hand with a retire stage of 16 (72 s) before the decision moved a
  stage ahead. At the earlier retire stage of 50 it did not finish within 300 s, so the design's
  depth is not claimed.
- The memories never see an active init bus. A memory does not perform the head while init is
  active, so the progress bound holds only once init is done.
- The result path job is the slowest. Its ``order`` task needs 50 to 120 s of CPU time, but the
  limit counts wall-clock time, so a loaded machine can time it out, which fails the run. It took
  261 s of its former 480 s limit in the run above. In a later ``make formal`` under a load average
  near 50 it timed out at 480 s after it had got only a small share of a core, while ``latency``
  passed in 432 s. Alone on the same machine it passed in 78 s (51 s of CPU). The limit is now
  900 s. The proof is the same, with the same engine and depth. Yices, Boolector and ``abc pdr``
  each ran out of 480 s on it under the same load, so Bitwuzla stays. ``make ci`` on fewer than six
  cores runs the proofs before everything else, so they get the cores to themselves.
- The allocator's unbounded proof timed out at its former 300 s limit in a ``make ci`` that ran
  beside two synthesis runs, with its induction step waiting on the solver for four minutes. It
  had passed within the limit in every earlier run, and its limit is now 900 s like the result
  path's, with the same depth and engine.
- The result path harness replaces the lookup units with a delay line, so it proves the credit rule
  and the FIFO, not the stage timing of the lookup units. The top-level checker
  (``uaru_result_path_sva``) checks the same latency on the real pipeline in simulation.
- The ``tready`` miter covers the intake alone. The result output's ``tvalid`` is a register too,
  but no proof covers it.

Allocator and reclaim queue
---------------------------

The buddy allocator and the reclaim queue have their own proofs in ``formal/uaru_buddy_alloc.sby``
and ``formal/uaru_reclaim_queue.sby``. Update visibility protocol, section Proofs and tests, lists
their properties and results. The reclaim queue is proved unbounded with ``abc pdr`` at a depth of 4
entries. The allocator is proved unbounded by k-induction at 64 words in super-blocks of 8
(``MaxOrder`` 3), which takes every checker property except the refill counter, and a bounded run of
30 cycles at 16 words (task ``bmc30``) adds the counter. The checker's invariants that hold in every
state are what let the induction close. At 256 words with the design's super-block of 64 the
induction step was still running after 5 minutes and was stopped, so that size is not claimed.
``make formal`` runs every job above.

Counter forwarding
------------------

The harness ``formal/stats/uaru_counter_forward_formal.sv`` holds one real ``uaru_counter_bank``
(next-hop counters) with its ``uaru_ecc_ram_2p`` at 2 words and 1-bit counter halves, so the
packet and byte counters are 2 bits each and the 4-bit word carries 4 check bits. The increments,
their index and byte count, the slot at stage 53 and the whole maintenance head are free inputs,
with two rules:

- An increment comes only with a key slot.
- The init bus stays idle and the array starts with arbitrary contents.

Every request kind reaches the bank: reads, reads with clear, scrub reads, encoded and raw writes,
raw reads and flips with any pattern, at any address, including addresses above the depth.

The properties live in the bound checker ``rtl/sva/uaru_counter_count_sva.sv``, which only reads
the bank's ports, so the same file runs in Verilator in the statistics unit test and the top-level
build. It follows one counter word, a free word held from reset in the proof and the first word
cleared or written after reset in simulation. From the first read with clear or encoded write of
that word it keeps the word's value and the error pattern that flips have XORed into its
codeword, in slot order, and it applies the specification's rules. An increment or scrub of a
word with at most one flipped bit writes the corrected value back clean, and one with two flipped
bits leaves the poisoned codeword. A raw write, a pattern of more than two bits or an active init
bus makes the word unknown until the next clear or encoded write.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_count_value``
     - A read returns every increment since the last clear or write of the word, each once, so a
       read with clear loses and duplicates nothing. A raw read returns the stored data bits
   * - ``a_count_status``
     - The response flags a corrected error exactly for one flipped bit and an uncorrectable
       word exactly for two
   * - ``a_count_response``
     - The response comes exactly seven cycles after the access
   * - ``a_count_done``
     - The done pulse follows exactly the accesses of the perform rule

The proof is by k-induction (``smtbmc`` with Bitwuzla, depth 15) and holds for traces of any
length. The harness asserts, and proves, three invariants about the internal state so that
induction closes:

- A known shadow has at most two flipped bits.
- The watched array word equals the shadow of seven cycles ago, encoded and XORed with that
  shadow's error pattern. An access at stage 53 is written at stage 59 and reaches the array one
  cycle later through the pin registers of the RAM wrapper.
- Every result in flight (stages 58 to 63, the six writers of the forwarding window) carries the
  syndrome of its own data and check patterns. A younger access decodes a forwarded word from that
  syndrome alone, so without this invariant a wrong syndrome could pass from writer to writer in
  the induction trace without ever reaching the array.

Everything else in the pipeline is flushed within the induction depth, which is why a deep
induction is needed. The job runs at depth 15, three more than the bank needed before the pin
registers, for the three-cycle read and the longer forwarding window. By hand, depth 14 also
closes, and at depths 11, 12 and 13 the induction step fails. The invariants read the checker's
shadow, the flop array of the RAM wrapper and the bank's result registers by hierarchical name, so
they must follow a change of those names or of the delay from stage 53 to the array.

A cover run (depth 24) reaches, at step 12, a read with clear that returns three packets counted
since a clear, the last one in the slot just ahead of the read, so its value came through the
forwarding path. It also reaches a clean read of a nonzero count whose word was flipped and then
incremented within the forwarding window.

We checked that the proof can fail on copies of the bank with a planted fault. With the invariants
the prove task fails. With them removed, a BMC run of 20 cycles fails on a checker property. These
runs were made on the bank before the pin registers (read at stage 50, five-cycle response) and
have not been repeated on the current bank, so the steps below are those of the earlier pipeline.
On the current bank we repeated only the first fault, and the prove task fails on
``h_array_word`` at step 10:

.. list-table::
   :header-rows: 1

   * - Planted fault
     - With invariants
     - Without invariants
   * - No forwarding from the nearest older access
     - ``h_array_word``, step 8
     - ``a_count_value``, step 9
   * - A flip ignores the error pattern of the word it forwards from
     - ``h_result_syndrome``, step 6
     - ``a_count_value``, step 13
   * - The poisoned codeword has one check bit set instead of two
     - ``h_result_syndrome``, step 4
     - ``a_count_status``, step 13
   * - The response never flags a corrected error
     - ``a_count_status``, step 11
     - ``a_count_status``, step 11

The mutant M40 (the default error pattern of a non-writing access set to zero) passed the
unbounded proof on the earlier bank. Every access that writes assigns its own pattern, so the
changed default is never stored, and the mutant is equivalent rather than a test gap.

At 4 words with 2-bit halves the induction step was still running when the 300 s limit ended the
run, so that size is not claimed. The checker does not check the check bits of a raw read.
