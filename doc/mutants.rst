Mutation testing
================

We check the unit tests by planting one-line faults in copies of the RTL and running, for each
fault, the one test that should catch it. The faults are deliberate test bugs. They are kept in
``dv/mutants/mutants.csv`` and applied only to copies under ``build/mutants``, never to the product.
``make mutants`` runs them.

Drawing the lines
-----------------

``dv/mutants/draw.py`` collects candidate lines from the synthesizable RTL of every unit whose unit
tests pass. The shared package, the checkers in ``rtl/sva`` and the top level are left out. A
candidate is a statement, condition or expression line. Declarations, port lists, instance
connections, generate labels, comments and the reset condition itself are skipped, and so is a line
to which no operator applies.

Each line is classed as control or datapath. A line is control when it is an ``if``, ``for`` or
``case`` condition, when it assigns a state, valid, ready, enable, count, pointer, credit or similar
handshake signal, when it increments its own target, or when its expression holds a comparison or a
logical operator. Every other line is datapath.

The candidates of each unit and class are shuffled once with
``shuf --random-source=<(yes 20261220)``. Lines are then taken round-robin over the units, 15 control
lines and 15 datapath lines, so every unit gets a share. Row *n* starts at position *n* of the
operator list below and takes the first operator that applies to the line. Only the right-hand side
or the condition of a statement is changed, never the assigned name.

.. list-table::
   :header-rows: 1

   * - Operator
     - Change
   * - ``eq_to_ne``
     - ``==`` to ``!=`` or back
   * - ``relational``
     - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
   * - ``and_to_or``
     - ``&&`` to ``||`` or back
   * - ``invert_condition``
     - condition or one-bit expression ``c`` to ``!(c)``
   * - ``drop_or_term``
     - last term of a top-level ``||`` removed
   * - ``drop_and_term``
     - last term of a top-level ``&&`` removed
   * - ``swap_ternary``
     - the two values of ``c ? a : b`` swapped
   * - ``plus_one``
     - ``+ 1`` to ``- 1`` or back
   * - ``add_to_sub``
     - binary ``+`` to ``-`` or back
   * - ``const_by_one``
     - first literal changed by one (``'0`` to ``'1``, a one-bit value inverted)
   * - ``drop_not``
     - first ``!`` or ``~`` removed
   * - ``bitwise``
     - ``&`` to ``|``, ``|`` to ``&``, ``^`` to ``|``
   * - ``stuck_zero``
     - right-hand side of an assignment stuck at ``'0``, except for a name declared with an enum
       type

The first draw took lines from seven units: common (SRAM and SECDED wrappers, FIFO, synchronizer),
fabric, front (key intake, CRC, next hop and ECMP, result output), trie, host, update (route engine)
and alloc (buddy allocator). The reclaim queue was left out because its unit test failed on the
unmutated RTL at the time of the draw. A second draw added the host and long-prefix tables
(``hostlp``), the ACL walker, executor and leaf matcher (``acl``), the statistics unit (``stats``)
and the scrubber with MEM_INJECT (``scrub``), one control and one datapath row each, and replaced
three rows whose lines were gone. A third draw gave the ACL walker and the reclaim queue units of
their own (see below). The top level is only wiring and has no unit test of its own.

Every unit of the block has rows in the table:

.. list-table::
   :header-rows: 1

   * - Unit of the block
     - Draw unit
     - Rows
   * - Key intake
     - ``front``
     - M03, M50
   * - Trie pipeline
     - ``trie``
     - M04, M11, M19, M26
   * - Host and long-prefix unit
     - ``hostlp``
     - M38
   * - Route update engine
     - ``update``
     - M13, M31, M35, M36
   * - Allocator and reclamation
     - ``alloc``, ``reclaim``
     - M07, M14, M29, M37, M47, M49
   * - ACL tree walker
     - ``aclwalk``
     - M46
   * - ACL leaf matcher
     - ``acl``
     - M39, M43
   * - Next hop and ECMP
     - ``front``
     - M18, M25
   * - Statistics
     - ``stats``
     - M40, M44
   * - Memory fabric
     - ``common``, ``fabric``, ``scrub``
     - M16, M23, M30, M02, M09, M17, M34, M41, M45
   * - Host interface
     - ``host``
     - M05, M12, M27, M32

Each file has one test, the quickest unit test that drives its logic. The buddy allocator is the
exception, with two (see Results). The SRAM wrappers use the macro build of ``test_sram``, which
also keeps the small shapes in flops, so both branches of each wrapper run. The host interface uses
the full-size build, because the small build runs only four of its tests. The fabric files use the
whole ``test_fabric.py``, because each case covers one block only.

A drawn table is never redrawn. ``draw.py --add-unit`` appends rows for a unit that joins later and
skips lines already in the table. A row leaves the table only when its mutant does not build or its
line is gone.

