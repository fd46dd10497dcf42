Top-level verification
======================

The top-level testbench drives ``hf_pmc_top`` at its ports and checks every
response against a C reference model. The model and the tests are written
from the interface specification and the ECC specification, never from the
RTL. The testbench runs on Verilator with ``--timing`` and ``--assert``, so
the assertions inside the design are checked in every test.

Structure
---------

================================ ==================================================
File                             Contents
================================ ==================================================
``dv/tb/hf_tb_top.sv``           Clock, reset, the design, the port models, the
                                 watchdog and every test
``dv/tb/hf_tb_host.sv``          Host link model and scoreboard, one per host port
``dv/tb/hf_tb_axi_mem.sv``       AXI memory model and protocol checker, one per
                                 subchannel port
``dv/tb/hf_tb_apb.sv``           APB driver and register checker
``dv/tb/hf_tb_tests_regs.svh``   Register block tests
``dv/tb/hf_tb_tests_scrub.svh``  Scrubber and sparing engine tests, AXI line
                                 monitor
``dv/tb/hf_tb_regs.c``           Register table built from
                                 ``sw/include/hf_pmc_regs.h``
``dv/tb/hf_tb_pkg.sv``           DPI imports, test knobs, counters, random
                                 generator, register model
``dv/model/hf_model.c``          Reference model and the stored memory contents
``dv/model/hf_rs.c``             RS(80,64) codec used by the model
``dv/tests/top_tests.txt``       Test list with seeds and builds
``dv/tests/known_issues.txt``    Tests that fail because of the design, with
                                 reasons
================================ ==================================================

The testbench is synchronous. Each model samples the design's outputs on the
rising clock edge and drives its inputs with nonblocking assignments, so a
handshake is seen by both sides on the same edge. Every random choice is drawn
from xorshift generators seeded by ``+seed``, one stream per model, and the
design starts from random flop values (``+verilator+rand+reset+2``).

Host link model
~~~~~~~~~~~~~~~

Each host model counts the request credits it receives and sends a request
only while it holds one. It returns response credits at random, at a
programmable rate, and never lets the block hold more than ``RspCreditMax``
of them unless a test asks for that violation. Tags come from a free list,
taken from either end so that a freed tag is often reused at once. A host
sends queued directed requests first and otherwise draws random traffic with
programmable rates of reads, partial writes, poison, decode misses and
accesses to a small set of hot lines.

When a request is sent, the model is called with it and returns the outcome
to expect. The host keeps that outcome under the tag until the response
arrives, and a response is checked against it field by field.

AXI memory model
~~~~~~~~~~~~~~~~

Each subchannel port has a memory model that stores WDATA and WUSER as they
are written. Reads return after a programmable latency with random jitter,
and responses to different IDs are reordered at random. AR, AW and W ready
are driven low at random. A line can be set to answer every read with
SLVERR on RRESP or every write with SLVERR on BRESP, and the write is then
not stored. A stuck fault table per subchannel, rank and device either XORs
a pattern into the device's eight bytes, replaces them with a fixed pattern,
or replaces them with garbage that differs from line to line, on every read.
This covers a single bad symbol up to a device that returns garbage.

The model checks the manager side of the port: valid and payload are held
until ready, AxLEN is 0, AxSIZE is 6, AxBURST is INCR, the address is line
aligned, WSTRB is all ones, WLAST is set, ARID is below 128 and AWID below
64, no ID is reused while outstanding, and no command is issued to a line
while a write to it is outstanding, or a write while any command to it is.

APB driver and register model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The APB driver runs the accesses that tests queue, one setup and one access
phase each, and checks every one. The register model behind it takes every
offset, field mask, reset value and kind from the C register header through
``dv/tb/hf_tb_regs.c``, which includes the header and lists every register
of the map. Nothing of the map is typed again in SystemVerilog, so a header
that differs from the design fails the register tests. The driver expects
``PSLVERR`` exactly where the access rules of the interface specification
give it, zero data with every refused read, the shadow word from a CFG read
and the header's value from ``ID`` and ``BUILD``. Live status is checked
where a test gives an expected value.

A commit is followed in the model at the edge after its setup phase, from
which requests that the hosts send reach the decoder after the active copy
has changed. The model then takes the new windows and the new injection
setting. Each host model predicts every request that is still outstanding a
second time under the new map. A response must match one of the two
predictions, and within one host no request may match only the old map after
an earlier one has matched only the new map. A write in flight at the commit
may land under either map, so both of its lines become unknown. This applies
to a commit that changes a window or the injection, re-arms an injection or
starts an extent command. A commit of other settings, such as ``HOST_CTRL``,
leaves every expectation as it is.

Reference model
~~~~~~~~~~~~~~~

The model holds the default decoder windows and the static partition of the
interface specification, the contents of every line as its owner sees them
(data, poison, and whether the contents are known), and the stored codewords.
A line that was never written holds a fixed pattern derived from its
subchannel and address, encoded as a valid codeword, so data from any other
line never matches it.

For each request the model decodes the window, the subchannel and the
subchannel line, checks the permission of the extent and predicts the status,
the kind, the poison flag and the data. Writes are applied when the request
is sent and reads are predicted at the same moment. This is exact because the
specification orders one host's requests to one line and no line is writable
by two hosts. A partial write merges by mask into the line that its read
returns. A write with poison makes the line poisoned, a partial write to a
poisoned or uncorrectable line leaves it poisoned and a full write clears it.

A read is classified by passing the stored codeword, with the injected
device faults applied, through the codec. A zero remainder gives the data, a
remainder equal to the poison marking gives poison and an AXI read error
gives poison. Any other remainder is decoded in the normal layout. A
decodable line is expected with the corrected data and any other line
poisoned, and a decode to a wrong codeword is counted as a miscorrection, for
which either the decoded data or poison is accepted. The switch
``HF_MODEL_CORRECTOR_DEFAULT`` in ``dv/model/hf_model.h`` is 1. You can set
``+corrector=0`` to expect poison for every line that needs correction, as
the design behaved before the corrector was built.

The model also counts, per subchannel, the line reads (host reads, the reads
of partial writes, and the scrub and sparing reads it follows) that the
corrector corrects and those that are uncorrectable or answered with an AXI
read error. Until the error manager is
built, the top level counts the correction records of each subchannel in two
status counters (``g_subch[s].corr_lines_q`` and ``g_subch[s].uncorr_lines_q``
in ``hf_pmc_top``). The corrector tests and dev_fault compare them with the
model after the last response. A subchannel with reads of lines that the
model cannot predict is skipped, and the log says so.

A write in flight at a port reset, at a fatal error or at ``rst_ni`` may or
may not land. Because one host's writes to one line take effect in order, the
writes that land are always the oldest ones, so the line then holds one of a
few versions: its contents before the first lost write, or after any one of
them. The model keeps every write until its completion as a pending write
with the versions it replaced, and at a reset it turns the pending writes of
the port into the set of versions of each line. A later read must match one
of them, a partial write is merged into each of them, and a full write
leaves one. A line with more than eight versions becomes unknown. A write of
the reset port that reaches memory after the model has let it go must store
one of the line's versions. It may also store the version the line already
holds, because a test that repeats its traffic after ``rst_ni`` writes the
same data again.

Timed-out writes and writes answered with an AXI error leave their line
unknown. A read of an unknown line is checked for its status only, until a
full write makes the line known again.

The model also follows the error injection of the register block. A write to
the programmed subchannel and rank, made while the injection is active, is
stored with the pattern XORed into the programmed device, and a once-injection
disarms itself at its first write. The pattern is kept with the version of
the line that the write made, so a line with several versions after a port
reset carries the injection of each. Reads of such lines are classified like
any other.

The model holds the extent table and each host's windows. A window or an
extent command changes them when the testbench sends the commit, and the
extent stays changing until the testbench has read the command's end in
``EXT_STATUS``. A request whose permission differs before and after the
command, sent while the extent is changing, or sent before the command and
answered after it, may be served or refused. The model predicts it as
served, and a write is applied with an undo record. If the response is
``HF_ST_PERM_ERR`` the scoreboard accepts it with no data and the model takes
the write back, restoring the line to its state before the earliest refused
write, because refused requests are the last ones a host sent to the extent.
The writes that one release can refuse form a run, from the line's first
write after the previous release to the end of this one. Refusals arrive in
any order and while the host is still sending, so a write of the run can be
applied after an earlier refusal was taken back. Every refusal therefore
restores the state before the run's earliest refused write. A refusal of a
write sent during an add, or one that arrives after a later run has written
the line, cannot be taken back exactly and leaves the line unknown. So does a
refusal of a line whose contents were lost after the earliest refused write,
for example at the commit of an extent command, because the pending writes
that the saved versions depend on were dropped with them. A host write whose
earlier contents were lost is taken as landed with any word.
Every other access to an extent the host does not hold at send time must be
refused, which is how the scoreboard checks that no host observes an extent
it does not own.

At the end of every test the model compares every stored line with the
codeword it expects. A line that may have been rewritten by a scrub with the
poison marking is also accepted in that form.

Every top-level test fails on a write that the model cannot account for
(see Scrubber and sparing tests at the top level). Before its end checks the
testbench waits up to 4,000 cycles for every subchannel port to have no
command outstanding for 200 cycles in a row. It then ends the background
reads that wrote nothing, so a read that needed a write-back and got none
fails the test as well. A test that ends with a sparing run still going keeps
its ports busy, and its log says that open reads were not closed. You can
follow one line through the model by setting ``HF_MODEL_TRACE`` to the
subchannel and the line address in hex (for example ``1:e7ef33e2``).

Scoreboard
~~~~~~~~~~

The host models and the memory models check the four invariants of the
requirements:

* Every response is the expected data, the corrected data or poisoned. A
  response with clean data that differs from the model fails.
* Every request gets exactly one response. A response to a tag that is not
  outstanding fails, a request without a response for longer than the
  timeout fails, and the test drains every request before it ends.
  ``HF_ST_TIMEOUT`` is accepted only in tests that expect it and only after
  the programmed timeout, and any other response that arrives after the
  timeout fails.
* No host sees another host's extent. Error responses must carry zero data
  and no poison, and the fixed pattern of unwritten lines makes data from
  any other line a mismatch.
* Same-line order holds per host, because the model predicts each read at
  the moment it is sent.

A watchdog fails the test when requests are outstanding and nothing moves
for 5,000 cycles, and every test has a cycle budget.

Port reset adds these checks in the host model. The reset window opens at the
clock edge where the host link first sees its port's reset request (the
input one cycle after it is driven, because the port registers it, or the
commit of a register request). From the next edge on, a
response or a request credit is an error until the port leaves reset. The
port has left reset at its first request credit, which must come after
``host_port_rst_done_o`` has been seen and after a cycle with the request
low, and with ``host_fatal_o`` low. Every request outstanding at the
reset is dropped from the scoreboard, so an old request answered after the
reset shows as a response to a tag that is not outstanding or as a mismatch
against the new request that reuses the tag. ``host_port_rst_done_o`` high
before any port reset is an error. The host link returns no response
credits during a port reset and starts again from zero after it.

Tests
-----

==================== ============================================================
Test                 Stimulus and checks
==================== ============================================================
rd_basic             Reads of unwritten lines on every subchannel and at both
                     ends of the window
wr_full              Full writes and reads back, repeated writes to one line
wr_partial           Byte-masked writes with single-byte, alternating, half and
                     random masks, on written and unwritten lines
poison               Poisoned full and partial writes, partial writes to a
                     poisoned line, full writes that clear poison
decode_miss          Every opcode beyond the window and at its last line,
                     ``HF_ST_DECODE_ERR`` with zero data
perm_err             A second window of every host committed onto the next host's
                     extents, reads, full and partial writes there give
                     ``HF_ST_PERM_ERR``
perm_pool            Foreign reads, full writes and partial writes through a
                     second window over host 7's pool extents,
                     ``HF_ST_PERM_ERR`` with no data and memory unchanged
ext_release_inflight Host 7 writes one extent with full and partial writes, the
                     extent is released with writes in flight and added to
                     host 1, which reads back exactly the writes that landed
ext_stall_dr8        Release while host 7's writes wait in the check stage
                     behind a stopped subchannel, then add to host 0
ext_withhold_dr9     Release beside a host that withholds responses, then the
                     release of that host's extent times out naming it, with
                     commands refused while it runs, and a retry while the
                     host is still silent times out again
ext_reassign_r21     Handoff from a host that withholds responses, the new
                     owner's accesses must finish within 2,000 cycles
ext_share            Read-only share read by two hosts, writes of a third host
                     and of the sharers refused, share released under reads
ext_events           Status and events of a release and of refused commands
ext_timeout_closed   Release held by a 3,000-cycle memory times out, the extent
                     stays closed to adds and hosts, a retry times out again,
                     and a retry after memory answered frees it for an add
ext_release_retry    Release of host 2's extent times out while host 2 takes
                     no responses, and so does a retry. After a port reset of
                     host 2 a retried release completes, host 4 gets the
                     extent, reads host 2's data and writes and reads its own,
                     and host 2 is refused
ext_random           Twelve random handoffs of pool extents under random
                     traffic from every host
axi_rresp            Lines that answer reads with SLVERR, read poisoned also
                     after full and partial writes
axi_bresp            Lines that answer writes with SLVERR, ``HF_ST_MEM_ERR`` for
                     full and partial writes
same_line            Per host, write then read, read then write, two writes,
                     partial write then read and 70 reads followed by a write,
                     under random backpressure and reordering
ptl_poisoned         Partial writes to a poisoned line and to a line with two
                     failed devices, which must read poisoned even after the
                     devices recover
dev_fault            Faults from one symbol to a whole device on data and check
                     devices, one device returning garbage on every line of
                     every rank of subchannel 7, and two failed devices. Every
                     single-device fault must return corrected data, the two
                     devices poison, and the record counts, demand scrubs
                     included, and the scrub counters must match the model.
                     The bucket threshold is
                     set to 0xFFFF, because the scrubs lag the parallel reads
                     and the moment a device is marked would decide which
                     reads still start a scrub
random               All hosts with mixed traffic, backpressure on every
                     channel, a device fault, AXI error lines, decode misses,
                     random response credits and APB accesses
reset                ``rst_ni`` in mid-traffic, twice, with requests and an APB
                     access waiting for the first cycle after reset
withhold             Host 0 withholds its response credits, the other seven
                     are measured against a run where host 0 behaves
throughput           All hosts, random 64 B traffic at 2:1 read:write, 80-cycle
                     read latency, 20,000 cycles after 3,000 of warm-up
latency              Unloaded reads from one host, memory time removed
proto_tag            A request with a tag in use
proto_opcode         A request with an illegal opcode
proto_mask           ``HF_OP_WR`` without a full mask or ``HF_OP_WR_PTL`` with a
                     zero mask
proto_credit         A request without a credit, while the host's reads back up
                     behind a stalled subchannel
proto_rsp_credit     One response credit above ``RspCreditMax``
apb                  Random APB reads and writes under traffic, half of them to
                     mapped registers, each checked by the register model
reg_map              Every register of the header read at reset, written with
                     random data, read back, then restored and committed, all
                     under light traffic, with writes to read-only registers and
                     unmapped and misaligned addresses
reg_commit           A second decoder map (half of each window at 256 B, half
                     in a second window) committed under full random traffic,
                     and the default map committed back
