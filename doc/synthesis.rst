Synthesis and timing
====================

We synthesize and lay out Uaru-LPM with the stock OpenROAD flow on ASAP7, using the flow where it is
installed and keeping only the design configuration in the repository. The configuration is
``syn/config.mk`` and the constraints are ``syn/constraint.sdc``. Every run writes its results, logs,
objects and reports under ``build/syn``.

Flow setup
----------

- The design files are the shipped build, expanded from ``rtl/uaru.f``. The SystemVerilog front end is
  slang, which the flow calls with ``SYNTHESIS`` defined, so the SRAM wrappers build every array above
  4,096 bits from ASAP7 fakeram and fakeregfile macro tiles and keep smaller arrays as flops.
- Yosys runs with ``-noabc`` in its generic script and an empty adder map. ABC maps to the RVT cells
  with the 2,500 ps period read from the SDC.
- Timing is checked at two corners: WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V, 25 C). Synthesis maps
  to WC. The macro Liberty files have only a typical corner (0.7 V, 25 C), so the macros have the same
  timing at both corners.
- ``UARU_SIZE`` selects the full tables (``full``, the shipped build) or the ``UARU_SIZE_SMALL`` tables
  (``small``). ``UARU_UNIT`` builds one unit module instead of ``uaru_top`` from the same configuration
  and SDC, for a layout unit by unit.
- A unit core is floorplanned at 30 % utilization and a square shape, with the exceptions in the
  table. The detailed router's memory follows the die area (see Layout of the units), so the cores
  are kept small. Units with more pins than the edge of a 30 % core can take on M4 and M5 (about
  ten pins per micron of die edge) place their pins on M6 and M7 as well. The next-hop core is
  twice as tall as it is wide, which holds its 166.6 um tall 2048x39 macros without the empty width
  of a square core. The dispatch and counter units keep the cores sized for their pins on M4 and M5
  with which they were laid out. ``syn/config.mk`` holds one table of these settings.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins
     - Core
     - Pin layers
     - Die side after pin placement
   * - ``uaru_host_if``
     - 7,426
     - 30 %
     - M4 to M7
     - 132.7 um
   * - ``uaru_maint_arbiter``
     - 5,941
     - 30 %
     - M4 to M7
     - 97.8 um
   * - ``uaru_route_control``
     - 5,279
     - 30 %
     - M4 to M7
     - 97.1 um
   * - ``uaru_route_walk``
     - 4,181
     - 30 %
     - M4 to M7
     - 82.2 um
   * - ``uaru_key_intake``
     - 3,947
     - 30 %
     - M4 to M7
     - 88.8 um
   * - ``uaru_long_prefix_repair``
     - 1,445
     - 30 %
     - M4 to M7
     - 30.5 um
   * - ``uaru_nexthop``
     - 1,773
     - 50 %, twice as tall as wide
     - M4 and M5
     - 99.2 by 194.4 um
   * - ``uaru_route_dispatch``
     - 1,490
     - 20 %
     - M4 and M5
     - 49.8 um
   * - ``uaru_counter_exec``
     - 2,399
     - 5 %
     - M4 and M5
     - about 66 um

The die sides come from the flow run up to pin placement (``3_2_place_iop``) on commit a9e364e,
except those of the last two rows, which come from their layouts.

Constraints
-----------

There is one clock, ``clk``, at 2,500 ps (400 MHz). The port delays are given relative to the clock
arrival at one register of the block being built, the first clock pin by name, with
``-reference_pin``. The neighbour that launches and captures a port hangs off the same clock tree, and
the top-level tree balances the leaves of all units, so its flops see about the insertion delay of
our own leaves. Before the clock tree is built the clocks are ideal and the reference adds nothing.
After it is built the reference follows the tree at each corner, and a port path sees the same
latency at both ends apart from the skew between the reference and the other leaves.

Until the host interface layout described below, the ports were timed against a virtual clock with a
fixed source latency of 100 ps. The trees of the unit layouts reach 440 ps to 530 ps at WC, so every
flop fed from an input port failed hold by up to about 400 ps, and hold repair ran into the
resizer's buffer limit (the first attempts of ``uaru_nexthop`` and ``uaru_host_if``). The budgets in
the table did not change.

.. list-table::
   :header-rows: 1

   * - Delay
     - Value
     - Reason
   * - Input, maximum
     - 500 ps
     - 20 % of the period for the neighbour's clock to output and wire
   * - Input, minimum
     - 20 ps
     - Fast-corner clock to output of a neighbour flop
   * - Output, maximum
     - 500 ps
     - 20 % of the period for the neighbour's wire and setup
   * - Output, minimum
     - -10 ps
     - 10 ps hold time at the receiving flop

Inputs are driven by a ``BUFx2`` and outputs carry 4 fF. The only timing exception is a false path from
``rst_n`` in the ``uaru_top`` build. At the top, ``rst_n`` reaches nothing but the asynchronous clear of
the two-flop reset synchronizer (``uaru_reset_sync``), and the release is resampled on ``clk``, so the
timing of ``rst_n`` to ``clk`` does not matter. A unit built alone receives its reset from that
synchronizer, so there ``rst_n`` is timed like a data input.

Running it
----------

``make synth`` synthesizes the full-size build and writes ``build/syn/synth_full_report.txt`` with the
cell and macro counts, the area and the worst setup paths at WC. The report is taken before placement,
when the reset and enable nets are still unbuffered, so recovery and removal checks on the reset pins
are left out and only data pins are timed.

For ``uaru_top`` the report ends with one line per port group (key, result, command, completion, CSR
and interrupt). Each line gives the worst setup slack at WC from the group's inputs to registers and
macros, from registers and macros to its outputs, and from its inputs to its outputs, each with its
start and end point and its depth in cells, buffers and inverters included. A port that belongs to no
group, or a group with inputs or outputs but no timed path through them, fails the script. The
host interface unit carries the command, completion, CSR and interrupt groups, and its report gives
those four lines and leaves out its ports to the rest of the block. Other unit builds write one line
saying that the groups are reported for ``uaru_top`` and ``uaru_host_if`` only. The report also
gives the worst path from ``m_cpl_axis_tready`` into IRQ_STATUS, which sets the bad-command bit in
the cycle of the handover. ``make synth SYNTH_SIZE=small SYNTH_UNIT=uaru_host_if`` gives the same
report for the host interface alone at the small build, in a few minutes.

``make pnr`` takes each unit in ``PNR_UNITS`` through the whole flow at the small build (floorplan,
placement, clock tree, routing and extraction) and then checks it with ``syn/pnr_check.tcl``. The
list holds every unit of ``uaru_top`` by default, and ``make pnr PNR_UNITS="uaru_scrub uaru_acl_cmd"``
lays out only the units named. A unit that fails does not stop the units after it, and the target
fails at the end of the list with the names of the failed units.

The check requires every signal net to be routed, no violation in the router DRC report, and no
negative setup or hold slack at WC or BC with the extracted parasitics. It writes
``build/syn/pnr_small_<unit>_report.txt`` with these figures and with the standard cells (fill, decap
and tap cells left out), the macros by master, the core area, the utilization of cells and macros
together, and the hold buffers inserted after the clock tree and after global routing. A missing
database, log, report or parasitics file is a failure, and so are a DRC report line of an unknown form,
an instance of an unknown master class and a slack with no constrained path behind it.

After the units, ``make pnr`` simulates the synthesized small netlist from X in Icarus
(``syn/uaru_gate_reset_tb.sv``, with the macro models of ``dv/models``) and requires every control
output to be known in the 200 cycles after reset, and last it calls ``make gate`` on the same
netlist. Both targets run outside CI.

``make gate`` runs one top-level cocotb test on a synthesized netlist in Icarus
(``dv/gate/test_gate.py``, netlist path in ``GATE_NETLIST``), with the same environment, scoreboard
and reference model as the top-level tests. After init it loads 8 next hops, one ECMP group of 3
members and 10 routes (IPv4 from /0 to /24, an IPv4 /32 host route, an ECMP route, IPv6 /32, /48 and
/0, and an IPv6 /128 host route, in VRFs 0 and 5). It then sends 300 keys of both families, the first
100 with the result port always ready and the rest with the port ready in 60 % of the cycles, and
checks every result and completion against the model, the exact latency of the keys that saw no
stall, the key and command counters, and that no control output is unknown in any cycle after
reset. A data beat with an unknown bit is an error. The test fails when the netlist or the cell
models are missing. It is not part of ``make test``.

The whole design is laid out unit by unit because the small build is far above 40,000 cells: the
logic and the flop arrays do not shrink with the tables, only the number of macro tiles does. The glue
in ``uaru_top`` (reset synchronizer and the OR of the maintenance returns) is not in any unit layout.

Results
-------

