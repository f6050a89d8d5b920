Verification plan
=================

Uaru-LPM is tested at the top level by a cocotb testbench that drives ``uaru_top`` through its five
ports and checks every result and every completion against a Python reference model. The model and
the tests are written from the interface specification alone. They never read a trie word to decide
an expected value, and the only use of trie words is to find the address of a node in which a test
plants a fault. Units whose corners are hard to reach from the ports also have their own testbenches
in ``dv/unit``.

Testbench
---------

The testbench lives in ``dv/top`` and the model in ``dv/model``. Every port is driven by
cocotbext-axi:

.. list-table::
   :header-rows: 1

   * - Port
     - Driver
     - Use
   * - ``s_key_axis``
     - ``AxiStreamSource``
     - Keys, one 64-byte beat each, encoded from the key fields of the specification
   * - ``m_result_axis``
     - ``AxiStreamSink`` with a pause generator
     - Results, with no backpressure, random backpressure, or long stalls
   * - ``s_cmd_axis``
     - ``AxiStreamSource``
     - Commands of one to five beats, well formed or deliberately malformed
   * - ``m_cpl_axis``
     - ``AxiStreamSink`` with a pause generator
     - Completions, with no backpressure, random backpressure, or long holds
   * - ``s_csr_axil``
     - ``AxiLiteMaster``
     - Registers, profiles, init status, counters, interrupts and the error log

The files are:

- ``env.py``: clock, reset, the five agents, init wait, a per-cycle monitor of every handshake, and
  a watchdog counted in clock cycles. There is no wall-clock timeout. A read of KEYS, RESULTS,
  COMMANDS or COMPLETIONS is compared with the transfers the monitor saw on the clock edges before
  the read's AR handshake.
- ``scoreboard.py``: numbers keys from 0 after reset in acceptance order, as the specification does,
  and checks every result and completion. A test that starts the block's numbering at another value
  tells the model, and commit points are then taken back to key counts modulo 2^32.
- ``builder.py``: command builder for every opcode, random tables and keys, and a table loader that
  programs next hops, ECMP groups, member slots and routes through real commands.
- ``acl_tree.py``: the ACL decision-tree builder, which cuts the rule space as host software would
  and emits the ACL_RULE, ACL_NODE and ACL_ROOT commands of one table version.
- ``runner.py``: builds ``uaru_top`` once per configuration with the cocotb runner and Verilator and
  runs the cocotb modules. ``review_support.py`` holds the helpers of the reset, exhaustion and review
  tests (fault planting, trie walks by MEM_READ, error log decoding, aimed keys).
- ``pin_access.py``: records the clock edge of every transfer on the five ports and the level of
  ``irq``, and drives CSR reads and writes on the pins so that a handshake lands on a chosen edge.

Each result must arrive in key order with its key's tag, and no result may be missing or duplicated.
Every field of the result is compared with the model's answer for the key's number. A key whose flight
saw no result stall must leave exactly L clocks after acceptance, and keys accepted but not yet handed
over must never exceed L + 1. Completions must arrive in command order with the expected opcode, tag,
status, beat count and data. A commit point may not exceed the keys accepted when the completion
arrives and never decreases. It may fall below the keys accepted when the command arrived, because a
bubble already in the pipeline can perform the command's write, but not below the keys accepted L
cycles before the command's last beat was accepted.

Every test draws its stimulus from one generator, seeded with a constant of its own (the ``seed`` of
``UaruEnv``), so a run of the suite repeats the same stimulus. Verilator 5.052 builds the design with
``--assert`` and ``--x-assign unique --x-initial unique``, and the simulation runs with
``+verilator+rand+reset+2 +verilator+seed+1``, so no flop or memory word starts at zero by default
and every test starts from the same initial state. Verilator takes seed 1 also when no seed is given,
and draws a new seed only for ``+verilator+seed+0``. ``test_top_random_init`` runs one scenario from
eight other states, and a run seed moves both the stimulus and the initial state (see Run seeds).
The bound checker modules of ``rtl/sva.f`` are part of every build, and a failing assertion fails the
test. The one exception is ``test_top_spec_wrap``, whose load of the key number register breaks the
intake checker's step assertion once by design. That failure is let through with
``+verilator+error+limit+2``, so any further failure still ends the run, and the test must find
exactly that one in the log.

The environment holds ``clk`` low and ``rst_n`` high at time 0, drops ``rst_n`` a quarter period
later, and gives the first rising clock edge one period after time 0. The reset synchronizer is thus
cleared by a falling edge before any clock edge, whatever its initial state. With ``UARU_PORT_TRACE``
set to a file name, every port is written to that file in the run folder after each rising edge,
one line per cycle counted from the release of ``rst_n``, so that two runs can be compared with diff.

Two builds are used. The full-size build (``build/top_full``) runs the ten top-level tests marked
full in the table below, which measure the requirement's figures or need full-size tables. The
small build (``build/top_small``, with ``UARU_SIZE_SMALL`` defined) has the same formats and latency
with far smaller tables, so init takes about 2,100 cycles instead of 131,000 and a bank can be
filled in a short test.

Reference model
---------------

The model (package ``uaru_model``) holds the route set of each VRF and family as a dictionary of
prefixes and finds the longest match by brute force. It also holds next hops, ECMP groups, member
slots and profiles, and it computes the flow hash with ``zlib.crc32`` over the 5-tuple bytes. It
formats a result exactly as the result table of the specification gives it, every field included.
It keeps the stored codeword of every next-hop, group and member word, so a single-bit error planted
with MEM_WRITE must be corrected and a double-bit error must give LOOKUP_ERROR. It keeps the ACL root,
node and rule words as stored too, reserved bits included, and checks every MEM_READ of them.

Commands are applied to the model in command order. The model gives each command's expected status
(OK, EXISTS, NOT_FOUND, BAD_COMMAND and UNSUPPORTED follow from the specification alone) and keeps a
commit log of every command that changed a table, with the commit point from its completion. A key
numbered n is expected to see exactly the commands whose commit point is at or below n. Because every
commit is checked this way, a result that mixes two table states, or shows a command before an
earlier one, fails. Two statuses depend on the design's memory use, and a test must allow them
explicitly. OUT_OF_MEMORY leaves the model unchanged, and ECC_ERROR is allowed only in tests that plant
an uncorrectable word on the command's path.

Trie words are opaque to the model. A test that plants an error in a trie node registers the node and
the address range whose keys cross it, and keys in that range expect LOOKUP_ERROR for as long as the
planted word is in place by commit point.

The long-prefix table is kept entry by entry. A route command places its route in the lowest free
entry, as the specification does, and every IPv6 key is compared with the compare-array words of its
key-order state, so entries planted with MEM_WRITE or MEM_INJECT take part too. Route commands look
for their route in the golden words of the entries in use, in index order, so a golden word planted
with MEM_WRITE is what they find, and an uncorrectable one read before the route is found gives
ECC_ERROR without any allowance. The block repairs a broken entry at a bubble that no command
reports. We therefore accept the repaired table from the second key that meets the error on, and the
first result that shows the repair fixes it for every later key. A clean MEM_READ of the entry fixes
it at the read's commit point. The repair takes the golden word of the key-order state, so a repair
never shows a route command ahead of its commit point. Every key compared while an entry holds an
error is kept as a long-prefix event, and a test checks ECC_UNCORRECTABLE and the error log against
the fewest and most events that the results allow.