reg_reset            ``rst_ni`` asserted in the setup phase and in the access
                     phase of an APB write under traffic, with APB accesses
                     queued for the first cycle after the release
inject               Injection into a data device and a check device on every
                     matching write, full and partial, with unmatched writes
                     beside them, a memory fault that makes injected lines
                     uncorrectable (the data-device lines are stored again
                     after their first reads), and a once-injection with
                     ``INJ_STATUS``. The model expects the corrector, and the
                     line counters must match the model's records, which
                     leave out demand scrubs, with no demand record dropped
inject_poison        Injection into device 3 on full and partial writes, read
                     back corrected, stored again the same way (the demand
                     scrubs rewrote the lines clean), then read over a memory
                     fault on device 8 of the same rank. The model must find
                     every first read corrected and every second read
                     uncorrectable, and the second reads must return poison
timeout              Checked random traffic of hosts 1 to 7, then every host
                     withholds its response credits past the timeout (40
                     requests of host 0 and 8 of each other host). Every held
                     request must end with ``HF_ST_TIMEOUT``, and the tags are
                     reused at once. No response moves during the hold, so
                     the stall watchdog is stretched over it
corr_latency         Forty unloaded reads from host 0 over every subchannel,
                     first clean and then with one device of the line's rank
                     garbled (each device in turn). The cycles added by
                     correction, memory time excluded, must be at most 48
throughput_dead      The throughput test with one device garbled in rank 0 of
                     every subchannel, so that a quarter of all reads need
                     correction
random_all           Every mechanism of the build at once under random traffic
                     (see Random test of every mechanism)
==================== ============================================================

Containment tests
~~~~~~~~~~~~~~~~~

Every containment test runs under traffic of the other hosts and checks the
retirement time of each port reset against 2,048 cycles.

================== ============================================================
Test               Stimulus and checks
================== ============================================================
port_reset         Three port resets of different hosts under random traffic:
                   the input held for 300 cycles, for one cycle, and until
                   done
rst_first          ``rst_ni`` in mid-traffic, twice. An ID read has its setup
                   phase in the first cycle after release and must end in its
                   first access phase, and every host sends a request in the
                   cycle of its first credit
prst_abort         Every port in turn reset in abort mode under random
                   traffic, with a request in the cycle of the first credit
                   and progress of the other hosts during the reset, then
                   one more reset of a port that has stopped its traffic and
                   holds no entry
prst_drain         The same in drain mode
prst_pulse         A 20-cycle pulse on the reset input with slow memory, then
                   every tag that was outstanding reused at once, twice
prst_reg           A reset requested through ``HOST_CTRL`` and cleared before
                   it is done, then every old tag reused
prst_rmw_abort     Partial writes in flight to lines with a correctable error
                   and to clean lines at a port reset in abort mode. The lines
                   are read, merged and read again after the reset, and read
                   once more with the faults removed
prst_rmw_drain     The same in drain mode
prst_rmw_fatal     The same with the port turned fatal by an illegal opcode
                   before its reset
fatal_tag          Each protocol error of the ``proto_*`` tests under traffic,
fatal_opcode       then a port reset, then 3,000 cycles of random traffic on
fatal_mask         the port with every response checked
fatal_credit
fatal_rsp_credit
prst_target_abort  The containment target in abort mode (see below)
prst_target_drain  The containment target in drain mode
prst_target_low    The containment target in drain mode for the lowest-weight
                   host, with a garbled device in its rank on every
                   subchannel
prst_corrector     A port reset while the host has 200 reads outstanding to
                   lines with a garbled device
prst_timing        Three resets by the input: from a running port, while done
                   of the last reset is still high, and from the fatal state.
                   Done and fatal must hold in the cycle after the input rises
                   and be low one cycle later, and done must come at least one
                   cycle before the first fresh credit
================== ============================================================

The target tests run the traffic of the throughput test twice from
``rst_ni`` with the same seeds, once without and once with a port reset
after 3,000 cycles of warm-up, with the input held until done. The
retirement time is taken from the request to ``host_port_rst_done_o``. The
other seven hosts' responses in that window are compared with the same window
of the run without the reset, and a drop above 10% fails.

Drain mode and the QoS classes are runtime settings, which the containment
tests write to ``HOST_CTRL`` and commit. A port reset requested through
``HOST_CTRL`` reaches the host link model from the active copy of the
register model, from the edge after the commit's access phase on. Every APB
access is checked against the register model, and the ID read of
``rst_first`` must also return ``0x48465043``.

The partial-write tests cover lines with a correctable error only, because
a degraded rank needs a device marked failed by the error manager. The
memory check at the end and the reads after the faults are removed show
whether a merge used uncorrected data. In ``prst_corrector`` and
``prst_target_low`` the garbled lines pass through the corrector, so its
queue is part of the retirement.

In every protocol test the chosen host must turn fatal within 64 cycles and
then get no credit and no response, while the other hosts keep running and
finish all their requests. Outside the error manager tests the testbench
still expects ``msi_valid_o`` to stay low, which no longer holds now that the
error manager is wired at the top level. The tests this affects are listed
in ``dv/tests/known_issues.txt``. The model's counters, the APB counts and
the end-of-test memory check are printed in every log.

Register block unit test
------------------------

``make test-regs`` runs ``dv/unit/regs/tb_hf_regs.sv`` on ``hf_regs`` alone,
once on each build. It reads the same register table from the C header as
the top-level testbench and drives every status input of the block itself.
A model of the shadow and active words predicts ``rt_cfg_o``, which is
compared in every cycle, so a setting that moves before its commit or a
commit that misses a field fails at once. The test covers:

* the reset value and read-back of every register, and a check that the
  header's reset values decode to ``hf_default_rt_cfg``;
* writes to read-only registers and to unmapped and misaligned addresses,
  which must be refused and change nothing;
* four rounds of random shadow writes, a write of 0 to ``COMMIT`` that must
  change nothing, and a commit that must move every setting at once;
* the extent command with go, which must leave once with the committed
  fields, and go clearing itself;
* the sparing restart, which must pulse ``spare_restart`` once in the cycle
  after its commit and clear itself, and never pulse in the minimal build;
* once and repeating injections against ``inj_fired_i``, with ``INJ_STATUS``;
* every status input randomized six times and read back, and 3,000 cycles of
  correction records on all subchannels against the line counters;
* ``EVQ_POP`` pulses, and back-to-back indirect reads against a source that
  answers in the next cycle and drives noise otherwise;
* ``rst_ni`` in the access phase of a write and in the setup phase of a read,
  with an access in the first cycle after each release.

The minimal build runs the same test, and every register of a left-out unit
must then be refused with zero data and no effect on ``rt_cfg_o``. Each run
ends with ``regs: N passed, M failed`` or ``regs_minimal: N passed, M
failed``.

Subchannel unit test
--------------------

``make test-subch`` runs ``dv/unit/sched/tb_hf_subch.sv`` on one ``hf_subch``
with its scheduler, return buffer, corrector and merge unit. The testbench
plays the host queues, the write buffer, the response switch, the scrubber
and the sparing engine, and an AXI memory that stores WDATA and WUSER,
answers reads and writes out of order, can fail a read or a write once, and
can add stuck bits or a garbage device on every read. Expected data comes
from the testbench's own model of each line and its own RS encoder. Every
background write-back is compared with the line stored just before it,
decoded in the layout the testbench expects, so a landed host write that an
older write-back overwrote fails at once. The scenarios are:

============= =================================================================
Scenario      Contents
============= =================================================================
scrub_kinds   Scrubs of a clean, a corrected, an uncorrectable, an AXI read
              error, a poisoned, a failed-group-only and a degraded line, and
              a write-back with an error response. Checks ``written`` and
              ``err``, the correction records, the stored lines and later
              host reads. The corrected, uncorrectable and AXI error lines
              are demand scrubs, and their records must carry the demand
              flag, which no other record may carry.
spare         24 lines of a rank with a garbage device, spared in order
              within a window of ``SpareInFlight`` lines with out-of-order B,
              one slow line, two error responses and retries, and a
              watermark that moves only over OKAY lines. A host write and
              read and a scrub meet a line held after its B. Checks that no
              command reaches the held line before its unlock, that the scrub
              ends unwritten, and that every line is stored and read in the
              spared layout.
race          60 rounds of host writes, partial writes and reads of one host
              and reads of another to a line with stuck bits, with scrubs and
              sparing requests of the line in between. Reads of the writing
              host must return its last write, reads of the other host a
              written value, and the line must end with the last write.
reset         A reset with host and background requests in flight, with new
              requests waiting at the ports, which must be taken in the
              second cycle after the reset.
storm         Six hosts keep their queues full of reads of one line while a
              scrub, then a sparing request of it, arrive. No read may reach
              AXI after the request had 16 cycles to park, and the request
              must issue within 32 cycles of the return of the last earlier
              read and finish within 350 cycles.
============= =================================================================

The run ends with ``subch: N passed, M failed``. The measured figures are:

================================================= =============== ============
Figure                                            Bound           Measured
================================================= =============== ============
Storm, issue after the last earlier read returned 32 cycles       8 and 8
Storm, request taken to completion                350 cycles      112 (scrub),
                                                                  129 (spare)
Spare, cycles line 5 kept its lock after its B    at least 150    863
================================================= =============== ============

Running the tests
-----------------

You run the whole suite with::

    make test-top

It builds ``build/top`` and ``build/top_min`` from ``rtl/hf_pmc.f`` and runs
every test in ``dv/tests/top_tests.txt`` on its fixed seed, on the builds
listed for it. A test listed in ``dv/tests/known_issues.txt`` is run and
reported as ``KNOWN`` but does not fail the target. Every log is kept in the
build folder as ``NAME.SEED.log``.

To run one test, call the binary with the test name and a seed::

    build/top/Vhf_tb_top +test=same_line +seed=9 +verilator+seed+9 +verilator+rand+reset+2

Add ``+corrector=0`` to expect poison for every line that needs correction. Each
test prints its progress and ends with a line ``NAME: N passed, M failed``,
where N counts the checked responses, handshakes and stored lines, and the
binary exits with a nonzero status on any failure.

Measured figures
----------------

The figures below were measured by ``make test-top`` on the default build
(throughput seed 16, latency seed 17, withhold seed 15). The throughput run
uses an 80-cycle read latency and a 20-cycle write response latency with no
backpressure. The latency run uses a 10-cycle memory and subtracts the time
from the AR handshake to the R beat. In the withhold run every host issues a
request whenever it holds a credit, and host 0 stops returning response
credits after the baseline phase of 6,000 cycles.

===================================== ============= =========================
Figure                                Target        Measured
===================================== ============= =========================
AXI commands per cycle per port       at least 0.85 0.903
Unloaded read latency, cycles         at most 20    17 (every read)
Hosts 1 to 7, responses per cycle,    no loss       5.85 baseline, 6.18 with
host 0 withholding credits                          host 0 withholding
Hosts 1 to 7, mean read latency,      none set      205 baseline, 166 with
cycles                                              host 0 withholding
Cycles added by correction to an      at most 48    29 (every read)
unloaded read (corr_latency)
AXI commands per cycle per port with  at least 0.85 0.875 (26,354 of 105,912
one dead device in rank 0 of every    (planned 85%) reads corrected)
subchannel (throughput_dead)
===================================== ============= =========================

The corrector figures were measured with corr_latency seed 26 and
throughput_dead seed 27. corr_latency reads each line once clean and once
with one device of its rank garbled, and subtracts the clean latency from
the corrected one, memory time excluded in both. throughput_dead runs the
throughput test with one device returning garbage in rank 0 of every
subchannel, so the reads of hosts 0 and 1 need correction.

The withhold test fails when the other hosts lose more than 10% of their
throughput, the figure the requirements set for a port reset.

Error manager unit test
-----------------------

``make test-errmgr`` drives ``hf_err_mgr`` alone and checks it against a
reference model in ``dv/unit/errmgr/errmgr_model_pkg.sv``, written from the
error reporting rules of the interface specification. The model keeps the
device counts and buckets, the failed-device table, the poison list, the
expected events and the expected sparing requests. A software process in the
testbench pops the event queue at a programmable rate and matches every
popped record with the model's events, in order in the directed tests and in
any order where several sources race. Counts and poison entries are read
through the indirect read port, two cycles apart as the register block
issues them. The MSI port is checked every cycle against a cycle-level copy
of the re-send rule, and the sparing port against the model's requests with
random backpressure.

Whenever the queue is drained, the events the model expected but no popped
record matched must equal the overflow records' counts, group by group and
in total. A count of 15 (or a total of 255) only bounds the missing events
from below.

================ ==============================================================
Test             Stimulus and checks
================ ==============================================================
reset_access     A record and a count read in the first cycle after reset
counts           Every event kind and field, ties between devices, failed-only
                 corrections, 8,200 back-to-back records from one subchannel
                 up to saturation of the counts, 300 back-to-back
                 uncorrectable records from one subchannel with no count lost
marking          Bucket crossing and marking, refusal of a second device,
                 ``spare_en`` low, six sparing requests queued behind a busy
                 sparing engine, a lowered threshold, uncorrectable lines
leak             Three sweeps of an idle unit and two while failed-only records
                 keep the dispatcher busy, checked between sweeps
poison           Repeats of the last line, the same line on another
                 subchannel, filling the list past 256, every entry read back
overflow         100 events without pops, the 63 stored ones in order and the
                 overflow record's group counts, one saturated, then a normal
                 record after the drain
storm4, storm40  Every source pulses every cycle for 4 and 40 cycles, input
                 queues and the event queue overflow
read_pop         Pops eight cycles after the head is read, as register software
                 does, under a corrected line every fourth cycle, so overflow
                 records reach the head while events are still lost. The head
                 must not change before its pop.
demand           Demand scrub records beside host, patrol and sparing records.
                 A host read and its demand scrub leave a bucket below the
                 threshold, and a patrol record then marks the device. A
                 demand scrub of an uncorrectable or unreadable line enters
                 the poison list without an event, a repeat of the host read's
                 entry is skipped, and 200 back-to-back demand records lose no
                 event
msi              Enable low with a waiting request, a drain while disabled,
                 20,000 cycles of random events, pops, ``msi_ready_i`` and
                 settings
random           Two runs of 30,000 cycles with every source at random, marking
                 and sparing, checked counts, poison list and events
reset_mid        ``rst_ni`` under traffic, then reset_access
================ ==============================================================

The target runs seeds 1, 2 and 3 and prints one result line per seed and
their sum. Record rates in the random tests stay low enough that no input
queue fills, because the model cannot tell which records a full input queue
dropped.

Error manager tests at the top level
------------------------------------

The tests in ``dv/tb/hf_tb_tests_err.svh`` reach the error manager only
through the host ports, the APB port and the MSI port. Its reference model is
``dv/model/hf_model_err.c``. The request model calls it for every read, every
read of a partial write, every write answered with an AXI error and every
access refused by the firewall, at the moment the request is sent. It then
keeps the device counts, the buckets, the failed-device table, the line counts
of every subchannel (which leave out AXI read errors and demand scrubs), the
poison list and the list of expected events, all by the rules of the interface
specification's error reporting section. Reads of a rank with a failed device
are predicted in erasure mode from the request after the marking on.

