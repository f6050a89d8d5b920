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

The specification is the Uaru-LPM interface specification and the design is the Uaru-LPM
architecture, both in `doc/`. Software uses `sw/include/uaru_regs.h`.

## Build and test

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3.11, and for the layout the
OpenROAD flow in `FLOW_HOME` with the ASAP7 platform. The test command, which CI runs through
`.ci/run` after installing cocotb 2.1.0, cocotbext-axi 0.1.28, pytest, pytest-xdist and
pytest-timeout 2.4.0 into `build/venv`, is:

```
make ci        # coverage (the whole suite), mutants, formal, elab and lint
```

In `make ci` the suite runs once, on the coverage builds with assertions on, and that run gives both
the test verdict and the coverage report. `make test` runs the same suite on the faster builds
without coverage. On six cores or more `make ci` runs its targets side by side, with the suite on
all cores but three and two mutant copies at a time. On fewer cores it runs the proofs first, then
lint beside elab, then the suite and the mutants, each on every core. Every target runs even when
another fails, and the log of each (`build/logs`) ends with its wall time and CPU time. Outside CI,
`make test` and `make coverage` use one pytest worker per core (`JOBS=n` to change it), and the
mutants run `JOBS/2` copies at a time (`MUTANT_JOBS=n`).

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` on the full-size build with and without the checkers and on the small build, and slang on the full-size build with and without the checkers | yes |
| `make elab` | Yosys reads the full-size build and fails on a latch, loop, undriven or multiply driven net | yes |
| `make test` | Model tests, unit tests and top-level cocotb tests, assertions on, random initial state | through `make coverage` |
| `make coverage` | The suite on coverage builds; line and branch coverage of `rtl` per unit and the plan's cover points, in `build/coverage/report.txt` | yes |
| `make mutants` | The one-line faults of `dv/mutants/mutants.csv`, each against its test | yes |
| `make formal` | SymbiYosys proofs of ordering, result path, ready, reclaim queue, allocator and counter forwarding | yes |
| `make hostfill` | Host table fill at full size in the route engine's testbench: insert time at 50 % and 90 % load, and 65,536 routes into the empty table | no |
| `make model` | Murphi models of the update protocol (needs the `rumur` package) | no |
| `make synth` | Full-size synthesis on ASAP7 with a timing report | no |
| `make pnr` | Unit-by-unit layout of the small build, a gate-level reset check and `make gate` | no |
| `make gate` | One top-level cocotb test on the synthesized small netlist in Icarus | no |

The documents in `doc/` are the Uaru-LPM interface specification, the Uaru-LPM architecture, the
Update visibility protocol, the Verification plan, Formal proofs, Mutation testing, Synthesis and
timing, and the Design review.

## Measured results

Each row names the make target that measured it and the commit of a run outside CI. After commit
ffb0c03 the RTL changed in the maintenance arbiter (commit 7ea4c33) and by one comment in
`uaru_mem_inject`. The host table fill runs in the route engine's own testbench, which holds no
arbiter, so its figures of commit 4e70085 read the current logic, and so do the layouts of every
unit but the arbiter.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Keys per clock, no command pending | 1 | 1.0000 (2,800 keys in 2,800 clocks, every route kind and 300 ACL rules) | `make test` (`test_top_usecases::test_uc1_line_rate`) |
| Keys per clock, commands pending | at least 7 in 8 | 0.8905 over 3,197 clocks, never fewer than 7 in any 8 clocks | `make test` (`test_uc1_line_rate`) |
| Latency L | at most 64, exact | 56 for each of the 11,544 keys whose flight saw no stall, of 20,000 | `make test` (`test_uc1_line_rate`) |
| Route update time, 200 mixed updates of every route kind | average at most 1,600 clocks | 139.4 clocks average, ROUTE_ADD worst 1,616 (small build) | `make test` (`test_usecase[uc2_route_changes]`) |
| Route update time, trie workload at full size | average at most 1,600 clocks | 168.2 clocks average | `make test` (`test_top_traffic::test_route_changes`) |
| Keys per clock with the scrubber on | 1 | 2,999 keys in 2,999 clocks | `make test` (`test_faults[faults_scrub_line_rate]`) |
| Scrubber pass with no keys offered, full size | none given | 6, 5 or 4 cycles per word by memory, about 4.22 million cycles (10.5 ms at 400 MHz) for the 746,368 words | `make test` (`test_scrub_rules[scrub_pass_time]`) |
| Host table fill at full size, 65,536 random IPv4 /32 and IPv6 /128 routes into the empty table | 64K routes without TABLE_FULL | all 65,536 completed OK (load 66.7 %), 489 cuckoo moves, 98.0 clocks per insert on average, worst 263 (commit 4e70085) | `make hostfill` (`test_fill_64k`) |
| Host insert time at 50 % and 90 % load, full size, last 1,024 inserts | use case 2 averages at most 1,600 clocks per update | 99.5 clocks average (worst 167) at 50 %, 336.7 clocks average (worst 2,407) at 90 %, no TABLE_FULL | `make hostfill` (`test_near_full`) |
| Tables at capacity, full size | the specification's limits | 128 long-prefix routes, then TABLE_FULL; trie level 11 out of memory after 2,045 IPv6 /64 routes; 16,384 IPv4 or 12,288 IPv6 ACL rules switched in under traffic, every result equal to the model | `make test` (`test_top_spec_full`) |
| Worst setup slack, full size, before placement | 0 ps or more at 2,500 ps | +566.4 ps at WC (the CSR result counter); every other unit +760.0 ps or more, every memory's macro inputs +1,230.3 ps or more, every port group +1,550.6 ps or more; 1,400,623 cells and 3,337 macros (commit 7ea4c33) | `make synth` |
| Layouts of the units, small build | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | 37 of the 38 layout units passed (commits 7ea4c33, 88e7c49, ffb0c03, b162fbf and earlier ones whose unit RTL is the current RTL), worst setup +220.9 ps (`uaru_acl_walk_level.l8` at WC), worst hold +3.3 ps (`uaru_ecc_ram.trie_l4` at BC), no DRC violation; `uaru_error_log` has not passed (see Known issues) | `make pnr PNR_UNITS=...` |
| Control outputs after reset from X, small netlist in Icarus | every one known | every one known in all 200 cycles (netlist of commit 0410b27, whose RTL is the current RTL but for one comment, 711,396 cells) | `make pnr` (the step before `make gate`) |
| One top-level test on the small netlist in Icarus | passes | passed (netlist of commit 0410b27), in 41 minutes beside other runs | `make gate` |
| Line and branch coverage of `rtl` without `rtl/sva`, whole suite | 90 % each | 99.6 % line (1,118 of 1,123) and 98.5 % branch (1,467 of 1,490) over the 359 tests of commit 8bb3cd6, all passed; lowest unit the scrubber at 95.6 % line and 89.5 % branch | `make coverage` (in `.ci/run`) |
| Cover points of the verification plan | every one hit | 60 of 60 (commit 8bb3cd6) | `make coverage` (in `.ci/run`) |
| CI wall time on 8 cores, clean clone | about 30 min | 1,702 s (28.4 min) for a clean-clone `.ci/run` of commit 8bb3cd6 with an empty HOME, beside the gate-level test in Icarus: the suite of 359 tests on the coverage builds 1,691 s, lint, elab, all 12 proofs and 37 of 37 mutant rows beside it | `.ci/run` |
| CI wall time on 2 cores, clean clone | below 120 min | 3,797 s (63.3 min) for commit cc058d5 (330 tests) under `taskset -c 0,1` with an empty HOME and nothing else on the machine, 7,445 s of CPU time, 13.2 GB peak. Not measured on the current suite of 359 tests, whose coverage run on 8 cores took 7,657 s of CPU time against 5,063 s then | `taskset -c 0,1 .ci/run` |

The host table figures count clocks from the route engine's acceptance of a ROUTE_ADD to its done
pulse, in the engine's own testbench, whose emulated fabric gives one bubble in eight clocks while a
command is pending. For the 50 % and 90 % rows the table is filled by the model's own search up to
1,024 routes short of the point, and only those 1,024 routes go through the RTL. Timing and layout
figures are in Synthesis and timing, which also says what has not been run.

## Known issues

- `make pnr` has not passed. 37 of its 38 layout units have passed. `uaru_error_log` is a miss
  after two attempts: the kernel killed the first router out of memory at 6.0 GB, and the second
  met setup and hold after global routing (+646.9 ps in the estimate, its best figure) but was
  stopped with 8,854 routing violations open. The detailed router needs 6 GB to 18 GB on the larger
  units, so a layout of that size needs the machine to itself.
- The two rules of the maintenance arbiter that keep read responses apart and keep every other
  requester out of a MEM_INJECT are checked in simulation only. The ordering proof's harness has
  no memory with the counter banks' response time and no inject requester.
- Between an inject's read and its write the arbiter grants nothing else, so an inject read whose
  response never came would hold every requester, keys' repairs and the scrubber included, until
  reset. The arbiter's checker asserts that every performed read is answered when due, but no
  assertion bounds the length of the inject window itself.
- On run seed 5 (`UARU_SEED=5`), `test_usecase[uc2_route_changes]` fails its own coverage check
  ("no host or long-prefix add found its table full"): that seed's random plan never offers an add
  while all shared slots are held. Every result matched the model. The RTL before the arbiter change
  fails the same way, and the default seed of the suite passes.
- Timing after placement of the full-size block has not been run. The units are laid out one by one
  at the small build. The six units above 40,000 cells are laid out as their sub-modules, the host
  table as one of its eight slot banks and the long-prefix array at half its entries, so the logic
  of those parents outside their sub-modules (about 32,000 cells) has no layout, and a path between
  two pieces is checked against the port budget on each side only.
- `m_result_axis_tready` reaches the result FIFO's head registers through 9 cells (+1,551.9 ps before
  placement). A registered input would need a skid register, which adds a clock to L.
- A four-state simulation of a synthesized netlist can read a false unknown where ABC shares logic
  between a memory's maintenance address and a lookup address built from flops that hold X (traced
  and proved on an earlier netlist, CR-11). The lookup and intake registers behind it now reset, but
  the flops of the first stages still hold X while init runs, so a later netlist could still show
  such an unknown during init.
- Near full load one host insert waits for many bubbles, because every bucket read of the search
  takes one: at 90 % load the worst of 1,024 inserts took 2,407 clocks. `make hostfill` runs outside
  CI because it simulates about 7 million clocks, and its 90 % table was built by the model's
  placement.
- MEM_WRITE does not update the books of the engine that owns a table (the allocators, the
  long-prefix free-entry bitmap, the host-table route count). The specification gives the outcome
  for each table. A word planted in a trie or result block in use leaves later route commands of
  that VRF and family without a specified outcome until the host restores the word.
- The clear of the last moved entry's old slot after an abort in the moves (DR-17) cannot be reached
  from the ports, and only the host table's unit bench covers it.
- Proofs run at small sizes: the allocator unbounded at 64 words, the counter forwarding unbounded at
  2 counter words with 1-bit counter halves (a larger size timed out). The result-path order proof
  and the allocator proof can time out at their 900 s limit on a heavily loaded machine.
- Every increment of a poisoned counter logs an uncorrectable error, and the log's repeat merge
  absorbs them.
- The route result memory has not been run out at full size. Its fill needs about 131,000 inserts,
  about 2.7 hours (`test_spec_full_result_memory`, marked `long` and outside `make test`, stopped
  after 57,344 inserts without a failure). At full size no ACL command one past a table can be
  formed, so the full-size ACL tests have no refusal case.
- Key numbers across the wrap at 2^32 are tested by loading the intake's key number register a few
  hundred keys below 2^32 (`test_top_spec_wrap`). That load breaks the intake checker's step
  assertion once by design, and the test lets exactly that one failure through.
- The top-level tests repeat one stimulus per test unless a run seed is given in `UARU_SEED`, which
  moves every test's stimulus and the Verilator seed. Runs of the 189 small-build top-level tests on
  eight other seeds, outside the suite, found two testbench set-up slips (fixed) and no RTL fault.
  The full-size tests have not been run on other seeds, and the unit benches take the run seed for
  their initial state only. Without a run seed every test starts from Verilator's seed 1.
- A house-style review of `rtl` found hard-coded widths where named ones exist (the reclaim queue's
  bank and address, the CSR data width in several units, the insert limits, `wstrb`), pulse
  registers in the route engine and the allocator that are cleared every cycle without an explicit
  enable, a package of over 900 lines of logic, and five repeated pieces of logic (the maintenance
  access decision of the ECC RAM and the long-prefix array, the CRC functions of the flow hash and
  the host hash, the valid-bit delay lines, the read select of the two SRAM wrappers, the ACL key
  fields of the intake). None changes behaviour, and they are left for a change that synthesizes
  and lays out the units again. The files that Verible would still reformat were reformatted, with
  the token text of every file unchanged, except the package. Its reformatted text, with the same
  tokens, made the PDR run of mutant M36's equivalence proof take over 25 minutes instead of about
  3, so the package keeps its former layout.