Whole block at full size
~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` ran on commit 7ea4c33, whose RTL is the current RTL: the maintenance arbiter with
the response hold after counter reads and the inject window. The only later RTL change is a comment
in ``uaru_mem_inject``. The run shared the machine with two unit layouts, a small-build synthesis and
top-level tests at a load average of up to 10. Yosys took 1 h 53 min of wall time and 6.9 GB, and
the whole target 2 h 0 min.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Standard cells
     - 1,400,623 (197,638.8 um2)
   * - Macros
     - 3,337 (5,219,058.3 um2): 1,376 fakeram7_2048x39, 1,922 fakeregfile_128x64, 35
       fakeram7_128x64, 2 fakeram7_256x256, 2 fakeregfile_64x64
   * - Total area
     - 5,416,697.1 um2
   * - Worst setup slack at WC, 2,500 ps, before placement
     - +566.4 ps, no negative slack

The worst path runs from register to register, through the carry chain of the CSR block's 64-bit
result counter into ``results_q[63]``, and the key counter's chain follows at +618.3 ps. The two
counters are the same logic, and ABC maps their OR chains a little differently from run to run (the
run of commit ffb0c03, before the arbiter change, had the key counter worst at +522.3 ps with
1,402,397 cells). No port path is among the worst endpoints. ``m_cpl_axis_tready`` reaches
IRQ_STATUS bit 3 through one AO21 cell at +1,915.6 ps.

.. list-table::
   :header-rows: 1

   * - Unit (register data pins)
     - Pins
     - Worst setup slack
   * - ``u_host_if`` (the CSR counters)
     - 13,118
     - +566.4 ps
   * - ``u_scrub``
     - 830
     - +760.0 ps
   * - ``u_route_lookup`` (trie, host table, long-prefix compare)
     - 165,239
     - +761.7 ps
   * - ``u_route_engine``
     - 153,663
     - +823.3 ps
   * - ``u_stats``
     - 303,204
     - +903.5 ps
   * - ``u_acl_walk``
     - 21,405
     - +968.2 ps
   * - ``u_nexthop``
     - 7,665
     - +971.5 ps
   * - ``u_fabric``
     - 6,347
     - +986.1 ps
   * - ``u_acl_leaf``
     - 42,773
     - +1,201.7 ps
   * - ``u_acl_cmd``
     - 2,188
     - +1,249.5 ps
   * - ``u_mem_inject``
     - 2,176
     - +1,308.3 ps
   * - ``u_key_intake``
     - 3,532
     - +1,362.7 ps
   * - ``u_result_out``
     - 1,272
     - +1,550.6 ps
   * - ``u_counter_exec``
     - 282
     - +1,692.1 ps
   * - Flops with generated names
     - 44
     - +1,704.0 ps
   * - ``u_reset_sync``
     - 6
     - +2,370.8 ps

The macro inputs of every memory meet with at least +1,230.3 ps: the trie banks from +1,230.3 ps
(level 7) to +1,379.5 ps (level 10), the 192-tile level-4 bank +1,277.8 ps, the trie root
+1,366.6 ps, the route result memory +1,350.6 ps, the host slot banks +1,326.6 ps or more, the
long-prefix golden copy +1,551.0 ps, the ACL lanes +1,294.4 ps or more, the ACL levels +1,476.4 ps
or more, the next-hop, group and member memories +1,490.2 ps or more, the allocator maps
+1,804.1 ps or more, the result FIFO +2,143.2 ps and the 1,536- and 384-tile counter banks
+2,024.6 ps. The report gives one line per memory and per unit.

.. list-table::
   :header-rows: 1

   * - Port group
     - Inputs to registers, depth
     - Registers to outputs, depth
   * - Key
     - +1,771.4 ps, 5 (``s_key_axis_tvalid`` to ``credit_count_q``)
     - +1,870.2 ps, 1
   * - Result
     - +1,550.6 ps, 9 (``m_result_axis_tready`` to ``head_q``)
     - +1,738.4 ps, 3
   * - Command
     - +1,756.3 ps, 5 (``s_cmd_axis_tvalid`` to ``last_count_q``)
     - +1,844.2 ps, 2
   * - Completion
     - +1,673.3 ps, 7 (``m_cpl_axis_tready`` to ``read_ptr_q``)
     - +1,827.5 ps, 1
   * - CSR
     - +1,779.9 ps, 5 (``s_csr_axil_wvalid`` to ``w_data_q``)
     - +1,821.6 ps, 2
   * - Interrupt
     - none
     - +1,881.9 ps, 1

No group has a path from an input to an output.

Host interface alone
~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_SIZE=small SYNTH_UNIT=uaru_host_if`` ran on commit 546a992, whose RTL is that of
b162fbf. The unit has 34,567 cells before placement and a worst setup slack of +1,100.0 ps at WC, in
the CSR block. ``m_cpl_axis_tready`` reaches IRQ_STATUS bit 3 through one AO22 cell at +1,907.1 ps
(513.5 ps at the flop's input, after the port's input delay of 500 ps). The port groups of the unit
are these.

.. list-table::
   :header-rows: 1

   * - Group
     - Inputs to registers, depth
     - Registers to outputs, depth
   * - Command
     - +1,742.5 ps, 5 (``s_cmd_axis_tvalid`` to ``last_count_q``)
     - +1,848.6 ps, 1
   * - Completion
     - +1,696.0 ps, 6 (``m_cpl_axis_tready`` to ``reserved_q``)
     - +1,833.0 ps, 1
   * - CSR
     - +1,779.3 ps, 5 (``s_csr_axil_wvalid`` to ``w_data_q``)
     - +1,816.1 ps, 2
   * - Interrupt
     - none
     - +1,881.9 ps, 1

Earlier whole-block runs
~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` on commit ffb0c03, the RTL before the response hold and the inject window, met by
+522.3 ps on the key counter's carry chain (1,402,397 cells, 3,337 macros, 5,416,970.3 um2), with
every other unit at +739.5 ps or more, every memory's macro inputs at +1,247.2 ps or more and every
port group at +1,551.9 ps or more. Yosys took 1 h 31 min and 7.2 GB there.

``make synth`` on the RTL of commit 24b409a, before the register resets, met by +583.3 ps on the
same counter path (1,396,511 cells, 3,337 macros), with every unit at +583.3 ps or more, every
memory's macro inputs at +1,248.3 ps or more and every port group at +1,550.6 ps or more. Yosys took
2 h 4 min and 7.0 GB there, with two unit layouts and a small-build synthesis beside it.

``make synth`` on the RTL of commit 9395878 met by +2.0 ps (1,392,602 cells). Its worst path
started at the input port ``m_result_axis_tready`` (500 ps input delay) and ran through the carry
chain of the 64-bit result counter into ``results_q[63]``, which is why the port handshakes are now
registered before the counters (CR-10). Every other unit had at least +696.8 ps there, and every
memory's macro inputs at least +1,232.5 ps. Three runs in between gave no figure: one on commit
6151359 stopped by hand after 3 h 5 min in ABC, one on commit 80ff6c4 killed out of memory after
2 h 12 min in ABC when two Icarus compiles of 5.5 GB started beside it, and one on commit 5963d1d
stopped after an hour because it could not finish in the working day. A whole-block run needs about
7 GB for Yosys and 1.7 GB for ABC for two hours or more, and must not share the machine with slang
(13 GB for the full design) or an Icarus compile of the small netlist (5.5 GB).

Key and result port paths
~~~~~~~~~~~~~~~~~~~~~~~~~