The model records in request order, and the design records in the order its
correctors finish. Where the order of records matters (the bucket that
crosses the threshold, the poison list, events compared in order), a test
therefore sends one request at a time and waits 400 cycles after its
response, long enough for the demand scrub the read may start to report.
Elsewhere the event queue is matched against the model's events in
any order, and the events that no record matched must equal the overflow
record's counts, group by group and in total. Every test sets
``LEAK_PERIOD`` to zero, so buckets never leak, and ``SPARE_CTRL`` to zero,
so a marked rank stays degraded.

The demand scrub of a read that marks a device races the marking. Its read can
reach the port before the failed-device table shows the device, so it reads
the line in the normal layout and writes it back, while the model decodes it
in the degraded layout and expects no write-back. The tests that mark a device
by its own corrections (dev_fail, dev_refused, ptl_uncorr and spare_gradual,
and spare_bresp and spare_rate through ``mark_device``) therefore send the
access that the model predicts to mark it as a partial write, whose merge read
starts no demand scrub.

The model follows every scrub that reaches a subchannel port (see the
scrubber section below). A demand scrub's record only enters an uncorrectable
or unreadable line in the poison list, so a corrected read counts once and
raises one event whether its demand scrub runs, is merged or is dropped. A
test leaves a line alone
until its demand scrub has ended where the order of records matters, and
waits 4,000 cycles after a burst. Before it compares counts and events, it
checks the scrubs the model saw against the scrubber's counters
(``check_scrub_follow``). ``SCRUB_DONE`` must equal the scrub reads,
``SCRUB_WRITTEN`` the scrub write-backs, and ``SCRUB_DROP`` may not exceed
the demand records that no scrub took. Every host read the model predicted
must have reached the port, and no scrub read may lack a reason. dev_fail
and patrol also require ``SCRUB_DROP`` to be zero, while the storms of
evq_overflow and dev_fault are meant to fill the demand queues.

============ ===================================================================
Test         Stimulus and checks
============ ===================================================================
dev_fail     Device 3 of subchannel 5 rank 1 gets one more bad symbol per line
             every step under background traffic, threshold 40. Checks
             ``RANK_STATE`` after each step and the events in order. After
             the marking the device is garbled and 0 to 5 further symbol errors
             are added on device 6. Up to 4 must be corrected and 5 must be
             poisoned. The rank must stay degraded (no spared or sparing bit)
             2,000 cycles later. All device counts, line counts and the poison
             list are checked at the end.
dev_refused  Device 9 of subchannel 2 rank 3 is marked, then device 1 of the
             same rank gets two symbols a line until its bucket passes the
             threshold of 30 and rises further. One ``HF_EV_DEV_REFUSED``, the
             marking unchanged.
evq_overflow A storm of 157 events on subchannel 0 (correctable lines, AXI read
             and write errors), drained, 63 stored records and the overflow
             record checked. Five further events are then stored normally. A
             second storm of 320 correctable reads over every subchannel under
             background traffic, with the overflow record saturated, and
             normal records again after the drain.
msi          ``msi_ready_i`` low while three events arrive and ``MSI_DATA``
             changes, pops with and without a waiting message, the last pop,
             an event while ``MSI_CTRL`` is off and a request cancelled by a
             drain. Then 60 rounds of events and pops with ``msi_ready_i`` held
             low for up to 300 cycles or random, each pop judged in the cycle
             after it.
counts       Correctable lines on two devices, a tie between two devices,
             uncorrectable lines, a line read with an AXI error three times
             (once after another entry), write errors, and reads, writes and
             partial writes of host 0 through a window onto host 1's extents.
             Then six reads with two bad symbols on device 5 of subchannel 2
             rank 1 at a threshold of 16, which the device must stay below.
             Every read with an error runs its demand scrub. The scrubs the
             ports showed must match the scrubber's counters with none
             dropped, and at least one must have run. Every ``DEV_CORR`` and
             ``DEV_UNCORR``, every ``CORR_LINES`` and ``UNCORR_LINES``, every
             poison entry and one past the last, and the events in order.
ptl_uncorr   Partial writes to uncorrectable lines in the normal layout, in the
             degraded layout (failed device plus five symbol errors) and to a
             line read with an AXI error. Each line must read poisoned after
             the errors are removed, and its records must match the model.
============ ===================================================================

The MSI monitor runs in every test. It fails a message whose valid drops or
whose data changes before ``msi_ready_i``. In the MSI test a message must
also carry ``MSI_DATA`` as committed when it was raised. The MSI test takes
the number of records each read adds from the model.

Scrubber and sparing engine unit tests
--------------------------------------

``make test-scrub`` and ``make test-sparing`` drive ``hf_scrubber`` and
``hf_sparing`` alone, each on seeds 1, 2 and 3, and add the results of the
seeds into one line. ``make test-sparing`` runs the sparing testbench twice,
once on the default configuration and once on a wide one with 16 lines in
flight and 16 reserved write contexts. Each testbench has its own
behavioural model of the background port of every subchannel: a random
ready that does not depend on valid, sequences that finish after a random
latency in any order, one completion a cycle, and random outcomes. The expected behaviour comes from
the Scrubbing and Sparing sections of the interface specification.

The scrubber model keeps the demand queue of every subchannel and the next
patrol line. Each request that the scrubber loads must be the head of the
model's queue, or the next patrol line when the queue is empty, and must
carry the demand flag exactly when it comes from the queue. Records of
every kind, failed-group-only corrections and repeats of a hot line are fed
in, and at the end of each test the port is drained and the four counters
and ``SCRUB_POS`` are compared with the model.

================= ============================================================
Test              Stimulus and checks
================= ============================================================
patrol rate       Intervals 10, 1, 0 and 97 at a port that is always ready,
                  patrol reads per window within one of cycles / interval
slow port         Ready 20% at an interval of 3, no more patrol reads than the
                  interval allows
demand storm      Records on 70% of cycles at a port ready 15%, drops counted
demand only       Patrol off, records of three hot lines, repeats merged
patrol on and off ``scrub_en`` and the interval changed every 400 cycles under
                  demand traffic
full queue        Port never ready, register and queue filled with nine lines,
                  then repeats of the last queued line (merged), a new line, an
                  older queued line and the line in the register (dropped),
                  ``SCRUB_DROP`` compared after every record
patrol start      Reset with ``scrub_en`` set, then ``scrub_en`` cleared in the
                  middle of an interval and set again, possibly with a new
                  interval. Five rounds with intervals from 1 to 97, one of
                  them drawn per seed. The first patrol request must appear
                  one interval plus one cycle after ``rst_ni`` rises or
                  ``scrub_en`` is set
reset             ``rst_ni`` in mid-traffic, every output cleared, traffic
                  again
================= ============================================================

The extra cycle in the patrol start test is the request register, which
presents a read in the cycle after it falls due.

The sparing model keeps the stored layout of every line it has written and
the lock of every sequence. Like the scheduler, its port takes a request
only while fewer than ``WrCtxRsv`` write contexts are held, and frees a
context at its unlock. A sequence whose line is locked waits for the
unlock, as the scheduler parks it. In every cycle the testbench checks that
the watermark never falls and passes only lines stored spared with an OKAY
write-back, that every unlocked line near the window reads in the layout it
is stored in, that an OKAY line is unlocked only after the watermark has
passed it, that no line is issued twice while in flight, that every request
lies between the watermark and the limit, and that the busy flag and the
start handshake follow the running rank. The last lock of a line may go only
when the line reads in the layout it is stored in. A revert may only be
issued for a line stored spared above the line given up, while the lock of
its sparing write-back still holds the line, and it takes that lock over
until it ends. At the end of a rank every line below the limit must be
stored spared, the line at the limit untouched, no lock held, one
``HF_EV_SPARE_ERR`` raised per error response and one ``HF_EV_SPARE_DONE``.
Lines can be set to fail every write-back. When such a rank stops, the
testbench checks one ``HF_EV_SPARE_STOP`` naming the lowest such line, that
line failed exactly ``spare_retry`` + 1 times, the watermark on it, the
stopped flag, no lock and no write context held, no request left, and every
line spared below the watermark and degraded from it on. Lines can also be
set to fail every revert. Each such line must be reverted exactly
``spare_retry`` + 1 times and raise one ``HF_EV_SPARE_LOST`` naming it while
the lock of its sparing write is still held, ahead of the stop event. Its
last lock may then go although it stays stored spared above the watermark,
and a later pass must re-encode it like any other line.

============================ =================================================
Test                         Stimulus and checks
============================ =================================================
fixed latency                256 lines, port always ready, 40-cycle sequences,
                             in order, rate printed against 0.25 lines a
                             cycle. It must stay within 200 cycles of 256
                             times 40 over the lines in flight, and reach 0.25
                             wherever the window holds more than 10 lines
retry with the reserve held  Every 2 x ``SpareInFlight`` lines, a line takes
                             60 cycles and fails once while the lines above it
                             finish OKAY after 4 cycles and hold their
                             contexts, 8 error responses in all
random                       600 lines, ready 60%, latency 10 to 120, 5% errors
error storm                  120 lines, 30% errors
slow port                    80 lines, ready 30%, at most 3 sequences open
continue                     The first rank again with a larger limit, only
                             the lines from its watermark on are issued
limit below the watermark    Done at once, watermark unchanged
limit of one line            Only line 0 issued and spared
second start waits           A second start stays unaccepted until the first
                             rank is done, then runs
spare_en low                 A start held for 200 cycles, then a rank that
                             keeps running after ``spare_en`` drops
reset                        ``rst_ni`` in mid-rank, every output cleared,
                             the rank again from line 0
stop at one line             200 lines, line 37 always fails, 3 retries,
                             latency 5 to 60 in any order. The OKAY lines
                             above it are reverted
stop at the lower of two     200 lines, lines 73 and 70 always fail, 8
lines                        retries, ready 60%, latency 1 to 80, 5% errors
                             elsewhere and 20% on reverts. Stops at line 70
restart                      One restart pulse with both ranks stopped and a
                             start waiting from the error manager. The two
                             ranks run one after the other from their
                             watermarks to line 199 and finish, then the
                             waiting start runs
nothing to restart           A restart pulse with no rank stopped, nothing
                             starts for 20 cycles
retry limit of zero          Line 0 always fails, the first error stops the
                             rank with the watermark at 0
revert that always fails     60 lines, line 10 always fails and line 12 fails
                             every revert, 2 retries, fixed latency of 20
                             cycles. Line 12 is lost, then a start of another
                             rank runs to its end
reverts lost without         60 lines, line 11 always fails and lines 13 and
retries                      15 fail every revert, no retries, so each revert
                             is given up at its first error
restart over lost lines      One restart pulse with three ranks stopped, two
                             of them with lost lines. Each runs from its
                             watermark to line 59 and finishes
whole rank                   Watermark loaded 200 lines below the end of the
                             rank, limit all ones, spared flag and a watermark
                             of all ones at the end
============================ =================================================

The whole-rank test forces the stored watermark of one rank, because sparing
2^30 lines takes too long in simulation. Both engines run with their
assertions on.

Scrubber and sparing tests at the top level
-------------------------------------------

The tests in ``dv/tb/hf_tb_tests_scrub.svh`` run the scrubber and the sparing
engine through the host, APB and AXI ports. The model follows them as
follows.

* The memory model shows the model every AR and every write as it takes
  them, with its ID. The model sorts them by the ID ranges of the interface
  specification (Subchannel ports). A read with a host ARID must be one of
  the host reads and partial-write merges the model predicted for the line,
  and any other fails the test. When a map commit catches a read or partial
  write before its decode, its AR may come on the line of either map, and
  the model takes it on whichever it comes. A read with a background ARID is
  reported at once with no host, in the layout the line is stored in, so the
  record's counts, events and poison entry follow the scrubs and sparing
  reads that really happen. It fails the test in a build with neither the
  scrubber nor the sparing engine. The read is reported as a demand scrub
  when a demand record of the line is due and sparing cannot own the line,
  and as a patrol or sparing read otherwise.
* A write with a host AWID must be the result of the oldest host write or
  merge of the line that has not reached the port yet. The exception is a
  write that the model let go with its line's contents, because a commit
  caught it before its decode or its host saw it time out. Each such write
  may still reach the port once, on either line of its two maps, and leaves
  the line unknown until the next host write lands. A write with a
  background AWID must be the write-back of the background read open on the
  line. It stores the corrected data re-encoded, or the poison marking after
  an uncorrectable read or an AXI read error. Any data bytes pass under the
  poison marking, so the model keeps the bytes that a poisoned host or
  background write carried and predicts later reads through a failed device
  from them. A sparing write-back also rewrites clean and poisoned lines, in
  the spared layout. Background writes carry the injected pattern when the
  injection matches them. Any other write fails the test.
* A scrub must write back exactly when its read needed a correction outside
  the failed device's group, was uncorrectable or got an AXI read error. A
  background read that needed a write-back and ended without one fails the
  test.
* A scrub read takes a demand record due for its line, which a corrected,
  uncorrectable or AXI-error host read leaves unless every correction lay on
  the failed group. Otherwise, once the test has turned the patrol on, its
  line must be above every patrol read that reached the port before its AR.
  The model judges this at the AR even for a read that sparing may own,
  which it attributes only when the read ends, because scrub sequences end
  in any order. A scrub write-back with neither reason fails the test. A host read whose record the model cannot
  predict, because the line holds several versions or may be stored in
  either placement, leaves a possible demand record. So does a host read
  whose AR comes after a device fault changed or on a line that a map
  commit moved it to, when the word that the AR serves needs a write-back,
  and so does a read that
  only the normal layout of a rank with an open marking (below) finds
  corrected outside the failed group.
* The model marks a device when it takes the record of a host read, at the
  request. The design marks it when its error manager takes the record, after
  the read has returned, and never when a port reset removed the read first.
  Until the ports show the marking, a background read of the rank is decoded
  in both the normal and the degraded layout, and its write-back or the lack
  of one decides which record it gave. The marking is shown once a read that
  only the normal layout would write back ends without a write-back, or once
  a line of the rank is written back spared.
* On a rank being spared, a line counts as spared once its spared
  write-back is answered OKAY, and reads of other lines up to the limit are
  predicted in both layouts. A line counts as degraded again once a revert
  of a stopped pass, a write-back of a spared line in the degraded layout,
  is answered OKAY. When the testbench has seen the run end, every
  line up to the limit must have been written back spared, and the count of
  write-backs answered with SLVERR must be the one the test expects. Each
  such answer raises ``HF_EV_SPARE_ERR`` in the model.
* A revert answered with SLVERR ``SPARE_RETRY`` + 1 times in a row is
  given up. The model then raises ``HF_EV_SPARE_LOST``, enters the line in
  its poison list and predicts the line stored spared and read degraded
  until a write answered OKAY replaces it. ``SPARE_RETRY`` is passed to the
  model by the test (``hf_err_set_spare_retry``).
* A line can hold errors in the stored word itself (``hf_model_corrupt``),
  which the memory model keeps and the line's versions carry like an
  injected pattern.
* A write of a chosen line can be answered with SLVERR once
  (``hf_model_set_write_err_once``), leaving the line as it was.

The model accepts these freedoms of the interface specification. A demand
record may be dropped when the queue is full or merged into the same line's
queued record, so the model keeps every record due until a scrub takes it. A
scrub or sparing pass may land before or after a host write to the same
line, never between. Reads of one line have no order, so a scrub read may
pass a host read. Sparing may write a line back ahead of the watermark.

