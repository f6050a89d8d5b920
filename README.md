# Uaru-LPM

Uaru-LPM is a route lookup engine for a forwarding ASIC. It takes one IPv4 or IPv6 key per clock on a
512-bit AXI4-Stream port, finds the longest matching prefix in the key's VRF with a stride-6 tree
bitmap, selects an ECMP member by the flow hash, and returns one 128-bit result per key in key order a
fixed number of clocks later. A control CPU adds, deletes and modifies routes with commands while
traffic runs, and no key ever sees a torn table. The RTL is SystemVerilog, written for one clock near
400 MHz on ASAP7.

```
   s_key_axis (512)                                                  m_result_axis (128)
        |                                                                    ^
        v                                                                    |
  +------------+   +-------------------------------+   +------------+   +-----------+
  | key intake |-->| route lookup                  |-->| next hop   |-->| result    |
  | profile,   |   | trie roots and levels 2 to 11 |   | ECMP group |   | FIFO      |
  | CRC-32,    |   | (stride 6), route results     |   | member, NH |   |           |
  | credits    |   +-------------------------------+   +------------+   +-----------+
  +------------+          ^  ordered accesses in maintenance bubbles  ^
        ^ pending  +-----------------------------------------------------------+
        |          | memory fabric: ordered queue, init engine, SECDED, error log |
  +------------+   +-----------------------------------------------------------+
  | host if    |          ^                         ^
  | commands,  |----------+      +------------------------------+
  | completions|---------------->| route update engine          |
  | CSRs, irq  |                 | copy-on-write, buddy alloc,  |
  +------------+                 | reclaim queue                |
   s_cmd_axis, m_cpl_axis,       +------------------------------+
   s_csr_axil, irq
```

## Features

- One key per clock with no command pending, and at least 7 keys in 8 clocks while commands run.
- Fixed latency L = 53 clocks from key acceptance to result, except while the result port stalls.
- Longest-prefix match over IPv4 /0 to /31 and IPv6 /0 to /64 in 256 VRFs, with the /0 route in the
  root word.
- Next hops and weighted ECMP groups with a multiply-shift member select on the zlib CRC-32 flow hash.
- Route add, delete and modify in hardware by copy-on-write with one committing write, buddy
  allocators with a delete reserve, and reclamation after the grace period.
- Exact commit points in completions: keys numbered at or above the commit point see the change.
- SECDED on every table word, lookup-error status on an uncorrectable read, two error logs.
- Ingress-class profiles, 64-bit key and result counters, interrupts, and raw memory read and write
  for bring-up.

The specification is in `doc/interface.rst` and the design in `doc/architecture.rst`. Software uses
`sw/include/uaru_regs.h`.

## Not built yet

The host table (IPv4 /32 and IPv6 /128), the long-prefix table (IPv6 /65 to /127), the ACL tree
walker and leaf matcher, the statistics counters, the scrubber and MEM_INJECT. Their commands complete
with UNSUPPORTED, and their rules are in the architecture note.

## Build and test

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Python 3.11, and for the layout the
OpenROAD flow in `FLOW_HOME` with the ASAP7 platform. The test command, which CI runs through
`.ci/run` after installing cocotb 2.1.0, cocotbext-axi 0.1.28 and pytest into `build/venv`, is:

```
make ci        # lint, elab, test and mutants
```

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and small builds, with and without the checkers | yes |
| `make elab` | Yosys reads the full-size build and fails on a latch, loop, undriven or multiply driven net | yes |
| `make test` | Model tests, unit tests and top-level cocotb tests, assertions on, random initial state | yes |
| `make mutants` | The 30 one-line faults of `dv/mutants/mutants.csv`, each against its test | yes |
| `make formal` | SymbiYosys proofs of ordering, result path, ready, reclaim queue and allocator (bounded) | no |
| `make model` | Murphi models of the update protocol (needs the `rumur` package) | no |
| `make synth` | Full-size synthesis on ASAP7 with a timing report | no |
| `make pnr` | Unit-by-unit layout of the small build and a gate-level reset check | no |

Documents: `doc/interface.rst` (specification), `doc/architecture.rst` (design),
`doc/update_protocol.rst` (update protocol and its models), `doc/verification.rst` (test plan),
`doc/formal.rst`, `doc/mutants.rst`, `doc/synthesis.rst` and `doc/design_review.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Keys per clock, no command pending | 1 | 1.0000 (2,800 keys in 2,800 clocks) | `make test` (`test_top_traffic`) |
| Keys per clock, commands pending | at least 7 in 8 | 0.8752, never fewer than 7 in any 8 clocks | `make test` (`test_top_traffic`) |
| Latency L | at most 64, exact | 53 for every key whose flight saw no stall | `make test`, `make formal` |
| Route update time, 200 mixed updates | average at most 1,600 clocks | 156.8 clocks average, 488 worst | `make test` (`test_top_traffic`) |
| Route update time, review workload | average at most 1,600 clocks | 162 clocks average, 213 worst | `make test` (`test_top_review`) |
| Layout of `uaru_result_out`, small build | routed, no DRC, no negative slack | passed, setup +1,116 ps, hold +15 ps at WC | `make pnr` |
| Worst setup slack, full size, before placement | 0 ps or more at 2,500 ps | -6,149 ps (589,340 cells, 1,026 macros) | `make synth` |

The update figures come from a 1,000-prefix table. Timing and layout figures are in
`doc/synthesis.rst`, which also says what has not been run.

## Known issues

- Not built: the host table (IPv4 /32, IPv6 /128), the long-prefix table (IPv6 /65 to /127), the ACL
  walker and leaf matcher, the statistics counters, the scrubber, MEM_INJECT and COUNTER_READ. Their
  commands complete with UNSUPPORTED, so use cases 3 and 6 and the ACL and counter parts of use
  cases 1, 4 and 5 are not met yet.
- The 400 MHz clock is missed before placement. `make synth` on the full-size build (589,340 cells,
  1,026 macros, 3.45 mm2) gives a worst setup slack of -6,149 ps at the slow corner, on the path from
  the arbiter's `min_seq` through a memory's perform decision to the enables of a trie bank's macro
  tiles. Most of it is one unbuffered net of fanout 193, but the perform decision still feeds the
  macro pins in the same cycle, which the RTL must change by deciding one cycle early. An earlier run
  of the small build showed the flow hash failing by 2,078 ps, which the RTL now fixes.
- Paths estimated by review and not yet measured: the buddy allocator's block pick (about 3.0 ns,
  over the 2.5 ns clock), and the route-result and trie child address paths (2.0 to 2.4 ns).
- `make pnr` has completed only `uaru_result_out`. The key intake and next-hop layouts did not finish,
  the other units and the top-level glue were not run, and the gate-level reset check has not been
  repeated since the completion `tlast` fix.
- The unbounded proof of the buddy allocator was undecided after 26 minutes, which counts as a
  failure. `make formal` runs only its 12-cycle bounded check. The ordering proof uses a retire stage
  of 8 instead of 50.
- A delete reserve is refilled only by a freed block of the same order, so at exhaustion a delete can
  wait for a matching free.
- The allocators keep their state in SRAM and flops without SECDED.
- The coverage target (line, branch and cover-point report) is not built.