The neighbour takes 500 ps of the period at every port, so a port should pass through no more than a
handshake's few gates before its first register or after its last. The whole-block run showed
``m_result_axis_tready`` on the worst path, and we measured every path of the key and result ports
on the units alone at the small build (the flow's ``synth`` step with ``UARU_UNIT``), before and after
the changes below, with OpenSTA on the synthesized netlist at WC. Depth counts the cells on the path,
buffers and inverters included. In ``uaru_top`` the result tready reaches the intake as
``output_intake_release``, so that row is the intake's part of the same port's path.

We changed only the key intake, and L stays 56 with one key per clock:

- ``tvalid`` no longer enables the key number and bubble sequence counters. The next slot's numbers
  are counted on from the slot in stage 1, which holds the same values one cycle later.
- The limit on the credit count is compared for each possible next count before the handshakes are
  known, and the handshakes only choose one of the three results for the ready register.
- A copy of the ready register enables the capture registers, so neither ``tvalid`` nor the
  ``tready`` output carries their load. The copy has a slightly different enable, which keeps Yosys
  from merging it with the ready register.

.. list-table::
   :header-rows: 1

   * - Port
     - Path
     - Before, depth and slack
     - After, depth and slack
   * - ``s_key_axis_tvalid``
     - To its first register
     - 13, +1,059.2 ps (carry chain of the key counter)
     - 5, +1,666.8 ps (credit counter), 6 cells into the ready register
   * - ``s_key_axis_tdata``
     - To the capture registers
     - 2, +1,821.7 ps
     - 1, +1,853.9 ps
   * - ``s_key_axis_tready``
     - From the ready register
     - 3, +1,823.3 ps
     - 1, +1,954.7 ps
   * - ``output_intake_release``
     - To the credit counter and the ready register
     - 8, +1,546.3 ps
     - 4, +1,694.4 ps, 5 cells into the ready register
   * - ``m_result_axis_tready``
     - To the head registers of the result FIFO
     - 7, +1,578.0 ps
     - Unchanged
   * - ``m_result_axis_tready``
     - To ``output_intake_release``
     - 4, +1,282.5 ps
     - Unchanged
   * - ``m_result_axis_tvalid``
     - From its register
     - 4, +1,807.4 ps
     - Unchanged
   * - ``m_result_axis_tdata``
     - From head register 0
     - 0, +1,991.3 ps
     - Unchanged

``s_key_axis_tlast`` is not used and ``m_result_axis_tlast`` is tied to 1, so neither has a timed
path. The result port was left as it was. Its tready passes an AND for the pop, one gate for the
load choice, two fanout buffers and the enable multiplexer of the head registers. A version that chose
every head select before the pop was synthesized too and came out at 8 cells and +1,535.9 ps, so it
was not kept. The 4 cells after the ``tvalid`` register are an inverter and three buffers, because
the register also drives the pop logic. The result FIFO's RAM is behind the head registers and has
no path to either port.

Port groups of the small build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The report script was run on the small netlist of commit 80ff6c4, which has the port changes of the
CSR block, the completion stream, the command parser's length check and the key intake, but not the
command capture change below. It ran with the SDC of commit 5963d1d (port delays from the reference
register), so the ports see no clock latency before placement. Its port-group lines give the worst
path of each group at WC before placement:

.. list-table::
   :header-rows: 1

   * - Group
     - Inputs to registers
     - Registers to outputs
   * - Key
     - +1,771.4 ps, ``s_key_axis_tvalid`` into the credit count, 5 cells
     - +1,870.2 ps, the ready register, 1 cell
   * - Result
     - +1,550.6 ps, ``m_result_axis_tready`` into the head registers of the result FIFO, 9 cells
     - +1,738.4 ps, the ``tvalid`` register, 3 cells
   * - Command
     - +1,616.2 ps, ``s_cmd_axis_tvalid`` into the parser's command register, 9 cells
     - +1,855.5 ps, the ``tready`` logic, 2 cells
   * - Completion
     - +1,690.4 ps, ``m_cpl_axis_tready`` into the reservation count, 6 cells
     - +1,833.0 ps, the ``tvalid`` register, 1 cell
   * - CSR
     - +1,779.9 ps, ``s_csr_axil_wvalid`` into the write data register, 5 cells
     - +1,816.4 ps, the ``arready`` logic, 2 cells
   * - Interrupt
     -
     - +1,881.9 ps, the ``irq`` register, 1 cell

No group has a path from an input straight to an output. On the netlist of commit 61f348a, before the
port changes, the result group was at +262.5 ps with 27 cells (the CSR result counter), the key group
at 20 cells, the CSR read address at 13 cells and the completion data at 12 cells (with the former
SDC, whose 100 ps of port latency those figures include). None of these paths remains.

Two groups still pass 9 cells, most of them fanout buffers. ``s_cmd_axis_tvalid`` enabled about 636
command flops of the parser. The parser now loads its beat slot in every cycle in which the port is
ready, whatever ``tvalid`` is, so ``tvalid`` reaches only its few control flops. In the whole-block
run of commit ffb0c03 the command group's worst input path is +1,777.0 ps through 4 cells.
``m_result_axis_tready`` still passes the pop, the load choice, fanout
buffers and the enable multiplexers of the result FIFO's head registers. A skid register on the
result port would confine it to one register. That is not done, and the path is listed in the
README.

The key intake alone at full size (commit f5b4475, the flow's ``synth`` step with
``UARU_UNIT=uaru_key_intake`` and the report script) has 15,423 cells and a worst setup slack of
+1,329.2 ps at WC before placement.

The small netlist of commit 61f348a showed one more path, since removed. ``uaru_route_host`` kept
``found_way_q`` and ``found_slot_q`` in its reset block without a reset value, so synthesis made the
synchronized reset a data input of their enables, and the unbuffered reset net of 21,155 loads gave
-122,840.4 ps before placement. Both flops now have a reset value.

Registered macro pins
~~~~~~~~~~~~~~~~~~~~~

The SRAM wrappers now drive every macro pin from a register. Each copy of the address and write
enable reaches at most 16 tiles, each row has its own chip enable, each column's write data is
copied per 16 rows, and the read side uses a one-hot row select per tile. The copies are written
from ``always_ff`` blocks with the ``keep`` attribute, because Yosys otherwise merges identical flops
back into one (a first run of ``uaru_stats`` showed one address flop driving 1,537 loads). Callers
present the address one stage before the access stage, so L is now 56.

The units below were synthesized alone at full size with ``UARU_UNIT`` on this RTL, before
placement, at WC.

.. list-table::
   :header-rows: 1

   * - Unit, full size
     - Standard cells
     - Macros
     - Worst setup slack
     - Worst path
   * - ``uaru_nexthop``
     - 14,428
     - 66 fakeram7_2048x39
     - +950.0 ps
     - Input port through the slot sequence compare into the group bank's address pin registers.
       ECMP multiply with the correction in front +1,232.5 ps, member add +1,628 ps.
   * - ``uaru_result_out``
     - 4,137
     - 2 fakeregfile_64x64
     - +1,578.0 ps
     -
   * - ``uaru_acl_walk``
     - 112,876
     - 32 fakeram7_2048x39, 2 fakeram7_128x64
     - +942.3 ps
     - Input port through the perform decision into a bank's pin-register enable. The child address
       into the next bank's pin registers +1,194.5 ps, macro inputs +2,226.6 ps.
   * - ``uaru_acl_leaf``
     - 122,628
     - 112 fakeram7_2048x39
     - +1,074.6 ps
     - Input port through the perform decision. Lane address pin registers +1,135.3 ps, macro
       inputs +1,894.1 ps, correction into the field compares +1,619.0 ps, priority select
       +1,705.6 ps.
   * - ``uaru_long_prefix``
     - 364,011
     - 3 fakeram7_128x64 (golden copy)
     - +1,042.2 ps
     - Input port of the head into the array's write register. The compare with two select levels
       has +1,375 ps and the key's sample of the corrected entries +1,592 ps. Run with the first
       wrapper version, before the ``keep`` change.
   * - ``uaru_stats``
     - 116,336
     - 1,920 fakeregfile_128x64
     - -12,456.8 ps, before the ``keep`` change
     - The merged pin registers above. The read multiplexer of the 512-row next-hop bank takes
       462 ps to the group register and 698 ps from it through the syndrome, and the forwarding
       mux, correction and 32-bit add have +1,419.0 ps. The unit was not run alone again; in the
       whole-block run above it has +942.9 ps.

The ``uaru_stats`` run needed ``SYNTH_MEMORY_MAX_BITS=8192`` because the unpacked copy arrays of the
first wrapper version were taken for a memory. The copies are packed arrays now, and a Yosys run of a
64-row register-file bank shows every copy as its own flop, and the whole-block run above
synthesizes it without that setting.

``make synth`` of the whole block was started on the RTL before this change and stopped after 23
minutes at the flow's memory check: the MEM_READ mask case of ``uaru_table_writer`` had become a ROM of
64 words of 523 bits. The table writer now builds the masks from widths. The second run, on the
registered-pin RTL with the table writer fixed, is the whole-block run above.

Perform decision a stage ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run on the RTL with the perform decision one stage ahead, the registered head
copies, the two-step error log pick and the pipelined allocator pick. It took 1 h 30 min of wall
time for Yosys on the shared machine. Three units were also synthesized alone at full size from
the same configuration (``UARU_UNIT``), with the report script. All figures are before placement,
so no high-fanout net is buffered yet.

.. list-table::
   :header-rows: 1

   * - Build
     - Standard cells
     - Macros
     - Worst setup slack at WC
   * - Full, ``uaru_top``
     - 594,138 (78,600 um2)
     - 1,026 (3,376,771 um2)
     - -6,141.1 ps, total -46,044 ns
   * - Full, ``uaru_route_lookup``
     - 166,117
     - 926
     - -5,960.9 ps
   * - Full, ``uaru_fabric``
     - 42,345
     - 0
     - +1,129.4 ps

The macros are 992 fakeram7_2048x39, 30 fakeram7_128x64, 2 fakeram7_256x256 and 2
fakeregfile_64x64. The report names the worst path into each group below (full ``uaru_top``).

.. list-table::
   :header-rows: 1

   * - Group
     - Worst slack
     - Path
   * - Perform decision registers (``maint_hit_s0``)
     - +1,436.8 ps
     - Head copy ``min_seq`` through the 16-bit sequence compare
   * - Error log, 44 ports
     - +1,165.2 ps
     - Queue write pointer to an entry
   * - Buddy allocators
     - +988.8 ps
     - ``pick_order_q`` through the order select to ``group_q``
   * - Trie level 4 macro inputs
     - -4,280.4 ps
     - Child address: 0.58 ns of add and select, then one cell driving ``addr_in`` of all 192 tiles
       (960 fF, 6.15 ns unbuffered)
   * - Route result macro inputs
     - -6,141.1 ps
     - The worst path of the build, below
   * - Route result address (unit build)
     - -4,298.6 ps
     - Best-match entry add, 0.66 ns, then the same 192-tile net

The path that failed by 6,149 ps before, from the arbiter's ``min_seq`` through a memory's perform
decision to the macro enables, is gone. The decision now ends at a register with 1.4 ns to spare,
and the perform register reaches the macro pins through one mux level (0.28 ns before the
tile net in the unit build).

The worst path of this run starts at the init engine's ``active`` bit, goes through the init
gating of a memory to a select net of fanout 195 (962 fF, 6.1 ns unbuffered), and ends at the
``ce_in`` pins of the route result macros. The RTL was changed after this run: each memory now
registers the init bus, and the lookup read enable is no longer gated by init or by the perform
register, which the checker shows can never meet it. That change is in the whole-block run
above. ``uaru_route_lookup`` was synthesized alone again with it:

.. list-table::
   :header-rows: 1

   * - ``uaru_route_lookup``, full size
     - Before
     - After
   * - Standard cells
     - 166,117
     - 170,037
   * - Worst setup slack at WC
     - -5,960.9 ps
     - -5,831.1 ps
   * - Total negative slack at WC
     - -44,621 ns
     - -17,807 ns
   * - Worst path
     - Init bus through the range compare to a 193-load select net
     - ``init_write_q`` straight into a 194-load write enable net
   * - Trie level 4 macro inputs
     - -4,510.7 ps
     - -5,277.1 ps, from ``init_write_q`` through one NAND2 into 193 loads
   * - Route result macro inputs
     - -5,960.9 ps
     - -4,365.2 ps, the best-match add (0.66 ns) into a 192-load address net
   * - Perform decision registers
     - +1,485.9 ps
     - +1,481.7 ps

After the change the enables and the init path start at a register of the memory with one gate
in front of the tile net, so the worst slack is now set by the load of that net alone.

Every remaining violation is a single cell driving one address or select bit into all tiles of a
bank (192 tiles at 960 fF for the 64K-word banks), which the flow buffers only after placement.
The logic in front of these nets takes at most 0.7 ns, so we expect the paths to close once the
nets are buffered, but no placed run has shown it.

Layout of the units
~~~~~~~~~~~~~~~~~~~

Every unit of ``uaru_top`` was synthesized alone at the small build (the flow's ``synth`` step with
``UARU_UNIT``) on commit 58e5434 to plan the layouts. The counts are after synthesis, before any
buffering.

.. list-table::
   :header-rows: 1

   * - Unit, small build
     - Standard cells
     - Macros
     - Pins
   * - ``uaru_counter_exec``
     - 1,734
     - 0
     - 2,399
   * - ``uaru_scrub``
     - 2,424
     - 0
     - 1,313
   * - ``uaru_result_out``
     - 4,142
     - 2 fakeregfile_64x64
     - 264
   * - ``uaru_acl_cmd``
     - 5,062
     - 0
     - 1,366
   * - ``uaru_mem_inject``
     - 6,590
     - 0
     - 1,882
   * - ``uaru_nexthop``
     - 12,288
     - 2 fakeram7_2048x39, 1 fakeram7_128x64
     - 1,773
   * - ``uaru_key_intake``
     - 15,591
     - 0
     - 3,947
   * - ``uaru_host_if``
     - 33,486
     - 0
     - 7,426
   * - ``uaru_stats``
     - 41,119
     - 30 fakeregfile_128x64
     - 1,534
   * - ``uaru_fabric``
     - 42,877
     - 0
     - 8,365
   * - ``uaru_acl_walk``
     - 111,709
     - 24 fakeram7_256x32, 2 fakeram7_128x64
     - 2,498
   * - ``uaru_route_engine``
     - 121,309
     - 2 fakeregfile_128x64
     - 2,330
   * - ``uaru_acl_leaf``
     - 124,477
     - 72 fakeram7_128x64
     - 2,113
   * - ``uaru_route_lookup``
     - 215,471
     - 13 fakeram7_256x256, 48 fakeram7_64x28, 6 fakeram7_256x32
     - 3,991

The host interface and the key intake now pass the flow's memory check, because the intake profiles
cross between them as a packed array. Six units are above 40,000 cells at the small build, and
they are laid out as their sub-modules instead (next section).

Layout units of the large units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``uaru_fabric``, ``uaru_acl_walk``, ``uaru_route_engine``, ``uaru_acl_leaf``,
``uaru_route_lookup`` and ``uaru_stats`` are laid out as their sub-modules, which replace them in
``PNR_UNITS``. A unit named ``module.variant`` is the module built with one set of parameters, in
most cases those of one of its instances (``VERILOG_TOP_PARAMS`` in ``syn/config.mk``, given as
package names so that they follow the build size). Where the instances of a module differ only in
their parameters, the largest one stands for the others. Two sub-modules are still above 40,000
cells at the small build, so the host table is laid out as one of its slot banks and the long-prefix
array at a reduced size (see below). The counts below are standard cells after the flow's ``synth``
step at the small build, one run per piece, on commit 80ff6c4 except ``uaru_ecc_ram.host_slot`` and
``uaru_long_prefix_array.half``, which ran on commit 67fbd18. A piece built alone keeps logic that a
flat build of its parent shares between instances, so the pieces add up to more than the parent.

.. list-table::
   :header-rows: 1

   * - Parent
     - Layout unit
     - Stands for
     - Cells
     - Macros
   * - ``uaru_route_lookup``
     - ``uaru_trie_root``, ``uaru_trie_level.l2``
     - level-1 logic; the ten trie levels (level 2 is the largest)
     - 4,660; 5,663
     - none
   * -
     - ``uaru_ecc_ram.trie_root``, ``uaru_ecc_ram.trie_l4``
     - the root bank; the ten node banks (level 4 has two tiles, the others one)
     - 7,333; 7,143
     - 2 fakeram7_256x256 each
   * -
     - ``uaru_ecc_ram.route_result``, ``uaru_route_result``
     - the result bank and its logic
     - 3,325; 3,381
     - 6 fakeram7_256x32; none
   * -
     - ``uaru_ecc_ram.host_slot``
     - the eight host slot banks
     - 4,724
     - 6 fakeram7_64x28
   * -
     - ``uaru_ecc_ram.lp_golden``, ``uaru_long_prefix_array.half``, ``uaru_long_prefix_select``,
       ``uaru_long_prefix_repair``
     - the long-prefix golden copy (flops), compare array at half its entries, select tree and repair
     - 20,370; 24,903; 1,828; 1,702
     - none
   * - ``uaru_acl_walk``
     - ``uaru_acl_walk_level.l8``, ``uaru_ecc_ram.acl_root``, ``uaru_ecc_ram.acl_node``
     - the nine cut levels (levels 2 to 8 are the same logic); the root bank; the eight node banks
     - 9,592; 3,366; 2,877
     - none; 2 fakeram7_128x64; 3 fakeram7_256x32
   * - ``uaru_acl_leaf``
     - ``uaru_ecc_ram.acl_lane``, ``uaru_acl_leaf_lane``, ``uaru_acl_leaf_select``
     - the eight lane banks; the eight lane compares; the priority select
     - 11,905; 3,126; 6,438
     - 9 fakeram7_128x64; none; none
   * - ``uaru_route_engine``
     - ``uaru_buddy_alloc.l4``, ``uaru_reclaim_queue``, ``uaru_route_control``, ``uaru_route_walk``,
       ``uaru_route_copy``, ``uaru_route_host``, ``uaru_route_lp``, ``uaru_route_dispatch``
     - the eleven allocators (the level-4 one of 512 words is the largest) and the engine's parts
     - 6,468; 14,298; 22,272; 12,367; 11,859; 6,228; 3,753; 2,527
     - 2 fakeregfile_128x64 in ``uaru_route_host``
   * - ``uaru_stats``
     - ``uaru_counter_bank.next_hop``, ``uaru_counter_bank.rule``
     - the two counter banks
     - 21,882; 20,936
     - 24 and 6 fakeregfile_128x64
   * - ``uaru_fabric``
     - ``uaru_maint_arbiter``, ``uaru_error_log``, ``uaru_init_engine``
     - the fabric's three parts
     - 19,943; 23,265; 251
     - none

The pieces leave out the logic of their parents outside any sub-module: about 10,500 cells of the
route lookup unit (head copy, root slot delay, the OR of the memory returns and the long-prefix match
delay), 8,006 of the leaf matcher, 5,158 of the walker, about 3,750 of the route engine and 664 of the
statistics unit. No module holds that logic, so it has no layout of its own.

The host table had 41,778 cells with its 48 macros. Its eight slot banks are the same
``uaru_ecc_ram`` with the same depth and word and differ only in their memory name, so
``uaru_ecc_ram.host_slot`` (the bank of ``MEM_HOST_SLOT0``) stands for all of them. The layout leaves
out the rest of the table, about 4,000 cells: the key and bucket delay lines, the slot compares, the
slot select, the OR of the bank returns, the match delay and the bucket hash. The same hash module
is part of ``uaru_route_host``, which has a layout of its own. The path from a bank's read register
into the slot compares is timed only by the whole-block synthesis.

The long-prefix array had 46,071 cells, and it has no sub-module but its SECDED encoder and
decoders, so it cannot be split. Its entry count is a parameter (``Entries``) whose default is
``LongPrefixEntries``, and ``uaru_long_prefix_array.half`` sets it to half of that, 8 entries at the
small build. Every entry has the same flops, decoder, key sample registers and compare, so the eight
that remain stand for the others. The variant leaves out:

- the other 8 entries with their decoders, key sample registers and compares, 21,168 cells by the
  two counts above
- half the load on the write registers, the key inputs and the key sample enable, which reach every
  entry, so those nets are shorter and lighter than in the whole array
- half the inputs of the maintenance read multiplexer, whose select is one bit narrower

In the variant, maintenance addresses from 8 to 15 are out of range and read as zero. No test
simulates the variant.

Two limits of this split:

- A bank and the logic that reads it are separate layout units in the trie levels, the ACL levels and
  the leaf lanes. The corrected read word crosses from the bank's read register into the level's
  logic in one cycle, and each side is checked only against the 500 ps port budget, so both sides
  can pass while the whole path does not fit in the period. The whole-block synthesis times that
  path before placement.
- The pieces laid out so far are in the next section.

Layouts with the current SDC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows below ran with the steps of ``make pnr`` for one unit (``finish`` and then the check) and
``NUM_CORES=2``, two or three at a time beside a whole-block synthesis, a small-build synthesis, the
gate-level test and a CI run, at a load average of up to 30. The commit is the one whose RTL and
``syn/config.mk`` the run read. The RTL of each unit is the same on every later commit, except where
a row says so. We checked this with ``git diff`` over the files of each unit's module tree between
its row's commit and the current RTL: the only later changes to those files are a whitespace-only
Verible reformat, after which every file's token text is unchanged, and a comment in
``uaru_mem_inject``. The change to ``uaru_maint_arbiter`` was laid out again in its own row. Slack is with the extracted parasitics, and wall time and peak memory are for the
whole ``finish`` run, from ``/usr/bin/time -v``.

.. list-table::
   :header-rows: 1

   * - Unit, small build
     - Commit
     - Standard cells
     - Macros
     - Core area, utilization
     - Setup slack WC, BC
     - Hold slack WC, BC
     - DRC
     - Hold buffers
     - Wall time, peak memory
     - Result
   * - ``uaru_init_engine``
     - 24b409a
     - 381
     - none
     - 130.4 um2, 37.1 %
     - +1,755.9 ps, +1,892.1 ps
     - +32.0 ps, +20.0 ps
     - 0
     - 0
     - 4 min, 1.2 GB
     - Passed
   * - ``uaru_counter_exec``
     - fa747e7
     - 2,102
     - none
     - 3,839.6 um2, 5.2 %
     - +1,439.5 ps, +1,741.4 ps
     - +49.2 ps, +34.9 ps
     - 0
     - 0
     - 10 min, 2.1 GB
     - Passed
   * - ``uaru_long_prefix_select``
     - 24b409a
     - 2,170
     - none
     - 718.8 um2, 34.5 %
     - +1,118.9 ps, +1,603.3 ps
     - +4.1 ps, +9.2 ps
     - 0
     - 0
     - 11 min, 1.7 GB
     - Passed
   * - ``uaru_long_prefix_repair``
     - 24b409a
     - 2,254
     - none
     - 1,733.4 um2, 13.9 %
     - +1,382.7 ps, +1,727.1 ps
     - +28.8 ps, +21.1 ps
     - 0
     - 0
     - 12 min, 1.8 GB
     - Passed. Its entry register reset and its pin layers changed after it
   * - ``uaru_long_prefix_repair``
     - 2b4dd4a
     - 2,266
     - none
     - 693.0 um2, 34.8 %
     - +1,407.5 ps, +1,730.4 ps
     - +35.7 ps, +20.4 ps
     - 0
     - 0
     - 12 min, 1.6 GB
     - Passed on the RTL of commit 2b4dd4a, which is that of the release, pins on M4 to M7
   * - ``uaru_scrub``
     - fa747e7
     - 3,658
     - none
     - 1,281.8 um2, 38.0 %
     - +1,029.7 ps, +1,327.1 ps
     - +27.8 ps, +18.0 ps
     - 0
     - 0
     - 13 min, 1.9 GB
     - Passed
   * - ``uaru_route_result``
     - c1a57dd
     - 3,777
     - none
     - 1,826.8 um2, 33.2 %
     - +1,359.6 ps, +1,681.8 ps
     - +23.6 ps, +21.2 ps
     - 0
     - 0
     - 12 min, 2.2 GB
     - Passed
   * - ``uaru_route_dispatch``
     - 24b409a
     - 3,855
     - none
     - 2,087.0 um2, 25.0 %
     - +1,089.9 ps, +1,382.7 ps
     - +25.3 ps, +16.9 ps
     - 0
     - 0
     - 14 min, 2.3 GB
     - Passed
   * - ``uaru_acl_leaf_lane``
     - c1a57dd
     - 3,931
     - none
     - 1,336.5 um2, 35.2 %
     - +1,357.6 ps, +1,695.5 ps
     - +50.3 ps, +35.0 ps
     - 0
     - 0
     - 12 min, 2.1 GB
     - Passed
   * - ``uaru_route_lp``
     - 4efcb4e
     - 4,275
     - none
     - 1,810.6 um2, 32.7 %
     - +1,313.1 ps, +1,662.7 ps
     - +40.9 ps, +30.8 ps
     - 0
     - 0
     - 16 min, 2.3 GB
     - Passed
   * - ``uaru_result_out``
     - 2b4dd4a
     - 4,649
     - 2 fakeregfile_64x64
     - 3,644.8 um2, 31.8 %
     - +1,133.4 ps, +1,319.6 ps
     - +42.9 ps, +18.0 ps
     - 0
     - 280
     - 24 min, 3.0 GB
     - Passed
   * - ``uaru_trie_root``
     - 4efcb4e
     - 5,614
     - none
     - 2,191.9 um2, 33.6 %
     - +328.3 ps, +963.4 ps
     - +33.9 ps, +24.5 ps
     - 0
     - 36
     - 15 min, 2.6 GB
     - Passed
   * - ``uaru_acl_cmd``
     - fa747e7
     - 6,523
     - none
     - 2,560.1 um2, 35.1 %
     - +1,283.2 ps, +1,639.5 ps
     - -0.2 ps, +12.0 ps
     - 0
     - 0
     - 21 min, 2.9 GB
     - Failed, hold at WC (first attempt, before the 20 ps hold margin)
   * - ``uaru_acl_cmd``
     - 2b4dd4a
     - 6,526
     - none
     - 2,560.1 um2, 35.1 %
     - +1,273.8 ps, +1,635.4 ps
     - +49.7 ps, +30.6 ps
     - 0
     - 3
     - 31 min, 3.4 GB
     - Passed at the second attempt
   * - ``uaru_trie_level.l2``
     - 4efcb4e
     - 6,840
     - none
     - 2,760.6 um2, 32.9 %
     - +310.4 ps, +948.4 ps
     - +41.2 ps, +25.9 ps
     - 0
     - 28
     - 22 min, 3.1 GB
     - Passed
   * - ``uaru_route_host``
     - 031d29b
     - 6,893
     - 2 fakeregfile_128x64
     - 4,837.5 um2, 31.3 %
     - +1,311.9 ps, +1,675.4 ps
     - +23.8 ps, +8.6 ps
     - 0
     - 49
     - 37 min, 3.7 GB
     - Passed
   * - ``uaru_acl_leaf_select``
     - 031d29b
     - 7,099
     - none
     - 2,921.8 um2, 32.7 %
     - +1,235.4 ps, +1,656.2 ps
     - +49.0 ps, +30.2 ps
     - 0
     - 0
     - 30 min, 3.2 GB
     - Passed
   * - ``uaru_mem_inject``
     - fa747e7
     - 7,919
     - none
     - 3,039.8 um2, 33.8 %
     - +1,140.1 ps, +1,604.1 ps
     - +43.8 ps, +27.6 ps
     - 0
     - 1
     - 32 min, 3.5 GB
     - Passed
   * - ``uaru_route_copy``
     - 031d29b
     - 11,722
     - none
     - 5,405.3 um2, 30.9 %
     - +1,222.9 ps, +1,599.0 ps
     - +37.3 ps, +19.9 ps
     - 0
     - 0
     - 54 min, 5.1 GB
     - Passed
   * - ``uaru_reclaim_queue``
     - 031d29b
     - 13,683
     - none
     - 6,443.4 um2, 30.5 %
     - +651.4 ps, +1,214.8 ps
     - +20.8 ps, +16.4 ps
     - 0
     - 0
     - 50 min, 5.5 GB
     - Passed
   * - ``uaru_ecc_ram.acl_node``
     - 328e5ac
     - 3,697
     - 3 fakeram7_256x32
     - 4,796.2 um2, 31.1 %
     - +1,145.4 ps, +1,605.6 ps
     - +38.3 ps, +10.3 ps
     - 0
     - 190
     - 18 min, 2.6 GB
     - Passed
   * - ``uaru_ecc_ram.acl_root``
     - 328e5ac
     - 4,382
     - 2 fakeram7_128x64
     - 3,944.1 um2, 31.8 %
     - +1,141.0 ps, +1,606.8 ps
     - +35.9 ps, +14.1 ps
     - 0
     - 271
     - 22 min, 3.4 GB
     - Passed. Its router was stopped by us once to free memory, and the wall time counts from its
       restart
   * - ``uaru_ecc_ram.route_result``
     - 328e5ac
     - 4,446
     - 6 fakeram7_256x32
     - 8,556.6 um2, 30.8 %
     - +1,210.9 ps, +1,612.5 ps
     - +43.2 ps, +18.2 ps
     - 0
     - 185
     - 32 min, 4.0 GB
     - Passed. Its router was stopped by us once to free memory, and the wall time counts from its
       restart
   * - ``uaru_ecc_ram.host_slot``
     - 328e5ac
     - 6,216
     - 6 fakeram7_64x28
     - 4,012.2 um2, 32.5 %
     - +1,090.6 ps, +1,577.6 ps
     - +34.0 ps, +22.2 ps
     - 0
     - 381
     - 30 min, 3.2 GB
     - Passed at the second attempt. The router of the first was killed by the kernel out of memory
       at 2.7 GB, and the wall time counts from the restart
   * - ``uaru_nexthop``
     - 328e5ac
     - 13,762
     - 1 fakeram7_128x64, 2 fakeram7_2048x39
     - 18,075.5 um2, 50.8 %
     - +785.0 ps, +1,456.8 ps
     - +30.7 ps, +10.3 ps
     - 0
     - 522
     - 128 min, 6.8 GB
     - Passed. The wall time includes about 30 minutes with its router held stopped while memory ran
       short
   * - ``uaru_key_intake``
     - 328e5ac
     - 18,696
     - none
     - 7,164.8 um2, 33.9 %
     - +1,111.9 ps, +1,623.7 ps
     - +27.5 ps, +26.5 ps
     - 0
     - 0
     - 99 min, 6.7 GB
     - Passed
   * - ``uaru_host_if``
     - b162fbf
     - 44,094
     - none
     - 16,600.8 um2, 34.8 %
     - +904.0 ps, +1,470.5 ps
     - +28.2 ps, +22.5 ps
     - 0
     - 4
     - 40 min, 17.6 GB
     - Passed at the third attempt, alone on the machine with eight cores. The peak is the
       detailed router's, which finished in 21 minutes
   * - ``uaru_buddy_alloc.l4``
     - ffb0c03
     - 6,356
     - none
     - 2,898.5 um2, 30.7 %
     - +1,267.6 ps, +1,410.2 ps
     - +29.0 ps, +23.4 ps
     - 0
     - 0
     - 13 min, 3.9 GB
     - Passed at the second attempt, with ``NUM_CORES=4`` beside a whole-block synthesis
   * - ``uaru_ecc_ram.trie_l4``
     - ffb0c03
     - not kept
     - 2 fakeram7_256x256
     - 21,996.1 um2, 30.7 %
     - +628.0 ps, +1,305.4 ps
     - +19.4 ps, +3.3 ps
     - 0
     - 548
     - 20 min, 7.9 GB
     - Passed at the second attempt, with ``NUM_CORES=4`` beside a whole-block synthesis. Its
       cell area was 1,165.3 um2 without the macros (5,586.0 um2); the check's report with the cell
       count was lost with the machine
   * - ``uaru_acl_walk_level.l8``
     - ffb0c03
     - 9,607
     - none
     - 4,143.2 um2, 31.1 %
     - +220.9 ps, +880.8 ps
     - +30.3 ps, +20.2 ps
     - 0
     - 9
     - 17 min, 4.5 GB
     - Passed at the first attempt, with ``NUM_CORES=3`` beside one other layout
   * - ``uaru_ecc_ram.acl_lane``
     - ffb0c03
     - 17,490
     - 9 fakeram7_128x64
     - 16,761.2 um2, 32.5 %
     - +792.3 ps, +1,418.1 ps
     - +43.4 ps, +26.1 ps
     - 0
     - 2,911
     - 33 min, 9.5 GB
     - Passed at the first attempt, with ``NUM_CORES=3`` beside one other layout
   * - ``uaru_route_walk``
     - ffb0c03
     - 14,846
     - none
     - 6,071.8 um2, 34.1 %
     - +534.7 ps, +1,360.3 ps
     - +41.4 ps, +25.8 ps
     - 0
     - 5
     - 38 min, 6.0 GB
     - Passed at the first attempt, with ``NUM_CORES=3`` beside one other layout
   * - ``uaru_ecc_ram.trie_root``
     - ffb0c03
     - 8,912
     - 2 fakeram7_256x256
     - 22,148.6 um2, 30.5 %
     - +948.7 ps, +1,487.2 ps
     - +44.8 ps, +5.2 ps
     - 0
     - 30
     - 41 min, 6.7 GB
     - Passed at the third attempt, ``NUM_CORES=3`` beside one other layout. The first was stopped and
       the second cut off with the machine
   * - ``uaru_counter_bank.rule``
     - ffb0c03
     - 21,913
     - 6 fakeregfile_128x64
     - 16,185.9 um2, 31.0 %
     - +772.5 ps, +1,382.5 ps
     - +41.9 ps, +9.9 ps
     - 0
     - 257
     - 61 min, 10.1 GB
     - Passed at the first attempt, ``NUM_CORES=3`` beside two other layouts
   * - ``uaru_counter_bank.next_hop``
     - 88e7c49
     - 25,506
     - 24 fakeregfile_128x64
     - 33,431.9 um2, 31.0 %
     - +760.4 ps, +1,413.6 ps
     - +36.6 ps, +18.4 ps
     - 0
     - 836
     - about 75 min, 14.6 GB
     - Passed at the third attempt, ``NUM_CORES=4``. The second attempt ran to global routing and
       we stopped its detailed router at 14.4 GB in the second iteration (680 violations open) to
       make room for other runs. The third took that run's global routing and routed it in 30 min
       beside a small-build synthesis. The counter bank's RTL is the same on every commit since
       ffb0c03
   * - ``uaru_maint_arbiter``
     - 7ea4c33
     - 21,582
     - none
     - 8,195.9 um2, 34.6 %
     - +887.6 ps, +1,348.7 ps
     - +30.3 ps, +20.1 ps
     - 0
     - 579
     - 91 min, 7.9 GB
     - Passed, ``NUM_CORES=2`` beside the whole-block synthesis and another layout, on the RTL with
       the response hold and the inject window. We held its router stopped for about 18 minutes of
       that time while memory ran short. The RTL of commit ffb0c03 had passed at the first attempt
       with +898.9 ps and +29.2 ps at WC
   * - ``uaru_ecc_ram.lp_golden``
     - ffb0c03
     - 20,175
     - none
     - 9,358.8 um2, 30.7 %
     - +962.9 ps, +1,500.8 ps
     - +25.0 ps, +17.3 ps
     - 0
     - 0
     - 66 min, 7.5 GB
     - Passed at the first attempt, ``NUM_CORES=2`` beside two other layouts
   * - ``uaru_long_prefix_array.half``
     - ffb0c03
     - 25,170
     - none
     - 11,927.9 um2, 31.0 %
     - +676.9 ps, +1,123.4 ps
     - +44.3 ps, +27.8 ps
     - 0
     - 1
     - 46 min, 10.5 GB
     - Passed at the second attempt, ``NUM_CORES=3`` beside one other layout
   * - ``uaru_route_control``
     - ffb0c03
     - 25,031
     - none
     - 8,641.7 um2, 33.2 %
     - +636.0 ps, +1,447.3 ps
     - +35.3 ps, +17.0 ps
     - 0
     - 108
     - 46 min, 8.9 GB
     - Passed at the first attempt, ``NUM_CORES=3`` beside one other layout

The first attempt of ``uaru_acl_cmd`` met hold with the estimated parasitics after global routing,
so no buffer was inserted, and missed it by 0.2 ps at WC with the extracted ones. The flow now
repairs hold to +20 ps (``HOLD_SLACK_MARGIN``), and the second attempt passed.

The rows on commit 328e5ac ran the same steps split in two, the flow up to global routing
(``grt``) and then ``finish``, so that the detailed router started only when enough memory was free.
They shared the machine with the whole-block synthesis of the same commit, a CI run on two cores and
up to four other layouts. Their wall time is the sum of both parts without the wait. The next-hop
row includes about 30 minutes in which we held its router stopped while memory ran short.

37 of the 38 layout units have passed with the current SDC, the next-hop unit among them with its
tall core at 50 %, whose router peaked at 6.8 GB where the square core of its earlier attempts took
more than 9 GB. The rows on commit ffb0c03 ran two or three at a time with ``NUM_CORES`` 2 or 3,
beside test runs of up to eight other jobs.

The host interface passed on the RTL with the bad-command interrupt set at the handover, on the
smaller core (30 %, pins on M4 to M7) of its attempt before. That attempt had met setup and hold
after global routing, and we stopped its detailed router after an hour at 12.3 GB, half way through
its first iteration, while other layouts and a synthesis shared the machine. Alone on the machine,
the router needed 17.6 GB and finished in 21 minutes. So the host interface needs about 18 GB and
cannot share the machine with another large run.

This one has not passed:

- ``uaru_error_log`` (23,300 cells), a miss after two attempts. The kernel killed the detailed
  router of its first attempt out of memory at 6.0 GB. Its second attempt met setup and hold after
  global routing (+646.9 ps clock slack in the estimate, its best figure), and we stopped it in the
  second iteration of the detailed router with 8,854 violations open.

The detailed router needs more memory on the larger units than the die-area fit further below
predicts: 6.0 GB to 10.5 GB on the units of 20,000 to 25,000 cells above, 14.6 GB on the next-hop
counter bank and 17.6 GB on the host interface. A unit of this size needs the machine to itself or
one other small layout beside it.

Earlier layouts
~~~~~~~~~~~~~~~

The layouts below ran with the steps of ``make pnr`` for one unit (``finish`` and then the check).
The first six ran two at a time with ``NUM_CORES=2`` on a shared machine at a load average of 25 to
55. The runs of ``uaru_nexthop`` and ``uaru_stats`` ran one at a time with ``NUM_CORES=3``, beside a
whole-block synthesis and other jobs, at a load average of 3 to 27. Slack is with the extracted
parasitics where a run reached the end. Wall time and peak memory are for the whole ``finish`` run,
measured with ``/usr/bin/time -v``, and were not recorded for the first six rows.

.. list-table::
   :header-rows: 1

   * - Unit, small build
     - Commit
     - Standard cells
     - Macros
     - Core area, utilization
     - Setup slack WC, BC
     - Hold slack WC, BC
     - DRC
     - Hold buffers
     - Wall time, peak memory
     - Result
   * - ``uaru_result_out``
     - 58e5434
     - 4,461
     - 2 fakeregfile_64x64
     - 3,644.8 um2, 31.4 %
     - +1,132.3 ps, +1,369.5 ps
     - +20.1 ps, +0.1 ps
     - 0
     - 99
     - Not recorded
     - Passed
   * - ``uaru_scrub``
     - 58e5434
     - 3,694
     - 0
     - 1,281.8 um2, 38.2 %
     - +1,042.2 ps, +1,290.7 ps
     - +13.1 ps, +18.9 ps
     - 0
     - 36
     - Not recorded
     - Passed
   * - ``uaru_counter_exec``
     - 9d2257d
     - 2,102
     - 0
     - 3,839.6 um2, 5.2 %
     - +1,451.5 ps, +1,705.7 ps
     - +45.7 ps, +8.2 ps
     - 0
     - 0
     - Not recorded
     - Passed at the second attempt. The first stopped at pin placement at 30 % utilization
       (2,399 pins for 1,160 places), so the core was sized for the pins.
   * - ``uaru_mem_inject``
     - 58e5434
     - 8,171
     - 0
     - 3,039.8 um2, 34.4 %
     - +1,055.7 ps, +1,623.2 ps
     - +23.2 ps, +37.1 ps
     - 0
     - 245
     - Not recorded
     - Passed at the second attempt. The first was killed by the kernel out of memory in detailed
       routing, while other jobs filled the machine, and the second resumed at detailed routing.
   * - ``uaru_acl_cmd``
     - 9d2257d
     - 6,602
     - 0
     - 2,584.8 um2, 35.0 %
     - +1,360.3 ps, +1,637.5 ps
     - +21.5 ps, +16.6 ps
     - 0
     - 1
     - Not recorded
     - Passed
   * - ``uaru_key_intake``
     - ccf6076
     - 19,366
     - 0
     - 10,771.9 um2, 23.2 %
     - +982.1 ps, +1,586.7 ps
     - +25.1 ps, +36.4 ps
     - 0
     - 1,252
     - Not recorded
     - Passed at the second attempt, run alone with ``NUM_CORES=3`` in about an hour. The first
       was stopped in detailed placement.
   * - ``uaru_nexthop``, first attempt
     - 61f348a
     - 12,504 after synthesis
     - 2 fakeram7_2048x39, 1 fakeram7_128x64
     - 45,289.8 um2, 20.0 %
     - +927.5 ps, +1,470.8 ps after the clock tree, estimated
     - -292.3 ps, -199.0 ps after the clock tree, before hold repair, estimated
     - Not reached
     - 3,486, the resizer's limit
     - 17 min, 0.78 GB
     - Failed in the clock tree step. Hold repair stopped at the buffer limit with -43.8 ps left.
   * - ``uaru_nexthop``, second attempt
     - bf5bbd3
     - 12,504 after synthesis
     - 2 fakeram7_2048x39, 1 fakeram7_128x64
     - 33,530.7 um2, 27.0 %
     - +791.4 ps at WC after global routing, estimated, BC not reported
     - -2.6 ps at BC after global routing, estimated, WC not reported
     - Not reached
     - 3,147 (2,953 after the clock tree, 194 after global routing)
     - 49 min, 9.35 GB
     - Failed in detailed routing, killed by the kernel out of memory at 30 % of the first
       iteration with 464 violations open.
   * - ``uaru_stats``
     - bf5bbd3
     - 41,119 after synthesis
     - 30 fakeregfile_128x64
     - 49,161.5 um2, 30.0 %
     - +813.0 ps at WC after the clock tree, estimated, BC not reported
     - +0.01 ps at BC after the clock tree, estimated, WC not reported
     - Not reached
     - 6,169 (6,110 after the clock tree, 59 after global routing)
     - 1 h 12 min to the stop, 1.76 GB
     - Stopped by us in the global routing step, after its hold repair, at the deadline of the
       run. Not finished.
   * - ``uaru_host_if``, first attempt
     - 80ff6c4
     - 34,055 after synthesis
     - 0
     - 12.0 %
     - Not reported
     - -398.0 ps after the clock tree, before hold repair, estimated
     - Not reached
     - 9,657, the resizer's limit
     - 1 h 48 min, 1.19 GB
     - Failed in the clock tree step with the former SDC. Hold repair found 3,813 endpoints below
       zero, all fed from input ports, and stopped at the buffer limit with -275.2 ps left.
   * - ``uaru_host_if``, second attempt
     - 5963d1d
     - 34,055 after synthesis
     - 0
     - 12.0 %
     - +930.3 ps after global routing, worst of both corners, estimated
     - No violation after global routing, estimated
     - Not reached
     - 258 (256 after the clock tree, 2 after global routing)
     - 1 h 58 min, 14.3 GB
     - Failed in detailed routing, killed by the kernel out of memory at 14.3 GB early in the first
       iteration, while the next-hop router (9 GB) and mutant builds ran beside it.
   * - ``uaru_nexthop``, run again with the new SDC
     - 5963d1d
     - 12,504 after synthesis
     - 2 fakeram7_2048x39, 1 fakeram7_128x64
     - 27.0 %
     - +735.5 ps after global routing, worst of both corners, estimated
     - No violation after global routing, estimated
     - 2,918 after the first detailed routing iteration
     - 776 (567 after the clock tree, 209 after global routing)
     - Over 1 h to the stop, 10.2 GB
     - Stopped by us in the second detailed routing iteration at the end of the working day. Not
       finished.

The worst hold path of ``uaru_result_out`` at BC is a write data register into a
``fakeregfile_64x64`` tile, met by 0.07 ps. The macro Liberty file has one typical corner with a
50 ps hold time, and the hold repair stops at zero margin, so a small change of placement can turn
this path negative. The figures of ``uaru_scrub`` are the same to 0.1 ps as those of its layout on
the RTL before the registered pins, whose scrubber logic is unchanged.

The commit is the one checked out when the unit's run started. The RTL of the first six units is
the same at every commit of their rows. The later commits change only the flow configuration, the
check script, the documents and other units. The next-hop RTL at 61f348a has the range checks that
came after 58e5434, so it synthesizes to 12,504 cells instead of the 12,288 in the table above, and
commit bf5bbd3 changes only the next-hop utilization.

In the round before, the next-hop unit reached detailed routing at its second attempt with the
core at 20 % and 3,183 hold buffers from the clock tree step, and was stopped there at the deadline
of the run. It failed both attempts of the latest round, which the two rows above record.

- First attempt, core at 20 %. Hold repair after the clock tree found 839 endpoints below zero,
  worst -292 ps at WC. The worst ones are flops fed straight from input ports (the head copy from
  ``fabric_ram_head``, ``record_s43`` from ``route_nexthop_out_s42``) and the removal check of
  ``rst_n``. The clock reached them about 455 ps after the ``clk`` port at WC, against the 100 ps of
  source latency on the virtual clock. About 190 ps of that was the unbuffered net from the ``clk``
  pin on the top edge to the roots of the register and macro trees, and the register tree had five
  buffer levels. The resizer stopped at its limit of 3,486 buffers with -43.8 ps left, and the flow
  ends the clock tree step there. The slack by corner in the table comes from the same clock tree
  command run again on the placed database of this attempt.
- Second attempt, core at 27 % and nothing else changed. The die shrank from 216.9 um to 187.3 um
  on a side, the register tree lost one level, and hold repair started from -240.5 ps instead of
  -292.4 ps. It closed with 2,953 buffers, and global routing added 194. Two hold endpoints were
  still negative after global routing, worst -2.6 ps at BC from an address register of the group
  memory into ``addr_in`` of its ``fakeram7_128x64`` tile. The tile's clock arrives 289 ps after the
  port at BC, 122 ps after that of its address register, because the last wire of the macro tree to
  the tile's ``clk`` pin takes 181 ps in the estimate.
- The detailed router of the second attempt grew from 3.2 GB at 10 % of its first iteration to
  9.0 GB at 30 %, and the kernel killed it at 9.2 GB while other jobs held about 14 GB of the
  24 GB. The unit has 17,263 nets. The cause is the size of the die (next paragraphs).

After the first attempt of ``uaru_host_if`` failed the same way, we changed the SDC (see
Constraints). The port delays now follow the clock arrival at one of the unit's own registers, so
an input port sees the same tree latency as the flop it feeds. With it the host interface's clock
tree step found 111 hold endpoints below zero, worst -57.0 ps, where the first attempt had 3,813
with -398.0 ps, and 256 buffers repaired them. Its global routing met setup and hold. Its detailed
router then grew to 14.3 GB, far more than its 34,055 cells suggest, and was killed. The host
interface has 7,426 pins on a die at 12 % utilization, and the next-hop router grew the same way, so
the pins on the die edge are the first place to look. Neither router run had the machine to itself.

We then read the router logs of both units beside those of four small units that routed, and
counted the databases before routing. In its first iteration the detailed router keeps about 27 MB
for every routing window (7 by 7 global-routing cells, about 8 um on a side) until a quarter of the
die is routed, and the fit over the small units is 0.27 GB plus 27 MB per window of a quarter. Cell
count, thread count, iteration limits and the upper routing layers do not change it. Most of what a
window holds is likely the M1 to M2 cuts of the power grid, 4,260,100 V1 cuts on the host
interface's die, but that part is inferred, not measured.

.. list-table::
   :header-rows: 1

   * - Unit
     - Die side
     - Windows per quarter
     - Router memory
   * - ``uaru_init_engine``
     - 15.6 um
     - 4
     - 1.0 GB, routed
   * - ``uaru_long_prefix_repair``
     - 45.8 um
     - 36
     - 1.7 GB, routed
   * - ``uaru_route_dispatch``
     - 49.8 um
     - 49
     - 2.1 GB, routed
   * - ``uaru_nexthop``
     - 187.3 um
     - 576
     - 10.6 GB, stopped in the second iteration
   * - ``uaru_host_if``
     - 207.5 um
     - 676
     - 14.3 GB, killed in the first iteration

So the host interface, whose core was sized for its pins, and the next-hop unit, whose core is
square around tall macros, need more router memory than their cell counts suggest, and the fit
predicts about 20 GB for the host interface as configured. Their next runs placed pins on more
metal layers, so that the core could be smaller, and gave the next-hop core a tall shape around its
macros. The next-hop router then peaked at 6.8 GB and passed, but the host interface's reached
12.3 GB on a 132.7 um die, where the fit gives about 7.7 GB, so the fit does not hold for every
unit.

``uaru_stats`` has 41,119 cells at the small build, 3 % above the 40,000 cells past which the
requirements want a unit split or laid out at a reduced size. We laid it out as it is, neither split
nor reduced, to learn its run time and memory on this machine. Its clock tree shows the same pattern
as the next-hop unit, with six buffer levels and hold repair starting from -320.3 ps at 1,971
endpoints. Repair closed with 6,110 buffers, 15 % more cells. Global routing finished with no
overflow on any layer and 560,974 um of wire, and its hold repair added 59 buffers. We stopped the
run there. The peak of 1.76 GB was in global routing, and the detailed router, which took 9.2 GB
on the next-hop unit, never ran.

These units were not laid out to the end:

- ``uaru_nexthop`` in this round. It failed both attempts of the round before the SDC change, and
  its run with the new SDC was stopped in detailed routing (see above). It has since passed with
  its tall core (Layouts with the current SDC).
- ``uaru_host_if``, failed both attempts (see above). Its run on the smaller core is under Layouts
  with the current SDC.
- ``uaru_stats``, stopped by us in global routing, laid out as it was before the split.
- The pieces of the section Layout units of the large units that are listed as not passed under
  Layouts with the current SDC.
- The check step (``syn/pnr_check.tcl``) for every unit above that was run and did not finish,
  because no run wrote a final database, parasitics or DRC report for it to read.
- Every unit that passed with the former SDC has passed again with the current one.

Earlier runs
~~~~~~~~~~~~

Everything below was run with the flow above on an earlier state of the RTL, with the SECDED mask
change described under "RTL changes made" applied, because without it the full build does not get
through elaboration in reasonable time. The CRC change was applied only where a row says so. The RTL
has since taken the CRC, SECDED and completion ``tlast`` changes, and the memory wrapper now applies
the SECDED correction after the read register and registers the maintenance done. None of the runs
below has been repeated on that RTL.

Elaboration time
~~~~~~~~~~~~~~~~

The slang front end took more than 12 minutes and 19 GB on the shipped build before the elaboration
run was stopped. Read alone, every unit elaborates in under 7 s except ``uaru_route_lookup``, which did
not finish in 7 minutes. The cause is in ``uaru_secded_enc`` and ``uaru_secded_dec``, which call
``hamming_mask(j)``, ``parity_mask()`` and ``data_position(i)`` from continuous assignments. The front
end then builds the loops of these functions as logic in every instance instead of evaluating them once,
and a 224-bit trie word costs about half a million loop steps per encoder and decoder pair. With each
call moved into a ``localparam`` of its generate block, a 224-bit pair elaborates in 1.4 s instead of
55 s, and the whole design in 19 s and 330 MB. A Yosys SAT miter proved the changed 224-bit pair equal
to the original.

Size
~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - Standard cells
     - Cell area (um2)
     - Macros
     - Macro area (um2)
   * - Small, ``uaru_top``
     - 240,731
     - 33,993
     - 39
     - 39,277
   * - Full, ``uaru_top``
     - 589,340
     - 77,440
     - 1,026
     - 3,376,771

The full-size row comes from a second ``make synth`` run on that RTL (CRC, SECDED, completion
``tlast`` and memory wrapper changes included), which took 45 minutes. The first attempt, on the
earlier RTL, was stopped in ABC mapping after 50 minutes. The full build uses 992 fakeram7_2048x39, 30 fakeram7_128x64, 2 fakeram7_256x256 and 2
fakeregfile_64x64 tiles (counted after elaboration, area from the LEF sizes). The small build uses 21 fakeram7_128x64, 8
fakeram7_256x256, 6 fakeram7_256x32, 2 fakeram7_2048x39 and 2 fakeregfile_64x64.

Setup before placement
~~~~~~~~~~~~~~~~~~~~~~

Worst setup slack at WC on data pins, from ``syn/synth_report.tcl`` on the synthesized netlist.

.. list-table::
   :header-rows: 1

   * - Build
     - Standard cells
     - Macros
     - Worst setup slack
     - Worst path
   * - Small, ``uaru_top``
     - 240,731
     - 39
     - -2,077.7 ps
     - Flow hash, ``u_key_intake.src_addr_s1`` to ``u_crc32.partial_s2``
   * - Small, ``uaru_key_intake``
     - 12,634
     - 0
     - -1,836.0 ps
     - Flow hash, as above
   * - Small, ``uaru_key_intake`` with the CRC change
     - 8,664
     - 0
     - +1,305.5 ps
     - ``s_key_axis_tvalid`` to the key counter
   * - Small, ``uaru_nexthop``
     - 9,281
     - 3
     - +733.7 ps
     - ``fabric_ram_head`` through the bubble sequence compare to ``nexthop_fabric_done``
   * - Small, ``uaru_fabric``
     - 34,911
     - 0
     - +1,198.7 ps
     - ``fabric_req_ready`` output
   * - Small, ``uaru_host_if``
     - 28,383
     - 0
     - +1,169.6 ps
     - ``intake_csr_key_accepted`` to the 64-bit key counter
   * - Small, ``uaru_result_out``
     - 2,092
     - 2
     - +1,332.6 ps
     - ``m_result_axis_tready`` to ``output_intake_release``

The full-size build on that RTL had a worst setup slack of -6,149.1 ps at WC and a total
negative slack of -47,981 ns before placement. The worst path starts at the arbiter's ``min_seq``,
runs through the 16-bit sequence compare of a memory's perform decision (about 0.75 ns, a ripple of
majority cells), and then drives one net with a fanout of 193 and 960 fF that the flow has not yet
buffered (6.2 ns on a single AO21 cell), through the row select to the ``ce_in`` pins of the
level-4 bank's macro tiles. The logic before that net takes 0.86 ns. The fix is in the RTL: decide a
memory's perform one cycle early from the slot one stage ahead, register it, and drive the macro
enables from that register, so that the sequence compare no longer feeds the macro pins in the same
cycle. That change has since been made (see Perform decision a stage ahead).