A write the model cannot account for fails every top-level test, whether or
not it compares the scrub counters.

Sparing is enabled after ``rst_ni``, so tests that are not about sparing
(dev_fault, inject, inject_poison and both passes of the containment target
tests) write ``SPARE_CTRL`` to zero and tell the model, because a device
marked under their faults would otherwise start a run that re-encodes its
rank. dev_fault, inject and inject_poison also set the bucket threshold to
0xFFFF, because the model marks a device when it takes a host read's
record, before the design does, and a scrub read around the marking could
then be decoded in either layout. corr_latency, inject and inject_poison
leave 400 cycles after every
read that needs correction, and the two injection tests check that
``SCRUB_DROP`` stays zero.

A monitor on every AXI port counts the reads and writes of each line and
records the cycle of the first OKAY write response. The sparing tests read
``SPARE_MARK`` every few cycles while a run lasts. The value must never fall,
and where the test asks, every line below it must already have had an OKAY
write-back. Events are popped during the run so that the queue does not
overflow, and the sparing events are compared without their ``dev`` and
``info`` fields.

The tests take every register from the header, and follow the rules of the
interface specification: the patrol starts at line 0 of every subchannel,
``SPARE_LIMIT`` is the last line re-encoded, and a run that ends below the
last line of the rank leaves ``SPARE_MARK`` at the limit plus one with the
spared bit clear.

================ ===============================================================
Test             Stimulus and checks
================ ===============================================================
spare_gradual    Device 3 of subchannel 5 rank 1 gains a bad symbol per line each
                 step under background traffic until its bucket passes 40.
                 With ``SPARE_LIMIT`` 255 the rank is then spared while the
                 device returns garbage, host 2 reads lines above the limit in
                 erasure mode and host 3 runs random traffic. The run must end
                 within 60,000 cycles with ``RANK_STATE`` and ``SPARE_MARK`` as
                 the model predicts and all 256 lines stored spared. Reads of
                 128 lines in the range must then leave ``CORR_LINES``
                 unchanged. All counts, the poison list and every event
                 (sparing events without dev and info) are checked.
scrub_race       Sixteen rounds on four hosts: a line with a stored error of one
                 to three symbols is read, which starts a demand scrub, and 0 to
                 159 cycles later a full or partial write and a read of the
                 line are sent. The stored lines must hold the host's writes at
                 the end. The log gives how often the scrub wrote before the
                 host write.
ptl_uncorr_scrub Partial writes to 24 lines with two garbled devices stored in
                 memory: after a read (with and without a delay, so the demand
                 scrub races the merge), alone and twice, and once followed by
                 a full write. Every line must read poisoned except the fully
                 written ones, and the stored lines must carry the poison
                 marking. Runs in the minimal build too.
spare_rate       Device 4 of subchannel 3 rank 0 is marked with 8 bad symbols
                 per line and stays bad, and the rank is spared to line 1,023
                 with 80-cycle reads and 20-cycle writes. ``SPARE_MARK`` must
                 never pass a line before its OKAY write-back, and all lines
                 must be stored spared. The rate from the first watermark read
                 and the mean time from AR to OKAY B are printed.
storm_dr2        Hosts 1, 2, 3 and 5 read one shared line of subchannel 0 rank
                 3 at full rate. The line holds a stored two-symbol error, and
                 the demand scrub must write it back with an OKAY response
                 within 3,000 cycles of the start. Marking is off (threshold
                 65,535) until then, because every read already in flight
                 counts the stored error again. The threshold then drops to
                 20, device 7 of the rank fails under the storm, and sparing
                 (limit 127, over the line) must end within 40,000 cycles of
                 the marking while the storm goes on.
spare_bresp      Subchannel 6 rank 0 is spared to line 95 with write responses
                 reordered (latency jitter of 80 cycles) and the first write of
                 line 37 answered with SLVERR. ``SPARE_MARK`` must only grow
                 and never pass a line before its OKAY write-back. Line 37 must
                 be written again, one ``HF_EV_SPARE_ERR`` and one
                 ``HF_EV_SPARE_DONE`` logged, and all 96 lines stored spared and
                 read back correct.
spare_stop       Subchannel 2 rank 0 is spared to line 127 with
                 ``SPARE_RETRY`` 5 and every write of line 45 answered with
                 SLVERR, while device 6 stays dead, host 0 reads lines of the
                 range and host 1 runs random traffic on the rank above it.
                 The pass must stop within 40,000 cycles with ``SPARE_MARK``
                 never past 45 and then at 45, ``RANK_STATE`` failed and
                 stopped only, line 45 written exactly 6 times, 6
                 ``HF_EV_SPARE_ERR`` and one ``HF_EV_SPARE_STOP`` naming line
                 45, no ``HF_EV_SPARE_DONE``. The writes on the port must leave
                 lines 0 to 44 spared and 45 to 127 degraded, and every line of
                 the range must then read back correct. The fault is lifted and
                 a restart committed through ``SPARE_CTRL`` bit 31, which must
                 read back clear. The rank must then finish as in spare_bresp
                 with 6 write-backs answered with SLVERR, no new error event,
                 one done event and the stopped bit clear. No host request
                 may take longer than its timeout.
spare_lost       Subchannel 4 rank 0 is spared to line 63 with
                 ``SPARE_RETRY`` 6 and 200-cycle writes while device 3 stays
                 dead. Every write of line 20 is answered with SLVERR, and
                 every write of line 22 after its sparing write-back. Host 0
                 reads lines of the range, host 1 runs random traffic on the
                 rank, and host 0 reads line 22 while it waits spared ahead
                 of the watermark. The model must give line 22 up after 7
                 error responses, and the read that waited on its lock is
                 predicted again. The pass must stop within 40,000 cycles at
                 line 20 with ``RANK_STATE`` and ``SPARE_MARK`` as in
                 spare_stop, line 20 written exactly 7 times, 14
                 ``HF_EV_SPARE_ERR``, one ``HF_EV_SPARE_LOST`` naming line 22
                 and the failed device ahead of one ``HF_EV_SPARE_STOP``
                 naming line 20, no ``HF_EV_SPARE_DONE``, the model's count of
                 ``HF_EV_UNCORR`` for line 22 and the model's poison list.
                 Every line of the range must then read back as the model
                 predicts. Both faults are lifted, line 22 is written again
                 and a restart must finish the rank as in spare_stop, with 14
                 write-backs answered with SLVERR. No host request may take
                 longer than its timeout.
patrol           Patrol at an interval of 8 cycles over 48 lines of subchannels
                 0 to 3 with one to three stored symbol errors, an
                 uncorrectable line and a line read with an AXI error on
                 subchannel 4. Every one must be rewritten within 3,512
                 cycles, no clean line of hosts 0 to 3 may be written, and the
                 first 64 lines of subchannels 0 to 4 must match the model,
                 which follows the patrol. The scrub counters, a zero drop
                 count in every ``SCRUB_DROP``, all counts, the poison list
                 and the events are checked.
bg_ids           Four lines of every subchannel hold one to three stored
                 symbol errors, and the patrol runs at an interval of 8
                 cycles with no host traffic until all are rewritten. Every
                 AR must then carry an ARID of 120 or above and every AW an
                 AWID of 56 or above, and both must occur. Hosts 4 to 7 then
                 run random traffic for 4,000 cycles with the patrol off, and
                 every AR and AW must carry an ID below those. The scrub
                 counters, all counts and the events are checked.
================ ===============================================================

The ``msi`` test above already holds ``msi_ready_i`` low for stretches of up
to 300 cycles while events arrive and checks the re-send rule at every pop,
so no separate MSI test was added.

In the minimal build, which has neither unit, every test here except
ptl_uncorr_scrub prints that it is not applicable and ends. The run script
reports such a test as ``SKIP`` and counts it apart from the passes.

Coverage
--------

Both top-level builds are compiled with Verilator's line, branch and user
coverage (``--coverage-line --coverage-user --coverage-per-instance``), so the
binaries that ``make test-top`` runs are the ones that are measured, and no
second build is needed. Every test writes ``NAME.SEED.dat`` beside its log.
The testbench and the models are left out of the count by
``dv/cover/hf_cover.vlt``. You get the report with::

    make coverage

It builds nothing. ``scripts/coverage_report.py`` merges the data files of
every test of each build with ``verilator_coverage`` into
``build/cover/default.dat`` and ``build/cover/minimal.dat``, counts the line
and branch points of the files under ``rtl/`` and prints a table per file and
build. It also writes ``build/cover.log``. Verilator marks ``if``, ``else``
and both arms of ``?:`` as branch points, and every block and ``case`` item as
a line point. A point counts as hit when any instance of its module hits it.

The target fails when one of these holds:

* line or branch coverage of either build is below 90% after the exclusions;
* a cover point of the table below is missed in both builds and is not
  listed in ``dv/cover/known_misses.txt``, is not built, or a cover point is
  built that the table does not list (a listed miss is printed as ``KNOWN``
  with its reason);
* a test that passed wrote no data file, a data file or the merged file is
  missing or has a line that cannot be parsed, or ``verilator_coverage``
  fails;
* an exclusion matches no point.

The instrumentation has a price in build and simulation time. The figures
below were measured on the default build on an eight-core machine shared with
other builds (load average 30 to 34), with ``JOBS=3`` and no object cache, so
wall times are long and only the processor seconds and sizes compare. The
uninstrumented build was verilated on the same tree but not compiled, and its
test times are those of the CI runs under Continuous integration.

============================================ ============== ================
Figure                                       Uninstrumented Instrumented
============================================ ============== ================
Generated C++ of the default model           150.8 MB,      198.8 MB,
                                             111 files      147 files
``hf_subch`` class / root class              48.4 / 98.4 MB 68.2 / 126.7 MB
Verilator, processor seconds                 116            106
Verilator and compile, processor seconds     not measured   3,273
``dev_fail`` seed 60, processor seconds      60             at least 171
``timeout`` seed 25, processor seconds       54             at least 134
============================================ ============== ================

Verilator's processor time is its own report and varies with the load more
than with the instrumentation. The instrumented test times are the last
samples of the process's processor time, taken every 5 seconds, so they can
be low by up to 5 seconds.
``throughput`` ended before the sampling started and took 195 s of wall time.
The instrumentation thus makes the model a third larger and the long tests
about two and a half times as slow, on a loaded machine. A second, plain
build of each configuration for ``test`` would add the compile of another
model, about 1,200 processor seconds in the CI runs (``test-top-default``
took 1,830 with 660 of tests), while the slower tests add roughly 1,000
processor seconds to the 660 of the default list. The two costs are close,
and one build per configuration keeps ``make coverage`` free of any build, so
both builds stay instrumented. Note that both costs add to the CI time on two
cores, which has not been measured with the coverage stage.

Every test ends through ``exit()`` in the reference model, which skips the
write at the end of Verilator's generated main. The link therefore wraps
``exit()`` (``dv/cover/hf_cover_exit.cpp``), so the data is written whatever
the test's status. A test that crashes writes no data file, and the report
then goes on without it only when the test is listed in
``dv/tests/known_issues.txt``.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in the modules of
``dv/cover``, which ``dv/cover/hf_cover_bind.sv`` binds into the design units,
so no RTL file carries them. The bind ports connect only to signals of the
unit they are bound into. A cover point is named by its place in the design
with the indices of the design's own generate blocks merged, so a queue that
fills in any subchannel counts once. The response kinds are kept apart per
host (``each_host[h]``). Cover points are counted over both builds together,
because the minimal build runs fewer tests and has no extent manager,
scrubber or sparing engine.

=================================== =================== ============================================
Cover point                         Bound into          Hit when
=================================== =================== ============================================
``rsp_read_ok``                     ``hf_pmc_top``      A read response with ``HF_ST_OK`` and no
                                                        poison, for every host
``rsp_read_poison``                 ``hf_pmc_top``      A read response with ``HF_ST_OK`` and
                                                        poison, for every host
``rsp_write_ok``                    ``hf_pmc_top``      A write completion with ``HF_ST_OK``, for
                                                        every host
``rsp_decode_err``                  ``hf_pmc_top``      ``HF_ST_DECODE_ERR``, for every host
``rsp_perm_err``                    ``hf_pmc_top``      ``HF_ST_PERM_ERR``, for every host
``rsp_timeout``                     ``hf_pmc_top``      ``HF_ST_TIMEOUT``, for every host
``rsp_mem_err``                     ``hf_pmc_top``      A write completion with ``HF_ST_MEM_ERR``,
                                                        for every host
``req_credits_exhausted``           ``hf_host_port``    The ingress queue is full, so the host has
                                                        spent every request credit
``rsp_credits_exhausted``           ``hf_host_port``    A local response waits while the port holds
                                                        no response credit
``tag_table_full``                  ``hf_host_port``    All 256 tags are in use
``timeout_fired``                   ``hf_host_port``    The sweep times out a tag
``proto_no_credit``                 ``hf_host_port``    A request without a credit
``proto_bad_opcode``                ``hf_host_port``    A request with an illegal opcode
``proto_bad_mask``                  ``hf_host_port``    A request with an illegal mask
``proto_tag_busy``                  ``hf_host_port``    A request with a tag in use
``proto_rsp_credit``                ``hf_host_port``    A response credit above ``RspCreditMax``
``state_fatal``                     ``hf_host_contain`` The port is in the fatal state
``state_reset_abort``               ``hf_host_contain`` The port retires its work in abort mode
``state_reset_drain``               ``hf_host_contain`` The port retires its work in drain mode
``state_reset_done``                ``hf_host_contain`` Done is signalled and the port waits for the
                                                        request to clear
``normal_to_fatal``                 ``hf_host_contain`` A protocol error turns the port fatal
``reset_to_done``                   ``hf_host_contain`` The last old entry is retired
``done_held``                       ``hf_host_contain`` The request is still high after done
``reset_to_normal``                 ``hf_host_contain`` The port leaves reset
``request_dropped_early``           ``hf_host_contain`` The request clears before the old work is
                                                        retired
``abort_from_idle``                 ``hf_host_contain`` Abort mode entered with no entry held
``abort_from_busy``                 ``hf_host_contain`` Abort mode entered with entries held
``abort_from_fatal``                ``hf_host_contain`` Abort mode entered from the fatal state
``drain_from_idle``                 ``hf_host_contain`` Drain mode entered with no entry held
``drain_from_busy``                 ``hf_host_contain`` Drain mode entered with entries held
``drain_from_fatal``                ``hf_host_contain`` Drain mode entered from the fatal state
``reset_with_200_entries``          ``hf_host_contain`` A port reset entered while the port holds at
                                                        least 200 tracker entries
``host_at_max``                     ``hf_tracker``      A host holds 256 entries
``shared_pool_closed``              ``hf_tracker``      The shared part of the pool is closed
``no_offer``                        ``hf_tracker``      No host has an entry on offer
``release_with_entries``            ``hf_trk_snap``     A release snapshot starts with live entries
``release_write_in_flight``         ``hf_trk_snap``     A write held by a release snapshot completes
                                                        while the release drains
