Mutation testing
================

The mutant flow measures whether the unit tests notice a broken design. It
plants 63 one-line faults in the RTL, one at a time, and runs each against
the one test and seed of its unit that its row names, or against the unit's
whole test target. A fault whose test fails is killed. A fault that passes its
own test and then the whole target has survived, and it shows a gap in the tests that must be
closed by a new test or by a proof that the fault changes nothing.

The faults are kept in one table, ``dv/mutants/mutants.tsv``. Each row holds
the exact line of RTL, the line with its fault, the make target that must
catch it and the run of that target that kills it. The lines are drawn once by ``scripts/mutants.py draw`` and the table
is committed before any run, so the choice of lines never depends on the
results. A fault is applied to a copy of the tree in the build folder, never to
the work tree and never as an option of the design.

Units
-----

Every row belongs to a unit, and a unit's rows are run against that unit's own
test target. The mapping is a small table at the top of the script, which you
can edit when files move.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Target
   * - prim
     - ``rtl/prim/*.sv`` (the macro models are not drawn)
     - ``test-prim``
   * - ecc
     - ``hf_ecc_enc.sv``, ``hf_ecc_check.sv``
     - ``test-ecc``
   * - host
     - ``rtl/host/hf_*.sv`` except ``hf_host.sv``, and ``hf_pool_map.sv``
     - ``test-host``
   * - tracker
     - ``hf_tracker.sv``, ``hf_trk_*.sv``
     - ``test-tracker``
   * - extent
     - ``hf_ext_mgr.sv``
     - ``test-host``
   * - sched
     - ``hf_sched*.sv``
     - ``test-sched``
   * - retpath
     - ``hf_rdbuf*.sv``, ``hf_rmw.sv``, ``hf_rsp_switch.sv``
     - ``test-retpath``
   * - errmgr
     - ``hf_err_*.sv``
     - ``test-errmgr``
   * - corr
     - ``hf_corr*.sv``
     - ``test-corr``
   * - regs
     - ``hf_regs*.sv``
     - ``test-regs``
   * - scrub
     - ``hf_scrubber.sv``
     - ``test-scrub``
   * - sparing
     - ``hf_sparing.sv``
     - ``test-sparing``
   * - subch
     - ``hf_subch.sv``
     - ``test-subch``

A unit's rows join CI in the landing where its own tests first pass. You add
the unit to ``MUTANT_CI_UNITS`` in ``dv/mk/mutants.mk`` in that landing.

Running the mutants
-------------------

You run every row with ``make mutants`` and the rows of the CI units with
``make mutants-ci``. The script can also be called directly::

    python3 scripts/mutants.py run --ids M004,M017 --jobs 2
    python3 scripts/mutants.py run --units prim,ecc --timeout 900

A run first copies the tracked files and the untracked files that git does not
ignore into ``build/mutants/tree``, so every mutant starts from the same
snapshot. Each unit's target is then run once on an unmodified copy. If this
baseline fails, the unit's rows are reported as ``baseline-failed`` and count
as failures, because a kill against a broken test means nothing.

For each row the snapshot is copied to ``build/mutants/<id>/src``, the recorded
line is checked against the old text and replaced by the new text, and the
target is run with ``make -S -C <copy> BUILD=<copy>/build FAIL_FAST=1
<target>``. The log is kept in ``build/mutants/<id>/run.log`` and the copy is
deleted afterwards unless you pass ``--keep``. The options ``--jobs`` (mutants
in parallel) and ``--build-jobs`` (the ``JOBS`` value of each build) share the
machine between them. Keep their product at 4 or below when you call the
script by hand.

Before the target runs, the test binaries of the unit's passed baseline (or,
with ``--unit-builds DIR``, those in ``DIR``) are placed in the mutant's copy
with their file times. Make then rebuilds only the binaries whose sources
include the mutated file and runs the others as they are. The Verilator
wrapper records every call, and a row whose target never called Verilator is
reported as ``not-rebuilt``, because its fault was never compiled. With
``FAIL_FAST=1`` a unit target stops at its first failing test or seed, and
``-S`` keeps it so under a ``make -k`` above. A survivor still runs every test
and seed of the target.

Most rows name one run of their target in the ``run`` column, for example
``host_port:deadbeefcafef00d`` or ``default:1``. The runner passes it to make
in the unit's run variable, so only that test binary is rebuilt and only that
test and seed are run. If the mutant passes that run, the whole target is run
on the same copy before the row can count as a survivor, and the summary
lists such rows so that you can correct their run. ``all`` runs the whole
target at once. It is used for units whose target is a single run and for the
rows that are expected to survive (the proved and waived rows). With
``--whole`` every row runs its whole target, which is how you find a run for
new rows.

.. list-table::
   :header-rows: 1

   * - Target
     - Run variable
     - A run is
   * - ``test-prim``
     - ``PRIM_RUNS``
     - a test, for example ``prim_fifo``
   * - ``test-ecc``
     - ``ECC_RUNS``
     - ``enc`` or ``check``
   * - ``test-host``
     - ``HOST_RUNS``
     - a test, or ``host_port:`` and a seed (``default`` for the built-in one)
   * - ``test-tracker``
     - ``TRACKER_RUNS``
     - a test of the default configuration, for example ``snap``
   * - ``test-retpath``
     - ``RETPATH_RUNS``
     - ``rdbuf``, ``rmw`` or ``rsp_switch``
   * - ``test-errmgr``, ``test-scrub``
     - ``ERRMGR_RUNS``, ``SCRUB_RUNS``
     - a seed
   * - ``test-corr``
     - ``CORR_RUNS``
     - a shard, for example ``main``
   * - ``test-regs``
     - ``REGS_RUNS``
     - ``default`` or ``minimal``
   * - ``test-sparing``
     - ``SPARING_RUNS``
     - ``default`` or ``wide``, a colon and a seed
   * - ``test-sched``, ``test-subch``
     - none
     - ``all`` only

Under ``make -j`` the script takes one slot of the make job server for every
mutant it runs, and each mutant's build takes its compile slots from the same
server, so ``--jobs`` then only bounds the number of open copies. Rows with an
equivalence proof start first, and then the rows with the largest test
binaries, so that no long run is left to the end.

A mutant's model is compiled as one C++ file. The runner passes
``VM_PARALLEL_BUILDS=0`` on its make command line, and make hands it down to
the make that Verilator starts. Split files would not save a compile, because
one changed line also changes the layout of the model's root class, whose
header every file includes. M020, for example, changes only 5 of the 32 files
of the scheduler testbench, but every file is compiled again. One file also
parses the headers once and needs no precompiled header. The ECC encoder
testbench compiled in 6 processor seconds as one file and in 24 as split
files.

The Verilator runtime (``verilated.cpp``, ``verilated_threads.cpp`` and
``verilated_timing.cpp``) is compiled once for each set of compiler flags.
The runner sets ``OBJCACHE`` to a small wrapper, which keys each runtime
object on its compiler arguments (with the mutant's own folder left out) and
on the runtime source, keeps it in ``build/mutants/objects``, and copies it
into every later build with the same key. Every other compile is passed on to
ccache when it is installed, or run directly. The runtime took about 12
processor seconds in each build, more than the whole model of a small unit.

If the old text is no longer on its recorded line but appears exactly once in
the file, the mutant is applied there and the run reports the new line number.
Otherwise the row is reported as ``line-gone``.

Each row ends with one result.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Counts as
   * - killed
     - The build succeeded and the target failed (a check, an assertion or the
       testbench's cycle watchdog)
     - passed
   * - survived
     - The target passed with the fault in place
     - failed
   * - equivalent
     - Survived, and the row's eqy proof passed on the mutated copy
     - passed
   * - waived
     - Survived, and the row is listed in the waivers file
     - neither
   * - known-survivor
     - Survived, and the row is listed in ``dv/mutants/known_survivors.tsv``
       with its reason. This is not a waiver: the row still lacks a test or a
       proof, and the README lists it as a known issue.
     - neither
   * - timeout
     - The target ran past the wall-clock limit and was stopped
     - failed
   * - no-build
     - Verilator rejected the mutated RTL, in a compile or a lint step
     - neither
   * - line-gone
     - The old text is no longer in the file
     - neither
   * - baseline-failed
     - The unit's target fails without any fault
     - failed
   * - not-rebuilt
     - No binary of the target was built from the mutated copy
     - failed

A build failure is detected through a wrapper around Verilator that records
every nonzero exit, so a fault that only trips a ``-Wall`` warning (for example
a dropped term that leaves a signal unused) is a no-build and not a kill. A
wall-clock timeout is never a kill. Only a testbench's own cycle watchdog turns
a hang into a failed test. The default limit is four times the unit's baseline
time, and at least 600 s. Without a baseline run, as in ``make mutants-ci``,
the baseline is taken as 600 s, so the limit is 40 minutes. A sparing row
that its watchdog kills runs about 800 processor seconds, and under load its
wall time passed the 20 minutes of an earlier limit.

The run prints each mutant as it finishes, with the processor time (user
and system) of its build and run and of its eqy proof, and a summary table. It
writes ``build/mutants/results.tsv``, which holds these times in the columns
``test_cpu`` and ``eqy_cpu``, prints their totals, and ends with the line
``mutants: N passed, M failed``. It exits nonzero if any row failed, and a run
that selects no rows fails. No-build
and line-gone rows are listed separately, and you must remove them from the
table in the next landing.

The table
---------

``dv/mutants/mutants.tsv`` is tab-separated with one header line. A tab or a
backslash inside a line of RTL is written as ``\t`` or ``\\``.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - id
     - ``M`` and a three-digit number, never reused
   * - unit
     - Unit name from the table above
   * - kind
     - ``control`` or ``data``
   * - file
     - RTL file, relative to the repository root
   * - line
     - Line number at the time of the draw
   * - old
     - The exact line, with its indentation
   * - new
     - The line with the fault
   * - target
     - Make target that must kill the fault
   * - run
     - The run of the target that kills the fault, or ``all``

The table is changed only in three ways. A draw appends rows, and the ids
continue from the highest one in the table. A row is removed when it does not
build or its line is gone. When code moves, a row is given the file and line
where its old text now sits. Its old and new text are never edited, so a
survivor is answered by a new test or a proof and never by choosing another
fault. The run column is not part of the fault, and you can set it at any
time to a run that kills the row.

Drawing lines
-------------

The lead draws the table once with a fixed seed::

    python3 scripts/mutants.py draw --count 30 --seed <seed>

``--units`` restricts a draw to some units, for example to add rows for a unit
whose RTL arrives late. Lines that already have a row are never drawn again.

A line is a candidate if at least one operator below applies to it. Comments,
blank lines, declarations (including the rest of a declaration that spans
lines), module headers and port lists, parameter overrides, preprocessor lines,
the assertion blocks between ```ifndef SYNTHESIS`` and ```endif``, lines
that name ``rst_ni`` or an assertion or system task, and lines whose exact
text occurs more than once in their file are skipped. The last rule keeps out
lines that a run could not find again once they move. A candidate is
``control`` if it holds ``if``, ``else`` or ``case``, or a name that contains
state, valid, ready, enable, grant, credit, busy, full, empty, count or pointer
(and their usual abbreviations). Every other candidate is ``data``.

Half of the count (rounded down) is drawn from control lines and the rest from
data lines. The count is split over the units in proportion to their candidate
lines, with at least one for each unit. Within each unit and kind the lines are
picked by ``shuf -n`` with a random source of fixed bytes derived from the
seed, so the same tree and seed always give the same table.

Operators
---------

The operators form a fixed list. For each drawn line the list is shuffled with
a generator seeded by the seed, the file, the line number and the text, and
the first operator that applies is used. If it applies in several places on the
line, one place is picked with the same generator.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - eq-to-ne
     - ``==`` becomes ``!=``
   * - ne-to-eq
     - ``!=`` becomes ``==``
   * - and-to-or
     - ``&&`` becomes ``||``
   * - or-to-and
     - ``||`` becomes ``&&``
   * - lt-to-le
     - ``<`` becomes ``<=``
   * - le-to-lt
     - ``<=`` becomes ``<`` (a nonblocking assignment is left alone)
   * - gt-to-ge
     - ``>`` becomes ``>=``
   * - ge-to-gt
     - ``>=`` becomes ``>``
   * - add-to-sub
     - Binary ``+`` becomes ``-``, outside part-select ranges
   * - sub-to-add
     - Binary ``-`` becomes ``+``, outside part-select ranges
   * - drop-not
     - ``~x`` becomes ``x``
   * - drop-lnot
     - ``!x`` becomes ``x``
   * - one-to-zero
     - ``1'b1`` becomes ``1'b0``
   * - zero-to-one
     - ``1'b0`` becomes ``1'b1``
   * - fill-one-to-zero
     - ``'1`` becomes ``'0``
   * - fill-zero-to-one
     - ``'0`` becomes ``'1``
   * - xor-to-or
     - Binary ``^`` becomes ``|``
   * - swap-ternary
     - The two arms of ``c ? a : b`` are exchanged
   * - drop-term
     - The right-hand term of an ``&&`` or ``||`` is removed
   * - index-plus-one
     - A constant bit or element index ``[n]`` becomes ``[n+1]``

Note that an operator can move a constant index or a generate loop bound out
of range. Verilator then rejects the copy and the row is a no-build.

Survivors and waivers
---------------------

A survivor must be answered in the landing that finds it. Usually you write a
new test in the unit's own target that fails with the fault in place, and you
check it with ``run --ids <id>``. If you believe the fault cannot change any
output, prove it with eqy and list it in ``dv/mutants/equivalent.tsv``.

At most two survivors can be waived, each with a written reason. A waiver is
a line in ``dv/mutants/waivers.tsv`` with the columns id, reason and proof.
The proof column names the command that shows the equivalence, or says
plainly that no proof was run. The run refuses a waivers file with more than
two lines or with an empty reason or proof column, and it reports a waiver
whose mutant is now killed so that you can remove it.

Equivalence proofs
------------------

Each line of ``dv/mutants/equivalent.tsv`` holds the columns id, eqy and note,
where eqy names the proof's configuration in ``dv/mutants/eqy/``. The
configuration reads the unit twice with ``read_slang -DSYNTHESIS`` and the
unit's module as top, once from ``gold/`` (the unmodified tree) and once from
``gate/`` (the mutated copy). The mutated RTL is never committed. The script
makes both paths as links in the proof's folder and runs eqy there.

For a listed row, ``run`` starts the proof on the mutant's copy at the same
time as the row's test, because the proofs are the longest single runs of the
stage. The proof is stopped when the test kills the mutant. If the test
passes, the row becomes ``equivalent`` only if eqy reports PASS. A failed or
unfinished proof, a missing eqy and a timeout (the ``--timeout`` value, or
3600 s, which leaves room for the M016 proof with one eqy job on a two-core
machine) leave the row a survivor. The log is kept in
``build/mutants/<id>/eqy/eqy.log``.

The proof holds one job slot. Under a make job server eqy is called without
``-j`` and with only the job server in ``MAKEFLAGS``, so its make takes a
further slot for each partition it proves whenever one is free, and gives it
back after that partition. Without a job server it runs ``--proof-jobs``
processes (2 by default).

You can run the proofs alone, without the unit tests::

    python3 scripts/mutants.py --build build/eqy prove --ids M016,M022

.. list-table::
   :header-rows: 1

   * - Id
     - Unit and module
     - Processor time
     - Scope
   * - M016
     - tracker, ``hf_tracker``
     - 95 s
     - 2 hosts, 2 banks, 16 entries, one subchannel, RAM macros as black
       boxes
   * - M022
     - sched, ``hf_sched_arb``
     - 18 s
     - default configuration
   * - M030
     - retpath, ``hf_rmw``
     - 14 s
     - default configuration
   * - M035
     - errmgr, ``hf_err_evq``
     - 21 s
     - default configuration, event FIFO mapped to flops
   * - M044
     - sched, ``hf_sched_check``
     - 18 s
     - 2 hosts, 8 read and 8 write contexts, pending flags start at zero
   * - M051
     - extent, ``hf_ext_mgr``
     - 14 s
     - default configuration, table RAM macros as black boxes
   * - M052
     - extent, ``hf_pool_map``
     - 509 s
     - default configuration, table macro split into a black-box array and
       its read register, manager starts idle

The eqy partition step grows with the square of the number of data bits, and
the full tracker did not finish it within 15 minutes. M016 is therefore proved
on a configuration given with ``-G`` that keeps the 512-bit write buffer but
has two hosts and two banks. The mutated line sets the index of a bank that no
host is offered, and it is read only where that bank has no take, so the
argument does not depend on the host count. The RAM macros are black boxes,
so the proof also shows that their ports see identical values. The nets from
the bank's host map to its write enable and write address are left unmatched,
because eqy would otherwise cut them apart and find a bank index that is read
in a cycle where no host is offered the bank.

Every configuration ends with a ``[collect *]`` section that joins the bits of
each matched net into one partition. By default eqy proves each bit of a
matched net as a partition of its own and starts a solver process for each,
and with 512-bit lines nearly all of a proof's time went into starting those
processes. Joined, M016 has 329 partitions instead of about 12,000 and M030
40 instead of 1,668, and M030 fell from 121 to 14 processor seconds. The
joined M030 configuration reports FAIL for a gate whose merge loop takes the
byte where the mask is clear, so the proof is not vacuous. The processor times
in the table were measured with one eqy job on a shared machine, each with the
unit's own copy of the RTL as gold and the mutated copy as gate (``prove
--ids``).

The processor time of a proof grows with the load of the machine. With the
load average at 20 to 28, the M052 proof took 1,590 processor seconds with one
job (``prove --ids M052 --jobs 1``). A copy of its configuration that joined
the write enables of the 14 table macros into one partition (``group
*array_we`` under ``[collect *]``) was stopped unfinished after 75 minutes on
the same machine, and a copy at two hosts was slower than the original in
every partition it reached, so M052 keeps its configuration.

The M016 configuration was not reduced further, because the write buffer's
data width is a package constant that ``-G`` cannot change. Merging whole
groups of partitions in a ``[partition]`` section was tried first and did not
help. With every net of the write buffer merged, the partition step crashed,
and with only the data and mask nets merged, the merged read data partition
was not proved within three and a half minutes. The M052 proof was not reduced
either, because the size of the extent table is also a package constant.

M044 changes the reset value of a flop, so its proof is sequential and starts
from a known state. The configuration gives the pending flags their reset value
of zero as an initial value and leaves every other flop free. The flags, the
index and the insert and remove terms are left unmatched, so that the index
sits in one partition with the flag that guards its reads. The partitions
without state are proved by the sat strategy, and the one with the index is
proved by the ``sby`` strategy with the ``abc pdr`` engine, which needs no
depth bound. A version of the same configuration in which the index is written
with a wrong value fails in that partition, so the proof is not vacuous. The
shipped sizes give about 32,000 partitions, and the proof was not run there.

M051 runs the release loop of ``hf_ext_mgr`` one host past the host count.
The extra iteration compares the owner with the host number truncated to
zero and sets a holder bit that does not exist, which SystemVerilog discards.
The table RAM macros are black boxes, as in M016.

M052 requests the extent table RAM in every cycle in which no other request
is made. Only the read register of the RAM changes, and the manager uses its
data only in the cycle after it accepted a command, when both designs have
just read the same word. ``hf_ext_mgr`` alone is not equivalent, because a
command accepted in a cycle of the load sweep finds the RAM port taken by the
sweep's write and checks older read data, which the extra reads have changed.
The proof therefore takes ``hf_pool_map`` as top, where the sweep and the
ready input are never high together. The table is 512 words of 208 bits in 14
macros, which mapped into flops would give over 100,000 matched bits and as
many partitions. The proof reads
``dv/mutants/eqy/fakeram7_256x32_split.sv`` instead of the macro model. It
is the same macro as a black-box array with a combinational read and the
read register around it. The array sees identical ports in both designs, so
eqy treats it as one array and only the read register is left to prove. The
manager state starts idle, its reset value. The state, the read path, the
accept and refuse terms, the drain terms and every net between the read data
and a flop are left unmatched, so that the read register shares a partition
with the state that guards it. The gold and gate scripts do not run ``opt``,
because a merged state compare would tie the state logic to a matched port
and cut it apart. The partitions with the read register are proved by PDR.
A gate in which the accept cycle makes no read fails in those partitions, so
the proof is not vacuous. The split model was compared with the macro model
at four words by a separate PDR run, which is not part of the flow.

Results
-------

The rows added with the error manager, the corrector, containment and the
register block gave these results with ``run --ids`` on two mutants at a time.
The sched rows were run after the scheduler testbench was given its error
injection ports, because the unit target did not build before.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Result
   * - M033, M034, M036
     - errmgr
     - killed
   * - M035
     - errmgr
     - equivalent
   * - M037, M038, M039
     - corr
     - killed
   * - M040
     - corr
     - survived
   * - M041, M042
     - host
     - killed
   * - M043
     - sched
     - killed
   * - M044
     - sched
     - equivalent
   * - M045, M046, M047, M048
     - regs
     - killed
   * - M049, M050
     - extent
     - killed
   * - M051, M052
     - extent
     - equivalent
   * - M053
     - scrub
     - killed
   * - M054, M055, M056
     - scrub
     - killed
   * - M057, M058, M059, M060
     - sparing
     - killed
   * - M061, M062, M063, M064
     - subch
     - killed

M040 sets the entry for zero in the inverse table to ``8'hff``. The Chien
search reads that entry only at a root where the odd part of the locator is
zero, which is a repeated root. A locator with a repeated root has fewer
distinct roots than its length, so the line is marked as failed and the
corrector returns the raw data without the error pattern. The argument holds
only if the degree of the locator never exceeds the length from the
Berlekamp-Massey stage. No eqy proof exists, because the outputs of
``hf_corr_chien`` do differ, and the masking depends on the root count over
four chunks. M040 is therefore waived with this argument in
``dv/mutants/waivers.tsv``.

The extent rows were first run with ``run --ids M049,M050,M051,M052 --jobs
2``, each against ``make test-host`` in about 8 to 10 minutes. M049 and M050
are killed. M051 and M052 survive ``make test-host`` and are proved
equivalent, as described under Equivalence proofs.

The scrubber, sparing and subchannel rows were drawn with seeds ``scrub-1``,
``sparing-1`` and ``subch-1`` and first run with ``run --ids M053,...,M064
--jobs 4``. Three scrubber rows survived that run. M054 counts a repeat of the
last queued line as a drop when the queue is full, and no test sent such a
repeat into a full queue. M055 and M056 give the patrol timer a start value
of all ones, so the first patrol read falls due one cycle after ``rst_ni``
rises or ``scrub_en`` is set, and no test checked that cycle. The full queue
and patrol start tests of ``make test-scrub`` now kill all three. Note that
M055 shows only while ``scrub_en`` is held set across ``rst_ni``, as the unit
test does. In the whole block the register block clears ``scrub_en`` at
reset, so the fault cannot be seen there.

The sparing and subch rows are all killed.

The rows M051 to M056 were then run once more, one ``run --ids`` call per row
with ``--build-jobs 2``, on a shared 8-core machine. Each call includes the
baseline run of the unit target, and the processor time is the user and
system time of the whole call. The wall time of an extent row includes its
eqy proof with two jobs. The times vary with the object cache. The M051 call
spent 7 min 47 s on its baseline and the M052 call 1 min 7 s, and M056 reused
the objects of an earlier run of the same copy.

.. list-table::
   :header-rows: 1

   * - Id
     - Unit
     - Result
     - Wall time of the row
     - Processor time of the call
   * - M051
     - extent
     - equivalent
     - 4 min 49 s
     - 831 s
   * - M052
     - extent
     - equivalent
     - 17 min 24 s
     - 1,364 s
   * - M054
     - scrub
     - killed
     - 1 min 52 s
     - 162 s
   * - M055
     - scrub
     - killed
     - 1 min 12 s
     - 79 s
   * - M056
     - scrub
     - killed
     - 9 s
     - 18 s

Every row of the scrub and extent units is now killed or proved equivalent,
so both units joined the sparing and subch units in ``make mutants-ci``.

M010, the sweep pointer's reset value in ``hf_host_port.sv``, was waived
before and is now killed by ``make test-host``, so its waiver was removed.

The sched rows M025 and M026 now report ``line-gone``. Both fault the line
``.flush_i (1'b0),`` of ``hf_sched_issue.sv``, which moved when error
injection was added and occurs seven times in the file, so the run cannot
tell which one was drawn.

The background port rewrote the lines of M019 (the read-context total in
``hf_sched_ctx.sv``) and M023 (the parked flag of a host in
``hf_sched_check.sv``), so both report ``line-gone`` as well.

These four rows were then removed from the table, as its rules allow for a
row whose line is gone. Because all four were scheduler rows, four scheduler
rows were drawn in their place, two control and two data, with::

    python3 scripts/mutants.py draw --count 4 --seed sched-2 --units sched

The draw skipped lines whose text occurs more than once in their file, and the
table was committed before any run of the new rows.

.. list-table::
   :header-rows: 1

   * - Id
     - Kind
     - Line
     - Fault
   * - M065
     - control
     - ``hf_sched_arb.sv``, line 114
     - The write queue term of the eligibility check is dropped
   * - M066
     - control
     - ``hf_sched_arb.sv``, line 126
     - The background ready flag is cleared to one
   * - M067
     - data
     - ``hf_sched_ctx.sv``, line 239
     - The background context flag is cleared to one
   * - M068
     - data
     - ``hf_sched_queues.sv``, line 131
     - The queue total is cleared to all ones

M065 leaves two signals unused, which Verilator rejects under ``-Wall``, so it
was a no-build and was removed. A second draw of two rows, one control and one
data, keeps two new control rows in the table::

    python3 scripts/mutants.py draw --count 2 --seed sched-3 --units sched

.. list-table::
   :header-rows: 1

   * - Id
     - Kind
     - Line
     - Fault
   * - M069
     - control
     - ``hf_sched_check.sv``, line 213
     - The line compare of the previous-command check is dropped
   * - M070
     - data
     - ``hf_sched_issue.sv``, line 327
     - The device range term of the injection flag is dropped

M066, M068 and M069 are killed by ``make test-sched``. M067 survives it and
is still a survivor, listed in ``dv/mutants/known_survivors.tsv``, because
its proof ``dv/mutants/eqy/M067.eqy`` has not ended with a pass. The flag leaves
``hf_sched_ctx`` as ``bg_ok_o``, so the context tables alone are not
equivalent, and the proof takes ``hf_sched`` as top. The flag is read by the
arbiter only while its background slot (``bg_valid_q``) is valid and by the
check stage only while it holds a background request (``b_bg_q``). Both
flops are reset to 0, and the flag is loaded from the reserve counts at the
first edge after reset, so no reader sees its reset value.

An earlier attempt at two hosts and eight read and write contexts gave 16,297
partitions after a 12-minute partition step and cut the guards apart,
because their nets were matched. The proof now runs at two hosts with two
read and two write contexts, one of each reserved. The queues, the issue
stage, the weighted arbiter, the FIFOs and the encoder are black boxes, so
their ports must match exactly. The flag, its two guards and every net
between them and a matched net are unmatched, so that each reader of the
flag sits in one partition with its guard (the arbiter's take, the
background issue and the host issue). The guards start at their reset value of 0, and every other flop,
the flag included, starts free, with the reset input free in every cycle.
The sat strategy proves every partition, the one of the arbiter's take
included, and PDR is not needed. With the reset and start value of
``bg_valid_q`` set to 1 in both designs, sat cannot prove the partition of
the arbiter's take, and PDR finds a trace in which it differs, so the proof
depends on the guard. That check ran the three partitions that hold the flag
after the setup step of eqy, and the other two were still proved.

The first run of the proof, with a limit of 3,000 s at a load average of
about 25, proved every one of its 9,592 partitions with sat and was stopped
by the limit before eqy wrote its summary. A second run did not finish in
the time available. The proof is therefore not listed in
``dv/mutants/equivalent.tsv`` and does not run in the mutant stage.

M070 survived the first run, because the scheduler testbench held
``inj_hit_i`` low in every test. Its ``inject`` test now arms each device
number from 10 to 15 on a rank while eight writes go to that rank, and fails
if ``inj_fired_o`` rises, because a device number past the last device
matches no write. The W beats are checked against the testbench's own encoder
as in every test. The test kills M070 (``run --ids M070``).

The run column was filled from the testbench that holds each row's file and
the first test or seed of its target, and it is checked by the runs
themselves. A row whose named run does not kill it still runs the whole
target, so a wrong entry costs time but cannot hide a survivor. Runs with the
column killed M001, M003 to M008, M011 to M013, M027 to M029, M031, M041,
M042, M045 to M050 and M066, M068 to M070 (``all`` for the scheduler rows).
M010 passed its first entry (the host port's default seed) and was killed by
seed ``2468ace013579bdf`` in the whole target, so its run was changed to that
seed. M051 and M052 passed their whole target and their proofs, and M002 its
whole target. The other rows (tracker, corrector, error manager, scrubber,
sparing, subchannel and the older scheduler rows) were not run with the
column in this landing. The cost of the column is measured in the verification guide
(see :doc:`verification`, "Mutant stage with one run per row"). M022's loop line moved to line 97 of ``hf_sched_arb.sv``, and its
row was given the new line.

M010 survived every seed of ``make test-host`` after the port began to
register ``host_port_rst_i``. The mutant starts the timeout sweep at tag 255,
so every visit of the sweep comes one cycle later, and a timeout response
still leaves within the bounds that the interface specification gives. The
sweep order is now stated in the microarchitecture description (see
:doc:`microarchitecture`, "Timeout sweep"). From it the host port testbench
computes the cycle of the timeout response of a single request on a tag drawn
from the seed, for four requests after a reset of ``rst_ni``, and checks it
exactly. The mutant sends each of those responses one cycle late, so the
row's seed kills it, and the row left
``dv/mutants/known_survivors.tsv``. The check is a check of the documented
microarchitecture, and a design with another sweep order that keeps the
interface bounds would fail it as well.

The sparing rows M057 to M060 were moved two lines down, with the same old and
new text, when two index widths were added to ``hf_sparing.sv``. M060's text
occurs twice in that file, so it reported ``line-gone`` until it was moved.

When a sparing revert learned to give up and report its line lost, the event
line of M058 gained the lost-line term. The row now drops the finish term
from the new line (``done_err || release_lost``), the same fault as before,
and M060 was moved to line 318, where its reset of the occupancy count on a
start now sits.

When the demand flag of scrub reads was added, the text of M022 (line 99 of
``hf_sched_arb.sv``), M036 (line 243 of ``hf_err_mgr.sv``), M055 and M056
(lines 88 and 91 of ``hf_scrubber.sv``) moved down. Each text occurs more than
once in its file, so the rows were given their new lines with the same old and
new text. They were not run again after the move.

The M016 proof depends on the pending write address of ``hf_ram_1r1w``. When
that register was loaded in every cycle without an enable, the mutant's index
of an idle bank reached it, and eqy failed on that register in both banks,
although the address is read only while a write is pending. The address keeps
its enable, and the pending data and mask, which M016 does not reach, load in
every cycle.

When ``hf_rdbuf.sv`` and ``hf_regs.sv`` were split into submodules, the rows
on them were moved to the file and line where their text now sits, with the
same old and new text. The seven rows were run again with ``run --ids
M027,M028,M029,M045,M046,M047,M048 --jobs 2`` and are all still killed.

.. list-table::
   :header-rows: 1

   * - Id
     - Before the split
     - After the split
     - Result
   * - M027
     - ``hf_rdbuf.sv``, line 300
     - ``hf_rdbuf.sv``, line 137
     - killed
   * - M028
     - ``hf_rdbuf.sv``, line 368
     - ``hf_rdbuf_release.sv``, line 223
     - killed
   * - M029
     - ``hf_rdbuf.sv``, line 460
     - ``hf_rdbuf_release.sv``, line 286
     - killed
   * - M045
     - ``hf_regs.sv``, line 402
     - ``hf_regs.sv``, line 387
     - killed
   * - M046
     - ``hf_regs.sv``, line 711
     - ``hf_regs.sv``, line 558
     - killed
   * - M047
     - ``hf_regs.sv``, line 226
     - ``hf_regs.sv``, line 206
     - killed
   * - M048
     - ``hf_regs.sv``, line 486
     - ``hf_regs.sv``, line 486
     - killed

Run time
--------

A mutant's cost is the rebuild of the test binary that holds its file, and
its run. With the run column, a row rebuilds one binary where it rebuilt every
binary of its target that includes the file before: one of five for a
primitive row, one of three for a return path row, one of two for a register
block, sparing or ECC row, and one of the firewall and pool map testbenches
for an extent row. Rows of the tracker, scheduler, subchannel, corrector,
error manager and scrubber units build one binary either way and save only
the runs of other tests and seeds. The equivalence proofs are not shortened
by the run column, because a proved row must still pass its whole target.

Measured run times are given under Results.

The processor time of every row is written to ``results.tsv``. The table below
gives the sums per unit of one run with the options of ``make ci`` (``run
--jobs 3 --build-jobs 2 --no-baseline --unit-builds build``, after the unit
test targets had built their testbenches with ``JOBS=2``), on the shared
eight-core machine at a load average of 20 to 28. The rows were run in parts,
because the unit testbenches were still being built: the units prim, ecc,
host, tracker, sched, retpath, errmgr and corr in one call, and the extent,
regs and scrub units in a second call that had finished only M049, M050 and
M051 when the figures were taken. The regs, scrub, sparing and subch rows and
M052 were not measured. The host port rows were run once more after the host
port testbench lost Verilator's optimizations. Every row that finished gave
the same result as before.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Builds and runs (s)
     - eqy (s)
   * - host (host port verilated with optimizations)
     - 9
     - 2,418
     - 0
   * - errmgr
     - 4
     - 813
     - 50
   * - corr
     - 4
     - 713
     - 0
   * - sched
     - 12
     - 884
     - 82
   * - retpath
     - 4
     - 221
     - 29
   * - tracker
     - 4
     - 196
     - 230
   * - prim
     - 4
     - 84
     - 0
   * - ecc
     - 2
     - 30
     - 0
   * - extent (M049, M050, M051)
     - 3
     - 652
     - 38

The first call took 5,361 processor seconds in builds and runs and 392 in eqy
for 43 rows, so the stage is still well above the 3,500 processor seconds
aimed at. With the host port testbench verilated at ``-O0``, M008 took 146
processor seconds instead of 275 and M012 130 instead of 268, but M011, which
fails late in its run, took 379 instead of 368, and M010, which survives and
so runs every seed, 414 instead of 403. The other host port rows were not run
again. The scrub rows M053, M054 and M055 took 137, 136 and 133 processor
seconds, all killed.
Run side by side with the runner before these changes, single rows went from
43 to 13 processor seconds (M005), 47 to 15 (M006), 63 to 29 (M014) and 88 to
54 (M020).

Most of what is left is the Verilator and C++ compile of the large
testbenches. The host port testbench spends about 150 processor seconds in
Verilator with its optimizations, and about 11 without them, which is why it
is verilated with ``-O0`` (its three seeds give the same check counts either
way). The error manager testbench spends about 80 seconds in Verilator and
was not changed. A scheduler row compiles its model in about 44 seconds, and
a whole scheduler run takes 33 seconds at ``-O0`` and 5.5 at ``-O1``, but the
``-O1`` compile takes 123 seconds, so ``-O0`` stays. The corrector keeps
``-O2``, because its main shard alone runs for 57 seconds there, and its
model compiled as one file in 50 seconds at ``-O2`` and 36 at ``-O0``.

Stopping a testbench at its first failing check was tried for the error
manager and gave no measurable saving (M033 took 192 processor seconds
instead of 188), because most of such a row's time is its build, so it was
not kept.

Limitations
-----------

The line filter and the control classification work on single lines with
regular expressions. A multi-line expression is judged line by line, and a
name such as ``full_wr`` makes a line control whatever its role. The draw is
reproducible only with the same coreutils ``shuf``, because its use of the
random source is not specified. The baseline run catches a unit target that
fails on its own, but not one that passes without checking anything.