In the small ``uaru_top`` all 128 failing endpoints are the ``partial_s2`` flops of the flow hash
(``uaru_crc32``), with a total negative slack of -156.6 ns. Every other path has positive slack before
placement. A unit path from an input to an output is timed with both port budgets, which is harsher than
the same path inside ``uaru_top``.

Reset from X
~~~~~~~~~~~~

The small ``uaru_top`` netlist was simulated in Icarus from X with the ASAP7 RVT cell models and the
macro models. On the RTL of that run every control output was known from the first cycle after reset
except ``m_cpl_axis_tlast``, which stayed X for all 200 cycles, so the check failed. The port was
driven from ``head.beats`` of the completion header array in ``uaru_cpl_stream``, which is not reset.
The RTL now drives it as ``m_cpl_axis_tvalid && head_last``, and the bound checker of
``uaru_cpl_stream`` asserts that ``tlast`` is never high while ``tvalid`` is low. With the old
assignment planted in a copy, ``dv/unit/host`` (small build) fails on that assertion in three of its
four tests.

The small netlist of commit c1a57dd, which has every RTL change so far including the resets of the
lookup and intake registers, passes the check: every control output is known in all 200 cycles
after reset. So does the netlist of commit 80ff6c4, for which the following figures were taken. The check was run with the last lines of ``make pnr`` (``iverilog -g2012`` and
``vvp``), and the Icarus compile took 3 min 12 s and about 5.5 GB. The unit layouts that ``make pnr``
runs first were not run here. The netlist has 702,307 standard cells and 202 macros (75
fakeram7_128x64, 48 fakeram7_64x28, 32 fakeregfile_128x64, 30 fakeram7_256x32, 13 fakeram7_256x256,
2 fakeram7_2048x39 and 2 fakeregfile_64x64), 194,639 um2 in all. It is almost three times the
240,731 cells of the small build in the Size table, which was synthesized from an earlier state of
the RTL (see Earlier runs). The check passed on the netlist of commit 9395878 as well.