``release_read_in_flight``          ``hf_trk_snap``     The same for a read
``state_idle``                      ``hf_ext_mgr``      The extent manager is idle
``state_check``                     ``hf_ext_mgr``      It checks a command
``state_apply``                     ``hf_ext_mgr``      It applies a command
``state_snap``                      ``hf_ext_mgr``      It takes a release snapshot
``state_drain``                     ``hf_ext_mgr``      It waits for the snapshot to drain
``idle_to_check``                   ``hf_ext_mgr``      A command is taken
``check_to_idle``                   ``hf_ext_mgr``      A command is refused by its check
``check_to_apply``                  ``hf_ext_mgr``      A command passes its check
``apply_add_to_idle``               ``hf_ext_mgr``      An add is applied
``apply_share_to_idle``             ``hf_ext_mgr``      A share is applied
``apply_to_snap``                   ``hf_ext_mgr``      A release is applied
``snap_to_drain``                   ``hf_ext_mgr``      The snapshot is taken
``drain_wait``                      ``hf_ext_mgr``      The drain waits
``drain_to_idle``                   ``hf_ext_mgr``      The snapshot drains
``drain_timeout_to_idle``           ``hf_ext_mgr``      The release times out
``command_refused_busy``            ``hf_ext_mgr``      A command arrives while another runs
``state_load``                      ``hf_pool_map``     The static partition is loaded after reset
``load_to_ready``                   ``hf_pool_map``     The load ends
``state_rank_active``               ``hf_sparing``      A rank is being spared
``slot_free_to_issued``             ``hf_sparing``      A line slot issues a new line
``slot_issued_to_okay``             ``hf_sparing``      Its write-back is answered OKAY
``slot_issued_to_retry``            ``hf_sparing``      Its write-back is answered with an error
``slot_retry_to_issued``            ``hf_sparing``      The line is issued again
``slot_okay_to_free``               ``hf_sparing``      The watermark passes the line and frees the
                                                        slot
``window_full``                     ``hf_sparing``      Every line slot is in use
``scrub_waits_for_line``            ``hf_sched_check``  A scrub parks on a busy line
``host_write_waits_for_background`` ``hf_sched_check``  A host write waits for a parked scrub or
                                                        sparing request of its line
``host_write_parks``                ``hf_sched_check``  A host write parks on a busy line
``spare_waits_for_line``            ``hf_sched_check``  A sparing request parks on a busy line
``scrub_yields_to_spare``           ``hf_sched_check``  A scrub ends unwritten at a line that
                                                        sparing holds
``layout_normal``                   ``hf_corrector``    A line is taken in the normal layout
``layout_degraded``                 ``hf_corrector``    A line is taken in the degraded layout
``layout_spared``                   ``hf_corrector``    A line is taken in the spared layout
``out_corrected``                   ``hf_corrector``    A line leaves corrected
``out_failed_only``                 ``hf_corrector``    A line leaves corrected on the failed group
                                                        alone
``out_uncorrectable``               ``hf_corrector``    A line leaves uncorrectable
``input_full``                      ``hf_corrector``    A line waits at the full corrector
``partial_on_uncorrectable``        ``hf_rmw``          A partial write is merged onto an
                                                        uncorrectable line
``partial_on_poisoned``             ``hf_rmw``          A partial write is merged onto a poisoned
                                                        line
``partial_on_corrected``            ``hf_rmw``          A partial write is merged onto a corrected
                                                        line
``scrub_of_uncorrectable``          ``hf_rmw``          A scrub writes back an uncorrectable line
``queue_full``                      ``hf_err_evq``      The event queue store is full
``overflow_record``                 ``hf_err_evq``      The event queue holds an overflow record
``msi_held``                        ``hf_err_evq``      A message waits for ``msi_ready_i``
``queue_full``                      ``hf_fifo``         Each instance fills, counted as one point
                                                        over the hosts or subchannels
``queue_full``                      ``hf_ingress_fifo`` The ingress queue of a host fills
``queue_full``                      ``hf_err_poison``   The poison list fills
=================================== =================== ============================================

The five corner cases of the requirements map to these cover points:

======================================================== =====================================
Corner case                                              Cover points
======================================================== =====================================
An extent is released with writes in flight              ``release_write_in_flight``
A partial write lands on an uncorrectable line           ``partial_on_uncorrectable``
A scrub write-back races a host write to the same line   ``scrub_waits_for_line``,
                                                         ``host_write_waits_for_background``
The event queue overflows in an error storm              ``overflow_record``
A port reset with 200 reads behind the corrector         ``reset_with_200_entries`` together
                                                         with ``input_full``
======================================================== =====================================

Note that ``reset_with_200_entries`` counts tracker entries of the port, not
reads at the corrector, because the bind ports see only the unit they are
bound into. ``prst_corrector`` is the test that places the reads behind the
corrector.

Queues that cannot fill
~~~~~~~~~~~~~~~~~~~~~~~

Three of the queues that carry ``queue_full`` cannot fill by construction.
Their cover points are excluded, and each is replaced by a concurrent
assertion in the unit, so every test checks the argument below.

=============================== ============================================== ========================
Queue                           Why it cannot fill                             Assertion
=============================== ============================================== ========================
Write data fetch queue          Write buffer data returns exactly 2 cycles     ``a_fetch_timing``,
(``u_fetch_fifo`` of            after its grant, so at most 2 of the 3         ``a_fetch_count``
``hf_sched_issue``)             entries are ever in use
Merge queue (``u_merge`` of     Every merge slot belongs to a partial write,   ``a_merge_wctx_bound``,
``hf_rdbuf_release``)           scrub or sparing sequence (opcode              ``a_merge_never_full``
                                ``HF_OP_WR_PTL``), which holds one write
                                context from its issue until after its
                                write-back has left the merge unit. The 64
                                write contexts bound the 128 entries
Order queue (``u_order`` of     The release waits only for a slot that is in   ``a_order_never_full``
``hf_rdbuf_slots``)             the corrector. While a line waits for the
                                corrector's input, nothing behind it is
                                written, and once it is taken it returns
                                within the corrector's latency (29 to 44
                                cycles in ``make test-corr``), because the
                                corrector takes at most one line every 4
                                cycles and its output is never stalled. At
                                most one line arrives per cycle, so the queue
                                holds about 50 of its 128 entries at most
=============================== ============================================== ========================

The order queue argument rests on the corrector's latency, which is
measured and asserted (48 cycles) only for a line that enters an empty
corrector. ``a_order_never_full`` checks the consequence in every test.

Cover point tests
~~~~~~~~~~~~~~~~~

The short tests in ``dv/tb/hf_tb_tests_cover.svh`` reach cover points that
the other tests miss. They run on the default build, and their responses
are checked against the model like those of every other test.

============= ===================================================================
Test          Stimulus and checks
============= ===================================================================
rmw_backup    Twelve partial writes from each of hosts 0 and 1, and reads of
              hosts 2 and 3, on subchannel 4 while its AW channel is stopped
              for 400 cycles. No partial write may complete meanwhile. The
              write-backs fill the merge unit's output queue. After AW is
              released every line is read, merged and read again
spare_patrol  Sparing of 384 lines of subchannel 6 rank 0, whose line 37
              fails its first sparing write-back, with the patrol running
              every 2 cycles from line 0, so that a patrol scrub may meet a
              line that sparing holds locked. Then a second device of the
              spared rank flips one symbol, and reads and partial writes of
              spared lines are corrected in the spared layout. The rank,
              ``SPARE_MARK``, the stored lines and the scrub counters are
              compared with the model. The test fails on the model's check
              of background writes (see ``dv/tests/known_issues.txt``)
spare_merge   Sparing of 64 lines of subchannel 2 rank 0 without the patrol,
              then partial writes to every fourth spared line while a second
              device of the rank flips one symbol, so the merge reads are
              corrected in the spared layout and start no demand scrub. The
              lines are read back once the fault is gone
============= ===================================================================

Exclusions
~~~~~~~~~~

Every exclusion is one line of ``dv/cover/exclusions.txt`` with its kind, its
target and its reason. A ``file`` or ``line`` or ``branch`` exclusion removes
points of ``rtl/`` from the percentages, and a ``cover`` exclusion removes a
cover point from the hit check. An exclusion that matches nothing fails the
target, so the file cannot keep stale lines.

The file holds seven exclusions. Four are the line and branch points of the
macro selection functions in ``hf_ram_1p`` and ``hf_ram_1r1w``. Verilator
counts them, but they run only at elaboration to set local parameters. The
other three are the ``queue_full`` points of the queues that cannot fill
(see Queues that cannot fill).

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from every test of the default build in
``dv/tests/top_tests.txt`` (72 runs on their listed seeds, all passing), run
on the instrumented binary and merged by ``scripts/coverage_report.py`` with
``--build default`` only. The minimal build was not built or run with
coverage, so ``make coverage`` itself stops at its missing ``tests.txt`` and
fails, and the cover points were counted on the default build alone. The
binary was built before the last two edits of the cover modules (the
response type of ``hf_cover_top`` and the layout port of
``hf_cover_corrector``, which change no cover point) and was linked with the
exit wrapper by hand. The committed make rules were verilated (147 C++ files
with the exit wrapper and the wrapped link in the generated makefile) but not
compiled.

==================================== ========== ==========================
Figure (default build)               Goal       Measured
==================================== ========== ==========================
Line points of ``rtl/``              90%        98.2% (596 of 607)
Branch points of ``rtl/``            90%        97.9% (959 of 980)
Cover points                         all        138 of 159
==================================== ========== ==========================

The uncovered line and branch points are few and spread out. The largest
group is the overflow record's type grouping in ``hf_err_evq`` (eight
``case`` items of event kinds that no storm loses), then five ``else`` arms
in ``hf_corr_chien`` and four branches of ``hf_subch``. That run missed 21
cover points, and a later full run missed 18 (141 of 159 hit). The table
below gives their state now. The hits of the changed and new tests were
found in the data files of those tests alone, merged with
``verilator_coverage``, from a default build compiled at ``-O0`` to save
build time. ``make coverage`` has not been run since.

================================================ ==================================================
Cover point                                      State
================================================ ==================================================
``drain_from_fatal``,                            Hit in the later full run
``reset_with_200_entries``, ``queue_full`` of
the poison list
``abort_from_idle``, ``drain_from_idle``         Hit by the idle port reset at the end of
                                                 ``prst_abort`` and ``prst_drain``
``rsp_timeout`` of hosts 1 to 7                  Hit by ``timeout``, where every host withholds
                                                 its response credits
``queue_full`` of ``u_out`` of ``hf_rmw``        Hit by ``rmw_backup``
``layout_spared``                                Hit by ``spare_merge`` and ``spare_patrol``
``queue_full`` of ``u_merge``, ``u_order`` and   Excluded and replaced by assertions (see Queues
``u_fetch_fifo``                                 that cannot fill)
``scrub_yields_to_spare``                        Missed. ``spare_patrol`` runs the patrol through
                                                 a sparing run and never met a held line on its
                                                 seed
