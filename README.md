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
- Fixed latency L = 53 clocks from key acceptance to result, except while the result port stalls.
- Longest-prefix match over IPv4 and IPv6 in 256 VRFs: a stride-6 tree bitmap for IPv4 /1 to /31
  and IPv6 /1 to /64, the /0 route in the root word, a 2-way 4-slot cuckoo host table for IPv4 /32
  and IPv6 /128, and a 128-entry compare array with a SECDED golden copy for IPv6 /65 to /127.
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
- Ingress-class profiles, 64-bit key and result counters, interrupts, and raw memory read and write.

The specification is in `doc/interface.rst` and the design in `doc/architecture.rst`. Software uses
`sw/include/uaru_regs.h`.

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
| `make mutants` | The one-line faults of `dv/mutants/mutants.csv`, each against its test | yes |
| `make formal` | SymbiYosys proofs of ordering, result path, ready, reclaim queue, allocator and counter forwarding | no |
| `make model` | Murphi models of the update protocol (needs the `rumur` package) | no |
| `make synth` | Full-size synthesis on ASAP7 with a timing report | no |
| `make pnr` | Unit-by-unit layout of the small build and a gate-level reset check | no |

Documents: `doc/interface.rst` (specification), `doc/architecture.rst` (design),
`doc/update_protocol.rst` (update protocol and its models), `doc/verification.rst` (test plan),
`doc/formal.rst`, `doc/mutants.rst`, `doc/synthesis.rst` and `doc/design_review.rst`.

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