Gate-level test
~~~~~~~~~~~~~~~

``make gate`` and the reset check pass on the small netlist of commit 0410b27, whose RTL is the
current RTL with the arbiter's response hold and inject window (the only later RTL change is a
comment). ``make pnr PNR_UNITS=`` ran both with no unit layout, beside a layout, a CI run and the
top-level tests. The flow's ``synth`` step took 42 min of wall time and 4.2 GB for 711,396 standard
cells, every control output was known in the 200 cycles after reset from X, and the cocotb test
passed in 41 minutes. The netlist of commit b162fbf, before the arbiter change, had passed both
with 711,185 cells.

The paragraphs below are the earlier netlists.

``make gate`` passes on the small netlist of commit c1a57dd, the RTL with the command capture, the
error log snapshot, the insert limit copies and the resets of the lookup and intake registers. The
flow's ``synth`` step took 59 min of wall time and 4.3 GB for 710,528 standard cells and 202 macros
(100,729 um2 of cells), and its worst setup slack at WC is +550.7 ps, on the CSR counter path of the
full-size run. The test gave the same counts as below (22 commands in 876 cycles, 300 keys in 560
cycles, 300 results and 22 completions equal to the model, 101 keys at the exact latency, no unknown
control output) and took 31 minutes and 8.1 GB.

