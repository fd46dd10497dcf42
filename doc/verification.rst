Top-level verification
======================

The top-level testbench drives ``hf_pmc_top`` at its ports and checks every
response against a C reference model. The model and the tests are written
from the interface specification and the ECC specification, never from the
RTL. The testbench runs on Verilator with ``--timing`` and ``--assert``, so
the assertions inside the design are checked in every test.

Structure
---------

============================ ==================================================
File                         Contents
============================ ==================================================
``dv/tb/hf_tb_top.sv``       Clock, reset, the design, the port models, the
                             watchdog and every test
``dv/tb/hf_tb_host.sv``      Host link model and scoreboard, one per host port
``dv/tb/hf_tb_axi_mem.sv``   AXI memory model and protocol checker, one per
                             subchannel port
``dv/tb/hf_tb_apb.sv``       APB driver and checker
``dv/tb/hf_tb_pkg.sv``       DPI imports, test knobs, counters, random generator
``dv/model/hf_model.c``      Reference model and the stored memory contents
``dv/model/hf_rs.c``         RS(80,64) codec used by the model
``dv/tests/top_tests.txt``   Test list with seeds and builds
``dv/tests/known_issues.txt`` Tests that fail because of the design, with reasons
============================ ==================================================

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
a pattern into the device's eight bytes or replaces them, on every read.
This covers a single bad symbol up to a device that returns garbage.

The model checks the manager side of the port: valid and payload are held
until ready, AxLEN is 0, AxSIZE is 6, AxBURST is INCR, the address is line
aligned, WSTRB is all ones, WLAST is set, ARID is below 128 and AWID below
64, no ID is reused while outstanding, and no command is issued to a line
while a write to it is outstanding, or a write while any command to it is.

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
gives poison. For any other remainder the outcome depends on one switch,
``HF_MODEL_CORRECTOR_DEFAULT`` in ``dv/model/hf_model.h``, which you can
override with ``+corrector=1``. Without the corrector the line is expected
poisoned, as the interface specification states for the current design.
With it, a decodable line is expected with the corrected data and any other
line poisoned, and a decode to a wrong codeword is counted as a
miscorrection, for which either the decoded data or poison is accepted.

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
Every other access to an extent the host does not hold at send time must be
refused, which is how the scoreboard checks that no host observes an extent
it does not own.

Timed-out writes, writes answered with an AXI error and writes in flight at a
reset or at a fatal error leave their line unknown. A read of an unknown line
is checked for its status only, until a full write makes the line known
again.

At the end of every test the model compares every stored line with the
codeword it expects. A line that may have been rewritten by a scrub with the
poison marking is also accepted in that form.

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

Tests
-----

================== ============================================================
Test               Stimulus and checks
================== ============================================================
rd_basic           Reads of unwritten lines on every subchannel and at both
                   ends of the window
wr_full            Full writes and reads back, repeated writes to one line
wr_partial         Byte-masked writes with single-byte, alternating, half and
                   random masks, on written and unwritten lines
poison             Poisoned full and partial writes, partial writes to a
                   poisoned line, full writes that clear poison
decode_miss        Every opcode beyond the window and at its last line,
                   ``HF_ST_DECODE_ERR`` with zero data
perm_err           Foreign reads, full writes and partial writes through a
                   second window over host 7's extents, ``HF_ST_PERM_ERR``
                   with no data and memory unchanged
ext_release_inflight
                   Host 7 writes one extent with full and partial writes, the
                   extent is released with writes in flight and added to
                   host 1, which reads back exactly the writes that landed
ext_stall_dr8      Release while host 7's writes wait in the check stage
                   behind a stopped subchannel, then add to host 0
ext_withhold_dr9   Release beside a host that withholds responses, then the
                   release of that host's extent times out naming it, with
                   commands refused while it runs
ext_reassign_r21   Handoff from a host that withholds responses, the new
                   owner's accesses must finish within 2,000 cycles
ext_share          Read-only share read by two hosts, writes of a third host
                   and of the sharers refused, share released under reads
ext_events         Status and events of a release and of refused commands
ext_timeout_closed Release held by a 3,000-cycle memory times out, the extent
                   stays closed to commands and hosts
ext_random         Twelve random handoffs of pool extents under random
                   traffic from every host
axi_rresp          Lines that answer reads with SLVERR, read poisoned also
                   after full and partial writes
axi_bresp          Lines that answer writes with SLVERR, ``HF_ST_MEM_ERR`` for
                   full and partial writes
same_line          Per host, write then read, read then write, two writes,
                   partial write then read and 70 reads followed by a write,
                   under random backpressure and reordering
ptl_poisoned       Partial writes to a poisoned line and to a line with two
                   failed devices, which must read poisoned even after the
                   devices recover
dev_fault          Stuck faults from one symbol to a whole device and two
                   devices, on data and check devices, read and written
random             All hosts with mixed traffic, backpressure on every
                   channel, a device fault, AXI error lines, decode misses,
                   random response credits and APB accesses
reset              ``rst_ni`` in mid-traffic, twice, with requests and an APB
                   access waiting for the first cycle after reset
withhold           Host 0 withholds its response credits, the other seven
                   are measured against a run where host 0 behaves
throughput         All hosts, random 64 B traffic at 2:1 read:write, 80-cycle
                   read latency, 20,000 cycles after 3,000 of warm-up
latency            Unloaded reads from one host, memory time removed
proto_tag          A request with a tag in use
proto_opcode       A request with an illegal opcode
proto_mask         ``HF_OP_WR`` without a full mask or ``HF_OP_WR_PTL`` with a
                   zero mask
proto_credit       A request without a credit, while the host's reads back up
                   behind a stalled subchannel
proto_rsp_credit   One response credit above ``RspCreditMax``
port_reset         ``host_port_rst_i`` pulsed under traffic
apb                APB reads and writes under traffic
timeout            Host 0 withholds its response credits past the timeout, then
                   every held request must end with ``HF_ST_TIMEOUT`` and its
                   tags are reused at once
================== ============================================================

In every protocol test the chosen host must turn fatal within 64 cycles and
then get no credit and no response, while the other hosts keep running and
finish all their requests. Until they are built, the port reset, the register
block and the MSI port are checked only as the interface specification
states: ``host_port_rst_done_o`` and ``msi_valid_o`` stay low, and every APB
access ends in its access phase with ``apb_pslverr_o`` high and zero read
data. The model's counters and the end-of-test memory check are printed in
every log.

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

Add ``+corrector=1`` to expect corrected data for correctable lines. Each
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
===================================== ============= =========================

The withhold test fails when the other hosts lose more than 10% of their
throughput, the figure the requirements set for a port reset.

Known failures
--------------

The ``perm_err`` test and the ``ext_*`` tests fail on the current design for
the reason given under Limits. The ``timeout`` test failed before the host port took each timeout at
its deadline, and it passes now.

Limits
------

The register block is not built, so no window or extent can be changed
through APB and no host can reach a foreign extent. The extent manager is
built, and its command port is tied off at the top level until the register
block drives it. The ``perm_err`` and ``ext_*`` tests therefore fail and are
listed in ``dv/tests/known_issues.txt``. The ``ext_events`` and
``ext_timeout_closed`` tests also read the event queue of the error manager. Port reset, the corrector, the
error manager, the scrubber and the sparing engine are not built either, so their tests at the
top level wait for them. The model already predicts corrected data with
``+corrector=1`` and accepts a stored line rewritten with the poison marking.
