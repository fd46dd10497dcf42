Mutation testing
================

The mutant flow measures whether the unit tests notice a broken design. It
plants 67 one-line faults in the RTL, one at a time, and runs each against the
test and seed of its unit that its row names. A fault whose test fails is
killed. A fault that passes its own run and then the unit's whole test target
has survived, and the gap it shows must be closed by a new test or by a proof
that the fault changes nothing.

The faults are kept in one table, ``dv/mutants/mutants.tsv``. Each row holds
the exact line of RTL, the line with its fault, the make target that must
catch it and the run of that target that kills it. The lines are drawn by
``scripts/mutants.py draw`` and the table is committed before any run, so the
choice of lines never depends on the results. Seven rows (M073 and M077 to M082) are
test bugs planted by hand (see Hand-written rows below). A fault is applied to
a copy of the tree in the build folder, never to the work tree and never as an
option of the design.

Units
-----

Every row belongs to a unit and is run against that unit's own test target.
The mapping is a small table at the top of the script. A unit's rows join CI
in the landing where its own tests first pass, when the unit is added to
``MUTANT_CI_UNITS`` in ``dv/mk/mutants.mk``.

======= ================================================================== ===================================
Unit    RTL                                                                Target
======= ================================================================== ===================================
prim    ``rtl/prim/*.sv`` (the macro models are not drawn)                 ``test-prim``
ecc     ``hf_ecc_enc.sv``, ``hf_ecc_check.sv``                             ``test-ecc``
host    ``rtl/host/hf_*.sv`` except ``hf_host.sv``, and ``hf_pool_map.sv`` ``test-host``
tracker ``hf_tracker.sv``, ``hf_trk_*.sv``                                 ``test-tracker``
extent  ``hf_ext_mgr.sv``                                                  ``test-host``
sched   ``hf_sched*.sv``                                                   ``test-sched``
retpath ``hf_rdbuf*.sv``, ``hf_rmw.sv``, ``hf_rsp_switch.sv``              ``test-retpath``
errmgr  ``hf_err_*.sv``                                                    ``test-errmgr``
corr    ``hf_corr*.sv``                                                    ``test-corr``
regs    ``hf_regs*.sv``                                                    ``test-regs``
scrub   ``hf_scrubber.sv``                                                 ``test-scrub``
sparing ``hf_sparing.sv``                                                  ``test-sparing``
subch   ``hf_subch.sv``                                                    ``test-subch``
======= ================================================================== ===================================

Running the mutants
-------------------

You run every row with ``make mutants`` and the rows of the CI units with
``make mutants-ci``. The script can also be called directly::

    python3 scripts/mutants.py run --ids M004,M017 --jobs 2
    python3 scripts/mutants.py run --units prim,ecc --timeout 900

A run first copies the tracked files and the untracked files that git does not
ignore into ``build/mutants/tree``, so every mutant starts from the same
snapshot. Each unit's target is then run once on an unmodified copy. If this
baseline fails, the unit's rows are reported as ``baseline-failed``, because a
kill against a broken test means nothing. ``make mutants-ci`` skips the
baselines and takes the passed test binaries of the unit stages of ``make ci``
instead (``--no-baseline --unit-builds``).

For each row the snapshot is copied to ``build/mutants/<id>/src``, the
recorded line is checked against the old text and replaced by the new text,
and the target is run with ``make -S -C <copy> BUILD=<copy>/build FAIL_FAST=1
<target>``. ``FAIL_FAST=1`` stops the target at its first failing test or
seed, and ``-S`` keeps it so under a ``make -k`` above. If the old text is no
longer on its recorded line but appears exactly once in the file, the mutant
is applied there and the run reports the new line number. The log is kept in
``build/mutants/<id>/run.log``, and the copy is deleted afterwards unless you
pass ``--keep``. ``--jobs`` (mutants in parallel) and ``--build-jobs`` (the
``JOBS`` value of each build) share the machine, so keep their product at 4 or
below when you call the script by hand. Under ``make -j`` the script takes one
slot of the make job server for every mutant, each build takes its compile
slots from the same server, and ``--jobs`` only bounds the number of open
copies. Rows with an equivalence proof start first, then the rows with the
largest test binaries.

Before the target runs, the test binaries of the unit's passed baseline (or
those in the folder given with ``--unit-builds``) are placed in the copy with
their file times, so make rebuilds only the binaries whose sources include the
mutated file. The Verilator wrapper records every call, and a row whose target
never called Verilator is reported as ``not-rebuilt``. Each mutant's model is
compiled as one C++ file (``VM_PARALLEL_BUILDS=0``), because one changed line
also changes the layout of the model's root class, whose header every split
file includes. The Verilator runtime is compiled once for each set of compiler
flags: the runner sets ``OBJCACHE`` to a wrapper that keys each runtime object
on its compiler arguments and source, keeps it in ``build/mutants/objects``
and copies it into later builds, and passes every other compile to ccache
when it is installed.

The ``run`` column of a row names one run of its target, for example
``host_port:deadbeefcafef00d`` or ``default:1``. The runner passes it to make
in the unit's run variable, so only that test binary is rebuilt and only that
test and seed run. If the mutant passes that run, the whole target runs on the
same copy before the row can count as a survivor, and the summary lists such
rows so that you can correct their run. ``all`` runs the whole target at once,
for units whose target is a single run and for the proved and waived rows.
With ``--whole`` every row runs its whole target, which is how you find a run
for a new row.

=============================== =============================== ==============================================
Target                          Run variable                    A run is
=============================== =============================== ==============================================
``test-prim``                   ``PRIM_RUNS``                   a test, for example ``prim_fifo``
``test-ecc``                    ``ECC_RUNS``                    ``enc`` or ``check``
``test-host``                   ``HOST_RUNS``                   a test, or ``host_port:`` and a seed
                                                                (``default`` for the built-in one)
``test-tracker``                ``TRACKER_RUNS``                a test of the default configuration, for
                                                                example ``snap``
``test-retpath``                ``RETPATH_RUNS``                ``rdbuf``, ``rmw`` or ``rsp_switch``
``test-errmgr``, ``test-scrub`` ``ERRMGR_RUNS``, ``SCRUB_RUNS`` a seed
``test-corr``                   ``CORR_RUNS``                   a shard, for example ``main``
``test-regs``                   ``REGS_RUNS``                   ``default`` or ``minimal``
``test-sparing``                ``SPARING_RUNS``                ``default`` or ``wide``, a colon and a seed
``test-sched``, ``test-subch``  none                            ``all`` only
=============================== =============================== ==============================================

Each row ends with one result.

=============== ========= ====================================================================================
Result          Counts as Meaning
=============== ========= ====================================================================================
killed          passed    The build succeeded and the target failed (a check, an assertion or the testbench's
                          cycle watchdog)
survived        failed    The target passed with the fault in place
equivalent      passed    Survived, and the row's eqy proof passed on the mutated copy
waived          neither   Survived, and the row is listed in the waivers file
known-survivor  neither   Survived, and the row is listed in ``dv/mutants/known_survivors.tsv`` with its
                          reason. This is not a waiver: the row still lacks a test or a proof, and the README
                          lists it as a known issue
error           failed    The build or run was stopped by the system (a signal, lack of memory) or by the
                          wall-clock limit twice, the second time alone
no-build        neither   Verilator or the compiler rejected the mutated RTL with a diagnostic
line-gone       neither   The old text is no longer in the file
baseline-failed failed    The unit's target fails without any fault
not-rebuilt     failed    No binary of the target was built from the mutated copy
=============== ========= ====================================================================================

A wrapper around Verilator keeps the output and exit status of every call.
A row is a no-build only when Verilator or the compiler exits normally with a
diagnostic on the design (a ``%Error`` or ``%Warning`` line, or a compiler
``error:`` line), so a fault that only trips a ``-Wall`` warning (for example
a dropped term that leaves a signal unused) is a no-build and not a kill. A
build or run that is killed by a signal, runs out of memory, crashes inside
Verilator or passes the wall-clock limit is stopped, not judged. Stopped rows
run again after every other row, one at a time, and a row stopped a second
time is an error, which fails the stage. A wall-clock timeout is never a kill;
only a testbench's own cycle watchdog turns a hang into a failed test. The
default limit is four times the unit's baseline time, and at least 600 s.
Without a baseline run, as in ``make mutants-ci``, the baseline is taken as
600 s, so the limit is 40 minutes.

Before each build the runner compares the machine's available memory, less
what its own running builds may still take, with the unit's expected peak
(7 GB for a sparing row, whose one-file compile alone takes 5.4 GB in gcc,
3 GB for a subchannel row and 2 GB for the others, each raised to the largest
peak seen in the run) and waits while it is short. After 900 s it starts the
build anyway, but only while none of its own builds runs. Mutant builds run
with an ``oom_score_adj`` of 500, so that the kernel stops them ahead of other
work, because a stopped row gets its second try. The summary gives the peak
memory of a build and run for each unit.

The run prints each mutant as it finishes, with the processor time of its
build and run and of its eqy proof, and a summary table. It writes
``build/mutants/results.tsv`` with these times in the columns ``test_cpu`` and
``eqy_cpu``, prints their totals and ends with ``mutants: N passed, M
failed``. It exits nonzero if any row failed, and a run that selects no rows
fails. No-build and line-gone rows are listed separately and must be removed
from the table in the next landing.

The table
---------

``dv/mutants/mutants.tsv`` is tab-separated with one header line and the
columns id (``M`` and a three-digit number, never reused), unit, kind
(``control`` or ``data``), file, line (at the time of the draw), old (the exact
line, with its indentation), new (the line with the fault), target and run. A
tab or a backslash inside a line of RTL is written as ``\t`` or ``\\``.

The table is changed only in four ways. A draw appends rows, and the ids
continue from the highest one in the table. A row written by hand, to check
that the unit tests notice a fault in a mechanism that no draw reached, is
appended in the same way and listed under Hand-written rows. A row is removed
when it does not build or its line is gone. When code moves, a row is given
the file and line where its old text now sits. Its old and new text are never
edited, so a survivor is answered by a new test or a proof and never by
choosing another fault. The run column is not part of the fault and can be set
at any time to a run that kills the row.

Drawing lines
-------------

The table is drawn with a fixed seed::

    python3 scripts/mutants.py draw --count 30 --seed <seed>

``--units`` restricts a draw to some units, for example to add rows for a unit
whose RTL arrives late. Lines that already have a row are never drawn again.

A line is a candidate if at least one operator below applies to it. Comments,
blank lines, declarations (including the rest of a declaration that spans
lines), module headers and port lists, parameter overrides, preprocessor
lines, the assertion blocks between ```ifndef SYNTHESIS`` and ```endif``,
lines that name ``rst_ni`` or an assertion or system task, and lines whose
exact text occurs more than once in their file are skipped. The last rule
keeps out lines that a run could not find again once they move. A candidate is
``control`` if it holds ``if``, ``else`` or ``case``, or a name that contains
state, valid, ready, enable, grant, credit, busy, full, empty, count or pointer
(and their usual abbreviations). Every other candidate is ``data``.

Half of the count (rounded down) is drawn from control lines and the rest from
data lines. The count is split over the units in proportion to their
candidate lines, with at least one for each unit. Within each unit and kind
the lines are picked by ``shuf -n`` with a random source of fixed bytes
derived from the seed, so the same tree and seed always give the same table.

The operators form a fixed list. For each drawn line the list is shuffled with
a generator seeded by the seed, the file, the line number and the text, and
the first operator that applies is used. If it applies in several places on
the line, one place is picked with the same generator. An operator can move a
constant index or a generate loop bound out of range, and Verilator then
rejects the copy as a no-build.

================ =====================================================
Operator         Fault
================ =====================================================
eq-to-ne         ``==`` becomes ``!=``
ne-to-eq         ``!=`` becomes ``==``
and-to-or        ``&&`` becomes ``||``
or-to-and        ``||`` becomes ``&&``
lt-to-le         ``<`` becomes ``<=``
le-to-lt         ``<=`` becomes ``<`` (not a nonblocking assignment)
gt-to-ge         ``>`` becomes ``>=``
ge-to-gt         ``>=`` becomes ``>``
add-to-sub       Binary ``+`` becomes ``-``, outside a part-select
sub-to-add       Binary ``-`` becomes ``+``, outside a part-select
drop-not         ``~x`` becomes ``x``
drop-lnot        ``!x`` becomes ``x``
one-to-zero      ``1'b1`` becomes ``1'b0``
zero-to-one      ``1'b0`` becomes ``1'b1``
fill-one-to-zero ``'1`` becomes ``'0``
fill-zero-to-one ``'0`` becomes ``'1``
xor-to-or        Binary ``^`` becomes ``|``
swap-ternary     The two arms of ``c ? a : b`` are exchanged
drop-term        The right-hand term of an ``&&`` or ``||`` is removed
index-plus-one   A constant index ``[n]`` becomes ``[n+1]``
================ =====================================================

Survivors and waivers
---------------------

A survivor must be answered in the landing that finds it. Usually you write a
new test in the unit's own target that fails with the fault in place, and you
check it with ``run --ids <id>``. If you believe the fault cannot change any
output, prove it with eqy and list it in ``dv/mutants/equivalent.tsv``.

At most two survivors can be waived, each with a written reason. A waiver is a
line in ``dv/mutants/waivers.tsv`` with the columns id, reason and proof. The
proof column names the command that shows the equivalence, or says plainly
that no proof was run. The run refuses a waivers file with more than two lines
or with an empty reason or proof column, and it reports a waiver whose mutant
is now killed so that you can remove it.

Equivalence proofs
------------------

Each line of ``dv/mutants/equivalent.tsv`` holds the columns id, eqy and note,
where eqy names the proof's configuration in ``dv/mutants/eqy/``. The
configuration reads the unit twice with ``read_slang -DSYNTHESIS`` and the
unit's module as top, once from ``gold/`` (the unmodified tree) and once from
``gate/`` (the mutated copy), which the script makes as links in the proof's
folder. For a listed row, ``run`` starts the proof at the same time as the
row's test, and stops it when the test kills the mutant. If the test passes,
the row becomes ``equivalent`` only if eqy reports PASS. A failed or
unfinished proof, a missing eqy and a timeout (the ``--timeout`` value, or
3,600 s) leave the row a survivor. The log is kept in
``build/mutants/<id>/eqy/eqy.log``. Under a make job server eqy is called
without ``-j`` and takes a further slot for each partition whenever one is
free. Without a job server it runs ``--proof-jobs`` processes (2 by default).
You can run the proofs alone, without the unit tests::

    python3 scripts/mutants.py --build build/eqy prove --ids M016,M022

Every configuration ends with a ``[collect *]`` section that joins the bits of
each matched net into one partition, because eqy otherwise starts a solver
process for every bit of the 512-bit nets. The processor times below were
measured with one eqy job on a shared machine (``prove --ids``). They grow
with the load: at a load average of 20 to 28 the M052 proof took 1,590
processor seconds.

==== ========================= ============== ================================================================
Id   Unit and module           Processor time Scope
==== ========================= ============== ================================================================
M016 tracker, ``hf_tracker``   95 s           2 hosts, 2 banks, 16 entries, one subchannel, RAM macros as
                                              black boxes
M022 sched, ``hf_sched_arb``   18 s           default configuration
M030 retpath, ``hf_rmw``       14 s           default configuration
M035 errmgr, ``hf_err_evq``    21 s           default configuration, event FIFO mapped to flops
M044 sched, ``hf_sched_check`` 18 s           2 hosts, 8 read and 8 write contexts, pending flags start at
                                              zero
M051 extent, ``hf_ext_mgr``    14 s           default configuration, table RAM macros as black boxes
M052 extent, ``hf_pool_map``   509 s          default configuration, table macro split into a black-box array
                                              and its read register, manager starts idle
M067 sched, ``hf_sched``       61 s           2 hosts, 2 read and 2 write contexts (one of each reserved),
                                              queues, issue stage and weighted arbiter as black boxes, guard
                                              flops start at zero
==== ========================= ============== ================================================================

The note column of ``dv/mutants/equivalent.tsv`` gives the argument of each
proof. The reduced and unusual scopes are these:

* M016. The eqy partition step grows with the square of the number of data
  bits, and the full tracker did not finish it within 15 minutes. The proof
  keeps the 512-bit write buffer (its width is a package constant) at two
  hosts and two banks. The mutated line sets the index of a bank that no host
  is offered, and it is read only where that bank has no take, so the argument
  does not depend on the host count. The RAM macros are black boxes, so the
  proof also shows that their ports see identical values. The nets from the
  bank's host map to its write enable and write address are left unmatched,
  because eqy would otherwise cut them apart. The proof depends on the enable
  of the pending write address in ``hf_ram_1r1w``, so that register keeps it.
* M044 changes the reset value of a flop, so its proof starts from a known
  state: the pending flags start at their reset value of zero and every other
  flop is free. The flags, the index and the insert and remove terms are left
  unmatched, so that the index sits in one partition with the flag that guards
  its reads, which is proved by the ``sby`` strategy with ``abc pdr``. A gate
  that writes the index with a wrong value fails in that partition. The
  shipped sizes give about 32,000 partitions, and the proof was not run there.
* M052 requests the extent table RAM in every cycle in which no other request
  is made. Only the read register of the RAM changes, and the manager uses its
  data only in the cycle after it accepted a command, when both designs have
  just read the same word. ``hf_ext_mgr`` alone is not equivalent, because a
  command accepted during the load sweep checks older read data, so the proof
  takes ``hf_pool_map`` as top, where the sweep and the ready input are never
  high together. It reads ``dv/mutants/eqy/fakeram7_256x32_split.sv`` in
  place of the macro model: the same macro as a black-box array with a
  combinational read and the read register around it, so only the read
  register is left to prove. The state, the read path and every net between
  the read data and a flop are left unmatched, the scripts do not run ``opt``,
  and the partitions with the read register are proved by PDR. A gate in
  which the accept cycle makes no read fails there. The split model was
  compared with the macro model at four words by a separate PDR run, which is
  not part of the flow.

The joined M030 configuration reports FAIL for a gate whose merge loop takes
the byte where the mask is clear, so that proof is not vacuous either.

Hand-written rows
-----------------

M073 and M077 to M082 were not drawn. They are deliberate test bugs in the
rules that keep work which waits for a host's response credits from holding
what the other hosts need, as the interface specification describes under
Credits. They do not count towards the drawn faults, and their kind follows
the rule of the draw. M074 to M076, the first rows of the gate, left the table
as line-gone when the write share and the firewall's count were rewritten.

==== ====================== ============================================== =======================
Id   File                   Fault                                          Target and run
==== ====================== ============================================== =======================
M073 ``hf_sched_ctx.sv``    The read share of a host that allocates in     ``test-sched``, all
                            this cycle no longer looks at the open flag
M077 ``hf_firewall.sv``     The take flag is always set, so a closed host  ``test-host``,
                            takes entries beyond its reserved number       firewall
M078 ``hf_firewall.sv``     A closed host takes one entry more than its    ``test-host``,
                            reserved number (``<`` becomes ``<=``)         firewall
M079 ``hf_sched_ctx.sv``    The write share of a host in a cycle without   ``test-sched``, all
                            a host write allocation no longer looks at
                            the open flag
M080 ``hf_sched_ctx.sv``    The write cap flag no longer looks at the      ``test-sched``, all
                            writes the host is owed, so its completion
                            queue can overflow
M081 ``hf_tracker.sv``      A descriptor removed from a retiring host's    ``test-tracker``, all
                            queue no longer frees its entry
M082 ``hf_rdbuf_wrec.sv``   A background write context is popped from its  ``test-retpath``, all
                            free queue in a cycle in which a host B takes
                            the free port, so it is never freed
==== ====================== ============================================== =======================

The old text of M073 occurs twice in ``hf_sched_ctx.sv``, in two branches of
the share, so a run finds it only on its recorded line. When that line moves,
give the row its new line number before the next run, or it is reported as
line-gone. M077 sets the flag instead of dropping ``take_ok_q`` from
``s2_alloc``, because the dropped term leaves ``take_ok_q`` unused, which
``-Wall`` rejects as a no-build.

Outcomes
--------

The table gives the outcome of every row in the latest ``.ci/run``, from a
clean clone on eight cores: 60 killed, 8 proved equivalent and 2 waived of 70
rows, the seven hand-written rows among the killed. M071 was killed by the sparing testbench's progress
watchdog (see below). Ids without a
row (M009, M018, M019, M023, M025, M026, M057, M058, M065 and M074 to M076)
left the table as line-gone or no-build, as the table rules allow. M019 and M023 lost their
lines when the background port rewrote them, M057 and M058 left as line-gone
when the sparing engine lost their lines, M025 and M026 fault a line that
occurs seven times in its file since error injection was added, and M065
leaves two signals unused, which Verilator rejects under ``-Wall``. Two draws
of the sched unit (seeds ``sched-2`` and ``sched-3``) added M066 to M070 in
their place, and a draw of the sparing unit (seed ``sparing-2``) added M071
and M072.

==== ======= ======= ======================= ========================== ======================================
Id   Unit    Kind    File                    Run                        Outcome
==== ======= ======= ======================= ========================== ======================================
M001 prim    control ``hf_fifo.sv``          prim_fifo                  killed
M002 prim    control ``hf_fifo.sv``          all                        waived
M003 prim    data    ``hf_gf_pkg.sv``        prim_gf                    killed
M004 prim    data    ``hf_wrr_arb.sv``       prim_arb                   killed
M005 ecc     control ``hf_ecc_enc.sv``       enc                        killed
M006 ecc     data    ``hf_ecc_check.sv``     check                      killed
M007 host    control ``hf_addr_decode.sv``   addr_decode                killed
M008 host    control ``hf_host_port.sv``     host_port:default          killed
M010 host    control ``hf_host_port.sv``     host_port:2468ace013579bdf killed by the timeout response cycle
                                                                        check
M011 host    data    ``hf_host_port.sv``     host_port:default          killed
M012 host    data    ``hf_host_tags.sv``     host_port:default          killed
M013 host    data    ``hf_host_tags.sv``     host_port:default          killed
M014 tracker control ``hf_tracker.sv``       alloc                      killed
M015 tracker control ``hf_trk_wbuf.sv``      alloc                      killed
M016 tracker data    ``hf_tracker.sv``       all                        equivalent at a reduced tracker size
M017 tracker data    ``hf_trk_snap.sv``      snap                       killed
M020 sched   control ``hf_sched_issue.sv``   all                        killed
M021 sched   control ``hf_sched_queues.sv``  all                        killed
M022 sched   data    ``hf_sched_arb.sv``     all                        equivalent
M024 sched   data    ``hf_sched_check.sv``   all                        killed
M027 retpath control ``hf_rdbuf.sv``         rdbuf                      killed
M028 retpath control ``hf_rdbuf_release.sv`` rdbuf                      killed
M029 retpath data    ``hf_rdbuf_release.sv`` rdbuf                      killed
M030 retpath data    ``hf_rmw.sv``           all                        equivalent
M031 host    control ``hf_host_port.sv``     host_port:default          killed
M032 sched   data    ``hf_sched_check.sv``   all                        killed
M033 errmgr  control ``hf_err_count.sv``     1                          killed
M034 errmgr  control ``hf_err_evq.sv``       1                          killed
M035 errmgr  data    ``hf_err_evq.sv``       all                        equivalent
M036 errmgr  data    ``hf_err_mgr.sv``       1                          killed
M037 corr    control ``hf_corr_bm.sv``       main                       killed
M038 corr    control ``hf_corrector.sv``     main                       killed
M039 corr    data    ``hf_corr_bm.sv``       main                       killed
M040 corr    data    ``hf_corr_pkg.sv``      all                        waived
M041 host    control ``hf_host_port.sv``     host_port:default          killed
M042 host    data    ``hf_host_tags.sv``     host_port:default          killed
M043 sched   control ``hf_sched_issue.sv``   all                        killed
M044 sched   data    ``hf_sched_check.sv``   all                        equivalent at two hosts and eight
                                                                        contexts
M045 regs    control ``hf_regs.sv``          default                    killed
M046 regs    control ``hf_regs.sv``          default                    killed
M047 regs    data    ``hf_regs.sv``          default                    killed
M048 regs    data    ``hf_regs.sv``          default                    killed
M049 extent  control ``hf_ext_mgr.sv``       pool_map                   killed
M050 extent  control ``hf_ext_mgr.sv``       pool_map                   killed
M051 extent  data    ``hf_ext_mgr.sv``       all                        equivalent
M052 extent  data    ``hf_ext_mgr.sv``       all                        equivalent in ``hf_pool_map``
M053 scrub   control ``hf_scrubber.sv``      1                          killed
M054 scrub   control ``hf_scrubber.sv``      1                          killed
M055 scrub   data    ``hf_scrubber.sv``      1                          killed with ``scrub_en`` held across
                                                                        ``rst_ni``
M056 scrub   data    ``hf_scrubber.sv``      1                          killed
M059 sparing data    ``hf_sparing.sv``       default:1                  killed
M060 sparing data    ``hf_sparing.sv``       default:1                  killed
M061 subch   control ``hf_subch.sv``         all                        killed
M062 subch   control ``hf_subch.sv``         all                        killed
M063 subch   data    ``hf_subch.sv``         all                        killed
M064 subch   data    ``hf_subch.sv``         all                        killed
M066 sched   control ``hf_sched_arb.sv``     all                        killed
M067 sched   data    ``hf_sched_ctx.sv``     all                        equivalent at two hosts and two
                                                                        contexts of each kind
M068 sched   data    ``hf_sched_queues.sv``  all                        killed
M069 sched   control ``hf_sched_check.sv``   all                        killed
M070 sched   data    ``hf_sched_issue.sv``   all                        killed by the ``inject`` test
M071 sparing control ``hf_sparing.sv``       default:1                  killed
M072 sparing data    ``hf_sparing.sv``       default:1                  killed
M073 sched   data    ``hf_sched_ctx.sv``     all                        killed
M077 host    data    ``hf_firewall.sv``      firewall                   killed
M078 host    data    ``hf_firewall.sv``      firewall                   killed
M079 sched   data    ``hf_sched_ctx.sv``     all                        killed
M080 sched   data    ``hf_sched_ctx.sv``     all                        killed
M081 tracker data    ``hf_tracker.sv``       all                        killed
M082 retpath control ``hf_rdbuf_wrec.sv``    all                        killed
==== ======= ======= ======================= ========================== ======================================

The rows whose notes need more than the table gives:

* M002 and M040 are waived with written reasons and no formal proof
  (``dv/mutants/waivers.tsv``). M040 sets the inverse-table entry for zero to
  ``8'hff``. The Chien search reads that entry only at a repeated root of the
  locator, and a locator with a repeated root has fewer distinct roots than
  its length, so the line is marked as failed and leaves with its raw data.
  No eqy proof exists, because the outputs of ``hf_corr_chien`` do differ and
  the masking depends on the root count over four chunks.
* M010 starts the timeout sweep at tag 255, so every visit of the sweep comes
  one cycle later, and a timeout response still leaves within the bounds of
  the interface specification. The host port testbench computes the cycle of
  the timeout response of a single request from the sweep order of the
  microarchitecture description (Timeout sweep), for four requests after a
  reset of ``rst_ni``, and checks it exactly, which the row's seed catches.
  This is a check of the documented microarchitecture: a design with another
  sweep order that keeps the interface bounds would fail it as well.
* M012, M013 and M042 fault lines of the tag table, which moved with their
  rows from ``hf_host_port.sv`` into ``hf_host_tags.sv``. Its updates are
  procedural loops there, so M012 faults the ``bind_hit[t]`` term of the
  decode loop and M013 compares the opcode input ``req_opcode_i``, each with
  the same operator as before. The eight rows of the two files were run again
  after the move (``--ids`` of the eight, against the passed unit build), and
  each was killed on its run.
* M054, M055 and M056 are killed by the full queue and patrol start tests of
  ``make test-scrub``. M055 shows only while ``scrub_en`` is held set across
  ``rst_ni``, as the unit test does. In the whole block the register block
  clears ``scrub_en`` at reset, so the fault cannot be seen there.
* M067 resets ``bg_ok_q`` of ``hf_sched_ctx`` to 1, which no reader sees,
  because its guards ``bg_valid_q`` and ``b_bg_q`` are reset to 0 and the flag
  is loaded at the first edge after reset. Its proof takes ``hf_sched`` as top
  and leaves the flag, its guards and the nets between them unmatched, so that
  each reader of the flag shares a partition with its guard. The guards start
  at 0 and every other flop, the flag included, starts free. All three
  partitions that hold the flag are proved by induction at depth 2. With the
  guard's reset value set to 1 in both designs, PDR finds a trace, so the
  proof depends on the guard.
* M070 drops the device range term of the injection flag. The ``inject`` test
  of ``make test-sched`` arms each device number from 10 to 15 on a rank while
  eight writes go to that rank, and fails if ``inj_fired_o`` rises.
* M071 loads a new line in the same cycle as a retry. The retry takes the
  request register, and the new line's slot is marked issued but never
  requested, so the pass hangs with its watermark below that line. The sparing
  testbench's progress watchdog (verification guide, Scrubber and sparing unit
  tests) fails the run at cycle 15,310 of seed 1, in the random test, 9,601
  cycles after the last unlock. Before the watchdog every later test waited
  out the job limit, and the run lasted 3.3 million cycles.

Run time
--------

A mutant's cost is the rebuild of the test binary that holds its file, and its
run. With the run column a row rebuilds one binary: one of five for a
primitive row, one of three for a return path row, one of two for a register
block, sparing or ECC row, and one of the firewall and pool map testbenches
for an extent row. The tracker, scheduler, subchannel, corrector, error
manager and scrubber rows build one binary either way. The equivalence proofs
are not shortened, because a proved row must still pass its whole target.
Most of what is left is the Verilator and C++ compile of the large
testbenches. The short unit testbenches are compiled at ``-O0`` (the host port
testbench spends about 150 processor seconds in Verilator with its
optimizations and about 11 without), and the corrector keeps ``-O2``, because
its main shard alone runs for 57 seconds there.

The stage ``mutants-ci`` took 475 s and 2,606 processor seconds in the
eight-core CI run of the release tree, with 707 of 712 compiles found in a
warm object cache, and M071 and M072 took 76 s and 70 s. In the eight-core CI
run of the present tree, with 131 of 833 compiles found in the object cache and
layout runs and another build beside it, it took 1,654 s and 7,294 processor
seconds, and rows waited for memory. An earlier tree, with
the tag table in its own module, took 831 s and 5,450 processor seconds with
an empty object cache, more than the 3,500 processor seconds aimed at (see
the verification guide, CI time), and M071 and M072 took 4 minutes 53 s and 4
minutes 45 s there. ``make mutants``, which also runs the baselines, was not
timed on this release.

The table gives the wall time of the sparing rows before and after the
progress watchdog, each with the rebuild of the sparing testbench, on a
machine shared with layout runs. The times before come from one run of every
row with the baselines (``run --jobs 2 --build-jobs 2``). The times after come
from a run of the sparing rows (``run --units sparing --jobs 1 --build-jobs 2
--no-baseline --unit-builds build``), whose runtime object cache started empty.
Every row gave the same outcome in both runs. M059, M060 and M072 fail within
seconds of simulation either way, so their time is the rebuild, which takes
five to six minutes. In the run before, no row of another unit took longer
than the 3 minutes 51 seconds of M011, so the other testbenches were left as
they are.

==== ============ =========== =====================================================
Id   Before       After       Ends at
==== ============ =========== =====================================================
M059 4 min 58 s   5 min 39 s  a testbench check within the first five cycles
M060 4 min 44 s   6 min 42 s  an engine assertion within the first five cycles
M071 34 min 42 s  6 min 29 s  the job limit before, the progress watchdog after (11 s
                              of simulation)
M072 4 min 49 s   5 min 22 s  an engine assertion within the first five cycles
==== ============ =========== =====================================================

Limitations
-----------

The line filter and the control classification work on single lines with
regular expressions. A multi-line expression is judged line by line, and a
name such as ``full_wr`` makes a line control whatever its role. The draw is
reproducible only with the same coreutils ``shuf``, because its use of the
random source is not specified. The baseline run catches a unit target that
fails on its own, but not one that passes without checking anything.