``queue_full`` of ``u_bg_free``, ``u_bg_rel``    Missed, and not shown unable to fill (see
and the error manager's event source queues      ``dv/cover/known_misses.txt``)
(``gen_ev``)
================================================ ==================================================

Random test of every mechanism
------------------------------

``random_all`` (``dv/tb/hf_tb_tests_random.svh``) runs every mechanism of
the build at the same time under random traffic of all eight hosts. It uses
the host, memory, APB, extent, port reset and sparing helpers of the other
tests, and the scoreboard, the APB checker, the AXI protocol checks, the
memory walk at the end and every assertion of the design stay on. The main
thread takes one random action every 64 cycles for 30,000 cycles, while a
second thread resets ports and turns them fatal without the APB port. The
test then stops the traffic, waits for the sparing pass to end and checks
the spared rank.

======================== ======================================================
Mechanism                Stimulus
======================== ======================================================
Traffic                  Random reads, full and partial writes, poisoned writes
                         and decode misses from every host, 40% of them to the
                         host's hot lines and to probes of the pool extents,
                         with random credits and memory backpressure
Device faults            Six ranks each carry at most one bad device, whose
                         fault changes under traffic, in turn to one to eight
                         bad bytes, stuck, garbage and none. One more rank has
                         two bad devices from the start, so its lines are
                         uncorrectable
Stored errors            One to three bad symbols stored in a fresh line,
                         which its owner then reads, merges and reads again,
                         and in lines ahead of the patrol pointer
AXI errors               Two hot lines answer reads with SLVERR and two answer
                         writes with SLVERR
Injection                Armed and disarmed on one rank, on every matching
                         write, with one to eight bytes of one device
Failed device            A device returns garbage and the bucket threshold is
                         committed down to 16 until both the design and the
                         model have marked it, then back to 65,535
Sparing                  The marked rank is spared up to a limit of 255 to 510
                         under traffic. ``SPARE_MARK`` is read every step and
                         may only grow, every line below it must have had an
                         OKAY write-back, and at the end every line up to the
                         limit must be stored spared
Scrubs                   Patrol every 8 to 24 cycles from the start, and the
                         demand scrubs of corrected host reads
Port resets              A free port every 200 to 1,000 cycles: an input pulse,
                         an input held up to 300 cycles or until done, in the
                         mode committed for the port, and resets requested and
                         cleared through ``HOST_CTRL``. Every reset must retire
                         within 2,048 cycles, and the port must send in the
                         cycle of its first credit
Fatal errors             A third of the port turns send an illegal opcode, a
                         bad mask, a reused tag or an extra response credit,
                         hold the fatal state for 100 to 600 cycles and reset
                         the port
Extents                  A random pool extent released under traffic, then
                         added to a random host or shared by two or more
Commits                  QoS classes and reset modes of every host, leak
                         periods and the thresholds above, and twice a run
                         window 0 of some hosts switched between 4 KB and 256 B
                         interleave
Register port            Random reads checked by the register model, and pops
                         of the event queue
======================== ======================================================

The model predicts a read when it is sent, from the faults of that moment,
and it marks a device when it takes a host read's record, before the design
does. The test therefore gives each rank a role, so that every prediction
stays exact.

* No rank has a correctable error until the failing device is marked,
  because the low threshold would mark any device that reports one. After
  the marking the threshold is off, so no other device is marked.
* A rank whose fault changes under traffic carries no other error. A read in
  flight then meets one bad device at most, and returns the same data
  whichever fault it meets.
* Stored errors and injection go only to ranks without a device fault, and
  stored errors only to fresh lines that no host writes. The failing rank
  carries only its garbled device, and no AXI error line lies in it.
* Injection is never armed once. A once-injection changes the first matching
  write that the block encodes, which with several hosts and the scrubber
  writing the rank need not be the first one sent, and the model can only
  take the first one sent.
* A window commit has no other commit within 2,500 cycles before or after
  it. The host models predict the requests in flight at a commit under both
  maps and check that no host uses the old map after the new one, and a
  second commit while those requests are open predicts them again.

The device counts, the events, the poison list and the scrub counters are
not compared, because the design records in the order its correctors finish
and the model does not follow background writes through port resets and
commits. The log gives the number of such writes, as in the other tests. At
the end the test prints each mechanism with its count (resets by mode, fatal
errors by kind, commits, extents moved, lines spared, patrol reads, demand
scrubs and others) and fails if any mechanism that the build has never ran.
On the minimal build the extent commands, the scrubs and the sparing pass are
skipped, and the log names each. The device is still marked there and its
rank stays degraded.

You run one seed with::

    build/top/Vhf_tb_top +test=random_all +seed=81 +verilator+seed+81 +verilator+rand+reset+2

Add ``+trace_subch=S +trace_line=L`` (L in hexadecimal) to print every AR,
AW and B of one line. Every write answered with an error is printed in any
case. The runs below were made one at a time on a machine that other builds
loaded to a load average of about 10, and the times are wall times.

======== ========== ======================================= ================
Build    Seeds      Result                                  Wall time
======== ========== ======================================= ================
default  81 to 88   all pass, 209,727 to 269,816 checks     95 to 107 s
minimal  81 to 84   all pass, 201,109 to 221,830 checks     73 to 102 s
======== ========== ======================================= ================

In the default runs 6.7% to 11.1% of the reads met a line that the model no
longer knew (after a write in flight at a port reset or a window commit, or a
write answered with an AXI error), and those reads were checked for their
status only. The model accounted for every write and scrub on the ports in
every run.

Continuous integration
----------------------

CI calls ``.ci/run`` on a clean checkout with an empty home folder. The script
installs make, gcc, g++, Python 3 and ccache from Debian where they are
missing (one ``apt-get update``, then one install), checks that Verilator,
slang, Yosys and eqy are on the path, and runs::

    make CI_JOBS=$(nproc) ci

``make ci`` runs the stages below side by side under one make job server of
``CI_JOBS`` slots (the core count by default). Every compile joins that job
server, and the top-level test runner, the mutant runner and the eqy proofs
take a slot for each process they run. A two-core machine therefore runs two
compiles or simulations at a time however many stages are open, and an
eight-core machine keeps all eight busy. The two top-level builds start first
because they are the longest. The mutant stage starts only after every unit
test stage has passed, so it skips the baseline runs that ``make mutants``
does on its own and reuses the unit test binaries of the same tree. The
coverage stage starts once both top-level stages have passed, because it reads
the data files of their tests.

======================== =====================================================
Stage                    Contents
======================== =====================================================
``lint-default``,        Verilator ``-Wall`` and slang on one build
``lint-minimal``
``elab-default``,        Yosys elaboration checks on one build
``elab-minimal``
``test-UNIT``            One unit's testbenches, every seed
``test-top-default``,    Instrumented top-level build and every listed test of
``test-top-minimal``     that build, each writing its coverage data
``coverage``             Merge of the coverage data of both top-level builds
                         and the checks of ``make coverage``
``formal``               Every SymbiYosys proof of ``make formal``
``mutants-ci``           Every mutant row, with the equivalence proofs of
                         listed rows
======================== =====================================================

Every stage prints ``stage NAME: started`` and ``stage NAME: N s`` with its
processor time in the log, and each of its lines is tagged with ``[NAME]``.
At the end ``make ci`` prints the stages sorted by time, the processor time of
all stages and the total, and it fails when any stage failed or did not run.
Because stages overlap, their times add up to more than the total.

Top-level build
~~~~~~~~~~~~~~~

Verilator only writes the model of the top-level testbench, with one C++ file
per piece and no grouping, and the generated makefile is then run under the
job server, so both builds spread over every slot. Two measures keep the
build short.

* The test program is one coroutine that Verilator cannot split, about 16 MB
  of C++ in one function, and gcc needs over 15 minutes for it at ``-O2`` but
  30 seconds at ``-O0``. ``dv/tb/cold_objs.mk`` compiles every generated file
  with a function over 50,000 lines like the start-up code, without
  optimization. The test program runs once per test, and the simulation
  time goes to the design and the models, which stay at ``-O2``. The speed
  of the tests was not compared between the two settings.
* ``gf_mul_flat`` in ``hf_corr_pkg`` carries a Verilator ``no_inline_task``
  pragma. Inlined, its thousands of calls gave every subchannel instance its
  own 18 MB of model code, and the model was 236 MB of C++. Called, the model
  is 136 MB, and Verilator writes it in 80 seconds instead of 140.

Verilator writes one class for ``hf_subch``, but in the instrumented model
each of its evaluation functions is written once per instance (eight copies),
because each copy reads the signals that drive its own instance's ports
directly. The subchannel code is therefore compiled eight times. The
eight host slices differ in their ``HostId`` parameter and are inlined into
the root class one by one. In the uninstrumented default model 331,214 of the
root's 1,024,054 lines belong to them. Making ``HostId`` an input of
``hf_host`` and ``hf_firewall`` (the firewall only writes it into the
descriptor's host field), tied to the slice index in ``hf_pmc_top``, would
let them share one class as well, and would make ``hf_host`` usable as a
Verilator ``hier_block``. That RTL change has not been made. A trial of
``--hierarchical`` with ``hf_subch`` as a ``hier_block`` verilated the block
on its own, but the top-level model still held its own ``hf_subch`` class
(148.7 MB of C++ against 150.8 MB flat), so it would have saved no compile
work and was not compiled.

Before the coverage instrumentation, both top-level builds finished in
about six minutes side by side on eight cores (see Coverage for what the
instrumentation adds). ccache keeps the objects of every Verilator build in ``build/ccache``.
Nothing is cached between CI runs, and the equivalence proofs run in full
every time.

Top-level tests
~~~~~~~~~~~~~~~

``dv/tb/run_tests.sh`` hands the test list to ``scripts/run_slot.py``, which
starts up to ``TOP_RUN_JOBS`` workers. Each worker takes a job slot (the
stage's own slot or a token) and keeps it, running one test after another,
until the list is empty. Before, a worker took a new token for every test and
competed for it with the mutant stage each time, and a mutant build that won
it held it for minutes. In the last eight-core run the 71 tests of the default
build took some 560 s of wall time after the build. Run alone they take about
660 processor seconds in all, so they had little more than one slot on
average. The longest tests
are ``dev_fail`` (60 processor seconds) and ``timeout`` (54), and no other
test takes more than 25.

The runner starts the tests named in ``TOP_FIRST`` (``dv/mk/top.mk``) ahead
of the rest of the list, in that order, and keeps the list order for the
others and for the summary. The names are the tests that took longest in the
default run of Top-level stage cost below, and ``dev_fail``, so that none of
them starts last and runs alone at the end of the stage. ``random_all`` had
not been timed when the list was made and is not in it. Every test prints its
wall and processor time when it ends.

Mutant stage
~~~~~~~~~~~~

The mutant stage spends nearly all of its time compiling testbenches, so the
runner keeps each mutant's compile small.

* Each mutant's copy gets the unit's passed test binaries with their file
  times (``--unit-builds``), so make rebuilds only the binaries whose sources
  include the mutated file. A mutant of ``hf_addr_decode`` rebuilds one small
  testbench, and a mutant of ``hf_host_port`` rebuilds only the host port
  testbench instead of all four.
* Each mutant's model is compiled as one C++ file (``VM_PARALLEL_BUILDS=0``),
  and the Verilator runtime objects are compiled once per set of flags and
  then copied, through a compiler wrapper in ``OBJCACHE`` (see
  :doc:`mutants`, Running the mutants). ccache would not help the model
  itself. M020 changes 5 of the 32 generated files of the scheduler
  testbench, but it also changes the member layout in the root class header,
  which every file includes, so all of them are compiled again.
* The unit testbenches that run for only seconds are compiled without
  optimization (host, scheduler, subchannel, return path, ECC, scrubber,
  sparing, error manager, register block, and as before the primitives and
  the tracker). The corrector, whose rate shards run for half a minute, keeps
  its settings.
* Each row names the one test and seed of its target that kills it, and the
  runner selects that run through the unit's run variable (``HOST_RUNS``,
  ``REGS_RUNS``, ``SPARING_RUNS`` and so on), so make builds only that test
  binary and runs only that seed. The whole target runs only for a row that
  passes its own run (see :doc:`mutants`). The register block and sparing
  rows build one of two testbenches and the primitive rows one of five. The
  ECC and return path targets already built one testbench at a time and
  stopped at the first failure.
* The runner calls each target with ``FAIL_FAST=1``, so a unit target stops at
  its first failing test or seed, and with ``make -S``, so that the ``-k`` of
  ``make ci`` does not carry over. A survivor still runs every test and seed.
* The proof of a row in ``dv/mutants/equivalent.tsv`` starts beside its test
  and is stopped if the test kills the mutant. eqy runs its partitions under
  the CI job server, so a proof spreads over every slot that is free while it
  runs.
* Each proof joins the bits of every matched net into one partition, because
  eqy starts a solver process per partition and the per-bit partitions of the
  512-bit data nets made up nearly all of a proof's time (see
  :doc:`mutants`, Equivalence proofs).
* The runner reports the processor time of every row's build and run and of
  its proof, and the totals of the stage.

Measured stage times
~~~~~~~~~~~~~~~~~~~~

One ``.ci/run`` from a clean clone with an empty home folder on an
eight-core machine (eight job slots) gave these stage times before the
changes above. Each top-level build was verilated in about 100 s and compiled
in about 570 s while every other stage ran beside it. The run took 2,566 s and
17,101 processor seconds, of which the mutant stage took 11,507 (2,054 s of
wall time), and the M016 proof, started while the top-level builds held the
other slots, ran with one eqy job for 24 minutes 37 seconds.

======================== ================= ======================
Stage                    Wall (s)          Processor (s)
======================== ================= ======================
``test-top-default``     1,234             1,900
``test-top-minimal``     812               1,139
``test-host``            299               595
``test-sparing``         276               431
``test-regs``            165               162
``elab-default``         153               178
``elab-minimal``         147               170
``test-subch``           134               207
Other unit stages        12 to 121         12 to 185
``lint-default``,        59 and 55         59 and 55
``lint-minimal``
======================== ================= ======================

The figures below were measured after the changes, one target at a time on
the same eight-core machine while other work loaded it (load average 15 to
25), so only the processor seconds are given. Each build started without an
object cache. The "before" column was measured in the same way on the tree
before the change of optimization level.

============================================= ============ ===========
Run (processor seconds)                       Before       After
============================================= ============ ===========
``make test-host``                            605          260
``make test-sparing``                         408          119
``make test-subch``                           244          120
``make test-errmgr``                          165          92
``make test-regs``                            152          134
``make test-retpath``                         123          76
``make test-sched``                           91           53
``make test-scrub``                           74           35
``make test-ecc``                             51           42
Host port testbench, build and one seed       390          175
M008 with the runner and a warm object cache  226          not run
Four mutants (M008, M020, M049, M061)         not run      408
Four return path mutants with the M030 proof  not run      365
Four tracker mutants with the M016 proof      not run      892
12 corr, errmgr and regs mutants with M035    not run      676
M016 proof, eqy alone                         974          974
============================================= ============ ===========

A ``hf_host_port`` mutant rebuilds the host port testbench and is usually
killed by its first seed, so the host port row gives its cost. Before, the
runner also verilated the three other host testbenches and took their objects
from the cache (M008). The four mutants after were run with no object cache
and the return path mutants before that unit moved to ``-O0``. The tracker
mutants ran under ``make -j4 mutants-ci``, where the M016 proof took 6 minutes
14 seconds (a partition step of 2 minutes 16 seconds, then the partitions on
up to four slots) instead of the 24 minutes 37 seconds of the CI run above.

Last full runs
~~~~~~~~~~~~~~

Two ``.ci/run`` runs from a clean clone with an empty home folder were made
after these changes on the eight-core machine (eight job slots), with the
rows of all thirteen units in the mutant stage. In the first, M016's proof
failed on a change to the RAM wrapper (see :doc:`mutants`), so its mutant stage
failed. The second ran on the repaired tree and passed, while a separate run
of the M016 proof with three eqy jobs loaded the machine for its first 11
minutes.

======================== ================= ================= ================= =================
Stage                    First run wall    First run         Second run wall   Second run
                         (s)               processor (s)     (s)               processor (s)
======================== ================= ================= ================= =================
``mutants-ci``           1,009 (failed)    5,726             1,326             7,086
``test-top-default``     872               1,345             1,143             1,830
``test-top-minimal``     674               857               934               1,083
``test-sparing``         86                202               280               371
``test-host``            215               225               205               237
``elab-default``         121               137               248               191
Other stages             10 to 178         9 to 144          10 to 234         9 to 191
All stages               1,304 in all      9,424             1,826 in all      11,972
======================== ================= ================= ================= =================

The passing run took 30 minutes 26 seconds, just over the 30-minute aim,
with the extra proof beside it, and the first run 21 minutes 44 seconds. The
mutant stage ran 49 killed rows, 7 proofs (M016 in 10 to 12 minutes) and 2
waived rows, and reported M019, M023, M025 and M026 as ``line-gone``. The
two-core total was not measured. Half the processor time of all stages gives
a lower bound of 79 minutes (first run) to 100 minutes (second run), under the
two-hour limit, but the margin on two cores is not known.

Mutant stage with one run per row
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The before figures are the mutant stages of the two runs above, 5,726 and
7,086 processor seconds, with every row built and run against its whole
target. The aim is to cut the stage by at least 2,500 processor seconds
without dropping a row.

The stage over all rows was not measured with the one-run selection, so the
after figure of the whole stage is not known. The table below compares rows
run first against their whole targets (``--whole``) and then against their
own runs, one mutant at a time with ``--build-jobs 1``, no object cache and
the unit binaries of a passed tree, side by side on the same loaded machine
(load average about 35).

=================================================== ============ ===========
Rows (processor seconds)                            Whole target Own run
=================================================== ============ ===========
M001, M003, M004 (prim), M005, M006 (ecc),          485          256
M027, M028, M029 (retpath)
M045 to M048 (regs)                                 554          377
=================================================== ============ ===========

Every row of that set was killed by its own run. A primitive row took 14 to
17 s of wall time instead of 103 to 122 s, because ``test-prim`` builds all
five testbenches before it runs any. The return path and ECC rows save little, because their
targets already build one testbench, run it and stop at the first failure
under ``FAIL_FAST``. Only a row killed by a later testbench (M006) saves the
earlier build. The same holds for every unit whose target builds all of its
binaries first: the host rows of ``hf_ext_mgr`` and ``hf_pool_map`` (two
testbenches), the register block rows and the sparing rows (two builds each).
The tracker, scheduler, subchannel, corrector, error manager and scrubber
rows build one binary either way.

The 12 rows together went from 1,039 to 633 processor seconds. A register
block row took about 1 minute 50 seconds of wall time instead of 2 minutes
15 to 45 seconds.

The 19 rows of the primitive, ECC, host and extent units were also run with
their own runs in one call (``--units prim,ecc,host,extent --jobs 2
--build-jobs 1 --proof-jobs 1 --no-baseline``, shared object cache). All 19
passed (16 killed, M051 and M052 equivalent, M002 waived) in 2,309 s of wall
time and 3,728 processor seconds, of which the M052 proof alone took 1,574
on one eqy job. No before figure of these units alone exists.

Scaled to the whole stage, the one-run selection saves roughly one build per
register block, sparing and extent row and four per primitive row, which is
well short of the 2,500 processor seconds aimed at. Most of the stage is the
tracker, host port, scheduler, subchannel and corrector rows, which build one
binary per mutant as before, and the M016 and M052 proofs, which were not
shortened. The two-core CI time was not measured.

Run of the merged tree
~~~~~~~~~~~~~~~~~~~~~~

One ``.ci/run`` from a clean clone on the eight-core machine (eight job slots),
on the tree with coverage, formal proofs and every mutant row in CI but before
the last fixes of the model's merge and of the order proof's harness, took
3,118 s. Its stages used 20,338 processor seconds. The top-level stages
failed on tests that the model fixes repair, the order proof failed on the
revert bit that its harness left free, and the coverage stage therefore did
not run. The two-core time was not measured, and these figures put it far
beyond 100 minutes.

======================== ========== ==============
Stage                    Wall (s)   Processor (s)
======================== ========== ==============
``test-top-default``     2,579      4,336
``test-top-minimal``     2,534      3,283
``mutants-ci``           2,110      9,521
``test-host``            615        469
``test-sparing``         587        719
``formal``               235        256
Other stages             22 to 370  12 to 212
======================== ========== ==============

The instrumented top-level builds compiled in 1,739 s and 1,945 s of wall
time while the unit stages ran beside them.

Two-core run
~~~~~~~~~~~~

The two-core time was measured once with ``.ci/run`` from a clean clone and
an empty home folder, started under ``taskset -c 0,1`` so that ``nproc`` and
therefore ``CI_JOBS`` were 2, while every other process of the machine was
held on the other six cores. The tree had the one-file mutant builds, the
top-level compile at ``-O1`` with the alias query limit and the new formal
harnesses, but not yet the cover point tests, the model that sorts
subchannel traffic by ID or the bounded sparing revert.

The run missed the limit. It had used 107 minutes when ``mutants-ci`` had
only just started, and it was stopped there, so no total exists. The stages
that finished used 11,622 processor seconds, and the mutant stage, measured
in part on the loaded eight-core machine, adds at least 5,753 more (see
:doc:`mutants`). At two slots that puts the whole run near 150 minutes,
past the 100 minutes aimed at and past the two-hour limit of a CI run.

======================== ========== ==============
Stage (two slots)        Wall (s)   Processor (s)
======================== ========== ==============
``test-top-default``     4,020      4,881
``test-top-minimal``     2,614      2,237
``test-sparing``         668        1,059
``test-host``            483        620
``formal``               568        546
``elab-default``         288        309
``test-errmgr``          313        244
``test-regs``            298        296
``test-subch``           323        270
``test-corr``            254        325
Other finished stages    19 to 181  19 to 147
``elab-minimal``         stopped
``mutants-ci``           stopped
======================== ========== ==============

The two top-level stages alone took 7,118 processor seconds, of which each
model's Verilator run and compile took about 1,500 s of wall time on its one
slot. Two cores need the top-level and mutant stages cut to about a half of
these figures, and the means still open are those listed under Top-level
stage cost and Mutant stage.

Top-level stage cost
~~~~~~~~~~~~~~~~~~~~

The two top-level stages set the length of CI. In the last eight-core CI run
read before the changes below, with the model compiled at ``-O2``,
``test-top-default`` took 2,250 s and 3,838 processor seconds, and
``test-top-minimal`` 2,288 s and 2,828. The default stage was then measured
alone on the tree that compiles the model at ``-O1``, with ``make
test-top-default JOBS=3 TOP_RUN_JOBS=3`` and no object cache, on the
eight-core machine while other work loaded it (load average 20 to 30). Wall
times under that load are four to ten times the processor times, so only the
processor times compare.

==================================== ========= =========== ==============
Part of the default build            Size (MB) Level       Processor (s)
==================================== ========= =========== ==============
Verilator                                                  133
Evaluation code, 92 files            97.6      ``-O1``     964
Start-up code, 62 files              83.1      ``-O0``     330
Test program, one function           25.9      ``-O0``     102
Precompiled headers                                        28
Verilator runtime and C models                             44
==================================== ========= =========== ==============

The compile took 2,022 s of wall time on three jobs. The test program is one
coroutine of 347,524 lines, because Verilator inlines every testbench task at
each call (``run_cycles`` alone 2,080 times). A ``perf`` sample of ``random``
(seed 12) spreads the run time over the evaluation functions, none above 2%,
except Verilator's check that an assertion is enabled (``assertCtlGet``, 7%),
which is called at every assertion evaluation, and ``gf_mul_flat`` (5%).
Compiling the evaluation code at ``-O0`` would therefore slow every test.

gcc was timed on one evaluation file of 2.6 MB with two functions.
``-ftime-report`` put 18.0 of its 37.4 s at ``-O1`` in alias statement
walking, which ``--param=sccvn-max-alias-queries-per-access`` bounds.

=================================================== ============== ============
Options (one file)                                  Processor (s)  Object bytes
=================================================== ============== ============
``-O0``                                             6.8
``-O1``                                             32.9           509,304
``-O1``, alias query limit 50                       17.2           508,368
``-O1``, alias query limit 10                       16.6           509,720
``-O1 -fno-tree-fre -fno-tree-dominator-opts``      15.6           519,952
``-Og``                                             17.2           539,888
``-O2``, alias query limit 50                       56.9           455,800
``-O2``                                             not finished
                                                    in 24 minutes
=================================================== ============== ============

On a 1.76 MB subchannel file the limit of 50 took ``-O1`` from 18.8 to 16.9
processor seconds. The model is now compiled at ``-O1`` with that limit, and
the longest tests start first (see Top-level tests).

The same target was run again after the change, from clean and under the
same kind of load. When this was written it had compiled 70 of the 92
evaluation files, which took 560 processor seconds against 810 before (31%
less), while the unchanged files took 5% longer than before because of the
load. Neither default run had finished its tests (the first had run 74 of its
83, without ``random_all``), the minimal stage was not run before or after, and ``make coverage`` was not run on either, so the stage totals
and the saving against the CI figures above are not known. The two-core CI
time was not measured.

These were tried or considered and not adopted:

* A ``no_inline_task`` pragma on ``run_cycles``, the register and APB access
  tasks and ``tb_error`` would split the test program, but Verilator 5.052
  refuses a task that is not inlined when it uses module variables
  (``IMPURE``), and every one of them does. A ``no_inline`` line for a task in
  a ``.vlt`` file is not supported.
* ``-fno-expand`` keeps wide operations as library calls. Verilated, it cut
  the evaluation code from 97.6 to 66.7 MB and the start-up code from 83.1 to
  67.5 MB. It was neither compiled nor run, so its effect on the test times is
  not known.
* Hierarchical verilation was not tried again. The host slices are inlined
  one by one because of their ``HostId`` parameter, and the subchannel
  functions are already written per instance (see Top-level build), so
  neither would share code without RTL and binding changes.
* ``--threads`` was not tried, because it adds processor time to every test
  and the stage already runs three tests at a time.

Job slots
~~~~~~~~~

The test runner and the mutant runner each own the slot that their stage was
started in, and take further slots from the job server. Both poll their own
slot and the job server together, and read a token only without blocking
after ``select``. A shell ``read`` with a timeout was tried first and lost
tokens, and blocking reads after a shared ``select`` left readers waiting for
tokens that another reader had taken. A run that waited on the job server
alone could wait forever on a two-slot machine: both top-level stages held the
two slots, each runner's own slot had freed, and the last test of each waited
for a token that only the stages themselves could return. This is what
stopped an earlier CI run at its two-hour limit. No runner waits for a second
slot while it holds one. A mutant gives its slot back before it waits for its
proof, and eqy's make takes further slots only as they come free.

Known failures
--------------

The top-level tests that fail on the current design are listed, each with
its reason, in ``dv/tests/known_issues.txt``. ``make test-top`` runs them and
reports them as ``KNOWN``. The ``timeout`` test failed before the host port
took each timeout at its deadline, and it passes now.

Limits
------

The error manager tests turn sparing off. The model cannot tell a dropped
demand record from a merged one, so ``SCRUB_DROP`` is only bounded by the
records no scrub took. A demand record that no scrub took stays due, so a
later patrol read of its line is reported as a demand scrub and its record is
not counted. A demand scrub of a line that sparing may still re-encode is
reported as a sparing read and is counted. A host read removed by a port
reset leaves its expected AR behind for good, so a later unexpected host read
of that line goes unnoticed, and so does one on a line that a read moved by
a map commit could have used. While the marking of a rank is open, a demand
record that only the normal layout gives is counted as possible, so a scrub
of such a line is accepted whether or not the design made the record. A run that spares a whole rank is not walked at
its end, because the model checks the lines of a sparing range only up to
2^20, and a test that ends with such a run going leaves its background reads
open. The model does not follow a restarted pass over a lost line that no
write has replaced, so spare_lost writes its lost line again before the
restart.

Corrector unit testbench
========================

``hf_corrector`` has its own testbench, because its outcomes cannot all be
reached through the top level. ``dv/unit/corrector/tb_hf_corrector.sv``
drives the corrector at its ports, and ``dv/unit/corrector/corr_dpi.c``
builds every line and predicts every result with the C codec, so no expected
value comes from the design.

Stimulus and reference
----------------------

Each line starts as a random codeword. The C side places its groups on the
ten physical devices of the layout, corrupts the devices and reads them back
the way the fast check hands the line on. In the spared layout group f is
read from device 9, check bytes 8 to 15 carry a copy of it and the failed
device is not read. The remainder is computed from the delivered bytes with
the C encoder. A line that the fast check would pass as clean or poisoned is
drawn again, so spared lines always carry at least one further error.

``hf_rs_correct_line`` in ``dv/model/hf_rs.c`` predicts the output. A line
that decodes returns the corrected data, the number of changed symbols per
physical device and the failed-group flag. In the spared layout the symbols
of group f count against device 9 and those of group 9 against no device.
The flag is set only in an erasure layout when every changed symbol lies in
the erased group. A failed decode returns the received data, zero counts and
a low flag.

The testbench checks every output against this prediction, exactly and in
order by ``out_meta_o``. It also checks that the output is held while
``out_ready_i`` is low, that nothing is lost, and that no output appears
during or after a reset with lines in flight. Lines within the capability
must also come back equal to the data sent, which checks the C codec as
well.

Phases
------

============== ========= ==========================================================
Phase          Lines     Stimulus
============== ========= ==========================================================
vectors        420       ``dv/tests/cases/corr_vectors.txt`` from galois and
                         reedsolo, every layout, decoded, failed and miscorrected
single         20,400    every nonzero value at every one of the 80 positions
device         100,000   each device in turn, 1 to 8 of its symbols or whole-device
                         garbage (one line in eight)
scatter        20,000    1 to 8 symbol errors at random positions
degraded       50,000    every failed device with 0 to 4 further symbol errors
spared         40,000    every failed device with 1 to 4 further symbol errors
saturated      20,000    random layouts and 0 to 16 errors, offered every cycle
paced stalls   20,000    one line every 4 cycles with gaps and ``out_ready_i`` low
                         30% of the time
stalls         30,000    offered in 40% of cycles, ``out_ready_i`` low 30%
reset          600 cyc.  reset with lines in flight, then 5,000 lines
rate_normal    500,000   two whole devices garbled, normal layout
rate_erasure   500,000   one failed device erased and a second device garbled
============== ========= ==========================================================

In every phase with ``out_ready_i`` held high (vectors to saturated, and
both rate phases) every line must leave within 48 cycles of its input
handshake, whatever the offered rate. In the phases with output stalls the
latency is only printed, because lines wait behind the stalled output.

Miscorrection rate
------------------

In the two rate phases a line is counted as miscorrected when
``out_uncorr_o`` is low and the data differ from the data sent. The count is
compared with the rate from theory that the C model computes (see
:doc:`ecc`, section Miscorrection rate), and the phase fails when either
Poisson tail probability of the count is below 1e-6. The number of lines
reported uncorrectable must also equal the number the C codec fails, and
each line is compared with the C codec as in every phase.

Running the test
----------------

You run the corrector test with::

    make test-corr

It builds ``build/corr/Vtb`` and runs three shards side by side on seed 5:
``main`` (every phase up to reset), ``rate_normal`` and ``rate_erasure``.
Each writes ``build/corr/SHARD.log`` and ends with a line
``corr_SHARD: N passed, M failed``. The target fails when a shard exits
with an error or its summary line is missing or shows a failure. Each shard
takes under half a minute of processor time on an idle machine. ``make test-rs`` also
checks the C codec alone against the three vector files.

Results
-------

============================================== ============= ====================
Figure (``make test-corr``)                    Target        Measured
============================================== ============= ====================
Accept rate, lines offered every cycle         at least 0.25 0.250
Worst latency at one line every 4 cycles,      at most 48    29 normal, 22 erasure
cycles
Worst latency, lines offered every cycle       at most 48    44
Two devices, normal layout, miscorrections     theory        0 (0.0008 expected)
in 500,000
Failed device and a second device,             theory        120 (117.9 expected)
miscorrections in 500,000
============================================== ============= ====================

Formal proofs
=============

``make formal`` proves with SymbiYosys, at small sizes, the properties that
simulation misses most easily: same-line order, with and without the revert
of a stopped sparing pass, exclusive ownership of
extents, tracker entries that are never allocated twice, the bounded wait
of a queue head, one response for every accepted tag, and the time a port
reset takes to reach done. Each proof is a harness under ``dv/formal/NAME/`` with its
``NAME.sby``, except the revert proof, whose ``revert.sby`` runs the order
harness with other parameters. The harness instantiates the units at a small ``hf_cfg_t``,
drives their inputs from free values under the stated assumptions, follows
the history that a property needs in its own logic, and checks the property
with immediate assertions, which are all that Yosys takes. The RTL is read
with ``read_slang -DSYNTHESIS``, so the concurrent assertions of the units
are left out of the proofs and checked in Verilator instead (see below).

Every harness starts in reset for one cycle and never resets again. Every
proof is unbounded, by ``abc pdr`` or, for the tag proof, by k-induction
with ``smtbmc yices``. Each ``.sby`` also has a cover task, run
with ``smtbmc yices`` to the depth given, that must reach every cover
statement of the harness, so that an assumption that blocks the checked
cases fails the target instead of passing it.

Proofs
------

=========== ============================== =================== ======================== ========== =========== ========
Proof       Property                       Units               Configuration            Engine     Depth       Result
=========== ============================== =================== ======================== ========== =========== ========
order       Same-line order at issue,      ``hf_sched_check``, 2 hosts, 3 read and 3    abc pdr,   unbounded,  proved
            context release                ``hf_sched_ctx``    write contexts (1 of     cover      cover 20
                                                               each reserved), pending  smtbmc
                                                               list of 1, scrub and
                                                               sparing requests
revert      Same-line order with the       ``hf_sched_check``, 2 hosts, 2 read and 3    abc pdr,   unbounded,  proved
            revert of a stopped sparing    ``hf_sched_ctx``    write contexts (1 read   cover      cover 20
            pass free                                          and 2 write reserved),   smtbmc
                                                               revert bit free
tracker     No entry allocated twice,      ``hf_tracker``,     2 hosts, 8 entries in 2  abc pdr,   unbounded,  proved
            snapshot held until done       ``hf_trk_snap``     banks, 1 reserved, at    cover      cover 20
                                                               most 4 per host          smtbmc
ownership   Exclusive copies, grants only  ``hf_ext_mgr``      2 hosts, 1 subchannel,   abc pdr,   unbounded,  proved
            of free extents, every copy                        table word 0 (16         cover      cover 16
            revoked before a release ends                      extents) kept            smtbmc
progress    A ready head enters the check  ``hf_sched_arb``,   2 hosts, any weights     abc pdr,   unbounded,  proved
            stage within 16 cycles         ``hf_wrr_arb``      fixed per run            cover      cover 24
                                                                                        smtbmc
tags        One response per accepted      ``hf_host_port``    2-deep ingress and       smtbmc     k-induction proved
            tag, tag held in the table                         error queue, 2 response  yices,     at 8,
            until its response                                 credits, full 256-entry  cover      cover 16
                                                               tag table                smtbmc
reset       Done within the retirement     ``hf_host_port``,   2-deep ingress, 4        abc pdr,   unbounded,  proved
            time plus 3 cycles after the   ``hf_host_contain`` tracker entries, full    cover      cover 24
            port enters reset                                  tag table                smtbmc
=========== ============================== =================== ======================== ========== =========== ========

Each proof runs on one core. The table gives two runs of every proof, proof
and cover task together, on the eight-core machine. In the first run each
proof ran as one ``make formal-NAME`` under ``/usr/bin/time``, two proofs at
a time, while other builds raised the load average from near zero to about
12. Its processor time is the user and system time of the target. The
second run is one ``make -j2 formal`` at a load average of 25 to 29, so
each of the eight cores was shared three to four times over. It took 774 s
of wall time and 490 processor seconds for all seven proofs. Its wall times
are those that the target prints, and its processor times are those in the
SymbiYosys summaries.

=========== ========== ============== ========== ==============
Proof       First run                 Second run, loaded
----------- ------------------------- -------------------------
\           Wall (s)   Processor (s)  Wall (s)   Processor (s)
=========== ========== ============== ========== ==============
order       26         26             113        34
revert      69         68             347        109
tracker     7          7              25         7
ownership   33         32             93         33
progress    3          3              11         2
tags        198        161            486        172
reset       108        100            375        114
=========== ========== ============== ========== ==============

The tag proof is the longest. Its k-induction (74 s in the first run) and
its cover task (85 s) each spend most of their time in the unrolled
256-entry tag table. Its cover task with bitwuzla or boolector was stopped
after reaching the same steps two to three times slower than with yices.
PDR's time on the revert proof varies between runs (68 and 109 processor
seconds here). Every proof needs less than a fifth of the limit of
``FORMAL_TIMEOUT`` seconds (900 by default) in processor time, and the
longest took 486 s on the loaded machine. A proof that reaches the limit
fails the target. The time on a two-core machine was not measured.

