# Uaru-LPM

Uaru-LPM is a route and ACL lookup engine for a forwarding ASIC. It takes one IPv4 or IPv6 key per
clock on a 512-bit AXI4-Stream port, finds the longest matching prefix in the key's VRF, runs the
key through a first-match ACL, selects an ECMP member by the flow hash, counts the packet, and
returns one 128-bit result per key in key order a fixed number of clocks later. A control CPU
changes routes, ACL tables and counters with commands while traffic runs, and no key ever sees a
torn table. The RTL is SystemVerilog, written for one clock near 400 MHz on ASAP7.

```
   s_key_axis (512)                                                          m_result_axis (128)
        |                                                                            ^
        v                                                                            |
  +------------+   +----------------------------------+   +---------------+   +-----------+
  | key intake |-->| route lookup                     |-->| merge, next   |-->| result    |
  | profile,   |   | trie roots and levels 2 to 11,   |   | hop, ECMP     |   | FIFO      |
  | CRC-32,    |   | host table, long-prefix table,   |   | group, member |   +-----------+
  | ACL version|   | route results                    |   +---------------+
  | credits    |-->| ACL walker (root, 8 cut levels)  |--> leaf matcher --^   |
  +------------+   +----------------------------------+                   statistics
        ^                 ^  ordered accesses in maintenance bubbles  ^    (rule, next hop)
        | pending  +--------------------------------------------------------------------+
        |          | memory fabric: ordered queue, init engine, SECDED, error log, scrubber |
  +------------+   +--------------------------------------------------------------------+
  | host if    |      ^                ^                   ^               ^
  | commands,  |------+  +----------------------------+  ACL commands  counter reads,
  | completions|-------->| route update engine        |                 MEM_INJECT
  | CSRs, irq  |         | trie copy-on-write, cuckoo  |
  +------------+         | moves, long prefix, buddy   |
   s_cmd_axis, m_cpl_axis,| allocators, reclaim queue   |
   s_csr_axil, irq       +----------------------------+
```

## Features

- One key per clock with no command pending, and at least 7 keys in 8 clocks while commands run.
- Fixed latency L = 56 clocks from key acceptance to result, except while the result port stalls.
- Longest-prefix match over IPv4 and IPv6 in 256 VRFs: a stride-6 tree bitmap for IPv4 /1 to /31
  and IPv6 /1 to /64, the /0 route in the root word, a 2-way 4-slot cuckoo host table for IPv4 /32
  and IPv6 /128, and a 128-entry pipelined compare with a SECDED golden copy for IPv6 /65 to /127.
- First-match ACL: 64 tables with two roots each and an atomic version switch, up to 8 levels of
  multi-field cuts, 8 rule lanes compared in parallel, deny, redirect, QoS class and count.
- Next hops and weighted ECMP groups with a multiply-shift member select on the zlib CRC-32 flow hash.
- Route add, delete and modify in hardware: copy-on-write with one committing write in the trie,
  cuckoo moves that keep every route findable, buddy allocators with a delete reserve refilled from
  the pool, and reclamation after the grace period.
- 64-bit packet and byte counters per ACL rule and per next hop, updated every clock with
  same-index forwarding, and COUNTER_READ with clear-on-read at an exact commit point.
- Exact commit points in completions: keys numbered at or above the commit point see the change.
- SECDED on every table word, lookup-error status on an uncorrectable read, two error logs, a
  background scrubber that uses idle intake cycles, and MEM_INJECT for tests and bring-up.
- Every macro pin driven from a register of its SRAM wrapper, copied per 16 tiles.
- Ingress-class profiles, 64-bit key and result counters, interrupts, and raw memory read and write.

The specification is in `doc/interface.rst` and the design in `doc/architecture.rst`. Software uses
`sw/include/uaru_regs.h`.

## Build and test

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3.11, and for the layout the
OpenROAD flow in `FLOW_HOME` with the ASAP7 platform. The test command, which CI runs through
`.ci/run` after installing cocotb 2.1.0, cocotbext-axi 0.1.28, pytest and pytest-xdist into
`build/venv`, is:

```
make ci        # lint and elab, then coverage (the whole suite), formal and mutants side by side
```