The table
---------

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - Mutant name, ``M01`` upwards
   * - ``unit``, ``file``, ``line``
     - Where the fault is placed, with the line number at the draw
   * - ``kind``
     - ``control`` or ``datapath``
   * - ``operator``
     - Operator from the list above
   * - ``old``, ``new``
     - Line text before and after the change, without its indentation
   * - ``test``
     - pytest node id of the test that should catch the fault
   * - ``result``
     - ``killed``, ``survived``, ``survived, equivalent (eqy)``, ``survived (waived)``,
       ``build error``, ``line gone``, ``timeout`` or ``baseline failed``, as recorded by
       ``run.py --record``
   * - ``waiver``
     - Reason for waiving a survivor, empty otherwise (at most two rows)

Running
-------

``dv/mutants/run.py`` first copies ``rtl/`` and ``dv/`` once into ``build/mutants/source``, so every
run sees the same RTL. Every named test then runs once on an unmutated copy, and each mutant runs on
its own copy in ``build/mutants/<id>``, all from one queue of ``-j`` workers. The line is found by its
exact text, at the recorded line number or else at the nearest match in the same file. The test runs
with the project venv, so its Verilator build lands inside the copy. A mutant whose test also fails
without it is reported as ``baseline failed``.

A mutant is killed when its test fails after the simulation has started. A failed assertion and a
testbench cycle watchdog count as kills. A build error, a missing line, the wall-clock limit (2,400 s a
test in ``make mutants``) and a pytest usage error never count as kills.

When a survivor has a proof file ``dv/mutants/eqy/<id>.eqy``, the run calls eqy on the unmutated
RTL (``gold/``) and the mutated RTL (``gate/``). A proved equivalence is recorded as
``survived, equivalent (eqy)``. The run prints one line per mutant and closes with
``N passed, M failed``, where passed means killed, proved equivalent or waived. It exits non-zero on
any failure.

Proofs of equivalence
---------------------

A proof file names the unmutated RTL as ``gold/`` and the mutated RTL as ``gate/``, and may read
wrapper modules kept beside it in ``dv/mutants/eqy``. With the default engine the eqy ``sby``
strategy proves each partition by k-induction from an arbitrary state, so a mutant that only
changes a reset value cannot be proved that way. ``M36.eqy`` leaves the changed register and the
state register that guards its reads unmatched, so both copies of them sit inside every partition
that reads them, and it proves those partitions with the ``abc pdr`` engine. Uninitialized gold
registers are undefined until a reset, so PDR covers every state reachable from reset, with no
depth bound. Every other register and net stays matched, which keeps each partition small.

``M40.eqy`` follows the same pattern for a combinational default. Its ``[collect]`` section joins
the bits of every net into one partition, which cuts the run from about 1,100 partitions of one
bit to 130. Each partition starts its own sby run, so the count sets the time.

Results
-------

The first run took 9.3 minutes with ``-j 4`` on the shared eight-core machine, under a load average
of 25 to 45 from other builds, including one baseline run of each of the eight named tests. The
slowest test was ``test_route_engine`` (about two minutes there), and every other test took 30 to
90 seconds with its Verilator build. The two-core ``.ci/run`` of commit cc058d5 later ran all 37
rows of the present table, without their baselines, in 969 s of wall time and 1,934 s of CPU time,
alone on the machine.

Of the 30 first rows, 25 were killed, one survived and was proved equivalent, two did not build and
two survived:

- M06 and M20 put ``'0`` on an enum field (a memory id and a completion status). Verilator rejects
  that (``ENUMVALUE``), so both rows moved to ``dv/mutants/removed.csv``. ``draw.py --add-unit``
  then drew M31 (update, control) and M32 (host, datapath) in their place, and it never draws a line
  of ``removed.csv`` again. Since then ``stuck_zero`` skips names declared with an enum type, which
  affects later draws only.
- M24 (maintenance arbiter) is gone from the RTL, because the barrier now takes its key number from
  a register, so it also moved to ``removed.csv``. M33 (fabric, datapath) was drawn in its place
  before the enum rule was added. It stuck an enum field at ``'0`` and did not build, so it left as
  well, and M34 (fabric, datapath) was drawn in its place. M31, M32 and M34 were killed.
- M07 and M22 (buddy allocator) survived ``test_buddy_alloc[128]``. At a depth of 128 words the
  reserves take 127 words, so the allocation pool holds a single word and the search and split logic
  is hardly used. Both are killed by ``test_buddy_alloc[256]``, which their rows now name and which
  is now the test of every later allocator row. The rows drawn earlier keep ``[128]`` because it
  killed them.
- M01 (one-port SRAM, flop branch) lets the RAM load ``rdata`` in idle and write cycles. The port
  leaves ``rdata`` undefined except in the cycle after a read, so no test may check those cycles.
  ``M01.eqy`` proves that the mutant and the original agree wherever the port defines ``rdata``, at
  8 words of 4 bits. This is an equivalence under the port's own rule, not at every cycle of the
  port. We checked that the same proof fails when the gate inverts the read data.