It passed before on the small netlist of commit 80ff6c4, the RTL with the port changes of the CSR
block, the completion stream, the command parser's length check and the key intake, and with the
route engine's control resets. The netlist came from the flow's ``synth`` step with
``UARU_SIZE=small`` (702,307 standard cells and 202 macros, 100,266 um2 of cells; Yosys took
2 h 9 min of wall time and 4.2 GB), and the test ran with the cocotb module of that commit. Init took
2,066 cycles, the 22 commands 876 cycles and the 300 keys (182 IPv4, 118 IPv6) 560 cycles. Every
result (280 forwarded, 20 with no route) and completion matched the model, 101 keys left at the exact
latency of 56 and 199 were stalled by the result port, the key and command counters matched, and no
control output was unknown in any cycle after reset. The run took 55 minutes of wall time, compile
included, and 7.8 GB at its peak, most of it in the Icarus compile. It passed on the netlist of commit
61f348a too.

The netlist of commit 9395878 failed the same test: ``m_cpl_axis_tvalid`` read X at the 6,025.0 ns
edge, 344 cycles after init and during the first route commands, and ``s_cmd_axis_tready`` with it.
We synthesized that commit again with the same flow, which gave a netlist of the same size (696,741
cells), reproduced the failure at the same time with the test module of the commit that first
recorded it, and dumped every net from 0 ns to the failure (``UARU_GATE_WAVES``). A walk back from
the port through the drivers of each unknown net, cycle by cycle, found one entry point:

.. list-table::
   :header-rows: 1

   * - Edge (ns)
     - Net or instance
     - Event
   * - 5,917.5
     - ``u_route_lookup.g_level[3].u_ram.u_sram`` address register bit 7 (unreset, inside the SRAM
       wrapper)
     - Loads X the first time
   * - 5,920.0
     - Level-3 tile, ``fakeram7_256x256``
     - A write with an unknown address, which the macro model drops
   * - 6,007.5
     - The same address register bit
     - Loads X again
   * - 6,010.0
     - Level-3 tile
     - A read with an unknown address returns an unknown word
   * - 6,012.5 to 6,022.5
     - Level-3 read response, then ``u_route_engine.u_walk.walk_control_error``, the route control
       state, its done valid, and the completion queue count ``used_q`` of ``uaru_cpl_stream``
     - Each loads X one cycle after the one before
   * - 6,025.0
     - ``m_cpl_axis_tvalid``
     - X at the port

The address register is fed by the wrapper's address multiplexer. In that cycle a maintenance
bubble occupies level 2 with its select known, and the multiplexer picks the update path's address,
which is 0x7F. The other input, the lookup path's child address, is built from 92 datapath flops
that nothing has loaded yet: the lookup read word and syndrome registers of level 2 (no key has been
looked up yet) and 13 bits of the level's walk register, which the bubble carried from the key
intake's unreset payload registers. ABC shared logic between the bubble select and the child address
adder, so that the unknown lookup bits reach one AOI21 cell on two inputs whose values are always
opposite in the hardware. A four-state simulation of any gate netlist gives X there.