In `make ci` the suite runs once, on the coverage builds with assertions on, and that run gives both
the test verdict and the coverage report. `make test` runs the same suite on the faster builds
without coverage. Both use one pytest worker per core (`JOBS=n` to change it), and the mutants run
`JOBS/2` copies at a time (`MUTANT_JOBS=n`).

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and small builds, with and without the checkers | yes |
| `make elab` | Yosys reads the full-size build and fails on a latch, loop, undriven or multiply driven net | yes |
| `make test` | Model tests, unit tests and top-level cocotb tests, assertions on, random initial state | through `make coverage` |
| `make coverage` | The suite on coverage builds; line and branch coverage of `rtl` per unit and the plan's cover points, in `build/coverage/report.txt` | yes |
| `make mutants` | The one-line faults of `dv/mutants/mutants.csv`, each against its test | yes |
| `make formal` | SymbiYosys proofs of ordering, result path, ready, reclaim queue, allocator and counter forwarding | yes |
| `make model` | Murphi models of the update protocol (needs the `rumur` package) | no |
| `make synth` | Full-size synthesis on ASAP7 with a timing report | no |
| `make pnr` | Unit-by-unit layout of the small build, a gate-level reset check and `make gate` | no |
| `make gate` | One top-level cocotb test on the synthesized small netlist in Icarus | no |

Documents: `doc/interface.rst` (specification), `doc/architecture.rst` (design),
`doc/update_protocol.rst` (update protocol and its models), `doc/verification.rst` (test plan),
`doc/formal.rst`, `doc/mutants.rst`, `doc/synthesis.rst` and `doc/design_review.rst`.

## Measured results