After the first draw the table held 30 rows, 15 control and 15 datapath: 29 killed and one proved
equivalent under the port's rule (M01). That proof does not cover the cycles in which the port
leaves ``rdata`` undefined, as said above. No row was waived at that point. M01 left the table
later with its line (see Registered macro pins), and ``M01.eqy`` was removed with it.

Second draw
~~~~~~~~~~~

Splitting the route control into control and plan modules and rewriting the allocator's block pick
removed the lines of M21, M22 and M28, so they moved to ``removed.csv``. M12's line moved when the
sequencer gained its executor ports, and its row now names the line number at which the same
statement stands. ``draw.py --add-unit`` then drew M35 and M36 (update, datapath) and M37 (alloc,
datapath) in their place, and M38 to M45 for the four new units (``hostlp``, ``acl``, ``stats``,
``scrub``), one control and one datapath row each. The table was committed before these rows ran.

- M36 (long-prefix engine) changes the reset value of a register that every probe loads before it
  reads it. It survives, and was first waived as equivalent by reasoning. ``M36.eqy`` now proves
  the equivalence, as described under Proofs of equivalence, in about five minutes with ``-j 2``
  under a load average near 70. The same proof fails when the gate instead leaves entry 0 out of
  the probe load, which a test would see, so it is not vacuous.
- M40 (counter bank) sticks the default of ``next_edata_s57`` at zero. It survives the statistics
  unit test and ``test_top_counters``, which flips counter words with MEM_INJECT and raw MEM_WRITE
  and hits the same index one to five clocks behind. Only the two read accesses keep that default,
  and a read never loads the result registers, because its ``writes`` flag is clear from the perform
  stage on. Every access that writes sets the error pattern in its own case arm. ``M40.eqy`` proves
  this with the operation registers and ``next_edata_s57`` unmatched, at 4 words of 4-bit counter
  halves with ``abc pdr``. It takes about a minute of CPU time. The same proof fails when the gate
  instead keeps the forwarded pattern on an increment, so it is not vacuous. The row had a waiver
  before the proof, and has none now.
- M41 (scrubber) first ran into the 15-minute wall-clock limit, because the scrubber unit test had no
  cycle watchdog. The test now stops after 200,000 cycles without progress, which is a kill.
- M38 and M42 first ran while the host and long-prefix unit test failed on the unmutated RTL, and
  were run again after that test was split around its failing case.

Third draw
~~~~~~~~~~

The ACL walker shared the draw unit ``acl`` with the leaf matcher, and both drawn lines of that unit
fell in the leaf, so the walker had no row. The reclaim queue had none either. ``draw.py`` now has
the units ``aclwalk`` (walker and ACL command checks) and ``reclaim``, and
``draw.py --add-unit aclwalk reclaim --per-kind 2`` drew M46 to M49, one control and one datapath
row each. The table was committed before they ran, and all four were killed.

Registered macro pins
~~~~~~~~~~~~~~~~~~~~~

The SRAM wrappers, the long-prefix array and the ACL walk level were rewritten when the macro pins
got their registers, so the lines of M01, M08, M15, M42 and M48 are gone and those rows left the
table for ``dv/mutants/removed.csv``. Rows whose statements only took the new stage numbers in
their signal names (M18, M25, M39, M40, M43, M44) follow their lines. The first run on the new RTL
met a stale fabric bench (M02, M09, M17, M34 ran against a failing baseline) and a 900 s limit
(M39), and those rows were run again with the 2,400 s limit of ``make mutants``.

Key intake port paths
~~~~~~~~~~~~~~~~~~~~~

The key intake no longer enables its key number counter from ``accept_s0``, so the line of M10 is
gone and the row left the table for ``dv/mutants/removed.csv``. ``draw.py --add-unit front --per-kind 1
--kinds control`` drew M50 in its place, and the table was committed before it ran. It was killed
by ``test_intake_and_output``.

The results of every row are in ``dv/mutants/mutants.csv``. The table holds 37 rows, 18 control and
19 datapath, and 13 rows have left it for ``dv/mutants/removed.csv``. Of the 37, 35 are killed and
M36 and M40 are proved equivalent by eqy. No row is waived. All 37 passed in the clean-clone
``.ci/run`` of commits 167e607 and cc058d5, whose RTL is the release RTL.

``make ci`` runs the table without the runs of the named tests on the unmutated RTL
(``--no-baseline``), because the suite beside it runs those tests on the same sources. On six cores
or more it runs two copies at a time beside the suite, and on fewer it runs one copy per core after
the suite. ``make mutants`` alone keeps the baseline runs and runs half as many copies as cores,
rounded up.