The model has its own pure Python tests of hand-worked cases (prefix matching, flow hash, ECMP slot
selection, SECDED, command encoding and statuses) in ``dv/model/tests``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Test
     - Build
     - What it checks
   * - ``dv/model/tests``
     - none
     - The model against hand-worked cases, file by file under unit and model tests below
   * - ``test_scoreboard``
     - none
     - The scoreboard against hand-made events. It must hold results until a pending command's commit
       point and catch a wrong one, a commit point out of its bounds, a completion too early for the
       keys below its commit point, a duplicated or lost result, a wrong counter total, a
       long-prefix repair that shows a command ahead of its commit point, and a commit point one key
       off on either side of the wrap at 2^32
   * - ``dv/unit/*``
     - unit
     - Units on their own, file by file under unit and model tests below
   * - ``dv/unit/common/test_sram.py``
     - unit
     - The one-port and two-port SRAM wrappers at 24 shapes (flops, one row, up to 12 rows, up to 18
       columns, RowMuxRegister 0 and 1), as flop arrays and on the macro models, against a dictionary.
       Enables are random in every cycle, reads often follow a write of the same word back to back, and
       the read data is checked in every cycle: valid exactly two cycles after the inputs (three with
       RowMuxRegister) and held until the next read's data arrives. A reset in the middle offers writes
       while ``rst_n`` is low, which must not land, and an access in the first cycle after release
   * - ``test_top_traffic::test_line_rate``
     - full
     - Use case 1. Mixed IPv4 and IPv6 keys over a 1,000-prefix table with 100 ECMP groups and random
       result backpressure. One key per clock with no updates pending, at least 7 keys in every 8
       clocks with commands pending, and exact L
   * - ``test_top_traffic::test_route_changes``
     - full
     - Use case 2. 200 inserts, deletes and next-hop changes under traffic, including the /0 route,
       deletes that empty a node and inserts covering longer prefixes, with random completion
       backpressure. Average clocks per update against 1,600
   * - ``test_top_traffic::test_line_rate_small`` and ``test_route_changes_small``
     - small
     - The same two tests with the small workload (150 prefixes and 20 groups, then 100 prefixes and
       60 changes) and the same assertions
   * - ``test_top_traffic::test_smoke_small``
     - small
     - A short run of both use cases (60 prefixes, a second ROUTE_ADD completing EXISTS, 1,500 keys
       under result backpressure, 30 changes under completion backpressure)
   * - ``test_top_reset::test_reset_mid_traffic``
     - small
     - Three resets: with keys and commands flowing under random backpressure, with both output ports
       stalled and the result queue full, and in the middle of init. A CSR read is presented in the
       first cycle after ``rst_n`` rises and must answer with the ID value. No port accepts or
       presents a transfer while ``rst_n`` is low, key and command ``tready`` and the output
       ``tvalid`` stay low until ``INIT_DONE``, and a key and a command offered during init wait and
       then go through. Registers and counters read their reset values, and after the table is
       programmed again every result and completion matches a fresh model
   * - ``test_top_exhaust::test_fill_and_drain``
     - small
     - Routes are added under traffic until trie bank 2 and then the result memory return
       OUT_OF_MEMORY. Further inserts of several kinds must also be refused, with ``ALLOC_FREE``
       unchanged. Every route is then deleted under traffic, nodes whose delete needs a fresh block
       first, and ``ALLOC_FREE`` must return to its value after init
   * - ``test_top_review::test_review[...]``
     - small
     - The cases of the design review that the ports can show, and four rule cases (malformed
       commands under traffic, SYNC ordering, profile fields and a prefix length sweep), all listed
       below
   * - ``test_top_review::test_stride_values``, ``test_child_address_by_popcount``,
       ``test_node_children_from_routes``, ``test_internal_bits`` and ``test_errlog_entry_fields``
     - none
     - The trie walk, trie shape and error log helpers of ``review_support.py`` against hand-worked
       values
   * - ``test_top_review_rows::test_review_rows[...]``
     - small
     - Design review rows whose named tests left part of their case unchecked. Every slot of the
       128 rule rows is filled at once (DR-05): a root that cuts the top destination byte names 256
       leaves, two per row through their slot masks, each with seven rules of its own and a copy of
       one catch-all rule. A key aimed at each of the 2,048 slots must hit the rule that the slot
       holds
   * - ``test_top_gaps::test_gap[...]``
     - small
     - Single-bit errors in a trie node, a result word and a member slot corrected under traffic with
       exact counts and log entries, a double-bit result word (LOOKUP_ERROR, an aborted ROUTE_MOD and
       a repair), IPv6 routes /1 to /64 changed at full key rate, reset with CSR writes in flight,
       key ``tready`` independent of the inputs within a cycle, and MEM_READ syndromes
   * - ``test_top_usecases::test_uc1_line_rate``
     - full
     - Use case 1 in full. 20,000 mixed IPv4 and IPv6 keys over 1,000 routes of every kind (/0, trie,
       /32, /128, /65 to /127), 300 ACL rules in an IPv4 and an IPv6 table and 100 ECMP groups, random
       result backpressure, every status and source seen. One key per clock with no command pending,
       at least 7 in every 8 with commands running, exact L
   * - ``test_top_usecases::test_usecase[uc2_route_changes]``
     - small
     - Use case 2 with every route kind: 200 changes (trie with /0, node-emptying deletes and covering
       inserts, 20 host routes sharing two bucket pairs, long-prefix routes) under traffic and
       completion backpressure, by commit point. Mean update time against 1,600 clocks, cuckoo moves
       seen, TABLE_FULL by pigeonhole, slot contents read back
   * - ``test_top_usecases::test_usecase[uc4_ecmp_rebalance]``
     - small
     - Use case 4. Weights 16/16/16/16 to 24/8/16/16 and then a member removed under traffic; a flow
       whose slot kept its member never moves, checked per flow with zlib CRC-32
   * - ``test_top_usecases::test_usecase[uc6_counters]``
     - small
     - Use case 6. One rule hit in every clock, counter reads with and without clear during traffic,
       and the final totals of every rule and next-hop counter touched
   * - ``test_top_acl::test_acl[uc3_acl_replace]``
     - full
     - Use case 3. A 300-rule table swapped for a rebuilt one under traffic, the old tree overwritten
       after the completion, a third version built in the freed space and switched in
   * - ``test_top_acl::test_acl[dr15_acl_families]``
     - small
     - DR-15. One class with an IPv4 and an IPv6 table, crossed tables, an invalid root, an IPv6-only ACL
   * - ``test_top_faults::test_faults[...]``
     - small
     - Use case 5 on the trie, result, next-hop and ECMP memories: single-bit injects corrected, logged
       once and scrubbed; double-bit injects giving LOOKUP_ERROR and aborting route commands; injects
       into next-hop words during a route-change burst; injects into the node and root words that
       route commands commit to, back to back with those commands (DR-12); the scrubber at line
       rate (DR-07), with the timer, and a reset in mid-scrub and mid-inject; an uncorrectable error
       logged between the reads of ERRLOG_ENTRY0 and ERRLOG_ENTRY1, which neither tears the entry
       read nor is popped in its place
   * - ``test_top_unit_faults::test_unit_fault[...]``
     - small
     - Use case 5 on the host table, the long-prefix table (DR-14), the ACL node and lane banks and the
       counters (DR-10, DR-12); a cuckoo abort (DR-17); exhaustion of the trie, the host table and the
       long-prefix table; reset with every table loaded and an access in the first cycle after reset
   * - ``test_top_hostlp::test_hostlp[...]``
     - small
     - Host and long-prefix lookups planted with MEM_WRITE, and a long-prefix repair under traffic
   * - ``test_top_long_prefix::test_long_prefix[...]``
     - small
     - A broken long-prefix entry meeting a ROUTE_MOD of its route, with keys started at a sweep of
       offsets across the command's golden and array writes, and meeting a MEM_WRITE of its golden
       word across the repair's read and write. Error counts and log entries of keys compared with
       broken entries, host-route and IPv4 keys among them, and a corrected entry below an
       uncorrectable one
   * - ``test_top_raw::test_raw[...]``
     - small
     - MEM_WRITE into the tables that an engine manages, one case per outcome of the interface
       specification. Raw accesses at and above the depth of every memory id, and at addresses that
       a decoder dropping high bits would fold onto a word, complete BAD_COMMAND and leave those
       words unchanged. Host slots and long-prefix compare entries written raw are matched by keys.
       Route commands act on planted host slots and on planted golden words of entries in use, and
       ignore compare entries and golden words of unused entries, which the next insert overwrites.
       ``HOST_ROUTES`` and ``LONG_PREFIX_ROUTES`` count commands only. Keys count on from a written
       counter word. Every free word of trie levels 2 to 6 and of the route results is filled with
       junk, some of it uncorrectable, before routes are inserted, and ``ALLOC_FREE`` ignores the
       writes. An ACL tree written wholly by MEM_WRITE classifies as ACL_RULE and ACL_NODE would.
       Commands that carry an index beyond its table complete BAD_COMMAND, and route results, groups,
       member slots, trie root words, ACL nodes, leaves and counted rules written with a pointer
       beyond their table give LOOKUP_ERROR with no error event, even where the word they would fold
       onto is uncorrectable
   * - ``test_top_raw::test_raw_range_host_full``
     - full
     - The range case on the host slot banks, whose 12,288 buckets are the one depth of the full-size
       build that is not a power of two
   * - ``dv/gate/test_gate.py::test_gate_small``
     - netlist
     - The synthesized small netlist in Icarus: next hops, an ECMP group and routes loaded, then keys
       with and without result backpressure, every result checked and no unknown control output after
       reset. Run by ``make gate`` from ``make pnr``, not by ``make test``
   * - ``test_top_counters::test_counter_inject_window``
     - small
     - DR-12 in the forwarding window. A rule counter and a next-hop counter each take four one-bit and
       three two-bit MEM_INJECT flips (data, check and overall parity bits) and three raw MEM_WRITEs
       with one or two bits flipped, while every key, or every second to seventh key, hits the same
       index. ECC_CORRECTED and ECC_UNCORRECTABLE must rise by exactly one corrected error, or by one
       uncorrectable error per key hit and per command read of the poisoned word. The log must hold one
       entry with the flip's syndrome, source key lookup and that repeat count. MEM_READ must show the
       poisoned codeword, or the clean count of the keys since the last clear. Then a flipped word that
       no key has met is read by MEM_READ or COUNTER_READ without clear, with keys hitting it from
       one to five clocks behind the read's bubble. Neither read writes the word back clean, so the read
       and the first key each log a corrected error. Counters that no key hits are flipped and read
       twice by MEM_READ, which must return the flipped codeword both times. COUNTER_READ with and
       without clear is checked against the model throughout, and the test fails unless enough flips
       and reads met a key within five clocks
   * - ``test_top_reset_load::test_reset_loaded_tables``
     - small
     - Four resets with routes of every kind, four ECMP groups, an IPv4 and an IPv6 ACL and counting
       keys loaded: in mid-traffic, during a route insert that builds ten nodes (``STATUS.CMD_BUSY``
       read set just before), after two of the five beats of an ACL_RULE, and with six commands held
       behind a stalled completion port. While ``rst_n`` is low a key, a command, a CSR read and a CSR
       write are offered and both outputs are ready, and no ready or valid may rise. A key, a one-beat
       command and a CSR read are presented in the first cycle after release. The key must get
       NO_ROUTE, the command its result on empty tables, and every ALLOC_FREE, HOST_ROUTES,
       LONG_PREFIX_ROUTES, CUCKOO_MOVES, ACL_VERSION, error register and PROFILE[0] must read as after
       the first init. A route loaded before the reset deletes with NOT_FOUND, the interrupted insert
       completes OK, and every table is loaded again and checked under traffic
   * - ``test_top_reset_mid::test_reset_mid_command[...]``
     - small
     - Three more resets with every table kind loaded and traffic running, each between a command's
       last beat and its completion: a host insert whose search needs two or more cuckoo moves, reset
       once ``CUCKOO_MOVES`` has counted a move and before the last one (the case reads the bucket
       slots back and picks the route with the model's search, after deleting the held route that
       opens the best slot when no spare route needs two moves); an ACL_SWITCH to a rebuilt IPv4 table
       loaded into version 1; and a COUNTER_READ with clear of a rule counter that has counted. The
       first-cycle key, command and CSR read and the register checks are those of
       ``test_reset_loaded_tables``. Then every word the load wrote (trie root and node, ECMP group and
       member, long-prefix golden copy and compare entry, ACL root, node and rule lane, host slots)
       must read as the all-zero codeword, counters read zero, and 300 keys aimed at the old routes
       and rules, with the ACL profile on again, must get NO_ROUTE with no ACL fields, as the fresh
       model says. The interrupted insert or switch is sent again, and the tables are loaded again
       and checked under traffic
   * - ``test_top_csr_boundary::test_csr_counter_boundaries``
     - small
     - Counter reads on exact clock edges. The AR handshake is driven on the pins so that it lands
       on the edge of the last key or result of a burst, or one or two edges after it, on the edge of
       a one-beat command's ``tlast`` or of its completion, or one edge after it, and in the middle of
       a key and a result burst. Each read of KEYS_LO, RESULTS_LO, COMMANDS and COMPLETIONS must
       return the transfers counted at the ports on the edges before its handshake, and none of that
       edge or later. KEYS_HI and RESULTS_HI must return the high half latched by the low read. The
       test fails if a handshake misses the edge it was aimed at
   * - ``test_top_result_port::test_result_port[...]``
     - small
     - The result port with ``tready`` driven on the pins and keys of both families offered in every
       clock: ``tready`` toggling every clock in both phases over 2,500 keys each, held low for 2 to
       1,000 clocks at full key rate and from idle, low in exactly the cycle in which a result first
       becomes valid after an idle gap and high one clock later, rising in that cycle, and low for
       single clocks at random. Every result must match the model in key order. At every edge
       ``tvalid``, ``tdata`` and ``tlast`` must hold while ``tready`` is low, and key ``tready`` must
       be high exactly while fewer than L + 1 keys are outstanding, with BUBBLES unchanged. A hold
       must fill to L + 1 keys, and intake must resume one clock after the first result leaves.
       Keys whose flight saw no stall must keep exact L. RESULTS_LO is read on the first two edges of
       a stall that cuts a result burst and on the edge of the first result after it and the next,
       and KEYS_LO likewise around the push-back of a key burst and the first key after the release
   * - ``test_top_rules::test_rules[...]``
     - small
     - The rules of the specification for requests that meet, one case each. CONFIG reads its
       small-build value. MEM_READ of the last word of every memory id returns the cleared word, and
       at the depth BAD_COMMAND. W1C writes of IRQ_STATUS bit 0 land every few cycles among corrected
       errors from keys (a next-hop word hit by MEM_INJECT), first with an error in every cycle, then
       in about one cycle in three. Every cycle of ``irq`` must follow the rule that an event in the
       write's cycle wins, for one fixed delay from key to event, and must not fit the opposite rule.
       IRQ_STATUS reads match ``irq`` in the same cycle, and ``irq`` follows IRQ_ENABLE one cycle
       after its write takes effect. ERRLOG_POP and ERRLOG_CLEAR act one cycle before, in and one cycle
       after the cycle in which an error reaches a full log, a log holding the same entry, and a full
       log with overflow, with the cycle found by ERRLOG_STATUS reads on exact edges. Two uncorrectable
       and two corrected host-slot errors of one key set the overflow flag and IRQ_STATUS bit 2 with
       room in the log, and a pop of empty logs changes nothing. With the completion port stalled from
       idle, five one-beat completions are held, a five-beat sixth command is accepted whole and
       ``s_cmd_axis_tready`` stays low until the port moves, and commit points show which commands ran.
       While a command runs exactly one more is accepted. Reads of MOVE_LIMIT and SCRUB_INTERVAL on the
       edges around a write's effect cycle, also behind a held B response, return the old or the new
       value as the write timing rule says. HOST_ROUTES, LONG_PREFIX_ROUTES, CUCKOO_MOVES (an insert
       built to need exactly one move) and ALLOC_FREE are read on the edge of the completion's tvalid
       rise. After trie route deletes, no key is held and BUBBLES and ALLOC_FREE do not change later
       than 128 clocks after the completion, and ALLOC_FREE is back at depth - 127 with every route
       deleted. Every command of a mixed stream under full key rate, with host routes crowded into 16
       buckets until inserts complete TABLE_FULL, stays within its service-time bound at the reset
       values and at MOVE_LIMIT 15 and BUCKET_BUDGET 255. SCRUB_CONTROL.ENABLE written in the first
       cycle after reset leaves SCRUB_POSITION and SCRUB_PASSES at 0 until INIT_DONE, and the scrubber
       then runs and finds no error
   * - ``test_top_random_init::test_gate_scenario_random_init[...]``
     - small
     - The scenario of the gate-level test (init, 8 next hops, an ECMP group of 3 members, 10 routes of
       both families, then 300 keys, the last two thirds with random result backpressure) from eight
       random initial states, ``+verilator+seed+`` 3, 5, 6, 17, 257, 4,099, 65,521 and 1,000,003. Every
       result and completion must match the model, KEYS, RESULTS, COMMANDS and COMPLETIONS must match
       the ports, and every assertion must hold
   * - ``test_top_spec_checks::test_spec_check[...]``
     - small
     - Rules of the specification that no other top-level test reached, under traffic. With the
       completion port held from idle, a MEM_READ or COUNTER_READ behind an earlier read completion
       must wait for it, so exactly two commands are accepted, while two NH_WRITEs behind a held
       MEM_READ execute and the next read waits, both shown by commit points. The read data and
       counter values (one read with clear) must match the model, and ``m_cpl_axis`` must hold
       ``tvalid``, ``tdata`` and ``tlast`` while ``tready`` is low, also inside a five-beat
       completion. Route commands of every table with random bits beyond the prefix length, above
       bit 31 of IPv4 prefixes and in the reserved header and payload bits add, find (EXISTS),
       modify and delete the clean route, and the host slots and long-prefix entries read back
       clean. Other opcodes with reserved bits set act as their clean form. Keys with ones in
       their reserved bits and in IPv4 address bits 127:32, most sent with ``tlast`` low, must get
       the clean key's result, through an IPv4 ACL whose root cuts source bits 33:32 and
       destination bit 40. Uncorrectable next-hop, group and member words and the words at index
       0 must give LOOKUP_ERROR only to keys that read them, never to denied, bypassed or unrouted
       keys, and ECC_UNCORRECTABLE must rise by exactly one per such key
   * - ``test_top_spec_tables::test_spec_tables[...]``
     - small
     - Selection rules of the tables and of the error log, from words planted with MEM_WRITE
       where the specification allows it. A host route planted in two or three slots of its
       buckets with different next hops must forward by the slot of the lowest memory id, past a
       slot of another VRF or with ``valid`` clear. Compare entries of length 0, 64, 128, 193, 200
       and 255 must never match, and among entries of equal length the lowest index must win. IPv6
       leaves whose slot masks set bits 15:8 must read them as no slot, where a lane alias would
       reach a catch-all rule, and rules tied on rank and rule id must go to the lowest slot in
       IPv4 and IPv6 rows. ECMP_GROUP with ``slot_base + slot_count`` equal to the member slot
       depth must complete OK, and one more, or a sum that wraps at 16 bits, BAD_COMMAND with the
       old group kept. Pairs of keys spaced 1 to 60 clocks apart meet uncorrectable root, group,
       member, next-hop and host slot words, and wherever both errors reach the log in one cycle
       the logged one must follow the memory order of the error log, with the overflow flag set
   * - ``test_top_spec_results::test_spec_results[...]``
     - small
     - Result rules of the specification at their boundary values, each result compared field by
       field with an outcome written out from the rule, and with the model. Keys whose
       ``flow_hash[15:0]`` is 0, 0xFFFF or on either side of a slot boundary must take the member
       slot of the formula in groups of 1, 2, 3, 7, 64 (weights 63 and 1), 100 and 1,000 slots,
       the last ending at the last member slot and group index. Routes of VRFs 0, 1, 254 and 255
       must serve only their own VRF and family, also through an IPv6 /8 with the top bits of an
       IPv4 /8 and through VRF overrides, with next hops 0 and 1,023 carrying extreme entries.
       Nested IPv4 /0, /1, /24, /31, /32 and IPv6 /0, /1, /64, /65, /127, /128 routes, deleted
       longest first, must give the longest present route with its table's source and length,
       then NO_ROUTE. An empty group reached from /0, trie and host routes must give NO_ROUTE with
       the route's source and length, and every result must carry the tag and the CRC-32 of its
       5-tuple at extreme field values. Leaf rules must be ranked by the full 16-bit rank and
       14-bit rule id with the winner in a higher slot, the merge rows (deny, default, redirect
       to a group or an empty group, redirect without a route, a root of the other family) must
       give their fields, and all 64 classes must use their own profile
   * - ``test_top_spec_regs::test_spec_regs[...]``
     - small
     - Register rules at the top. Reads and writes of 15 unmapped offsets must answer SLVERR and
       change no register they could alias, writes of ones to every read-only register must
       answer OKAY and change nothing, and reads of ERRLOG_POP and CONTROL must return 0 and
       leave both error logs as they were. Partial byte strobes on PROFILE, IRQ_ENABLE and
       MOVE_LIMIT must write only their bytes, and keys must follow the merged profile. IRQ_STATUS
       bit 3 must be set, and ``irq`` rise, exactly after the edge that hands over the last beat
       of a BAD_COMMAND completion held behind a five-beat MEM_READ completion, and never earlier
       or for a good completion. The host interface checker asserts the same cycle in every
       simulation that holds the host interface. Clearing
       SCRUB_CONTROL.ENABLE must stop the walk, and setting it again must scrub the word at
       SCRUB_POSITION first, shown by single-bit errors planted there, before it and at the start
       of the walk. Every ``awprot`` and ``arprot`` value must reach the same registers
   * - ``test_top_spec_csr::test_spec_csr[...]``
     - small
     - Register and error log rules that the other register tests leave open. After init every
       register that software writes, all 64 PROFILE classes included, must read its reset value
       with OKAY, and ones written to every read-write register must read back only in its
       fields. IRQ_STATUS must clear exactly the bits written as 1 with ``wstrb[0]`` set, with
       ``irq`` following the enabled bit, CONTROL and ERRLOG_POP must do nothing with
       ``wstrb[0]`` clear, and ERRLOG_POP must pop with data 0x100. Errors must merge only into
       the newest entry of their log with the same memory and address and keep its syndrome,
       the read of a MEM_INJECT included. Twenty corrected errors must keep the first sixteen in
       order with the overflow flag, and an uncorrectable one after them must still be shown
       first. A snapshot of empty logs must pop nothing, and a snapshot must keep its repeat count
       while repeats merge. 32,800 keys through one corrected next hop must stop the repeat count
       at 0x7FFF and count every key. In the last word of every memory, data written with ones
       above its width must read back under the check bits of the SECDED layout, and a flipped
       c_r, two flipped data bits and check bits that name a position above W + r must read and
       log with the syndrome and flags of the specification. Keys through a next hop of the last
       kind must get LOOKUP_ERROR. Reads driven on the pins with ``rready`` held low for up to 40
       clocks must raise ``rvalid`` exactly two clocks after the AR handshake, hold the data, and
       keep ``arready`` low through the R transfer while a second read waits. A ROUTE_ADD through
       an uncorrectable trie node at level 2, 3 or 4 must complete ECC_ERROR, and every ALLOC_FREE
       read in the cycle in which that completion's ``tvalid`` rises must hold its value from
       before the command
   * - ``test_top_spec_alloc::test_spec_alloc[...]``
     - small
     - Allocator rules at exhaustion, and the reserved bits of next-hop and group entries. With
       level 2 exhausted by /12 routes, and again with the route result memory exhausted by
       routes of lengths 1 to 6, a ROUTE_ADD completing OUT_OF_MEMORY is repeated once per
       allocator, and every ALLOC_FREE read in the cycle in which its completion's ``tvalid``
       rises must hold the value from before the command. The root, level 2 and route result
       words must read the same by MEM_READ afterwards, and keys must see the table unchanged.
       Every ALLOC_FREE must read its bank depth less 127 after init. With level 2 filled until
       an insert that needs a block of 64 is refused, and again until an insert of one word is
       refused (ALLOC_FREE[0] must then read 0), a delete from a block of 64 nodes must complete
       OK and leave ALLOC_FREE[0] unchanged at its completion and after the detached block
       refills the reserve, and inserts that need a block of 64 must still be refused. Emptying
       six VRFs of one node each must give back between one and six words, inserts of one word
       each must then fill them, and further deletes at exhaustion must complete OK. NH_WRITE
       with bits 31:26 set and ECMP_GROUP with bits 31:29 set must read back as written under
       check bits over all 32 bits, and keys through them must get the model's results, which
       use the fields alone
   * - ``test_top_spec_limits::test_spec_limits[...]``
     - small
     - Table limits, VRF decoding and a reset with the clock stopped. With both buckets of one
       host route holding four IPv4 and four IPv6 routes, and with the long-prefix table holding
       16 IPv6 routes, an IPv4 /32, an IPv6 /128 and an IPv6 /100 insert must complete
       TABLE_FULL, and every ALLOC_FREE, HOST_ROUTES, LONG_PREFIX_ROUTES and CUCKOO_MOVES read in
       the cycle in which the completion's ``tvalid`` rises must hold its value from before the
       command. The host slots and both long-prefix copies must read the same by MEM_READ, and
       keys must see the tables unchanged. With level 2 exhausted by IPv6 /12 routes, refused
       IPv6 inserts must leave ALLOC_FREE, the roots, level 2 and the route results unchanged,
       and deletes at exhaustion, about 90,000 cycles after reset, must complete OK. VRFs 0,
       1, 2, 4 to 128, 0x55 and 0xAA hold the same routes of both families with their own next
       hops, and keys must reach only their own VRF's next hops, with NO_ROUTE in VRFs one bit
       away. The same must hold when a profile with ``vrf_override`` set gives the VRF. With the
       clock stopped and traffic in flight, every ready and valid output and ``irq`` must fall
       with ``rst_n`` and stay low after release, and when the clock resumes init must end within
       2,112 cycles with the registers at their reset values and keys from key 0 equal to the
       model
   * - ``test_top_irq_rules::test_irq_rules[...]``
     - small
     - IRQ_STATUS bit 3 and ``irq`` at the edge that hands over a BAD_COMMAND completion, with the
       completion port opened by the test for chosen edges and ``irq`` compared every cycle with
       the register rules. A W1C taking effect in the handover cycle must leave the bit set, one a
       cycle earlier must clear it for exactly that cycle, and one a cycle later must clear it
       after one cycle. An IRQ_ENABLE write one cycle before, in, one and two cycles after the
       handover must move ``irq`` one cycle after it takes effect. Two completions handed over on
       consecutive edges, and two four cycles apart with a W1C between or on the second, must
       each set the bit at their own edge. A completion held 600 cycles must leave the bit clear
       until it moves. Reset while one is held must keep ``irq`` and the completion ``tvalid`` low,
       let a read presented in the first cycle be accepted within four cycles and find the bit
       clear, restore the registers written before, and let a malformed command offered at release
       set the bit at its own handover. Each malformation of the command checks (unknown opcode,
       a wrong beats field, an early or late ``tlast``, an index, length, route result or memory
       id out of range) must set the bit at its handover, and a SYNC with reserved header bits set
       must complete OK and leave it clear
   * - ``test_top_cpl_rules::test_cpl_rules[...]``
     - small
     - Completion and command streams at exact cycles, with keys flowing and the completion port
       driven from the pins and checked every edge for held ``tvalid``, ``tdata`` and ``tlast``. A
       held MEM_READ or COUNTER_READ completion must let exactly as many commands in as the queue
       rule allows, one more when its last beat enters the port register and one more at the
       handover. COMPLETIONS and COMMANDS reads aimed at middle beats, last beats and the cycle
       after, on frames of two and five beats, must count exactly the transfers before the AR
       cycle. CPL_STALLED and CMD_BUSY must hold where the register rules decide them. Commands
       with long gaps between beats must be taken whole, and 188 commands behind a stalling port
       must return every status from OK to ECC_ERROR in command order with commit points that
       never fall
   * - ``test_top_spec_order::test_spec_order[...]``
     - small
     - Ordering rules where requests meet. With no key in flight, route commands that complete
       EXISTS or NOT_FOUND in the trie, host and long-prefix tables, SYNC and MEM_READ must report
       exactly the keys accepted so far as their commit point, and refused commands and long-prefix
       commands with no entry in use, which read nothing, 0. Under full key rate each such commit
       point must be the key number of a bubble, no lower than the keys of L cycles before the last
       beat, and low enough that every key below it was past its table reads at the completion.
       PROFILE writes with the AW and W handshakes apart in either order, and one behind a held B
       response, must switch the profile exactly at the keys accepted in the cycle in which the write
       takes effect. A MOVE_LIMIT or BUCKET_BUDGET write while a host insert runs, shown by STATUS
       before and after the write, must leave that insert OK or TABLE_FULL as the old value decides
       and decide the next insert, accepted before the write, by the new value, on routes that the
       specification's cuckoo search places so that the value decides, with the slots read back
       against that placement. Pairs of keys meeting uncorrectable trie level, route result,
       long-prefix, ACL root, rule lane, next-hop, host slot, trie root and next-hop counter words
       must, where both errors reach the log in one cycle, log the one of the first memory in the
       log's order, count both and set the overflow flag
   * - ``test_top_spec_wrap::test_spec_wrap[...]``
     - small
     - Key numbers across the wrap at 2^32. The intake's key number register
       (``u_key_intake.slot_s1``, the one internal signal that Python reaches) is loaded while the
       block is idle, so that the next key is numbered 600 or 200 below 2^32, and the load stands
       for that many keys since reset. A SYNC right after it must report the loaded number. Under
       keys in every clock, route, next-hop, ECMP, ACL and counter commands, commands that change
       nothing and refused ones run before, across and after the wrap, and commit points within L
       keys below 2^32 and above 0 must occur. Every result must match the model, and every key must
       see the next-hop versions whose commit points are at or below its number in modular order,
       with keys on both sides of each point near the wrap. Every commit point must be a bubble's
       number no lower than the keys of L cycles before the last beat, each completion must come
       after the keys below its point have passed their table reads, and COUNTER_READ and MEM_READ
       of counters must count exactly the results between their points. Keys stopped at the numbers
       2^32 - 1, 0 and 1 must give exactly those commit points to the commands sent after 2 L quiet
       cycles, and 0 to a refused one
   * - ``test_top_spec_protocol::test_spec_protocol[...]``
     - small
     - The tests that the update protocol note draws from its rules. ``delete_then_nh_write``
       deletes routes whose delete commits at the root (a /4, and a /20 and an IPv6 /40 that
       empty their path), at level 2 and at level 4, each followed by NH_WRITE of the deleted
       route's own next hop with no other command queued. The write is queued with the delete,
       sent 0 to 8 clocks after its last beat, or sent near the delete's measured service time,
       in 48 rounds under keys in every clock and under bursts of 4 to 40 keys with gaps of 1 to
       24 clocks. Every key must match the model at both commit points, the write's commit point
       must never fall below the delete's, and at least a quarter of the writes must commit at the
       delete's own commit point. ``bubble_wrap_delete`` lets more than 2\ :sup:`16` bubbles pass
       with no command four times (65,537 clocks with no key, sparse key bursts, the scrubber at
       ``SCRUB_INTERVAL`` 0, and over 2\ :sup:`17` clocks with no key), counted by the testbench as
       clocks without an accepted key, since BUBBLES counts only key slots taken and must not move.
       After each span an IPv4 /20 and /26 and an IPv6 /60 are deleted under keys in every clock,
       and every ALLOC_FREE read at least 128 clocks after a completion's ``tvalid`` must equal
       its value before that route was added, with BUBBLES still. The routes are added again and
       must take the same words. Then 64 deletes and adds of the /60 under keys in every clock,
       about one per 50 bubbles, span 3,200 bubbles around a multiple of 2\ :sup:`16` counted from
       the release of reset, which also covers a count that includes the clocks of init.
       ``aborted_insert_reclaim`` exhausts level 2 and the route results (ALLOC_FREE 0 for both),
       and in 8 rounds deletes a root prefix whose two-word result block returns through the
       reclaim queue and leaves one free word, followed at once or after 0 to 120 clocks by an
       insert that needs a result word and a level 2 word. That insert must complete
       OUT_OF_MEMORY with the word back, and the next insert, which needs only that word, must
       complete OK. ALLOC_FREE of the route results is read on the pins throughout, and at least
       one round must show the word taken and given back by the aborted insert (8 of 8 in our
       run). The queue is empty at that abort, as the update protocol note explains under its
       rule 8 test. ``ecc_abort_reclaim`` plants an uncorrectable word in a level 2 node and, in
       18 rounds, deletes one of five root prefixes of another VRF, followed at once or 0 to 12
       clocks later by an IPv4 /12, /18 or /24 insert whose new path sits beside that node,
       with no keys, key bursts or keys in every clock. The insert must complete ECC_ERROR, the
       result memory's ALLOC_FREE read on the pins must end one word above its value before the
       delete, and the settled ALLOC_FREE must be unchanged once the prefix is added back. In at
       least one round the delete's block must come back while the insert still holds its word
       (18 of 18 in our run). Keys through the planted node must get LOOKUP_ERROR, and after the
       repair the three inserts must complete OK
   * - ``test_top_scrub_rules::test_scrub_rules[...]``
     - small
     - Scrubber rules at the top. A single-bit error in one word of every memory and double-bit
       errors in seven more must be logged by the scrubber in walk order in one pass, which must end
       with a wrap to address 0 of id 0 and SCRUB_PASSES 1. Corrected words must read back clean
       except in the long-prefix compare array, and uncorrectable words must be left as they were
       except counter words, which take the poisoned codeword. Double-bit errors found by the
       scrubber alone must set IRQ_STATUS bit 1 only and still give LOOKUP_ERROR to keys. Words must
       be done SCRUB_INTERVAL cycles apart, and a raise, a cut, the value 0 and a raise after the old
       interval ran out must act as the specification counts them. Byte strobes must write only
       their bytes of the scrub registers. With one idle intake cycle in eight no key may wait, and
       with keys in every cycle each SCRUB_TIMER write must request, defer or withdraw the forced
       bubble as specified, with bubbles T + 2 cycles apart at least and each one counted in
       BUBBLES. A command must perform the waiting scrub access and take at most 64 clocks more.
       MEM_WRITE, MEM_INJECT and a refused MEM_READ sent at swept times across the scrub of next-hop
       words with a single-bit error must never lose the command's data, never undo the inject and,
       for the command that posts nothing, never cost the write-back, with the order of events read
       from the error log. A reset in mid-walk must return the scrub registers and error counters to
       their reset values and start the walk again at address 0 of id 0. With no keys offered, every
       word after the first two of each memory must take exactly the larger of SCRUB_INTERVAL and
       the memory's read time (6, 5 or 4 cycles) at SCRUB_INTERVAL 0, 1, 4, 5 and 10 over a whole
       pass and its wrap and at 64 over ids 0 and 1, and the first two words must take from 2 cycles
       less to 16 more. With keys in every cycle and SCRUB_TIMER 16, ten words of every memory must
       each take the cycles that the interface specification (Pass time) gives, and a counter word at
       most 80
   * - ``test_top_spec_routes::test_spec_routes[...]``
     - small
     - Update rules of the host and long-prefix tables and the counter rules, against the
       specification's cuckoo search and against counts taken from the key results. Host routes
       added under traffic until six are refused must complete OK or TABLE_FULL exactly as the
       search gives it at the reset MOVE_LIMIT and BUCKET_BUDGET, with CUCKOO_MOVES and HOST_ROUTES
       following, every slot of both ways read back as the search placed it, one key per held route
       on its own next hop and one per refused route on the default route. Modifies of routes in
       way 1, deletes across the full table and adds of the refused routes must do the same. With
       one uncorrectable slot among the eight that a host command reads, adds of held and new
       routes, deletes of held and missing routes and modifies must complete ECC_ERROR, write
       nothing and log one command access each, also where the match or the free slot comes first
       in read order. Slots planted in a route's buckets with the other family, another VRF or
       ``valid`` clear must be missed by keys and by ROUTE_DEL and ROUTE_MOD, and ROUTE_ADD must
       take the slot with ``valid`` clear. A full long-prefix table holding /65, /127 and lengths
       between nested on one address must answer EXISTS ahead of TABLE_FULL, change neither copy
       of any entry on a refusal, modify in place and refill deleted entries lowest first, with
       keys that flip each of the low 72 address bits. An uncorrectable golden word must not stop a
       command whose route sits in a lower entry, and must make every other command complete
       ECC_ERROR with both copies unchanged. Counter reads with and without clear, back to back
       under a hit in every clock, across ROUTE_MOD of trie, host and long-prefix routes, a host
       delete and add, ECMP member rewrites and ACL_SWITCH, must each return exactly the keys
       counted from the previous clear or MEM_WRITE, with packets and bytes wrapping on their own
       and rules counted for DENY, BYPASS and NO_ROUTE results. Redirected keys must count on the
       target's next hop and not on their route's, keys that end in LOOKUP_ERROR on no rule and no
       next hop, and an uncounted rule or a counted default action on no rule
   * - ``test_top_spec_keys::test_spec_keys[...]``
     - small
     - Key, reset and ACL rules of the specification at their boundaries, each result compared
       field by field with an outcome written out from the rule, and with the model. Every ACL key
       field of both families at walking-one values (13 bits of each IPv6 address), in tables of
       eight exact rules, must hit the rule of its one set bit, and the next-hop and rule byte
       counters must add up pkt_len values of every bit. ``rst_n`` dropped between clock edges in
       traffic, each time in a cycle with ``s_key_axis_tready`` high, must take every ready and
       valid output and ``irq`` low in the same time step, and a
       PROFILE write presented in the first cycle after release must be accepted within four
       cycles and used by key 0. During init INIT_PROGRESS must never run ahead of the cycles since
       release and must end at 2,048, and a STATUS read aimed at the first cycle with either
       ``tready`` high must find INIT_DONE set. Leaves must select only their slots at both halves
       of lanes 0 and 7 and in the last rows, with catch-all rules in the other slots, and a row
       written with the other family must be read in the key's format. Trees must walk three
       cuts at once, chains down to a leaf in level 9, width-0 cuts, kind-3 and level-9 internal
       nodes, and a DSCP cut above the field's width. Port ranges, prefix lengths 1, 31, 127 and
       above the address width, and masked compares must match at their edges, and ACL_RULE
       must refuse lengths above the width. ACL_NODE and ACL_ROOT words at both sides of every
       format check (cut ends of each field, cut widths 8 and 9, child blocks ending at and past
       the next bank, level-9 internal nodes, kind 3, leaf rows and masks, a root's family) must
       complete OK or BAD_COMMAND as specified, and a refused word must leave the live tree as it
       was. Deny with redirect, route path and root errors, bypass and a counting default action
       must take the first merge row that holds. ACL_SWITCH of tables 0, 31, 32 and 63 under full
       key rate must split the keys exactly at each commit point, and ACL_VERSION_LO and
       ACL_VERSION_HI must follow
   * - ``test_top_spec_acl::test_spec_acl[...]``
     - small
     - Init and ACL rules that the other cases leave open. MEM_READ of all 12,064 words right
       after init must return the all-zero codeword, with no error counted or logged. ACL_SWITCH
       under full key rate, with ACL_VERSION_LO or ACL_VERSION_HI read on the pins every few
       cycles, must change the register exactly at stage 1 of the bubble before key number commit
       point, and reads must land on that cycle and on the one before. ACL_ROOT rewrites of the
       active version of an IPv4 and an IPv6 table, among an old tree, a new tree and a root with
       valid clear, must split the keys exactly at each commit point. Node, root and IPv6 rule
       words with their reserved bits set must complete OK and read back as sent. Uncorrectable
       lane words that no key reads (other lanes of a leaf's row, a leaf without slots, the row
       behind an empty node, a root with valid clear, a profile without the ACL, lanes that IPv6
       mask bits 14:8 would name) must raise no error event, while control keys reading one broken lane must each add one to
       ECC_UNCORRECTABLE in one log entry. ACL_RULE of rows 128 to 2,047 must complete
       BAD_COMMAND and leave the aliased rows and their keys unchanged
   * - ``test_top_spec_reserved::test_spec_reserved[...]``
     - small
     - Keys through ACL words stored with their reserved bits set. An IPv4 rule set of 160 rules
       and an IPv6 set of 64 are each built twice by the tree builder, once as built and once with
       every reserved bit of the root, node and IPv6 rule words set (also the bits above the kind
       of empty nodes, the field and offset of cuts of width 0, and IPv6 leaf mask bits 15:8 up to
       eight slots). The dirty words go by ACL
       commands with every reserved payload bit set, and about a third of them by MEM_WRITE with
       ones above the memory's width. Keys on both sides of every rule edge and of every cut
       boundary on their walks, reaching every node word, must get the model's result through
       both trees, and MEM_READ with its reserved payload bits set must return every dirty word
       as sent. Dirty roots in version 1 and ACL_SWITCH with reserved payload bits must move the
       keys and ACL_VERSION_LO as the model says. Under full key rate, the words that one rule's
       keys read in each family are rewritten one reserved bit at a time (root node, walk nodes,
       IPv6 mask bits 15:8 and bits 511:452 of the IPv6 rule), then every word of both trees three
       times with random reserved bits, and every key must match the model at every commit point.
       ACL_NODE, ACL_RULE and ACL_ROOT words with all reserved bits set must complete OK at the
       accepting side of each format check (a child block ending at the bank depth, the last row,
       eight mask bits, 128-bit lengths) and BAD_COMMAND at the refusing side. A refused word must
       leave the live word and the keys unchanged, and a valid IPv6 root leaf with mask bits 15:8,
       which ACL_ROOT refuses, must be used through MEM_WRITE with those bits ignored, beside
       uncorrectable words in the lanes they would name
   * - ``test_top_spec_commands::test_spec_commands[...]``
     - small
     - Command formats, refusals and commit points under full key rate. Malformed frames of every
       kind (a late or early ``tlast``, beats fields of 0, 3 and 15, unknown opcodes, a cut MEM_WRITE
       and a long ACL_RULE) whose discarded beats hold well-formed NH_WRITE and SYNC headers must
       each give one BAD_COMMAND, leave the next hops unchanged and let the next beat start a
       command. Every opcode with header bits 15:12 and all reserved payload bits set must act as
       its clean form. Both sides of every refusal boundary (prefix lengths, route results, next-hop,
       group, member, node, row and counter indexes, ``slot_base + slot_count``, ACL levels, memory
       ids and MEM_INJECT bit indexes of 32-, 128- and 512-bit words) must be taken or refused as the
       command checks say, with commit point 0 for a refusal and no write folded onto another word
       by a high index or address bit. IPv6 routes in every table must be refused at the same
       bounds, a refused insert must leave nothing behind, route commands that miss a present route
       by one VRF, family, length or last prefix bit must complete NOT_FOUND or EXISTS as the prefix
       rules decide, and HOST_ROUTES and LONG_PREFIX_ROUTES must move only with the commands that
       completed OK. For each writing opcode on one IPv4 and one IPv6 address, the keys just below
       and at every commit point must exist and get different results, one command at a time, under
       completion backpressure and all queued at once. Commands that meet on one next-hop, member,
       group or root word must take effect in command order. Back-to-back ROUTE_MOD of routes that
       share a route result word, around an insert and a delete in their node and after a MEM_WRITE
       of that word, must lose no change on an IPv4 and an IPv6 node. With the trie out of memory
       for /12, /1 and /20 routes and the long-prefix table full, ROUTE_MOD of every kind of route
       and ROUTE_DEL, also in dense nodes, must complete OK, refused inserts must leave the tables
       unchanged for keys aimed at them, and a freed long-prefix entry must take exactly one more
       route
   * - ``test_top_spec_commands::test_spec_commands_group_bounds_full``
     - full
     - The group bounds that only the full-size build separates. ECMP_GROUP with a
       ``slot_count`` of 4,096 must be taken and 4,097 refused with its slots inside the member
       slots, a slot range ending at slot 65,536 taken and one beyond it or wrapping at 16 bits
       refused, and group 4,096 refused as a group index and as a route result. Keys through two
       groups of 4,096 slots must find every refused rewrite left the group as it was, and keys
       through the first must reach at least 48 of its 64 next hops. The last next hop, member
       slot, next-hop counter, rule counter, ACL node, rule row and route result word must be taken
   * - ``test_top_stress::test_top_stress[mixed]``
     - small
     - Everything at once, in one run of 1,600 generated steps from one seed. Keys of both
       families arrive at full rate and in bursts, under random result backpressure and holds of
       up to 900 clocks. Commands of every kind run in random order with 1 to 12 outstanding and
       random completion holds: adds, deletes and modifies of /0, trie, host /32 and /128 and
       long-prefix /65 to /127 routes (20 host routes crowded into two bucket pairs, and a stream
       that ends with all of them and 17 long-prefix adds, so both tables complete TABLE_FULL on
       every seed), NH_WRITE, ECMP_GROUP,
       ECMP_MEMBER, MEM_WRITE, MEM_READ, SYNC, COUNTER_READ with and without clear, ACL tables
       rebuilt into their inactive version and switched, and 18 kinds of refused command.
       Meanwhile PROFILE, MOVE_LIMIT, BUCKET_BUDGET and the scrub registers are written, KEYS,
       RESULTS, COMMANDS and COMPLETIONS are read against the ports, IRQ_STATUS is read and
       cleared, and the error log is popped, while MEM_INJECT plants single-bit errors in next-hop,
       group, member, host slot, long-prefix, trie root, node and result, ACL root, node and lane
       and counter words in use with the scrubber on. Every result and completion must match the
       model by commit point. Every log entry must name a planted word with the syndrome of its bit,
       ECC_UNCORRECTABLE must stay 0, and IRQ_STATUS bits 0 and 3 must follow ECC_CORRECTED and the
       BAD_COMMAND completions. Reads with clear of every next-hop and rule counter must give the
       model's packets and bytes. Two scrub passes with nothing else running must log each
       remaining error once, after which every planted word must read back clean. A stream that
       completes no command for 40,000 clocks fails. Every planted word must also have been logged
       at least once, but this is checked only when the corrected log never overflowed, which no
       run so far achieved, so it is logged and waived. ``UARU_STRESS_SEED`` and
       ``UARU_STRESS_STEPS`` run other seeds and lengths
   * - ``test_top_stress::test_top_stress[counter_read_hang]``, ``[inject_beside_repair]`` and
       ``[host_insert_hang]``
     - small
     - The same run on seeds 9101 and 17, and on seed 102 with 3,000 steps and no errors planted
       in the long-prefix compare array. These seeds once left a COUNTER_READ and a host
       ROUTE_ADD in execution for good and put a long-prefix repair's write inside a MEM_INJECT
       (CR-18 and CR-19), and each must now pass every check of ``[mixed]``
   * - ``test_top_inject_repair::test_top_inject_repair[inject_beside_repair]``
     - small
     - Four IPv6 /80 routes with the scrubber off, in 8 rounds of 1,200 keys at full rate, each
       followed by one MEM_INJECT of a route's compare entry and four of next-hop words that no
       route uses. Every completion must be OK and every result must match the model. The compare
       entry must be logged by a key lookup and read back clean, and each next-hop word must read
       back with exactly its one flipped bit, corrected
   * - ``test_top_inject_repair::test_top_inject_repair[queued_injects_same_entry]`` and
       ``[queued_injects_other_entry]``
     - small
     - IPv6 trie routes of VRF 0 and no long-prefix route, IPv6 keys in every cycle. In each
       round a single-bit MEM_INJECT of compare entry i is followed 0 to 11 cycles later by a
       second one of entry j, j equal to i with another bit or another entry, so that the repair
       that keys start for entry i meets the second inject. Both injects must complete OK, every
       result must match the model, ECC_UNCORRECTABLE must rise by the number of LOOKUP_ERROR
       results, the log must name only entries i and j, and raw MEM_READ of both entries in the
       compare array and the golden copy must show the zero codeword after the traffic. The
       checker ``a_inject_no_write_between`` stops the run if any write lands between an
       inject's read and its write
   * - ``test_top_maint_spacing::test_top_maint_spacing[counter_read_beside_repair]``
     - small
     - The /0 routes of both families to next hop 2, IPv4 keys offered in about 3 cycles of 10
       and the scrubber off. In 192 rounds a MEM_INJECT plants a single-bit error in a random
       compare entry, one IPv6 key meets it 20 cycles later and starts its repair, and a
       COUNTER_READ of next-hop or rule counter 2, with and without clear, has its beat accepted
       4 to 11 cycles after that key, every spacing on both memories with and without clear 6
       times. Every command must complete OK within the specification's bound (3,016 clocks in a
       round, two repair accesses included), every counter word and result must match the model,
       each entry must read back clean with its golden data, and ECC_CORRECTED must rise once
       per IPv6 key. A command with no completion after twice its bound fails the test with the
       STATUS read then
   * - ``test_top_maint_spacing::test_top_maint_spacing[mem_read_beside_counter_scrub]``
     - small
     - No keys, SCRUB_INTERVAL 0 and the scrubber on, after MEM_WRITE of two random words in
       each of ids 0 to 41. In two passes, while SCRUB_POSITION is in ids 42 and 43, MEM_READ of
       planted or random words of ids 0 to 41 one after another (about 250 per pass). Each must
       complete OK within 3,064 clocks with the codeword the model holds and a zero syndrome, and
       a command with no completion after twice that fails the test
   * - ``test_top_spec_full::test_spec_full[full_exact_tables_full]``
     - full
     - The exact-match tables full, under IPv6 traffic. The 128-entry long-prefix table is filled
       with /65 to /127 routes, and four more inserts must complete TABLE_FULL, an add of a held
       route EXISTS and a modify OK, with LONG_PREFIX_ROUTES at 128 and both copies of every entry
       as the model placed them. After two deletes exactly two of the refused routes must be
       taken. Ten IPv6 /128 routes whose address bits are chosen by elimination over GF(2) so
       that CRC-32 and CRC-32C both agree share one bucket pair. Eight must be taken and the
       other two refused with TABLE_FULL at the reset MOVE_LIMIT and BUCKET_BUDGET, because the
       search finds only the same two buckets again. A delete must let exactly one of them in.
       A second pair whose way-0 routes have room in their own way-1 buckets must refuse an
       insert at BUCKET_BUDGET 2 and take it with one move at 64. Every status, HOST_ROUTES,
       CUCKOO_MOVES and the slots of the buckets involved must follow the cuckoo search
   * - ``test_top_spec_full::test_spec_full[full_trie_out_of_memory]``
     - full
     - Trie level 11, the smallest bank (4,096 words), filled by IPv6 /64 routes, 33 under each
       level-10 node so that every parent holds a child block of 64 words, until ROUTE_ADD
       completes OUT_OF_MEMORY. That came after 2,045 routes under 62 parents with ALLOC_FREE of
       level 11 at 33. The refused route must be refused again with ALLOC_FREE unchanged while
       keys aimed at it and its neighbours see the table unchanged, the 33 routes of one parent
       must delete OK at exhaustion, and the refused route and eight of the deleted ones must
       then be taken
   * - ``test_top_spec_full::test_spec_full_result_memory``
     - full
     - The route result memory filled by IPv6 routes, each alone in its node, until ROUTE_ADD
       completes OUT_OF_MEMORY, then the refusal, delete and re-add checks of the level-11 case.
       Marked ``long`` and left out of ``make test``, and not yet run to the end (see Not yet
       covered)
   * - ``test_top_spec_full::test_spec_full[full_acl4_near_capacity]`` and
       ``[full_acl6_near_capacity]``
     - full
     - An ACL near the rule counter depth. The tree builder places 16,384 IPv4 rules (rule ids 0
       to 16,383) or 12,288 IPv6 rules in version 1 of a table whose version 0 holds 200 rules.
       With the small tables, 1,042 of the 2,048 rule rows and 4,088 of the 4,096 level-3 words
       are then in use for IPv4, and 1,600 rows for IPv6. Every word
       is written with ACL_RULE, ACL_NODE and ACL_ROOT. ACL_SWITCH then runs under keys of both
       families, the other family through a table of its own (8 IPv6 or 300 IPv4 rules). More
       than 100 keys on each side of the commit point must get different outcomes from the two
       versions, every result must match the model's linear search, and rule counters read with
       COUNTER_READ must match, one of them a rule id in the top sixteenth of the table

The four ``test_spec_full`` cases were each run alone with ``-n 1`` on an up-to-date full-size
build, beside two layouts, and took 70 s (``[full_exact_tables_full]``), 141 s
(``[full_trie_out_of_memory]``), 121 s (``[full_acl4_near_capacity]``) and 105 s
(``[full_acl6_near_capacity]``) of wall time, about 25 s of it init in each. They run in
``make test`` with the other full-size tests.

The units added after the IPv4 trie path also have their own testbenches against Python models
written from the specification: ``dv/unit/hostlp`` (host and long-prefix lookup, repair, and a
repair that meets a route command between its golden and array writes), ``dv/unit/cuckoo`` (the
host and long-prefix update engines against a cuckoo model, fill to failure, move limit, bucket
budget, abort between moves), ``dv/unit/aclwalk`` (walker, version switch and ACL command checks),
``dv/unit/aclleaf`` (rule compares, ties, every slot mask, lane errors), ``dv/unit/stats`` (same
index every cycle, reads, clears, flips, poisoned words) and ``dv/unit/scrub`` (walk, rate, drop
rule, timer, inject positions).

The review cases are:

- ``dr01_large_copy``: inserts and deletes beside 29 prefixes of one level-4 node, so 8-word result
  blocks are copied, at full key rate with keys aimed at the node. At least 7 keys must be accepted in
  every 8 clocks while the commands run.
- ``dr01_child_block_copy``: a level-3 node with a child in every even chunk, so its child block in
  the level-4 bank holds 32 words. Thirteen route commands run at full key rate, eight one at a time
  and five back to back, with keys aimed at every route below the node. The ten that add or remove a
  child copy that block at 32 to 34 words, and the other three change a child's own prefixes only.
  The case takes each copy's size from the model's table and fails if one is below 32 words. Every
  command must complete within 3,000 clocks, and at least 7 keys must be accepted in every 8 clocks.
- ``dr02_add_then_nh_write``: a ROUTE_ADD followed at once by an NH_WRITE of the next hop that the
  covering route uses.
- ``dr03_cpl_backpressure``: with the completion port held, ``STATUS.CPL_STALLED`` must read 1 and
  commands must be held off, none lost after release. Then route changes under long completion holds.
- ``dr04_latency_after_stall``: phases of result stalls from 1 to 500 cycles and free running, with
  exact L held for keys after every stall.
- ``dr08_update_time``: clocks per route command, one at a time at full key rate, per command kind,
  against the 1,600-clock average.
- ``dr08_bubble_rate``: a key offered in every clock while route commands of every trie depth run
  one at a time. Every 8 consecutive clocks of a command's execution must hold a bubble. The
  execution is taken as the clocks from 16 after the command's last beat to L + 16 before its
  completion.
- ``dr10_ecc_abort``: a double-bit error planted in a level-4 node. Keys through it get LOOKUP_ERROR,
  an insert that copies it as a sibling completes with ECC_ERROR and changes nothing, the error log
  holds the word, and after a repair with MEM_WRITE the insert succeeds.
- ``dr13_shared_result_word``: two to four ROUTE_MOD back to back on routes of one result word.
- ``dr16_error_log``: a single-bit error in a hot next-hop word under traffic, then a double-bit
  error in another. Both logs must hold one merged entry each, the uncorrectable one at the head, and
  the counters, ``IRQ_STATUS``, ``irq``, ERRLOG_POP and ERRLOG_CLEAR are checked.
- ``malformed_under_traffic``: every malformed and refused command kind, each followed by a good
  command that must complete normally, and ``IRQ_STATUS`` bit 3.
- ``sync_ordering``: SYNC after zero to four writes, whose commit point must cover every earlier
  command.
- ``profile_fields``: PROFILE reset value and the read-back of both ACL enable and table pairs.
- ``prefix_lengths``: one prefix of every trie length (IPv4 /1 to /31, IPv6 /1 to /64), each the
  sibling of the path to the next so that all of them share one node per level, the /0 route of both
  families, and every refused length.

Every test that measures a figure of the requirements prints it and asserts it against the target.
Most tests also assert that their own case was reached (for example, that keys crossed the node being copied,
that the result port stalled, or that a key matched each prefix length), so a case that is silently
missed fails the test.

The four cases of ``test_top_stress`` take about 260 s of simulation together (87 s for
``[mixed]``, 139 s for ``[host_insert_hang]``), more than the three minutes we aim at for one test
file, because the host insert hang shows only after about 350,000 cycles. We also ran the stress
test outside the suite, two runs at a time, with ``UARU_STRESS_SEED`` and ``UARU_STRESS_STEPS``:

- Seeds 17 to 48 with 1,600 steps: 29 passed, seeds 17 and 36 stopped on
  ``a_inject_no_write_between``, and on seed 28 a COUNTER_READ never completed.
- Seed 200 with 6,000 steps: a long-prefix ROUTE_DEL never completed, at about cycle 404,500.
- Seeds 101 to 115 with 3,000 steps and no compare-array errors (a copy of the test with the
  option of ``[host_insert_hang]`` set): 9 passed, and on the other 6 a host ROUTE_ADD, a
  long-prefix ROUTE_DEL, a trie ROUTE_ADD or a MEM_INJECT never completed.

Every failure was one of the three faults of the known issues. No run found a wrong result,
completion, counter value, log entry or register value. In every run the corrected error log
overflowed at least once, because keys meet several planted words in one cycle, so the check that
every planted word was logged was waived in all of them and the words without an entry were only
listed.

Unit and model tests
--------------------

The unit benches build one unit or a few with their bound checkers and check them against a Python
model. A bench marked full is built with the full-size tables. The model tests need no build.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Test
     - Build
     - What it checks
   * - ``dv/unit/alloc/test_alloc.py::test_buddy_alloc[128]`` and ``[256]``
     - unit
     - The bank allocator against a buddy model: initial state, random fill and drain, balanced
       random traffic, frees beside allocations, reserve refills, and deletes at exhaustion within
       the response bound
   * - ``dv/unit/alloc/test_alloc.py::test_reclaim_queue``
     - unit
     - The reclaim queue: release order after the grace period, sequence wrap, and a full queue
   * - ``dv/unit/common/test_ecc_ram.py::test_ecc_ram[flops]`` and ``[macros]``
     - unit
     - The ECC memory wrapper: the perform rule, raw accesses and error reports case by case, random
       traffic with planted errors, and a reset in mid-traffic
   * - ``dv/unit/common/test_fifo_sync.py::test_fifo_sync``
     - unit
     - The FIFO under random pushes and pops, and the reset synchronizer (immediate assertion,
       release after two edges)
   * - ``dv/unit/common/test_secded.py::test_secded``
     - unit
     - SECDED encode and decode, exhaustive at 8 bits and random with single and double errors at
       every table width
   * - ``dv/unit/cuckoo/test_cuckoo.py::test_cuckoo``
     - unit
     - The host and long-prefix update engines against the cuckoo model: fill to the first
       TABLE_FULL, move limit, bucket budget, duplicates, moved routes, an abort between moves,
       search errors, the long-prefix write order, reset in mid-search and mixed tables
   * - ``dv/unit/cuckoo/test_cuckoo.py::test_cuckoo_fill_full``
     - full
     - The host table fill at full size, marked ``long`` and run by ``make hostfill`` only
   * - ``dv/unit/fabric/test_fabric.py::test_fabric[...]``
     - unit
     - Ten cases on the maintenance arbiter (ordering, upstream after downstream, sequence wrap,
       reset in mid-traffic, and the queue-busy output), the init engine and the error logs, pops
       that name a log included
   * - ``dv/unit/front/test_front.py::test_intake_and_output``
     - full
     - The key intake and result output: ready after init, full rate and flow hash, 7 keys in 8
       clocks with maintenance pending, exact L under backpressure, reset in traffic
   * - ``dv/unit/front/test_front.py::test_nexthop``
     - unit
     - The next-hop unit: forwarding and ECMP, writes under traffic, ECC errors, ACL merging and
       pointers beyond their tables
   * - ``dv/unit/host/test_host_if.py::test_host_if[full]`` and ``[small]``
     - full, unit
     - The host interface: CSRs from the first cycle after reset, pulses, counters and ``irq``,
       malformed commands, table and memory commands, commit points, completion backpressure and
       retire waits, random mixes, reset in traffic, index limits, the error log snapshot and
       ERRLOG_POP strobe, and MOVE_LIMIT and BUCKET_BUDGET held through a command (four of the
       fourteen cases at the small size)
   * - ``dv/unit/hostlp/test_hostlp.py::test_hostlp_small``
     - unit
     - Host and long-prefix lookups against the model, maintenance reads and updates, long-prefix
       repair and its wait for a route command's commit, host slot errors and reset in traffic
   * - ``dv/unit/hostlp/test_hostlp.py::test_hostlp_full``
     - full
     - The lookup case at full size
   * - ``dv/unit/scrub/test_scrub.py::test_scrub[...]``
     - unit
     - Nine cases on the scrubber and MEM_INJECT: walk order and wrap, rate and enable, write-back
       of corrected words only, the drop rule, the starvation timer, reset in mid-scrub, inject bit
       positions and checks, and an inject beside a scrub and a reset
   * - ``dv/unit/stats/test_stats.py::test_stats[flops]`` and ``[macros]``
     - unit
     - The counter banks: one index hit every cycle and read and cleared between keys, random traffic
       with every access kind, a poisoned word, a flip followed by an increment at every distance of
       the forwarding window, and reset in traffic
   * - ``dv/unit/trie/test_route_lookup.py::test_route_lookup``
     - full
     - The route lookup against a brute-force longest match, planted errors, reset in traffic, writes
       seen in key order, a host route over a bad result word, and pointers beyond the banks
   * - ``dv/unit/trie/test_trie_level.py::test_trie_level[1]``, ``[3]``, ``[5]`` and ``[10]``
     - unit
     - Two chained trie levels against a reference with random and directed node words
   * - ``dv/unit/update/test_route_engine.py::test_route_engine``
     - unit
     - The trie update engine: the /0 route, random mixes, update rate, cascades and covering inserts,
       OUT_OF_MEMORY, ECC aborts, wide copies, reset in mid-command and deletes at exhaustion
   * - ``dv/unit/aclleaf/test_aclleaf.py::test_acl_leaf``
     - unit
     - The leaf matcher: random rules, port edges, prefix lengths, field masks, every slot mask, ties,
       lane errors and counted rule ids beyond the table
   * - ``dv/unit/aclwalk/test_acl_walk.py::test_acl_walk``
     - unit
     - The ACL walker: random, deep and wide trees, ACL command checks, scrub bubbles, reset in
       traffic and pointers beyond their tables
   * - ``dv/model/tests/test_model.py``
     - none
     - Hand-worked cases of key bits, flow hash, SECDED, longest match, ECMP selection, profiles,
       result fields, command beats, malformed frames, statuses and commit logs
   * - ``dv/model/tests/test_model_units.py``
     - none
     - CRC-32C, host bucket, route sources, ACL priority and ties down to the slot, fields, statuses
       and switch, word layouts, counter reads, MEM_INJECT on tracked words, MEM_READ of the memory
       ids of the later units, and an ECMP rebalance that moves only the changed slots
   * - ``dv/model/tests/test_model_faults.py`` and ``test_model_raw.py``
     - none
     - The model's error rules (host, long-prefix repair windows, ACL walks, a repeated inject of one
       bit refused), the lowest free long-prefix entry, the version that ACL_SWITCH reports, the
       outcome of every raw MEM_WRITE into a managed table, pointers beyond their tables, and ACL
       words with their reserved bits set, which keys ignore and MEM_READ returns as stored
   * - ``dv/model/tests/test_acl_tree.py``
     - none
     - The ACL tree builder against a linear search of its rules, a lost rule copy caught, a rebuild
       beside the live tree, and the commands that load a tree
   * - ``dv/model/tests/test_route_tables.py``
     - none
     - CRC-32C, 65,536 random host routes placed in the full-size table by the model's search, and
       every move of a fill keeping the other routes findable

Cover points
------------

The cover points of this plan are SVA ``cover property`` statements in the bound checker
``dv/coverage/uaru_top_cover.sv``, which watches the five ports of ``uaru_top``. Every top-level
build includes it, and ``make coverage`` reads its hit counts from the coverage data of the whole
suite. ``dv/coverage/cover_points.csv`` lists every cover property with the plan item it belongs to,
and a cover property that is not in the list, not built, or never hit fails the run.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Plan item
     - Cover properties
   * - IPv4 and IPv6 keys, four keys accepted in consecutive clocks
     - ``c_key_ipv4``, ``c_key_ipv6``, ``c_key_back_to_back``
   * - Result statuses FORWARD, NO_ROUTE, DENY, LOOKUP_ERROR and BYPASS, and NO_ROUTE from an ECMP
       group with no members
     - ``c_status_*``
   * - FORWARD from the /0 route, the trie, the long-prefix table, the host table and an ACL redirect,
       and an ACL rule hit
     - ``c_source_*``, ``c_acl_hit``
   * - A trie match ending in each of the 11 levels (lengths 1 to 64)
     - ``c_trie_level_1`` to ``c_trie_level_11``
   * - Result backpressure, and a result stall of 500 cycles
     - ``c_result_stall``, ``c_result_long_stall``
   * - Completion backpressure, and a completion hold of 300 cycles
     - ``c_cpl_hold``, ``c_cpl_long_hold``
   * - Every opcode of the specification, an unknown opcode, a ``beats`` field that does not fit the
       opcode, ``tlast`` early and ``tlast`` late
     - ``c_op_*``, ``c_cmd_wrong_beats``, ``c_cmd_tlast_early``, ``c_cmd_tlast_late``
   * - Completion statuses OK, EXISTS, NOT_FOUND, OUT_OF_MEMORY, TABLE_FULL, BAD_COMMAND and
       ECC_ERROR (no command returns UNSUPPORTED)
     - ``c_cpl_*``
   * - Reset with keys in flight, with commands in flight and during init, and a CSR access in the
       first cycle after reset
     - ``c_reset_*``

The remaining items of the plan cannot be seen at the ports, so the tests that reach them assert
that they did:

- The VRF taken from a profile override: ``test_top_traffic``, ``vrf_walking_ones`` and
  ``results_vrf_family_isolation``. ``profile_fields`` reads the field back only.
- Every refused prefix length and the other malformed payloads (route kind 2 or 3, table index out of
  range, ``slot_count`` above 4,096, unbuilt memory id, address out of range):
  ``prefix_lengths`` and ``malformed_under_traffic``.
- Key ``tready`` independent of every input within a cycle: ``gap_key_ready_independent``.
- A trie bank and the result memory exhausted and every route deleted from a full table:
  ``test_top_exhaust``.
- Single-bit errors corrected on lookup and their log entries: ``gap_single_bit_errors``,
  ``dr16_error_log`` and ``test_top_faults``.
- A delete that empties a node, an insert covering longer prefixes, and the /0 route added, modified
  and deleted: ``test_top_traffic``, ``test_top_exhaust`` and ``dr01_large_copy``.
- Reset during a route command and between the beats of a command, inputs offered during reset,
  and every table kind loaded: ``test_top_reset_load``.
- Reset between two cuckoo moves of a host insert, during an ACL_SWITCH and during a COUNTER_READ
  with clear: ``test_top_reset_mid``.
- A counter flipped by MEM_INJECT and hit within five clocks, a poisoned counter read, cleared and
  counted again: ``test_top_counters``.

Coverage
--------

``make coverage`` runs the whole suite (model, unit and top-level tests) on builds made with
Verilator ``--coverage-line --coverage-user``, in ``build/cov`` beside the normal builds. The
assertions stay on and the tests are the same, so the run is also the test verdict. Every simulation
writes its own data file to ``build/coverage/data`` and is listed there before it starts.
``dv/coverage/report.py`` then checks that every listed file exists, merges them with
``verilator_coverage --write``, checks that its own totals equal the ones ``verilator_coverage``
prints, and writes ``build/coverage/report.txt`` with the figures per unit (folder of ``rtl``) and per
module, the cover points and the exclusions. ``build/coverage/missed.txt`` lists every point never
hit, with its source line.

Verilator counts two kinds of points, and we report both:

- Line points are the statement blocks, that is every ``always`` block and every arm of an ``if``,
  ``else`` and ``case``.
- Branch points are both outcomes of an ``if`` without ``else`` and of every ``?:``.

Both must reach 90 % over the shipped RTL. The shipped RTL is ``rtl`` without ``rtl/sva``.
``dv/coverage/exclusions.csv`` holds every exclusion with its reason, and an exclusion that matches
no point fails the run, so the list cannot go stale. A missing or empty data file, a line of the data
that does not parse, a failed merge and a failed test all fail ``make coverage``.

Running the tests
-----------------

``make test`` runs ``build/venv/bin/python -m pytest -q -n $(JOBS) --dist loadgroup --durations=30
-m "not long" --ignore=dv/gate dv`` with pytest-xdist and the per-test limits given below, one
worker per core by default (``make test JOBS=3`` for fewer). It runs 359 of the 362 tests that
pytest collects in ``dv``: 76 model tests, 18 scoreboard tests, 48 unit tests and 217 top-level
tests, five of which check the review helpers without a build. That is every test except the two
marked ``long`` and the netlist test in ``dv/gate``. No test is marked as an expected failure.
One ``long`` test is ``dv/top/test_top_spec_full.py::test_spec_full_result_memory``, the route
result memory fill at full size (see Not yet covered). The other is
``dv/unit/cuckoo/test_cuckoo.py::test_cuckoo_fill_full``, the host
table fill at full size, which simulates several million clocks and runs outside CI with
``make hostfill``. The netlist test needs a synthesized netlist and runs from ``make gate``. One
file runs alone with ``build/venv/bin/python -m pytest dv/top/test_top_reset.py``, and one review
case with ``-k dr10``. A failing cocotb test fails its pytest item, and the simulator log is kept in
``build/top_small/runs`` or ``build/top_full/runs``.

Tests share their Verilator builds. ``dv/conftest.py`` wraps the build step of the cocotb runner, so
a build folder is locked while it is built and a build whose sources, arguments and tool versions
are unchanged is reused, also by another worker. Tests that share a build folder each run in their
own folder below it (``runs/<test>``). The order of the run is set there too. The longest test and
one small top-level test go first, so both top-level builds start at once, and the unit tests keep
the other workers busy meanwhile, the first test of every unit file ahead of the second. The other
full-size tests follow, then the remaining top-level tests and the model tests.

Run seeds
---------

A run seed moves the stimulus and the initial state of every top-level test. It is a whole number
from 1 to 2,147,483,647, given in ``UARU_SEED``, for example
``UARU_SEED=23 build/venv/bin/python -m pytest -q -n 2 dv/top/test_top_faults.py``.

- ``stimulus_random`` in ``env.py`` builds the generator of ``UaruEnv`` from the test's own seed.
  Without a run seed it is ``random.Random`` of that seed, so the suite draws the stimulus it always
  drew. With one it is seeded with a string of the run seed and the test's seed, so every test draws
  new stimulus and no two tests share a generator. Every random draw of the top-level tests comes
  from this generator, the ACL tree builder's included.
- The run seed is also the Verilator seed (``+verilator+seed+``), except in ``test_top_random_init``,
  whose eight seeds stay. Without a run seed every simulation gets ``+verilator+seed+1``.
- cocotb's own seed, which seeds Python's ``random`` module, is 20,261 without a run seed and the run
  seed with one. No test draws from it.
- A run folder gets the suffix ``_seed_<n>``. Every ``UaruEnv`` logs its seeds at time 0 (for example
  ``seeds: UARU_SEED=23, test seed 5902, Verilator seed 23``), and a failing test names the run seed
  and the Verilator seed in its failure message, so the same ``UARU_SEED`` on the same pytest id
  reruns it.
- The unit benches in ``dv/unit`` keep their own stimulus seeds. ``dv/conftest.py`` gives every
  simulation that names no Verilator seed the run seed, or 1, so a run seed moves only their initial
  state.

A run without ``UARU_SEED`` is unchanged by the run seed. The port traces (``UARU_PORT_TRACE``) of
``test_line_rate_small``, ``test_usecase[uc4_ecmp_rebalance]`` and ``test_faults[faults_inject_single]``
were identical before and after it was added, and two runs of the first two with ``UARU_SEED=7`` gave
identical traces that differ from those without.

Runs on other seeds
~~~~~~~~~~~~~~~~~~~

We ran the small-build top-level tests on other run seeds outside the suite, two workers at a time
(``UARU_SEED=<n> build/venv/bin/python -m pytest -q -n 2 <ids>``). Set A holds 108 tests: the
small-build tests of ``test_top_traffic``, ``test_top_usecases``, ``test_top_acl``,
``test_top_counters``, ``test_top_faults``, ``test_top_unit_faults`` and the twelve
``test_top_spec_*`` files, and eight tests of other files whose ids name traffic, counters or ACL.
Set B holds the other 81, so A and B together are every top-level test except the six on the
full-size build and the scoreboard's own tests.

.. list-table::
   :header-rows: 1

   * - Run seeds
     - Tests
     - Outcome
   * - 11, 23, 37
     - Set A
     - 11 and 37 passed. On 23 ``test_spec_keys[reset_outputs_async]`` failed its own check that
       ``s_key_axis_tready`` was high just before at least one of its three resets, because the
       random result stalls held the key port low at all three. The reset now falls in a cycle with
       ``s_key_axis_tready`` high. The test then passed on 11, 23 and 37 and without a run seed.
   * - 59, 83, 131, 173, 211
     - Set A, after that fix
     - All passed.
   * - 11, 23, 37, 59, 83, 131
     - Set B
     - All passed except ``test_reset_mid_command[reset_mid_cuckoo_move]`` on 59, whose set-up found
       no spare route that needs two moves. The random fill had left its free slot in a way-1 bucket
       that none of the routes in the way-0 buckets can move to. The test now deletes one held route
       in that case, the one whose slot gives a spare route the longest insert. It then passed on 59
       and 11 and, with the same port trace as before the change, without a run seed. 83 and 131
       ran after the fix.

Both failures were set-up slips of the testbench, and no run showed a fault of the RTL. The full-size
tests, the unit benches and the coverage builds were not run on other seeds.

CI time
-------

``.ci/run`` installs the Python packages and runs ``make ci``. CI has 120 minutes, and we aim at
30 minutes on eight cores. A later CI machine may have only two cores, so the figure that counts is
the CPU time of the whole run, with the critical path second.

``make ci`` picks its plan from ``nproc``, which follows ``taskset``:

- On six cores or more, the suite (on all cores but three), the mutants (two copies at a time), the
  proofs and then elab and lint all start at once. The suite starts both top-level builds first.
- On fewer cores, the proofs run first, then lint beside elab, then the suite and then the mutants,
  each on every core. The proofs and the mutant runs have wall-clock limits, so they never share the
  cores with the suite there, and slang never meets the top-level compiles.
- The cocotb runner gives each C++ compile as many jobs as the run has cores, at most four.
- In ``make ci`` the mutant runner skips its runs of each named test without a mutant, because the
  suite runs every one of those tests on the same sources and fails the CI run if one fails.
  ``make mutants`` alone keeps them.

Per-test limit
~~~~~~~~~~~~~~

``make test`` and ``make coverage`` give every test 1,800 s of wall-clock time (``TEST_TIMEOUT``),
and each of the ten tests on the full-size top-level build 3,600 s (``FULL_SIZE_TIMEOUT``, set as a
mark in ``dv/conftest.py``). The limit does not count the test's Verilator build or its wait for
another worker that builds the same folder. ``dv/conftest.py`` stops the timer for the build and
starts it again with the time that was left. A test past its limit fails with
``Failed: Timeout (>1800.0s) from pytest-timeout``, and the other tests go on.

We leave the builds out because their time follows the load of the machine, and a build cannot
loop. In the two-core ``.ci/run`` of commit 4e9b13f (see Two-core run below), the coverage builds
took 12 minutes for the small top level and the ACL walker bench, 17.5 minutes for the full-size top
level, and 37 minutes for the route lookup bench, which would have used up any limit that counts
it. What is left is the simulation and the test's own Python. In the 165-test suite run under
Measured figures, the full-size tests used about 100 s of CPU time each after their build, and a
unit simulation 1 to 22 s, so the limits leave a wide margin for a loaded machine. A test that loops
costs one worker at most 30 minutes, or an hour on the full-size build, instead of the rest of the
120 minutes of CI.

The limit uses the signal method of pytest-timeout. The alarm interrupts a loop in the test's own
Python as well as the wait on a simulator that hangs or whose cocotb test loops, and the runner's
``subprocess.run`` then kills the simulator. We checked both cases with the timer of commit
c4b7775, on two workers under ``--dist loadgroup`` with a throwaway test file and a 20 s limit. Both
failed with the message above, the simulation 20 s after its 44 s build, the simulator got SIGKILL
and no process was left behind. We do not use the thread method, because it ends the whole pytest
worker, and pytest-xdist under ``--dist loadgroup`` then runs the same test again on the
replacement worker. In an earlier check with the thread method, the looping simulator test ran nine
times, until the budget of eight worker restarts ran out. The signal method cannot stop a hang
inside C code of the pytest process that never returns to Python. Our tests wait on their builds
and simulators through ``subprocess``, where the alarm does arrive.

Other limits stay as they were. The mutant runner runs its tests without a per-test limit and
keeps its own limit on each run (``MUTANT_TIMEOUT``, 2,400 s). Each proof keeps the ``timeout``
of its ``.sby`` file. ``make hostfill`` and ``make gate`` run without a per-test limit.

Two-core run
~~~~~~~~~~~~

We first ran ``.ci/run`` on a clean clone of commit 4e9b13f under ``taskset -c 0,1`` while the
machine ran other jobs, at a load average of 6 to 21 over the run. It did not reach the end. The
two-core CI time was measured later, on commit cc058d5 with nothing else on the machine (3,797 s,
see the end of Measured figures).

.. list-table::
   :header-rows: 1

   * - Target
     - Wall s
     - Result
   * - ``make formal``
     - 252
     - passed, all twelve tasks
   * - ``make elab``
     - 92
     - passed, beside lint
   * - ``make lint``
     - 276
     - passed
   * - ``make coverage``
     - stopped at 4,960
     - 24 of 202 tests passed, none failed
   * - ``make mutants``
     - not run
     - not reached

The suite spent its time in the coverage builds, two at a time with two compile jobs each. The small
top level and the ACL walker bench took 12 minutes each, the full-size top level 17.5 minutes, and
the route lookup bench 37 minutes. We stopped the run after 92 minutes of ``make ci``, with most of
the unit builds, the top-level tests and the mutants still to come. An earlier run of the same plan,
whose commit was not recorded, reached 200 of the 202 tests in 70 minutes on a quieter machine, so
the figure follows the load of the machine more than its core count. A run before this one, on
commit 9815c01 at a load average of 13 to 28, took 374 s for the proofs, 135 s for elab and 388 s
for lint, and was cut off after 50 minutes by the end of the shell that had started it.

Every model is compiled with ``OPT_FAST=-O1`` instead of Verilator's default ``-Os``. The C++
compile is most of the CPU time of a test. The simulations spend their time in Python, so ``-O1``
leaves them as fast, while ``-O0`` made the small top-level smoke test five times slower
(``test_smoke_small``, measured with the figures below).

Measured figures
~~~~~~~~~~~~~~~~

The figures below are CPU seconds (user plus system of every process a step started) from runs
on the shared eight-core machine at a load average of 25 to 60. They were taken when the suite had
165 tests, on a commit that was not recorded, and none of them was measured again. At that load a
wall time says little, and the CPU time is also inflated when the machine swaps, so the system
share varies between runs. Each row names what was run.

.. list-table::
   :header-rows: 1

   * - Step
     - CPU s before
     - CPU s now
     - Wall s
     - How measured
   * - Lint, three Verilator runs and two slang runs
     - 124
     - 124
     - 227
     - each command of ``make lint`` under ``/usr/bin/time``, slang at 5.4 and 5.6 GB
   * - Elab
     - 71
     - 71
     - 151
     - ``make elab`` command under ``/usr/bin/time``, 2.3 GB
   * - Proofs, all twelve tasks
     - 368
     - 368
     - 693
     - ``make formal`` with ``FORMAL_JOBS=2``, ``result_path.order`` timed out at its former limit
   * - Result path ``order`` task alone
     - 51
     - 51
     - 78
     - ``sby`` of that task with Bitwuzla
   * - Small top-level build without coverage
     - 519
     - 267
     - 945 and 375
     - ``test_smoke_small`` at ``-Os`` and ``-O1``, 111 s at ``-O0``
   * - Small top-level coverage build
     - 601
     - not run
     - 2,596
     - ``make coverage JOBS=3``, ``-Os``
   * - Full-size top-level coverage build
     - 665
     - not run
     - 2,767
     - ``make coverage JOBS=3``, ``-Os``
   * - ACL leaf coverage build, C++ compile only
     - 334
     - 182
     - 717 and 239
     - ``make`` in a copy of the build at ``-Os`` and ``-O1``, 70 s at ``-O0``
   * - Three mutants (M03, M12, M44)
     - 198
     - 92
     - 124 and 73
     - ``run.py M03 M12 M44 -j 2``, with the three runs without a mutant before and without them now
   * - M40 with its eqy proof
     - 160
     - 160
     - 308
     - ``run.py M40 -j 2`` with its run without a mutant, eqy about 70 s of it
   * - Suite on coverage builds, all 165 tests, and the report
     - 5,652
     - not run
     - 5,340
     - ``make coverage JOBS=3`` at ``-Os``, 4,470 s of it in 29 builds

The full-size tests used about 100 s of CPU time each after their build, and the small top-level
tests 4 to 8 s each. A unit test is mostly its build, and its simulation takes 1 to 22 s. The
largest coverage builds are units, not the top level: the route lookup bench took 876 s, the
full-size long-prefix bench 582 s, the ACL walker 381 s and the ACL leaf 274 s.

That suite run passed (164 tests passed and the long-prefix repair case failed as expected) and
gave 99.5 % line and 97.9 % branch coverage with all 60 cover points hit. Its builds took 4,470 s,
the simulations of the four full-size tests about 380 s, the 57 small top-level tests about 390 s,
the unit simulations about 370 s and the model tests 8 s. The ``-O1`` change was measured on single
builds only, not on a whole suite run. From the rows above we estimate a whole CI run at about
8,100 s of CPU time before and 6,400 s now, which is about an hour on two cores kept busy. On eight
cores the critical path is the route lookup build followed by the full-size top-level build and
its longest simulation, and we estimate it at 15 to 20 minutes. Both were estimates. The runs
below measured them later on larger suites: 18.7 minutes on eight cores (commit 167e607, 264
tests) and 7,445 s of CPU time on two cores (commit cc058d5, 330 tests).

The suite had grown since that run to 211 tests. A clean-clone ``.ci/run`` on eight cores, beside
two synthesis runs and on a commit that was not recorded, ran all of them on the coverage builds,
and all passed. Its ``make coverage`` gave 99.5 % line (1,094 of 1,099 points) and 98.3 % branch
(1,447 of 1,472) coverage with all 60 cover points hit. It took 3,076 s of wall time and 11,108 s of
user CPU time on that loaded machine. The CPU times above were not measured again.

On the RTL and tests of commit 56bf73a, 227 tests, ``make coverage`` ran on a clean clone with three
workers beside two layouts and gate-level simulations, and all 227 tests passed. It gave 99.5 % line
(1,105 of 1,110 points) and 98.4 % branch (1,458 of 1,482) coverage over 134 simulations, with all 60
cover points hit, and took 3,880 s of wall time and 11,297 s of user CPU time. The scrubber is still
the lowest unit at 95.6 % line and 89.5 % branch.

On commit 2b4dd4a, 232 tests, a clean-clone ``.ci/run`` ran ``make coverage`` with five workers
beside three layouts, at a load average up to 30, and all 232 tests passed. It gave 99.6 % line
(1,113 of 1,118 points) and 98.4 % branch (1,460 of 1,484) coverage over 139 simulations, with all 60
cover points hit, in 3,978 s of wall time and 7,833 s of user CPU time. In the same run every
mutant row passed, and the proofs passed except the result-path order proof, which timed out at
its 900 s limit. Run alone on the same RTL it passed with 152 s of CPU time.

On commit 328e5ac, 232 tests, a clean-clone ``.ci/run`` under ``taskset -c 0,1`` ran every target
one after another, while a whole-block synthesis and layouts held the other six cores. All 232
tests passed on the coverage builds with two workers, with the same coverage as on commit 2b4dd4a
(99.6 % line, 98.4 % branch, 60 of 60 cover points) in 4,964 s of wall time and 7,499 s of user CPU
time. The proofs passed in 346 s, elab in 173 s, lint in 424 s and the 37 mutant rows in 1,846 s,
so the whole run took 7,597 s.

On commit d901778, the tests of this note with 254 collected, a clean clone ran ``make test`` with
two workers on two cores, and 253 tests passed and ``test_spec_regs[regs_bad_command_irq_cycle]``
failed as expected (README known issues), in 3,996 s. The ten mutant rows whose tests changed
after commit 328e5ac (M13, M31, M35, M36, M38, M39, M40, M43, M44 and M46) then passed again, eight
killed and M36 and M40 proved equivalent, in 1,224 s. Coverage, lint, elab, the proofs and the
other mutant rows were not run on that commit, whose RTL, checkers, proofs and mutant table are
those of commit 328e5ac.

Commit b162fbf then moved the bad-command pulse of the completion stream to the handover cycle and
added checker assertions for it, so ``test_spec_regs[regs_bad_command_irq_cycle]`` is now a plain
test. The change touches no mutant line and no proof harness. A clean-clone ``.ci/run`` of commit
167e607, which has that RTL and the interrupt and completion rule tests, passed every step on eight
cores in 18.7 minutes: 264 tests, 37 of 37 mutant rows, every proof, 99.6 % line and 98.4 % branch
coverage and 60 of 60 cover points. The scrubber rule tests came after it and ran alone in
``make test`` (6 passed and ``scrub_pass_time`` failed as expected). After the specification took
the measured pass time (CR-16 of the design review), ``scrub_pass_time`` passed as a plain test in
the run of commit cc058d5 below.

On commit cc058d5, 330 tests, a clean-clone ``.ci/run`` under ``taskset -c 0,1`` with an empty HOME
and nothing else on the machine passed every step in 3,797 s of wall time, with 7,445 s of user and
system CPU time and a peak of 13.2 GB. The proofs passed in 116 s, elab in 46 s beside lint in
160 s, the 330 tests on the coverage builds in 2,542 s with two workers, and the 37 mutant rows in
969 s. Coverage was 99.6 % line (1,113 of 1,118 points) and 98.4 % branch (1,459 of 1,482) over 235
simulations, with all 60 cover points hit. These are the figures that the README gives. Since
then nine top-level test files have moved to shared helpers of ``review_support.py`` and the
push-order rule of the reclaim queue checker has changed, and neither change has been through a
recorded run of the suite or of ``reclaim_queue.prove``.

Proofs and mutants
------------------

``make formal`` runs the twelve SymbiYosys tasks of ``FORMAL_TASKS`` in the Makefile. Formal proofs
gives each harness and property, and its section Runs gives the result and time of every task
in one run of ``make formal``, whose commit it does not record. In that run every task passed. The
prove tasks hold unbounded, the bounded task found no failure in 30 cycles, and the cover tasks
reached all their covers. The later runs were made on clean clones:

- On commit cc058d5, in the 2-core ``.ci/run`` alone on the machine, all twelve tasks passed in
  116 s.
- On commit 328e5ac, in the 2-core ``.ci/run`` above, all twelve tasks passed in 346 s.
- On commit 2b4dd4a, in ``.ci/run`` beside three layouts, eleven tasks passed and
  ``result_path.order`` timed out at its 900 s limit. Run alone on the same RTL it passed with 152 s
  of CPU time.
- On commit 56bf73a, ``make formal`` beside layouts and gate-level simulations passed all twelve
  tasks in 577 s.
- With the suite of 211 tests, on a commit that was not recorded, a ``.ci/run`` with no other load
  passed all twelve tasks in 1,027 s. In the ``.ci/run`` before it, beside two synthesis runs, the
  two allocator tasks timed out at their former 300 s limit and passed when run again alone with
  the present 900 s limit.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tasks
     - What they check
   * - ``maint_order.prove``, ``maint_order.cover``
     - The maintenance queue's ordering rule, posting order, no lost access and the progress bound
       (``formal/arbiter``)
   * - ``result_path.order``, ``result_path.latency``, ``result_path.cover``
     - Key order, credits, at most L + 1 keys outstanding and exact L from the key port to the
       result port (``formal/output``)
   * - ``intake_ready.prove``, ``intake_ready.cover``
     - Key ``tready`` independent of every input in the same cycle (``formal/output``)
   * - ``buddy_alloc.prove``, ``buddy_alloc.bmc30``
     - The bank allocator with its delete reserve, unbounded at 64 words and 30 cycles at 16 words
   * - ``reclaim_queue.prove``
     - The reclaim queue at 4 entries
   * - ``counter_forward.prove``, ``counter_forward.cover``
     - Counter values, error flags, response timing and done pulses of one counter bank under every
       access kind, flips included (``formal/stats``)

``make mutants`` applies every row of ``dv/mutants/mutants.csv`` to a copy of the RTL and runs the
test that the row names. The table holds 37 mutants, 18 in control logic and 19 in the datapath,
and every test it names is collected by ``make test``. Thirteen rows have moved to
``dv/mutants/removed.csv`` because they did not build or their line went, the last of them M10, in
whose place M50 was drawn. The table records 35 mutants killed, while M36 and M40 survive and are
proved equivalent by their ``eqy`` runs. On commit 56bf73a all 37 were run again with one copy at a
time: 35 killed and M36 and M40 proved equivalent. The builds of M46, M47 and M49 were killed out of
memory by a layout beside them and counted as build errors, so those three and M50, whose run was
cut off, were run again and killed. In the clean-clone ``.ci/run`` of commits 2b4dd4a, 328e5ac,
167e607 and cc058d5 every row passed again, without the runs of the named tests on the unchanged
RTL, which ``make ci`` leaves to the suite. Mutation testing describes the method and the runs.

Not yet covered
---------------

- The host table at full size is filled only outside CI, by ``make hostfill`` in the unit bench of the
  route engine with an emulated fabric. One run puts 65,536 random routes into the empty table
  through the RTL. The insert time at 50 % and 90 % load is taken over the last 1,024 inserts to
  each point, and the routes before them are placed by the model's own search, because a fill to
  90 % through the RTL would take several hours.
- The clear of a moved entry's old slot after an abort in the moves (DR-17) cannot be reached from the
  ports, so only ``dv/unit/cuckoo`` covers it.
- The route result memory has not been run out at full size. It has 130,945 free words after init
  and a word holds four route results. We estimate that a fill needs about 131,000 inserts, each
  the only route of its trie node, because no insert adds more than one result word in use.
  ``test_spec_full_result_memory`` is that fill (IPv6 routes of lengths 7 to 31 in nodes of levels
  2 to 6, then the refusal, delete and re-add checks of the level-11 case). It is marked ``long``,
  so ``make test`` leaves it out, and it runs alone with
  ``build/venv/bin/python -m pytest -q -m long dv/top/test_top_spec_full.py``. It has not been run
  to the end. Its longer run was stopped after 71 minutes, with 57,344 routes added in 18.3
  million cycles, none refused and no failure. At that rate, about 320 cycles and 75 ms per
  insert beside two layouts, a whole run takes about 2.7 hours. The small build runs the result memory out in
  ``test_top_exhaust`` and ``test_spec_alloc``. Of the trie banks only level 11, the smallest, is
  exhausted at full size.
- At full size the row, node word address and counted rule id of an ACL command are exactly as wide
  as their tables (Pointers beyond a table), so no ACL command one past the limit can be formed and
  the ACL tests near capacity have no refusal case. The small build checks those refusals in
  ``test_spec_commands``. The IPv6 case loads 12,288 rules and not 16,384, which would need every
  slot of all 2,048 rule rows with no rule copied into a second leaf. The builder placed the
  12,288 rules as 12,289 copies in 3,278 leaves.
- The unit benches take the run seed for their initial state only, and the full-size tests have
  not been run on other seeds.
- The proofs run at the small sizes that Formal proofs gives in its section Limits and under
  Allocator and reclaim queue and Counter forwarding.