All figures below come from the runs of this release unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Keys per clock, no command pending | 1 | 1.0000 (2,800 keys in 2,800 clocks, every route kind and 300 ACL rules) | `make test` (`test_top_usecases::test_uc1_line_rate`) |
| Keys per clock, commands pending | at least 7 in 8 | 0.8905 over 3,197 clocks, never fewer than 7 in any 8 clocks | `make test` (`test_uc1_line_rate`) |
| Latency L | at most 64, exact | 56 for each of the 11,544 keys whose flight saw no stall, of 20,000 | `make test` (`test_uc1_line_rate`) |
| Route update time, 200 mixed updates of every route kind | average at most 1,600 clocks | 139.4 clocks average, ROUTE_ADD worst 1,616 (small build) | `make test` (`test_usecase[uc2_route_changes]`) |
| Route update time, trie workload at full size | average at most 1,600 clocks | 168.2 clocks average | `make test` (`test_top_traffic::test_route_changes`) |
| Keys per clock with the scrubber on | 1 | 2,999 keys in 2,999 clocks | `make test` (`test_faults[faults_scrub_line_rate]`) |
| Host table fill, small build | 64K routes at full size without TABLE_FULL | first TABLE_FULL at 499 of 512 slots; 65,536 routes at full size in the model of the search only | `make test` (`dv/unit/cuckoo`, `dv/model/tests/test_route_tables.py`) |
| Worst setup slack, full size, before placement | 0 ps or more at 2,500 ps | not measured on this RTL; the last figure, -6,141.1 ps, is from RTL without the registered macro pins and without the host table, long-prefix table, ACL, counters and scrubber | `make synth` |
| Worst setup slack of single units at full size, before placement | 0 ps or more | next hop +950.0 ps, result FIFO +1,578.0 ps, ACL walker +942.3 ps, ACL leaf matcher +1,074.6 ps, long-prefix table +1,042.2 ps (364,011 cells, first wrapper version) | flow `synth` with `UARU_UNIT` |
| Control outputs after reset from X, small `uaru_top` netlist in Icarus | every one known | passed, all 200 cycles | `make pnr` (last step before `make gate`) |
| One top-level test on the small netlist in Icarus | passes | not run to its end (stopped at 1,920 of about 3,530 cycles, before the end of init) | `make gate` |
| Layout of `uaru_scrub`, small build | routed, no DRC, no negative slack | passed, setup +1,042.2 ps and hold +13.1 ps at WC, +1,290.7 ps and +18.9 ps at BC | `make pnr PNR_UNITS=uaru_scrub` |
| Layout of `uaru_result_out`, small build | routed, no DRC, no negative slack | passed, setup +1,116 ps, hold +15 ps at WC (RTL before the registered pins) | `make pnr` |
| Line and branch coverage of `rtl` without `rtl/sva`, whole suite | 90 % each | at least 98.2 % line and 97.2 % branch, the lowest unit being the scrubber at 89.5 % branch (RTL before the registered pins, 74 of the suite's 91 simulations: all 47 top-level and 27 unit; the run was stopped before the rest) | `make coverage` |
| Cover points of the verification plan | every one hit | 59 of 60 in that run, `c_cpl_exists` missed; the smoke test now adds a loaded route again and checks EXISTS, which has not been through a coverage run | `make coverage` |
| CI wall time on 8 cores | about 30 min, and below 120 min on 2 cores | not measured: the one run shared the machine at a load average of 35 to 80 (see known issues) | `.ci/run` |

Timing and layout figures are in `doc/synthesis.rst`, which also says what has not been run.

## Known issues

- The 400 MHz clock has not been shown at full size. The SRAM wrappers now drive every macro pin
  from copied registers and the producers present their addresses a stage early, which removes the
  unbuffered tile nets that failed the last full-size run by 6.1 ns, and every unit synthesized alone
  at full size on the new wrappers meets 2,500 ps before placement (see the table above). The whole
  block has not been through `make synth` on this RTL, and neither have `uaru_route_lookup` and
  `uaru_stats` after the final wrapper change.
- `make pnr` has completed only `uaru_scrub` and `uaru_result_out`, the second on earlier RTL. The
  units that hold memories have not been laid out on the registered-pin wrappers, `uaru_host_if` and
  `uaru_key_intake` need their profile ports packed before a unit build passes the flow's memory
  check. The small `uaru_top` netlist of the current RTL (696,741 cells) passes the reset check from
  X, but the gate-level test (`make gate`) has not run to its end on it: the Icarus simulation
  was stopped after 13 minutes at 1,920 cycles, before the end of init.
- `test_top_hostlp::test_hostlp[test_hostlp_repair]` fails and is marked as an expected failure: its
  own model subclass and the reference model disagree on when a repaired long-prefix entry matches
  again. The repair itself is checked by `test_unit_fault[long_prefix_errors]` and `dv/unit/hostlp`.
- A long-prefix entry that turns uncorrectable between the golden-copy write and the array write of a
  route command is repaired from the new golden word, so its keys can see the change a few bubbles
  before the commit point. The repair handles one entry at a time, and each key reports only the
  lowest broken entry, so the error counters count keys rather than entries.
- An entry planted in the long-prefix array with MEM_WRITE is not in the engine's free-entry bitmap,
  so a later insert may take its index. A leaf row beyond the rule rows, planted with MEM_WRITE,
  aliases a row in range.
- The host-table search near full load can take about 2,800 clocks for one insert, because each
  bucket read costs one bubble. The 64K-route fill at full size has been run in the model only.
- The clear of the last moved entry's old slot after an abort in the moves (DR-17) cannot be reached
  from the ports; only `dv/unit/cuckoo` covers it.
- Proofs run at small sizes: the allocator is proved unbounded at 64 words, and the counter
  forwarding proof is unbounded at 2 counter words with 1-bit counter halves (a larger size timed
  out). The result-path order proof used 261 s of its 480 s limit on a loaded machine, so a slow CI
  machine could time it out.
- Mutant M40 survives and carries the one waiver (see `doc/mutants.rst`). Neither the statistics
  unit test nor `test_top_counters`, which flips counter words and hits or reads them within five
  clocks, shows the dropped error pattern, and the unbounded counter proof passes with it, because
  every access that writes sets its own error pattern. M36 is proved equivalent by eqy.
- Every increment of a poisoned counter logs an uncorrectable error; the log's repeat merge absorbs
  them.
- The CI time has not been measured. In the one run of `.ci/run` on 8 cores the machine was shared
  at a load average of 35 to 80: lint took 6,092 s, elab 2,168 s and mutants 5,838 s, the top-level
  coverage builds took about 90 minutes, and the run was stopped in the unit tests. In that run
  `make formal` failed on a timed-out allocator proof and `make mutants` on runs cut off by the
  15-minute limit of the mutant runner (now 40 minutes in `make mutants`).
