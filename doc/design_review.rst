Design review
=============

Before any RTL was written, the plan of Uaru-LPM was reviewed by reviewers who had no part in it and
who saw only the requirements and the plan. Each reviewer hunted one kind of failure across the whole
plan (ordinary operation, limits and errors, budgets) and reported only faults that a concrete case
shows. DR-01 to DR-12 are the findings of the design review of the plan, and a second round on the
fixed plan added DR-13 to DR-17. DR-18 to DR-20 came from reviews of the RTL, and DR-21 to DR-24
from building the scrubber, the long-prefix engine, the leaf matcher and the route-update dispatch.
CR-01 and CR-02 came from a code review of the first RTL and restate DR-19 and DR-20. CR-03 to
CR-08 came from a code review of the feature-complete block, CR-09 from closing the long-prefix
repair rule, CR-10 and CR-11 from the synthesized netlist, CR-12 and CR-13 from a review of the
interface specification for places where requests meet, CR-14 and CR-15 from the output register
of the completion port and the layout of the host interface, CR-16 from timing the scrubber's
pass, CR-17 from a top-level test of deletes at exhaustion, and CR-18 and CR-19 from the mixed
stress test. This note keeps the result.
The fixes are those of the specification (Uaru-LPM interface specification and Uaru-LPM
architecture), and the last column names the test or run that covers each one, or says plainly
that there is none. A run outside CI is marked as such in its row.

