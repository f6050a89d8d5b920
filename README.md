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
| `make lint` | Verilator `-Wall` and slang on the full-size and small builds, with and without the checkers | yes |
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
| Scrubber pass with no keys offered, full size | none given | 6, 5 or 4 cycles per word by memory at `SCRUB_INTERVAL` 4 or below (exact in the small build), so about 4.22 million cycles (10.5 ms at 400 MHz) for the 746,368 words | `make test` (`test_scrub_rules[scrub_pass_time]`) |
| Host table fill, small build | none of its own | first TABLE_FULL at 492 of 512 slots | `make test` (`dv/unit/cuckoo`) |
| Host table fill at full size, 65,536 random IPv4 /32 and IPv6 /128 routes into the empty table | 64K routes without TABLE_FULL | all 65,536 completed OK (load 66.7 %), no TABLE_FULL, 489 cuckoo moves, 98.0 clocks per insert on average, worst 263; the same counts again on commit 4e70085, whose RTL is the release RTL | `make hostfill` (`test_fill_64k`) |
| Host insert time at 50 % load, full size, last 1,024 inserts to 49,152 routes | use case 2 averages at most 1,600 clocks per update | 99.5 clocks average, worst 167, one move | `make hostfill` (`test_near_full`) |
| Host insert time at 90 % load, full size, last 1,024 inserts to 88,474 routes | use case 2 averages at most 1,600 clocks per update | 336.7 clocks average, worst 2,407 (49 bucket reads), 691 moves, no TABLE_FULL | `make hostfill` (`test_near_full`) |
| Worst setup slack, full size, before placement | 0 ps or more at 2,500 ps | +522.3 ps at WC, 1,402,397 cells and 3,337 macros, on commit ffb0c03, whose RTL is the release RTL; `m_cpl_axis_tready` to IRQ_STATUS bit 3 +1,920.8 ps through one cell | `make synth` |
| Completion ready to IRQ_STATUS bit 3, host interface alone, small build, before placement | 0 ps or more at 2,500 ps | +1,907.1 ps at WC through one cell; the unit's worst +1,100.0 ps, every port group +1,696.0 ps or more (34,567 cells, commit 546a992) | `make synth SYNTH_SIZE=small SYNTH_UNIT=uaru_host_if` |
| Worst setup slack of each unit and memory in the full-size block, before placement | 0 ps or more | every unit +522.3 ps or more (the host interface's CSR counters; every other unit +739.5 ps or more); every memory's macro inputs +1,247.2 ps or more; every port group +1,551.9 ps or more (commit ffb0c03, the release RTL) | `make synth` |
| Control outputs after reset from X, small `uaru_top` netlist in Icarus | every one known | passed, all 200 cycles, on the netlist of commit b162fbf (711,185 cells), whose RTL is the current RTL, and before on those of c1a57dd and 80ff6c4 | `make pnr` (last step before `make gate`) |
| One top-level test on the small netlist in Icarus | passes | passed on the netlist of commit b162fbf (711,185 cells), the current RTL, in 22 minutes; on that of c1a57dd (710,528 cells) with 300 keys of both families and 22 commands equal to the model, 101 keys at the exact latency, no unknown control output after reset; also passed on the netlists of 80ff6c4 and 61f348a. The unknown `tvalid` of the 9395878 netlist was traced to a false unknown of four-state simulation (see Known issues) | `make gate` |
| Layouts of the units, small build | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | 29 of the 38 layout units passed with the current SDC, `uaru_host_if` (commit b162fbf: +904.0 ps setup and +28.2 ps hold at WC, 17.6 GB), `uaru_acl_walk_level.l8`, `uaru_ecc_ram.acl_lane`, `uaru_buddy_alloc.l4`, `uaru_ecc_ram.trie_l4`, `uaru_nexthop` and `uaru_key_intake` among them (worst setup +220.9 ps, `uaru_acl_walk_level.l8` at WC; worst hold +3.3 ps, `uaru_ecc_ram.trie_l4` at BC; no DRC violation). 9 have not passed: they were killed out of memory, stopped, cut off or not run; see `doc/synthesis.rst` | `make pnr PNR_UNITS=...` |
| Line and branch coverage of `rtl` without `rtl/sva`, whole suite | 90 % each | 99.6 % line (1,113 of 1,118) and 98.4 % branch (1,459 of 1,482) over 235 simulations of the 330 tests of commit cc058d5, all passed; lowest unit the scrubber at 95.6 % line and 89.5 % branch, every other unit at 97.9 % or more | `make coverage` (in `.ci/run`) |
| Cover points of the verification plan | every one hit | 60 of 60 (commit cc058d5) | `make coverage` (in `.ci/run`) |
| CI wall time on 8 cores, clean clone | about 30 min | 1,121 s (18.7 min) for a clean-clone `.ci/run` of commit 167e607 with an empty HOME, 7,927 s of CPU time, 13.2 GB peak: proofs 528 s, elab 269 s, lint 540 s, mutants 771 s (37 of 37 passed) and the suite on the coverage builds 1,108 s, side by side | `.ci/run` |
| CI wall time on 2 cores, clean clone | below 120 min | 3,797 s (63.3 min) for a clean-clone `.ci/run` of commit cc058d5 (330 tests) under `taskset -c 0,1` with an empty HOME and nothing else on the machine, 7,445 s of CPU time, 13.2 GB peak; every step passed, one after another: proofs 116 s, elab 46 s beside lint 160 s, the suite on the coverage builds 2,542 s, mutants 969 s (37 of 37) | `taskset -c 0,1 .ci/run` |
| CPU time of the CI steps | as low as the checks allow | proofs 230 s, elab 49 s, lint 156 s, the suite on the coverage builds 5,063 s, the 37 mutant rows 1,934 s (user and system CPU of the 2-core `.ci/run` of commit cc058d5) | `make lint`, `make elab`, `make formal`, `make coverage`, `make mutants` |

The host table figures count clocks from the route engine's acceptance of a ROUTE_ADD to its done
pulse, in the engine's own testbench, whose emulated fabric gives one bubble in eight clocks while a
command is pending. The host interface and the completion port are not included. For the 50 % and
90 % rows the table is filled by the model's own search up to 1,024 routes short of the point, and
only those 1,024 routes go through the RTL.

Timing and layout figures are in `doc/synthesis.rst`, which also says what has not been run.

## Known issues

- Timing after placement of the full-size block has not been run. `make synth` times it before
  placement only (+522.3 ps), and the units are laid out one by one at the small build.
- `m_result_axis_tready` still passes 9 cells (the pop, the load choice, fanout buffers and the
  enable multiplexers of the result FIFO's head registers) before its first register, at +1,590.2 ps
  before placement. A version that builds the next head state for both pop cases from registers and
  lets the pop choose last was proved equal to the RTL and passed the tests, but an ASAP7 mapping of
  it gave the same 7-cell chain and 3 % more area, so it was not kept. Only a skid register on the
  port would shorten the path further, and it would add a clock to the latency L.
- `make pnr` has not passed. 29 of the 38 layout units have passed with the current SDC and 9 have
  not: `uaru_long_prefix_array.half` and `uaru_error_log` (detailed routers killed out of memory or
  stopped), `uaru_ecc_ram.trie_root` (stopped once, and cut off once when the machine was shut
  down), and six units not yet run (see `doc/synthesis.rst`). The detailed router
  needs more memory than its die area predicts on the larger units (6.0 GB to 7.3 GB on units of
  20,000 to 25,000 cells, and 17.6 GB on the host interface, which passed alone on the machine), so
  these layouts need the machine to themselves or in pairs.
- The six units above 40,000 cells are laid out as sub-module units, the host table as one of its
  eight slot banks and the long-prefix array at half its entries (`uaru_long_prefix_array.half`,
  24,903 cells), so every piece is below 40,000 cells. The logic of the parents outside their
  sub-modules (about 32,000 cells in all, the host table's slot compares among them) has no layout,
  and a bank and the level logic that reads it are separate pieces, so the path between them is
  checked against the port budget on each side and not as a whole.
- A four-state simulation of a synthesized netlist can read a false unknown where ABC shares logic
  between a memory's maintenance address and a lookup address built from flops that hold X. The
  netlist of commit 9395878 failed `make gate` that way (traced and proved, CR-11). The lookup and
  intake registers behind it now reset (13,630 more reset flops at the small build), and the netlist
  of commit c1a57dd passes. The flops of the first stages still hold X while init runs, so a later
  netlist could still show such an unknown during init.
- Near full load one host insert waits for many bubbles, because every bucket read of the search
  takes one. At 90 % load the worst of 1,024 inserts took 2,407 clocks with 49 bucket reads, while
  the average was 336.7 clocks, within the specification's average of 1,600.
- `make hostfill` runs outside `make test` and CI, because it simulates about 7 million clocks
  (about 30 minutes on a shared machine). Its 90 % table was built by the model's placement, so
  only the last 1,024 of its routes went through the RTL.
- MEM_WRITE does not update the books of the engine that owns a table (the allocators, the
  long-prefix free-entry bitmap, the host-table route count). The interface specification gives the
  outcome for each table. A word planted in a trie or result block in use leaves the later route
  commands of that VRF and family without a specified outcome until the host restores the word.
- The clear of the last moved entry's old slot after an abort in the moves (DR-17) cannot be reached
  from the ports; only `dv/unit/cuckoo` covers it.
- Proofs run at small sizes: the allocator is proved unbounded at 64 words, and the counter
  forwarding proof is unbounded at 2 counter words with 1-bit counter halves (a larger size timed
  out). The result-path order proof needs 50 to 150 s of CPU time and timed out at its former
  480 s wall-clock limit under a load average near 50. The allocator's unbounded proof timed out at
  300 s in a `make ci` beside two synthesis runs. Both limits are now 900 s, and a machine that is
  loaded by other work can still time them out: on commit 2b4dd4a the order proof timed out at 900 s
  in a `.ci/run` beside three layouts at a load average near 30, and passed alone on the same RTL
  with 152 s of CPU time in 3 min 26 s.
- Every increment of a poisoned counter logs an uncorrectable error; the log's repeat merge absorbs
  them.
- `test_top_stress[inject_beside_repair]` is a strict expected failure. A single-bit error planted
  by MEM_INJECT in a long-prefix compare entry is met by IPv6 keys, and the repair that starts then
  posts its write between the read and the write of a following MEM_INJECT of another word, which
  the interface specification rules out (MEM_INJECT) and the checker assertion
  `a_inject_no_write_between` stops the simulation on. The mixed stress run shows it on seed 17
  (about cycle 36,300, during a MEM_INJECT of ACL level 2 word 9 just after one of compare entry
  14), and a directed case outside the suite (four IPv6 /80 routes, keys at full rate, one inject
  of a compare entry and then four of next-hop words, scrubber off) stops in its first round. We
  have not run the case in which the inject and the repair reach the same entry, where the flipped
  old codeword would overwrite the repaired one.
- `test_top_stress[counter_read_hang]` is a strict expected failure. On seed 9101 of the mixed
  stress run a COUNTER_READ of rule counter 104, held behind two route commands and started at
  about cycle 30,930 under random result backpressure with the key port held at L + 1, never
  completes: `STATUS.CMD_BUSY` stays set, no completion is presented, and the block goes on forcing
  one bubble in eight for 200,000 cycles. The interface specification bounds it at 3,000 clocks
  (Update time). The run passes that point when the single-bit injects of long-prefix entry 2
  (golden copy and compare array) or of compare entry 7 are left out, or when the scrubber stays
  off, so the hang needs long-prefix repairs; directed cases with the same three injects and a
  COUNTER_READ did not hang.
- `test_top_stress[host_insert_hang]` is a strict expected failure. On seed 102 of the stress run,
  with 3,000 steps and no errors planted in the long-prefix compare array, a ROUTE_ADD of an IPv6
  /128 host route in VRF 0 (buckets 20 and 11), started at about cycle 350,100 with MOVE_LIMIT 4
  and BUCKET_BUDGET 96, never completes: `STATUS.CMD_BUSY` stays set, no completion is presented,
  and the block goes on forcing one bubble in eight for 40,000 cycles. The interface
  specification bounds it at 64 x 96 + 48 x 4 + 400 = 6,736 clocks (Update time). A replay of the
  run's host route commands and MOVE_LIMIT and BUCKET_BUDGET writes alone, with and without keys,
  completed that insert. With the scrubber kept off until the last phase, the same seed runs to the
  end and passes, so both hangs need the scrubber on. Other seeds of the stress run hang the same
  way in a COUNTER_READ of a next-hop counter (seed 28, 1,600 steps), a host ROUTE_ADD (seed 103),
  a long-prefix ROUTE_DEL (seed 109) and a trie ROUTE_ADD of an IPv6 /48 (seed 110, the last three
  with 3,000 steps and no compare-array errors), so the two cases may well be one fault.
- Some rules of the interface specification have no top-level test: the wrap of key numbers at
  2^32, keys through ACL words stored with reserved bits set, TABLE_FULL after an IPv6 fill of the
  full-size tables, and an ACL near 16K rules at full size (the small build holds 1,792 rules plus
  catch-alls, which `test_review_rows[dr05_rule_slots_full]` fills).
- The `seed` argument of `run_top` reaches only cocotb's own generator, which no test draws from, so
  each top-level test repeats one stimulus. A run of 47 randomized tests on 12 other stimulus seeds
  each, outside the suite, found two testbench set-up slips (now fixed) and no RTL fault. The random
  initial state of Verilator (`+verilator+rand+reset+2`) is drawn anew in every run.
- A house-style review of `rtl` (read only, no RTL changed) found hard-coded widths where named ones
  exist (the reclaim queue's bank and address, the CSR data width in several units, the insert
  limits, `wstrb`), pulse registers in the route engine and the allocator that are cleared every
  cycle without an explicit enable, seven files that Verible would still reformat, a package of
  over 900 lines of logic, a lint waiver whose reason names units as not yet built, and five
  repeated pieces of logic (the maintenance access decision of the ECC RAM and the long-prefix
  array, the CRC functions of the flow hash and the host hash, the valid-bit delay lines, the read
  select of the two SRAM wrappers, the ACL key fields of the intake). None changes behaviour, and
  they are left for a change that synthesizes and lays out the units again.