The hardware is not affected. Yosys ``sat`` on the 689 cells of the unknown region of the address
bit's input cone, with the 92 flops left free, proves the bit is 0 for every value of them at both
loads, so the write lands in word 127 and the read returns it. The same region, cut out as a cell
netlist and run in Icarus with the ASAP7 models, gives X from unknown inputs and 0 for each of 2,000
random assignments of 0 and 1. Every one of the 2,061 unknown nets traced from the port passes
through that address bit's load at 6,007.5 ns, no other reset flop went unknown before it apart from
the completion retirement flags (below), and no other macro access had an unknown enable or address.
The 169 ASAP7 RVT combinational cell models we compared with their Liberty functions under 0, 1 and X
inputs (192,603 input combinations) gave the function of the Liberty file in each. So the cause is
the four-state evaluation of logic that reconverges after ABC, not a wrong cell or macro model and
not the RTL.

The retirement flags of ``uaru_cpl_stream`` (unreset in that commit, reset to 1 since) were X
from 25 ns until each entry's first push. A three-valued check of the 11 cells in front of
``m_cpl_axis_tvalid`` shows that they never reached it.

We then removed that source in the RTL. The flops that no key had loaded now reset to zero, with
their enables unchanged: the lookup word and syndrome registers of every ``uaru_ecc_ram``, the
stage 2 walk register of each trie level, the route and ACL payload registers of the key intake
(which every bubble carries on into the trie and ACL walk registers), the flow hash register that
reaches the ECMP member address, the host table's bucket registers and the long-prefix repair's
entry register. That is 13,630 more reset flops at the small build and 13,665 at the full size,
counted from the RTL widths. Each DFFASRHQNx1 is 0.087 um2 larger than a DFFHQNx1, about 1,190 um2
at the small build before synthesis drops unread bits. The flops of the first stages still hold X
while init runs, because only the first slot after init loads them. The small netlists of commits
c1a57dd and b162fbf, which have these resets, pass ``make gate`` (see Gate-level test). The test also runs on the RTL from eight random initial states in
Verilator (``test_top_random_init``), where the same commands and keys pass.

RTL changes made
~~~~~~~~~~~~~~~~

- ``uaru_crc32``, stage 1. ``crc_linear`` is written as a bit-serial shift loop and called on the
  masked message in a continuous assignment. Synthesis keeps the data-dependent steps as a chain of about
  75 XOR cells (4.3 ns at WC against 2.5 ns). The fix keeps the function but uses it only at
  elaboration: a ``localparam`` table ``CrcRows`` holds, for every hash bit, the message bits whose lone
  CRC sets that bit, and each partial hash bit becomes ``^(message_s1 & (CrcRows[bit] & Mask))``, a
  balanced XOR tree of about 7 levels. The two stages stay as they are. With it the key intake has a
  worst slack of +1,305 ps and 8,664 cells instead of 12,634. A Verilator run of the old and new
  modules on the zero message and every one-bit message of both families (994 comparisons) found no
  difference, and both are affine in the message, so they are equal.
- ``uaru_secded_enc`` and ``uaru_secded_dec``: the ``localparam`` change above (elaboration time only,
  no change in logic).
- ``uaru_cpl_stream``: ``m_cpl_axis_tlast`` is driven as ``m_cpl_axis_tvalid && head_last``, so that
  the output is known out of reset although the header array is not reset.

Not run
~~~~~~~

- A layout of ``uaru_top`` as a whole, because the small build has about 711,000 cells (the netlist
  of commit b162fbf) and the machine has 24 GB. The units were laid out instead, and the glue in ``uaru_top`` was not.
- The layout of ``uaru_error_log``, listed as not passed under "Layouts with the current SDC".
- Timing of the full-size build after placement, where the high-fanout nets are buffered
  after placement.
- ``make pnr`` as one run over the whole unit list with the gate-level part.