A test named ``review[case]`` is the pytest item ``test_review[case]`` of ``dv/top/test_top_review.py``,
which runs the cocotb test of that name on the small build. In the same way ``faults[case]``,
``unit_fault[case]`` and ``acl[case]`` are items of ``test_top_faults.py``, ``test_top_unit_faults.py``
and ``test_top_acl.py``. All of them run on the small build except ``acl[uc3_acl_replace]``, which
runs on the full-size build. Other top-level tests are named by file and function, such as
``test_top_traffic::test_route_changes``. A case named with a unit folder, such as
``test_move_limit`` of ``dv/unit/cuckoo``, is a cocotb test of that unit's bench and runs inside the
folder's pytest item (the host interface cases in ``test_host_if[full]``, the long-prefix cases in
``test_hostlp_small``). A proof is named by its task in ``make formal``. Verification plan,
section Tests, describes each test.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - An insert into a level-4 node that holds 29 prefixes copies its 8 result words. If fill writes
       may wait for a later bubble while the commit goes into an earlier one, the node word points at
       the new block before words 3 to 7 are written, and keys in between leave with a wrong next hop.
     - Data corruption
     - Every access of a command, fills included, goes through one queue and is performed in posting
       order, each in a bubble no older than the one of the previous access. The commit is the
       command's last access, so the queue order alone keeps every fill ahead of it at every key.
       The ``maint_order.prove`` task of ``make formal`` proves the ordering at the harness size
       of three memories and a retire stage of 8 (``formal/arbiter``, Formal proofs, section Limits).
     - ``review[dr01_large_copy]``: a 30th prefix is added to a node holding 29, and later ones are
       added and removed beside it, at full key rate with every result checked against the commit log.
       ``review[dr01_child_block_copy]``: a level-3 node is given a child in every even chunk, and
       of 13 route commands, five of them back to back, the ten that add or remove a child each copy
       the node's child block of 32 to 34 words. The case takes each copy's size from the model's
       table and fails if one is below 32 words. Keys at full rate are aimed at every route below
       the node, every result is checked against the commit log, and every command must complete
       within 3,000 clocks. The ordering checker bound to the arbiter asserts the same rule in every
       simulation that holds the arbiter.
   * - DR-02
     - A route add that takes about 650 cycles is followed by a next-hop write. If the table writer
       runs beside the route engine, the next-hop write lands first, and keys see the new port on the
       old route, a state that never existed.
     - Data corruption
     - Commands execute one at a time. The ordered-write sequence is global across memories and
       requesters, and a command posts nothing before the previous command's last write was posted.
     - ``review[dr02_add_then_nh_write]``: ROUTE_ADD of a /16 followed at once by NH_WRITE of the next
       hop that its covering /8 uses, under traffic, checked by commit point.
   * - DR-03
     - A commit passes the last table stage while the completion port is held not ready for 160
       cycles. Keys accepted in that window already see the new route, so a checker that uses
       completion arrival times expects the old table for them.
     - Requirement missed
     - The completion reports the commit point, the number of keys accepted before the bubble that
       performed the visible write. Keys from that number on see the command and earlier keys do not.
     - ``review[dr03_cpl_backpressure]``: route changes under random completion backpressure with long
       holds, every result checked by commit point. ``test_top_traffic::test_route_changes`` (full
       size) and ``test_route_changes_small`` check the same rule.
   * - DR-04
     - With credits equal to a 64-entry result FIFO and L = 50, one 100-cycle result stall leaves 64
       results in flight and queued for good, so every later key leaves 64 cycles after acceptance.
     - Requirement missed
     - The credit limit follows L, not the FIFO depth. The intake asserts ``tready`` only while keys
       accepted and not yet handed over will be at most L, so they never exceed L + 1 and latency
       returns to L as soon as a stall ends.
     - ``review[dr04_latency_after_stall]``: alternating phases of long result stalls and none, with
       exact L checked for every key whose flight saw no stall.
   * - DR-05
     - A rebuilt ACL reuses rule id 17 with a new action. A shared action word indexed by rule id is
       wrong for one tree or the other whichever side of the switch it is written. A catch-all rule
       copied into every leaf also caps the table far below 16K rules.
     - Requirement missed
     - The action is stored in the rule word and the default action in the root word. A leaf names a
       row and a slot mask, so leaves share rows, and there are 2K rows.
     - ``acl[uc3_acl_replace]``: a 300-rule table is swapped for a rebuilt one whose kept rules
       change their action, under traffic, and every key is checked against the version that its
       number and the switch's commit point give. The old tree is then overwritten and no key is
       affected. ``test_spec_tables[tables_acl_leaf]`` points four leaves at one row with different
       slot masks, in IPv4 rows (two rules per lane word) and IPv6 rows, and takes the default
       action from the root word. ``test_top_review_rows::test_review_rows[dr05_rule_slots_full]``
       fills every slot of the small build's 128 rows at once, 1,792 rules and a catch-all rule
       copied into each of 256 leaves that share rows two by two, and a key aimed at each slot hits
       the rule it holds. No test loads a full-size table near 16K rules, so the capacity at full
       size rests on the row count (2,048) of the interface specification.
   * - DR-06
     - 8 x 8K host slots for 64K routes is full load. A 2-way, 4-slot cuckoo table fails near 98% load,
       and a single move chain of 8 fails first at about 49K routes.
     - Capacity shortfall
     - 12K buckets per way (about two thirds load at 64K routes), bucket index by multiply-shift, and a
       breadth-first search bounded by a bucket-read budget and the move limit.
     - ``dv/unit/cuckoo`` ``test_fill_to_failure`` fills the small table to its first TABLE_FULL
       (492 of 512 slots on this RTL), and ``test_move_limit`` runs chains of exactly the move limit
       (OK) and one longer (TABLE_FULL, table unchanged). ``test_full_size_fill`` of
       ``dv/model/tests/test_route_tables.py`` fills the full-size table with 65,536 random host
       routes in the model of the search. On the RTL the full-size fill runs only in
       ``make hostfill`` (``test_cuckoo_fill_full``, marked ``long``), outside ``make test`` and CI,
       and the README gives its figures. It passed on commit 4e70085, which has the release RTL, in
       19 minutes with those figures (65,536 routes OK, no TABLE_FULL, 489 moves).
   * - DR-07
     - A scrubber that takes one bubble per 1,024 cycles lets only 1,023 keys in per 1,024 clocks.
     - Requirement missed
     - The scrubber turns only idle intake cycles into bubbles and otherwise uses memories left idle by
       other bubbles. A starvation timer, off by default, is the only way it takes a key slot.
       A waiting scrub access does not count as pending maintenance for the intake.
     - ``faults[faults_scrub_line_rate]``: with the scrubber on and a key offered every clock, 2,999
       keys are accepted in 2,999 clocks and the scrub position does not move; the walk moves on once
       keys stop, and with the timer set each forced bubble is counted.
   * - DR-08
     - Level k+1 of a walk needs the data of level k, which returns after the current bubble has
       passed level k+1. Without a request pending at phase 7 no bubble follows, and an IPv6 walk
       costs about 319 cycles instead of 121.
     - Minor (budget)
     - While a command executes, its executor requests a bubble at every phase 7.
     - ``review[dr08_bubble_rate]`` offers a key in every clock while route commands run one at a
       time, IPv6 /64 adds that walk all 11 levels among them, and requires a bubble in every 8
       consecutive clocks of each command's execution. ``review[dr08_update_time]`` prints the
       clocks per route command and holds them to the 1,600-clock average, which a walk at 319
       cycles would still meet. The mixed workload figure is measured by
       ``test_top_traffic::test_route_changes`` on the full-size build.
   * - DR-09
     - A flipped bit in a long-prefix flop entry turns a true match into a miss, and a shorter route
       wins silently.
     - Requirement missed
     - Superseded by DR-14.
     - As DR-14 (``unit_fault[long_prefix_errors]``).
   * - DR-10
     - A copy of a child block reads a sibling node word with a double-bit error and writes the
       decoder output into the new block under a fresh valid codeword. Later keys read wrong bits with
       no flag. Cuckoo moves, shared result words and counter updates can launder data the same way.
     - Data corruption
     - An uncorrectable read on any command path aborts the command before its commit with status
       ECC_ERROR, and the fresh blocks go straight back. Data that failed its check is never written
       back under a fresh codeword. An uncorrectable counter word is written back poisoned, so a
       COUNTER_READ of it completes ECC_ERROR until a clearing read zeroes it. MEM_WRITE can repair
       a word.
     - ``review[dr10_ecc_abort]``: a double-bit error is planted with MEM_WRITE (``encode`` clear) in a
       level-4 node, and an insert that copies it as a sibling must complete with ECC_ERROR and leave
       the table unchanged. Keys through the node get LOOKUP_ERROR, and keys elsewhere are unaffected.
       ``unit_fault[counter_errors]`` plants a double-bit error in a counter hit every clock: the
       read completes ECC_ERROR, a clearing read restores it, and later totals are exact.
   * - DR-11
     - A table is filled until an insert returns OUT_OF_MEMORY. A delete from a node with 5 prefixes
       needs a new one-word result block and finds none, so the table can never shrink.
     - Hang
     - Each allocator keeps a delete reserve of one free block per order that inserts never take. The
       block a delete frees refills the reserve after its grace period, and a reserve still missing
       is refilled from the free pool (DR-19).
     - ``test_top_exhaust::test_fill_and_drain``: the small build is filled to OUT_OF_MEMORY and
       every route is then deleted under traffic, nodes whose delete needs a fresh block first.
   * - DR-12
     - An inject into a counter hit every clock loses the increments between its read and its write.
       An inject into a node word read before a route commit and written after it reverts the commit.
     - Data corruption
     - Commands run one at a time, the scrubber posts nothing while a command executes, and a scrub
       write-back whose read came before an inject's read is posted ahead of that read or dropped.
       No write can therefore come between a table inject's read and its write, and the inject is
       never retried. A counter inject is one operation in the statistics pipeline.
     - ``faults[faults_inject_commit_words]`` injects into the level-4 node word and the root word
       that route commands rewrite as their commits, back to back with those commands, under
       traffic and with the scrubber on, every key checked by commit point.
       ``faults[faults_inject_burst]`` injects into next-hop words between NH_WRITEs of the same
       words and route changes. ``unit_fault[counter_errors]`` injects into a counter hit every
       clock with every read checked. The scrub order checker bound to the arbiter asserts that
       no other write is posted between an inject's read and its write.
   * - DR-13
     - A command reads a result word while the previous command's write to the same word still
       waits for its bubble. The read returns the old word, the second command writes it back, and
       the first route change is lost although it completed.
     - Data corruption
     - Every command access, reads included, is performed in posting order in a bubble no older than
       the one of the previous access. A read after a write therefore sees it.
     - ``review[dr13_shared_result_word]``: twelve rounds of two to four ROUTE_MOD, back to back
       under traffic, of four /24 routes of one level-4 node, whose results share one result word at
       four results per word. Every key is checked by commit point.
   * - DR-14
     - Parity on a long-prefix flop entry misses a double error, and one flipped bit makes the entry
       miss for every IPv6 key it covers until the scrubber comes by.
     - Requirement missed
     - Each flop entry carries SECDED, a corrected entry still matches, and an error raises an
       immediate repair request from the golden copy.
     - ``unit_fault[long_prefix_errors]``: one and two bits are injected into a compare entry under
       full traffic. One bit changes no result, two bits give LOOKUP_ERROR only to IPv6 keys
       without a host hit, and MEM_READ shows the reloaded entry within 500 clocks. The one-bit
       inject leaves exactly one corrected log entry and no uncorrectable one, and the two-bit
       inject exactly one uncorrectable entry.
   * - DR-15
     - A profile that names one ACL table of a single family leaves a dual-stack ingress class with no
       defined ACL for the other family.
     - Requirement missed
     - The profile has an ACL enable and a table per family (``acl4_enable``, ``acl4_table``,
       ``acl6_enable``, ``acl6_table``).
     - ``acl[dr15_acl_families]``: one class with an IPv4 and an IPv6 table, crossed tables giving
       LOOKUP_ERROR, an invalid root and an IPv6-only ACL.
   * - DR-16
     - One hot word with a corrected error fills the error log at line rate, and a later
       uncorrectable error finds the log full and is lost from view.
     - Requirement missed
     - Two logs of 16 entries, one per error type, and an error equal to the newest entry of its log
       only increments that entry's repeat count.
     - ``review[dr16_error_log]``: a single-bit error in a hot next-hop word under traffic, then a
       double-bit error in another word, and the uncorrectable log must hold it.
   * - DR-17
     - An ECC abort after some cuckoo moves were made leaves the last moved entry in both its old and
       its new slot, so a later delete removes one copy and the route survives.
     - Data corruption
     - On an abort after a move, the last moved entry's old slot is cleared with an ordered write
       before the completion.
     - ``dv/unit/cuckoo`` ``test_abort_between_moves`` plants the error in the second entry of a
       move chain and checks that the moved route has exactly one slot and that a later delete
       leaves no match. ``unit_fault[dr17_cuckoo_abort]`` covers an abort in the search at the top
       level. The clear after a move cannot be reached from the ports, because every slot that a
       move reads again was read by the same command's search.
   * - DR-18
     - Found in the review of the RTL. A route command signalled done as soon as its commit was
       queued, before the commit was performed, so the completion took its commit point and retire
       wait from an earlier access. Keys between the reported and the true commit point were said to
       see the change but did not, and a back-to-back second command reported the first one's commit
       point.
     - Requirement missed
     - The route engine signals done only after the fabric reports the commit performed, so the
       completion carries the commit bubble's key number and waits for that bubble to retire.
     - ``review[dr03_cpl_backpressure]``, ``test_top_traffic::test_route_changes`` and
       ``test_route_changes_small``, which check every key against the reported commit points.
   * - DR-19
     - Found in the review of the RTL. In a full bank a delete takes the order-j reserve and frees a
       block of order j or larger. With the reserve refilled only by a freed block of the same
       order, the next delete that needs order j waits for good.
     - Hang
     - A missing reserve is refilled from the free pool, splitting a larger block, ahead of any
       request.
     - ``dv/unit/alloc`` ``deletes_at_exhaustion`` in ``test_buddy_alloc[256]`` (60 deletes at
       exhaustion, 27 of them freeing a larger block, 24 refills by a split, worst 20 cycles from
       request to response), and ``buddy_alloc.prove`` of ``make formal`` at 64 words, which
       includes the refill steps. In ``test_buddy_alloc[128]`` the same case asserts only that every
       delete gets its block within the bound (worst 2 cycles). The reserves hold 127 of the 128
       words there, so every delete takes and frees one word and the refill by a split is not
       reached. The split is therefore covered at 256 words and by the proof only.
   * - DR-20
     - Measured by ``make synth``. The perform decision compared the head's ``min_seq`` with the slot
       in the access cycle and drove the enables of up to 193 macro tiles, -6,149 ps at the slow
       corner.
     - Requirement missed (clock)
     - Each memory decides from the slot one stage before its access stage and drives the macro
       controls from registers, and each unit has its own registered copy of the head.
     - ``maint_order.prove`` (``formal/arbiter``) and every top-level test. Outside CI, ``make synth``
       of the whole block on commit ffb0c03, the release RTL, has no negative setup slack at
       2,500 ps before placement. Its worst path has +522.3 ps and every memory's macro inputs
       +1,247.2 ps or more (Synthesis and timing, section Whole block at full size). The first run
       after the change, on a commit that was not recorded, showed the perform registers at
       +1,436.8 ps (section Perform decision a stage ahead of the same note).
   * - DR-21
     - Found while building the scrubber. A scrub access waiting in the queue counted as pending
       maintenance, so the intake inserted phase-7 bubbles for it and took key slots.
     - Requirement missed
     - The arbiter counts the scrub accesses in its head and queue, and the intake sees the queue as
       busy only while it holds something else.
     - ``faults[faults_scrub_line_rate]``, and the queue-busy check in the four arbiter cases of
       ``dv/unit/fabric`` (``test_fabric[arbiter_ordering]``, ``[arbiter_upstream_after_downstream]``,
       ``[arbiter_seq_wrap]`` and ``[arbiter_reset_mid_traffic]``). The scrub order checker bound to
       the arbiter asserts the same rule in every top-level test.
   * - DR-22
     - Found while building the long-prefix engine. A delete that writes the compare array first and
       the golden copy second lets a repair reload between the two writes bring the deleted route
       back for good.
     - Data corruption
     - Every long-prefix command writes the golden copy first and the array last, and the array write
       is the commit. A repair write between the two is voided (CR-09).
     - ``dv/unit/cuckoo`` ``test_long_prefix`` checks the write order of every command.
   * - DR-23
     - Found while building the leaf matcher. A double-bit word in a lane that holds none of the
       key's slots would give the key LOOKUP_ERROR, and an uncorrectable lane word could produce a
       false match.
     - Requirement missed
     - A key reads only the lanes of its leaf's slots, and an error in a lane it reads clears the hit.
     - ``dv/unit/aclleaf`` ``test_lane_errors`` and the bound checker of the leaf matcher.
   * - DR-24
     - Found while building the route-update dispatch. A new route command was taken while the trie
       engine still pushed detached blocks into the reclaim queue, so two engines posted at once.
     - Data corruption
     - The dispatch takes a command only once the trie control is idle.
     - The route engine's bound checker (one engine at a time), which is in the ``dv/unit/update`` and
       ``dv/unit/cuckoo`` benches and in every top-level test. ``test_mixed_tables`` of
       ``dv/unit/cuckoo`` interleaves trie, host and long-prefix commands under it.
   * - CR-01
     - The delete reserve of a full bank was refilled only by a freed block of the same order, so a
       run of deletes could wait for good. This is DR-19.
     - Hang
     - As DR-19.
     - As DR-19.
   * - CR-02
     - The perform decision drove the macro enables of a trie bank in the access cycle. This is DR-20.
     - Requirement missed (clock)
     - As DR-20.
     - As DR-20.
   * - CR-03
     - Measured by ``make synth``. A 64K-word bank is 192 tiles of 2048x39, and the next-hop counters
       are about 1,500 tiles of the 128x64 register file. The child or result address was added in the
       access cycle and one cell drove ``addr_in`` of every tile, -4.3 to -6.1 ns before placement.
     - Requirement missed (clock)
     - The SRAM wrappers drive every macro pin from a register, copied so that no copy reaches more
       than 16 tiles, with the row select decoded in front of the copies and a one-hot read select
       per tile. Producers present the address one stage before the access stage, so the adds move
       into the stage before. A trie level keeps three clocks and L is 56. The counter banks
       register the middle of their row multiplexer.
     - ``dv/unit/common`` ``test_sram`` (tile arrangements against an array model), every top-level
       test with L = 56, and, outside CI, ``make synth`` of the whole full-size block on commit
       ffb0c03, the release RTL (every memory's macro inputs +1,247.2 ps or more before placement,
       Synthesis and timing, section Whole block at full size).
   * - CR-04
     - The long-prefix array corrected, masked and compared all 128 entries in one cycle, and its
       unit synthesis never finished.
     - Requirement missed (clock)
     - The compare is a pipeline: per-entry syndromes and corrected fields are registered a stage
       ahead of the masked compare, and the length select is a registered tree. Single-bit errors
       are still corrected before the compare and double-bit errors still give LOOKUP_ERROR.
     - ``dv/unit/hostlp`` (``test_hostlp_small`` and ``test_hostlp_full``) and
       ``unit_fault[long_prefix_errors]``. Outside CI, ``make synth`` of the whole block on commit
       ffb0c03, the release RTL, where the route lookup unit that holds the compare has +805.5 ps
       before placement (Synthesis and timing, section Whole block at full size), and the
       full-size synthesis of ``uaru_long_prefix`` alone (364,011 cells, +1,042.2 ps before
       placement, section Registered macro pins of the same note). The unit run was the flow's
       ``synth`` step with ``UARU_UNIT=uaru_long_prefix``, made with the first version of the
       registered-pin wrappers on a commit that was not recorded. ``make synth
       SYNTH_UNIT=uaru_long_prefix`` runs the same step.
   * - CR-05
     - Mutant M40 was waived for a test gap, since no test flipped a counter word and then hit the
       same index inside the forwarding window.
     - Test gap
     - Both tests were written (``dv/unit/stats`` ``flip_then_increment`` and
       ``test_top_counters::test_counter_inject_window``). M40 still survives them, and the unbounded
       counter proof passes with it, because every access that writes sets its own error pattern, so
       the changed default is never stored. ``M40.eqy`` proves the mutant equivalent, and the waiver
       is gone.
     - ``dv/unit/stats`` ``flip_then_increment`` (``test_stats[flops]`` and ``test_stats[macros]``),
       ``test_top_counters::test_counter_inject_window``, ``M40.eqy`` in ``make mutants``, and
       ``counter_forward.prove`` of ``make formal``.
   * - CR-06
     - The long-prefix repair cases (the unit case ``long_prefix_errors_repaired`` and the top-level
       ``test_hostlp_repair``) fail, one of them for an unknown cause.
     - Test failure (the cause was found in the testbench and the model)
     - The unit case waited for its compare-array event one stage late, a test fault. The reference
       model dropped a repaired entry instead of reloading it from the golden copy, and the top-level
       test kept a second model of the repair. The model now reloads from the golden word and the
       test uses the reference model.
     - ``dv/unit/hostlp`` case ``long_prefix_errors_repaired`` (in ``test_hostlp_small``) and
       ``test_top_hostlp::test_hostlp[test_hostlp_repair]``. Neither is marked as an expected
       failure any longer.
   * - CR-07
     - CI ran the tests one at a time and took 4,460 s on 8 cores, so with coverage and formal added
       it would pass the 120-minute limit on a smaller machine.
     - CI limit
     - The tests run side by side with pytest-xdist, the longest first, on shared Verilator builds
       compiled at -O1. ``make ci`` runs lint, elab, coverage, formal and mutants beside each other
       on six cores or more and one after another on fewer, and the mutant runs skip the baselines
       that the suite already runs.
     - ``.ci/run`` on a clean clone. The run of commit 167e607, which has the release RTL, passed
       every step on eight cores in 1,121 s (264 tests, 37 mutant rows and every proof). The tests
       added since then were not in that run. The run of commit cc058d5 (330 tests) under
       ``taskset -c 0,1``, with nothing else on the machine, passed every step in 3,797 s with
       7,445 s of CPU time, within the 120-minute limit. Apart
       from the netlist test of ``make gate``, the full-size host table fill (``make hostfill``) is
       the one test left out of CI.
   * - CR-08
     - A long-prefix entry planted with MEM_WRITE is not in the engine's free-entry bitmap, and a
       leaf row beyond the rule rows aliases a row in range.
     - Data corruption
     - The interface specification gives the outcome of MEM_WRITE into every managed table (section
       MEM_WRITE into managed tables). A pointer beyond its table gives the key LOOKUP_ERROR (trie
       child and result words, route results, group slot ranges, member next hops, ACL child blocks,
       leaf rows, counted rule ids), and a command that carries one completes BAD_COMMAND.
     - The eleven ``test_top_raw::test_raw[...]`` items, one case per outcome,
       ``test_top_raw::test_raw_range_host_full`` on the full-size build, and the unit cases
       ``pointers_beyond_banks`` (``dv/unit/trie``), ``test_pointer_range`` (``dv/unit/front``,
       ``dv/unit/aclwalk``) and ``test_counter_range`` (``dv/unit/aclleaf``).
   * - CR-09
     - A long-prefix entry breaks after a route command has written the new golden word and before
       its array write. The repair reloads the new word, so keys below the commit point see the
       command. With the repair's golden read ahead of the command and a second error planted after
       the commit, the repair would write the old entry back after the commit.
     - Ordering, data corruption
     - The repair unit marks an entry from a route golden write to the route array write, and voids
       a repair write to a marked entry or to an entry with either copy written since the repair's
       golden read. Keys below the commit point keep seeing the broken entry.
     - ``dv/unit/hostlp`` ``long_prefix_repair_waits_for_commit`` (three orders), two assertions
       in the long-prefix checker, and the items
       ``test_top_long_prefix::test_long_prefix[test_lp_repair_commit_point]`` and
       ``test_long_prefix[test_lp_repair_golden_rewrite]``.
   * - CR-10
     - Measured by ``make synth``. The result handshake (``m_result_axis_tready``) reached the carry
       chain of the 64-bit CSR result counter in the same cycle, +2.0 ps before placement, so it would
       fail once placed. The port-group lines of the synthesis report then showed four more ports
       deep into logic at the small build: ``s_key_axis_tvalid`` through the key counter (20 cells),
       ``s_csr_axil_araddr`` through the read multiplexer (13), the completion data through the
       beat multiplexer (12) and the command data through the opcode decode.
     - Requirement missed (clock)
     - The CSR block registers the result pulse before its counter and holds the read address for a
       clock before the read multiplexer, so a counter read still covers every transfer before the
       cycle of its AR handshake (interface specification, Registers). The completion port is driven
       from an output register, the command length check reads the held header, and the key intake
       counts slot numbers on from stage 1 and picks its ready from precomputed credit limits.
     - ``test_csr_counter_read_boundary`` (``dv/unit/host``),
       ``test_top_csr_boundary::test_csr_counter_boundaries``, which aims each counter read's AR
       handshake at the last transfer of a burst and at one and two clocks after it, and the host
       interface checker. Outside CI, the port-group lines of the synthesis report on the small
       netlist of commit 80ff6c4 (Synthesis and timing, section Port groups of the small build), and
       ``make synth`` on commit ffb0c03, the release RTL: +522.3 ps, every port group +1,551.9 ps
       or more, and ``m_cpl_axis_tready`` into IRQ_STATUS bit 3 at +1,920.8 ps through one cell.
       The host interface layout (``uaru_host_if`` in ``make pnr``) passed on commit b162fbf
       (CR-15).
   * - CR-11
     - The small netlist of commit 9395878 failed the gate-level test in Icarus: 344 cycles after init,
       during the first route commands, ``m_cpl_axis_tvalid`` read X. Verilator's two-state
       simulation cannot show such an unknown.
     - Simulation only
     - Traced to an SRAM wrapper's address register of trie level 3, whose input is the bubble's
       known update address in the hardware but X in the four-state netlist, because ABC shared
       logic with the lookup path's child address, built from lookup registers that no key had loaded
       yet. A SAT proof over the 689 cells of that cone shows the input is 0 for every value of the
       unloaded flops, and no cell or macro model was at fault (Synthesis and timing, section
       Gate-level test). An earlier audit of every flop without reset fixed three control hazards
       on the way. The lookup registers of that cone, the intake's payload registers and the other
       lookup registers that reach a memory address beside a maintenance address now reset to zero,
       so no key is needed to make them known.
     - ``test_top_random_init::test_gate_scenario_random_init`` (eight items, one per random
       initial state) and the completion checker's assertion that a cleared retirement flag belongs
       to a written entry. Outside CI, ``make gate`` and the reset check of ``make pnr`` pass on the
       small netlist of commit c1a57dd, which has the added resets, and passed before on the
       80ff6c4 netlist. Both also pass on the small netlist of commit b162fbf, the release RTL.
       The 9395878 netlist was synthesized again and traced with ``UARU_GATE_WAVES``.
   * - CR-12
     - The corrected log holds entry X and the uncorrectable log is empty. Software reads
       ERRLOG_ENTRY0 and gets the low half of X. An uncorrectable error Y is logged, and the shown
       head switches to Y, so ERRLOG_ENTRY1 returns half of Y (a torn entry) and ERRLOG_POP then
       removes Y, which software never read.
     - Data corruption (error log)
     - A read of ERRLOG_ENTRY0 takes a snapshot of the upper half and of the log it came from.
       ERRLOG_ENTRY1 returns the snapshot and ERRLOG_POP removes the head of that log until a pop or
       a clear ends it. ERRLOG_POP needs ``wstrb[0]``, as byte strobes are honoured elsewhere.
     - ``faults[faults_errlog_snapshot]``, ``test_csr_errlog_snapshot`` (``dv/unit/host``),
       ``error_log_pop_select`` (``dv/unit/fabric``), and the error log and CSR checkers.
   * - CR-13
     - A host insert has built its search two levels deep when software lowers MOVE_LIMIT from 8 to 1.
       The engine read both limits at every step, so the insert could still finish with two moves or
       end TABLE_FULL, depending on timing that the host cannot see.
     - Requirement missed (specified outcome)
     - The route engine gets copies of MOVE_LIMIT and BUCKET_BUDGET that change only while
       ``STATUS.CMD_BUSY`` is clear, so a write takes effect from the next command on.
     - ``test_csr_limits_held_during_command`` (``dv/unit/host``) and the route engine checker's
       assertion that both limits are stable while a command runs.
   * - CR-14
     - A BAD_COMMAND completion waits in the completion port's output register with ``tready`` low.
       Software raises ``tready``, and the edge that hands over the beat is edge h. IRQ_STATUS bit 3
       and ``irq`` rose at edge h + 1, because the pulse was registered after the handover, so a
       read with its AR handshake in cycle h returned 0.
     - Requirement missed (specified timing)
     - The pulse is the handover itself, the output register's bad flag and ``m_cpl_axis_tready``,
       which costs one gate (+1,907.1 ps before placement in the host interface alone, +1,920.8 ps in
       the whole block).
     - ``test_spec_regs[regs_bad_command_irq_cycle]`` and ``test_spec_regs[regs_bad_command_irq]``,
       the host interface checker's assertions that a BAD_COMMAND handover sets the bit at the next
       edge, that nothing else sets it, that a write of 1 to it clears it unless a handover sets it
       in the same cycle and that it holds otherwise, and the completion checker's assertion that the
       pulse equals the handover of a last beat whose completion carries BAD_COMMAND.
   * - CR-15
     - The host interface's detailed router grows past 12 GB in its first iteration at the small
       build, so beside other layouts or a synthesis it is killed or must be stopped, and the unit
       never passes ``make pnr``.
     - Sign-off run cannot finish
     - The host interface is laid out on its smaller core (30 %, pins on M4 to M7) with the machine
       to itself. Its router then peaks at 17.6 GB and finishes.
     - ``make pnr PNR_UNITS=uaru_host_if`` on commit b162fbf (outside CI): passed with +904.0 ps
       setup and +22.5 ps hold at the worse corners and no DRC violation, followed by the reset check
       and ``make gate`` on the small netlist of the same commit, which passed.
   * - CR-16
     - The interface specification gave 4 cycles per scrubbed word at idle and a full-size pass of
       about 3.0 million cycles, "measured" by a test that only logged a figure. The block takes 6
       cycles per word in most memories, because it posts one scrub read at a time and waits until
       it is performed, so the top-level check of 4 cycles failed.
     - Specification wrong
     - The specification gives the measured rule: the larger of ``SCRUB_INTERVAL`` and the
       memory's read time (6, 5 or 4 cycles), a full-size pass of about 4.22 million cycles
       (10.5 ms at 400 MHz), and the time per word with keys in every cycle at a starvation timer
       of 16. The requirements give no scrub rate, and the RTL is unchanged.
     - ``test_scrub_rules[scrub_pass_time]``, which checks every memory at SCRUB_INTERVAL 0, 1, 4,
       5 and 10 over a whole pass, at 64 over ids 0 and 1, and with keys in every cycle.
   * - CR-17
     - A ROUTE_DEL at exhaustion, run about 90,000 cycles after reset, stopped the simulation on the
       reclaim queue checker's push-order assertion. The checker compared the new push's bubble
       sequence number with the last push since reset, and the 16-bit numbers had wrapped past half
       their range since then, so a later push read as an earlier one.
     - Checker wrong
     - The order of pushes is checked only while an earlier push is still held, because the queue
       releases in order and an empty queue has nothing to order against. The formal runs assume
       the same, weaker, rule. The RTL is unchanged.
     - ``test_spec_limits[ipv6_trie_out_of_memory]``, which deletes at exhaustion after about
       90,000 cycles, and ``reclaim_queue.prove`` in ``make formal`` with the weaker assumption.
   * - CR-18
     - A mixed stress run with the scrubber on (keys at full rate, every command kind, register
       traffic and single-bit MEM_INJECT into tables in use) leaves a command in execution forever
       on some seeds: ``STATUS.CMD_BUSY`` stays set, no completion comes, and the block goes on
       forcing one bubble in eight. Seen for COUNTER_READ, host and trie ROUTE_ADD and long-prefix
       ROUTE_DEL, and, with the scrubber off, for a COUNTER_READ 4 to 11 cycles after an IPv6 key
       that starts a long-prefix repair.
     - Hang
     - Fixed. The read responses of all memories are merged by OR. The counter banks answer six
       cycles after their done and every other memory at least three cycles after it first sees a
       head, so a read of another memory performed soon after a counter read could answer in the
       same cycle, and neither requester would recognise the merged word. After a counter read's
       done the maintenance arbiter now hides the head of a read of any other memory for three
       cycles. Writes and counter reads are not held. The arbiter's checker tracks when every
       performed read is due and asserts that no two are due in one cycle and that each answer
       comes exactly then.
     - ``test_top_maint_spacing[counter_read_beside_repair]`` and
       ``[mem_read_beside_counter_scrub]``, ``test_top_stress[counter_read_hang]`` and
       ``[host_insert_hang]``, the fabric unit test ``arbiter_counter_read_spacing`` and
       ``arbiter_rules_random``. The layout of ``uaru_maint_arbiter`` and the whole-block
       ``make synth`` ran on the changed RTL (Synthesis and timing).
   * - CR-19
     - In the same stress run, the repair of a long-prefix compare entry that keys met with a
       single-bit error posts its write between the read and the write of a MEM_INJECT of another
       word, which the specification rules out.
     - Ordering. When both reach one entry, the inject's write undoes the repair and leaves the
       entry uncorrectable, and keys get LOOKUP_ERROR until the next repair
     - Fixed. The long-prefix repair is started by keys, so neither the one-command rule nor the
       scrubber's hold-off covers it. The maintenance arbiter now grants only the inject from the
       post of its raw read to the post of its write.
     - ``test_top_inject_repair[inject_beside_repair]``, ``[queued_injects_same_entry]`` and
       ``[queued_injects_other_entry]``, ``test_top_stress[inject_beside_repair]``, the fabric
       unit test ``arbiter_inject_hold``, all stopped by ``a_inject_no_write_between`` on the RTL
       before the fix

Results
-------

The covered-by column names tests and runs. ``make ci``, which ``.ci/run`` calls, runs the suite of
``make test`` on the coverage builds, ``make formal`` and ``make mutants``. Every test, proof and
mutant named above runs in CI except the full-size host table fill. No test named above is
skipped, and none is marked as an expected failure. These named runs are outside CI, and each row that names
one says so:

- ``make hostfill``, the full-size host table fill (``test_cuckoo_fill_full``, the one test marked
  ``long``)
- ``make gate`` and the reset check on the netlist, which ``make pnr`` runs after the unit layouts
- the unit layouts of ``make pnr``
- ``make synth``, and the flow's ``synth`` step on one unit or on the small build, as Synthesis and
  timing gives them

The last whole-block ``make synth`` ran on commit 7ea4c33, whose RTL is the current RTL but for one
comment. The layout of ``uaru_maint_arbiter``, the reset check and ``make gate`` ran on the same RTL.
A test that fails is listed in the known issues of the README with its reason.

The last CI run that passed every step was the clean-clone ``.ci/run`` of commit 8bb3cd6 on eight
cores (359 tests, every proof and 37 mutant rows). Its RTL and tests are those of this note. The
two-core figure of CR-07 is from commit cc058d5, with 330 tests.