Same-line order
~~~~~~~~~~~~~~~

The harness loads the check stage with commands of both hosts, any opcode,
on line 0 or line 1, and with scrub and sparing requests. It follows every
read and write context from its record to the unmatch and the free, and
releases contexts in any order and at any time, as the return path may. The
write contexts of background sequences are unmatched through their own
input and can be marked held at any time while they match. The assertions
are:

* A read record never meets a write context that still matches its line,
  nor a matching read context of a partial write.
* A write or partial-write record never meets any matching context on its
  line.
* Every record takes an idle context.

A revert of a stopped sparing pass is the one exception. It passes the lock
that its own pass still holds on the line, so a revert record may also meet
write contexts that are marked held, and nothing else. The unit assertion
``a_line_order`` of ``hf_sched_ctx`` makes the same exception. The harness
marks a background write context held in any cycle while it matches, except
in the cycle that unmatches it, because the sparing engine unlocks a line
only after the B response that marked it.

Same-line order is proved in two runs of the one harness
(``dv/formal/order/hf_fv_order.sv``). The order proof ties the revert bit
low. The revert proof (``dv/formal/revert/revert.sby``) sets the harness
parameter ``Reverts`` and frees the bit. A revert can meet its held lock only
if a second background sequence can start while the first holds its write
context, so that proof keeps two write contexts for background sequences
and leaves the hosts one write context between them. It has two read
contexts, one of them reserved. The demand bit is free in both runs.

Three contexts of each kind are enough for the order proof, for these
reasons:

* Every context is compared with the record by the same logic, and a record
  conflicts when any one context conflicts with it. A record that passes
  wrongly is therefore passed by one context, so a fault shows in a pair of
  one record and one matching context.
* The pairs are a host command against a context of the same host, of the
  other host or of a background sequence, for each kind of record and
  context. With three contexts of each kind, one of them reserved, both hosts
  can hold a context of either kind at once, or one host two, beside a
  background sequence, so every pair can occur, and the command issued in the
  cycle before can be any of them.
* The free search of the hosts sees an empty table, one free context and a
  full one, and a host's cap (2) equals the host share of the table, so the
  cap and the reserve both stop a record, as they do at the built size.
* The line is one bit, so a record either matches a context or does not,
  which is all that the comparison distinguishes.

Three contexts leave out the states that need more live contexts, such as
both hosts at their cap at once. The logic of each context does not depend
on the table size, so no such state adds a pair, but the proof does not
cover the counts and caps at those fill levels. The unit assertions
``a_rd_alloc_ok``, ``a_wr_alloc_ok`` and ``a_bg_reserve`` of
``hf_sched_ctx`` check them at the built size in simulation. At four read
and four write contexts the order proof took 352 s on a quiet machine, which
left too little margin to the limit under load.

The same reasoning holds for the revert proof. There a revert record can
meet a host read, a host write, a background sequence that is not held and a
held one, and a host command can meet a held context. Two read contexts, one
of them reserved, give every read pair, so the proof keeps only the write
table at three.

The harness follows each context by the index that the check stage records,
so it makes no assumption about where in a table the reserved contexts sit.

The proof assumes the rules of the arbiter: a parked host is not offered,
the command behind a head that did not issue is squashed, and a head is
removed only while its host has no command in the check stage, at most one
per cycle. The background request is offered only while it is not parked,
never in two cycles in a row, and keeps its line and kind until it issues
or is dropped. The unmatch of a context is free in time, so the proof holds for
any return path that unmatches a read once its data is in its slot and a
write at its B. The host queues, the AXI queues and the return path are not
part of the proof. An attempt to prove the whole of ``hf_sched`` against an
AXI model did not finish in 15 minutes, and its bounded check reached 15
cycles in 5 minutes, so it was not kept. The AXI memory model of the
top-level testbench checks the order on the port in every test.

Tracker entries
~~~~~~~~~~~~~~~

The hosts take their offers at random. The harness keeps its own live bit
and owner of every entry and watches one entry, chosen freely at the start.
The assertions are:

* A taken offer names an entry in range that is not live.
* Two hosts never take the same entry in one cycle.
* When a snapshot starts while the watched entry is live for one of its
  hosts and its access is not done, ``snap_empty_o`` stays low until the
  entry is marked done or freed.

The proof assumes that a host frees only a live entry of its own, never two
hosts the same entry in one cycle, and that done marks name live entries.
That an entry is freed exactly once is therefore not proved here. It is
checked in simulation by ``a_free_busy`` and ``a_free_owner`` of
``hf_tracker``.

Extent ownership
~~~~~~~~~~~~~~~~

The harness keeps the permission copies that the firewalls hold for the 16
extents of table word 0, written from the load and from the copy writes of
the extent manager exactly as ``hf_pool_map`` forms them. The extent table
is replaced by ``dv/formal/ownership/hf_fv_ram_1p.sv``, which keeps word 0
and returns a free value for a read of any other word. That covers every
content the other words can hold. The pool map's sweep of 512 words is
replaced by a load of any words with any owner, which must include word 0
before commands open. Commands, their extents, owners and share masks, the
release timeout and the drain of the snapshot are free. The assertions are:

* No copy gives an extent read-write while another copy gives it any
  permission.
* No copy holds the unused code ``10``.
* An add or a share writes a permission only to an extent whose copies all
  read none.
* When the completion event of a release names a watched extent, every copy
  of that extent reads none.

The proof assumes that the tracker names holders exactly while its snapshot
is not empty. The pool map's sweep and its load data, and the firewall's
revoke of requests between the permission read and the check, are not part
of the proof. ``a_one_owner`` and ``a_write_exclusive`` of ``hf_pool_map``
check the load in simulation, and the Murphi pipeline model covers the
revoke.

Bounded wait
~~~~~~~~~~~~

The weights of both QoS classes are chosen freely and held for the run. The
queue fronts, park flags, resources, write-backs and the background request
are free. Host 0 is ready while both of its front entries are valid, it is
not parked, its read and write contexts and the AR and write queues have
room, and neither a write-back nor the background request is taken. The
assertion is that a ready host 0 gets a command into the check stage within
16 cycles. Host 1 can hold the grant for 15 takes at weight 15 and the check
stage register adds one cycle, and the cover task reaches the 16th cycle, so
the bound is exact. A write-back or a background request outranks the
hosts, so the bound counts only cycles in which neither is taken. The
proof assumes that a second front entry is valid only behind a valid first
one and that the background request issues only from the check stage.

Tag responses
~~~~~~~~~~~~~

The harness drives every input of ``hf_host_port`` freely, so the host may
break the protocol, reuse tags, withhold or overflow response credits and
request port resets in either form, and the timeout settings change at will.
It watches one tag, chosen freely at the start, and follows it as the host
sees it: outstanding from its acceptance until a response with that tag
leaves the port, and dropped when the port sees a reset request. Requests of
every other tag, and the binds, error responses and switch responses that
name them, are free. Each copy of the watched tag that leaves the ingress
queue is answered at most once by the environment (an error, or a bind and
then one switch response with the generation and entry of that bind), and a
copy can be dropped at any time. At most two copies are followed at once,
and a further copy is dropped. The switch matches only while the port is
open and responds only to a committed match. The assertions are:

* A response with the watched tag leaves only while the tag is outstanding,
  so each acceptance is answered at most once.
* While the tag is outstanding and the port is neither retiring nor sending
  its response, the tag is busy in the tag table, so it cannot be lost
  before its response or its timeout.

The tag table stays at its full 256 entries, because the tag width is a
package constant. A PDR run of an earlier harness of the same port did not
finish in 15 minutes, so this proof is by k-induction at depth 8. It needs
the harness to assert, and so prove, invariants that link the watched tag to
the port's state, read by hierarchical name. The tag is busy only while
outstanding, pending only while busy, and bound only while busy and not
pending. It waits in at most one of the error queue, the timeout wait set
and the timeout head, and does so exactly while pending. The port is never
fatal and in reset at once, and a port in reset holds neither the tag nor an
outstanding copy of it. The cover task reaches a switch response, an error
response and a timeout response of the watched tag, a reset that drops it,
and a second acceptance of it.

That every busy tag is answered is not proved. It rests on the timeout
sweep, which visits every tag once every 256 cycles while a timeout is
programmed, and on the host returning response credits. The top-level
scoreboard checks it in every test.

Port reset progress
~~~~~~~~~~~~~~~~~~~

The harness again drives every input of ``hf_host_port`` freely, under the
tracker's limit of 4 entries and the switch rules above. It counts the
entries bound to the port and not yet answered by the switch. A retirement
time N from 0 to 31 is chosen freely at the start. The proof assumes that
from N cycles after the port enters reset (the cycle in which it sees the
request, one cycle after ``port_rst_i`` rises) the environment holds no
entry and no committed match of the port, binds and matches nothing, and
keeps the pipeline idle and ready. The assertions are:

* Done is high once N + IngressDepth + 1 cycles have passed since the port
  entered reset (N + 3 at the proof size).
* Done is high after IngressDepth + 1 consecutive cycles of reset in which
  the environment holds nothing of the port, which is the form that the
  unit assertion ``a_reset_done_lag`` checks in simulation.

The lag is the drain of the ingress queue at one request per cycle and the
cycle in which done is registered. The cover task reaches a port that enters
reset with two entries outside, and reaches the last cycle before each bound
with done still low, so both bounds are exact. The time the real return path
takes to retire the port's entries is not part of the proof. The containment
tests measure it against the specification's limit of 2,048 cycles.

Assertions in the units
-----------------------

Each proved property is also a concurrent assertion at the end of its unit,
which Verilator checks in every unit and top-level test with ``--assert``.

=========== ============================ =================================================
Proof       Module                       Assertions
=========== ============================ =================================================
order       ``hf_sched_ctx``             ``a_line_order``, ``a_rd_record_busy``,
                                         ``a_wr_record_busy``
order       ``hf_sched_check``           ``a_failed_head_squashed``, ``a_drop_idle``,
                                         ``a_drop_onehot``
order       ``hf_sched_arb``             ``a_take_not_parked``
revert      ``hf_sched_ctx``             ``a_line_order``
tracker     ``hf_tracker``               ``a_offer_free``, ``a_no_double_offer``,
                                         ``a_free_busy``, ``a_free_owner``
tracker     ``hf_trk_snap``              ``a_member_held``, ``a_snap_held``
ownership   ``hf_pool_map``              ``a_one_owner``, ``a_write_exclusive``
ownership   ``hf_ext_mgr``               ``a_grant_only_free``, ``a_revoke_clears``,
                                         ``a_release_order``, ``a_free_after_drain``
progress    ``hf_sched_arb``             ``a_head_wait``
tags        ``hf_host_port``             ``a_rsp_open``, ``a_open_held``
reset       ``hf_host_port``             ``a_reset_done_lag``
=========== ============================ =================================================

``a_head_wait`` applies the bound of the proof to every host at the built
size as (NumHosts - 1) x 15 + 1 cycles, 106 at eight hosts. Only the
two-host bound is proved. ``a_rsp_open`` and ``a_open_held`` follow every
tag, not one. ``a_reset_done_lag`` uses IngressDepth + 1 cycles, 17 at the
built size, and only the lag at an ingress depth of 2 is proved. The unit
test of the host port passes with all three, but how often it holds a port
reset settled long enough for ``a_reset_done_lag`` to fire was not measured,
and the top-level tests were not run with them.

Not proved
----------

Two parts of the containment properties are checked in simulation only, by
the host models of the top-level testbench and by the containment tests.

* That every busy tag gets its response within the timeout. The tag proof
  shows that a tag is answered at most once and stays in the table until it
  is answered, but not that the sweep reaches it.
* That the return path retires the port's entries within a bound. The reset
  proof takes that time as an assumption.

Running the proofs
------------------

You run every proof with::

    make formal

and one proof with ``make formal-NAME``. The proofs are independent, so
``make -j2 formal`` runs two at a time. Each proof writes
``build/formal/NAME.log`` and its SymbiYosys folders
``build/formal/NAME_prove`` and ``build/formal/NAME_cover``, and prints one
line with its verdict (``proved``, ``failed``, ``timed out`` or ``error``)
and its time. A failed proof also prints the assertion and the path of its
counterexample trace. The target fails unless every proof is proved and
every cover statement is reached. You can set ``FORMAL_TIMEOUT`` to change
the limit of each proof.

Each proof was also run once on a copy of the RTL with one fault put in, to
show that it can fail: the check stage without the compare against the
previous command (order), a revert that passes every matching write context
and not only the held ones (revert), the tracker offering an entry it already offers
and a snapshot that misses entries taken in its own cycle (tracker), an add
accepted on an owned extent and a release that leaves a host read-only
(ownership), and the weighted arbiter granting one take more than the weight
(progress). Every one failed. The order and revert faults were run at the
sizes given above.

The two host port proofs were checked the same way. With the timeout sweep
allowed to time out a tag in the cycle of its switch response (tags), the
induction failed, and a bounded run of the same harness to 16 steps found a
trace in which the switch response and the timeout of one tag meet in step
6 and the tag is left pending after its response, which would send it a
second response. With done held back until the reset request is low (reset),
PDR found a trace in which the request stays high for the first cycles of
the reset and done is still low at the bound.
